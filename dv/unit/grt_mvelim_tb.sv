// Move elimination unit testbench

module grt_mvelim_tb
  import grt_pkg::*;
#(
  parameter int unsigned NumPhys     = 224,
  parameter int unsigned DomainIndex = 0
);

  localparam int ClockPeriod   = 10;
  localparam int RandomCycles  = 50000;
  localparam int CountLimit    = 3;
  localparam int WindowLimit   = 96;
  localparam int ReleaseDelay  = 3;
  localparam int RedirectDelay = 2;

  typedef enum logic [2:0] {
    SLOT_NONE,
    SLOT_WRITE,
    SLOT_MOVE,
    SLOT_OTHER_WRITE,
    SLOT_OTHER_MOVE,
    SLOT_BRANCH,
    SLOT_STORE
  } slot_kind_e;

  typedef enum logic [1:0] {
    EVENT_NONE,
    EVENT_RESTORE,
    EVENT_WALK,
    EVENT_FLUSH
  } event_kind_e;

  typedef enum logic [2:0] {
    DECISION_NONE,
    DECISION_ELIMINATED,
    DECISION_COUNT,
    DECISION_QUEUE,
    DECISION_BOTH
  } decision_e;

  // Micro-op of a group as the decoder presents it, registers in this domain
  typedef struct packed {
    slot_kind_e kind;
    int         dest;
    int         source;
    int         source2;
    bit         want_checkpoint;
  } slot_plan_t;

  typedef struct packed {
    int                           first;
    int                           last;
    slot_plan_t [DecodeWidth-1:0] slot;
  } group_plan_t;

  // Reorder-buffer entry
  typedef struct packed {
    int seq;
    int commit_cycle;
    bit has_dest;
    int dest;
    int tag;
    int old_tag;
    bit eliminated;
    bit branch;
    bit holds_checkpoint;
    int checkpoint;
  } entry_t;

  // Reference model and stimulus. A class keeps Verilator from inlining the
  // model into every call site.
  class mvelim_model #(
    int NumPhys     = 224,
    int DomainIndex = 0
  );

    string       test_name;
    int          seed;
    int          cycle;
    grt_domain_e domain;
    grt_domain_e other_domain;
    int          first_reg;
    int          num_regs;

    // Architectural state of the domain
    int     spec_map[32];
    int     committed_map[32];
    int     free_list[$];
    int     push_tag[$];
    int     push_cycle[$];
    entry_t window[$];
    entry_t walk_list[$];
    int     next_seq;

    // Unit state as specified, queue positions are unbounded counters
    int count[NumPhys];
    int queue[$];
    int queue_head;
    int saved_tail[NumCheckpoints];

    // Checkpoints as the recovery unit holds them
    bit checkpoint_valid[NumCheckpoints];
    int checkpoint_seq[NumCheckpoints];

    // Group in S2 and the group that left S2 last
    bit                                 s2_valid;
    group_plan_t                        s2_plan;
    grt_steer_slot_t [DecodeWidth-1:0]  s2_slot;
    grt_lookup_t     [MapReadPorts-1:0] s2_lookup;
    grt_tag_t        [MapReadPorts-1:0] s2_read_tag;
    grt_tag_t        [DecodeWidth-1:0]  departed_tag;

    // Group read in S1 this cycle
    group_plan_t                        next_plan;
    grt_steer_slot_t [DecodeWidth-1:0]  next_slot;
    grt_lookup_t     [MapReadPorts-1:0] next_lookup;
    grt_tag_t        [MapReadPorts-1:0] next_read_tag;

    // Recovery sequencing
    int load_from;
    bit walking;
    int walk_seq;
    int flush_copy_cycle;

    // Inputs of the current cycle
    grt_steer_slot_t       [DecodeWidth-1:0]         plan_slot;
    grt_tag_t              [DecodeWidth-1:0]         plan_free_tag;
    bit                                              plan_commit;
    grt_checkpoint_write_t [CheckpointsPerGroup-1:0] plan_checkpoint;
    grt_checkpoint_ref_t                             plan_restore;
    bit                                              plan_flush_copy;
    int                                              plan_rewind;
    grt_release_t          [RetireWidth-1:0]         plan_release;
    int                                              plan_retire_count;

    // Events of the current cycle
    event_kind_e event_kind;
    int          event_checkpoint;
    int          event_seq;
    int          beat_size;
    bit          beat_done;
    bit          beat_driven;

    // Expected outputs of the current cycle
    bit                     check_decisions;
    bit [DecodeWidth-1:0]   expect_eliminated;
    int                     expect_tag[DecodeWidth];
    bit [RetireWidth-1:0]   expect_free;
    decision_e              decision[DecodeWidth];
    bit                     root_fresh[DecodeWidth];
    bit                     root_departed[DecodeWidth];
    int                     root_count[DecodeWidth];
    int                     root_shares[DecodeWidth];
    int                     candidates_before[DecodeWidth];
    int                     slot_tag[DecodeWidth];
    int                     group_dests;

    // Directed control
    bit          auto_groups;
    bit          auto_retire;
    bit          auto_recover;
    bit          auto_resolve;
    group_plan_t script[$];
    group_plan_t draft;
    int          retire_request;
    event_kind_e request_kind;
    int          request_checkpoint;
    int          request_seq;
    int          groups_committed;
    decision_e   last_decision[DecodeWidth];
    int          last_seq[DecodeWidth];
    int          last_checkpoint[DecodeWidth];
    int          last_root_count[DecodeWidth];
    bit          last_release_valid[RetireWidth];
    bit          last_release_free[RetireWidth];
    int          last_release_old[RetireWidth];
    int          max_queue_length;

    // Traffic knobs
    int knob_group_pct;
    int knob_ready_pct;
    int knob_split_pct;
    int knob_move_pct;
    int knob_write_pct;
    int knob_chain_pct;
    int knob_fanout_pct;
    int knob_hot_regs;
    int knob_checkpoint_pct;
    int knob_retire_pct;
    int knob_retire_max;
    int knob_restore_permil;
    int knob_walk_permil;
    int knob_flush_permil;
    int knob_resolve_pct;
    int knob_beat_max;

    // Coverage counters
    int stat_commits;
    int stat_eliminated;
    int stat_fallback_count;
    int stat_fallback_queue;
    int stat_fresh;
    int stat_departed;
    int stat_chain;
    int stat_shared;
    int stat_saturated;
    int stat_other_moves;
    int stat_queue_full;
    int stat_stalls;
    int stat_restores;
    int stat_restore_squash;
    int stat_walks;
    int stat_walk_redirects;
    int stat_walk_restores;
    int stat_rewinds;
    int stat_flushes;
    int stat_frees;
    int stat_kept;
    int stat_double_release;
    int stat_mixed_release;
    int stat_resets;
    int stat_table_max;
    int stat_table_takes;
    int stat_table_frees;
    int stat_table_swaps;
    int stat_table_wide;

    function new();
      domain       = grt_domain_e'(DomainIndex);
      other_domain = (DomainIndex == 0) ? GRT_DOMAIN_FP : GRT_DOMAIN_INT;
      first_reg    = (DomainIndex == 0) ? 1 : 0;
      num_regs     = ((NumPhys >= 64) ? 32 : 8) - first_reg;
      cycle        = 0;
    endfunction

    function void fail(string message);
      $fatal(1, "FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    endfunction

    function int min_int(int a, int b);
      return (a < b) ? a : b;
    endfunction

    function bit chance_pct(int pct);
      return $urandom_range(99, 0) < pct;
    endfunction

    function bit chance_permil(int permil);
      return $urandom_range(999, 0) < permil;
    endfunction

    function int random_tag();
      return $urandom_range(NumPhys - 1, 0);
    endfunction

    function int any_register();
      return first_reg + $urandom_range(num_regs - 1, 0);
    endfunction

    function int hot_register();
      return first_reg + $urandom_range(min_int(knob_hot_regs, num_regs) - 1, 0);
    endfunction

    function string root_name(int slot);
      if (root_fresh[slot]) return "fresh";
      if (root_departed[slot]) return "departed";
      return "map";
    endfunction

    function int queue_entries(int tag);
      int total = 0;
      foreach (queue[i]) total += int'(queue[i] == tag);
      return total;
    endfunction

    function bit flush_pending();
      return flush_copy_cycle >= 0;
    endfunction

    function int queue_tail();
      return queue_head + queue.size();
    endfunction

    function bit in_kept_window(int seq);
      return window.size() > 0 && seq >= window[0].seq && seq <= window[$].seq;
    endfunction

    function bit checkpoint_held(entry_t entry);
      return entry.holds_checkpoint && checkpoint_valid[entry.checkpoint] && checkpoint_seq[entry.checkpoint] == entry.seq;
    endfunction

    function bit is_writer(slot_kind_e kind);
      return kind == SLOT_WRITE || kind == SLOT_MOVE;
    endfunction

    // -------------------------------------------------------------------------
    // Model state

    function void reset();
      foreach (spec_map[r]) begin
        spec_map[r]      = -1;
        committed_map[r] = -1;
      end
      for (int r = first_reg; r < first_reg + num_regs; r++) begin
        spec_map[r]      = r - first_reg;
        committed_map[r] = r - first_reg;
      end
      free_list.delete();
      for (int t = num_regs; t < NumPhys; t++) free_list.push_back(t);
      push_tag.delete();
      push_cycle.delete();
      window.delete();
      walk_list.delete();
      foreach (count[t]) count[t] = 0;
      queue.delete();
      queue_head = 0;
      foreach (checkpoint_valid[k]) begin
        checkpoint_valid[k] = 1'b0;
        saved_tail[k]       = 0;
      end
      s2_valid = 1'b0;
      for (int i = 0; i < DecodeWidth; i++) departed_tag[i] = grt_tag_t'(random_tag());
      load_from        = cycle;
      walking          = 1'b0;
      flush_copy_cycle = -1;
      retire_request   = -1;
      request_kind     = EVENT_NONE;
      script.delete();
    endfunction

    // Undo one squashed entry, youngest first
    function void undo(entry_t entry);
      if (entry.has_dest) begin
        spec_map[entry.dest] = entry.old_tag;
        if (entry.eliminated) begin
          if (queue.size() == 0 || queue[$] != entry.tag) fail("model queue tail disagrees with a squashed move");
          void'(queue.pop_back());
        end else begin
          free_list.push_front(entry.tag);
        end
      end
      if (checkpoint_held(entry)) checkpoint_valid[entry.checkpoint] = 1'b0;
    endfunction

    function void squash_younger(int seq);
      while (walk_list.size() > 0) undo(walk_list.pop_back());
      while (window.size() > 0 && window[$].seq > seq) undo(window.pop_back());
    endfunction

    function void apply_beat();
      repeat (beat_size) undo(walk_list.pop_back());
    endfunction

    function bit committed_holds(int tag);
      for (int r = first_reg; r < first_reg + num_regs; r++) begin
        if (committed_map[r] == tag) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Check that a freed tag has no register, in-flight entry or queue entry left
    function void check_unreferenced(int tag);
      for (int r = first_reg; r < first_reg + num_regs; r++) begin
        if (committed_map[r] == tag || spec_map[r] == tag) fail($sformatf("tag %0d freed while x%0d still maps it", tag, r));
      end
      foreach (window[i]) begin
        if (window[i].has_dest && window[i].tag == tag) fail($sformatf("tag %0d freed while entry %0d holds it", tag, window[i].seq));
      end
      foreach (walk_list[i]) begin
        if (walk_list[i].has_dest && walk_list[i].tag == tag) fail($sformatf("tag %0d freed while entry %0d holds it", tag, walk_list[i].seq));
      end
      if (queue_entries(tag) != 0) fail($sformatf("tag %0d freed while in the queue", tag));
    endfunction

    // Cross-check the model against its own architectural state
    function void check_state();
      int refs[NumPhys];
      int seen[NumPhys];
      int position;
      int index = 0;
      foreach (refs[t]) begin
        refs[t] = 0;
        seen[t] = 0;
      end

      // Check the counts against the committed references
      for (int r = first_reg; r < first_reg + num_regs; r++) refs[committed_map[r]]++;
      foreach (count[t]) begin
        if (count[t] != ((refs[t] > 0) ? refs[t] - 1 : 0)) begin
          fail($sformatf("model count of tag %0d is %0d with %0d committed references", t, count[t], refs[t]));
        end
        if (count[t] + queue_entries(t) > CountLimit) fail($sformatf("model tag %0d has more than three sharers", t));
      end

      // Check the queue against the in-flight eliminations
      foreach (window[i]) begin
        if (window[i].eliminated) begin
          if (index >= queue.size() || queue[index] != window[i].tag) fail("model queue disagrees with the window");
          index++;
        end
      end
      foreach (walk_list[i]) begin
        if (walk_list[i].eliminated) begin
          if (index >= queue.size() || queue[index] != walk_list[i].tag) fail("model queue disagrees with the walk");
          index++;
        end
      end
      if (index != queue.size() || queue.size() > ElimQueueDepth) fail("model queue length is wrong");

      // Check that every tag is free or live once
      foreach (free_list[i]) seen[free_list[i]]++;
      foreach (push_tag[i]) seen[push_tag[i]]++;
      foreach (refs[t]) seen[t] += int'(refs[t] > 0);
      foreach (window[i]) begin
        if (window[i].has_dest && !window[i].eliminated) seen[window[i].tag]++;
      end
      foreach (walk_list[i]) begin
        if (walk_list[i].has_dest && !walk_list[i].eliminated) seen[walk_list[i].tag]++;
      end
      foreach (seen[t]) begin
        if (seen[t] != 1) fail($sformatf("model holds tag %0d %0d times", t, seen[t]));
      end

      // Check the saved tails of the valid checkpoints
      foreach (checkpoint_valid[k]) begin
        if (!checkpoint_valid[k]) continue;
        position = queue_head;
        foreach (window[i]) position += int'(window[i].eliminated && window[i].seq < checkpoint_seq[k]);
        foreach (walk_list[i]) position += int'(walk_list[i].eliminated && walk_list[i].seq < checkpoint_seq[k]);
        if (saved_tail[k] != position) fail($sformatf("model checkpoint %0d tail %0d, expected %0d", k, saved_tail[k], position));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Groups

    function slot_plan_t empty_slot();
      slot_plan_t slot;
      slot.kind            = SLOT_NONE;
      slot.dest            = -1;
      slot.source          = -1;
      slot.source2         = -1;
      slot.want_checkpoint = 1'b0;
      return slot;
    endfunction

    function group_plan_t random_group();
      group_plan_t plan;
      int written[$];
      bit fanout = chance_pct(knob_fanout_pct);
      int root = any_register();
      plan.first = 0;
      if (chance_pct(knob_split_pct)) plan.first = $urandom_range(DecodeWidth - 1, 1);
      plan.last = $urandom_range(DecodeWidth - 1, plan.first);
      for (int i = 0; i < DecodeWidth; i++) plan.slot[i] = empty_slot();

      for (int i = plan.first; i <= plan.last; i++) begin
        slot_plan_t slot = empty_slot();
        int pick = $urandom_range(99, 0);

        // Write one register and copy it up to three times, which fills the queue with few tags
        if (fanout && i == plan.first) begin
          slot.kind   = SLOT_WRITE;
          slot.dest   = root;
          slot.source = any_register();
        end else if (fanout && i <= plan.first + CountLimit) begin
          slot.kind   = SLOT_MOVE;
          slot.source = root;
          do slot.dest = any_register(); while (slot.dest == root);
        end else if (pick < knob_move_pct) begin
          slot.kind = SLOT_MOVE;
          if (written.size() > 0 && chance_pct(knob_chain_pct)) slot.source = written[$urandom_range(written.size() - 1, 0)];
          else slot.source = hot_register();
          do slot.dest = chance_pct(50) ? hot_register() : any_register(); while (slot.dest == slot.source);
        end else if (pick < knob_move_pct + knob_write_pct) begin
          slot.kind = SLOT_WRITE;
          slot.dest = chance_pct(60) ? hot_register() : any_register();
          if (chance_pct(80)) slot.source = chance_pct(50) ? hot_register() : any_register();
          if (slot.source >= 0 && chance_pct(40)) slot.source2 = any_register();
        end else begin
          case ($urandom_range(3, 0))
            0: slot.kind = SLOT_OTHER_WRITE;
            1: slot.kind = SLOT_OTHER_MOVE;
            2: slot.kind = SLOT_BRANCH;
            default: slot.kind = SLOT_STORE;
          endcase
          slot.dest = $urandom_range(31, 0);
          if (slot.kind != SLOT_OTHER_MOVE && chance_pct(60)) slot.source = any_register();
          if (slot.source >= 0 && chance_pct(40)) slot.source2 = any_register();
          slot.want_checkpoint = slot.kind == SLOT_BRANCH && chance_pct(knob_checkpoint_pct);
        end
        if (is_writer(slot.kind)) written.push_back(slot.dest);
        plan.slot[i] = slot;
      end
      return plan;
    endfunction

    // Steer a group in S1 against the map before this cycle's write and the departing group
    function void build_next_group(group_plan_t plan);
      int writer[32];
      int departed[32];
      int fp_port = 0;
      foreach (writer[r]) begin
        writer[r]   = -1;
        departed[r] = -1;
      end
      if (plan_commit) begin
        for (int j = s2_plan.first; j <= s2_plan.last; j++) begin
          if (is_writer(s2_plan.slot[j].kind)) departed[s2_plan.slot[j].dest] = j;
        end
      end

      // Start from junk with every valid bit low
      next_plan = plan;
      for (int p = 0; p < MapReadPorts; p++) begin
        next_lookup[p]       = $bits(grt_lookup_t)'($urandom);
        next_lookup[p].valid = 1'b0;
        next_read_tag[p]     = grt_tag_t'(random_tag());
      end
      for (int i = 0; i < DecodeWidth; i++) begin
        next_slot[i]       = $bits(grt_steer_slot_t)'({$urandom, $urandom});
        next_slot[i].valid = 1'b0;
      end

      for (int i = plan.first; i <= plan.last; i++) begin
        slot_plan_t      sp = plan.slot[i];
        grt_steer_slot_t slot = next_slot[i];
        int              sources[2];
        sources[0] = sp.source;
        sources[1] = sp.source2;
        slot.valid       = 1'b1;
        slot.checkpoint  = sp.kind == SLOT_BRANCH && sp.want_checkpoint;
        slot.move        = sp.kind == SLOT_MOVE || sp.kind == SLOT_OTHER_MOVE;
        slot.crossing    = 1'b0;
        slot.dest_valid  = is_writer(sp.kind) || sp.kind == SLOT_OTHER_WRITE || sp.kind == SLOT_OTHER_MOVE;
        slot.dest_domain = is_writer(sp.kind) ? domain : other_domain;
        slot.dest_index  = grt_reg_t'(sp.dest);
        slot.map_write   = 1'b0;
        slot.src         = '0;

        // Look up the sources in this domain
        for (int n = 0; n < 2; n++) begin
          int         reg_index = sources[n];
          int         port;
          grt_lookup_t lookup;
          if (reg_index < 0) continue;
          if (domain == GRT_DOMAIN_INT) begin
            port = IntPortsPerSlot * i + n;
          end else begin
            port = fp_port;
            fp_port++;
          end
          lookup.valid                = 1'b1;
          lookup.index                = grt_reg_t'(reg_index);
          lookup.bypass.group_hit     = writer[reg_index] >= 0;
          lookup.bypass.group_slot    = grt_slot_t'((writer[reg_index] >= 0) ? writer[reg_index] : $urandom_range(7, 0));
          lookup.bypass.departed_hit  = departed[reg_index] >= 0 && (writer[reg_index] < 0 || chance_pct(50));
          lookup.bypass.departed_slot = grt_slot_t'((departed[reg_index] >= 0) ? departed[reg_index] : $urandom_range(7, 0));
          next_lookup[port]   = lookup;
          next_read_tag[port] = grt_tag_t'(spec_map[reg_index]);
          slot.src[n].valid   = 1'b1;
          slot.src[n].domain  = domain;
          slot.src[n].port    = grt_port_t'(port);
        end

        // Follow a chain of candidates back to its first source
        if (sp.kind == SLOT_MOVE) begin
          grt_lookup_t lookup = next_lookup[slot.src[0].port];
          slot.root_port = slot.src[0].port;
          if (lookup.bypass.group_hit && plan.slot[lookup.bypass.group_slot].kind == SLOT_MOVE) begin
            slot.root_port = next_slot[lookup.bypass.group_slot].root_port;
          end
        end else if (sp.kind == SLOT_OTHER_MOVE) begin
          slot.root_port     = grt_port_t'($urandom_range(MapReadPorts - 1, 0));
          slot.src[0].valid  = 1'b1;
          slot.src[0].domain = other_domain;
          slot.src[0].port   = slot.root_port;
        end

        // Fill in the old destination read
        slot.dest_bypass.group_hit    = is_writer(sp.kind) && writer[sp.dest] >= 0;
        slot.dest_bypass.departed_hit = is_writer(sp.kind) && departed[sp.dest] >= 0 && writer[sp.dest] < 0;
        if (is_writer(sp.kind)) writer[sp.dest] = i;
        next_slot[i] = slot;
      end

      // Mark the youngest writer of each register
      for (int i = plan.first; i <= plan.last; i++) begin
        if (is_writer(plan.slot[i].kind) && writer[plan.slot[i].dest] == i) next_slot[i].map_write = 1'b1;
      end
    endfunction

    function void install_next_group();
      s2_plan     = next_plan;
      s2_slot     = next_slot;
      s2_lookup   = next_lookup;
      s2_read_tag = next_read_tag;
      s2_valid    = 1'b1;
    endfunction

    // -------------------------------------------------------------------------
    // Expected decisions for the group in S2

    function void evaluate_group();
      int running[32];
      int root[DecodeWidth];
      int alloc_index = 0;
      int candidates = 0;
      foreach (running[r]) running[r] = spec_map[r];
      expect_eliminated = '0;
      group_dests = 0;
      for (int i = 0; i < DecodeWidth; i++) begin
        expect_tag[i]        = -1;
        decision[i]          = DECISION_NONE;
        slot_tag[i]          = -1;
        root[i]              = -1;
        root_fresh[i]        = 1'b0;
        root_departed[i]     = 1'b0;
        root_count[i]        = 0;
        root_shares[i]       = 0;
        candidates_before[i] = 0;
        plan_free_tag[i]     = grt_tag_t'(random_tag());
        plan_slot[i]         = s2_slot[i];
        if (!s2_valid) plan_slot[i].valid = 1'b0;
      end
      if (!s2_valid) return;

      for (int i = s2_plan.first; i <= s2_plan.last; i++) begin
        slot_plan_t sp = s2_plan.slot[i];
        if (sp.kind == SLOT_MOVE) begin
          grt_lookup_t lookup = s2_lookup[s2_slot[i].root_port];
          bit by_count;
          bit by_queue;
          root_fresh[i] = lookup.bypass.group_hit;
          if (root_fresh[i]) begin
            root[i] = int'(lookup.bypass.group_slot);
            if (root[i] < s2_plan.first || root[i] >= i || s2_plan.slot[root[i]].kind != SLOT_WRITE) begin
              fail($sformatf("testbench fresh root of slot %0d hits slot %0d", i, root[i]));
            end
            expect_tag[i] = int'(plan_free_tag[root[i]]);
          end else begin
            root_departed[i] = lookup.bypass.departed_hit;
            expect_tag[i] = lookup.bypass.departed_hit ? int'(departed_tag[lookup.bypass.departed_slot])
                                                       : int'(s2_read_tag[s2_slot[i].root_port]);
            root[i] = expect_tag[i];
            root_count[i] = count[expect_tag[i]] + queue_entries(expect_tag[i]);
          end
          for (int j = s2_plan.first; j < i; j++) begin
            if (s2_plan.slot[j].kind == SLOT_MOVE && root_fresh[j] == root_fresh[i] && root[j] == root[i]) root_shares[i]++;
          end
          candidates_before[i] = candidates;
          by_count = root_count[i] + root_shares[i] < CountLimit;
          by_queue = queue.size() + candidates < ElimQueueDepth;
          expect_eliminated[i] = by_count && by_queue;
          decision[i] = by_count ? (by_queue ? DECISION_ELIMINATED : DECISION_QUEUE)
                                 : (by_queue ? DECISION_COUNT : DECISION_BOTH);
          candidates++;
          if (expect_eliminated[i]) begin
            if (expect_tag[i] != running[sp.source]) begin
              fail($sformatf("testbench root of slot %0d is tag %0d but x%0d holds %0d", i, expect_tag[i], sp.source, running[sp.source]));
            end
            slot_tag[i] = expect_tag[i];
          end
        end

        // Pop tags for the allocating slots in slot order
        if (sp.kind == SLOT_WRITE || (sp.kind == SLOT_MOVE && !expect_eliminated[i])) begin
          if (alloc_index < free_list.size()) plan_free_tag[i] = grt_tag_t'(free_list[alloc_index]);
          slot_tag[i] = int'(plan_free_tag[i]);
          alloc_index++;
        end
        if (is_writer(sp.kind)) begin
          running[sp.dest] = slot_tag[i];
          group_dests++;
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus of one cycle

    function int youngest_redirect_candidates(bit with_checkpoint, ref int found[$]);
      found.delete();
      foreach (window[i]) begin
        if (!window[i].branch || window[i].commit_cycle > cycle - RedirectDelay) continue;
        if (walking && window[i].seq >= walk_seq) continue;
        if (with_checkpoint && checkpoint_held(window[i])) found.push_back(window[i].checkpoint);
        if (!with_checkpoint && !window[i].holds_checkpoint) found.push_back(window[i].seq);
      end
      return found.size();
    endfunction

    function void choose_recovery();
      int found[$];
      event_kind      = EVENT_NONE;
      plan_restore    = $bits(grt_checkpoint_ref_t)'($urandom);
      plan_restore.valid = 1'b0;
      plan_flush_copy = cycle == flush_copy_cycle;
      plan_rewind     = 0;
      beat_size       = 0;
      beat_done       = 1'b0;
      beat_driven     = 1'b0;
      if (plan_flush_copy || flush_pending()) return;

      // Take the next walk beat, youngest first
      if (walking) begin
        beat_size = min_int(walk_list.size(), $urandom_range(knob_beat_max, 1));
        for (int b = 0; b < beat_size; b++) plan_rewind += int'(walk_list[walk_list.size() - 1 - b].eliminated);
        beat_done   = beat_size == walk_list.size();
        beat_driven = 1'b1;
      end

      // Take a directed request
      if (request_kind == EVENT_FLUSH) begin
        event_kind = EVENT_FLUSH;
      end else if (request_kind == EVENT_RESTORE) begin
        if (checkpoint_valid[request_checkpoint] && in_kept_window(checkpoint_seq[request_checkpoint])) begin
          foreach (window[i]) begin
            if (window[i].seq == checkpoint_seq[request_checkpoint] && window[i].commit_cycle <= cycle - RedirectDelay) begin
              event_kind       = EVENT_RESTORE;
              event_checkpoint = request_checkpoint;
            end
          end
        end
      end else if (request_kind == EVENT_WALK) begin
        foreach (window[i]) begin
          if (window[i].seq == request_seq && window[i].commit_cycle <= cycle - RedirectDelay) begin
            event_kind = EVENT_WALK;
            event_seq  = request_seq;
          end
        end
      end else if (auto_recover) begin
        // Redirect more often during a walk, which is only a few cycles long
        int scale = walking ? 10 : 1;
        if (chance_permil(knob_flush_permil)) begin
          event_kind = EVENT_FLUSH;
        end else if (chance_permil(scale * knob_restore_permil) && youngest_redirect_candidates(1'b1, found) > 0) begin
          event_kind       = EVENT_RESTORE;
          event_checkpoint = found[$urandom_range(found.size() - 1, 0)];
        end else if (chance_permil(scale * knob_walk_permil) && youngest_redirect_candidates(1'b0, found) > 0) begin
          event_kind = EVENT_WALK;
          event_seq  = found[$urandom_range(found.size() - 1, 0)];
        end
      end

      if (event_kind == EVENT_RESTORE) begin
        plan_restore.valid      = 1'b1;
        plan_restore.checkpoint = grt_checkpoint_t'(event_checkpoint);
      end

      // End a walk on a flush, with or without the beat of its cycle
      if (event_kind == EVENT_FLUSH && walking && chance_pct(50)) begin
        beat_driven = 1'b0;
        plan_rewind = 0;
      end
    endfunction

    function int release_limit();
      int limit = 0;
      int stop_seq = 32'h7fff_ffff;
      if (plan_flush_copy) return 0;
      if (event_kind == EVENT_WALK) stop_seq = event_seq;
      if (event_kind == EVENT_RESTORE) stop_seq = checkpoint_seq[event_checkpoint];
      foreach (window[i]) begin
        if (limit == RetireWidth || window[i].seq >= stop_seq) break;
        if (window[i].commit_cycle > cycle - ReleaseDelay || checkpoint_held(window[i])) break;
        limit++;
      end
      return limit;
    endfunction

    function void choose_release();
      int delta[NumPhys];
      int limit = release_limit();
      int released[$];
      int incremented[$];
      foreach (delta[t]) delta[t] = 0;
      plan_retire_count = 0;
      if (retire_request >= 0) begin
        if (limit >= retire_request) plan_retire_count = retire_request;
      end else if (auto_retire && chance_pct(knob_retire_pct)) begin
        plan_retire_count = $urandom_range(min_int(limit, knob_retire_max), 0);
      end

      // Apply the release rule in retirement order
      expect_free = '0;
      for (int s = 0; s < RetireWidth; s++) begin
        plan_release[s]       = $bits(grt_release_t)'({$urandom, $urandom});
        plan_release[s].valid = 1'b0;
        plan_release[s].tag     = grt_tag_t'(random_tag());
        plan_release[s].old_tag = grt_tag_t'(random_tag());
        if (s < plan_retire_count && window[s].has_dest) begin
          entry_t entry = window[s];
          plan_release[s].valid      = 1'b1;
          plan_release[s].eliminated = entry.eliminated;
          plan_release[s].tag        = grt_tag_t'(entry.tag);
          plan_release[s].old_tag    = grt_tag_t'(entry.old_tag);
          if (entry.eliminated) begin
            delta[entry.tag]++;
            incremented.push_back(entry.tag);
          end
          expect_free[s] = count[entry.old_tag] + delta[entry.old_tag] == 0;
          if (!expect_free[s]) delta[entry.old_tag]--;
          foreach (released[k]) stat_double_release += int'(released[k] == entry.old_tag);
          foreach (incremented[k]) stat_mixed_release += int'(incremented[k] == entry.old_tag);
          released.push_back(entry.old_tag);
        end
      end
    endfunction

    function void choose_commit();
      int free_ids[$];
      int port = 0;
      plan_commit = 1'b0;
      for (int c = 0; c < CheckpointsPerGroup; c++) begin
        plan_checkpoint[c]       = $bits(grt_checkpoint_write_t)'($urandom);
        plan_checkpoint[c].valid = 1'b0;
      end
      if (!s2_valid || event_kind != EVENT_NONE || walking || flush_pending() || plan_flush_copy) return;
      if (free_list.size() < group_dests) begin
        stat_stalls++;
        return;
      end
      if (!chance_pct(knob_ready_pct)) return;
      plan_commit = 1'b1;

      // Hand free checkpoints to the requesting branches in slot order
      foreach (checkpoint_valid[k]) begin
        if (!checkpoint_valid[k]) free_ids.push_back(k);
      end
      free_ids.shuffle();
      for (int i = s2_plan.first; i <= s2_plan.last; i++) begin
        if (s2_plan.slot[i].kind == SLOT_BRANCH && s2_plan.slot[i].want_checkpoint && port < CheckpointsPerGroup && port < free_ids.size()) begin
          plan_checkpoint[port].valid      = 1'b1;
          plan_checkpoint[port].checkpoint = grt_checkpoint_t'(free_ids[port]);
          plan_checkpoint[port].slot       = grt_slot_t'(i);
          port++;
        end
      end
    endfunction

    function void plan_cycle();
      choose_recovery();
      choose_release();
      evaluate_group();
      choose_commit();
      check_decisions = event_kind == EVENT_NONE;
    endfunction

    // -------------------------------------------------------------------------
    // Apply the cycle that ended at the last edge

    function void apply_commit();
      int tail = queue_tail();
      if (!plan_commit) return;
      stat_commits++;
      groups_committed++;
      for (int i = 0; i < DecodeWidth; i++) begin
        last_decision[i]   = decision[i];
        last_seq[i]        = -1;
        last_checkpoint[i] = -1;
        last_root_count[i] = root_count[i];
        departed_tag[i]    = grt_tag_t'(random_tag());
      end

      for (int i = s2_plan.first; i <= s2_plan.last; i++) begin
        slot_plan_t sp = s2_plan.slot[i];
        entry_t     entry;
        entry              = '0;
        entry.seq          = next_seq++;
        entry.commit_cycle = cycle;
        entry.branch       = sp.kind == SLOT_BRANCH;
        last_seq[i]        = entry.seq;
        if (is_writer(sp.kind)) begin
          entry.has_dest   = 1'b1;
          entry.dest       = sp.dest;
          entry.tag        = slot_tag[i];
          entry.old_tag    = spec_map[sp.dest];
          entry.eliminated = expect_eliminated[i];
          if (entry.eliminated) begin
            queue.push_back(entry.tag);
            tail++;
          end else begin
            if (free_list.size() == 0 || free_list[0] != entry.tag) fail("model allocated a tag off the free list");
            void'(free_list.pop_front());
          end
          spec_map[sp.dest] = entry.tag;
          departed_tag[i]   = grt_tag_t'(entry.tag);
        end
        for (int c = 0; c < CheckpointsPerGroup; c++) begin
          if (plan_checkpoint[c].valid && int'(plan_checkpoint[c].slot) == i) begin
            int k = int'(plan_checkpoint[c].checkpoint);
            checkpoint_valid[k]    = 1'b1;
            checkpoint_seq[k]      = entry.seq;
            saved_tail[k]          = tail;
            entry.holds_checkpoint = 1'b1;
            entry.checkpoint       = k;
            last_checkpoint[i]     = k;
          end
        end
        window.push_back(entry);

        // Count coverage
        if (sp.kind == SLOT_OTHER_MOVE) stat_other_moves++;
        if (sp.kind != SLOT_MOVE) continue;
        case (decision[i])
          DECISION_ELIMINATED: stat_eliminated++;
          DECISION_COUNT:      stat_fallback_count++;
          DECISION_QUEUE:      stat_fallback_queue++;
          default:             ;
        endcase
        if (decision[i] == DECISION_ELIMINATED) begin
          stat_fresh    += int'(root_fresh[i]);
          stat_departed += int'(root_departed[i]);
          stat_chain    += int'(s2_slot[i].root_port != s2_slot[i].src[0].port);
          stat_shared   += int'(root_shares[i] > 0);
        end
        stat_saturated += int'(root_count[i] == CountLimit);
      end
      if (queue.size() > max_queue_length) max_queue_length = queue.size();
    endfunction

    function void apply_release();
      if (plan_retire_count == 0) return;
      for (int s = 0; s < RetireWidth; s++) begin
        last_release_valid[s] = 1'b0;
        last_release_free[s]  = 1'b0;
        last_release_old[s]   = -1;
      end
      for (int s = 0; s < plan_retire_count; s++) begin
        entry_t entry = window.pop_front();
        if (!entry.has_dest) continue;
        if (entry.eliminated) begin
          if (queue.size() == 0 || queue[0] != entry.tag) fail("model queue head disagrees with a retiring move");
          void'(queue.pop_front());
          queue_head++;
          count[entry.tag]++;
        end
        committed_map[entry.dest] = entry.tag;
        last_release_valid[s] = 1'b1;
        last_release_old[s]   = entry.old_tag;
        if (count[entry.old_tag] == 0) begin
          if (!expect_free[s]) fail("model release disagrees with its plan");
          check_unreferenced(entry.old_tag);
          push_tag.push_back(entry.old_tag);
          push_cycle.push_back(cycle + 1);
          last_release_free[s] = 1'b1;
          stat_frees++;
        end else begin
          if (expect_free[s]) fail("model release disagrees with its plan");
          count[entry.old_tag]--;
          if (!committed_holds(entry.old_tag)) fail($sformatf("tag %0d kept without a committed reference", entry.old_tag));
          stat_kept++;
        end
      end
      if (retire_request >= 0 && plan_retire_count == retire_request) retire_request = -1;
    endfunction

    function void apply_recovery();
      case (event_kind)
        EVENT_RESTORE: begin
          int branch_seq = checkpoint_seq[event_checkpoint];
          int queued = queue.size();
          if (walking) stat_walk_restores++;
          squash_younger(branch_seq);
          if (queue_tail() != saved_tail[event_checkpoint]) fail("model queue disagrees with the saved tail");
          foreach (checkpoint_valid[k]) begin
            if (checkpoint_valid[k] && checkpoint_seq[k] >= branch_seq) checkpoint_valid[k] = 1'b0;
          end
          stat_restores++;
          stat_restore_squash += int'(queue.size() < queued);
          walking   = 1'b0;
          load_from = cycle + 1;
        end
        EVENT_WALK: begin
          if (walking) begin
            apply_beat();
            stat_walk_redirects++;
          end
          while (window.size() > 0 && window[$].seq > event_seq) walk_list.push_front(window.pop_back());
          walking  = 1'b1;
          walk_seq = event_seq;
          stat_walks++;
        end
        EVENT_FLUSH: begin
          if (walking && beat_driven) apply_beat();
          walking = 1'b0;
          foreach (checkpoint_valid[k]) checkpoint_valid[k] = 1'b0;
          flush_copy_cycle = cycle + 2;
          load_from        = cycle + 3;
          stat_flushes++;
        end
        default: begin
          if (walking) begin
            apply_beat();
            if (beat_done) begin
              walking   = 1'b0;
              load_from = cycle + 1;
            end
          end
        end
      endcase
      stat_rewinds += int'(plan_rewind > 0 && event_kind != EVENT_RESTORE);

      // Empty the queue and the window on the flush copy
      if (plan_flush_copy) begin
        squash_younger(-1);
        if (queue.size() != 0) fail("model queue not empty after the flush copy");
        for (int r = first_reg; r < first_reg + num_regs; r++) begin
          if (spec_map[r] != committed_map[r]) fail("model map differs from the committed map after the flush copy");
        end
        flush_copy_cycle = -1;
      end
      if (event_kind == request_kind) request_kind = EVENT_NONE;
    endfunction

    function void resolve_checkpoints();
      if (!auto_resolve) return;
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && in_kept_window(checkpoint_seq[k]) && chance_pct(knob_resolve_pct)) checkpoint_valid[k] = 1'b0;
      end
    endfunction

    function void resolve_all();
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && in_kept_window(checkpoint_seq[k])) checkpoint_valid[k] = 1'b0;
      end
    endfunction

    function bit can_load();
      if (event_kind != EVENT_NONE || walking || flush_pending() || plan_flush_copy || cycle < load_from) return 1'b0;
      if (s2_valid && !plan_commit) return 1'b0;
      if (window.size() + walk_list.size() + DecodeWidth > WindowLimit) return 1'b0;
      if (script.size() > 0) return 1'b1;
      return auto_groups && chance_pct(knob_group_pct);
    endfunction

    function void update();
      bit load = can_load();
      if (load) build_next_group((script.size() > 0) ? script.pop_front() : random_group());
      apply_commit();
      apply_release();
      apply_recovery();
      if (plan_commit || event_kind != EVENT_NONE) s2_valid = 1'b0;
      if (load) install_next_group();
      while (push_cycle.size() > 0 && push_cycle[0] <= cycle) begin
        free_list.push_back(push_tag.pop_front());
        void'(push_cycle.pop_front());
      end
      resolve_checkpoints();
      if (queue.size() == ElimQueueDepth) stat_queue_full++;
      cycle++;
      check_state();
    endfunction

    // -------------------------------------------------------------------------
    // Directed groups

    function void begin_group(int first = 0);
      draft.first = first;
      draft.last  = first - 1;
      for (int i = 0; i < DecodeWidth; i++) draft.slot[i] = empty_slot();
    endfunction

    function void add_slot(slot_kind_e kind, int dest, int source, bit want_checkpoint);
      slot_plan_t slot = empty_slot();
      if (draft.last + 1 >= DecodeWidth) fail("directed group has more than six slots");
      slot.kind            = kind;
      slot.dest            = dest;
      slot.source          = source;
      slot.want_checkpoint = want_checkpoint;
      draft.last++;
      draft.slot[draft.last] = slot;
    endfunction

    function void add_move(int dest, int source);
      add_slot(SLOT_MOVE, dest, source, 1'b0);
    endfunction

    function void add_write(int dest);
      add_slot(SLOT_WRITE, dest, -1, 1'b0);
    endfunction

    function void add_branch(bit want_checkpoint);
      add_slot(SLOT_BRANCH, 0, -1, want_checkpoint);
    endfunction

    function void add_other();
      add_slot(SLOT_OTHER_WRITE, $urandom_range(31, 0), -1, 1'b0);
    endfunction

    // Decisions of the last committed group, E eliminated, C or Q fallback, - no candidate
    function void expect_decisions(string what, string pattern);
      string observed = "";
      for (int i = 0; i < DecodeWidth; i++) begin
        case (last_decision[i])
          DECISION_ELIMINATED: observed = {observed, "E"};
          DECISION_COUNT:      observed = {observed, "C"};
          DECISION_QUEUE:      observed = {observed, "Q"};
          DECISION_BOTH:       observed = {observed, "B"};
          default:             observed = {observed, "-"};
        endcase
      end
      if (observed.substr(0, pattern.len() - 1) != pattern) begin
        fail($sformatf("%s: model decisions %s, scenario needs %s", what, observed, pattern));
      end
      $display("[%s] %s: decisions %s", test_name, what, observed.substr(0, pattern.len() - 1));
    endfunction

    // Release outcome of the last retirement, F freed, K kept, - no release
    function void expect_releases(string what, string pattern);
      string observed = "";
      for (int s = 0; s < RetireWidth; s++) begin
        observed = {observed, !last_release_valid[s] ? "-" : (last_release_free[s] ? "F" : "K")};
      end
      if (observed.substr(0, pattern.len() - 1) != pattern) begin
        fail($sformatf("%s: model releases %s, scenario needs %s", what, observed, pattern));
      end
      $display("[%s] %s: releases %s", test_name, what, observed.substr(0, pattern.len() - 1));
    endfunction

    // -------------------------------------------------------------------------
    // Knobs and reports

    function void knobs_default();
      auto_groups         = 1'b1;
      auto_retire         = 1'b1;
      auto_recover        = 1'b1;
      auto_resolve        = 1'b1;
      knob_group_pct      = 80;
      knob_ready_pct      = 85;
      knob_split_pct      = 15;
      knob_move_pct       = 40;
      knob_write_pct      = 35;
      knob_chain_pct      = 35;
      knob_fanout_pct     = 5;
      knob_hot_regs       = 4;
      knob_checkpoint_pct = 70;
      knob_retire_pct     = 70;
      knob_retire_max     = RetireWidth;
      knob_restore_permil = 15;
      knob_walk_permil    = 10;
      knob_flush_permil   = 3;
      knob_resolve_pct    = 6;
      knob_beat_max       = WalkWidth;
    endfunction

    function void knobs_directed();
      knobs_default();
      auto_groups    = 1'b0;
      auto_retire    = 1'b0;
      auto_recover   = 1'b0;
      auto_resolve   = 1'b0;
      knob_ready_pct = 100;
    endfunction

    function void knobs_phase();
      knob_group_pct      = $urandom_range(100, 40);
      knob_ready_pct      = $urandom_range(100, 50);
      knob_split_pct      = $urandom_range(30, 0);
      knob_move_pct       = $urandom_range(70, 15);
      knob_write_pct      = $urandom_range(90 - knob_move_pct, 5);
      knob_chain_pct      = $urandom_range(70, 0);
      knob_fanout_pct     = $urandom_range(10, 0);
      knob_hot_regs       = $urandom_range(num_regs, 2);
      if (chance_pct(50)) knob_hot_regs = $urandom_range(4, 2);
      knob_checkpoint_pct = $urandom_range(100, 20);
      knob_retire_pct     = $urandom_range(100, 40);
      knob_retire_max     = $urandom_range(RetireWidth, 1);
      knob_restore_permil = $urandom_range(30, 0);
      knob_walk_permil    = $urandom_range(25, 0);
      knob_flush_permil   = $urandom_range(5, 0);
      knob_resolve_pct    = $urandom_range(20, 2);
      knob_beat_max       = $urandom_range(WalkWidth, 1);

      // Fill the queue now and then
      if (chance_pct(15)) begin
        knob_move_pct   = 70;
        knob_write_pct  = 20;
        knob_fanout_pct = 60;
        knob_retire_pct = 5;
      end
    endfunction

    // Count the tags that have a committed count
    function int shared_tags();
      int total = 0;
      foreach (count[t]) total += int'(count[t] != 0);
      return total;
    endfunction

    function void report(string phase);
      $display("[%s] %s cycle %0d commits %0d eliminated %0d fallbacks %0d by count %0d by queue, fresh %0d departed %0d chain %0d shared %0d saturated %0d",
               test_name, phase, cycle, stat_commits, stat_eliminated, stat_fallback_count, stat_fallback_queue,
               stat_fresh, stat_departed, stat_chain, stat_shared, stat_saturated);
      $display("[%s] %s restores %0d walks %0d walk redirects %0d walk restores %0d rewinds %0d flushes %0d, frees %0d kept %0d double %0d mixed %0d, queue full %0d stalls %0d resets %0d",
               test_name, phase, stat_restores, stat_walks, stat_walk_redirects, stat_walk_restores, stat_rewinds,
               stat_flushes, stat_frees, stat_kept, stat_double_release, stat_mixed_release, stat_queue_full,
               stat_stalls, stat_resets);
      $display("[%s] %s shared-tag table: most entries %0d, takes %0d, frees %0d, cycles with both %0d, cycles with four of each %0d",
               test_name, phase, stat_table_max, stat_table_takes, stat_table_frees, stat_table_swaps, stat_table_wide);
    endfunction

    function void require(int value, string what);
      if (value == 0) fail($sformatf("no %s seen", what));
    endfunction

  endclass

  // Clock and reset
  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #(ClockPeriod / 2) clk_i = ~clk_i;

  // Unit under test
  grt_steer_slot_t       [DecodeWidth-1:0]         rename_mvelim_slot_s2;
  grt_lookup_t           [MapReadPorts-1:0]        rename_mvelim_lookup_s2;
  grt_tag_t              [MapReadPorts-1:0]        map_mvelim_read_tag_s2;
  grt_tag_t              [DecodeWidth-1:0]         map_mvelim_departed_tag_s2;
  grt_tag_t              [DecodeWidth-1:0]         free_mvelim_tag_s2;
  logic                                            rename_mvelim_commit_s2;
  logic                  [DecodeWidth-1:0]         mvelim_rename_eliminated_s2;
  grt_tag_t              [DecodeWidth-1:0]         mvelim_rename_tag_s2;
  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_mvelim_checkpoint_s2;
  grt_checkpoint_ref_t                             recover_mvelim_restore_ex;
  logic                                            recover_mvelim_flush_r2;
  grt_retire_count_t                               recover_mvelim_rewind_wk;
  grt_release_t          [RetireWidth-1:0]         retire_mvelim_release_r1;
  logic                  [RetireWidth-1:0]         mvelim_retire_free_r1;

  grt_mvelim #(
    .Domain (grt_domain_e'(DomainIndex)),
    .NumPhys(NumPhys)
  ) u_mvelim (
    .clk_i,
    .rst_ni,
    .rename_mvelim_slot_s2,
    .rename_mvelim_lookup_s2,
    .map_mvelim_read_tag_s2,
    .map_mvelim_departed_tag_s2,
    .free_mvelim_tag_s2,
    .rename_mvelim_commit_s2,
    .mvelim_rename_eliminated_s2,
    .mvelim_rename_tag_s2,
    .recover_mvelim_checkpoint_s2,
    .recover_mvelim_restore_ex,
    .recover_mvelim_flush_r2,
    .recover_mvelim_rewind_wk,
    .retire_mvelim_release_r1,
    .mvelim_retire_free_r1
  );

  mvelim_model #(
    .NumPhys    (NumPhys),
    .DomainIndex(DomainIndex)
  ) model;

  bit cycle_request;
  bit model_ready;
  localparam int TableEntries = (ArchRegs - FirstReg[DomainIndex]) / 2 + RetireWidth;

  logic [TableEntries-1:0] table_valid_seen;

  // Compare the shared-tag table with the model's committed counts
  // Every tag with a nonzero count must have exactly one valid entry with that count, and no
  // other entry may be valid.
  function automatic void check_table();
    int entries_of[NumPhys];
    int occupancy = 0;
    int takes = 0;
    int frees = 0;
    foreach (entries_of[t]) entries_of[t] = 0;
    for (int e = 0; e < TableEntries; e++) begin
      takes += int'(u_mvelim.shared_valid_q[e] && !table_valid_seen[e]);
      frees += int'(!u_mvelim.shared_valid_q[e] && table_valid_seen[e]);
      if (!u_mvelim.shared_valid_q[e]) continue;
      occupancy++;
      if (int'(u_mvelim.shared_q[e].tag) >= NumPhys) model.fail($sformatf("table entry %0d holds tag %0d out of range", e, u_mvelim.shared_q[e].tag));
      entries_of[u_mvelim.shared_q[e].tag]++;
      if (int'(u_mvelim.shared_q[e].count) != model.count[u_mvelim.shared_q[e].tag]) begin
        model.fail($sformatf("table entry %0d: tag %0d with count %0d, model count %0d", e, u_mvelim.shared_q[e].tag,
                             u_mvelim.shared_q[e].count, model.count[u_mvelim.shared_q[e].tag]));
      end
    end
    foreach (entries_of[t]) begin
      if (entries_of[t] != int'(model.count[t] != 0)) begin
        model.fail($sformatf("tag %0d with model count %0d has %0d table entries", t, model.count[t], entries_of[t]));
      end
    end
    if (occupancy > model.stat_table_max) model.stat_table_max = occupancy;
    model.stat_table_takes += takes;
    model.stat_table_frees += frees;
    model.stat_table_swaps += int'(takes > 0 && frees > 0);
    model.stat_table_wide  += int'(takes >= 4 && frees >= 4);
    table_valid_seen = u_mvelim.shared_valid_q;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle driver

  task automatic run_cycle();
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  // Drive at edge plus 1, check at edge plus 2, update the model after the next edge
  initial begin
    wait (model_ready);
    void'($urandom(model.seed + 1));
    forever begin
      wait (cycle_request);
      model.plan_cycle();
      rename_mvelim_slot_s2        = model.plan_slot;
      rename_mvelim_lookup_s2      = model.s2_lookup;
      map_mvelim_read_tag_s2       = model.s2_read_tag;
      map_mvelim_departed_tag_s2   = model.departed_tag;
      free_mvelim_tag_s2           = model.plan_free_tag;
      rename_mvelim_commit_s2      = model.plan_commit;
      recover_mvelim_checkpoint_s2 = model.plan_checkpoint;
      recover_mvelim_restore_ex    = model.plan_restore;
      recover_mvelim_flush_r2      = model.plan_flush_copy;
      recover_mvelim_rewind_wk     = grt_retire_count_t'(model.plan_rewind);
      retire_mvelim_release_r1     = model.plan_release;
      #1;

      // Check decisions and root tags
      if (model.check_decisions) begin
        for (int i = 0; i < DecodeWidth; i++) begin
          if (mvelim_rename_eliminated_s2[i] !== model.expect_eliminated[i]) begin
            model.fail($sformatf({"slot %0d eliminated %b, expected %b (%s, root port %0d, %s root tag %0d, ",
                                  "root count %0d, %0d earlier sharers, %0d earlier candidates, queue length %0d)"},
                                 i, mvelim_rename_eliminated_s2[i], model.expect_eliminated[i],
                                 model.plan_slot[i].valid ? model.s2_plan.slot[i].kind.name() : "invalid slot",
                                 model.plan_slot[i].root_port,
                                 model.root_name(i), model.expect_tag[i], model.root_count[i], model.root_shares[i],
                                 model.candidates_before[i], model.queue.size()));
          end
          if (model.expect_eliminated[i] && mvelim_rename_tag_s2[i] !== grt_tag_t'(model.expect_tag[i])) begin
            model.fail($sformatf("slot %0d root tag %0d, expected %0d (%s root)", i, mvelim_rename_tag_s2[i],
                                 model.expect_tag[i], model.root_name(i)));
          end
        end
      end

      // Check release decisions
      for (int s = 0; s < RetireWidth; s++) begin
        if (model.plan_release[s].valid && mvelim_retire_free_r1[s] !== model.expect_free[s]) begin
          string kind;
          kind = model.plan_release[s].eliminated ? "eliminated" : "ordinary";
          model.fail($sformatf("release %0d (%s, tag %0d, old tag %0d with count %0d) free %b, expected %b",
                               s, kind, model.plan_release[s].tag, model.plan_release[s].old_tag,
                               model.count[int'(model.plan_release[s].old_tag)], mvelim_retire_free_r1[s],
                               model.expect_free[s]));
        end
      end

      @(posedge clk_i);
      #1;
      model.update();
      check_table();
      cycle_request = 1'b0;
    end
  end

  // Hold reset with junk on every input, then release after an edge
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    repeat (cycles) begin
      rename_mvelim_slot_s2        = $bits(rename_mvelim_slot_s2)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      rename_mvelim_lookup_s2      = $bits(rename_mvelim_lookup_s2)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      map_mvelim_read_tag_s2       = $bits(map_mvelim_read_tag_s2)'({$urandom, $urandom, $urandom});
      map_mvelim_departed_tag_s2   = $bits(map_mvelim_departed_tag_s2)'({$urandom, $urandom});
      free_mvelim_tag_s2           = $bits(free_mvelim_tag_s2)'({$urandom, $urandom});
      rename_mvelim_commit_s2      = 1'($urandom);
      recover_mvelim_checkpoint_s2 = $bits(recover_mvelim_checkpoint_s2)'($urandom);
      recover_mvelim_restore_ex    = $bits(recover_mvelim_restore_ex)'($urandom);
      recover_mvelim_flush_r2      = 1'($urandom);
      recover_mvelim_rewind_wk     = $bits(recover_mvelim_rewind_wk)'($urandom);
      retire_mvelim_release_r1     = $bits(retire_mvelim_release_r1)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      @(posedge clk_i);
      #1;
      model.cycle++;
    end
    rst_ni = 1'b1;
    model.reset();
    table_valid_seen = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Directed steps

  // Commit the draft group
  task automatic send(string what);
    int target = model.groups_committed + 1;
    int waited = 0;
    model.script.push_back(model.draft);
    while (model.groups_committed < target) begin
      run_cycle();
      if (++waited > 100) model.fail($sformatf("group '%s' was not committed", what));
    end
  endtask

  // Retire exactly the oldest entries in one cycle
  task automatic retire(int entries);
    int waited = 0;
    model.retire_request = entries;
    while (model.retire_request >= 0) begin
      run_cycle();
      if (++waited > 100) model.fail($sformatf("%0d entries did not retire", entries));
    end
  endtask

  task automatic drain();
    model.resolve_all();
    while (model.window.size() > 0) retire(model.min_int(RetireWidth, model.window.size()));
    repeat (3) run_cycle();
  endtask

  task automatic recover(event_kind_e kind, int target);
    int waited = 0;
    model.request_kind       = kind;
    model.request_checkpoint = target;
    model.request_seq        = target;
    while (model.request_kind != EVENT_NONE || model.walking || model.flush_pending()) begin
      run_cycle();
      if (++waited > 100) model.fail($sformatf("recovery %s did not finish", kind.name()));
    end
    run_cycle();
  endtask

  // Squash after a branch by the given recovery, or everything on a flush
  task automatic squash(event_kind_e kind, int checkpoint, int seq);
    recover(kind, (kind == EVENT_RESTORE) ? checkpoint : seq);
    $display("[%s] squashed by %s", model.test_name, kind.name());
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random();
    model.knobs_default();
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      repeat (500) run_cycle();
      if (block % 10 == 9) model.report("progress");

      // Assert reset inside a cycle while traffic is driven
      if (block == 33 || block == 66) begin
        repeat ($urandom_range(ClockPeriod - 2, 1)) #1;
        apply_reset($urandom_range(4, 1));
        model.stat_resets++;
      end
    end
    model.require(model.stat_eliminated, "elimination");
    model.require(model.stat_fallback_count, "fallback on the count");
    model.require(model.stat_fallback_queue, "fallback on the queue");
    model.require(model.stat_fresh, "fresh root");
    model.require(model.stat_departed, "departed root");
    model.require(model.stat_chain, "chain of moves");
    model.require(model.stat_shared, "shared root in a group");
    model.require(model.stat_saturated, "saturated root");
    model.require(model.stat_other_moves, "move of the other domain");
    model.require(model.stat_queue_full, "full queue");
    model.require(model.stat_restores, "restore");
    model.require(model.stat_restore_squash, "restore that squashed an elimination");
    model.require(model.stat_walks, "walk");
    model.require(model.stat_walk_redirects, "redirect during a walk");
    model.require(model.stat_walk_restores, "restore during a walk");
    model.require(model.stat_rewinds, "rewind");
    model.require(model.stat_flushes, "flush");
    model.require(model.stat_frees, "freed tag");
    model.require(model.stat_kept, "kept tag");
    model.require(model.stat_double_release, "tag released twice in a group");
    model.require(model.stat_mixed_release, "increment and release of a tag in a group");
    model.require(model.stat_resets, "reset");
    model.require(model.stat_table_swaps, "table free and take in one cycle");
  endtask

  task automatic test_saturate();
    event_kind_e kinds[3] = '{EVENT_RESTORE, EVENT_WALK, EVENT_FLUSH};
    int shared_tag;
    model.knobs_directed();
    shared_tag = model.spec_map[1];

    // Share the tag of x1 three ways
    model.begin_group();
    model.add_move(2, 1);
    model.add_move(3, 1);
    send("mv x2,x1; mv x3,x1");
    model.expect_decisions("two sharers", "EE");
    drain();

    // Squash an elimination at a saturated count by each kind of recovery
    foreach (kinds[round]) begin
      int branch_checkpoint;
      int branch_seq;
      model.begin_group();
      model.add_branch(kinds[round] == EVENT_RESTORE);
      model.add_move(4, 1);
      send("branch; mv x4,x1");
      model.expect_decisions("third sharer in flight", "-E");
      branch_checkpoint = model.last_checkpoint[0];
      branch_seq        = model.last_seq[0];
      if (model.last_root_count[1] != 2) model.fail("root count before the third sharer is not 2");
      model.begin_group();
      model.add_move(5, 1);
      send("mv x5,x1");
      model.expect_decisions("fourth sharer", "C");
      if (model.last_root_count[0] != CountLimit) model.fail("root count of the fourth sharer is not 3");
      squash(kinds[round], branch_checkpoint, branch_seq);

      // Eliminate one more move at count 2, then fall back on the next
      model.begin_group();
      model.add_branch(1'b0);
      model.add_move(4, 1);
      model.add_move(6, 1);
      send("branch; mv x4,x1; mv x6,x1");
      model.expect_decisions("after the squash", "-EC");
      if (round < 2) squash(EVENT_WALK, -1, model.last_seq[0]);
    end

    // Saturate the committed count
    drain();
    if (model.count[shared_tag] != CountLimit) model.fail("committed count did not reach 3");
    model.begin_group();
    model.add_move(5, 1);
    model.add_move(6, 4);
    send("mv x5,x1; mv x6,x4");
    model.expect_decisions("committed count 3", "CC");
    drain();

    // Release the four references, the last one frees the tag
    for (int r = 1; r <= 4; r++) begin
      model.begin_group();
      model.add_write(r);
      send($sformatf("write x%0d", r));
      drain();
      if (model.last_release_old[0] != shared_tag) model.fail("retired write did not release the shared tag");
      model.expect_releases($sformatf("release by x%0d", r), (r == 4) ? "F" : "K");
    end

    // Eliminate a move of a new tag
    model.begin_group();
    model.add_move(2, 3);
    send("mv x2,x3");
    model.expect_decisions("fresh sharer", "E");
    drain();
  endtask

  task automatic test_shared_root();
    int shared_tag;
    int branch_seq;
    model.knobs_directed();
    shared_tag = model.spec_map[1];

    // Share one tag between x1, x4 and x7
    model.begin_group();
    model.add_move(4, 1);
    model.add_move(7, 1);
    send("mv x4,x1; mv x7,x1");
    model.expect_decisions("setup", "EE");
    drain();
    if (model.count[shared_tag] != 2) model.fail("committed count is not 2");

    // Count moves of different registers against one tag
    model.begin_group();
    model.add_branch(1'b1);
    model.add_move(5, 1);
    model.add_move(6, 4);
    send("mv x5,x1; mv x6,x4");
    model.expect_decisions("shared root in one group", "-EC");
    squash(EVENT_RESTORE, model.last_checkpoint[0], -1);

    // Repeat in the other order and across two groups
    model.begin_group();
    model.add_branch(1'b1);
    model.add_move(6, 4);
    model.add_move(5, 7);
    send("mv x6,x4; mv x5,x7");
    model.expect_decisions("reversed order", "-EC");
    squash(EVENT_RESTORE, model.last_checkpoint[0], -1);
    model.begin_group();
    model.add_branch(1'b0);
    model.add_move(5, 1);
    send("branch; mv x5,x1");
    branch_seq = model.last_seq[0];
    model.begin_group();
    model.add_move(6, 4);
    send("mv x6,x4");
    model.expect_decisions("second group", "C");
    squash(EVENT_WALK, -1, branch_seq);

    // Share the count of the root along a chain
    model.begin_group();
    model.add_move(5, 1);
    model.add_move(6, 5);
    model.add_write(2);
    model.add_move(3, 2);
    send("mv x5,x1; mv x6,x5; write x2; mv x3,x2");
    model.expect_decisions("chain", "EC-E");
    drain();

    // Release every reference of the shared tag
    for (int r = 1; r <= 7; r++) begin
      if (model.committed_map[r] != shared_tag) continue;
      model.begin_group();
      model.add_write(r);
      send($sformatf("write x%0d", r));
      drain();
      model.expect_releases($sformatf("release by x%0d", r), (r == 7) ? "F" : "K");
    end
    if (model.committed_holds(shared_tag)) model.fail("shared tag still mapped");
  endtask

  task automatic test_queue_full();
    model.knobs_directed();

    // Fill twelve entries from fresh roots, three per root
    for (int g = 0; g < 4; g++) begin
      model.begin_group();
      model.add_write(1);
      model.add_move(2, 1);
      model.add_move(3, 1);
      model.add_move(4, 1);
      send("write x1; mv x2,x1; mv x3,x1; mv x4,x1");
      model.expect_decisions("fill", "-EEE");
    end
    model.begin_group();
    model.add_move(5, 6);
    send("mv x5,x6");
    model.expect_decisions("thirteenth", "E");
    if (model.queue.size() != 13) model.fail("queue does not hold 13 entries");

    // Take room for an earlier candidate that fell back
    model.begin_group();
    model.add_move(7, 1);
    model.add_write(5);
    model.add_move(6, 5);
    model.add_move(2, 5);
    model.add_move(3, 5);
    send("mv x7,x1; write x5; mv x6,x5; mv x2,x5; mv x3,x5");
    model.expect_decisions("room at 13", "C-EEQ");

    // Fill the last entry, then fall back on a full queue
    model.begin_group();
    model.add_move(4, 6);
    send("mv x4,x6");
    model.expect_decisions("sixteenth", "E");
    if (model.queue.size() != ElimQueueDepth) model.fail("queue is not full");
    model.begin_group();
    model.add_move(7, 3);
    model.add_move(1, 3);
    send("mv x7,x3; mv x1,x3");
    model.expect_decisions("full queue", "QQ");

    // Retire until one eliminated move has left the queue
    model.resolve_all();
    while (model.queue.size() == ElimQueueDepth) retire(1);
    model.begin_group();
    model.add_move(5, 3);
    model.add_move(6, 3);
    send("mv x5,x3; mv x6,x3");
    model.expect_decisions("one free entry", "EQ");

    // Drain, then every candidate finds room again
    drain();
    if (model.queue.size() != 0) model.fail("queue not empty after the drain");
    model.begin_group();
    model.add_move(2, 6);
    model.add_move(3, 5);
    model.add_move(4, 1);
    send("mv x2,x6; mv x3,x5; mv x4,x1");
    model.expect_decisions("drained", "EEE");
    drain();
  endtask

  task automatic test_retire_mix();
    int tag_x1;
    model.knobs_directed();

    // Retire a move and both releases of its tag together
    tag_x1 = model.spec_map[1];
    model.begin_group();
    model.add_move(2, 1);
    model.add_other();
    model.add_write(1);
    model.add_write(2);
    send("mv x2,x1; other; write x1; write x2");
    model.expect_decisions("mix", "E---");
    repeat (ReleaseDelay) run_cycle();
    retire(4);
    model.expect_releases("increment, keep, free", "F-KF");
    if (model.last_release_old[3] != tag_x1) model.fail("last release is not the moved tag");

    // Release one tag twice at committed count 1
    model.begin_group();
    model.add_move(4, 3);
    send("mv x4,x3");
    drain();
    model.begin_group();
    model.add_write(3);
    model.add_write(4);
    send("write x3; write x4");
    repeat (ReleaseDelay) run_cycle();
    retire(2);
    model.expect_releases("double release", "KF");

    // Release a tag ahead of its increment
    model.begin_group();
    model.add_move(6, 5);
    send("mv x6,x5");
    drain();
    model.begin_group();
    model.add_write(5);
    model.add_move(7, 6);
    send("write x5; mv x7,x6");
    model.expect_decisions("release then move", "-E");
    repeat (ReleaseDelay) run_cycle();
    retire(2);
    model.expect_releases("release then increment", "KF");
    model.begin_group();
    model.add_write(6);
    model.add_other();
    model.add_write(7);
    send("write x6; other; write x7");
    repeat (ReleaseDelay) run_cycle();
    retire(3);
    model.expect_releases("both sharers", "K-F");

    // Move onto a register that already holds the source tag
    model.begin_group();
    model.add_move(2, 1);
    send("mv x2,x1");
    drain();
    model.begin_group();
    model.add_move(2, 1);
    send("mv x2,x1 again");
    model.expect_decisions("same tag", "E");
    repeat (ReleaseDelay) run_cycle();
    retire(1);
    model.expect_releases("old tag equals tag", "K");

    // Retire eight with two increments and four releases of one tag
    model.begin_group();
    model.add_move(3, 1);
    model.add_write(1);
    model.add_move(4, 3);
    model.add_write(2);
    model.add_write(3);
    model.add_other();
    send("mv x3,x1; write x1; mv x4,x3; write x2; write x3; other");
    model.begin_group();
    model.add_write(4);
    model.add_write(5);
    send("write x4; write x5");
    repeat (ReleaseDelay) run_cycle();
    retire(8);
    model.expect_releases("eight", "FKFKK-FF");
    drain();
  endtask

  // Retire the oldest entries in the cycle of a recovery
  task automatic retire_during(event_kind_e kind, int target, int entries);
    int waited = 0;
    model.retire_request     = entries;
    model.request_kind       = kind;
    model.request_checkpoint = target;
    model.request_seq        = target;
    run_cycle();
    if (model.retire_request >= 0 || model.request_kind != EVENT_NONE) begin
      model.fail($sformatf("%0d retirements and %s did not meet in one cycle", entries, kind.name()));
    end
    $display("[%s] %0d entries retired with %s", model.test_name, entries, kind.name());
    while (model.walking || model.flush_pending()) begin
      run_cycle();
      if (++waited > 100) model.fail($sformatf("recovery %s did not finish", kind.name()));
    end
    run_cycle();
  endtask

  task automatic test_table_takes();
    model.knobs_directed();

    // Move a tag and release it in one group, so that no entry is left
    model.begin_group();
    model.add_move(11, 10);
    model.add_write(10);
    send("mv x11,x10; write x10");
    model.expect_decisions("move then write", "E-");
    repeat (ReleaseDelay) run_cycle();
    retire(2);
    model.expect_releases("move and release", "FK");
    if (model.shared_tags() != 0) model.fail("a tag is shared after the move and its release");
    model.begin_group();
    model.add_write(11);
    send("write x11");
    drain();
    model.expect_releases("last reference", "F");

    // Move one tag twice in one group, then release its three references
    model.begin_group();
    model.add_move(12, 1);
    model.add_move(13, 1);
    send("mv x12,x1; mv x13,x1");
    model.expect_decisions("two moves", "EE");
    repeat (ReleaseDelay) run_cycle();
    retire(2);
    if (model.shared_tags() != 1) model.fail("two moves of one tag did not share it once");
    model.begin_group();
    model.add_write(1);
    model.add_write(12);
    send("write x1; write x12");
    repeat (ReleaseDelay) run_cycle();
    retire(2);
    model.expect_releases("first two references", "KK");
    model.begin_group();
    model.add_write(13);
    send("write x13");
    drain();
    model.expect_releases("third reference", "F");

    // Take, release and move again in one group, ending at count 1
    model.begin_group();
    model.add_move(14, 2);
    model.add_move(15, 2);
    model.add_write(2);
    model.add_move(16, 14);
    model.add_write(14);
    send("mv x14,x2; mv x15,x2; write x2; mv x16,x14; write x14");
    model.expect_decisions("mixed", "EE-E-");
    repeat (ReleaseDelay) run_cycle();
    retire(5);
    model.expect_releases("mixed", "FFKFK");
    if (model.shared_tags() != 1) model.fail("the mixed group did not leave one shared tag");
    drain();
  endtask

  task automatic test_table_full();
    event_kind_e kinds[4] = '{EVENT_NONE, EVENT_RESTORE, EVENT_WALK, EVENT_FLUSH};
    int bound = model.num_regs / 2;
    model.knobs_directed();
    foreach (kinds[round]) begin
      int branch_checkpoint;
      int branch_seq;

      // Give every register a tag of its own
      for (int r = model.first_reg; r < model.first_reg + model.num_regs; r += DecodeWidth) begin
        model.begin_group();
        for (int i = r; i < model.min_int(r + DecodeWidth, model.first_reg + model.num_regs); i++) model.add_write(i);
        send("writes");
      end
      drain();

      // Share every pair of registers, which fills the table to its bound
      for (int p = 0; p < bound; p += DecodeWidth) begin
        model.begin_group();
        for (int i = p; i < model.min_int(p + DecodeWidth, bound); i++) model.add_move(2 * i + 2, 2 * i + 1);
        send("pair moves");
      end
      drain();
      if (model.shared_tags() != bound) model.fail($sformatf("%0d shared tags, expected %0d", model.shared_tags(), bound));

      // Free four entries and take four in one group
      model.begin_group();
      model.add_write(2);
      model.add_write(4);
      model.add_write(6);
      model.add_write(8);
      model.add_move(1, 2);
      model.add_move(3, 4);
      send("write x2, x4, x6, x8; mv x1,x2; mv x3,x4");
      model.expect_decisions("takes", "----EE");
      model.begin_group();
      model.add_move(5, 6);
      model.add_move(7, 8);
      model.add_branch(kinds[round] == EVENT_RESTORE);
      model.add_move(9, 2);
      model.add_write(10);
      send("mv x5,x6; mv x7,x8; branch; mv x9,x2; write x10");
      model.expect_decisions("takes and squashed moves", "EE-E-");
      branch_checkpoint = model.last_checkpoint[2];
      branch_seq        = model.last_seq[2];
      repeat (ReleaseDelay) run_cycle();
      if (kinds[round] == EVENT_NONE) retire(8);
      else retire_during(kinds[round], (kinds[round] == EVENT_RESTORE) ? branch_checkpoint : branch_seq, 8);
      model.expect_releases("frees and takes", "KKKKFFFF");
      if (model.shared_tags() != bound) model.fail($sformatf("%0d shared tags after the group, expected %0d", model.shared_tags(), bound));
      drain();
    end
    model.require(model.stat_table_wide, "cycle with four frees and four takes");
    if (model.stat_table_max != bound) model.fail($sformatf("table held at most %0d entries, expected %0d", model.stat_table_max, bound));
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", model.test_name)) model.test_name = "random";
    if (!$value$plusargs("seed=%d", model.seed)) model.seed = 1;
    void'($urandom(model.seed));
    model_ready = 1'b1;
    $display("[%s] seed %0d NumPhys %0d domain %0d", model.test_name, model.seed, NumPhys, DomainIndex);

    model.knobs_default();
    apply_reset(3);

    case (model.test_name)
      "random":      test_random();
      "saturate":    test_saturate();
      "shared_root": test_shared_root();
      "queue_full":  test_queue_full();
      "retire_mix":  test_retire_mix();
      "table_takes": test_table_takes();
      "table_full":  test_table_full();
      default:       model.fail("unknown test");
    endcase

    model.report("done");
    $display("PASS %s seed %0d", model.test_name, model.seed);
    $finish;
  end

  // Stop a hung run
  initial begin
    #(64'd20_000_000);
    $fatal(1, "FAIL timeout");
  end

endmodule
