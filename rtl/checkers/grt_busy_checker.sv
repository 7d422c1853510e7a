// Ready-bit checker

module grt_busy_checker
  import grt_pkg::*;
#(
    parameter int unsigned NumPhys = 224
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input grt_wakeup_t [ WakeupWidth-1:0] exec_busy_wakeup_wb,
    input grt_lookup_t [MapReadPorts-1:0] rename_busy_lookup_s2,
    input grt_tag_t    [MapReadPorts-1:0] map_busy_read_tag_s2,
    input grt_tag_t    [ DecodeWidth-1:0] map_busy_departed_tag_s2,
    input logic        [MapReadPorts-1:0] busy_rename_ready_s2,
    input logic                           rename_busy_commit_s2,
    input logic        [ DecodeWidth-1:0] rename_busy_alloc_s2,
    input grt_tag_t    [ DecodeWidth-1:0] rename_busy_alloc_tag_s2,
    input logic        [ DecodeWidth-1:0] rename_busy_slot_ready_s2,
    input logic        [MapReadPorts-1:0] busy_mvelim_root_ready_s2,
    input logic        [     NumPhys-1:0] tag_ready_s2,
    input logic        [ DecodeWidth-1:0] departed_ready_s2
);

  localparam int unsigned TagSpace = 2 ** TagBits;

  logic [TagSpace-1:0] tag_ready_all_s2;
  logic [DecodeWidth-1:0] departed_woken_wb;
  logic [WakeupWidth-1:0] wakeup_set_wb;
  logic [MapReadPorts-1:0] read_expect_s2;
  logic [MapReadPorts-1:0] departed_expect_s2;
  logic [MapReadPorts-1:0] root_expect_s2;
  logic [MapReadPorts-1:0] group_expect_s2;
  logic [DecodeWidth-1:0] departed_next_s2;

  // Previous-cycle events
  logic [DecodeWidth-1:0] clear_check_q;
  grt_tag_t [DecodeWidth-1:0] clear_tag_q;
  logic [WakeupWidth-1:0] wakeup_check_q;
  grt_tag_t [WakeupWidth-1:0] wakeup_tag_q;
  logic [DecodeWidth-1:0] departed_expect_q;

  // Reference terms
  function automatic logic woken(grt_tag_t tag);
    for (int unsigned w = 0; w < WakeupWidth; w++) begin
      if (exec_busy_wakeup_wb[w].valid && exec_busy_wakeup_wb[w].tag == tag) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic cleared(grt_tag_t tag);
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      if (rename_busy_commit_s2 && rename_busy_alloc_s2[i] && rename_busy_alloc_tag_s2[i] == tag)
      begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Predict what each lookup should return
  assign tag_ready_all_s2 = TagSpace'(tag_ready_s2);

  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      departed_woken_wb[i] = woken(map_busy_departed_tag_s2[i]);
    end
    for (int unsigned w = 0; w < WakeupWidth; w++) begin
      wakeup_set_wb[w] = exec_busy_wakeup_wb[w].valid && !cleared(exec_busy_wakeup_wb[w].tag);
    end
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      automatic int unsigned slot = int'(rename_busy_lookup_s2[p].bypass.departed_slot);
      automatic int unsigned group_slot = int'(rename_busy_lookup_s2[p].bypass.group_slot);
      read_expect_s2[p] = tag_ready_all_s2[map_busy_read_tag_s2[p]] ||
          woken(map_busy_read_tag_s2[p]);
      departed_expect_s2[p] = (slot < DecodeWidth) &&
          (departed_ready_s2[slot%DecodeWidth] || departed_woken_wb[slot%DecodeWidth]);
      root_expect_s2[p] = rename_busy_lookup_s2[p].bypass.departed_hit ? departed_expect_s2[p] :
          read_expect_s2[p];
      root_expect_s2[p] &= rename_busy_lookup_s2[p].valid &&
          !rename_busy_lookup_s2[p].bypass.group_hit;
      group_expect_s2[p] = (group_slot < DecodeWidth) &&
          rename_busy_slot_ready_s2[group_slot%DecodeWidth];
    end
  end

  // Remember this cycle's updates
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      departed_next_s2[i] = rename_busy_commit_s2 ? rename_busy_slot_ready_s2[i] :
          departed_ready_s2[i] || departed_woken_wb[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_check_q     <= '0;
      clear_tag_q       <= '0;
      wakeup_check_q    <= '0;
      wakeup_tag_q      <= '0;
      departed_expect_q <= '1;
    end else begin
      clear_check_q <= rename_busy_alloc_s2 & {DecodeWidth{rename_busy_commit_s2}};
      clear_tag_q <= rename_busy_alloc_tag_s2;
      wakeup_check_q <= wakeup_set_wb;
      departed_expect_q <= departed_next_s2;
      for (int unsigned w = 0; w < WakeupWidth; w++) begin
        wakeup_tag_q[w] <= exec_busy_wakeup_wb[w].tag;
      end
    end
  end

  // Waive the reset check
  // The reset is also sampled by disable iff, which is no synchronous use in
  // the design.
  /* verilator lint_off SYNCASYNCNET */

  // Input ranges
  for (genvar w = 0; w < WakeupWidth; w++) begin : gen_wakeup
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        exec_busy_wakeup_wb[w].valid |-> int'(exec_busy_wakeup_wb[w].tag) < NumPhys)
    else $error("wakeup %0d: tag %0d out of range", w, exec_busy_wakeup_wb[w].tag);

    for (genvar v = w + 1; v < WakeupWidth; v++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          exec_busy_wakeup_wb[w].valid && exec_busy_wakeup_wb[v].valid |->
          exec_busy_wakeup_wb[w].tag != exec_busy_wakeup_wb[v].tag)
      else $error("wakeups %0d and %0d carry the same tag", w, v);
    end
  end

  for (genvar i = 0; i < DecodeWidth; i++) begin : gen_alloc
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && rename_busy_alloc_s2[i] |->
        int'(rename_busy_alloc_tag_s2[i]) < NumPhys)
    else $error("slot %0d: allocated tag out of range", i);

    for (genvar j = i + 1; j < DecodeWidth; j++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rename_busy_commit_s2 && rename_busy_alloc_s2[i] && rename_busy_alloc_s2[j] |->
          rename_busy_alloc_tag_s2[i] != rename_busy_alloc_tag_s2[j])
      else $error("slots %0d and %0d allocate the same tag", i, j);
    end

    // Clear and wakeup of allocated tags
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_check_q[i] |-> !tag_ready_all_s2[clear_tag_q[i]])
    else $error("slot %0d: allocated tag is ready after the clear", i);

    // Last-departed ready bits
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && rename_busy_alloc_s2[i] |-> !rename_busy_slot_ready_s2[i])
    else $error("slot %0d: allocating slot is marked ready", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        departed_ready_s2[i] == departed_expect_q[i])
    else $error("slot %0d: wrong last-departed ready bit", i);
  end

  for (genvar w = 0; w < WakeupWidth; w++) begin : gen_wakeup_set
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        wakeup_check_q[w] |-> tag_ready_all_s2[wakeup_tag_q[w]])
    else $error("wakeup %0d: tag not ready after the wakeup", w);
  end

  // Lookup results
  // Lookups hold data only while S2 holds a group, so they are checked when the group leaves.
  for (genvar p = 0; p < MapReadPorts; p++) begin : gen_lookup
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && rename_busy_lookup_s2[p].valid &&
        rename_busy_lookup_s2[p].bypass.departed_hit &&
        !rename_busy_lookup_s2[p].bypass.group_hit |->
        int'(rename_busy_lookup_s2[p].bypass.departed_slot) < DecodeWidth)
    else $error("lookup %0d: departed slot out of range", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && !rename_busy_lookup_s2[p].valid |-> !busy_rename_ready_s2[p])
    else $error("lookup %0d: ready without a lookup", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && rename_busy_lookup_s2[p].valid &&
        rename_busy_lookup_s2[p].bypass.group_hit |->
        busy_rename_ready_s2[p] == group_expect_s2[p])
    else $error("lookup %0d: group hit does not follow the slot ready bit", p);

    // Root ready bits
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 |-> busy_mvelim_root_ready_s2[p] == root_expect_s2[p])
    else $error("lookup %0d: wrong root ready bit", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !rename_busy_lookup_s2[p].bypass.group_hit |->
        busy_rename_ready_s2[p] == busy_mvelim_root_ready_s2[p])
    else $error("lookup %0d: lookup and root ready bits differ without a group hit", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_commit_s2 && rename_busy_lookup_s2[p].valid &&
        !rename_busy_lookup_s2[p].bypass.group_hit &&
        rename_busy_lookup_s2[p].bypass.departed_hit |->
        busy_rename_ready_s2[p] == departed_expect_s2[p])
    else $error("lookup %0d: wrong last-departed ready bit", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_busy_lookup_s2[p].valid && !rename_busy_lookup_s2[p].bypass.group_hit &&
        !rename_busy_lookup_s2[p].bypass.departed_hit |->
        busy_rename_ready_s2[p] == read_expect_s2[p])
    else $error("lookup %0d: wrong map ready bit", p);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_busy grt_busy_checker #(
    .NumPhys(NumPhys)
) u_grt_busy_checker (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_ni),
    .exec_busy_wakeup_wb      (exec_busy_wakeup_wb),
    .rename_busy_lookup_s2    (rename_busy_lookup_s2),
    .map_busy_read_tag_s2     (map_busy_read_tag_s2),
    .map_busy_departed_tag_s2 (map_busy_departed_tag_s2),
    .busy_rename_ready_s2     (busy_rename_ready_s2),
    .rename_busy_commit_s2    (rename_busy_commit_s2),
    .rename_busy_alloc_s2     (rename_busy_alloc_s2),
    .rename_busy_alloc_tag_s2 (rename_busy_alloc_tag_s2),
    .rename_busy_slot_ready_s2(rename_busy_slot_ready_s2),
    .busy_mvelim_root_ready_s2(busy_mvelim_root_ready_s2),
    .tag_ready_s2             (tag_ready_s2),
    .departed_ready_s2        (departed_ready_s2)
);
