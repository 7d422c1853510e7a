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

  // Committed sharer count, or a count saturated at SharerLimit
  typedef logic [1:0] sharer_t;
  // Queue position with a lap bit on top
  typedef logic [PointerBits-1:0] pointer_t;
  typedef logic [QueueBits-1:0] index_t;
  typedef logic [RoomBits-1:0] room_t;
  typedef logic [LevelSumBits-1:0] level_sum_t;
  typedef logic [ReleaseSumBits-1:0] release_sum_t;

  localparam int unsigned LowBits = TagBits / 2;
  localparam int unsigned HighBits = TagBits - LowBits;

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

  // Decode the low half of a tag
  function automatic logic [2**LowBits-1:0] decode_low(logic [LowBits-1:0] half);
    for (int unsigned l = 0; l < 2 ** LowBits; l++) begin
      decode_low[l] = half == LowBits'(l);
    end
  endfunction

  // Decode the high half of a tag, gated by enable
  function automatic logic [2**HighBits-1:0] decode_high(logic enable, logic [HighBits-1:0] half);
    for (int unsigned h = 0; h < 2 ** HighBits; h++) begin
      decode_high[h] = enable && (half == HighBits'(h));
    end
  endfunction

  // Decode a tag to one bit per tag, gated by enable
  // The two halves of the tag are decoded first and shared by every output.
  function automatic logic [NumPhys-1:0] decode_tag(logic enable, grt_tag_t tag);
    logic [ 2**LowBits-1:0] low;
    logic [2**HighBits-1:0] high;
    low  = decode_low(tag[LowBits-1:0]);
    high = decode_high(enable, tag[TagBits-1:LowBits]);
    for (int unsigned t = 0; t < NumPhys; t++) begin
      decode_tag[t] = high[t>>LowBits] && low[t%(2**LowBits)];
    end
  endfunction

  // Read the count of a tag
  // An AND-OR over the decoded halves is shallower than a tree of 2:1 multiplexers.
  function automatic sharer_t read_count(sharer_t [TagSpace-1:0] counts, grt_tag_t tag);
    logic [2**LowBits-1:0] low;
    logic [2**HighBits-1:0] high;
    sharer_t row;
    low = decode_low(tag[LowBits-1:0]);
    high = decode_high(1'b1, tag[TagBits-1:LowBits]);
    read_count = '0;
    for (int unsigned h = 0; h < 2 ** HighBits; h++) begin
      row = '0;
      for (int unsigned l = 0; l < 2 ** LowBits; l++) begin
        row |= counts[h*(2**LowBits)+l] & {2{low[l]}};
      end
      read_count |= row & {2{high[h]}};
    end
  endfunction

  // State
  sharer_t           [            NumPhys-1:0]              count_q;
  sharer_t           [            NumPhys-1:0]              count_d;
  grt_tag_t          [     ElimQueueDepth-1:0]              queue_q;
  pointer_t                                                 head_q;
  pointer_t                                                 head_d;
  pointer_t                                                 tail_q;
  pointer_t                                                 tail_d;
  pointer_t          [     NumCheckpoints-1:0]              checkpoint_tail_q;
  pointer_t          [     NumCheckpoints-1:0]              checkpoint_tail_d;
  logic              [     NumCheckpoints-1:0]              checkpoint_load;

  // Counts widened to every tag value, reading zero past NumPhys
  sharer_t           [           TagSpace-1:0]              count_view;

  // Queue occupancy
  pointer_t                                                 queue_length;
  logic              [     ElimQueueDepth-1:0]              queue_live;

  // S2 decision
  logic              [        DecodeWidth-1:0]              candidate;
  logic              [        DecodeWidth-1:0]              fresh;
  grt_slot_t         [        DecodeWidth-1:0]              fresh_slot;
  grt_tag_t          [       MapReadPorts-1:0]              port_held_tag;
  grt_tag_t          [        DecodeWidth-1:0]              held_tag;
  sharer_t           [        DecodeWidth-1:0]              held_count;
  sharer_t           [        DecodeWidth-1:0]              held_queued;
  grt_tag_t          [        DecodeWidth-1:0]              root_tag;
  grt_group_count_t  [        DecodeWidth-1:0]              sharers_before;
  grt_group_count_t  [        DecodeWidth-1:0]              candidates_before;
  logic              [        DecodeWidth-1:0]              eliminated;

  // S2 queue and checkpoint writes
  grt_group_count_t  [        DecodeWidth-1:0]              eliminated_before;
  grt_group_count_t                                         eliminated_count;
  grt_group_count_t  [CheckpointsPerGroup-1:0]              eliminated_through;
  logic              [     ElimQueueDepth-1:0]              queue_load;
  grt_tag_t          [     ElimQueueDepth-1:0]              queue_d;

  // Retirement
  logic              [        RetireWidth-1:0]              retire_eliminated;
  grt_retire_count_t                                        pop_count;
  sharer_t           [        RetireWidth-1:0]              release_count;
  logic              [        RetireWidth-1:0]              retire_freed;
  logic              [        RetireWidth-1:0]              retire_kept;
  logic              [        RetireWidth-1:0][NumPhys-1:0] increment_hot;
  logic              [        RetireWidth-1:0][NumPhys-1:0] decrement_hot;

  // Unused fields of the shared steering types
  logic                                                     unused_fields;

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

  // Widen the counts
  always_comb begin
    count_view              = '0;
    count_view[NumPhys-1:0] = count_q;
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

    assign held_count[i]  = read_count(count_view, held_tag[i]);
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
  // form over the entries before it, and each tag sums its increments and decrements.

  always_comb begin
    pop_count = '0;
    for (int unsigned k = 0; k < RetireWidth; k++) begin
      retire_eliminated[k] = retire_mvelim_release_r1[k].valid
                             && retire_mvelim_release_r1[k].eliminated;
      pop_count += grt_retire_count_t'(retire_eliminated[k]);
    end
  end

  // Read the count of every old tag
  for (genvar k = 0; k < RetireWidth; k++) begin : g_release
    assign release_count[k] = read_count(count_view, retire_mvelim_release_r1[k].old_tag);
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

  // Decode the tags that each entry adds to and takes from
  for (genvar k = 0; k < RetireWidth; k++) begin : g_retire
    assign increment_hot[k] = decode_tag(retire_eliminated[k], retire_mvelim_release_r1[k].tag);
    assign decrement_hot[k] = decode_tag(retire_kept[k], retire_mvelim_release_r1[k].old_tag);
  end

  // Add the increments and subtract the kept releases of each tag
  // Each entry gives +1, -1 or 0 modulo four, and a tree sums them. Counts wrap
  // modulo four, and the checker shows that no count leaves 0 to 3.
  for (genvar t = 0; t < NumPhys; t++) begin : g_tag
    always_comb begin
      sharer_t [RetireWidth-1:0] step;
      for (int unsigned k = 0; k < RetireWidth; k++) begin
        step[k] = {
          decrement_hot[k][t] && !increment_hot[k][t], increment_hot[k][t] ^ decrement_hot[k][t]
        };
      end
      for (int unsigned span = 1; span < RetireWidth; span *= 2) begin
        for (int unsigned k = 0; k + span < RetireWidth; k += 2 * span) begin
          step[k] = step[k] + step[k+span];
        end
      end
      count_d[t] = count_q[t] + step[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and counts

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
      count_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
    end else begin
      count_q <= count_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
    end
  end

endmodule
