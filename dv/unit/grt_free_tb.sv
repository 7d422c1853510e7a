// Free list unit testbench

module grt_free_tb
  import grt_pkg::*;
#(
  parameter int unsigned NumPhys   = 224,
  parameter int unsigned NumMapped = 31
);

  localparam int unsigned CountBits = $clog2(NumPhys + 1);
  localparam int ClockPeriod = 10;
  localparam int RandomCycles = 50000;

  typedef enum int {
    TAG_FREE,
    TAG_INFLIGHT,
    TAG_MAPPED,
    TAG_PENDING
  } tag_state_e;

  // Reference model and stimulus planner. A class keeps Verilator from inlining
  // the model into every call site, which made the C++ build take many minutes.
  class free_model #(
    int NumPhys   = 224,
    int NumMapped = 31
  );

    localparam int NumFree = NumPhys - NumMapped;

    string test_name;
    int    seed;

    // Positions are unbounded counters, the array index is the position modulo NumPhys
    int unsigned position_tag[NumPhys];
    int          head;
    int          tail;
    int          committed;
    tag_state_e  tag_state[NumPhys];
    int          tag_push_cycle[NumPhys];
    int unsigned committed_map[NumMapped];
    int unsigned push_queue[$];

    // Checkpoints as the recovery unit sees them
    bit checkpoint_valid[NumCheckpoints];
    int checkpoint_head[NumCheckpoints];
    int checkpoint_age[NumCheckpoints];
    int age_counter;

    // Usage-rule state
    int cycle;
    int pop_allowed_from;
    int flush_copy_cycle;
    int reload_cycle;

    // Stimulus of the next cycle
    logic                  [DecodeWidth-1:0]         plan_need;
    logic                  [DecodeWidth-1:0]         plan_alloc;
    bit                                              plan_commit;
    grt_checkpoint_write_t [CheckpointsPerGroup-1:0] plan_checkpoint;
    grt_checkpoint_ref_t                             plan_restore;
    bit                                              plan_flush;
    int                                              plan_advance;
    bit                    [NumCheckpoints-1:0]      plan_resolve;

    // Traffic knobs
    int knob_group_pct;
    int knob_max_need;
    int knob_subset_pct;
    int knob_checkpoint_pct;
    int knob_restore_permil;
    int knob_flush_permil;
    int knob_resolve_pct;
    int knob_retire_pct;
    int knob_retire_max;

    // Coverage counters
    int stat_pops;
    int stat_pushes;
    int stat_checkpoints;
    int stat_restores;
    int stat_flushes;
    int stat_stalls;
    int stat_empty;
    int stat_window_pushes;
    int stat_fresh_pops;
    int stat_restore_pushes;
    int stat_flush_pushes;
    int stat_resets;

    function void fail(string message);
      $fatal(1, "FAIL %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
    endfunction

    function int min_int(int a, int b);
      return (a < b) ? a : b;
    endfunction

    function logic [DecodeWidth-1:0] random_mask(int ones);
      logic [DecodeWidth-1:0] mask = '0;
      while ($countones(mask) < ones) mask[$urandom_range(DecodeWidth - 1, 0)] = 1'b1;
      return mask;
    endfunction

    function logic [DecodeWidth-1:0] mask_through(int slot);
      return DecodeWidth'((1 << (slot + 1)) - 1);
    endfunction

    function logic [DecodeWidth-1:0] mask_before(int slot);
      return DecodeWidth'((1 << slot) - 1);
    endfunction

    function int unsigned tag_at(int position);
      return position_tag[position % NumPhys];
    endfunction

    function int count();
      return tail - head;
    endfunction

    function int inflight_count();
      return head - committed;
    endfunction

    function bit flush_pending();
      return flush_copy_cycle >= 0;
    endfunction

    function bit pop_allowed();
      return cycle >= pop_allowed_from && !flush_pending();
    endfunction

    function int valid_checkpoints();
      int total = 0;
      foreach (checkpoint_valid[k]) total += int'(checkpoint_valid[k]);
      return total;
    endfunction

    function int oldest_checkpoint();
      int oldest = -1;
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && (oldest < 0 || checkpoint_age[k] < checkpoint_age[oldest])) oldest = k;
      end
      return oldest;
    endfunction

    // Stop retirement at the oldest unresolved checkpoint and in the flush copy cycle
    function int advance_limit();
      int limit = head - committed;
      if (cycle == flush_copy_cycle) return 0;
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && checkpoint_head[k] - committed < limit) limit = checkpoint_head[k] - committed;
      end
      return min_int(limit, RetireWidth);
    endfunction

    function int random_advance(int most);
      int limit = min_int(most, advance_limit());
      return (limit > 0) ? $urandom_range(limit, 1) : 0;
    endfunction

    // -------------------------------------------------------------------------
    // Model state

    function void reset();
      for (int p = 0; p < NumPhys; p++) begin
        position_tag[p]   = (p < NumFree) ? NumMapped + p : NumPhys;
        tag_state[p]      = (p < NumMapped) ? TAG_MAPPED : TAG_FREE;
        tag_push_cycle[p] = -2;
      end
      for (int r = 0; r < NumMapped; r++) committed_map[r] = r;
      head      = 0;
      tail      = NumFree;
      committed = 0;
      push_queue.delete();
      foreach (checkpoint_valid[k]) checkpoint_valid[k] = 1'b0;
      pop_allowed_from = cycle;
      flush_copy_cycle = -1;
      reload_cycle     = -1;
    endfunction

    function void release_range(int first, int last);
      for (int p = first; p < last; p++) tag_state[tag_at(p)] = TAG_FREE;
    endfunction

    // Every tag is exactly once free, in flight, mapped or waiting for its push
    function void check();
      int seen[NumPhys];
      int mapped = 0;
      int pending = 0;
      foreach (seen[t]) seen[t] = 0;
      if (head < committed || tail < head) fail("model pointers out of order");
      for (int p = committed; p < tail; p++) begin
        int unsigned tag = tag_at(p);
        if (tag >= NumPhys) fail($sformatf("model position %0d holds no tag", p));
        seen[tag]++;
        if (tag_state[tag] != ((p < head) ? TAG_INFLIGHT : TAG_FREE)) begin
          fail($sformatf("model tag %0d at position %0d has state %s", tag, p, tag_state[tag].name()));
        end
      end
      foreach (committed_map[r]) begin
        seen[committed_map[r]]++;
        if (tag_state[committed_map[r]] != TAG_MAPPED) fail("model committed map holds an unmapped tag");
      end
      foreach (push_queue[i]) begin
        seen[push_queue[i]]++;
        if (tag_state[push_queue[i]] != TAG_PENDING) fail("model push queue holds a live tag");
      end
      foreach (tag_state[t]) begin
        mapped  += int'(tag_state[t] == TAG_MAPPED);
        pending += int'(tag_state[t] == TAG_PENDING);
        if (seen[t] != 1) fail($sformatf("model holds tag %0d %0d times", t, seen[t]));
      end
      if (mapped != NumMapped || pending != push_queue.size()) fail("model tag states disagree with its lists");
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && (checkpoint_head[k] < committed || checkpoint_head[k] > head)) begin
          fail($sformatf("model checkpoint %0d head outside the in-flight range", k));
        end
      end
    endfunction

    // Apply the cycle that ended at the last edge
    function void update(bit commit);
      int unsigned pushes[$] = push_queue;
      int unsigned released[$];
      int start_head = head;
      int start_committed = committed;

      // Pop the allocated tags and store checkpoint heads
      if (commit) begin
        int popped = $countones(plan_alloc);
        for (int i = 0; i < popped; i++) tag_state[tag_at(head + i)] = TAG_INFLIGHT;
        for (int port = 0; port < CheckpointsPerGroup; port++) begin
          if (plan_checkpoint[port].valid) begin
            int id = int'(plan_checkpoint[port].checkpoint);
            checkpoint_valid[id] = 1'b1;
            checkpoint_head[id]  = head + $countones(plan_alloc & mask_through(int'(plan_checkpoint[port].slot)));
            checkpoint_age[id]   = age_counter++;
            stat_checkpoints++;
          end
        end
        head      += popped;
        stat_pops += popped;
      end

      // Retire the oldest allocations into the committed map
      for (int i = 0; i < plan_advance; i++) begin
        int unsigned tag = tag_at(committed);
        int arch_register = $urandom_range(NumMapped - 1, 0);
        released.push_back(committed_map[arch_register]);
        tag_state[committed_map[arch_register]] = TAG_PENDING;
        committed_map[arch_register] = tag;
        tag_state[tag] = TAG_MAPPED;
        committed++;
      end

      // Push the tags released one cycle earlier
      foreach (pushes[i]) begin
        if (tail - start_head < NumBanks) stat_window_pushes++;
        position_tag[tail % NumPhys] = pushes[i];
        tag_state[pushes[i]] = TAG_FREE;
        tag_push_cycle[pushes[i]] = cycle;
        tail++;
        stat_pushes++;
      end

      // Restore a checkpoint and drop it with every younger one
      if (plan_restore.valid) begin
        int id = int'(plan_restore.checkpoint);
        int age = checkpoint_age[id];
        release_range(checkpoint_head[id], head);
        head = checkpoint_head[id];
        foreach (checkpoint_valid[k]) begin
          if (checkpoint_valid[k] && checkpoint_age[k] >= age) checkpoint_valid[k] = 1'b0;
        end
        pop_allowed_from = cycle + 2;
        reload_cycle = cycle + 1;
        stat_restores++;
        if (pushes.size() > 0) stat_restore_pushes++;
      end

      // Copy the committed head as registered at the start of the cycle
      if (cycle == flush_copy_cycle) begin
        release_range(start_committed, head);
        head = start_committed;
        flush_copy_cycle = -1;
        pop_allowed_from = cycle + 2;
        reload_cycle = cycle + 1;
        if (pushes.size() > 0) stat_flush_pushes++;
      end

      // Start an exception flush
      if (plan_flush) begin
        foreach (checkpoint_valid[k]) checkpoint_valid[k] = 1'b0;
        flush_copy_cycle = cycle + 2;
        pop_allowed_from = cycle + 4;
        stat_flushes++;
      end

      // Release resolved checkpoints
      foreach (checkpoint_valid[k]) begin
        if (plan_resolve[k]) checkpoint_valid[k] = 1'b0;
      end

      push_queue = released;
      cycle++;
      check();
    endfunction

    // -------------------------------------------------------------------------
    // Stimulus

    function void plan_quiet();
      plan_need       = '0;
      plan_alloc      = '0;
      plan_commit     = 1'b0;
      plan_checkpoint = '0;
      plan_restore    = '0;
      plan_flush      = 1'b0;
      plan_advance    = 0;
      plan_resolve    = '0;
    endfunction

    function void plan_group(int ones);
      plan_need  = random_mask(ones);
      plan_alloc = plan_need;
      if ($urandom_range(99, 0) < knob_subset_pct) plan_alloc &= DecodeWidth'($urandom);
    endfunction

    // Give free checkpoints to distinct slots in slot order
    function int plan_checkpoints(int wanted);
      int free_ids[$];
      int granted;
      int port = 0;
      logic [DecodeWidth-1:0] slots;
      foreach (checkpoint_valid[k]) begin
        if (!checkpoint_valid[k]) free_ids.push_back(k);
      end
      free_ids.shuffle();
      granted = min_int(min_int(wanted, free_ids.size()), CheckpointsPerGroup);
      slots = random_mask(granted);
      plan_checkpoint = '0;
      for (int slot = 0; slot < DecodeWidth; slot++) begin
        if (slots[slot]) begin
          plan_checkpoint[port].valid      = 1'b1;
          plan_checkpoint[port].checkpoint = grt_checkpoint_t'(free_ids[port]);
          plan_checkpoint[port].slot       = grt_slot_t'(slot);
          port++;
        end
      end
      return granted;
    endfunction

    function void plan_random();
      plan_quiet();

      // Resolve branches correctly
      foreach (checkpoint_valid[k]) begin
        if (checkpoint_valid[k] && $urandom_range(99, 0) < knob_resolve_pct) plan_resolve[k] = 1'b1;
      end

      // Present a group, which advances when the stall allows
      plan_group($urandom_range(knob_max_need, 0));
      if (pop_allowed() && $urandom_range(99, 0) < knob_group_pct) begin
        plan_commit = 1'b1;
        if ($urandom_range(99, 0) < knob_checkpoint_pct) void'(plan_checkpoints($urandom_range(CheckpointsPerGroup, 1)));
      end

      // Redirect or flush, which drop the group
      if (!flush_pending()) begin
        if ($urandom_range(999, 0) < knob_flush_permil) begin
          plan_flush      = 1'b1;
          plan_commit     = 1'b0;
          plan_checkpoint = '0;
        end else if (valid_checkpoints() > 0 && $urandom_range(999, 0) < knob_restore_permil) begin
          int candidates[$];
          foreach (checkpoint_valid[k]) begin
            if (checkpoint_valid[k] && !plan_resolve[k]) candidates.push_back(k);
          end
          if (candidates.size() > 0) begin
            plan_restore.valid      = 1'b1;
            plan_restore.checkpoint = grt_checkpoint_t'(candidates[$urandom_range(candidates.size() - 1, 0)]);
            plan_commit             = 1'b0;
            plan_checkpoint         = '0;
          end
        end
      end

      // Retire
      if ($urandom_range(99, 0) < knob_retire_pct) begin
        plan_advance = $urandom_range(min_int(knob_retire_max, advance_limit()), 0);
      end
    endfunction

    function void check_plan();
      if (plan_commit && !pop_allowed()) fail("plan pops while pops are blocked");
      if ((plan_alloc & ~plan_need) != '0) fail("plan alloc is not inside need");
      if (plan_restore.valid) begin
        if (!checkpoint_valid[plan_restore.checkpoint]) fail("plan restores an invalid checkpoint");
        if (flush_pending() || plan_flush || plan_commit) fail("plan restores during a flush or with a pop");
      end
      if (plan_flush && (flush_pending() || plan_commit)) fail("plan flushes during a flush or with a pop");
      if (plan_advance > advance_limit()) fail("plan retires beyond the limit");
      for (int port = 0; port < CheckpointsPerGroup; port++) begin
        if (plan_checkpoint[port].valid) begin
          if (!plan_commit) fail("plan writes a checkpoint without a pop");
          if (checkpoint_valid[plan_checkpoint[port].checkpoint]) fail("plan overwrites a valid checkpoint");
        end
      end
    endfunction

    // -------------------------------------------------------------------------
    // Knobs and reports

    function void knobs_default();
      knob_group_pct      = 80;
      knob_max_need       = DecodeWidth;
      knob_subset_pct     = 15;
      knob_checkpoint_pct = 30;
      knob_restore_permil = 20;
      knob_flush_permil   = 3;
      knob_resolve_pct    = 8;
      knob_retire_pct     = 70;
      knob_retire_max     = RetireWidth;
    endfunction

    function void knobs_phase();
      knob_group_pct      = $urandom_range(100, 30);
      knob_max_need       = $urandom_range(DecodeWidth, 1);
      knob_checkpoint_pct = $urandom_range(60, 0);
      knob_retire_pct     = $urandom_range(100, 20);
      knob_retire_max     = $urandom_range(RetireWidth, 1);
    endfunction

    function void knobs_quiet_recovery();
      knob_restore_permil = 0;
      knob_flush_permil   = 0;
      knob_checkpoint_pct = 0;
      knob_resolve_pct    = 0;
    endfunction

    function void report(string phase);
      $display("[%s] %s cycle %0d pops %0d pushes %0d checkpoints %0d restores %0d flushes %0d stalls %0d empty %0d",
               test_name, phase, cycle, stat_pops, stat_pushes, stat_checkpoints, stat_restores, stat_flushes,
               stat_stalls, stat_empty);
      $display("[%s] %s window pushes %0d fresh pops %0d restore pushes %0d flush pushes %0d resets %0d free %0d in flight %0d",
               test_name, phase, stat_window_pushes, stat_fresh_pops, stat_restore_pushes, stat_flush_pushes,
               stat_resets, count(), inflight_count());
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
  logic                  [DecodeWidth-1:0]         rename_free_need_s2;
  logic                  [DecodeWidth-1:0]         rename_free_alloc_s2;
  logic                                            rename_free_commit_s2;
  grt_tag_t              [DecodeWidth-1:0]         free_rename_tag_s2;
  logic                                            free_rename_stall_s2;
  grt_checkpoint_write_t [CheckpointsPerGroup-1:0] recover_free_checkpoint_s2;
  grt_checkpoint_ref_t                             recover_free_restore_ex;
  logic                                            recover_free_flush_r2;
  grt_retire_count_t                               retire_free_advance_r1;
  grt_free_push_t                                  retire_free_push_r2;
  logic                  [CountBits-1:0]           free_status_count;

  grt_free #(
    .NumPhys  (NumPhys),
    .NumMapped(NumMapped)
  ) u_free (
    .clk_i,
    .rst_ni,
    .rename_free_need_s2,
    .rename_free_alloc_s2,
    .rename_free_commit_s2,
    .free_rename_tag_s2,
    .free_rename_stall_s2,
    .recover_free_checkpoint_s2,
    .recover_free_restore_ex,
    .recover_free_flush_r2,
    .recover_free_rewind_wk('0),
    .retire_free_advance_r1,
    .retire_free_push_r2,
    .free_status_count
  );

  free_model #(
    .NumPhys  (NumPhys),
    .NumMapped(NumMapped)
  ) model;

  // Outcome of the last cycle
  bit          cycle_request;
  bit          last_commit;
  int unsigned last_tags[$];
  int          last_checkpoints[$];

  // ---------------------------------------------------------------------------
  // Cycle driver

  // Run one cycle in the driver process. Keeping a single copy of the driver
  // also keeps Verilator from inlining it at every call site.
  task automatic run_cycle();
    cycle_request = 1'b1;
    wait (!cycle_request);
  endtask

  // Drive at edge plus 1, check, and sample at the next edge
  initial begin
    int count;
    bit stall_expected;
    bit commit;

    forever begin
      wait (cycle_request);
      model.check_plan();

      // Drive the cycle
      rename_free_need_s2        = model.plan_need;
      rename_free_alloc_s2       = model.plan_alloc;
      rename_free_commit_s2      = 1'b0;
      recover_free_checkpoint_s2 = '0;
      recover_free_restore_ex    = model.plan_restore;
      recover_free_flush_r2      = (model.cycle == model.flush_copy_cycle);
      retire_free_advance_r1     = grt_retire_count_t'(model.plan_advance);
      retire_free_push_r2.count  = grt_retire_count_t'(model.push_queue.size());
      for (int i = 0; i < RetireWidth; i++) begin
        retire_free_push_r2.tag[i] = (i < model.push_queue.size()) ? grt_tag_t'(model.push_queue[i]) : grt_tag_t'($urandom);
      end
      #1;

      // Check count and stall
      count = model.count();
      stall_expected = $countones(model.plan_need) > count;
      if (count == 0) model.stat_empty++;
      if (stall_expected) model.stat_stalls++;
      if (free_status_count !== CountBits'(count)) begin
        model.fail($sformatf("free_status_count %0d, expected %0d", free_status_count, count));
      end
      if (free_rename_stall_s2 !== stall_expected) begin
        model.fail($sformatf("free_rename_stall_s2 %b with need %b and %0d free, expected %b",
                             free_rename_stall_s2, model.plan_need, count, stall_expected));
      end

      // Pop only when the stall allows
      commit = model.plan_commit && !free_rename_stall_s2;
      rename_free_commit_s2 = commit;
      if (commit) recover_free_checkpoint_s2 = model.plan_checkpoint;
      #1;

      // Check the presented tags
      last_tags.delete();
      last_checkpoints.delete();
      for (int slot = 0; slot < DecodeWidth; slot++) begin
        automatic int offset = $countones(model.plan_alloc & model.mask_before(slot));
        if (model.plan_alloc[slot] && offset < count && model.cycle != model.reload_cycle) begin
          automatic int unsigned expected = model.tag_at(model.head + offset);
          automatic int unsigned observed = int'(free_rename_tag_s2[slot]);
          if (observed != expected) begin
            model.fail($sformatf("slot %0d tag %0d, expected %0d (alloc %b, head position %0d, %0d free)",
                                 slot, observed, expected, model.plan_alloc, model.head, count));
          end
          if (commit) begin
            if (observed >= NumPhys || model.tag_state[observed] != TAG_FREE) begin
              model.fail($sformatf("tag %0d handed out while live", observed));
            end
            if (model.tag_push_cycle[observed] == model.cycle - 1) model.stat_fresh_pops++;
            last_tags.push_back(observed);
          end
        end
      end
      for (int port = 0; port < CheckpointsPerGroup; port++) begin
        if (commit && model.plan_checkpoint[port].valid) begin
          last_checkpoints.push_back(int'(model.plan_checkpoint[port].checkpoint));
        end
      end
      last_commit = commit;

      @(posedge clk_i);
      #1;
      model.update(commit);
      cycle_request = 1'b0;
    end
  end

  // Hold reset for some cycles with junk on the inputs, then release after an edge
  task automatic apply_reset(int cycles);
    rst_ni = 1'b0;
    model.reset();
    repeat (cycles) begin
      rename_free_need_s2        = DecodeWidth'($urandom);
      rename_free_alloc_s2       = DecodeWidth'($urandom);
      rename_free_commit_s2      = 1'($urandom);
      recover_free_checkpoint_s2 = $bits(recover_free_checkpoint_s2)'({$urandom, $urandom});
      recover_free_restore_ex    = $bits(recover_free_restore_ex)'($urandom);
      recover_free_flush_r2      = 1'($urandom);
      retire_free_advance_r1     = $bits(retire_free_advance_r1)'($urandom);
      retire_free_push_r2        = $bits(retire_free_push_r2)'({$urandom, $urandom, $urandom});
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

  task automatic run_quiet(int cycles);
    repeat (cycles) begin
      model.plan_quiet();
      model.plan_group($urandom_range(DecodeWidth, 0));
      run_cycle();
    end
  endtask

  // Wait out recovery holds and resolve every checkpoint
  task automatic settle();
    while (!model.pop_allowed()) run_quiet(1);
    model.plan_quiet();
    foreach (model.checkpoint_valid[k]) model.plan_resolve[k] = model.checkpoint_valid[k];
    run_cycle();
  endtask

  // Pop a group with checkpoints, retiring as needed until it goes through
  task automatic pop_group(int ones, int checkpoints);
    do begin
      model.plan_quiet();
      model.plan_need   = model.random_mask(ones);
      model.plan_alloc  = model.plan_need;
      model.plan_commit = 1'b1;
      if (model.plan_checkpoints(checkpoints) < checkpoints) model.fail("too few free checkpoints for a directed group");
      if ($countones(model.plan_need) > model.count()) begin
        model.plan_advance = model.advance_limit();
        if (model.plan_advance == 0 && model.valid_checkpoints() > 0) begin
          model.plan_resolve[model.oldest_checkpoint()] = 1'b1;
        end
      end
      run_cycle();
    end while (!last_commit);
  endtask

  // Pop without retirement until at most a few tags are free
  task automatic drain(int target);
    while (!model.pop_allowed()) run_quiet(1);
    while (model.count() > target) begin
      model.plan_quiet();
      model.plan_need   = model.random_mask(model.min_int(model.count() - target, DecodeWidth));
      model.plan_alloc  = model.plan_need;
      model.plan_commit = 1'b1;
      run_cycle();
    end
  endtask

  task automatic restore_checkpoint(int id, int advance);
    model.plan_quiet();
    model.plan_group($urandom_range(DecodeWidth, 0));
    model.plan_restore.valid      = 1'b1;
    model.plan_restore.checkpoint = grt_checkpoint_t'(id);
    model.plan_advance            = model.min_int(advance, model.advance_limit());
    run_cycle();
  endtask

  // Pop the first tags after a recovery, which checks them against the model
  task automatic pop_after_recovery();
    run_quiet(1);
    if (!model.pop_allowed()) model.fail("pops still blocked two cycles after a recovery");
    pop_group(model.min_int(model.count(), DecodeWidth), 0);
    if (model.count() > 0) pop_group(model.min_int(model.count(), DecodeWidth), 0);
  endtask

  // ---------------------------------------------------------------------------
  // Tests

  task automatic test_random();
    model.knobs_default();
    for (int block = 0; block < RandomCycles / 500; block++) begin
      model.knobs_phase();
      run_random(500);
      if (block % 10 == 9) model.report("progress");
    end
    model.require(model.stat_restores, "restore");
    model.require(model.stat_flushes, "flush");
    model.require(model.stat_stalls, "stall");
    model.require(model.stat_empty, "empty list");
  endtask

  task automatic test_dry();
    model.knobs_default();
    model.knob_group_pct      = 100;
    model.knob_checkpoint_pct = 5;
    model.knob_restore_permil = 3;
    model.knob_flush_permil   = 0;
    model.knob_resolve_pct    = 20;

    // Pop exactly the free tags, retire a few, and pop them the cycle after their push
    for (int round = 0; round < 300; round++) begin
      int retired;
      settle();
      drain(0);
      model.plan_quiet();
      model.plan_group(DecodeWidth);
      model.plan_advance = model.random_advance(3);
      retired = model.plan_advance;
      run_cycle();
      model.plan_quiet();
      model.plan_need   = model.random_mask($urandom_range(DecodeWidth, 1));
      model.plan_alloc  = model.plan_need;
      model.plan_commit = 1'b1;
      run_cycle();
      if (last_commit) model.fail("pop went through before the pushed tags were visible");
      pop_group(retired, 0);
      if (last_tags.size() != retired) model.fail("pushed tags were not popped the cycle after the push");
      if (round % 50 == 49) model.report("directed");
    end

    // Keep the list near empty with slow retirement
    for (int block = 0; block < 40; block++) begin
      repeat (500) begin
        model.plan_random();
        model.plan_advance = 0;
        if ($urandom_range(99, 0) < 2) model.plan_advance = model.advance_limit();
        else if (model.count() < NumBanks) model.plan_advance = $urandom_range(model.min_int(2, model.advance_limit()), 0);
        run_cycle();
      end
      if (block % 10 == 9) model.report("near empty");
    end
    model.require(model.stat_fresh_pops, "pop of a tag pushed the cycle before");
    model.require(model.stat_window_pushes, "push into the window");
    model.require(model.stat_stalls, "stall");
  endtask

  task automatic test_reset();
    model.knobs_default();
    for (int round = 0; round < 6; round++) begin
      int ones;
      model.knobs_phase();
      run_random($urandom_range(3000, 200));
      if (round % 2 == 1) drain($urandom_range(3, 0));
      model.report($sformatf("reset %0d", round));

      // Assert reset inside a cycle while traffic is still driven
      repeat ($urandom_range(ClockPeriod - 2, 1)) #1;
      apply_reset($urandom_range(4, 1));

      // Pop in the first cycle after reset
      ones = $urandom_range(DecodeWidth, 1);
      model.plan_quiet();
      model.plan_need   = model.random_mask(ones);
      model.plan_alloc  = model.plan_need;
      model.plan_commit = 1'b1;
      void'(model.plan_checkpoints($urandom_range(CheckpointsPerGroup, 0)));
      run_cycle();
      if (!last_commit || last_tags.size() != ones) model.fail("first pop after reset did not go through");
      if (last_tags[0] != NumMapped) model.fail($sformatf("first tag after reset %0d, expected %0d", last_tags[0], NumMapped));
    end
    run_random(1000);
  endtask

  task automatic test_recover();
    model.knobs_default();
    for (int round = 0; round < 150; round++) begin
      int id;
      int written[$];

      // Restore right after the checkpoint write
      settle();
      pop_group($urandom_range(DecodeWidth, 0), $urandom_range(CheckpointsPerGroup, 1));
      id = last_checkpoints[$urandom_range(last_checkpoints.size() - 1, 0)];
      restore_checkpoint(id, $urandom_range(RetireWidth, 0));
      pop_after_recovery();

      // Restore the oldest of several checkpoints, sometimes after a younger one
      settle();
      written.delete();
      repeat ($urandom_range(4, 2)) begin
        pop_group($urandom_range(model.min_int(DecodeWidth, model.count()), 0), $urandom_range(2, 1));
        foreach (last_checkpoints[i]) written.push_back(last_checkpoints[i]);
        model.knobs_quiet_recovery();
        run_random($urandom_range(3, 0));
        model.knobs_default();
      end
      if ($urandom_range(1, 0) == 1) begin
        restore_checkpoint(written[$], $urandom_range(RetireWidth, 0));
        if ($urandom_range(1, 0) == 1) run_quiet(1);
      end
      restore_checkpoint(written[0], $urandom_range(RetireWidth, 0));
      if (model.valid_checkpoints() != 0) model.fail("younger checkpoints survived the restore of the oldest");
      pop_after_recovery();

      // Flush while pushes arrive
      settle();
      repeat (4) pop_group(DecodeWidth, 0);
      model.plan_quiet();
      model.plan_advance = model.random_advance(model.inflight_count() / 3);
      run_cycle();
      model.plan_quiet();
      model.plan_flush   = 1'b1;
      model.plan_advance = model.random_advance(model.inflight_count() / 3);
      run_cycle();
      model.plan_quiet();
      model.plan_advance = model.random_advance(RetireWidth);
      run_cycle();
      if (model.push_queue.size() == 0) model.fail("no push lined up for the flush copy cycle");
      run_quiet(1);
      pop_after_recovery();

      // Restore with pushes landing in the restored window
      settle();
      drain($urandom_range(DecodeWidth, 2));
      pop_group(model.count(), 1);
      id = last_checkpoints[0];
      model.plan_quiet();
      model.plan_advance = model.random_advance(3);
      run_cycle();
      restore_checkpoint(id, $urandom_range(3, 1));
      pop_after_recovery();

      // Random traffic with frequent recovery
      model.knob_restore_permil = 60;
      model.knob_flush_permil   = 10;
      run_random($urandom_range(100, 20));
      model.knobs_default();
      if (round % 25 == 24) model.report("progress");
    end
    model.require(model.stat_window_pushes, "push into the window");
    model.require(model.stat_restore_pushes, "push in a restore cycle");
    model.require(model.stat_flush_pushes, "push in a flush copy cycle");
  endtask

  // ---------------------------------------------------------------------------
  // Main

  initial begin
    model = new();
    if (!$value$plusargs("test=%s", model.test_name)) model.test_name = "random";
    if (!$value$plusargs("seed=%d", model.seed)) model.seed = 1;
    void'($urandom(model.seed));
    $display("[%s] seed %0d NumPhys %0d NumMapped %0d", model.test_name, model.seed, NumPhys, NumMapped);

    apply_reset(3);
    model.stat_resets = 0;

    case (model.test_name)
      "random":  test_random();
      "dry":     test_dry();
      "reset":   test_reset();
      "recover": test_recover();
      default:   model.fail("unknown test");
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
