// Checkpoint allocation and recovery sequencing

module grt_recover
  import grt_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // S2 checkpoint allocation
    input  logic                  [        DecodeWidth-1:0] rename_recover_request_s2,
    input  logic                                            rename_recover_commit_s2,
    output logic                  [        DecodeWidth-1:0] recover_rename_checkpoint_valid_s2,
    output grt_checkpoint_t       [        DecodeWidth-1:0] recover_rename_checkpoint_s2,
    output grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    output grt_checkpoint_count_t                           recover_steer_free_s1,
    // Branch unit and reorder buffer
    input  grt_checkpoint_ref_t   [       ResolveWidth-1:0] branch_recover_resolve_ex,
    input  grt_redirect_t                                   branch_recover_redirect_ex,
    input  logic                                            rob_recover_flush_rt,
    input  grt_rob_entry_t        [          WalkWidth-1:0] rob_recover_walk_wk,
    input  logic                                            rob_recover_walk_done_wk,
    // Recovery actions
    output grt_checkpoint_ref_t                             recover_map_restore_ex,
    output logic                                            recover_map_flush_r2,
    output grt_rob_entry_t        [          WalkWidth-1:0] recover_map_walk_wk,
    output grt_retire_count_t     [         NumDomains-1:0] recover_free_rewind_wk,
    output grt_retire_count_t     [         NumDomains-1:0] recover_mvelim_rewind_wk,
    output logic                                            recover_rename_kill_ex,
    output logic                                            recover_rename_hold_ex
);

  localparam int unsigned NumPairs = NumCheckpoints * (NumCheckpoints - 1) / 2;

  // Position of the age bit of checkpoints first < second
  function automatic int unsigned pair_index(int unsigned first, int unsigned second);
    return first * NumCheckpoints - first * (first + 1) / 2 + second - first - 1;
  endfunction

  // Checkpoint state
  logic                  [     NumCheckpoints-1:0]                     checkpoint_valid_q;
  logic                  [     NumCheckpoints-1:0]                     checkpoint_valid_d;
  logic                                                                checkpoint_update;
  logic                  [           NumPairs-1:0]                     age_first_q;
  logic                  [           NumPairs-1:0]                     age_first_d;
  logic                  [           NumPairs-1:0]                     age_update;
  logic                  [     NumCheckpoints-1:0][NumCheckpoints-1:0] older;
  grt_checkpoint_count_t                                               free_count_d;

  // Free checkpoints and requests
  grt_checkpoint_count_t                                               free_seen;
  logic                  [CheckpointsPerGroup-1:0]                     pick_valid;
  grt_checkpoint_t       [CheckpointsPerGroup-1:0]                     pick;
  grt_group_count_t                                                    request_seen;
  grt_group_count_t      [        DecodeWidth-1:0]                     request_rank;
  logic                  [CheckpointsPerGroup-1:0]                     group_valid;
  grt_slot_t             [CheckpointsPerGroup-1:0]                     group_slot;
  logic                  [     NumCheckpoints-1:0]                     checkpoint_alloc;

  // Release
  logic                                                                redirect_restore;
  logic                  [     NumCheckpoints-1:0]                     redirect_release;
  logic                  [     NumCheckpoints-1:0]                     checkpoint_release;

  // Flush pipeline
  logic                                                                flush_r1_q;
  logic                                                                flush_r2_q;

  // Walk
  logic                                                                redirect_walk;
  logic                                                                walking_q;
  logic                                                                walking_d;
  logic                                                                walk_beat;
  logic                  [          WalkWidth-1:0][    NumDomains-1:0] walk_dest;
  logic                  [          WalkWidth-1:0][    NumDomains-1:0] walk_alloc;
  logic                  [          WalkWidth-1:0][    NumDomains-1:0] walk_elim;
  logic                  [     NumCheckpoints-1:0]                     walk_release;

  // Expand the age triangle
  // Only one bit per pair is stored. Among live checkpoints the order is total, so the
  // mirrored entry is its complement. Entries that involve a free checkpoint are stale.
  always_comb begin
    for (int unsigned row = 0; row < NumCheckpoints; row++) begin
      for (int unsigned column = 0; column < NumCheckpoints; column++) begin
        if (column < row) begin
          older[row][column] = age_first_q[pair_index(column, row)];
        end else if (column > row) begin
          older[row][column] = !age_first_q[pair_index(row, column)];
        end else begin
          older[row][column] = 1'b0;
        end
      end
    end
  end

  // Find free checkpoints, lowest index first
  always_comb begin
    free_seen  = '0;
    pick_valid = '0;
    pick       = '0;
    for (int unsigned index = 0; index < NumCheckpoints; index++) begin
      if (!checkpoint_valid_q[index]) begin
        for (int unsigned alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin
          if (free_seen == grt_checkpoint_count_t'(alloc)) begin
            pick_valid[alloc] = 1'b1;
            pick[alloc]       = grt_checkpoint_t'(index);
          end
        end
        free_seen = free_seen + 1'b1;
      end
    end
  end

  // Rank requesting slots
  always_comb begin
    request_seen = '0;
    group_valid  = '0;
    group_slot   = '0;
    for (int unsigned slot = 0; slot < DecodeWidth; slot++) begin
      request_rank[slot] = request_seen;
      if (rename_recover_request_s2[slot]) begin
        for (int unsigned alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin
          if (request_seen == grt_group_count_t'(alloc)) begin
            group_valid[alloc] = 1'b1;
            group_slot[alloc]  = grt_slot_t'(slot);
          end
        end
        request_seen = request_seen + 1'b1;
      end
    end
  end

  // Grant checkpoints to slots
  always_comb begin
    for (int unsigned slot = 0; slot < DecodeWidth; slot++) begin
      recover_rename_checkpoint_valid_s2[slot] = 1'b0;
      recover_rename_checkpoint_s2[slot]       = '0;
      for (int unsigned alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin
        if (request_rank[slot] == grt_group_count_t'(alloc)) begin
          recover_rename_checkpoint_valid_s2[slot] = rename_recover_request_s2[slot]
                                                     && pick_valid[alloc];
          recover_rename_checkpoint_s2[slot] = pick[alloc];
        end
      end
    end
  end

  // Drive checkpoint writes
  always_comb begin
    checkpoint_alloc = '0;
    for (int unsigned alloc = 0; alloc < CheckpointsPerGroup; alloc++) begin
      recover_map_checkpoint_s2[alloc].valid = rename_recover_commit_s2 && group_valid[alloc]
                                               && pick_valid[alloc];
      recover_map_checkpoint_s2[alloc].checkpoint = pick[alloc];
      recover_map_checkpoint_s2[alloc].slot = group_slot[alloc];
      if (recover_map_checkpoint_s2[alloc].valid) begin
        checkpoint_alloc[pick[alloc]] = 1'b1;
      end
    end
  end

  // Order new checkpoints
  // Picks rise with slot order, so of two checkpoints allocated in one group the lower
  // index is the older one. A new checkpoint is younger than every live one.
  always_comb begin
    for (int unsigned first = 0; first < NumCheckpoints; first++) begin
      for (int unsigned second = first + 1; second < NumCheckpoints; second++) begin
        age_update[pair_index(first, second)] = checkpoint_alloc[first] || checkpoint_alloc[second];
        age_first_d[pair_index(first, second)] = checkpoint_alloc[second] &&
            (checkpoint_valid_q[first] || checkpoint_alloc[first]);
      end
    end
  end

  // Split the redirect into restore and walk
  assign redirect_restore = branch_recover_redirect_ex.valid
                            && branch_recover_redirect_ex.checkpoint_valid
                            && !rob_recover_flush_rt;
  assign redirect_walk = branch_recover_redirect_ex.valid
                         && !branch_recover_redirect_ex.checkpoint_valid
                         && !rob_recover_flush_rt;

  assign recover_map_restore_ex.valid = redirect_restore;
  assign recover_map_restore_ex.checkpoint = branch_recover_redirect_ex.checkpoint;

  // Release resolved, squashed and flushed checkpoints
  always_comb begin
    redirect_release = '0;
    for (int unsigned index = 0; index < NumCheckpoints; index++) begin
      redirect_release[index] = older[index][branch_recover_redirect_ex.checkpoint]
                                || (grt_checkpoint_t'(index)
                                    == branch_recover_redirect_ex.checkpoint);
    end

    checkpoint_release = '0;
    for (int unsigned port = 0; port < ResolveWidth; port++) begin
      if (branch_recover_resolve_ex[port].valid) begin
        checkpoint_release[branch_recover_resolve_ex[port].checkpoint] = 1'b1;
      end
    end
    if (redirect_restore) begin
      checkpoint_release = checkpoint_release | redirect_release;
    end
    checkpoint_release = checkpoint_release | walk_release;
    if (rob_recover_flush_rt) begin
      checkpoint_release = '1;
    end

    checkpoint_valid_d = (checkpoint_valid_q | checkpoint_alloc) & ~checkpoint_release;
    checkpoint_update  = |{checkpoint_alloc, checkpoint_release};
  end

  // Count free checkpoints
  always_comb begin
    free_count_d = '0;
    for (int unsigned index = 0; index < NumCheckpoints; index++) begin
      free_count_d = free_count_d + grt_checkpoint_count_t'(!checkpoint_valid_d[index]);
    end
  end

  // Register checkpoint state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checkpoint_valid_q    <= '0;
      recover_steer_free_s1 <= grt_checkpoint_count_t'(NumCheckpoints);
    end else if (checkpoint_update) begin
      checkpoint_valid_q    <= checkpoint_valid_d;
      recover_steer_free_s1 <= free_count_d;
    end
  end

  // Register age bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_first_q <= '0;
    end else begin
      for (int unsigned pair = 0; pair < NumPairs; pair++) begin
        if (age_update[pair]) begin
          age_first_q[pair] <= age_first_d[pair];
        end
      end
    end
  end

  // Delay the flush
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_r1_q <= 1'b0;
      flush_r2_q <= 1'b0;
    end else begin
      flush_r1_q <= rob_recover_flush_rt;
      flush_r2_q <= flush_r1_q;
    end
  end

  // Apply beats while walking
  // A restore or flush in the same cycle drops the beat, because it sets maps and heads
  // outright. The done of a cycle with a further redirect is ignored, since the walk
  // goes on down to the older branch.
  assign walk_beat = walking_q && !rob_recover_flush_rt && !redirect_restore;
  assign walking_d = redirect_walk || (walk_beat && !rob_recover_walk_done_wk);

  // Register the walk state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
    end else begin
      walking_q <= walking_d;
    end
  end

  // Classify walk entries
  always_comb begin
    for (int unsigned entry = 0; entry < WalkWidth; entry++) begin
      for (int unsigned domain = 0; domain < NumDomains; domain++) begin
        walk_dest[entry][domain] = rob_recover_walk_wk[entry].valid
                                   && rob_recover_walk_wk[entry].dest.valid
                                   && (rob_recover_walk_wk[entry].dest.domain
                                       == grt_domain_e'(domain));
        walk_alloc[entry][domain] = walk_dest[entry][domain]
                                    && !rob_recover_walk_wk[entry].eliminated;
        walk_elim[entry][domain] = walk_dest[entry][domain]
                                   && rob_recover_walk_wk[entry].eliminated;
      end
    end
  end

  // Count walked allocations and eliminations
  // The counts are formed from the raw entries and gated last, to keep the redirect and
  // flush off the adder path.
  always_comb begin
    for (int unsigned domain = 0; domain < NumDomains; domain++) begin
      recover_free_rewind_wk[domain]   = '0;
      recover_mvelim_rewind_wk[domain] = '0;
      for (int unsigned entry = 0; entry < WalkWidth; entry++) begin
        recover_free_rewind_wk[domain] = recover_free_rewind_wk[domain]
                                         + grt_retire_count_t'(walk_alloc[entry][domain]);
        recover_mvelim_rewind_wk[domain] = recover_mvelim_rewind_wk[domain]
                                           + grt_retire_count_t'(walk_elim[entry][domain]);
      end
      if (!walk_beat) begin
        recover_free_rewind_wk[domain]   = '0;
        recover_mvelim_rewind_wk[domain] = '0;
      end
    end
  end

  // Pass entries to the maps
  always_comb begin
    for (int unsigned entry = 0; entry < WalkWidth; entry++) begin
      recover_map_walk_wk[entry]       = rob_recover_walk_wk[entry];
      recover_map_walk_wk[entry].valid = walk_beat && rob_recover_walk_wk[entry].valid;
    end
  end

  // Release checkpoints of walked branches
  always_comb begin
    walk_release = '0;
    for (int unsigned entry = 0; entry < WalkWidth; entry++) begin
      if (recover_map_walk_wk[entry].valid && recover_map_walk_wk[entry].checkpoint_valid) begin
        walk_release[recover_map_walk_wk[entry].checkpoint] = 1'b1;
      end
    end
  end

  // Drive kill and hold
  assign recover_rename_kill_ex = branch_recover_redirect_ex.valid || rob_recover_flush_rt;
  assign recover_rename_hold_ex = recover_rename_kill_ex || walking_q || flush_r1_q || flush_r2_q;
  assign recover_map_flush_r2   = flush_r2_q;

endmodule
