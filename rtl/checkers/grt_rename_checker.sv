// Rename port and pipeline checker

module grt_rename_checker
  import grt_pkg::*;
(
  input logic                                                  clk_i,
  input logic                                                  rst_ni,
  input logic                                                  decode_rename_valid_s1,
  input grt_decode_uop_t     [DecodeWidth-1:0]                 decode_rename_uop_s1,
  input logic                                                  rename_decode_ready_s1,
  input logic                [DecodeWidth-1:0]                 rename_decode_take_s1,
  input logic                [DecodeWidth-1:0]                 decode_slot_valid_s1,
  input logic                [DecodeWidth-1:0]                 rename_taken_s1_q,
  input logic                                                  dispatch_rename_ready_s2,
  input logic                                                  rename_dispatch_advance_s2,
  input logic                                                  rename_dispatch_kill_s2,
  input logic                                                  rename_dispatch_valid_s3,
  input grt_rename_uop_t     [DecodeWidth-1:0]                 rename_dispatch_uop_s3,
  input logic                                                  rename_valid_s2_q,
  input grt_rename_uop_t     [DecodeWidth-1:0]                 rename_uop_s2,
  input logic                [ NumDomains-1:0][DecodeWidth-1:0] rename_alloc_s2,
  input grt_tag_t            [ NumDomains-1:0][DecodeWidth-1:0] free_rename_tag_s2,
  input grt_wakeup_t         [ NumDomains-1:0][WakeupWidth-1:0] exec_rename_wakeup_wb,
  input grt_checkpoint_ref_t [ResolveWidth-1:0]                branch_rename_resolve_ex,
  input grt_redirect_t                                         branch_rename_redirect_ex,
  input grt_rob_entry_t      [RetireWidth-1:0]                 rob_rename_retire_rt,
  input logic                                                  rob_rename_flush_rt,
  input grt_rob_entry_t      [  WalkWidth-1:0]                 rob_rename_walk_wk,
  input grt_checkpoint_write_t [CheckpointsPerGroup-1:0]       recover_map_checkpoint_s2,
  input grt_checkpoint_ref_t                                   recover_map_restore_ex,
  input grt_rob_entry_t      [  WalkWidth-1:0]                 recover_map_walk_wk,
  input logic                [ NumDomains-1:0]                 rename_status_stall_s2
);

  localparam int unsigned NumTags = 1 << TagBits;

  logic recovery_ex;
  assign recovery_ex = branch_rename_redirect_ex.valid | rob_rename_flush_rt;

  // Decode hold: a group offered and not finished stays put unless recovery withdraws it
  property p_decode_hold;
    @(posedge clk_i) disable iff (!rst_ni)
    decode_rename_valid_s1 && !rename_decode_ready_s1 && !recovery_ex
    |=> decode_rename_valid_s1 && $stable(decode_rename_uop_s1);
  endproperty
  a_decode_hold : assert property (p_decode_hold);

  // Decode valid slots form a prefix
  a_decode_prefix : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (decode_slot_valid_s1 & (decode_slot_valid_s1 + 1'b1)) == '0);

  // Take only untaken valid slots, in order
  a_take_subset : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rename_decode_take_s1 & ~(decode_slot_valid_s1 & ~rename_taken_s1_q)) == '0);
  a_take_prefix : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((rename_taken_s1_q | rename_decode_take_s1)
      & ((rename_taken_s1_q | rename_decode_take_s1) + 1'b1)) == '0);
  a_ready_takes_rest : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rename_decode_ready_s1 |-> decode_rename_valid_s1 && rename_decode_take_s1 != '0
      && (rename_taken_s1_q | rename_decode_take_s1) == decode_slot_valid_s1);

  // Recovery takes nothing, drops S2 and forgets taken slots
  a_kill_no_take : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recovery_ex |-> rename_decode_take_s1 == '0 && !rename_decode_ready_s1
      && !rename_dispatch_advance_s2 && rename_dispatch_kill_s2);
  a_kill_forgets : assert property (@(posedge clk_i) disable iff (!rst_ni)
    recovery_ex |=> rename_taken_s1_q == '0 && !rename_valid_s2_q);

  // Output presented for exactly one cycle per advance
  a_one_cycle_output : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rename_dispatch_valid_s3 == $past(rename_dispatch_advance_s2));
  a_advance_needs_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rename_dispatch_advance_s2 |-> rename_valid_s2_q && dispatch_rename_ready_s2);
  a_stall_needs_group : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rename_status_stall_s2 != '0 |-> rename_valid_s2_q);

  // Tags allocated and not yet retired or squashed
  logic [NumDomains-1:0][NumTags-1:0] inflight_q;
  logic [NumCheckpoints-1:0][NumDomains-1:0][NumTags-1:0] younger_alloc_q;
  logic [NumDomains-1:0][NumTags-1:0] group_alloc;
  logic [CheckpointsPerGroup-1:0][NumDomains-1:0][NumTags-1:0] after_slot_alloc;

  always_comb begin
    group_alloc = '0;
    after_slot_alloc = '0;
    for (int domain = 0; domain < NumDomains; domain++) begin
      for (int slot = 0; slot < DecodeWidth; slot++) begin
        if (rename_dispatch_advance_s2 && rename_alloc_s2[domain][slot]) begin
          group_alloc[domain][free_rename_tag_s2[domain][slot]] = 1'b1;
          for (int port = 0; port < CheckpointsPerGroup; port++) begin
            if (slot > int'(recover_map_checkpoint_s2[port].slot)) begin
              after_slot_alloc[port][domain][free_rename_tag_s2[domain][slot]] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      younger_alloc_q <= '0;
    end else begin
      for (int checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
        younger_alloc_q[checkpoint] <= younger_alloc_q[checkpoint] | group_alloc;
      end
      for (int port = 0; port < CheckpointsPerGroup; port++) begin
        if (recover_map_checkpoint_s2[port].valid) begin
          younger_alloc_q[recover_map_checkpoint_s2[port].checkpoint] <= after_slot_alloc[port];
        end
      end

      inflight_q <= inflight_q | group_alloc;
      for (int entry = 0; entry < RetireWidth; entry++) begin
        if (rob_rename_retire_rt[entry].valid && rob_rename_retire_rt[entry].dest.valid
            && !rob_rename_retire_rt[entry].eliminated) begin
          inflight_q[rob_rename_retire_rt[entry].dest.domain][rob_rename_retire_rt[entry].dest.tag]
              <= 1'b0;
        end
      end
      for (int entry = 0; entry < WalkWidth; entry++) begin
        if (recover_map_walk_wk[entry].valid && recover_map_walk_wk[entry].dest.valid
            && !recover_map_walk_wk[entry].eliminated) begin
          inflight_q[recover_map_walk_wk[entry].dest.domain][recover_map_walk_wk[entry].dest.tag]
              <= 1'b0;
        end
      end
      if (rob_rename_flush_rt) begin
        inflight_q <= '0;
      end else if (recover_map_restore_ex.valid) begin
        inflight_q <= inflight_q & ~younger_alloc_q[recover_map_restore_ex.checkpoint];
      end
    end
  end

  // No wakeup for a squashed micro-op after the recovery cycle
  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_wakeup
    for (genvar port = 0; port < WakeupWidth; port++) begin : g_port
      a_wakeup_inflight : assert property (@(posedge clk_i) disable iff (!rst_ni)
        exec_rename_wakeup_wb[domain][port].valid
        |-> inflight_q[domain][exec_rename_wakeup_wb[domain][port].tag]);
    end
  end

  // Checkpoints held by branches in the window, ordered by allocation
  logic [NumCheckpoints-1:0] held_q;
  int unsigned held_age_q[NumCheckpoints];
  int unsigned next_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      next_age_q <= 0;
      for (int checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
        held_age_q[checkpoint] <= 0;
      end
    end else begin
      for (int port = 0; port < ResolveWidth; port++) begin
        if (branch_rename_resolve_ex[port].valid) begin
          held_q[branch_rename_resolve_ex[port].checkpoint] <= 1'b0;
        end
      end
      for (int entry = 0; entry < WalkWidth; entry++) begin
        if (recover_map_walk_wk[entry].valid && recover_map_walk_wk[entry].checkpoint_valid) begin
          held_q[recover_map_walk_wk[entry].checkpoint] <= 1'b0;
        end
      end
      if (rob_rename_flush_rt) begin
        held_q <= '0;
      end else if (branch_rename_redirect_ex.valid && branch_rename_redirect_ex.checkpoint_valid)
      begin
        for (int checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
          if (held_age_q[checkpoint] >= held_age_q[branch_rename_redirect_ex.checkpoint]) begin
            held_q[checkpoint] <= 1'b0;
          end
        end
      end

      // Allocation never coincides with recovery
      if (rename_dispatch_advance_s2) begin
        automatic int unsigned age = next_age_q;
        for (int slot = 0; slot < DecodeWidth; slot++) begin
          if (rename_uop_s2[slot].valid && rename_uop_s2[slot].checkpoint_valid) begin
            held_q[rename_uop_s2[slot].checkpoint] <= 1'b1;
            held_age_q[rename_uop_s2[slot].checkpoint] <= age;
            age++;
          end
        end
        next_age_q <= age;
      end
    end
  end

  // No resolution or redirect for a squashed branch after the recovery cycle
  for (genvar port = 0; port < ResolveWidth; port++) begin : g_resolve
    a_resolve_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
      branch_rename_resolve_ex[port].valid |-> held_q[branch_rename_resolve_ex[port].checkpoint]);
  end
  a_redirect_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    branch_rename_redirect_ex.valid && branch_rename_redirect_ex.checkpoint_valid
    |-> held_q[branch_rename_redirect_ex.checkpoint]);

  // Allocate only checkpoints not held
  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_allocate
    a_allocate_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_dispatch_advance_s2 && rename_uop_s2[slot].valid && rename_uop_s2[slot].checkpoint_valid
      |-> !held_q[rename_uop_s2[slot].checkpoint]);
  end

  // Tags at the ports lie below their domain's tag count
  // This keeps the top bit of every vector tag low, which the vector map and free list do not store.
  function automatic logic tag_fits(grt_domain_e domain, grt_tag_t tag);
    return int'(domain) < NumDomains && int'(tag) < PhysRegs[domain];
  endfunction

  for (genvar slot = 0; slot < DecodeWidth; slot++) begin : g_output_tags
    a_dest_tags_fit : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rename_dispatch_uop_s3[slot].valid && rename_dispatch_uop_s3[slot].dest.valid
      |-> tag_fits(rename_dispatch_uop_s3[slot].dest.domain, rename_dispatch_uop_s3[slot].dest.tag)
        && tag_fits(rename_dispatch_uop_s3[slot].dest.domain,
                    rename_dispatch_uop_s3[slot].dest.old_tag));
    for (genvar source = 0; source < NumSources; source++) begin : g_source
      a_source_tag_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
        rename_dispatch_uop_s3[slot].valid && rename_dispatch_uop_s3[slot].src[source].valid
        |-> tag_fits(rename_dispatch_uop_s3[slot].src[source].domain,
                     rename_dispatch_uop_s3[slot].src[source].tag));
    end
  end

  for (genvar entry = 0; entry < RetireWidth; entry++) begin : g_retire_tags
    a_retire_tags_fit : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_rename_retire_rt[entry].valid && rob_rename_retire_rt[entry].dest.valid
      |-> tag_fits(rob_rename_retire_rt[entry].dest.domain, rob_rename_retire_rt[entry].dest.tag)
        && tag_fits(rob_rename_retire_rt[entry].dest.domain,
                    rob_rename_retire_rt[entry].dest.old_tag));
  end

  for (genvar entry = 0; entry < WalkWidth; entry++) begin : g_walk_tags
    a_walk_tags_fit : assert property (@(posedge clk_i) disable iff (!rst_ni)
      rob_rename_walk_wk[entry].valid && rob_rename_walk_wk[entry].dest.valid
      |-> tag_fits(rob_rename_walk_wk[entry].dest.domain, rob_rename_walk_wk[entry].dest.tag)
        && tag_fits(rob_rename_walk_wk[entry].dest.domain, rob_rename_walk_wk[entry].dest.old_tag));
  end

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_wakeup_tags
    for (genvar port = 0; port < WakeupWidth; port++) begin : g_port
      a_wakeup_tag_fits : assert property (@(posedge clk_i) disable iff (!rst_ni)
        exec_rename_wakeup_wb[domain][port].valid
        |-> int'(exec_rename_wakeup_wb[domain][port].tag) < PhysRegs[domain]);
    end
  end

endmodule

bind grt_rename grt_rename_checker u_grt_rename_checker (
  .clk_i                    (clk_i),
  .rst_ni                   (rst_ni),
  .decode_rename_valid_s1   (decode_rename_valid_s1),
  .decode_rename_uop_s1     (decode_rename_uop_s1),
  .rename_decode_ready_s1   (rename_decode_ready_s1),
  .rename_decode_take_s1    (rename_decode_take_s1),
  .decode_slot_valid_s1     (decode_slot_valid_s1),
  .rename_taken_s1_q        (rename_taken_s1_q),
  .dispatch_rename_ready_s2 (dispatch_rename_ready_s2),
  .rename_dispatch_advance_s2(rename_dispatch_advance_s2),
  .rename_dispatch_kill_s2  (rename_dispatch_kill_s2),
  .rename_dispatch_valid_s3 (rename_dispatch_valid_s3),
  .rename_dispatch_uop_s3   (rename_dispatch_uop_s3),
  .rename_valid_s2_q        (rename_valid_s2_q),
  .rename_uop_s2            (rename_uop_s2),
  .rename_alloc_s2          (rename_alloc_s2),
  .free_rename_tag_s2       (free_rename_tag_s2),
  .exec_rename_wakeup_wb    (exec_rename_wakeup_wb),
  .branch_rename_resolve_ex (branch_rename_resolve_ex),
  .branch_rename_redirect_ex(branch_rename_redirect_ex),
  .rob_rename_retire_rt     (rob_rename_retire_rt),
  .rob_rename_flush_rt      (rob_rename_flush_rt),
  .rob_rename_walk_wk       (rob_rename_walk_wk),
  .recover_map_checkpoint_s2(recover_map_checkpoint_s2),
  .recover_map_restore_ex   (recover_map_restore_ex),
  .recover_map_walk_wk      (recover_map_walk_wk),
  .rename_status_stall_s2   (rename_status_stall_s2)
);
