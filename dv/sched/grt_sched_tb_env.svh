// Testbench environment

class grt_sched_tb_env;
  grt_sched_tb_knobs knobs;
  grt_sched_tb_test test;
  grt_sched_tb_ports ports;
  grt_sched_tb_random rng;
  grt_sched_tb_program stream;
  grt_sched_tb_dispatch dispatch;
  grt_sched_tb_exec exec;
  grt_sched_tb_model model;

  int cycle;
  bit done;

  // Reset sequencing, with first_cycle the first cycle after the last reset
  bit in_reset;
  int reset_left;
  int next_reset;
  int first_cycle;
  int resets;

  // Dispatch handshake and the end of the run
  bit last_ready;
  bit draining;
  int drained_cycle = -1;
  int first_issue_cycle = -1;
  int last_issue_cycle;

  function new(grt_sched_tb_test test, grt_sched_tb_knobs knobs);
    this.test = test;
    this.knobs = knobs;
    ports = new();
    ports.clear();
    rng = new(64'(knobs.seed) * 64'd13 + 64'd7);
    stream = new(knobs);
    grt_sched_tb_log::test_name = knobs.test_name;
    grt_sched_tb_log::seed = knobs.seed;
    if (knobs.trace_file != "") stream.load_trace(knobs.trace_file);
    test.build(this);
    dispatch = new(this, knobs);
    exec = new(this, knobs);
    model = new(this, knobs);
    in_reset = 1'b1;
    reset_left = 3;
    next_reset = knobs.reset_interval != 0 ? rng.range(knobs.reset_interval / 2, knobs.reset_interval * 3 / 2) : -1;
    restart();
  endfunction

  // Return every neighbour to its reset state, dropping every micro-op in flight
  function void restart();
    dispatch.restart(cycle);
    exec.restart();
    model.restart();
    last_ready = 1'b0;
  endfunction

  // Assert reset in mid-traffic at random times
  function bit start_reset();
    if (in_reset || next_reset < 0 || cycle < next_reset || draining) return 1'b0;
    force_reset(rng.range(1, knobs.reset_cycles_max));
    next_reset = cycle + rng.range(knobs.reset_interval / 2, knobs.reset_interval * 3 / 2);
    return 1'b1;
  endfunction

  function void force_reset(int length);
    grt_sched_tb_log::cycle = cycle + 1;
    in_reset = 1'b1;
    reset_left = length;
    resets++;
    restart();
    grt_sched_tb_log::info($sformatf("reset asserted for %0d cycles with %0d micro-ops in flight", length,
                                     dispatch.presented - dispatch.retired));
  endfunction

  function bit end_reset();
    if (!in_reset) return 1'b0;
    reset_left--;
    if (reset_left > 0) return 1'b0;
    in_reset = 1'b0;
    first_cycle = cycle + 1;
    return 1'b1;
  endfunction

  // Drive the inputs of a new cycle
  function void drive();
    cycle++;
    grt_sched_tb_log::cycle = cycle;
    if (in_reset || cycle == first_cycle) begin
      ports.randomize_inputs(rng);
      if (!in_reset) ports.dispatch_valid = 1'b0;
      test.on_drive(this);
      return;
    end
    exec.drive(cycle);
    dispatch.drive(cycle, last_ready && !draining);
    test.on_drive(this);
  endfunction

  // Check the outputs of the cycle and advance every model
  function void process();
    if (in_reset || cycle == first_cycle) model.check_idle_outputs(cycle);
    if (in_reset) return;

    // Issues of the selects of the previous cycle
    for (int p = 0; p < NumPorts; p++)
      if (ports.issue[p].valid) begin
        exec.take_issue(p, ports.issue[p], cycle);
        if (first_issue_cycle < 0) first_issue_cycle = cycle;
        last_issue_cycle = cycle;
      end
    model.close_cycle(cycle - 1);

    // Masks, squash, confirmed wakeups, writeback and retirement
    exec.apply_masks(cycle);
    if (exec.redirect_now != null || exec.flush_now != null) begin
      dispatch.squash(exec.redirect_now, exec.flush_now, cycle);
      exec.squash(cycle);
    end
    model.check_wakeups(cycle);
    exec.complete(cycle);
    dispatch.retire(cycle);
    last_ready = ports.dispatch_ready;
    if (!last_ready) dispatch.ready_low_cycles++;
    test.on_cycle(this);

    // Progress
    if (cycle % knobs.progress_interval == 0)
      grt_sched_tb_log::info($sformatf("presented %0d retired %0d issued %0d redirects %0d flushes %0d misses %0d resets %0d",
                                       dispatch.presented, dispatch.retired, exec.issues, exec.redirects, exec.flushes,
                                       exec.misses, resets));

    // Stop dispatch at the end of the stream, then drain
    if (!draining && (dispatch.retired >= knobs.uops ||
                      (stream.fixed && dispatch.fetch_pos >= stream.size() && dispatch.drained()))) begin
      draining = 1'b1;
      grt_sched_tb_log::info("end of the stream, draining");
    end
    if (draining && drained_cycle < 0 && dispatch.drained() && exec.idle()) drained_cycle = cycle;
    if (drained_cycle >= 0 && cycle >= drained_cycle + 8) begin
      for (int q = 0; q < NumQueues; q++)
        if (int'(ports.free[q]) != QueueEntries)
          grt_sched_tb_log::error($sformatf("queue %0d reports %0d free entries after the drain", q, ports.free[q]));
      done = 1'b1;
    end

    // Watchdog
    if (dispatch.rob.size() != 0 && cycle - dispatch.last_retire_cycle > knobs.watchdog_cycles)
      grt_sched_tb_log::error($sformatf("no retirement for %0d cycles, head %s with %0d selects", knobs.watchdog_cycles,
                                        dispatch.rob[0].describe(), dispatch.rob[0].instances.size()));
    if (cycle > knobs.cycles)
      grt_sched_tb_log::error($sformatf("not finished after %0d cycles", knobs.cycles));
  endfunction

  function void finish();
    grt_sched_tb_log::info($sformatf("presented %0d retired %0d issued %0d order checks %0d wakeups %0d", dispatch.presented,
                                     dispatch.retired, exec.issues, model.order_checks, model.wakeups));
    grt_sched_tb_log::info($sformatf("hits %0d misses %0d retries %0d shared fills %0d notices %0d drops %0d redirects %0d flushes %0d resets %0d",
                                     exec.hits, exec.misses, exec.retries, exec.shared_fills, exec.notices, exec.drops,
                                     exec.redirects, exec.flushes, resets));
    if (VectorBuild)
      grt_sched_tb_log::info($sformatf("vector micro-ops %0d vector-load notices %0d", exec.vector_uops,
                                       exec.vector_notices));
    grt_sched_tb_log::info($sformatf("dispatch ready low in %0d cycles", dispatch.ready_low_cycles));
    test.finish(this);
    $display("PASS %s seed %0d", knobs.test_name, knobs.seed);
  endfunction
endclass
