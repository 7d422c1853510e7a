// Ready-bit unit testbench

module grt_busy_tb
  import grt_pkg::*;
#(
  parameter int unsigned NumPhys = 224
);

  localparam int ClockPeriod  = 10;
  localparam int RandomCycles = 50000;
  localparam int ResetMapped  = 32;

  typedef enum int {
    TAG_FREE,
    TAG_BUSY,
    TAG_DONE
  } tag_state_e;

  typedef enum int {
    SLOT_NONE,
    SLOT_ALLOC,
    SLOT_ELIM
  } slot_kind_e;

  // Reference model and stimulus planner. A class keeps Verilator from inlining
  // the model into every call site.
  class busy_model #(
    int NumPhys = 224
  );

    string test_name;
    int    seed;
    int    cycle;

    // Ready bits as specified
    bit       ready[NumPhys];
    bit       departed_ready[DecodeWidth];
    grt_tag_t departed_tag[DecodeWidth];
    bit       departed_wrote[DecodeWidth];
    bit       departed_seen;

    // Tag life that keeps the random stimulus legal
    tag_state_e tag_state[NumPhys];

    // Group in S2
    bit                                 s2_valid;
    slot_kind_e                         slot_kind[DecodeWidth];
    int                                 slot_root[DecodeWidth];
    grt_tag_t    [ DecodeWidth-1:0]     slot_tag;
    grt_lookup_t [MapReadPorts-1:0]     lookup;
    grt_tag_t    [MapReadPorts-1:0]     read_tag;

    // Stimulus of the next cycle
    grt_wakeup_t [ WakeupWidth-1:0] plan_wakeup;
    bit                             plan_commit;
    logic        [ DecodeWidth-1:0] plan_alloc;
    grt_tag_t    [ DecodeWidth-1:0] plan_alloc_tag;
    logic        [ DecodeWidth-1:0] plan_slot_ready;

    // Traffic knobs
    int knob_group_pct;
    int knob_commit_pct;
    int knob_drop_permil;
    int knob_lookup_pct;
    int knob_group_hit_pct;
    int knob_departed_pct;
    int knob_alloc_pct;
    int knob_elim_pct;
    int knob_wake_pct;
    int knob_wake_max;
    int knob_wake_alloc_pct;
    int knob_wake_odd_pct;
    int knob_read_any_pct;
    int knob_release_max;

    // Coverage counters
    int stat_commits;
    int stat_clears;
    int stat_wakeups;
    int stat_wake_alloc;
    int stat_wake_alloc_multi;
    int stat_wake_alloc_held;
    int stat_wake_masked;
    int stat_map_ready;
    int stat_map_busy;
    int stat_map_woken;
    int stat_departed_ready;
    int stat_departed_busy;
    int stat_departed_woken;
    int stat_group_ready;
    int stat_group_busy;
    int stat_elim;
    int stat_held;
    int stat_sweeps;
    int stat_resets;

    function void fail(string message);
      $fatal(1, "FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    endfunction

    function grt_slot_t random_slot();
      return grt_slot_t'($urandom_range(DecodeWidth - 1, 0));
    endfunction

    function grt_tag_t random_tag();
      return grt_tag_t'($urandom_range(NumPhys - 1, 0));
    endfunction

    // Pick a tag of one state, or -1 when none is left
    // Probe at random first, because a scan of every tag in every call slows the run down.
    function int pick_tag(tag_state_e state, bit unpinned);
      int candidates[$];
      repeat (16) begin
        int tag = $urandom_range(NumPhys - 1, 0);
        if (tag_state[tag] == state && !(unpinned && pinned(grt_tag_t'(tag)))) return tag;
      end
      foreach (tag_state[t]) begin
        if (tag_state[t] == state && !(unpinned && pinned(grt_tag_t'(t)))) candidates.push_back(t);
      end
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(candidates.size() - 1, 0)];
    endfunction

    // -------------------------------------------------------------------------
    // Model state

    function void reset();
      foreach (ready[t]) begin
        ready[t]     = 1'b1;
        tag_state[t] = (t < ResetMapped) ? TAG_DONE : TAG_FREE;
      end
      foreach (departed_ready[s]) begin
        departed_ready[s] = 1'b0;
        departed_tag[s]   = '0;
        departed_wrote[s] = 1'b0;
      end
      departed_seen = 1'b0;
      s2_valid      = 1'b0;
      plan_quiet();
    endfunction

    function bit woken(grt_tag_t tag);
      foreach (plan_wakeup[w]) begin
        if (plan_wakeup[w].valid && plan_wakeup[w].tag == tag) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit cleared(grt_tag_t tag);
      if (!plan_commit) return 1'b0;
      foreach (plan_alloc[s]) begin
        if (plan_alloc[s] && plan_alloc_tag[s] == tag) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Ready bit of a tag as a lookup sees it in this cycle
    function bit tag_ready(grt_tag_t tag);
      if (int'(tag) >= NumPhys) fail($sformatf("model reads tag %0d out of range", tag));
      return ready[tag] || woken(tag);
    endfunction

    function bit expect_root(int port);
      grt_bypass_t bypass = lookup[port].bypass;
      if (bypass.group_hit) return 1'b0;
      if (bypass.departed_hit) begin
        return departed_ready[bypass.departed_slot] || woken(departed_tag[bypass.departed_slot]);
      end
      return tag_ready(read_tag[port]);
    endfunction

    function bit expect_ready(int port);
      if (lookup[port].bypass.group_hit) return plan_slot_ready[lookup[port].bypass.group_slot];
      return expect_root(port);
    endfunction

    // Tags that a held group or the departed group still names
    function bit pinned(grt_tag_t tag);
      foreach (departed_tag[s]) begin
        if (departed_wrote[s] && departed_tag[s] == tag) return 1'b1;
      end
      if (!s2_valid) return 1'b0;
      foreach (slot_kind[s]) begin
        if (slot_kind[s] != SLOT_NONE && slot_tag[s] == tag) return 1'b1;
      end
      foreach (lookup[p]) begin
        if (lookup[p].valid && !lookup[p].bypass.group_hit && !lookup[p].bypass.departed_hit
            && read_tag[p] == tag) begin
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Form the slot ready bits from this cycle's wakeups, as the top does
    function void finish_plan();
      foreach (plan_alloc[s]) begin
        plan_alloc[s] = s2_valid && slot_kind[s] == SLOT_ALLOC;
        if (plan_alloc[s]) plan_alloc_tag[s] = slot_tag[s];
        plan_slot_ready[s] = s2_valid && slot_kind[s] == SLOT_ELIM && expect_root(slot_root[s]);
      end
      if (!s2_valid) plan_commit = 1'b0;
    endfunction

    // Apply the cycle that ended at the last edge
    function void update();
      bit       next_ready[NumPhys];
      grt_tag_t new_departed[DecodeWidth];
      int       pairs = 0;

      // Set woken tags, and let an allocation clear win
      foreach (ready[t]) begin
        next_ready[t] = (ready[t] || woken(grt_tag_t'(t))) && !cleared(grt_tag_t'(t));
      end
      foreach (plan_wakeup[w]) begin
        if (plan_wakeup[w].valid) begin
          stat_wakeups++;
          if (tag_state[plan_wakeup[w].tag] == TAG_BUSY) tag_state[plan_wakeup[w].tag] = TAG_DONE;
          if (cleared(plan_wakeup[w].tag)) pairs++;
          foreach (plan_alloc[s]) begin
            if (plan_alloc[s] && plan_alloc_tag[s] == plan_wakeup[w].tag && !plan_commit) stat_wake_alloc_held++;
            if (!plan_alloc[s] && plan_alloc_tag[s] == plan_wakeup[w].tag && plan_commit) stat_wake_masked++;
          end
        end
      end
      if (pairs > 0) stat_wake_alloc++;
      if (pairs > 1) stat_wake_alloc_multi++;

      // Load the last-departed bits on commit and follow wakeups otherwise
      foreach (departed_ready[s]) begin
        new_departed[s] = (s2_valid && slot_kind[s] != SLOT_NONE) ? slot_tag[s] : random_tag();
        if (plan_commit) departed_ready[s] = plan_slot_ready[s];
        else departed_ready[s] = departed_ready[s] || woken(departed_tag[s]);
      end
      if (plan_commit) begin
        foreach (slot_kind[s]) begin
          departed_tag[s]   = new_departed[s];
          departed_wrote[s] = slot_kind[s] != SLOT_NONE;
          if (plan_alloc[s]) begin
            tag_state[plan_alloc_tag[s]] = TAG_BUSY;
            stat_clears++;
          end
          stat_elim += int'(slot_kind[s] == SLOT_ELIM);
        end
        departed_seen = 1'b1;
        s2_valid = 1'b0;
        stat_commits++;
      end else if (s2_valid) begin
        stat_held++;
      end
      ready = next_ready;

      // Retire finished tags that nothing names any more, keeping some mapped
      if (count_state(TAG_DONE) > ResetMapped) begin
        repeat ($urandom_range(knob_release_max, 0)) begin
          int tag = pick_tag(TAG_DONE, 1'b1);
          if (tag >= 0) tag_state[tag] = TAG_FREE;
        end
      end

      cycle++;
      check();
    endfunction

    function int count_state(tag_state_e state);
      int total = 0;
      foreach (tag_state[t]) total += int'(tag_state[t] == state);
      return total;
    endfunction

    // A written departed slot holds the ready bit of its tag, unless the tests broke the tag life
    function void check();
      foreach (departed_wrote[s]) begin
        if (departed_wrote[s] && departed_ready[s] != ready[departed_tag[s]]) begin
          fail($sformatf("model departed slot %0d ready %b, tag %0d ready %b", s, departed_ready[s],
                         departed_tag[s], ready[departed_tag[s]]));
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Group building

    function void plan_quiet();
      plan_wakeup    = '0;
      plan_commit    = 1'b0;
      plan_alloc     = '0;
      plan_slot_ready = '0;
      foreach (plan_alloc_tag[s]) plan_alloc_tag[s] = random_tag();
    endfunction

    // Start an empty group, with junk in every port that carries no valid
    function void begin_group();
      s2_valid = 1'b1;
      foreach (slot_kind[s]) begin
        slot_kind[s] = SLOT_NONE;
        slot_root[s] = 0;
        slot_tag[s]  = random_tag();
      end
      foreach (lookup[p]) begin
        lookup[p] = '0;
        lookup[p].index = grt_reg_t'($urandom);
        lookup[p].bypass.group_hit = 1'($urandom);
        lookup[p].bypass.group_slot = random_slot();
        lookup[p].bypass.departed_hit = 1'($urandom);
        lookup[p].bypass.departed_slot = random_slot();
        read_tag[p] = random_tag();
      end
    endfunction

    function void end_group();
      s2_valid = 1'b0;
    endfunction

    function void add_alloc(int slot, grt_tag_t tag);
      slot_kind[slot] = SLOT_ALLOC;
      slot_tag[slot]  = tag;
    endfunction

    function void add_map(int port, grt_tag_t tag);
      lookup[port] = '0;
      lookup[port].valid = 1'b1;
      lookup[port].index = grt_reg_t'($urandom);
      lookup[port].bypass.group_slot = random_slot();
      lookup[port].bypass.departed_slot = random_slot();
      read_tag[port] = tag;
    endfunction

    function void add_group_hit(int port, int slot);
      add_map(port, random_tag());
      lookup[port].bypass.group_hit = 1'b1;
      lookup[port].bypass.group_slot = grt_slot_t'(slot);
      lookup[port].bypass.departed_hit = 1'($urandom);
    endfunction

    function void add_departed(int port, int slot);
      if (!departed_seen || !departed_wrote[slot]) fail("directed lookup names a departed slot that wrote nothing");
      add_map(port, random_tag());
      lookup[port].bypass.departed_hit = 1'b1;
      lookup[port].bypass.departed_slot = grt_slot_t'(slot);
    endfunction

    // An eliminated move takes the tag of its root lookup
    function void add_elim(int slot, int port);
      grt_bypass_t bypass = lookup[port].bypass;
      if (!lookup[port].valid) fail("eliminated move on a lookup without valid");
      slot_kind[slot] = SLOT_ELIM;
      slot_root[slot] = port;
      if (bypass.group_hit) slot_tag[slot] = slot_tag[bypass.group_slot];
      else if (bypass.departed_hit) slot_tag[slot] = departed_tag[bypass.departed_slot];
      else slot_tag[slot] = read_tag[port];
    endfunction

    function void add_wakeup(int port, grt_tag_t tag);
      plan_wakeup[port].valid = 1'b1;
      plan_wakeup[port].tag   = tag;
    endfunction

    function int free_wakeup_port();
      int ports[$];
      foreach (plan_wakeup[w]) if (!plan_wakeup[w].valid) ports.push_back(w);
      if (ports.size() == 0) return -1;
      return ports[$urandom_range(ports.size() - 1, 0)];
    endfunction

    // -------------------------------------------------------------------------
    // Random stimulus

    function void plan_group();
      logic [DecodeWidth-1:0] writers = '0;
      begin_group();

      // Allocate free tags
      foreach (slot_kind[s]) begin
        if ($urandom_range(99, 0) < knob_alloc_pct) begin
          int tag = pick_tag(TAG_FREE, 1'b1);
          if (tag >= 0) begin
            add_alloc(s, grt_tag_t'(tag));
            writers[s] = 1'b1;
          end
        end
      end

      // Read mapped tags, earlier writers of the group and the departed group
      foreach (lookup[p]) begin
        if ($urandom_range(99, 0) < knob_lookup_pct) begin
          int choice = $urandom_range(99, 0);
          if (writers != '0 && choice < knob_group_hit_pct) begin
            int slot;
            do slot = $urandom_range(DecodeWidth - 1, 0); while (!writers[slot]);
            add_group_hit(p, slot);
          end else if (departed_seen && departed_wrote.sum() with (int'(item)) > 0
                       && choice < knob_group_hit_pct + knob_departed_pct) begin
            int slot;
            do slot = $urandom_range(DecodeWidth - 1, 0); while (!departed_wrote[slot]);
            add_departed(p, slot);
          end else begin
            int tag = -1;
            if ($urandom_range(99, 0) >= knob_read_any_pct) begin
              tag = pick_tag(1'($urandom) ? TAG_BUSY : TAG_DONE, 1'b0);
            end
            if (tag < 0) begin
              do tag = $urandom_range(NumPhys - 1, 0); while (plan_allocates(grt_tag_t'(tag)));
            end
            add_map(p, grt_tag_t'(tag));
          end
        end
      end

      // Eliminate moves in the slots left, each on a valid lookup
      foreach (slot_kind[s]) begin
        if (slot_kind[s] == SLOT_NONE && $urandom_range(99, 0) < knob_elim_pct) begin
          int ports[$];
          foreach (lookup[p]) begin
            if (lookup[p].valid && !(lookup[p].bypass.group_hit
                                     && slot_kind[lookup[p].bypass.group_slot] != SLOT_ALLOC)) begin
              ports.push_back(p);
            end
          end
          if (ports.size() > 0) add_elim(s, ports[$urandom_range(ports.size() - 1, 0)]);
        end
      end

      // Turn lookups that no move roots on into group hits on eliminated moves
      foreach (lookup[p]) begin
        int slot = $urandom_range(DecodeWidth - 1, 0);
        if (lookup[p].valid && slot_kind[slot] == SLOT_ELIM && !is_root(p)
            && $urandom_range(99, 0) < knob_group_hit_pct) begin
          add_group_hit(p, slot);
        end
      end
    endfunction

    function bit is_root(int port);
      foreach (slot_kind[s]) begin
        if (slot_kind[s] == SLOT_ELIM && slot_root[s] == port) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit plan_allocates(grt_tag_t tag);
      foreach (slot_kind[s]) begin
        if (slot_kind[s] == SLOT_ALLOC && slot_tag[s] == tag) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void plan_wakeups();
      // Wake tags in flight
      repeat ($urandom_range(knob_wake_max, 0)) begin
        if ($urandom_range(99, 0) < knob_wake_pct) begin
          int port = free_wakeup_port();
          int tag = pick_tag(TAG_BUSY, 1'b0);
          if (port >= 0 && tag >= 0 && !woken(grt_tag_t'(tag)) && !plan_allocates(grt_tag_t'(tag))) begin
            add_wakeup(port, grt_tag_t'(tag));
          end
        end
      end

      // Wake a tag that the group in S2 allocates
      if (s2_valid) begin
        foreach (slot_kind[s]) begin
          if (slot_kind[s] == SLOT_ALLOC && $urandom_range(99, 0) < knob_wake_alloc_pct) begin
            int port = free_wakeup_port();
            if (port >= 0) add_wakeup(port, slot_tag[s]);
          end
        end
      end

      // Wake a free or finished tag, which the unit must take as well
      if ($urandom_range(99, 0) < knob_wake_odd_pct) begin
        int port = free_wakeup_port();
        int tag = pick_tag(1'($urandom) ? TAG_FREE : TAG_DONE, 1'b0);
        if (port >= 0 && tag >= 0 && !woken(grt_tag_t'(tag)) && !plan_allocates(grt_tag_t'(tag))) begin
          add_wakeup(port, grt_tag_t'(tag));
        end
      end

      // Name a woken tag in an alloc tag without its alloc bit
      if ($urandom_range(99, 0) < 10) begin
        foreach (plan_wakeup[w]) begin
          int slot = $urandom_range(DecodeWidth - 1, 0);
          if (plan_wakeup[w].valid && !(s2_valid && slot_kind[slot] == SLOT_ALLOC)) begin
            plan_alloc_tag[slot] = plan_wakeup[w].tag;
          end
        end
      end
    endfunction

    function void plan_random();
      plan_quiet();
      if (s2_valid && $urandom_range(999, 0) < knob_drop_permil) end_group();
      if (!s2_valid && $urandom_range(99, 0) < knob_group_pct) plan_group();
      plan_wakeups();
      plan_commit = s2_valid && $urandom_range(99, 0) < knob_commit_pct;
      finish_plan();
    endfunction

    // -------------------------------------------------------------------------
    // Knobs and reports

    function void knobs_default();
      knob_group_pct      = 80;
      knob_commit_pct     = 70;
      knob_drop_permil    = 20;
      knob_lookup_pct     = 70;
      knob_group_hit_pct  = 15;
      knob_departed_pct   = 15;
      knob_alloc_pct      = 55;
      knob_elim_pct       = 25;
      knob_wake_pct       = 80;
      knob_wake_max       = WakeupWidth;
      knob_wake_alloc_pct = 5;
      knob_wake_odd_pct   = 5;
      knob_read_any_pct   = 10;
      knob_release_max    = 8;
    endfunction

    function void knobs_phase();
      knob_group_pct      = $urandom_range(100, 40);
      knob_commit_pct     = $urandom_range(100, 20);
      knob_lookup_pct     = $urandom_range(100, 30);
      knob_group_hit_pct  = $urandom_range(40, 0);
      knob_departed_pct   = $urandom_range(40, 0);
      knob_alloc_pct      = $urandom_range(100, 20);
      knob_elim_pct       = $urandom_range(60, 0);
      knob_wake_pct       = $urandom_range(100, 20);
      knob_wake_max       = $urandom_range(WakeupWidth, 1);
      knob_wake_alloc_pct = $urandom_range(30, 0);
      knob_release_max    = $urandom_range(RetireWidth, 2);
    endfunction

    function void report(string phase);
      $display("[%s] %s cycle %0d commits %0d clears %0d wakeups %0d wake-alloc %0d (multi %0d, held %0d, masked %0d)",
               test_name, phase, cycle, stat_commits, stat_clears, stat_wakeups, stat_wake_alloc,
               stat_wake_alloc_multi, stat_wake_alloc_held, stat_wake_masked);
      $display("[%s] %s map %0d/%0d/%0d departed %0d/%0d/%0d group %0d/%0d (ready/busy/woken) eliminated %0d held %0d sweeps %0d resets %0d",
               test_name, phase, stat_map_ready, stat_map_busy, stat_map_woken, stat_departed_ready,
               stat_departed_busy, stat_departed_woken, stat_group_ready, stat_group_busy, stat_elim, stat_held,
               stat_sweeps, stat_resets);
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
  grt_wakeup_t [ WakeupWidth-1:0] exec_busy_wakeup_wb;
  grt_lookup_t [MapReadPorts-1:0] rename_busy_lookup_s2;
  grt_tag_t    [MapReadPorts-1:0] map_busy_read_tag_s2;
  grt_tag_t    [ DecodeWidth-1:0] map_busy_departed_tag_s2;
  logic        [MapReadPorts-1:0] busy_rename_ready_s2;
  logic                           rename_busy_commit_s2;
  logic        [ DecodeWidth-1:0] rename_busy_alloc_s2;
  grt_tag_t    [ DecodeWidth-1:0] rename_busy_alloc_tag_s2;
  logic        [ DecodeWidth-1:0] rename_busy_slot_ready_s2;
  logic        [MapReadPorts-1:0] busy_mvelim_root_ready_s2;

  grt_busy #(
    .NumPhys(NumPhys)
  ) u_busy (
    .clk_i,
    .rst_ni,
    .exec_busy_wakeup_wb,
    .rename_busy_lookup_s2,
    .map_busy_read_tag_s2,
    .map_busy_departed_tag_s2,
    .busy_rename_ready_s2,
    .rename_busy_commit_s2,
    .rename_busy_alloc_s2,
    .rename_busy_alloc_tag_s2,
    .rename_busy_slot_ready_s2,
    .busy_mvelim_root_ready_s2
  );

  busy_model #(.NumPhys(NumPhys)) model;

  // Results of the last cycle
  logic [MapReadPorts-1:0] last_ready;

  // ---------------------------------------------------------------------------
  // Cycle driver

  function automatic string describe(int port);
    grt_bypass_t bypass = model.lookup[port].bypass;
    if (bypass.group_hit) return $sformatf("group hit on slot %0d", bypass.group_slot);
    if (bypass.departed_hit) begin
      return $sformatf("departed hit on slot %0d tag %0d", bypass.departed_slot, model.departed_tag[bypass.departed_slot]);
    end
    return $sformatf("map tag %0d", model.read_tag[port]);
  endfunction

  bit cycle_request;

  // Run one cycle in the driver process. Keeping a single copy of the driver
  // also keeps Verilator from inlining it at every call site.
  task automatic run_cycle();
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  // Drive at edge plus 1, check, and sample at the next edge
  initial begin
    forever begin
      wait (cycle_request);
      model.finish_plan();

      // Drive the cycle
      exec_busy_wakeup_wb = model.plan_wakeup;
      rename_busy_lookup_s2 = model.lookup;
      map_busy_read_tag_s2 = model.read_tag;
      if (!model.s2_valid) begin
        foreach (rename_busy_lookup_s2[p]) rename_busy_lookup_s2[p].valid = 1'b0;
        rename_busy_alloc_s2 = DecodeWidth'($urandom);
      end else begin
        rename_busy_alloc_s2 = model.plan_alloc;
      end
      foreach (map_busy_departed_tag_s2[s]) map_busy_departed_tag_s2[s] = model.departed_tag[s];
      rename_busy_commit_s2 = model.plan_commit;
      rename_busy_alloc_tag_s2 = model.plan_alloc_tag;
      rename_busy_slot_ready_s2 = model.plan_slot_ready;
      #1;

      // Check every valid lookup against the model
      if (model.s2_valid) begin
        for (int p = 0; p < MapReadPorts; p++) begin
          if (model.lookup[p].valid) begin
            automatic grt_bypass_t bypass = model.lookup[p].bypass;
            automatic bit ready = model.expect_ready(p);
            automatic bit root = model.expect_root(p);
            if (busy_rename_ready_s2[p] !== ready) begin
              model.fail($sformatf("lookup %0d (%s) ready %b, expected %b", p, describe(p), busy_rename_ready_s2[p],
                                   ready));
            end
            if (busy_mvelim_root_ready_s2[p] !== root) begin
              model.fail($sformatf("lookup %0d (%s) root ready %b, expected %b", p, describe(p),
                                   busy_mvelim_root_ready_s2[p], root));
            end

            // Count what was seen
            if (bypass.group_hit) begin
              if (ready) model.stat_group_ready++;
              else model.stat_group_busy++;
            end else if (bypass.departed_hit) begin
              if (!ready) model.stat_departed_busy++;
              else if (!model.departed_ready[bypass.departed_slot]) model.stat_departed_woken++;
              else model.stat_departed_ready++;
            end else begin
              if (!ready) model.stat_map_busy++;
              else if (!model.ready[model.read_tag[p]]) model.stat_map_woken++;
              else model.stat_map_ready++;
            end
          end
        end
      end
      last_ready = busy_rename_ready_s2;

      @(posedge clk_i);
      #1;
      model.update();
      cycle_request = 1'b0;
    end
  end

  // Hold reset for some cycles with junk on the inputs, then release after an edge
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    model.reset();
    repeat (cycles) begin
      exec_busy_wakeup_wb       = $bits(exec_busy_wakeup_wb)'({$urandom, $urandom});
      rename_busy_lookup_s2     = $bits(rename_busy_lookup_s2)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      map_busy_read_tag_s2      = $bits(map_busy_read_tag_s2)'({$urandom, $urandom, $urandom});
      map_busy_departed_tag_s2  = $bits(map_busy_departed_tag_s2)'({$urandom, $urandom});
      rename_busy_commit_s2     = 1'($urandom);
      rename_busy_alloc_s2      = DecodeWidth'($urandom);
      rename_busy_alloc_tag_s2  = $bits(rename_busy_alloc_tag_s2)'({$urandom, $urandom});
      rename_busy_slot_ready_s2 = DecodeWidth'($urandom);
      @(posedge clk_i);
      #1;
      model.cycle++;
    end
    rst_ni = 1'b1;
    model.reset();
    model.stat_resets++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed steps

  task automatic run_random(int cycles);
    repeat (cycles) begin
      model.plan_random();
      run_cycle();
    end
  endtask

  // Read one map tag on one port, with nothing else going on
  task automatic read_tag(grt_tag_t tag, bit expected, string what);
    model.begin_group();
    model.add_map(0, tag);
    model.plan_quiet();
    run_cycle();
    if (last_ready[0] !== expected) model.fail($sformatf("%s: tag %0d ready %b, expected %b", what, tag, last_ready[0], expected));
    model.end_group();
  endtask

  // Read every tag through the map ports, holding one group per twelve tags
  task automatic sweep(bit wakeups);
    for (int base = 0; base < NumPhys; base += MapReadPorts) begin
      model.begin_group();
      for (int p = 0; p < MapReadPorts; p++) begin
        if (base + p < NumPhys) model.add_map(p, grt_tag_t'(base + p));
      end
      model.plan_quiet();
      if (wakeups) model.plan_wakeups();
      run_cycle();
    end
    model.end_group();
    model.stat_sweeps++;
  endtask

  // Take some busy tags and some free ones for a directed case
  function automatic grt_tag_t distinct_tag(ref grt_tag_t used[$]);
    grt_tag_t tag;
    bit       taken;
    do begin
      tag = grt_tag_t'($urandom_range(NumPhys - 1, 0));
      taken = 1'b0;
      foreach (used[i]) taken |= used[i] == tag;
    end while (taken);
    used.push_back(tag);
    return tag;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random();
    model.knobs_default();
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      run_random(500);
      if (block % 20 == 19) begin
        sweep(1'b1);
        model.report("progress");
      end
    end
    model.require(model.stat_wake_alloc, "wakeup and clear of one tag");
    model.require(model.stat_map_woken, "map read ready through this cycle's wakeup");
    model.require(model.stat_departed_busy, "busy departed read");
    model.require(model.stat_departed_woken, "departed read ready through this cycle's wakeup");
    model.require(model.stat_departed_ready, "ready departed read");
    model.require(model.stat_group_ready, "ready group hit");
    model.require(model.stat_group_busy, "busy group hit");
  endtask

  task automatic test_wakeup_alloc();
    model.knobs_default();
    for (int round = 0; round < 200; round++) begin
      grt_tag_t used[$];
      grt_tag_t tags[DecodeWidth];
      int slot;
      int port;
      int ports[$];
      bit expected;

      // Wake the tag of one slot in the cycle its group leaves
      slot = $urandom_range(DecodeWidth - 1, 0);
      port = $urandom_range(WakeupWidth - 1, 0);
      tags[0] = distinct_tag(used);
      model.begin_group();
      model.add_alloc(slot, tags[0]);
      model.add_map(0, tags[0]);
      model.plan_quiet();
      model.add_wakeup(port, tags[0]);
      model.plan_commit = 1'b1;
      run_cycle();
      if (last_ready[0] !== 1'b1) model.fail("a tag woken in this cycle does not read ready");
      read_tag(tags[0], 1'b0, "wakeup lost to the allocation");

      // The departed slot stays busy, then follows a later wakeup
      model.begin_group();
      model.add_departed(0, slot);
      model.plan_quiet();
      run_cycle();
      if (last_ready[0] !== 1'b0) model.fail("departed slot of a cleared tag reads ready");
      model.plan_quiet();
      model.add_wakeup(port, tags[0]);
      run_cycle();
      if (last_ready[0] !== 1'b1) model.fail("departed slot does not take this cycle's wakeup");
      model.plan_quiet();
      run_cycle();
      if (last_ready[0] !== 1'b1) model.fail("departed slot lost its wakeup");
      model.end_group();

      // Every slot allocates a tag that one port wakes, in any order
      used.delete();
      model.begin_group();
      foreach (tags[s]) begin
        tags[s] = distinct_tag(used);
        model.add_alloc(s, tags[s]);
        model.add_map(s, tags[s]);
      end
      ports.delete();
      for (int w = 0; w < WakeupWidth; w++) ports.push_back(w);
      ports.shuffle();
      model.plan_quiet();
      foreach (tags[s]) model.add_wakeup(ports[s], tags[s]);
      model.plan_commit = 1'b1;
      run_cycle();
      foreach (tags[s]) read_tag(tags[s], 1'b0, $sformatf("six clears against six wakeups, slot %0d", s));

      // A held group clears nothing, so the wakeup wins
      tags[0] = distinct_tag(used);
      model.begin_group();
      model.add_alloc(slot, tags[0]);
      model.plan_quiet();
      model.add_wakeup(port, tags[0]);
      run_cycle();
      model.plan_quiet();
      model.plan_commit = 1'b1;
      run_cycle();
      read_tag(tags[0], 1'b0, "clear after the wakeup of a held group");
      tags[1] = distinct_tag(used);
      model.begin_group();
      model.add_alloc(slot, tags[1]);
      model.plan_quiet();
      model.add_wakeup(port, tags[1]);
      run_cycle();
      model.end_group();
      read_tag(tags[1], 1'b1, "wakeup of a held group that was dropped");

      // An alloc tag without its alloc bit clears nothing
      tags[2] = distinct_tag(used);
      model.begin_group();
      model.add_alloc((slot + 1) % DecodeWidth, distinct_tag(used));
      model.plan_quiet();
      model.add_wakeup(port, tags[2]);
      model.plan_alloc_tag[slot] = tags[2];
      model.plan_commit = 1'b1;
      run_cycle();
      read_tag(tags[2], 1'b1, "alloc tag without its alloc bit");

      // Several clears and wakeups of one tag in a row
      tags[0] = distinct_tag(used);
      expected = model.ready[tags[0]];
      for (int step = 0; step < 8; step++) begin
        bit clear = 1'($urandom);
        bit wake = 1'($urandom);
        bit commit = $urandom_range(3, 0) != 0;
        model.begin_group();
        if (clear) model.add_alloc($urandom_range(DecodeWidth - 1, 0), tags[0]);
        model.add_map($urandom_range(MapReadPorts - 1, 0), tags[0]);
        model.plan_quiet();
        if (wake) model.add_wakeup($urandom_range(WakeupWidth - 1, 0), tags[0]);
        model.plan_commit = commit;
        run_cycle();
        model.end_group();
        expected = (expected || wake) && !(clear && commit);
        read_tag(tags[0], expected, $sformatf("step %0d clear %0b wake %0b commit %0b", step, clear, wake, commit));
      end

      if (round % 50 == 49) model.report("directed");
    end

    // Random traffic that often wakes the tags being allocated
    model.knob_wake_alloc_pct = 40;
    run_random(5000);
    model.require(model.stat_wake_alloc, "wakeup and clear of one tag");
    model.require(model.stat_wake_alloc_multi, "several wakeups and clears in one cycle");
    model.require(model.stat_wake_alloc_held, "wakeup of a tag allocated by a held group");
    model.require(model.stat_wake_masked, "wakeup of an alloc tag without its alloc bit");
  endtask

  task automatic test_bypass();
    model.knobs_default();
    for (int round = 0; round < 300; round++) begin
      grt_tag_t used[$];
      grt_tag_t root;
      int hold;
      int slot_alloc;
      int slot_elim;
      int woken_at;

      // Leave a group with an allocation and an eliminated move
      slot_alloc = $urandom_range(DecodeWidth - 1, 0);
      slot_elim = (slot_alloc + $urandom_range(DecodeWidth - 1, 1)) % DecodeWidth;
      root = distinct_tag(used);
      model.begin_group();
      model.add_alloc(slot_alloc, distinct_tag(used));
      model.add_map(3, root);
      model.add_elim(slot_elim, 3);
      model.add_group_hit(4, slot_elim);
      model.add_group_hit(5, slot_alloc);
      model.plan_quiet();
      if (1'($urandom)) model.add_wakeup($urandom_range(WakeupWidth - 1, 0), root);
      model.plan_commit = 1'b1;
      run_cycle();

      // Hold the next group on departed hits while the tags wake
      hold = $urandom_range(6, 1);
      woken_at = $urandom_range(hold, 0);
      model.begin_group();
      model.add_departed(0, slot_alloc);
      model.add_departed(1, slot_elim);
      model.add_map(2, model.departed_tag[slot_alloc]);
      model.add_elim(slot_alloc, 1);
      model.add_group_hit(6, slot_alloc);
      for (int step = 0; step <= hold; step++) begin
        model.plan_quiet();
        if (step == woken_at) begin
          model.add_wakeup(0, model.departed_tag[slot_alloc]);
          if (!model.ready[root]) model.add_wakeup(1, root);
        end
        model.plan_commit = step == hold;
        run_cycle();
      end

      // Read the eliminated move of the departed group
      model.begin_group();
      model.add_departed(0, slot_alloc);
      model.plan_quiet();
      run_cycle();
      if (last_ready[0] !== 1'b1) model.fail("eliminated move of a woken root is not ready after it departs");
      model.end_group();

      // Random groups between rounds
      run_random($urandom_range(20, 0));
      if (round % 50 == 49) model.report("directed");
    end
    model.require(model.stat_departed_woken, "departed read ready through this cycle's wakeup");
    model.require(model.stat_departed_busy, "busy departed read");
    model.require(model.stat_group_ready, "ready group hit");
    model.require(model.stat_held, "held group");
  endtask

  task automatic test_reset();
    model.knobs_default();
    for (int round = 0; round < 8; round++) begin
      model.knobs_phase();
      run_random($urandom_range(3000, 200));
      model.report($sformatf("reset %0d", round));

      // Assert reset inside a cycle while traffic is still driven
      repeat ($urandom_range(ClockPeriod - 2, 1)) #1;
      apply_reset($urandom_range(4, 1));

      // Every tag reads ready, then the first group clears its tags
      if (round % 2 == 0) sweep(1'b0);
      model.plan_random();
      if (!model.s2_valid) model.plan_group();
      model.plan_commit = 1'b1;
      run_cycle();
      sweep(1'b1);
    end
    run_random(1000);
    model.require(model.stat_sweeps, "sweep");
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", model.test_name)) model.test_name = "random";
    if (!$value$plusargs("seed=%d", model.seed)) model.seed = 1;
    void'($urandom(model.seed));
    $display("[%s] seed %0d NumPhys %0d", model.test_name, model.seed, NumPhys);

    apply_reset(3);
    model.stat_resets = 0;

    case (model.test_name)
      "random":       test_random();
      "wakeup_alloc": test_wakeup_alloc();
      "bypass":       test_bypass();
      "reset":        test_reset();
      default:        model.fail("unknown test");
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
