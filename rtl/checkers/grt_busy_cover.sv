// Ready-bit cover points

module grt_busy_cover
  import grt_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_ni,
    input grt_wakeup_t [WakeupWidth-1:0] exec_busy_wakeup_wb,
    input logic                          rename_busy_commit_s2,
    input logic        [DecodeWidth-1:0] rename_busy_alloc_s2,
    input grt_tag_t    [DecodeWidth-1:0] rename_busy_alloc_tag_s2
);

  // Find a wakeup of a tag in the cycle its group allocates it
  logic wakeup_alloc_s2;

  always_comb begin
    wakeup_alloc_s2 = 1'b0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      for (int port = 0; port < WakeupWidth; port++) begin
        wakeup_alloc_s2 |= rename_busy_alloc_s2[slot]
            && exec_busy_wakeup_wb[port].valid
            && exec_busy_wakeup_wb[port].tag == rename_busy_alloc_tag_s2[slot];
      end
    end
    wakeup_alloc_s2 &= rename_busy_commit_s2;
  end

  c_wakeup_alloc :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wakeup_alloc_s2);

endmodule

bind grt_busy grt_busy_cover u_grt_busy_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .exec_busy_wakeup_wb     (exec_busy_wakeup_wb),
    .rename_busy_commit_s2   (rename_busy_commit_s2),
    .rename_busy_alloc_s2    (rename_busy_alloc_s2),
    .rename_busy_alloc_tag_s2(rename_busy_alloc_tag_s2)
);
