// Ready bits of one domain

module grt_busy
  import grt_pkg::*;
#(
    parameter int unsigned NumPhys = 224
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  grt_wakeup_t [ WakeupWidth-1:0] exec_busy_wakeup_wb,
    // S2 reads
    input  grt_lookup_t [MapReadPorts-1:0] rename_busy_lookup_s2,
    input  grt_tag_t    [MapReadPorts-1:0] map_busy_read_tag_s2,
    input  grt_tag_t    [ DecodeWidth-1:0] map_busy_departed_tag_s2,
    output logic        [MapReadPorts-1:0] busy_rename_ready_s2,
    // S2 allocation
    input  logic                           rename_busy_commit_s2,
    input  logic        [ DecodeWidth-1:0] rename_busy_alloc_s2,
    input  grt_tag_t    [ DecodeWidth-1:0] rename_busy_alloc_tag_s2,
    input  logic        [ DecodeWidth-1:0] rename_busy_slot_ready_s2,
    output logic        [MapReadPorts-1:0] busy_mvelim_root_ready_s2
);

  localparam int unsigned TagSpace = 2 ** TagBits;
  localparam int unsigned SlotSpace = 2 ** SlotBits;

  // Ready bits per tag
  logic [NumPhys-1:0] tag_ready_s2;
  logic [NumPhys-1:0] tag_wakeup_wb;
  logic [NumPhys-1:0] tag_clear_s2;
  logic [NumPhys-1:0] tag_ready_enable_s2;
  logic [TagSpace-1:0] tag_ready_now_s2;

  // Ready bits of the last-departed group
  logic [DecodeWidth-1:0] departed_ready_s2;
  logic [DecodeWidth-1:0] departed_wakeup_wb;
  logic [DecodeWidth-1:0] departed_load_ready_s2;
  logic [DecodeWidth-1:0] departed_ready_enable_s2;
  logic [DecodeWidth-1:0] departed_ready_next_s2;
  logic [SlotSpace-1:0] departed_ready_now_s2;

  // Ready bits of the slots in S2
  logic [SlotSpace-1:0] slot_ready_s2;

  // Match a tag against this cycle's wakeups
  function automatic logic wakeup_hit(grt_wakeup_t [WakeupWidth-1:0] wakeup, grt_tag_t tag);
    logic hit;
    hit = 1'b0;
    for (int unsigned w = 0; w < WakeupWidth; w++) begin
      hit |= wakeup[w].valid && (wakeup[w].tag == tag);
    end
    return hit;
  endfunction

  // Decode wakeups and clears per tag
  always_comb begin
    for (int unsigned t = 0; t < NumPhys; t++) begin
      tag_wakeup_wb[t] = wakeup_hit(exec_busy_wakeup_wb, grt_tag_t'(t));
      tag_clear_s2[t]  = 1'b0;
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        tag_clear_s2[t] |= rename_busy_alloc_s2[i] && (rename_busy_alloc_tag_s2[i] == grt_tag_t'(t));
      end
    end
    tag_clear_s2 &= {NumPhys{rename_busy_commit_s2}};
  end

  // Update ready bits, clear over wakeup
  assign tag_ready_enable_s2 = tag_wakeup_wb | tag_clear_s2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_ready_s2 <= '1;
    end else begin
      for (int unsigned t = 0; t < NumPhys; t++) begin
        if (tag_ready_enable_s2[t]) begin
          tag_ready_s2[t] <= !tag_clear_s2[t];
        end
      end
    end
  end

  // Load the departing group
  assign departed_load_ready_s2 = rename_busy_slot_ready_s2;

  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      departed_wakeup_wb[i] = wakeup_hit(exec_busy_wakeup_wb, map_busy_departed_tag_s2[i]);
    end
  end

  assign departed_ready_enable_s2 = {DecodeWidth{rename_busy_commit_s2}} | departed_wakeup_wb;
  assign departed_ready_next_s2   = rename_busy_commit_s2 ? departed_load_ready_s2 : '1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      departed_ready_s2 <= '1;
    end else begin
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        if (departed_ready_enable_s2[i]) begin
          departed_ready_s2[i] <= departed_ready_next_s2[i];
        end
      end
    end
  end

  // Bypass this cycle's wakeups
  // The decoded wakeups are merged before the NumPhys:1 read to share the tag
  // decoders with the update. Tags past NumPhys and slots past DecodeWidth
  // read as not ready.
  assign tag_ready_now_s2 = TagSpace'(tag_ready_s2 | tag_wakeup_wb);
  assign departed_ready_now_s2 = SlotSpace'(departed_ready_s2 | departed_wakeup_wb);

  // Select the map and departed sources
  // The top derives the slot ready bits from these, so they must never see a group hit.
  // Otherwise a path from rename_busy_slot_ready_s2 back to itself would form through the top.
  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      if (!rename_busy_lookup_s2[p].valid || rename_busy_lookup_s2[p].bypass.group_hit) begin
        busy_mvelim_root_ready_s2[p] = 1'b0;
      end else if (rename_busy_lookup_s2[p].bypass.departed_hit) begin
        busy_mvelim_root_ready_s2[p] =
            departed_ready_now_s2[rename_busy_lookup_s2[p].bypass.departed_slot];
      end else begin
        busy_mvelim_root_ready_s2[p] = tag_ready_now_s2[map_busy_read_tag_s2[p]];
      end
    end
  end

  // Add the group hits
  assign slot_ready_s2 = SlotSpace'(rename_busy_slot_ready_s2);

  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      if (rename_busy_lookup_s2[p].valid && rename_busy_lookup_s2[p].bypass.group_hit) begin
        busy_rename_ready_s2[p] = slot_ready_s2[rename_busy_lookup_s2[p].bypass.group_slot];
      end else begin
        busy_rename_ready_s2[p] = busy_mvelim_root_ready_s2[p];
      end
    end
  end

endmodule
