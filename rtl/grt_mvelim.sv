// Move elimination and sharer counts of one domain

module grt_mvelim
  import grt_pkg::*;
#(
    parameter grt_domain_e Domain = GRT_DOMAIN_INT,
    parameter int unsigned NumPhys = PhysRegs[Domain]
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // S2 decision
    input  grt_steer_slot_t       [        DecodeWidth-1:0] rename_mvelim_slot_s2,
    input  grt_lookup_t           [       MapReadPorts-1:0] rename_mvelim_lookup_s2,
    input  grt_tag_t              [       MapReadPorts-1:0] map_mvelim_read_tag_s2,
    input  grt_tag_t              [        DecodeWidth-1:0] map_mvelim_departed_tag_s2,
    input  grt_tag_t              [        DecodeWidth-1:0] free_mvelim_tag_s2,
    input  logic                                            rename_mvelim_commit_s2,
    output logic                  [        DecodeWidth-1:0] mvelim_rename_eliminated_s2,
    output grt_tag_t              [        DecodeWidth-1:0] mvelim_rename_tag_s2,
    // Checkpoints and recovery
    input  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_mvelim_checkpoint_s2,
    input  grt_checkpoint_ref_t                             recover_mvelim_restore_ex,
    input  logic                                            recover_mvelim_flush_r2,
    input  grt_retire_count_t                               recover_mvelim_rewind_wk,
    // Retirement
    input  grt_release_t          [        RetireWidth-1:0] retire_mvelim_release_r1,
    output logic                  [        RetireWidth-1:0] mvelim_retire_free_r1
);

  localparam int unsigned TagSpace = 2 ** TagBits;
  localparam int unsigned QueueBits = $clog2(ElimQueueDepth);
  localparam int unsigned PointerBits = QueueBits + 1;
  localparam int unsigned RoomBits = $clog2(ElimQueueDepth + DecodeWidth);
  // A tag holds at most SharerLimit references beyond its first
  localparam int unsigned SharerLimit = 3;
  localparam int unsigned LevelSumBits = $clog2(SharerLimit + DecodeWidth);
  localparam int unsigned ReleaseSumBits = $clog2(SharerLimit + RetireWidth);
  // A nonzero committed count needs two committed registers on its tag, which bounds the shared
  // tags. Every retirement can take one more entry before any entry of its cycle is freed.
  localparam int unsigned SharedBound = (ArchRegs - FirstReg[Domain]) / 2;
  localparam int unsigned TableEntries = SharedBound + RetireWidth;
  localparam int unsigned RankBits = $clog2(RetireWidth + 1);

  // Committed sharer count, or a count saturated at SharerLimit
  typedef logic [1:0] sharer_t;
  // Queue position with a lap bit on top
  typedef logic [PointerBits-1:0] pointer_t;
  typedef logic [QueueBits-1:0] index_t;
  typedef logic [RoomBits-1:0] room_t;
  typedef logic [LevelSumBits-1:0] level_sum_t;
  typedef logic [ReleaseSumBits-1:0] release_sum_t;
  typedef logic [RankBits-1:0] rank_t;

  // Shared tag and its committed count
  typedef struct packed {
    grt_tag_t tag;
    sharer_t  count;
  } shared_entry_t;

  // Check sizes
  if (ElimQueueDepth != (1 << QueueBits) || ElimQueueDepth < RetireWidth
      || NumPhys > TagSpace)
  begin : g_size_check
    $error("grt_mvelim: unsupported ElimQueueDepth or NumPhys");
  end

  // Add two counts, saturating at SharerLimit
  function automatic sharer_t add_saturate(sharer_t a, sharer_t b);
    logic [2:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[2] ? sharer_t'(SharerLimit) : sum[1:0];
  endfunction

  // Count set bits, saturating at SharerLimit
  // A tree of saturating adders is shallower and smaller than a full population count.
  function automatic sharer_t count_saturate(logic [ElimQueueDepth-1:0] bits);
    sharer_t [ElimQueueDepth-1:0] level;
    for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
      level[e] = {1'b0, bits[e]};
    end
    for (int unsigned span = 1; span < ElimQueueDepth; span *= 2) begin
      for (int unsigned e = 0; e + span < ElimQueueDepth; e += 2 * span) begin
        level[e] = add_saturate(level[e], level[e+span]);
      end
    end
    return level[0];
  endfunction

  // Read the count of a tag from the table, zero when no entry holds it
  function automatic sharer_t match_count(logic [TableEntries-1:0] valid,
                                          shared_entry_t [TableEntries-1:0] entries, grt_tag_t tag);
    match_count = '0;
    for (int unsigned e = 0; e < TableEntries; e++) begin
      match_count |= entries[e].count & {2{valid[e] && (entries[e].tag == tag)}};
    end
  endfunction

  // State
  logic              [       TableEntries-1:0]                   shared_valid_q;
  logic              [       TableEntries-1:0]                   shared_valid_d;
  shared_entry_t     [       TableEntries-1:0]                   shared_q;
  shared_entry_t     [       TableEntries-1:0]                   shared_d;
  logic              [       TableEntries-1:0]                   shared_load;
  grt_tag_t          [     ElimQueueDepth-1:0]                   queue_q;
  pointer_t                                                      head_q;
  pointer_t                                                      head_d;
  pointer_t                                                      tail_q;
  pointer_t                                                      tail_d;
  pointer_t          [     NumCheckpoints-1:0]                   checkpoint_tail_q;
  pointer_t          [     NumCheckpoints-1:0]                   checkpoint_tail_d;
  logic              [     NumCheckpoints-1:0]                   checkpoint_load;

  // Queue occupancy
  pointer_t                                                      queue_length;
  logic              [     ElimQueueDepth-1:0]                   queue_live;

  // S2 decision
  logic              [        DecodeWidth-1:0]                   candidate;
  logic              [        DecodeWidth-1:0]                   fresh;
  grt_slot_t         [        DecodeWidth-1:0]                   fresh_slot;
  grt_tag_t          [       MapReadPorts-1:0]                   port_held_tag;
  grt_tag_t          [        DecodeWidth-1:0]                   held_tag;
  sharer_t           [        DecodeWidth-1:0]                   held_count;
  sharer_t           [        DecodeWidth-1:0]                   held_queued;
  grt_tag_t          [        DecodeWidth-1:0]                   root_tag;
  grt_group_count_t  [        DecodeWidth-1:0]                   sharers_before;
  grt_group_count_t  [        DecodeWidth-1:0]                   candidates_before;
  logic              [        DecodeWidth-1:0]                   eliminated;

  // S2 queue and checkpoint writes
  grt_group_count_t  [        DecodeWidth-1:0]                   eliminated_before;
  grt_group_count_t                                              eliminated_count;
  grt_group_count_t  [CheckpointsPerGroup-1:0]                   eliminated_through;
  logic              [     ElimQueueDepth-1:0]                   queue_load;
  grt_tag_t          [     ElimQueueDepth-1:0]                   queue_d;

  // Retirement
  logic              [        RetireWidth-1:0]                   retire_eliminated;
  grt_retire_count_t                                             pop_count;
  sharer_t           [        RetireWidth-1:0]                   release_count;
  logic              [        RetireWidth-1:0]                   retire_freed;
  logic              [        RetireWidth-1:0]                   retire_kept;
  logic              [        RetireWidth-1:0][TableEntries-1:0] old_match;
  logic              [        RetireWidth-1:0][TableEntries-1:0] new_match;
  logic              [        RetireWidth-1:0]                   new_hit;
  logic              [        RetireWidth-1:0]                   take;
  sharer_t           [        RetireWidth-1:0]                   take_count;
  rank_t             [       TableEntries-1:0]                   free_rank;

  // Unused fields of the shared steering types
  logic                                                          unused_fields;

  always_comb begin
    unused_fields = 1'b0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      unused_fields ^= ^{rename_mvelim_slot_s2[i].checkpoint, rename_mvelim_slot_s2[i].crossing,
                         rename_mvelim_slot_s2[i].dest_valid, rename_mvelim_slot_s2[i].dest_index,
                         rename_mvelim_slot_s2[i].dest_bypass, rename_mvelim_slot_s2[i].map_write,
                         rename_mvelim_slot_s2[i].src};
    end
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      unused_fields ^= ^{rename_mvelim_lookup_s2[p].valid, rename_mvelim_lookup_s2[p].index};
    end
  end

  // Mark live queue entries, from the head up to the tail
  assign queue_length = tail_q - head_q;

  always_comb begin
    for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
      index_t offset;
      offset = index_t'(e) - head_q[QueueBits-1:0];
      queue_live[e] = {1'b0, offset} < queue_length;
    end
  end

  // ---------------------------------------------------------------------------
  // S2 decision
  // Every input of the decision is registered. The fresh tags from the free list
  // only feed the root tag, because their pop index depends on the decisions.

  // Resolve the tag each port holds when it has no group hit
  // Resolving every port keeps the departed select in parallel with the root-port select.
  always_comb begin
    for (int unsigned p = 0; p < MapReadPorts; p++) begin
      grt_tag_t departed_tag;
      departed_tag = '0;
      for (int unsigned s = 0; s < DecodeWidth; s++) begin
        departed_tag |= map_mvelim_departed_tag_s2[s] & {TagBits{
            rename_mvelim_lookup_s2[p].bypass.departed_slot == grt_slot_t'(s)}};
      end
      port_held_tag[p] = rename_mvelim_lookup_s2[p].bypass.departed_hit ? departed_tag
                                                                        : map_mvelim_read_tag_s2[p];
    end
  end

  // Find the root of each slot and its count
  for (genvar i = 0; i < DecodeWidth; i++) begin : g_slot
    grt_port_t                      root_port;
    logic      [  MapReadPorts-1:0] root_hot;
    logic      [ElimQueueDepth-1:0] queue_match;
    grt_tag_t                       fresh_tag;

    assign candidate[i] = rename_mvelim_slot_s2[i].valid && rename_mvelim_slot_s2[i].move
                          && (rename_mvelim_slot_s2[i].dest_domain == Domain);

    // Select the root lookup
    assign root_port = rename_mvelim_slot_s2[i].root_port;

    always_comb begin
      fresh[i]      = 1'b0;
      fresh_slot[i] = '0;
      held_tag[i]   = '0;
      for (int unsigned p = 0; p < MapReadPorts; p++) begin
        root_hot[p] = root_port == grt_port_t'(p);
        fresh[i] |= root_hot[p] && rename_mvelim_lookup_s2[p].bypass.group_hit;
        fresh_slot[i] |= rename_mvelim_lookup_s2[p].bypass.group_slot & {SlotBits{root_hot[p]}};
        held_tag[i] |= port_held_tag[p] & {TagBits{root_hot[p]}};
      end
    end

    // Count the committed sharers and the queue entries of the held tag
    always_comb begin
      for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
        queue_match[e] = queue_live[e] && (queue_q[e] == held_tag[i]);
      end
    end

    assign held_count[i]  = match_count(shared_valid_q, shared_q, held_tag[i]);
    assign held_queued[i] = count_saturate(queue_match);

    // Take the fresh tag for the output only
    always_comb begin
      fresh_tag = '0;
      for (int unsigned s = 0; s < DecodeWidth; s++) begin
        fresh_tag |= free_mvelim_tag_s2[s] & {TagBits{fresh_slot[i] == grt_slot_t'(s)}};
      end
    end

    assign root_tag[i] = fresh[i] ? fresh_tag : held_tag[i];
  end

  // Count earlier candidates, and those among them that share the root
  // Fresh roots are tags popped in this group, so they never equal a held tag.
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      sharers_before[i]    = '0;
      candidates_before[i] = '0;
      for (int unsigned j = 0; j < i; j++) begin
        logic same_root;
        same_root = fresh[i] ? (fresh[j] && (fresh_slot[j] == fresh_slot[i]))
                             : (!fresh[j] && (held_tag[j] == held_tag[i]));
        sharers_before[i] += grt_group_count_t'(candidate[j] && same_root);
        candidates_before[i] += grt_group_count_t'(candidate[j]);
      end
    end
  end

  // Decide
  // The queue entries and earlier sharers are summed first, so that the committed
  // count, which arrives last, only selects among precomputed outcomes. A fresh root
  // has neither committed nor queued sharers.
  // A candidate after a candidate that fell back on the same root falls back too,
  // because it counts that candidate and sees no more room in the queue.
  always_comb begin
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      level_sum_t       pending;
      logic       [3:0] room_at;
      logic             count_room;
      logic             queue_room;
      pending = (fresh[i] ? '0 : level_sum_t'(held_queued[i])) + level_sum_t'(sharers_before[i]);
      for (int unsigned n = 0; n < 4; n++) begin
        room_at[n] = (pending + level_sum_t'(n)) < level_sum_t'(SharerLimit);
      end
      count_room = fresh[i] ? room_at[0] : room_at[held_count[i]];
      queue_room = (room_t'(queue_length) + room_t'(candidates_before[i]))
                   < room_t'(ElimQueueDepth);
      eliminated[i] = candidate[i] && count_room && queue_room;
    end
  end

  assign mvelim_rename_eliminated_s2 = eliminated;
  assign mvelim_rename_tag_s2 = root_tag;

  // ---------------------------------------------------------------------------
  // Queue writes in S2

  // Number the eliminated slots
  always_comb begin
    eliminated_count = '0;
    for (int unsigned i = 0; i < DecodeWidth; i++) begin
      eliminated_before[i] = eliminated_count;
      eliminated_count += grt_group_count_t'(eliminated[i]);
    end
  end

  // Write the root tags at the tail in slot order
  // The decision leaves room for every eliminated slot, so no write reaches a live entry.
  always_comb begin
    for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
      queue_load[e] = 1'b0;
      queue_d[e]    = '0;
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        logic hit;
        hit = eliminated[i] && (tail_q[QueueBits-1:0] + index_t'(eliminated_before[i])
                                == index_t'(e));
        queue_load[e] |= hit;
        queue_d[e] |= root_tag[i] & {TagBits{hit}};
      end
      queue_load[e] &= rename_mvelim_commit_s2;
    end
  end

  // Store queue entries
  // No reset is needed, because only entries between the head and the tail are read.
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < ElimQueueDepth; e++) begin
      if (queue_load[e]) begin
        queue_q[e] <= queue_d[e];
      end
    end
  end

  // Count eliminated slots up to each checkpoint slot
  always_comb begin
    for (int unsigned port = 0; port < CheckpointsPerGroup; port++) begin
      eliminated_through[port] = '0;
      for (int unsigned i = 0; i < DecodeWidth; i++) begin
        eliminated_through[port] += grt_group_count_t'(
            eliminated[i] && (grt_slot_t'(i) <= recover_mvelim_checkpoint_s2[port].slot));
      end
    end
  end

  // Route checkpoint writes
  always_comb begin
    for (int unsigned checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
      checkpoint_load[checkpoint]   = 1'b0;
      checkpoint_tail_d[checkpoint] = tail_q;
      for (int unsigned port = 0; port < CheckpointsPerGroup; port++) begin
        if (rename_mvelim_commit_s2 && recover_mvelim_checkpoint_s2[port].valid
            && (recover_mvelim_checkpoint_s2[port].checkpoint == grt_checkpoint_t'(checkpoint)))
        begin
          checkpoint_load[checkpoint]   = 1'b1;
          checkpoint_tail_d[checkpoint] = tail_q + pointer_t'(eliminated_through[port]);
        end
      end
    end
  end

  // Store checkpointed tails
  // No reset is needed, because a checkpoint is always written before it can be restored.
  always_ff @(posedge clk_i) begin
    for (int unsigned checkpoint = 0; checkpoint < NumCheckpoints; checkpoint++) begin
      if (checkpoint_load[checkpoint]) begin
        checkpoint_tail_q[checkpoint] <= checkpoint_tail_d[checkpoint];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Retirement
  // Each group is applied on one edge. The release decision of every entry is closed
  // form over the entries before it, and the table is written once per distinct tag.

  always_comb begin
    pop_count = '0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      retire_eliminated[k] = retire_mvelim_release_r1[k].valid
                             && retire_mvelim_release_r1[k].eliminated;
      pop_count += grt_retire_count_t'(retire_eliminated[k]);
    end
  end

  // Match the retiring tags against the table
  for (genvar k = 0; k < RetireWidth; k++) begin : g_release
    always_comb begin
      release_count[k] = '0;
      for (int unsigned e = 0; e < TableEntries; e++) begin
        old_match[k][e] = shared_valid_q[e]
                          && (shared_q[e].tag == retire_mvelim_release_r1[k].old_tag);
        new_match[k][e] = shared_valid_q[e] && (shared_q[e].tag == retire_mvelim_release_r1[k].tag);
        release_count[k] |= shared_q[e].count & {2{old_match[k][e]}};
      end
      new_hit[k] = |new_match[k];
    end
  end

  // Free an old tag when no reference is left to it before this entry
  always_comb begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      grt_tag_t     old_tag;
      release_sum_t held;
      release_sum_t released;
      old_tag  = retire_mvelim_release_r1[k].old_tag;
      held     = release_sum_t'(release_count[k]);
      released = '0;
      for (int unsigned j = 0; j < k; j++) begin
        held += release_sum_t'(retire_eliminated[j]
                               && (retire_mvelim_release_r1[j].tag == old_tag));
        released += release_sum_t'(retire_mvelim_release_r1[j].valid
                                    && (retire_mvelim_release_r1[j].old_tag == old_tag));
      end
      retire_freed[k] = retire_mvelim_release_r1[k].valid && (held == released);
      retire_kept[k]  = retire_mvelim_release_r1[k].valid && (held != released);
    end
  end

  assign mvelim_retire_free_r1 = retire_freed;

  // Find the first increment of each tag that has no entry, and the final count of that tag
  // The count is the tag's increments less its kept releases over the whole group, modulo four.
  always_comb begin
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      grt_tag_t tag;
      logic     repeated;
      tag           = retire_mvelim_release_r1[k].tag;
      repeated      = 1'b0;
      take_count[k] = '0;
      for (int unsigned j = 0; j < RetireWidth; j++) begin
        logic same_increment;
        same_increment = retire_eliminated[j] && (retire_mvelim_release_r1[j].tag == tag);
        if (j < k) begin
          repeated |= same_increment;
        end
        take_count[k] = take_count[k] + sharer_t'(same_increment)
                        - sharer_t'(retire_kept[j] && (retire_mvelim_release_r1[j].old_tag == tag));
      end
      take[k] = retire_eliminated[k] && !new_hit[k] && !repeated;
    end
  end

  // Rank the free entries from the registered valid bits
  // Entry e with rank n serves the take of retirement entry n, so the placement waits on neither
  // the match nor the closed form. At most SharedBound entries are valid at the start of a cycle,
  // so every retirement entry has a free entry of its own.
  always_comb begin
    rank_t rank;
    rank = '0;
    for (int unsigned e = 0; e < TableEntries; e++) begin
      free_rank[e] = rank;
      if (!shared_valid_q[e] && (rank != rank_t'(RetireWidth))) begin
        rank++;
      end
    end
  end

  // Update each entry once per cycle
  // A valid entry adds the increments and subtracts the kept releases of its tag, as +1, -1 or 0
  // per retirement entry summed by a tree modulo four. A free entry takes the tag of the
  // retirement entry of its rank. An entry whose final count is zero is left free.
  for (genvar e = 0; e < TableEntries; e++) begin : g_entry
    logic    owned;
    logic    touched;
    sharer_t net;
    sharer_t updated;
    sharer_t taken_count;
    grt_tag_t taken_tag;

    always_comb begin
      sharer_t [RetireWidth-1:0] step;
      touched = 1'b0;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        logic up;
        logic down;
        up      = retire_eliminated[k] && new_match[k][e];
        down    = retire_kept[k] && old_match[k][e];
        step[k] = {down && !up, up ^ down};
        touched |= (retire_eliminated[k] && new_match[k][e])
                   || (retire_mvelim_release_r1[k].valid && old_match[k][e]);
      end
      for (int unsigned span = 1; span < RetireWidth; span *= 2) begin
        for (int unsigned k = 0; k + span < RetireWidth; k += 2 * span) begin
          step[k] = step[k] + step[k+span];
        end
      end
      net = step[0];
    end

    assign updated = shared_q[e].count + net;

    // Select the take of this entry's rank
    always_comb begin
      owned       = 1'b0;
      taken_count = '0;
      taken_tag   = '0;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        logic mine;
        mine = !shared_valid_q[e] && (free_rank[e] == rank_t'(k)) && take[k];
        owned |= mine;
        taken_count |= take_count[k] & {2{mine}};
        taken_tag |= retire_mvelim_release_r1[k].tag & {TagBits{mine}};
      end
    end

    always_comb begin
      if (shared_valid_q[e]) begin
        shared_load[e]    = touched;
        shared_valid_d[e] = updated != '0;
        shared_d[e].tag   = shared_q[e].tag;
        shared_d[e].count = updated;
      end else begin
        shared_load[e]    = owned;
        shared_valid_d[e] = taken_count != '0;
        shared_d[e].tag   = taken_tag;
        shared_d[e].count = taken_count;
      end
    end
  end

  // Store the table
  // Only the valid bits are reset, because a tag and count are read only while valid.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_valid_q <= '0;
    end else begin
      for (int unsigned e = 0; e < TableEntries; e++) begin
        if (shared_load[e]) begin
          shared_valid_q[e] <= shared_valid_d[e];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < TableEntries; e++) begin
      if (shared_load[e]) begin
        shared_q[e] <= shared_d[e];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Queue pointers

  // Pop one entry per retiring eliminated move
  assign head_d = head_q + pointer_t'(pop_count);

  // Move the tail, flush over restore over rewind over commit
  // A flush empties the queue behind the pops of its own cycle.
  always_comb begin
    if (recover_mvelim_flush_r2) begin
      tail_d = head_d;
    end else if (recover_mvelim_restore_ex.valid) begin
      tail_d = checkpoint_tail_q[recover_mvelim_restore_ex.checkpoint];
    end else if (recover_mvelim_rewind_wk != '0) begin
      tail_d = tail_q - pointer_t'(recover_mvelim_rewind_wk);
    end else if (rename_mvelim_commit_s2) begin
      tail_d = tail_q + pointer_t'(eliminated_count);
    end else begin
      tail_d = tail_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
    end
  end

endmodule
