// Load shadow slots and status

module grt_sched_load
  import grt_sched_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Loads selected on the memory ports
    input  grt_select_t      [NumLoadPorts-1:0] iq_load_select_sl,
    // Load pipe
    input  grt_load_status_t [NumLoadPorts-1:0] load_sched_status_ls,
    input  grt_fill_t        [   FillPorts-1:0] mem_load_fill_ls,
    input  grt_squash_t                         sched_load_squash_ex,
    // Shadow slot of this cycle's load and the masks
    output grt_shadow_slot_t [NumLoadPorts-1:0] load_all_slot_sl,
    output grt_spec_t                           load_all_cancel_cm,
    output grt_spec_t                           load_all_confirm_cm,
    output grt_load_result_t [NumLoadPorts-1:0] load_iq_result_cm
);

  // The status of a load selected in cycle X arrives in X+4 and its masks apply in X+5
  localparam int unsigned StatusDelay = 4;
  localparam int unsigned MaskDelay = StatusDelay + 1;
  // A load's sources hold bits only of loads selected four cycles before it
  localparam int unsigned SourceAhead = ShadowSlots - StatusDelay;

  typedef logic [NumLoadPorts-1:0] port_bits_t;

  typedef struct packed {
    grt_rob_t   rob;
    port_bits_t source;
  } record_t;

  typedef struct packed {
    grt_load_kind_e   kind;
    grt_fill_id_t     fill_id;
    logic             filled;
  } status_t;

  // Slot counters
  grt_shadow_slot_t [NumLoadPorts-1:0] slot_q;

  // Load slot records, one per bit of the speculation vector
  logic [SpecBits-1:0] record_valid_q;
  logic [SpecBits-1:0] record_valid_d;
  logic [SpecBits-1:0] record_live;
  logic [SpecBits-1:0] record_write;
  logic [SpecBits-1:0] record_clear;
  record_t [SpecBits-1:0] record_q;
  record_t [SpecBits-1:0] record_d;

  // Loads of this cycle, and the slots of the loads whose status and masks are due
  logic [NumLoadPorts-1:0] load_take;
  grt_shadow_slot_t [NumLoadPorts-1:0] status_slot;
  grt_shadow_slot_t [NumLoadPorts-1:0] mask_slot;

  // Registered statuses and masks
  logic [NumLoadPorts-1:0] status_take;
  logic [NumLoadPorts-1:0] status_valid_q;
  status_t [NumLoadPorts-1:0] status_q;
  status_t [NumLoadPorts-1:0] status_d;
  grt_spec_t cancel_d;
  grt_spec_t confirm_d;
  grt_spec_t cancel_q;
  grt_spec_t confirm_q;

  // Bit of a source load for the record of one slot
  function automatic int unsigned source_bit(int unsigned port, int unsigned slot);
    return port * ShadowSlots + (slot + SourceAhead) % ShadowSlots;
  endfunction

  // Slot of the load selected a given number of cycles ago, without a modulo
  function automatic grt_shadow_slot_t slot_before(grt_shadow_slot_t slot, int unsigned delay);
    logic [SlotBits:0] sum;
    sum = (SlotBits + 1)'(slot) + (SlotBits + 1)'(ShadowSlots - delay);
    if (sum >= (SlotBits + 1)'(ShadowSlots)) begin
      sum = sum - (SlotBits + 1)'(ShadowSlots);
    end
    return grt_shadow_slot_t'(sum);
  endfunction

  // Match a fill identifier against the fills of this cycle
  function automatic logic fill_hit(grt_fill_t [FillPorts-1:0] fill, grt_fill_id_t fill_id);
    logic hit;
    hit = 1'b0;
    for (int unsigned f = 0; f < FillPorts; f++) begin
      hit |= fill[f].valid && (fill[f].fill_id == fill_id);
    end
    return hit;
  endfunction

  // Count shadow slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumLoadPorts; p++) begin
        if (slot_q[p] == grt_shadow_slot_t'(ShadowSlots - 1)) begin
          slot_q[p] <= '0;
        end else begin
          slot_q[p] <= slot_q[p] + 1'b1;
        end
      end
    end
  end

  assign load_all_slot_sl = slot_q;

  // Take this cycle's loads
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      load_take[p] = iq_load_select_sl[p].valid && (iq_load_select_sl[p].op_class == GRT_CLASS_LOAD)
          && !squashed(iq_load_select_sl[p].rob, sched_load_squash_ex);
    end
  end

  // Name the slots of the loads selected four and five cycles ago
  // The counter steps every cycle, so these slots need no pipeline. A record in the status
  // slot is live only if its load was taken four cycles ago, because every older owner of the
  // slot was cleared by its own mask cycle.
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      status_slot[p] = slot_before(slot_q[p], StatusDelay);
      mask_slot[p]   = slot_before(slot_q[p], MaskDelay);
    end
  end

  // Accept a status only for a record that stays live through this cycle
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      status_take[p] = load_sched_status_ls[p].valid
          && record_live[p*ShadowSlots+int'(status_slot[p])];
      status_d[p].kind = load_sched_status_ls[p].kind;
      status_d[p].fill_id = load_sched_status_ls[p].fill_id;
      status_d[p].filled = (load_sched_status_ls[p].kind == GRT_LOAD_MISS) &&
          fill_hit(mem_load_fill_ls, load_sched_status_ls[p].fill_id);
    end
  end

  // Decode the masks of the next cycle
  // Every kind other than a hit cancels, so that an unknown kind never confirms a load.
  always_comb begin
    cancel_d  = '0;
    confirm_d = '0;
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        if (status_take[p] && (status_slot[p] == grt_shadow_slot_t'(k))) begin
          if (load_sched_status_ls[p].kind == GRT_LOAD_HIT) begin
            confirm_d[p*ShadowSlots+k] = 1'b1;
          end else begin
            cancel_d[p*ShadowSlots+k] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_valid_q <= '0;
      cancel_q       <= '0;
      confirm_q      <= '0;
    end else begin
      status_valid_q <= status_take;
      cancel_q       <= cancel_d;
      confirm_q      <= confirm_d;
    end
  end

  // Register the statuses without an enable, as status_valid_q names a taken one
  always_ff @(posedge clk_i) begin
    status_q <= status_d;
  end

  // Drive the masks and each load's own result
  assign load_all_cancel_cm  = cancel_q;
  assign load_all_confirm_cm = confirm_q;

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      load_iq_result_cm[p].valid = status_valid_q[p];
      load_iq_result_cm[p].slot = mask_slot[p];
      load_iq_result_cm[p].kind = status_q[p].kind;
      load_iq_result_cm[p].fill_id = status_q[p].fill_id;
      load_iq_result_cm[p].filled  = status_q[p].filled || ((status_q[p].kind == GRT_LOAD_MISS)
          && fill_hit(mem_load_fill_ls, status_q[p].fill_id));
    end
  end

  // Age the records
  // A record keeps only the bits of its sources' loads, which resolve in the cycle after the
  // select. A record without an accepted status is cleared in the status cycle. One with a status
  // stays live through the mask cycle, so that the masks name only live slots.
  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        automatic int unsigned b = p * ShadowSlots + k;
        automatic logic cancelled = 1'b0;
        for (int unsigned l = 0; l < NumLoadPorts; l++) begin
          cancelled |= record_q[b].source[l] && load_all_cancel_cm[source_bit(l, k)];
        end
        record_live[b] = record_valid_q[b] && !cancelled &&
            !squashed(record_q[b].rob, sched_load_squash_ex);
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumLoadPorts; p++) begin
      for (int unsigned k = 0; k < ShadowSlots; k++) begin
        automatic int unsigned b = p * ShadowSlots + k;
        record_d[b].rob = record_q[b].rob;
        for (int unsigned l = 0; l < NumLoadPorts; l++) begin
          record_d[b].source[l] = record_q[b].source[l] && !confirm_q[source_bit(l, k)];
        end
        record_write[b] = load_take[p] && (slot_q[p] == grt_shadow_slot_t'(k));
        if (record_write[b]) begin
          record_d[b].rob = iq_load_select_sl[p].rob;
          for (int unsigned l = 0; l < NumLoadPorts; l++) begin
            record_d[b].source[l] = iq_load_select_sl[p].spec[source_bit(l, k)];
          end
        end
        record_clear[b] = (!status_take[p] && (status_slot[p] == grt_shadow_slot_t'(k)))
            || (status_valid_q[p] && (mask_slot[p] == grt_shadow_slot_t'(k)));
      end
    end
    record_valid_d = (record_live & ~record_clear) | record_write;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
    end else begin
      record_valid_q <= record_valid_d;
    end
  end

  // Load the records every cycle
  // A record's valid bit alone says whether it holds a load, and record_d already holds the
  // record, so an enable would only add a multiplexer to every bit.
  always_ff @(posedge clk_i) begin
    record_q <= record_d;
  end

endmodule
