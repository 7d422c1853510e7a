// Checkpoint recovery checker

module grt_recover_checker
  import grt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DecodeWidth-1:0] rename_recover_request_s2,
    input logic rename_recover_commit_s2,
    input logic [DecodeWidth-1:0] recover_rename_checkpoint_valid_s2,
    input grt_checkpoint_t [DecodeWidth-1:0] recover_rename_checkpoint_s2,
    input grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    input grt_checkpoint_count_t recover_steer_free_s1,
    input grt_checkpoint_ref_t [ResolveWidth-1:0] branch_recover_resolve_ex,
    input grt_redirect_t branch_recover_redirect_ex,
    input logic rob_recover_flush_rt,
    input grt_checkpoint_ref_t recover_map_restore_ex,
    input logic recover_map_flush_r2,
    input logic recover_rename_kill_ex,
    input logic recover_rename_hold_ex,
    input logic [NumCheckpoints-1:0] checkpoint_valid_q,
    input logic [NumCheckpoints-1:0][NumCheckpoints-1:0] older
);

  localparam grt_group_count_t GrantLimit = grt_group_count_t'(CheckpointsPerGroup);

  logic                  age_order_ok;
  logic                  grant_in_order;
  grt_group_count_t      grant_count;
  grt_checkpoint_count_t free_count;
  logic                  flush_r1;
  logic                  flush_r2;

  // Count grants and free checkpoints
  assign grant_count = grt_group_count_t'($countones(recover_rename_checkpoint_valid_s2));
  assign free_count  = grt_checkpoint_count_t'($countones(~checkpoint_valid_q));

  // Track the flush independently of the design
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_r1 <= 1'b0;
      flush_r2 <= 1'b0;
    end else begin
      flush_r1 <= rob_recover_flush_rt;
      flush_r2 <= flush_r1;
    end
  end

  // Check the age order among live checkpoints
  always_comb begin
    age_order_ok = 1'b1;
    for (int unsigned row = 0; row < NumCheckpoints; row++) begin
      if (checkpoint_valid_q[row]) begin
        if (older[row][row]) begin
          age_order_ok = 1'b0;
        end
        for (int unsigned column = 0; column < NumCheckpoints; column++) begin
          if (checkpoint_valid_q[column] && column != row
              && older[row][column] == older[column][row]) begin
            age_order_ok = 1'b0;
          end
          for (int unsigned third = 0; third < NumCheckpoints; third++) begin
            if (checkpoint_valid_q[column] && checkpoint_valid_q[third]
                && older[row][column] && older[column][third] && !older[row][third]) begin
              age_order_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // Check that grants follow slot order
  always_comb begin
    grant_in_order = 1'b1;
    for (int unsigned slot = 0; slot < DecodeWidth; slot++) begin
      for (int unsigned later = slot + 1; later < DecodeWidth; later++) begin
        if (rename_recover_request_s2[slot] && !recover_rename_checkpoint_valid_s2[slot]
            && recover_rename_checkpoint_valid_s2[later]) begin
          grant_in_order = 1'b0;
        end
      end
    end
  end

  // Check the branch unit port
  for (genvar port = 0; port < ResolveWidth; port++) begin : g_resolve
    // A late resolution of a squashed branch names a released checkpoint
    a_resolve_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_recover_resolve_ex[port].valid
      |-> checkpoint_valid_q[branch_recover_resolve_ex[port].checkpoint]);

    a_resolve_redirect_distinct :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_recover_resolve_ex[port].valid && branch_recover_redirect_ex.valid
      && branch_recover_redirect_ex.checkpoint_valid
      |-> branch_recover_resolve_ex[port].checkpoint != branch_recover_redirect_ex.checkpoint);

    for (genvar other = port + 1; other < ResolveWidth; other++) begin : g_other
      a_resolve_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        branch_recover_resolve_ex[port].valid && branch_recover_resolve_ex[other].valid
        |-> branch_recover_resolve_ex[port].checkpoint
            != branch_recover_resolve_ex[other].checkpoint);
    end
  end

  a_redirect_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    branch_recover_redirect_ex.valid && branch_recover_redirect_ex.checkpoint_valid
    |-> checkpoint_valid_q[branch_recover_redirect_ex.checkpoint]);

  // The walk is not built yet, so the reorder buffer must turn a mispredict without a
  // checkpoint into a flush.
  a_redirect_checkpoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    branch_recover_redirect_ex.valid |-> branch_recover_redirect_ex.checkpoint_valid);

  // Check allocation
  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
    a_grant_request :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_rename_checkpoint_valid_s2[slot] |-> rename_recover_request_s2[slot]);

    a_grant_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_rename_checkpoint_valid_s2[slot]
      |-> !checkpoint_valid_q[recover_rename_checkpoint_s2[slot]]);

    for (genvar later = slot + 1; later < DecodeWidth; later++) begin : g_later
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        recover_rename_checkpoint_valid_s2[slot] && recover_rename_checkpoint_valid_s2[later]
        |-> recover_rename_checkpoint_s2[slot] != recover_rename_checkpoint_s2[later]);
    end
  end

  for (genvar alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin : g_write
    a_write_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_map_checkpoint_s2[alloc].valid
      |-> !checkpoint_valid_q[recover_map_checkpoint_s2[alloc].checkpoint]);

    a_write_matches_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recover_map_checkpoint_s2[alloc].valid
      |-> recover_rename_checkpoint_valid_s2[recover_map_checkpoint_s2[alloc].slot]
          && recover_rename_checkpoint_s2[recover_map_checkpoint_s2[alloc].slot]
             == recover_map_checkpoint_s2[alloc].checkpoint);
  end

  a_grant_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_count <= GrantLimit);

  a_grant_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_in_order);

  a_commit_not_killed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(rename_recover_commit_s2 && recover_rename_kill_ex));

  // Check checkpoint state
  a_age_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) age_order_ok);

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recover_steer_free_s1 == free_count);

  // Check recovery sequencing
  a_restore_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    recover_map_restore_ex.valid
    |-> branch_recover_redirect_ex.valid && branch_recover_redirect_ex.checkpoint_valid
        && recover_map_restore_ex.checkpoint == branch_recover_redirect_ex.checkpoint);

  a_flush_over_redirect :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rob_recover_flush_rt |-> !recover_map_restore_ex.valid);

  a_flush_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    flush_r1 || flush_r2 |-> recover_rename_hold_ex);

  a_flush_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recover_map_flush_r2 == flush_r2);

endmodule

bind grt_recover grt_recover_checker u_grt_recover_checker (
    .clk_i                             (clk_i),
    .rst_ni                            (rst_ni),
    .rename_recover_request_s2         (rename_recover_request_s2),
    .rename_recover_commit_s2          (rename_recover_commit_s2),
    .recover_rename_checkpoint_valid_s2(recover_rename_checkpoint_valid_s2),
    .recover_rename_checkpoint_s2      (recover_rename_checkpoint_s2),
    .recover_map_checkpoint_s2         (recover_map_checkpoint_s2),
    .recover_steer_free_s1             (recover_steer_free_s1),
    .branch_recover_resolve_ex         (branch_recover_resolve_ex),
    .branch_recover_redirect_ex        (branch_recover_redirect_ex),
    .rob_recover_flush_rt              (rob_recover_flush_rt),
    .recover_map_restore_ex            (recover_map_restore_ex),
    .recover_map_flush_r2              (recover_map_flush_r2),
    .recover_rename_kill_ex            (recover_rename_kill_ex),
    .recover_rename_hold_ex            (recover_rename_hold_ex),
    .checkpoint_valid_q                (checkpoint_valid_q),
    .older                             (older)
);
