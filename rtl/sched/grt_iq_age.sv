// Issue queue age matrix

module grt_iq_age #(
    parameter int unsigned Entries = 16
) (
    input  logic                            clk_i,
    input  logic [Entries-1:0]              iq_age_free_qw,
    output logic [Entries-1:0][Entries-1:0] age_iq_older_qw
);

  localparam int unsigned NumPairs = Entries * (Entries - 1) / 2;

  // One flop per pair of entries, set when the lower-numbered entry is the older
  logic [NumPairs-1:0] pair_older_q;

  for (genvar row = 0; row < Entries; row++) begin : g_row
    for (genvar col = 0; col < Entries; col++) begin : g_col
      localparam int unsigned Pair = (row < col) ? row * Entries - row * (row + 1) / 2 + col - row - 1 :
          col * Entries - col * (col + 1) / 2 + row - col - 1;

      if (row < col) begin : g_pair
        logic pair_enable;
        logic pair_older_next;

        // Order every free entry after every held entry, and a lower free entry first
        // The bits of a free entry are set each cycle whether it is written or not, so that the
        // late write valids never reach the matrix. Port 0 writes the lowest free entry and
        // port 1 the highest, so two writes of one cycle come out in port order.
        assign pair_enable = iq_age_free_qw[row] || iq_age_free_qw[col];
        assign pair_older_next = !iq_age_free_qw[row] || iq_age_free_qw[col];

        // Age bits of a free entry are never read, so they carry no reset
        always_ff @(posedge clk_i) begin
          if (pair_enable) begin
            pair_older_q[Pair] <= pair_older_next;
          end
        end

        assign age_iq_older_qw[row][col] = pair_older_q[Pair];
      end else if (row > col) begin : g_mirror
        assign age_iq_older_qw[row][col] = !pair_older_q[Pair];
      end else begin : g_self
        assign age_iq_older_qw[row][col] = 1'b0;
      end
    end
  end

endmodule
