// Testbench environment

class grt_tb_env;
  grt_tb_knobs knobs;
  grt_tb_test test;
  grt_tb_ports ports;
  grt_tb_random rng;
  grt_tb_program stream;
  grt_tb_decoder decoder;
  grt_tb_model model;
  grt_tb_dispatch dispatch;
  grt_tb_exec exec;

  int cycle;
  bit done;

  // Reset sequencing
  bit in_reset;
  int reset_left;
  bit release_now;
  int next_reset;
  int first_after_reset;

  // Statistics
  int renamed;
  int retired;
  int redirects;
  int flushes;
  int resets;
  int splits;
  int stall_cycles[NumDomains];
  int only_stalls[NumDomains];
  int vector_splits;
  int four_sources;
  int masked_memory;
  int indexed_memory;
  int vector_scalar;
  int checkpointless;
  int walks;
  int nested_walks;
  int empty_walks;
  int walk_restores;
  int walk_flushes;
  int walk_beats;
  int walked;
  int walked_eliminated;
  int walked_checkpoints;
  int wrong_redirects[2];
  int walk_first_recoveries;
  int walk_final_recoveries;
  int walked_uncheckpointed;
  int walked_redirected[2];
  int eliminated[NumDomains];
  int count_fallbacks[NumDomains];
  int queue_fallbacks[NumDomains];
  int shared_releases[NumDomains];
  int flush_with_redirect;
  int wide_retire_redirects;
  int reset_takes;
  int last_retired;
  int last_retire_cycle;
  int throughput_renamed;
  int first_take_cycle = -1;
  int last_take_cycle;
  int held_cycles;
  int held_at_last_take;
  int taken;

  // Recovery to first correct-path take, 0 for a redirect, 1 for a flush and 2 for the done of a walk
  int recovery_cycle;
  int recovery_kind;
  int resume_max[3];
  int resume_count[3];

  function new(grt_tb_test test, grt_tb_knobs knobs);
    this.test = test;
    this.knobs = knobs;
    ports = new();
    rng = new(64'(knobs.seed) * 64'd13 + 64'd7);
    stream = new(knobs);
    decoder = new(this, knobs);
    model = new(this, knobs);
    dispatch = new(this, knobs);
    exec = new(this, knobs);
    grt_tb_log::test_name = knobs.test_name;
    grt_tb_log::seed = knobs.seed;
    in_reset = 1'b1;
    reset_left = 3;
    next_reset = knobs.reset_interval != 0 ? rng.range(knobs.reset_interval / 2, knobs.reset_interval * 3 / 2) : -1;
    first_after_reset = -1;
    recovery_cycle = -1;
    restart();
    test.setup(this);
  endfunction

  // Return every model to the reset state
  function void restart();
    stream.restart();
    model.restart();
    exec.restart();
    dispatch.restart();
    decoder.restart(cycle + 1);
    recovery_cycle = -1;
    last_retire_cycle = cycle;
  endfunction

  // Assert reset in mid-traffic at random times
  function bit start_reset();
    if (in_reset || next_reset < 0 || cycle < next_reset) return 1'b0;
    grt_tb_log::cycle = cycle;
    in_reset = 1'b1;
    reset_left = rng.range(1, knobs.reset_cycles_max);
    next_reset = cycle + rng.range(knobs.reset_interval / 2, knobs.reset_interval * 3 / 2);
    resets++;
    restart();
    grt_tb_log::info($sformatf("reset asserted for %0d cycles", reset_left));
    return 1'b1;
  endfunction

  function bit end_reset();
    if (!release_now) return 1'b0;
    release_now = 1'b0;
    in_reset = 1'b0;
    first_after_reset = cycle;
    decoder.restart(cycle);
    last_retire_cycle = cycle;
    return 1'b1;
  endfunction

  function void drive();
    grt_tb_log::cycle = cycle;
    ports.clear();
    if (in_reset) begin
      if (knobs.reset_garbage) ports.randomize_inputs(rng);
      return;
    end
    test.cycle(this);
    dispatch.drive(ports, cycle);
    if (dispatch.walking && decoder.hold_until < cycle) decoder.hold_until = cycle;
    exec.drive(ports, cycle);
    if (ports.flush && !knobs.redirect_with_flush) ports.redirect = '0;
    decoder.drive(ports, cycle);
  endfunction

  // Check valid and control outputs, since slot fields count only with their valid
  function void check_reset_outputs();
    bit slot_valid = 1'b0;
    foreach (ports.dispatch_uop[slot]) slot_valid |= ports.dispatch_uop[slot].valid;
    if (ports.decode_ready || ports.take != '0 || ports.advance || ports.kill || ports.dispatch_valid ||
        slot_valid || ports.stall != '0)
      grt_tb_log::error($sformatf("output high while rst_ni is low (ready %b take %b advance %b kill %b valid %b uop %0d bits set, stall %b)",
                                  ports.decode_ready, ports.take, ports.advance, ports.kill, ports.dispatch_valid,
                                  $countones(ports.dispatch_uop), ports.stall));
  endfunction

  function void process();
    bit recovery;
    if (in_reset) begin
      check_reset_outputs();
      reset_left--;
      if (reset_left == 0) release_now = 1'b1;
      cycle++;
      return;
    end
    recovery = ports.flush || ports.redirect.valid;

    // Check the outputs of this cycle
    dispatch.present(ports, cycle);
    model.snapshot();
    decoder.check(ports, cycle, recovery, model.free_checkpoints(), dispatch.stage2.size() == 0 || ports.advance);
    dispatch.check_stage(ports, recovery);
    if (cycle == first_after_reset) begin
      if (ports.take == '0) grt_tb_log::error("group offered in the first cycle after reset was not taken");
      reset_takes++;
    end
    measure_resume();

    // Count cycles in which S2 waits for free tags or for dispatch
    if (first_take_cycle >= 0 && dispatch.stage2.size() != 0 && !ports.advance && !recovery &&
        (ports.stall != '0 || !ports.dispatch_ready))
      held_cycles++;
    if (!recovery && ports.take != '0) begin
      if (first_take_cycle < 0) first_take_cycle = cycle;
      last_take_cycle = cycle;
      held_at_last_take = held_cycles;
      taken += $countones(ports.take);
    end

    // Apply this cycle's events
    count_walk_beat();
    exec.apply(cycle);
    dispatch.retire(cycle);
    dispatch.update(ports, recovery);
    decoder.update(ports, recovery);
    if (ports.flush) recover_flush();
    else if (ports.redirect.valid) recover_redirect();
    else if (dispatch.walk_done) finish_walk();
    exec.step(cycle);
    model.end_cycle(cycle);

    watchdog();
    if (cycle == knobs.throughput_start) throughput_renamed = renamed;
    if (knobs.progress_interval != 0 && cycle % knobs.progress_interval == 0 && cycle != 0)
      grt_tb_log::info($sformatf("renamed %0d retired %0d redirects %0d flushes %0d resets %0d",
                                 renamed, retired, redirects, flushes, resets));
    cycle++;
    if (cycle >= knobs.cycles || stream.trace_retired()) done = 1'b1;
  endfunction

  function void recover_flush();
    grt_tb_uop squashed[$];
    flushes++;
    grt_tb_log::trace("flush");
    if (ports.redirect.valid) flush_with_redirect++;
    if (dispatch.walking) begin
      walk_flushes++;
      count_walk_recovery();
    end
    dispatch.end_walk();
    dispatch.squash_younger(-1, squashed);
    exec.squash();
    model.flush(cycle);
    decoder.withdraw(dispatch.flush_resume_pos, cycle);
    decoder.hold_until = cycle + 2;
    recovery_cycle = cycle;
    recovery_kind = 1;
  endfunction

  // Restore from a checkpoint, or walk the squashed entries
  function void recover_redirect();
    grt_tb_uop branch;
    grt_tb_uop squashed[$];
    branch = exec.redirect_branch;
    redirects++;
    grt_tb_log::trace($sformatf("redirect %s checkpoint %b/%0d", branch.describe(), branch.renamed.checkpoint_valid,
                                branch.renamed.checkpoint));
    if (dispatch.retiring.size() == RetireWidth && decoder.offered) wide_retire_redirects++;
    if (branch.wrong_path) wrong_redirects[int'(branch.renamed.checkpoint_valid)]++;
    if (dispatch.walking) count_walk_recovery();
    branch.resolved = 1'b1;
    dispatch.squash_younger(branch.uid, squashed);
    exec.squash();
    model.redirect(branch, dispatch.rob);
    if (branch.wrong_path) decoder.withdraw_wrong_path(cycle);
    else decoder.withdraw(branch.inst.pos + 1, cycle);
    if (branch.renamed.checkpoint_valid) begin
      if (dispatch.walking) walk_restores++;
      dispatch.end_walk();
      recovery_cycle = cycle;
      recovery_kind = 0;
    end else begin
      walks++;
      dispatch.start_walk(squashed, cycle);
      recovery_cycle = -1;
    end
  endfunction

  // Count walked branches without a checkpoint, and walked branches whose own redirect came earlier
  function void count_walk_beat();
    foreach (dispatch.walk_beat[i]) begin
      if (!grt_tb_needs_checkpoint(dispatch.walk_beat[i].inst.decode)) continue;
      if (!dispatch.walk_beat[i].renamed.checkpoint_valid) walked_uncheckpointed++;
      if (dispatch.walk_beat[i].mispredict && dispatch.walk_beat[i].resolved)
        walked_redirected[int'(dispatch.walk_beat[i].renamed.checkpoint_valid)]++;
    end
  endfunction

  // Count recoveries during a walk that meet its first or its final beat
  function void count_walk_recovery();
    if (cycle == dispatch.walk_from) walk_first_recoveries++;
    if (dispatch.walk_done) walk_final_recoveries++;
  endfunction

  function void finish_walk();
    dispatch.end_walk();
    recovery_cycle = cycle;
    recovery_kind = 2;
  endfunction

  function void measure_resume();
    if (recovery_cycle < 0 || ports.take == '0) return;
    if (cycle - recovery_cycle > resume_max[recovery_kind]) resume_max[recovery_kind] = cycle - recovery_cycle;
    resume_count[recovery_kind]++;
    recovery_cycle = -1;
  endfunction

  // Count the vector forms that a vector test must reach
  function void count_presented(grt_tb_uop uop);
    grt_decode_uop_t decode;
    bit vector;
    int sources;
    decode = uop.inst.decode;
    if (!VectorBuild) return;
    vector = decode.dest.valid && decode.dest.domain == GRT_DOMAIN_VEC;
    for (int k = 0; k < NumSources; k++) vector |= decode.src[k].valid && decode.src[k].domain == GRT_DOMAIN_VEC;
    if (!vector) return;
    sources = 0;
    for (int k = 0; k < NumSources; k++) sources += int'(uop.renamed.src[k].valid);
    if (sources == 4) four_sources++;
    if (decode.memory && decode.src[NumSources - 1].valid) masked_memory++;
    if (decode.memory && decode.src[1].valid && decode.src[1].domain == GRT_DOMAIN_VEC &&
        (decode.dest.valid || decode.src[2].valid))
      indexed_memory++;
    if (uop.renamed.crossing) vector_scalar++;
  endfunction

  function void check_vector_counts();
    if (only_stalls[NumDomains - 1] < knobs.min_vector_stalls)
      grt_tb_log::error($sformatf("vector free list ran dry alone in only %0d cycles", only_stalls[NumDomains - 1]));
    if (vector_splits < knobs.min_vector_splits)
      grt_tb_log::error($sformatf("only %0d groups split on vector lookups", vector_splits));
    if (four_sources < knobs.min_four_sources)
      grt_tb_log::error($sformatf("only %0d four-source micro-ops", four_sources));
    if (masked_memory < knobs.min_masked_memory)
      grt_tb_log::error($sformatf("only %0d masked vector memory micro-ops", masked_memory));
    if (indexed_memory < knobs.min_indexed_memory)
      grt_tb_log::error($sformatf("only %0d indexed vector memory micro-ops", indexed_memory));
    if (vector_scalar < knobs.min_vector_scalar)
      grt_tb_log::error($sformatf("only %0d crossing vector micro-ops", vector_scalar));
  endfunction

  function void watchdog();
    if (retired != last_retired ||
        !(dispatch.busy() || decoder.group.size() != 0 || (stream.trace != null && !stream.trace_retired()))) begin
      last_retired = retired;
      last_retire_cycle = cycle;
    end else if (cycle - last_retire_cycle >= knobs.watchdog_cycles) begin
      grt_tb_log::error($sformatf("watchdog: nothing retired for %0d cycles (reorder buffer %0d, S2 %0d%s)",
                                  knobs.watchdog_cycles, dispatch.rob.size(), dispatch.stage2.size(),
                                  stream.trace_progress()));
    end
  endfunction

  function real throughput();
    return real'(renamed - throughput_renamed) / real'(cycle - knobs.throughput_start);
  endfunction

  // Check that the test saw the events it was built for
  function void finish();
    grt_tb_log::info($sformatf("renamed %0d retired %0d redirects %0d flushes %0d resets %0d splits %0d",
                               renamed, retired, redirects, flushes, resets, splits));
    grt_tb_log::info($sformatf("stall cycles integer %0d floating point %0d (floating point only %0d)",
                               stall_cycles[0], stall_cycles[1], only_stalls[1]));
    if (VectorBuild) begin
      grt_tb_log::info($sformatf("stall cycles vector %0d (vector only %0d), splits on vector lookups %0d",
                                 stall_cycles[NumDomains - 1], only_stalls[NumDomains - 1], vector_splits));
      grt_tb_log::info($sformatf("four-source %0d, masked memory %0d, indexed memory %0d, vector-scalar %0d",
                                 four_sources, masked_memory, indexed_memory, vector_scalar));
    end
    grt_tb_log::info($sformatf("branches without checkpoint %0d, walks %0d (nested %0d, empty %0d, ended by a restore %0d, by a flush %0d)",
                               checkpointless, walks, nested_walks, empty_walks, walk_restores, walk_flushes));
    grt_tb_log::info($sformatf("walked %0d entries in %0d beats, %0d eliminated moves and %0d checkpoints among them",
                               walked, walk_beats, walked_eliminated, walked_checkpoints));
    grt_tb_log::info($sformatf("wrong-path redirects %0d without and %0d with a checkpoint, recoveries during a walk with its first beat %0d, with its final beat %0d",
                               wrong_redirects[0], wrong_redirects[1], walk_first_recoveries, walk_final_recoveries));
    grt_tb_log::info($sformatf("walked branches without a checkpoint %0d, walked branches that had redirected %0d without and %0d with a checkpoint",
                               walked_uncheckpointed, walked_redirected[0], walked_redirected[1]));
    grt_tb_log::info($sformatf("eliminated %0d/%0d, fallbacks on the count %0d/%0d and on the queue %0d/%0d, shared releases %0d/%0d (integer/floating point)",
                               eliminated[0], eliminated[1], count_fallbacks[0], count_fallbacks[1],
                               queue_fallbacks[0], queue_fallbacks[1], shared_releases[0], shared_releases[1]));
    grt_tb_log::info($sformatf("flushes with a redirect %0d, redirects with eight retirements and a group %0d",
                               flush_with_redirect, wide_retire_redirects));
    grt_tb_log::info($sformatf("reorder buffer full in %0d cycles", dispatch.full_cycles));
    if (retired == 0) grt_tb_log::error("nothing retired");
    if (redirects < knobs.min_redirects) grt_tb_log::error($sformatf("only %0d redirects", redirects));
    if (flushes < knobs.min_flushes) grt_tb_log::error($sformatf("only %0d flushes", flushes));
    if (splits < knobs.min_splits) grt_tb_log::error($sformatf("only %0d split groups", splits));
    if (only_stalls[1] < knobs.min_fp_stalls)
      grt_tb_log::error($sformatf("floating-point free list ran dry in only %0d cycles", only_stalls[1]));
    if (VectorBuild) check_vector_counts();
    if (resets < knobs.min_resets) grt_tb_log::error($sformatf("only %0d resets", resets));
    if (walks < knobs.min_walks) grt_tb_log::error($sformatf("only %0d walks", walks));
    if (walk_flushes < knobs.min_walk_flushes) grt_tb_log::error($sformatf("only %0d walks ended by a flush", walk_flushes));
    if (wrong_redirects[0] + wrong_redirects[1] < knobs.min_wrong_redirects)
      grt_tb_log::error($sformatf("only %0d wrong-path redirects", wrong_redirects[0] + wrong_redirects[1]));
    if (nested_walks < knobs.min_nested_walks)
      grt_tb_log::error($sformatf("only %0d walks carried on by an older branch", nested_walks));
    if (walk_restores < knobs.min_walk_restores)
      grt_tb_log::error($sformatf("only %0d walks ended by a restore", walk_restores));
    if (walked_uncheckpointed < knobs.min_walked_uncheckpointed)
      grt_tb_log::error($sformatf("only %0d walked branches without a checkpoint", walked_uncheckpointed));
    if (walked_redirected[0] < knobs.min_walked_redirected)
      grt_tb_log::error($sformatf("only %0d walked branches without a checkpoint that had redirected", walked_redirected[0]));
    if (walked_redirected[1] < knobs.min_walked_restored)
      grt_tb_log::error($sformatf("only %0d walked branches with a checkpoint that had redirected", walked_redirected[1]));
    if (eliminated[0] + eliminated[1] < knobs.min_eliminated)
      grt_tb_log::error($sformatf("only %0d eliminated moves", eliminated[0] + eliminated[1]));
    if (count_fallbacks[0] + count_fallbacks[1] < knobs.min_count_fallbacks)
      grt_tb_log::error($sformatf("only %0d moves renamed as ordinary by the sharer count",
                                  count_fallbacks[0] + count_fallbacks[1]));
    if (queue_fallbacks[0] + queue_fallbacks[1] < knobs.min_queue_fallbacks)
      grt_tb_log::error($sformatf("only %0d moves renamed as ordinary by queue room",
                                  queue_fallbacks[0] + queue_fallbacks[1]));
    if (shared_releases[0] + shared_releases[1] < knobs.min_shared_releases)
      grt_tb_log::error($sformatf("only %0d releases of a shared tag", shared_releases[0] + shared_releases[1]));
    if (knobs.min_resets != 0) grt_tb_log::info($sformatf("groups taken in the first cycle after reset: %0d", reset_takes));
    test.finish(this);
    $display("PASS %s seed %0d", knobs.test_name, knobs.seed);
  endfunction
endclass
