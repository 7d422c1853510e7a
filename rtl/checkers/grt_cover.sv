// Test plan cover points

module grt_cover
  import grt_pkg::*;
#(
    localparam int unsigned IntCountBits = $clog2(PhysRegs[GRT_DOMAIN_INT] + 1),
    localparam int unsigned QueueBits    = $clog2(ElimQueueDepth),
    localparam int unsigned PointerBits  = QueueBits + 1,
    localparam int unsigned SharerLimit  = 3,
    // Free integer tags that count as plenty, four full groups
    localparam int unsigned IntPlenty    = 4 * DecodeWidth
) (
    input logic clk_i,
    input logic rst_ni,
    // Ports
    input logic decode_rename_valid_s1,
    input grt_decode_uop_t [DecodeWidth-1:0] decode_rename_uop_s1,
    input logic rename_decode_ready_s1,
    input logic [DecodeWidth-1:0] rename_decode_take_s1,
    input logic rename_dispatch_advance_s2,
    input logic branch_redirect_valid_ex,
    input logic branch_redirect_checkpoint_ex,
    input grt_rob_entry_t [RetireWidth-1:0] rob_rename_retire_rt,
    input logic rob_rename_flush_rt,
    input grt_rob_entry_t [WalkWidth-1:0] rob_rename_walk_wk,
    input logic rob_rename_walk_done_wk,
    input logic [NumDomains-1:0] rename_status_stall_s2,
    // Pipeline
    input logic [DecodeWidth-1:0] rename_taken_s1_q,
    input logic rename_valid_s2_q,
    input grt_steer_group_t rename_group_s2_q,
    input grt_rename_uop_t [DecodeWidth-1:0] rename_uop_s2,
    // Unit boundaries
    input logic [IntCountBits-1:0] int_free_count,
    input logic [NumDomains-1:0][DecodeWidth-1:0] mvelim_rename_eliminated_s2,
    input grt_tag_t [NumDomains-1:0][DecodeWidth-1:0] mvelim_rename_tag_s2,
    input logic [DecodeWidth-1:0] rename_request_s2,
    input logic [DecodeWidth-1:0] recover_rename_checkpoint_valid_s2,
    input grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_map_checkpoint_s2,
    input grt_checkpoint_count_t recover_steer_free_s1,
    input grt_checkpoint_ref_t recover_map_restore_ex,
    input logic recover_map_flush_r2,
    input grt_retire_count_t [NumDomains-1:0] recover_mvelim_rewind_wk,
    input grt_release_t [NumDomains-1:0][RetireWidth-1:0] retire_mvelim_release_r1,
    input logic [NumDomains-1:0][RetireWidth-1:0] mvelim_retire_free_r1
);

  typedef logic [PointerBits-1:0] pointer_t;

  // ---------------------------------------------------------------------------
  // Requirement corner cases

  // Find six slots that each write the register the slot before wrote and read its tag
  logic chain6_s2;

  always_comb begin
    chain6_s2 = rename_dispatch_advance_s2;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      logic link;
      chain6_s2 &= rename_uop_s2[slot].valid && rename_uop_s2[slot].dest.valid
          && rename_uop_s2[slot].dest.domain == rename_uop_s2[0].dest.domain
          && rename_uop_s2[slot].dest.index == rename_uop_s2[0].dest.index;
      if (slot > 0) begin
        link = 1'b0;
        for (int source = 0; source < NumSources; source++) begin
          link |= rename_uop_s2[slot].src[source].valid
              && rename_uop_s2[slot].src[source].domain == rename_uop_s2[slot].dest.domain
              && rename_uop_s2[slot].src[source].tag == rename_uop_s2[slot-1].dest.tag;
        end
        chain6_s2 &= link;
      end
    end
  end

  c_chain6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) chain6_s2);

  // Redirect with eight retirements and a new group offered
  logic retire_all_rt;

  always_comb begin
    retire_all_rt = 1'b1;
    for (int entry = 0; entry < RetireWidth; entry++) begin
      retire_all_rt &= rob_rename_retire_rt[entry].valid;
    end
  end

  c_redirect_retire_group :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    branch_redirect_valid_ex && retire_all_rt && decode_rename_valid_s1
    && rename_taken_s1_q == '0);

  // Take a single-source micro-op whose source lies in another domain and is written by an
  // earlier slot of its group
  logic cross_move_s1;

  always_comb begin
    cross_move_s1 = 1'b0;
    for (int slot = 1; slot < DecodeWidth; slot++) begin
      grt_operand_t source;
      logic         single;
      source = decode_rename_uop_s1[slot].src[0];
      single = 1'b1;
      for (int other = 1; other < NumSources; other++) begin
        single &= !decode_rename_uop_s1[slot].src[other].valid;
      end
      if (rename_decode_take_s1[slot] && single && !decode_rename_uop_s1[slot].memory
          && decode_rename_uop_s1[slot].dest.valid && source.valid
          && !(decode_rename_uop_s1[slot].dest.domain == GRT_DOMAIN_INT
               && decode_rename_uop_s1[slot].dest.index == '0)
          && source.domain != decode_rename_uop_s1[slot].dest.domain
          && !(source.domain == GRT_DOMAIN_INT && source.index == '0)) begin
        for (int earlier = 0; earlier < slot; earlier++) begin
          cross_move_s1 |= decode_rename_uop_s1[earlier].valid
              && decode_rename_uop_s1[earlier].dest.valid
              && decode_rename_uop_s1[earlier].dest.domain == source.domain
              && decode_rename_uop_s1[earlier].dest.index == source.index;
        end
      end
    end
  end

  c_cross_move_group_source :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cross_move_s1);

  // FP list dry, integer list with plenty of tags, stall on FP only
  c_fp_dry_int_plenty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rename_status_stall_s2 == NumDomains'(1 << GRT_DOMAIN_FP)
    && int_free_count >= IntCountBits'(IntPlenty));

  // ---------------------------------------------------------------------------
  // Splits and checkpoints

  // Count FP lookups and checkpointing branches of the part taken and of the slot after it
  logic        [DecodeWidth-1:0] taken_through_s1;
  int unsigned                   fp_lookups_taken;
  int unsigned                   fp_lookups_next;
  int unsigned                   branches_taken;
  logic                          branch_next;
  logic                          next_found;

  always_comb begin
    fp_lookups_taken = 0;
    fp_lookups_next = 0;
    branches_taken = 0;
    branch_next = 1'b0;
    next_found = 1'b0;
    taken_through_s1 = rename_taken_s1_q | rename_decode_take_s1;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      int unsigned fp_sources;
      logic        needs_checkpoint;
      fp_sources = 0;
      for (int source = 0; source < NumSources; source++) begin
        fp_sources += int'(decode_rename_uop_s1[slot].src[source].valid
                           && decode_rename_uop_s1[slot].src[source].domain == GRT_DOMAIN_FP);
      end
      needs_checkpoint =
          decode_rename_uop_s1[slot].branch inside {GRT_BRANCH_COND, GRT_BRANCH_JALR};
      if (rename_decode_take_s1[slot]) begin
        fp_lookups_taken += fp_sources;
        branches_taken += int'(needs_checkpoint);
      end else if (!next_found && decode_rename_uop_s1[slot].valid && !taken_through_s1[slot]) begin
        next_found = 1'b1;
        fp_lookups_next = fp_sources;
        branch_next = needs_checkpoint;
      end
    end
  end

  logic split_s1;
  assign split_s1 = rename_decode_take_s1 != '0 && !rename_decode_ready_s1 && next_found;

  c_split_fp_lookups :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    split_s1 && fp_lookups_taken + fp_lookups_next > MapReadPorts);

  c_split_fourth_branch :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    split_s1 && branches_taken == CheckpointsPerGroup && branch_next
    && recover_steer_free_s1 >= grt_checkpoint_count_t'(CheckpointsPerGroup + 1));

  // Three checkpoints written by one group
  logic three_checkpoints_s2;

  always_comb begin
    three_checkpoints_s2 = rename_dispatch_advance_s2;
    for (int port = 0; port < CheckpointsPerGroup; port++) begin
      three_checkpoints_s2 &= recover_map_checkpoint_s2[port].valid;
    end
  end

  c_three_checkpoints :
  cover property (@(posedge clk_i) disable iff (!rst_ni) three_checkpoints_s2);

  // Every checkpoint held and a branch renamed without one
  c_branch_without_checkpoint :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rename_dispatch_advance_s2 && recover_steer_free_s1 == '0
    && (rename_request_s2 & ~recover_rename_checkpoint_valid_s2) != '0);

  // ---------------------------------------------------------------------------
  // Free lists

  // Stall attributed to one domain only
  c_int_dry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rename_status_stall_s2 == NumDomains'(1 << GRT_DOMAIN_INT));

  c_fp_dry :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rename_status_stall_s2 == NumDomains'(1 << GRT_DOMAIN_FP));

  // ---------------------------------------------------------------------------
  // Walks

  // Follow the walk from the ports
  logic redirect_walk_ex;
  logic redirect_restore_ex;
  logic walking_q;
  logic walk_first_q;
  logic walk_entries_wk;

  assign redirect_walk_ex = branch_redirect_valid_ex
      && !branch_redirect_checkpoint_ex && !rob_rename_flush_rt;
  assign redirect_restore_ex = branch_redirect_valid_ex
      && branch_redirect_checkpoint_ex && !rob_rename_flush_rt;

  always_comb begin
    walk_entries_wk = 1'b0;
    for (int entry = 0; entry < WalkWidth; entry++) begin
      walk_entries_wk |= rob_rename_walk_wk[entry].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      walk_first_q <= 1'b0;
    end else begin
      walking_q <= redirect_walk_ex || (walking_q && !rob_rename_flush_rt && !redirect_restore_ex
          && !rob_rename_walk_done_wk);
      walk_first_q <= redirect_walk_ex;
    end
  end

  c_walk_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    walk_first_q && rob_rename_walk_done_wk && !walk_entries_wk
    && !branch_redirect_valid_ex && !rob_rename_flush_rt);

  c_walk_nested :
  cover property (@(posedge clk_i) disable iff (!rst_ni) walking_q && redirect_walk_ex);

  c_walk_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) walking_q && redirect_restore_ex);

  c_walk_flush :
  cover property (@(posedge clk_i) disable iff (!rst_ni) walking_q && rob_rename_flush_rt);

  // ---------------------------------------------------------------------------
  // Move elimination

  // Follow sharer levels at the unit boundary. Committed counts come from the released entries
  // and freed bits, and queued sharers from a copy of the queue and its pointers.
  logic [NumDomains-1:0] refuse_saturated_s2;
  logic [NumDomains-1:0] refuse_queue_s2;
  logic [NumDomains-1:0] squash_saturated;

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_elim
    if (domain == GRT_DOMAIN_INT || domain == GRT_DOMAIN_FP) begin : g_shadow
      localparam int unsigned NumPhys = PhysRegs[domain];

      logic        [       NumPhys-1:0][1:0] sharers_q;
      logic        [       NumPhys-1:0][1:0] sharers_d;
      grt_tag_t    [ElimQueueDepth-1:0]      queue_tag_q;
      logic        [ElimQueueDepth-1:0]      queue_mark_q;
      pointer_t                              head_q;
      pointer_t                              head_d;
      pointer_t                              tail_q;
      pointer_t                              tail_d;
      pointer_t    [NumCheckpoints-1:0]      checkpoint_tail_q;

      int unsigned                           queue_length;
      int unsigned                           pops;
      logic        [   DecodeWidth-1:0]      saturating;
      int unsigned                           eliminated_count;
      logic                                  refuse_saturated;
      logic                                  refuse_queue;
      logic                                  squashed;

      assign queue_length = int'(pointer_t'(tail_q - head_q));

      // Count live sharers of a tag in the queue
      function automatic int unsigned queued(grt_tag_t tag);
        queued = 0;
        for (int unsigned offset = 0; offset < ElimQueueDepth; offset++) begin
          if (offset < queue_length) begin
            queued += int'(queue_tag_q[QueueBits'(head_q+pointer_t'(offset))] == tag);
          end
        end
      endfunction

      // Classify eliminations, and refusals of candidates whose root is their own source
      always_comb begin
        int unsigned candidates_before;
        eliminated_count = 0;
        candidates_before = 0;
        saturating = '0;
        refuse_saturated = 1'b0;
        refuse_queue = 1'b0;
        for (int slot = 0; slot < DecodeWidth; slot++) begin
          grt_tag_t    tag;
          int unsigned level;
          logic        candidate;
          logic        held_root;
          candidate = rename_valid_s2_q && rename_group_s2_q.slot[slot].valid
              && rename_group_s2_q.slot[slot].move
              && rename_group_s2_q.slot[slot].dest_domain == grt_domain_e'(domain);
          held_root = !rename_group_s2_q.lookup[rename_group_s2_q.slot[slot].src[0].domain]
              [rename_group_s2_q.slot[slot].src[0].port].bypass.group_hit;
          tag = mvelim_rename_eliminated_s2[domain][slot] ? mvelim_rename_tag_s2[domain][slot]
                                                          : rename_uop_s2[slot].src[0].tag;
          level = int'(sharers_q[tag]) + queued(tag);
          for (int earlier = 0; earlier < slot; earlier++) begin
            level += int'(mvelim_rename_eliminated_s2[domain][earlier]
                          && mvelim_rename_tag_s2[domain][earlier] == tag);
          end
          if (candidate && mvelim_rename_eliminated_s2[domain][slot]) begin
            saturating[slot] = level == SharerLimit - 1;
            eliminated_count++;
          end else if (candidate && held_root) begin
            if (level >= SharerLimit) begin
              refuse_saturated = 1'b1;
            end else if (queue_length + candidates_before >= ElimQueueDepth) begin
              refuse_queue = 1'b1;
            end
          end
          candidates_before += int'(candidate);
        end
      end

      // Apply retirements to the committed counts and the queue head
      always_comb begin
        sharers_d = sharers_q;
        pops = 0;
        for (int entry = 0; entry < RetireWidth; entry++) begin
          grt_release_t release_entry;
          release_entry = retire_mvelim_release_r1[domain][entry];
          if (release_entry.valid && release_entry.eliminated) begin
            sharers_d[release_entry.tag] = sharers_d[release_entry.tag] + 1'b1;
            pops++;
          end
          if (release_entry.valid && !mvelim_retire_free_r1[domain][entry]) begin
            sharers_d[release_entry.old_tag] = sharers_d[release_entry.old_tag] - 1'b1;
          end
        end
        head_d = head_q + pointer_t'(pops);
      end

      // Move the tail, flush over restore over walk over new eliminations
      always_comb begin
        if (recover_map_flush_r2) begin
          tail_d = head_d;
        end else if (recover_map_restore_ex.valid) begin
          tail_d = checkpoint_tail_q[recover_map_restore_ex.checkpoint];
        end else if (recover_mvelim_rewind_wk[domain] != '0) begin
          tail_d = tail_q - pointer_t'(recover_mvelim_rewind_wk[domain]);
        end else if (rename_dispatch_advance_s2) begin
          tail_d = tail_q + pointer_t'(eliminated_count);
        end else begin
          tail_d = tail_q;
        end
      end

      // Find saturating entries dropped by a recovery
      always_comb begin
        squashed = 1'b0;
        for (int unsigned offset = 0; offset < ElimQueueDepth; offset++) begin
          pointer_t position;
          position = head_q + pointer_t'(offset);
          if (offset < queue_length && offset >= pops
              && int'(pointer_t'(position - head_d)) >= int'(pointer_t'(tail_d - head_d))) begin
            squashed |= queue_mark_q[QueueBits'(position)];
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sharers_q <= '0;
          head_q <= '0;
          tail_q <= '0;
          queue_mark_q <= '0;
        end else begin
          sharers_q <= sharers_d;
          head_q <= head_d;
          tail_q <= tail_d;

          // Write eliminated slots at the tail, and checkpoint tails after their slots
          if (rename_dispatch_advance_s2) begin
            automatic int unsigned written = 0;
            for (int slot = 0; slot < DecodeWidth; slot++) begin
              if (mvelim_rename_eliminated_s2[domain][slot]) begin
                queue_tag_q[QueueBits'(tail_q + pointer_t'(written))] <=
                    mvelim_rename_tag_s2[domain][slot];
                queue_mark_q[QueueBits'(tail_q+pointer_t'(written))] <= saturating[slot];
                written++;
              end
              for (int port = 0; port < CheckpointsPerGroup; port++) begin
                if (recover_map_checkpoint_s2[port].valid
                    && int'(recover_map_checkpoint_s2[port].slot) == slot) begin
                  checkpoint_tail_q[recover_map_checkpoint_s2[port].checkpoint] <=
                      tail_q + pointer_t'(written);
                end
              end
            end
          end
        end
      end

      assign refuse_saturated_s2[domain] = refuse_saturated;
      assign refuse_queue_s2[domain] = refuse_queue;
      assign squash_saturated[domain] = squashed;
    end else begin : g_none
      // Consume the boundary of a domain without move elimination
      logic unused_boundary;
      assign unused_boundary = ^{mvelim_rename_tag_s2[domain], recover_mvelim_rewind_wk[domain],
                                 retire_mvelim_release_r1[domain], mvelim_retire_free_r1[domain]};
      assign refuse_saturated_s2[domain] = 1'b0;
      assign refuse_queue_s2[domain] = 1'b0;
      assign squash_saturated[domain] = 1'b0;
    end
  end

  c_squash_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) squash_saturated != '0);

  c_refuse_saturated :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refuse_saturated_s2 != '0);

  c_refuse_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) refuse_queue_s2 != '0);

  // Chains of eliminated moves, and moves of different registers on one tag
  grt_bypass_t [DecodeWidth-1:0] move_bypass_s2;
  grt_reg_t    [DecodeWidth-1:0] move_source_s2;
  logic                          move_chain_s2;
  logic                          shared_root_s2;

  // Look up the first source of every slot
  always_comb begin
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      grt_domain_e domain;
      grt_port_t   port;
      domain = rename_group_s2_q.slot[slot].src[0].domain;
      port = rename_group_s2_q.slot[slot].src[0].port;
      move_bypass_s2[slot] = rename_group_s2_q.lookup[domain][port].bypass;
      move_source_s2[slot] = rename_group_s2_q.lookup[domain][port].index;
    end
  end

  always_comb begin
    move_chain_s2  = 1'b0;
    shared_root_s2 = 1'b0;
    for (int slot = 0; slot < DecodeWidth; slot++) begin
      grt_domain_e domain;
      domain = rename_group_s2_q.slot[slot].dest_domain;
      if (rename_group_s2_q.slot[slot].valid && rename_group_s2_q.slot[slot].move) begin
        move_chain_s2 |= mvelim_rename_eliminated_s2[domain][slot]
            && move_bypass_s2[slot].group_hit
            && mvelim_rename_eliminated_s2[domain][move_bypass_s2[slot].group_slot];
        for (int earlier = 0; earlier < slot; earlier++) begin
          shared_root_s2 |= rename_group_s2_q.slot[earlier].valid
              && rename_group_s2_q.slot[earlier].move
              && rename_group_s2_q.slot[earlier].dest_domain == domain
              && !move_bypass_s2[slot].group_hit && !move_bypass_s2[earlier].group_hit
              && move_source_s2[slot] != move_source_s2[earlier]
              && rename_uop_s2[slot].src[0].tag == rename_uop_s2[earlier].src[0].tag;
        end
      end
    end
    move_chain_s2 &= rename_dispatch_advance_s2;
    shared_root_s2 &= rename_dispatch_advance_s2;
  end

  c_move_chain :
  cover property (@(posedge clk_i) disable iff (!rst_ni) move_chain_s2);

  c_shared_root :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_root_s2);

  // ---------------------------------------------------------------------------
  // Reset

  // Reset asserted while a group is offered and another waits in S2
  c_reset_traffic :
  cover property (@(posedge clk_i)
    rst_ni && decode_rename_valid_s1 && rename_valid_s2_q ##1 !rst_ni);

endmodule

bind grt_rename grt_cover u_grt_cover (
    .clk_i                             (clk_i),
    .rst_ni                            (rst_ni),
    .decode_rename_valid_s1            (decode_rename_valid_s1),
    .decode_rename_uop_s1              (decode_rename_uop_s1),
    .rename_decode_ready_s1            (rename_decode_ready_s1),
    .rename_decode_take_s1             (rename_decode_take_s1),
    .rename_dispatch_advance_s2        (rename_dispatch_advance_s2),
    .branch_redirect_valid_ex          (branch_rename_redirect_ex.valid),
    .branch_redirect_checkpoint_ex     (branch_rename_redirect_ex.checkpoint_valid),
    .rob_rename_retire_rt              (rob_rename_retire_rt),
    .rob_rename_flush_rt               (rob_rename_flush_rt),
    .rob_rename_walk_wk                (rob_rename_walk_wk),
    .rob_rename_walk_done_wk           (rob_rename_walk_done_wk),
    .rename_status_stall_s2            (rename_status_stall_s2),
    .rename_taken_s1_q                 (rename_taken_s1_q),
    .rename_valid_s2_q                 (rename_valid_s2_q),
    .rename_group_s2_q                 (rename_group_s2_q),
    .rename_uop_s2                     (rename_uop_s2),
    .int_free_count                    (g_domain[0].free_status_count),
    .mvelim_rename_eliminated_s2       (mvelim_rename_eliminated_s2),
    .mvelim_rename_tag_s2              (mvelim_rename_tag_s2),
    .rename_request_s2                 (rename_request_s2),
    .recover_rename_checkpoint_valid_s2(recover_rename_checkpoint_valid_s2),
    .recover_map_checkpoint_s2         (recover_map_checkpoint_s2),
    .recover_steer_free_s1             (recover_steer_free_s1),
    .recover_map_restore_ex            (recover_map_restore_ex),
    .recover_map_flush_r2              (recover_map_flush_r2),
    .recover_mvelim_rewind_wk          (recover_mvelim_rewind_wk),
    .retire_mvelim_release_r1          (retire_mvelim_release_r1),
    .mvelim_retire_free_r1             (mvelim_retire_free_r1)
);
