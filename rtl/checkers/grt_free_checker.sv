// Free-list checker

module grt_free_checker
  import grt_pkg::*;
#(
    parameter  int unsigned NumPhys     = 224,
    localparam int unsigned NumRows     = NumPhys / NumBanks,
    localparam int unsigned BankBits    = $clog2(NumBanks),
    localparam int unsigned PointerBits = 1 + $clog2(NumRows) + BankBits,
    localparam int unsigned CountBits   = $clog2(NumPhys + 1),
    localparam type         store_tag_t = logic                          [$clog2(NumPhys)-1:0]
) (
    input logic                                                         clk_i,
    input logic                                                         rst_ni,
    input logic                  [        DecodeWidth-1:0]              rename_free_need_s2,
    input logic                  [        DecodeWidth-1:0]              rename_free_alloc_s2,
    input logic                                                         rename_free_commit_s2,
    input grt_tag_t              [        DecodeWidth-1:0]              free_rename_tag_s2,
    input logic                                                         free_rename_stall_s2,
    input grt_checkpoint_write_t [CheckpointsPerGroup-1:0]              recover_free_checkpoint_s2,
    input logic                                                         recover_free_restore_valid,
    input logic                                                         recover_free_flush_r2,
    input grt_retire_count_t                                            recover_free_rewind_wk,
    input grt_retire_count_t                                            retire_free_advance_r1,
    input grt_free_push_t                                               retire_free_push_r2,
    input logic                  [        PointerBits-1:0]              head_q,
    input logic                  [        PointerBits-1:0]              committed_q,
    input logic                  [        PointerBits-1:0]              tail_q,
    input logic                  [          CountBits-1:0]              count_q,
    input logic                                                         reload_q,
    input store_tag_t            [           NumBanks-1:0]              window_q,
    input store_tag_t            [           NumBanks-1:0][NumRows-1:0] array_q
);

  // Positions from lower up to upper, negative or above NumPhys when the order is broken
  function automatic int distance(logic [PointerBits-1:0] upper, logic [PointerBits-1:0] lower);
    int result;
    result = int'(upper[PointerBits-2:0]) - int'(lower[PointerBits-2:0]);
    if (upper[PointerBits-1] != lower[PointerBits-1]) begin
      result += NumPhys;
    end
    return result;
  endfunction

  int count_span;
  int tail_span;
  int head_span;
  int pop_count;
  int rewind_amount;
  logic rewind_alone;

  // Head and rewind of the previous cycle
  logic rewind_last;
  int rewind_amount_last;
  int rewind_span;
  logic [PointerBits-1:0] head_last;

  // Waive the reset check
  // The asynchronous reset sampled by disable iff is reported as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // Distances between the pointers
  always_comb begin
    count_span  = distance(tail_q, head_q);
    tail_span   = distance(tail_q, committed_q);
    head_span   = distance(head_q, committed_q);
    pop_count   = $countones(rename_free_alloc_s2);
    rewind_span = distance(head_last, head_q);
  end

  assign rewind_amount = int'(recover_free_rewind_wk);
  assign rewind_alone = recover_free_rewind_wk != '0 && !recover_free_restore_valid
                        && !recover_free_flush_r2;

  // Remember the head across a rewind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rewind_last <= 1'b0;
    end else begin
      rewind_last <= rewind_alone;
    end
  end

  always_ff @(posedge clk_i) begin
    rewind_amount_last <= rewind_amount;
    head_last          <= head_q;
  end

  // Free count
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) <= NumPhys)
  else $error("free count %0d above %0d", count_q, NumPhys);

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(count_q) == count_span)
  else $error("free count %0d, pointers %0d apart", count_q, count_span);

  // Pointer order
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_span >= 0 && tail_span <= NumPhys)
  else $error("tail is %0d positions past the committed head", tail_span);

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_span >= 0 && head_span <= tail_span)
  else $error("committed head passed the speculative head");

  // Pops
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_free_commit_s2 |-> pop_count <= int'(count_q))
  else $error("%0d pops with %0d free tags", pop_count, count_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_free_commit_s2 |-> !free_rename_stall_s2)
  else $error("commit while the free list stalls");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_free_commit_s2 |-> (rename_free_alloc_s2 & ~rename_free_need_s2) == '0)
  else $error("allocation %b outside need %b", rename_free_alloc_s2, rename_free_need_s2);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_free_commit_s2 && (rename_free_alloc_s2 != '0) |-> !reload_q)
  else $error("pop in the window reload cycle");

  for (genvar i = 0; i < DecodeWidth; i++) begin : gen_pop
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_free_commit_s2 && rename_free_alloc_s2[i] |-> int'(free_rename_tag_s2[i]) < NumPhys)
    else $error("slot %0d: popped tag %0d out of range", i, free_rename_tag_s2[i]);
  end

  // Checkpoint writes
  for (genvar a = 0; a < CheckpointsPerGroup; a++) begin : gen_checkpoint
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recover_free_checkpoint_s2[a].valid |-> rename_free_commit_s2)
    else $error("checkpoint port %0d: write without commit", a);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recover_free_checkpoint_s2[a].valid |->
        int'(recover_free_checkpoint_s2[a].slot) < DecodeWidth)
    else $error("checkpoint port %0d: slot out of range", a);

    for (genvar b = a + 1; b < CheckpointsPerGroup; b++) begin : gen_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          recover_free_checkpoint_s2[a].valid && recover_free_checkpoint_s2[b].valid |->
          recover_free_checkpoint_s2[a].checkpoint != recover_free_checkpoint_s2[b].checkpoint)
      else $error("checkpoint ports %0d and %0d write one checkpoint", a, b);
    end
  end

  // Retirement
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(retire_free_push_r2.count) <= RetireWidth)
  else $error("push count %0d", retire_free_push_r2.count);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(retire_free_advance_r1) <= RetireWidth)
  else $error("advance count %0d", retire_free_advance_r1);

  for (genvar k = 0; k < RetireWidth; k++) begin : gen_push
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        k < int'(retire_free_push_r2.count) |-> int'(retire_free_push_r2.tag[k]) < NumPhys)
    else $error("push %0d: tag %0d out of range", k, retire_free_push_r2.tag[k]);
  end

  // Walk rewind
  assert property (@(posedge clk_i) disable iff (!rst_ni) rewind_amount <= WalkWidth)
  else $error("rewind count %0d", recover_free_rewind_wk);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_free_rewind_wk != '0 |-> !rename_free_commit_s2)
  else $error("rewind in a commit cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rewind_alone |-> rewind_amount <= head_span)
  else $error("rewind by %0d behind the committed head", recover_free_rewind_wk);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rewind_last |-> reload_q && rewind_span == rewind_amount_last)
  else $error("head did not move back by the rewind count");

  // Window against the array
  // Every free position the window covers must hold the same tag as the array.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_window
    int unsigned offset;
    int unsigned position;

    always_comb begin
      offset   = (bank - int'(head_q[BankBits-1:0])) & (NumBanks - 1);
      position = int'(head_q[PointerBits-2:0]) + offset;
      if (position >= NumPhys) begin
        position -= NumPhys;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !reload_q && offset < int'(count_q) |->
        window_q[bank] == array_q[bank][position>>BankBits])
    else $error("bank %0d: window differs from array position %0d", bank, position);
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_free grt_free_checker #(
    .NumPhys(NumPhys)
) u_grt_free_checker (
    .clk_i                     (clk_i),
    .rst_ni                    (rst_ni),
    .rename_free_need_s2       (rename_free_need_s2),
    .rename_free_alloc_s2      (rename_free_alloc_s2),
    .rename_free_commit_s2     (rename_free_commit_s2),
    .free_rename_tag_s2        (free_rename_tag_s2),
    .free_rename_stall_s2      (free_rename_stall_s2),
    .recover_free_checkpoint_s2(recover_free_checkpoint_s2),
    .recover_free_restore_valid(recover_free_restore_ex.valid),
    .recover_free_flush_r2     (recover_free_flush_r2),
    .recover_free_rewind_wk    (recover_free_rewind_wk),
    .retire_free_advance_r1    (retire_free_advance_r1),
    .retire_free_push_r2       (retire_free_push_r2),
    .head_q                    (head_q),
    .committed_q               (committed_q),
    .tail_q                    (tail_q),
    .count_q                   (count_q),
    .reload_q                  (reload_q),
    .window_q                  (window_q),
    .array_q                   (array_q)
);
