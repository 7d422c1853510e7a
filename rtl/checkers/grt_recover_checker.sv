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
    input grt_rob_entry_t [WalkWidth-1:0] rob_recover_walk_wk,
    input logic rob_recover_walk_done_wk,
    input grt_checkpoint_ref_t recover_map_restore_ex,
    input logic recover_map_flush_r2,
    input grt_rob_entry_t [WalkWidth-1:0] recover_map_walk_wk,
    input grt_retire_count_t [NumDomains-1:0] recover_free_rewind_wk,
    input grt_retire_count_t [NumDomains-1:0] recover_mvelim_rewind_wk,
    input logic recover_rename_kill_ex,
    input logic recover_rename_hold_ex,
    input logic [NumCheckpoints-1:0] checkpoint_valid_q,
    input logic [NumCheckpoints-1:0][NumCheckpoints-1:0] older,
    input logic walking_q
);

  localparam grt_group_count_t GrantLimit = grt_group_count_t'(CheckpointsPerGroup);

  // Copy the reset for disable iff
  // Lint otherwise reports rst_ni as flopped both synchronously and asynchronously.
  logic reset_active;

  assign reset_active = !rst_ni;

  logic                  age_order_ok;
  logic                  grant_in_order;
  grt_group_count_t      grant_count;
  grt_checkpoint_count_t free_count;
  logic                  flush_r1;
  logic                  flush_r2;

  // Walk reference
  logic                  walk_expected;
  logic                  redirect_last;
  logic                  beat_expected;
  logic                  walk_present;
  int unsigned           rewind_total;
  int unsigned           free_expected  [NumDomains];
  int unsigned           mvelim_expected[NumDomains];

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

  // Track the walk independently of the design
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_expected <= 1'b0;
      redirect_last <= 1'b0;
    end else begin
      redirect_last <= branch_recover_redirect_ex.valid;
      if (rob_recover_flush_rt) begin
        walk_expected <= 1'b0;
      end else if (branch_recover_redirect_ex.valid) begin
        walk_expected <= !branch_recover_redirect_ex.checkpoint_valid;
      end else if (rob_recover_walk_done_wk) begin
        walk_expected <= 1'b0;
      end
    end
  end

  assign beat_expected = walk_expected && !rob_recover_flush_rt
                         && !(branch_recover_redirect_ex.valid
                              && branch_recover_redirect_ex.checkpoint_valid);

  // Count the beat by domain
  always_comb begin
    walk_present = 1'b0;
    rewind_total = 0;
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      free_expected[domain]   = 0;
      mvelim_expected[domain] = 0;
    end
    for (int entry = 0; entry < int'(WalkWidth); entry++) begin
      walk_present = walk_present || rob_recover_walk_wk[entry].valid;
    end
    for (int domain = 0; domain < int'(NumDomains); domain++) begin
      for (int entry = 0; entry < int'(WalkWidth); entry++) begin
        if (beat_expected && rob_recover_walk_wk[entry].valid
            && rob_recover_walk_wk[entry].dest.valid
            && int'(rob_recover_walk_wk[entry].dest.domain) == domain) begin
          if (rob_recover_walk_wk[entry].eliminated) begin
            mvelim_expected[domain]++;
          end else begin
            free_expected[domain]++;
          end
        end
      end
      rewind_total += int'(recover_free_rewind_wk[domain]) + int'(recover_mvelim_rewind_wk[domain]);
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
    assert property (@(posedge clk_i) disable iff (reset_active)
      branch_recover_resolve_ex[port].valid
      |-> checkpoint_valid_q[branch_recover_resolve_ex[port].checkpoint]);

    a_resolve_redirect_distinct :
    assert property (@(posedge clk_i) disable iff (reset_active)
      branch_recover_resolve_ex[port].valid && branch_recover_redirect_ex.valid
      && branch_recover_redirect_ex.checkpoint_valid
      |-> branch_recover_resolve_ex[port].checkpoint != branch_recover_redirect_ex.checkpoint);

    for (genvar other = port + 1; other < ResolveWidth; other++) begin : g_other
      a_resolve_distinct :
      assert property (@(posedge clk_i) disable iff (reset_active)
        branch_recover_resolve_ex[port].valid && branch_recover_resolve_ex[other].valid
        |-> branch_recover_resolve_ex[port].checkpoint
            != branch_recover_resolve_ex[other].checkpoint);
    end
  end

  a_redirect_live :
  assert property (@(posedge clk_i) disable iff (reset_active)
    branch_recover_redirect_ex.valid && branch_recover_redirect_ex.checkpoint_valid
    |-> checkpoint_valid_q[branch_recover_redirect_ex.checkpoint]);

  // Check allocation
  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_slot
    a_grant_request :
    assert property (@(posedge clk_i) disable iff (reset_active)
      recover_rename_checkpoint_valid_s2[slot] |-> rename_recover_request_s2[slot]);

    a_grant_free :
    assert property (@(posedge clk_i) disable iff (reset_active)
      recover_rename_checkpoint_valid_s2[slot]
      |-> !checkpoint_valid_q[recover_rename_checkpoint_s2[slot]]);

    for (genvar later = slot + 1; later < DecodeWidth; later++) begin : g_later
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (reset_active)
        recover_rename_checkpoint_valid_s2[slot] && recover_rename_checkpoint_valid_s2[later]
        |-> recover_rename_checkpoint_s2[slot] != recover_rename_checkpoint_s2[later]);
    end
  end

  for (genvar alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin : g_write
    a_write_free :
    assert property (@(posedge clk_i) disable iff (reset_active)
      recover_map_checkpoint_s2[alloc].valid
      |-> !checkpoint_valid_q[recover_map_checkpoint_s2[alloc].checkpoint]);

    a_write_matches_grant :
    assert property (@(posedge clk_i) disable iff (reset_active)
      recover_map_checkpoint_s2[alloc].valid
      |-> recover_rename_checkpoint_valid_s2[recover_map_checkpoint_s2[alloc].slot]
          && recover_rename_checkpoint_s2[recover_map_checkpoint_s2[alloc].slot]
             == recover_map_checkpoint_s2[alloc].checkpoint);
  end

  a_grant_limit :
  assert property (@(posedge clk_i) disable iff (reset_active) grant_count <= GrantLimit);

  a_grant_order :
  assert property (@(posedge clk_i) disable iff (reset_active) grant_in_order);

  a_commit_not_killed :
  assert property (@(posedge clk_i) disable iff (reset_active)
    !(rename_recover_commit_s2 && recover_rename_kill_ex));

  // Check checkpoint state
  a_age_order :
  assert property (@(posedge clk_i) disable iff (reset_active) age_order_ok);

  a_free_count :
  assert property (@(posedge clk_i) disable iff (reset_active) recover_steer_free_s1 == free_count);

  // Check recovery sequencing
  a_restore_source :
  assert property (@(posedge clk_i) disable iff (reset_active)
    recover_map_restore_ex.valid
    |-> branch_recover_redirect_ex.valid && branch_recover_redirect_ex.checkpoint_valid
        && recover_map_restore_ex.checkpoint == branch_recover_redirect_ex.checkpoint);

  a_flush_over_redirect :
  assert property (@(posedge clk_i) disable iff (reset_active)
    rob_recover_flush_rt |-> !recover_map_restore_ex.valid);

  a_flush_hold :
  assert property (@(posedge clk_i) disable iff (reset_active)
    flush_r1 || flush_r2 |-> recover_rename_hold_ex);

  a_flush_copy :
  assert property (@(posedge clk_i) disable iff (reset_active) recover_map_flush_r2 == flush_r2);

  // Check the reorder buffer walk port
  a_walk_beat_window :
  assert property (@(posedge clk_i) disable iff (reset_active) walk_present |-> walk_expected);

  a_walk_done_window :
  assert property (@(posedge clk_i) disable iff (reset_active)
    rob_recover_walk_done_wk |-> walk_expected || redirect_last);

  a_walk_no_alloc :
  assert property (@(posedge clk_i) disable iff (reset_active)
    walk_expected |-> !rename_recover_commit_s2);

  // A walked branch can name a free checkpoint, because it may have resolved before the
  // redirect and its checkpoint may since have gone to a younger branch that is walked too.
  for (genvar entry = 0; entry < WalkWidth; entry++) begin : g_walk
    a_walk_entry :
    assert property (@(posedge clk_i) disable iff (reset_active)
      recover_map_walk_wk[entry].valid
      == (beat_expected && rob_recover_walk_wk[entry].valid));

    // A walked branch gives its checkpoint back
    a_walk_release :
    assert property (@(posedge clk_i) disable iff (reset_active)
      beat_expected && rob_recover_walk_wk[entry].valid
      && rob_recover_walk_wk[entry].checkpoint_valid
      |=> !checkpoint_valid_q[$past(
        rob_recover_walk_wk[entry].checkpoint
    )]);
  end

  // Check the walk state and its actions
  a_walk_state :
  assert property (@(posedge clk_i) disable iff (reset_active) walking_q == walk_expected);

  a_walk_hold :
  assert property (@(posedge clk_i) disable iff (reset_active)
    walk_expected |-> recover_rename_hold_ex);

  a_walk_width :
  assert property (@(posedge clk_i) disable iff (reset_active) rewind_total <= int'(WalkWidth));

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_rewind
    a_free_rewind :
    assert property (@(posedge clk_i) disable iff (reset_active)
      int'(recover_free_rewind_wk[domain]) == free_expected[domain]);

    a_mvelim_rewind :
    assert property (@(posedge clk_i) disable iff (reset_active)
      int'(recover_mvelim_rewind_wk[domain]) == mvelim_expected[domain]);
  end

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
    .rob_recover_walk_wk               (rob_recover_walk_wk),
    .rob_recover_walk_done_wk          (rob_recover_walk_done_wk),
    .recover_map_restore_ex            (recover_map_restore_ex),
    .recover_map_flush_r2              (recover_map_flush_r2),
    .recover_map_walk_wk               (recover_map_walk_wk),
    .recover_free_rewind_wk            (recover_free_rewind_wk),
    .recover_mvelim_rewind_wk          (recover_mvelim_rewind_wk),
    .recover_rename_kill_ex            (recover_rename_kill_ex),
    .recover_rename_hold_ex            (recover_rename_hold_ex),
    .checkpoint_valid_q                (checkpoint_valid_q),
    .older                             (older),
    .walking_q                         (walking_q)
);
