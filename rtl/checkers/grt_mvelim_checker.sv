// Move-elimination checker

module grt_mvelim_checker
  import grt_pkg::*;
#(
    parameter  int unsigned NumPhys      = 224,
    parameter  int unsigned SharedBound  = 15,
    parameter  int unsigned TableEntries = SharedBound + RetireWidth,
    localparam int unsigned QueueBits    = $clog2(ElimQueueDepth),
    localparam int unsigned PointerBits  = QueueBits + 1,
    localparam int          SharerLimit  = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [DecodeWidth-1:0] mvelim_rename_eliminated_s2,
    input grt_tag_t [DecodeWidth-1:0] mvelim_rename_tag_s2,
    input logic rename_mvelim_commit_s2,
    input grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_mvelim_checkpoint_s2,
    input grt_checkpoint_ref_t recover_mvelim_restore_ex,
    input logic recover_mvelim_flush_r2,
    input grt_retire_count_t recover_mvelim_rewind_wk,
    input grt_release_t [RetireWidth-1:0] retire_mvelim_release_r1,
    input logic [RetireWidth-1:0] mvelim_retire_free_r1,
    input logic [DecodeWidth-1:0] candidate,
    input logic [TableEntries-1:0] shared_valid_q,
    input logic [TableEntries-1:0][TagBits+1:0] shared_q,
    input grt_tag_t [ElimQueueDepth-1:0] queue_q,
    input logic [PointerBits-1:0] head_q,
    input logic [PointerBits-1:0] tail_q,
    input logic [NumCheckpoints-1:0][PointerBits-1:0] checkpoint_tail_q
);

  // Queue state
  int queue_length;
  int pop_count;
  int restore_length;
  logic [ElimQueueDepth-1:0] queue_live;

  // Committed count of every tag, written from the retirement groups by the release rule
  int count_q[NumPhys];
  int count_d[NumPhys];

  // Shared-tag table against the counts
  int table_occupancy;
  int table_entries_of[NumPhys];
  int table_count_of[NumPhys];
  int table_stray;
  int table_wrong_tag;

  // Sharer bound over every tag
  int worst_tag;
  int worst_references;

  // Retirement group, entry by entry
  int pop_offset[RetireWidth];
  int references_before[RetireWidth];
  logic expect_freed[RetireWidth];
  int old_tag_after[RetireWidth];
  int new_tag_after[RetireWidth];
  logic freed_then_shared[RetireWidth];

  always_comb begin
    queue_length = int'(PointerBits'(tail_q - head_q));
    pop_count = 0;
    for (int k = 0; k < RetireWidth; k++) begin
      pop_offset[k] = pop_count;
      if (retire_mvelim_release_r1[k].valid && retire_mvelim_release_r1[k].eliminated) begin
        pop_count++;
      end
    end
    restore_length = int'(PointerBits'(checkpoint_tail_q[recover_mvelim_restore_ex.checkpoint]
                                       - head_q - PointerBits'(pop_count)));
    for (int e = 0; e < ElimQueueDepth; e++) begin
      queue_live[e] = ((e - int'(head_q[QueueBits-1:0])) & (ElimQueueDepth - 1)) < queue_length;
    end
  end

  // Find the tag with the most committed and queued references
  always_comb begin
    worst_tag = 0;
    worst_references = 0;
    for (int t = 0; t < NumPhys; t++) begin
      int references;
      references = count_q[t];
      for (int e = 0; e < ElimQueueDepth; e++) begin
        if (queue_live[e] && int'(queue_q[e]) == t) begin
          references++;
        end
      end
      if (references > worst_references) begin
        worst_tag = t;
        worst_references = references;
      end
    end
  end

  // Apply the group in full integers
  always_comb begin
    for (int k = 0; k < RetireWidth; k++) begin
      references_before[k] = 0;
      expect_freed[k] = 1'b0;
      if (int'(retire_mvelim_release_r1[k].old_tag) < NumPhys) begin
        references_before[k] = count_q[retire_mvelim_release_r1[k].old_tag];
      end
      for (int j = 0; j < k; j++) begin
        if (retire_mvelim_release_r1[j].valid && retire_mvelim_release_r1[j].eliminated &&
            retire_mvelim_release_r1[j].tag == retire_mvelim_release_r1[k].old_tag) begin
          references_before[k]++;
        end
        if (retire_mvelim_release_r1[j].valid &&
            retire_mvelim_release_r1[j].old_tag == retire_mvelim_release_r1[k].old_tag) begin
          references_before[k]--;
        end
      end
      expect_freed[k] = retire_mvelim_release_r1[k].valid && references_before[k] == 0;
    end
    for (int k = 0; k < RetireWidth; k++) begin
      old_tag_after[k] = 0;
      new_tag_after[k] = 0;
      freed_then_shared[k] = 1'b0;
      if (int'(retire_mvelim_release_r1[k].old_tag) < NumPhys) begin
        old_tag_after[k] = count_q[retire_mvelim_release_r1[k].old_tag];
      end
      if (int'(retire_mvelim_release_r1[k].tag) < NumPhys) begin
        new_tag_after[k] = count_q[retire_mvelim_release_r1[k].tag];
      end
      for (int j = 0; j < RetireWidth; j++) begin
        if (retire_mvelim_release_r1[j].valid && retire_mvelim_release_r1[j].eliminated) begin
          if (retire_mvelim_release_r1[j].tag == retire_mvelim_release_r1[k].old_tag) begin
            old_tag_after[k]++;
            if (j > k && expect_freed[k]) begin
              freed_then_shared[k] = 1'b1;
            end
          end
          if (retire_mvelim_release_r1[j].tag == retire_mvelim_release_r1[k].tag) begin
            new_tag_after[k]++;
          end
        end
        if (retire_mvelim_release_r1[j].valid && !expect_freed[j]) begin
          if (retire_mvelim_release_r1[j].old_tag == retire_mvelim_release_r1[k].old_tag) begin
            old_tag_after[k]--;
          end
          if (retire_mvelim_release_r1[j].old_tag == retire_mvelim_release_r1[k].tag) begin
            new_tag_after[k]--;
          end
        end
      end
    end
  end

  // Apply the group to the counts, increments first and then the kept releases
  always_comb begin
    count_d = count_q;
    for (int k = 0; k < RetireWidth; k++) begin
      if (retire_mvelim_release_r1[k].valid && retire_mvelim_release_r1[k].eliminated &&
          int'(retire_mvelim_release_r1[k].tag) < NumPhys) begin
        count_d[retire_mvelim_release_r1[k].tag]++;
      end
      if (retire_mvelim_release_r1[k].valid && !expect_freed[k] &&
          int'(retire_mvelim_release_r1[k].old_tag) < NumPhys) begin
        count_d[retire_mvelim_release_r1[k].old_tag]--;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumPhys; t++) begin
        count_q[t] <= 0;
      end
    end else begin
      count_q <= count_d;
    end
  end

  // Collect the valid entries of each tag, and find the first tag whose entries disagree with its count
  always_comb begin
    table_occupancy = 0;
    table_wrong_tag = -1;
    table_stray = -1;
    for (int t = 0; t < NumPhys; t++) begin
      table_entries_of[t] = 0;
      table_count_of[t]   = 0;
    end
    for (int e = 0; e < TableEntries; e++) begin
      if (shared_valid_q[e]) begin
        table_occupancy++;
        if (int'(shared_q[e][TagBits+1:2]) < NumPhys) begin
          table_entries_of[shared_q[e][TagBits+1:2]]++;
          table_count_of[shared_q[e][TagBits+1:2]] = int'(shared_q[e][1:0]);
        end else if (table_stray < 0) begin
          table_stray = e;
        end
      end
    end
    for (int t = NumPhys - 1; t >= 0; t--) begin
      if (table_entries_of[t] != int'(count_q[t] != 0) ||
          (count_q[t] != 0 && table_count_of[t] != count_q[t])) begin
        table_wrong_tag = t;
      end
    end
  end

  // Waive the reset check
  // The asynchronous reset sampled by disable iff is reported as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */

  // Queue occupancy
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_length <= ElimQueueDepth)
  else $error("elimination queue holds %0d entries", queue_length);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_count <= queue_length)
  else $error("%0d pops from %0d queue entries", pop_count, queue_length);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_mvelim_rewind_wk != '0 && !recover_mvelim_flush_r2 &&
      !recover_mvelim_restore_ex.valid |-> int'(recover_mvelim_rewind_wk) <= queue_length)
  else $error("rewind by %0d past the head, %0d entries", recover_mvelim_rewind_wk, queue_length);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_mvelim_restore_ex.valid && !recover_mvelim_flush_r2 |->
      restore_length <= ElimQueueDepth)
  else
    $error(
        "restore of checkpoint %0d puts the tail behind the head",
        recover_mvelim_restore_ex.checkpoint
    );

  // Sharer counts
  // Committed and queued references stay within the 2-bit count, so no retirement
  // can overflow it.
  assert property (@(posedge clk_i) disable iff (!rst_ni) worst_references <= SharerLimit)
  else $error("tag %0d has %0d committed and queued sharers", worst_tag, worst_references);

  // Shared-tag table
  // At most SharedBound tags are shared at the start of a cycle, so each of the RetireWidth
  // takes of a group finds a free entry that no free of the same group has to provide.
  assert property (@(posedge clk_i) disable iff (!rst_ni) table_occupancy <= SharedBound)
  else
    $error(
        "shared-tag table holds %0d entries, more than the %0d shared tags possible",
        table_occupancy,
        SharedBound
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) table_stray < 0)
  else
    $error(
        "shared-tag entry %0d holds tag %0d out of range",
        table_stray,
        shared_q[table_stray][TagBits+1:2]
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) table_wrong_tag < 0)
  else
    $error(
        "tag %0d has committed count %0d but %0d table entries with count %0d",
        table_wrong_tag,
        count_q[table_wrong_tag],
        table_entries_of[table_wrong_tag],
        table_count_of[table_wrong_tag]
    );

  for (genvar e = 0; e < ElimQueueDepth; e++) begin : gen_queue
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queue_live[e] |-> int'(queue_q[e]) < NumPhys)
    else $error("queue entry %0d: tag %0d out of range", e, queue_q[e]);
  end

  // Commit and recovery never meet
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_mvelim_commit_s2 |-> !recover_mvelim_flush_r2 && !recover_mvelim_restore_ex.valid &&
      recover_mvelim_rewind_wk == '0)
  else $error("commit with a flush, restore or rewind");

  for (genvar a = 0; a < CheckpointsPerGroup; a++) begin : gen_checkpoint
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        recover_mvelim_checkpoint_s2[a].valid |-> rename_mvelim_commit_s2)
    else $error("checkpoint port %0d: write without commit", a);
  end

  // Decisions
  for (genvar i = 0; i < DecodeWidth; i++) begin : gen_slot
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mvelim_rename_eliminated_s2[i] |-> candidate[i])
    else $error("slot %0d: eliminated without being a candidate", i);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_mvelim_commit_s2 && mvelim_rename_eliminated_s2[i] |->
        int'(mvelim_rename_tag_s2[i]) < NumPhys)
    else $error("slot %0d: eliminated onto tag %0d out of range", i, mvelim_rename_tag_s2[i]);
  end

  // Retirement
  for (genvar k = 0; k < RetireWidth; k++) begin : gen_retire
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_mvelim_release_r1[k].valid && retire_mvelim_release_r1[k].eliminated |->
        queue_q[(int'(head_q[QueueBits-1:0]) + pop_offset[k]) % ElimQueueDepth] ==
        retire_mvelim_release_r1[k].tag)
    else
      $error(
          "retire slot %0d: eliminated tag %0d is not at the queue head, which holds %0d",
          k,
          retire_mvelim_release_r1[k].tag,
          queue_q[(int'(head_q[QueueBits-1:0])+pop_offset[k])%ElimQueueDepth]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_mvelim_release_r1[k].valid |-> int'(retire_mvelim_release_r1[k].old_tag) < NumPhys)
    else
      $error("retire slot %0d: old tag %0d out of range", k, retire_mvelim_release_r1[k].old_tag);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_mvelim_release_r1[k].valid |-> references_before[k] >= 0)
    else
      $error(
          "retire slot %0d: tag %0d released with %0d references left",
          k,
          retire_mvelim_release_r1[k].old_tag,
          references_before[k]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        mvelim_retire_free_r1[k] == expect_freed[k])
    else
      $error(
          "retire slot %0d: freed %0b, expected %0b", k, mvelim_retire_free_r1[k], expect_freed[k]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_mvelim_release_r1[k].valid |->
        old_tag_after[k] >= 0 && old_tag_after[k] <= SharerLimit)
    else
      $error(
          "retire slot %0d: count of old tag %0d becomes %0d",
          k,
          retire_mvelim_release_r1[k].old_tag,
          old_tag_after[k]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        retire_mvelim_release_r1[k].valid && retire_mvelim_release_r1[k].eliminated |->
        new_tag_after[k] >= 0 && new_tag_after[k] <= SharerLimit)
    else
      $error(
          "retire slot %0d: count of tag %0d becomes %0d",
          k,
          retire_mvelim_release_r1[k].tag,
          new_tag_after[k]
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni) !freed_then_shared[k])
    else
      $error(
          "retire slot %0d: freed tag %0d is shared by a later eliminated move",
          k,
          retire_mvelim_release_r1[k].old_tag
      );
  end

  /* verilator lint_on SYNCASYNCNET */

endmodule

bind grt_mvelim grt_mvelim_checker #(
    .NumPhys     (NumPhys),
    .SharedBound (SharedBound),
    .TableEntries(TableEntries)
) u_grt_mvelim_checker (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_ni),
    .mvelim_rename_eliminated_s2 (mvelim_rename_eliminated_s2),
    .mvelim_rename_tag_s2        (mvelim_rename_tag_s2),
    .rename_mvelim_commit_s2     (rename_mvelim_commit_s2),
    .recover_mvelim_checkpoint_s2(recover_mvelim_checkpoint_s2),
    .recover_mvelim_restore_ex   (recover_mvelim_restore_ex),
    .recover_mvelim_flush_r2     (recover_mvelim_flush_r2),
    .recover_mvelim_rewind_wk    (recover_mvelim_rewind_wk),
    .retire_mvelim_release_r1    (retire_mvelim_release_r1),
    .mvelim_retire_free_r1       (mvelim_retire_free_r1),
    .candidate                   (candidate),
    .shared_valid_q              (shared_valid_q),
    .shared_q                    (shared_q),
    .queue_q                     (queue_q),
    .head_q                      (head_q),
    .tail_q                      (tail_q),
    .checkpoint_tail_q           (checkpoint_tail_q)
);
