// Pairing environment: the rename testbench's decoder, model and reorder buffer around both blocks

class grt_pair_env extends grt_tb_env;
  grt_pair_test pair_test;
  grt_sched_tb_env sched;
  grt_pair_link link;
  int drain_cycle = -1;
  int sched_held;

  function new(grt_pair_test test, grt_tb_knobs knobs, grt_sched_tb_knobs sched_knobs);
    grt_pair_sched_test sched_test;
    super.new(test, knobs);
    pair_test = test;
    sched_test = new();
    sched_test.knobs = sched_knobs;
    sched = new(sched_test, sched_knobs);
    link = new(this, sched, test);
    sched_test.link = link;
  endfunction

  function bit end_reset();
    if (!super.end_reset()) return 1'b0;
    sched.in_reset = 1'b0;
    sched.first_cycle = first_after_reset;
    return 1'b1;
  endfunction

  function void drive();
    grt_tb_log::cycle = cycle;
    grt_sched_tb_log::cycle = cycle;
    sched.cycle = cycle;
    ports.clear();
    sched.ports.clear();
    if (in_reset) return;
    test.cycle(this);
    dispatch.drive(ports, cycle);
    if (dispatch.walking && decoder.hold_until < cycle) decoder.hold_until = cycle;
    link.drive(cycle);
    decoder.drive(ports, cycle);
  endfunction

  function void process();
    bit recovery;
    if (in_reset) begin
      check_reset_outputs();
      sched.model.check_idle_outputs(cycle);
      reset_left--;
      if (reset_left == 0) release_now = 1'b1;
      cycle++;
      return;
    end
    if (cycle == first_after_reset) sched.model.check_idle_outputs(cycle);
    recovery = ports.flush || ports.redirect.valid;

    // Dispatch ready is the scheduler's ready and room in the reorder buffer
    dispatch.dispatch_ready = dispatch.dispatch_ready && sched.ports.dispatch_ready;

    // Check the presented group and the rename outputs
    dispatch.present(ports, cycle);
    link.presented();
    model.snapshot();
    decoder.check(ports, cycle, recovery, model.free_checkpoints(), dispatch.stage2.size() == 0 || ports.advance);
    dispatch.check_stage(ports, recovery);
    if (cycle == first_after_reset) begin
      if (ports.take == '0) grt_tb_log::error("group offered in the first cycle after reset was not taken");
      reset_takes++;
    end
    measure_resume();
    if (!recovery && dispatch.stage2.size() != 0 && !sched.ports.dispatch_ready && ports.stall == '0) sched_held++;
    if (!recovery && ports.take != '0) begin
      if (first_take_cycle < 0) first_take_cycle = cycle;
      last_take_cycle = cycle;
      taken += $countones(ports.take);
    end

    // Scheduler cycle, whose confirmed wakeups reach rename at the end of it
    link.schedule(cycle);

    // Resolutions, retirement and recovery
    count_walk_beat();
    link.resolve();
    link.retire(cycle);
    dispatch.retire(cycle);
    dispatch.update(ports, recovery);
    decoder.update(ports, recovery);
    if (ports.flush) recover_flush();
    else if (ports.redirect.valid) recover_redirect();
    else if (dispatch.walk_done) finish_walk();
    link.step();
    model.end_cycle(cycle);

    watchdog();
    if (knobs.progress_interval != 0 && cycle % knobs.progress_interval == 0 && cycle != 0)
      grt_tb_log::info($sformatf("renamed %0d retired %0d issued %0d redirects %0d flushes %0d misses %0d",
                                 renamed, retired, sched.exec.issues, redirects, flushes, sched.exec.misses));
    cycle++;
    if (cycle >= knobs.cycles) done = 1'b1;

    // Drain the scheduler once the trace has retired
    if (stream.trace_retired() && drain_cycle < 0) drain_cycle = cycle;
    if (drain_cycle >= 0 && cycle >= drain_cycle + pair_test.drain_cycles) begin
      for (int q = 0; q < NumQueues; q++)
        if (int'(sched.ports.free[q]) != QueueEntries)
          grt_tb_log::error($sformatf("queue %0d reports %0d free entries after the drain", q, sched.ports.free[q]));
      if (sched.dispatch.rob.size() != 0)
        grt_tb_log::error($sformatf("%0d micro-ops left in the scheduler after the trace retired",
                                    sched.dispatch.rob.size()));
      done = 1'b1;
    end
  endfunction

  // Report the vector work of the run and check it against the test's minimum counts
  function void check_vector_work();
    grt_tb_log::info($sformatf("vector-load notices %0d, vector micro-ops dropped by a redirect or flush %0d, scalar readers of a V2S result %0d, vector values read %0d",
                               sched.exec.vector_notices, link.vector_squashed, link.scalar_consumers,
                               link.wide_values.lookups));
    for (int c = int'(GRT_CLASS_FDIV) + 1; c < NumClasses; c++)
      if (link.class_count[c] < pair_test.min_vector_class)
        grt_tb_log::error($sformatf("only %0d micro-ops of class %s sent", link.class_count[c], grt_sched_class_e'(c)));
    if (sched.exec.vector_notices < pair_test.min_vector_notices)
      grt_tb_log::error($sformatf("only %0d vector-load notices", sched.exec.vector_notices));
    if (link.vector_squashed < pair_test.min_vector_squashed)
      grt_tb_log::error($sformatf("only %0d vector micro-ops dropped by a redirect or flush", link.vector_squashed));
    if (link.scalar_consumers < pair_test.min_scalar_consumers)
      grt_tb_log::error($sformatf("only %0d scalar micro-ops read a V2S result", link.scalar_consumers));
  endfunction

  function void finish();
    grt_tb_log::info($sformatf("sent %0d micro-ops to the scheduler, %0d eliminated moves kept back, %0d groups with no slot to send",
                               link.sent, link.skipped, link.empty_groups));
    grt_tb_log::info($sformatf("issued %0d, order checks %0d, confirmed wakeups %0d, hits %0d misses %0d retries %0d shared fills %0d notices %0d drops %0d",
                               sched.exec.issues, sched.model.order_checks, link.wakeups, sched.exec.hits,
                               sched.exec.misses, sched.exec.retries, sched.exec.shared_fills, sched.exec.notices,
                               sched.exec.drops));
    for (int c = 0; c < NumClasses; c++)
      if (link.class_count[c] != 0)
        grt_tb_log::info($sformatf("class %s sent %0d", grt_sched_class_e'(c), link.class_count[c]));
    if (last_take_cycle > first_take_cycle)
      grt_tb_log::info($sformatf("throughput %0.2f micro-ops retired per cycle from the first take to the last",
                                 real'(retired) / real'(last_take_cycle - first_take_cycle + 1)));
    grt_tb_log::info($sformatf("S2 held by the scheduler's dispatch ready in %0d cycles", sched_held));
    if (link.sent == 0) grt_tb_log::error("nothing reached the scheduler");
    if (sched_held < pair_test.min_sched_held)
      grt_tb_log::error($sformatf("S2 waited for the scheduler's dispatch ready in only %0d cycles", sched_held));
    if (grt_tb_pkg::VectorBuild) check_vector_work();
    super.finish();
  endfunction
endclass
