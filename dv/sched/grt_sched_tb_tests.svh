// Random, replay and measurement tests

class grt_sched_tb_test;
  grt_sched_tb_knobs knobs;

  // Measurements
  int chain_links;
  int chain_back_to_back;
  int load_links;
  int load_distance_min = Never;
  int load_distance_max;
  longint load_distance_sum;
  int load_distance_exact;

  virtual function void configure();
  endfunction

  // Fill a directed stream before the models are built
  virtual function void build(grt_sched_tb_env env);
  endfunction

  virtual function void on_drive(grt_sched_tb_env env);
  endfunction

  virtual function void on_cycle(grt_sched_tb_env env);
  endfunction

  // Record chain and load-hit distances of every completed run
  virtual function void on_complete(grt_sched_tb_env env, grt_sched_tb_instance run);
    grt_sched_tb_uop uop;
    grt_sched_tb_uop producer;
    grt_sched_tb_instance source;
    int distance;
    uop = run.uop;
    for (int k = 0; k < NumSources; k++) begin
      producer = uop.producer[k];
      if (!uop.src[k].valid || producer == null || uop.src[k].ready) continue;
      source = env.model.source_instance(producer, run.select_cycle);
      if (source == null || source.select_cycle < uop.present_cycle) continue;
      distance = run.select_cycle - source.select_cycle;
      if (producer.inst.op_class inside {GRT_CLASS_ALU, GRT_CLASS_BRANCH}) begin
        chain_links++;
        if (distance == 1) chain_back_to_back++;
      end
      if (producer.inst.op_class == GRT_CLASS_LOAD) begin
        load_links++;
        load_distance_sum += longint'(distance);
        if (distance < load_distance_min) load_distance_min = distance;
        if (distance > load_distance_max) load_distance_max = distance;
        if (distance == 4) load_distance_exact++;
      end
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
  endfunction

  function void report_chains();
    grt_sched_tb_log::info($sformatf("single-cycle chain rate %0.3f (%0d of %0d links back to back)",
                                     chain_links == 0 ? 0.0 : real'(chain_back_to_back) / real'(chain_links),
                                     chain_back_to_back, chain_links));
  endfunction

  function void report_loads();
    grt_sched_tb_log::info($sformatf("load-hit dependent distance min %0d mean %0.2f max %0d, exactly 4 in %0d of %0d",
                                     load_links == 0 ? 0 : load_distance_min,
                                     load_links == 0 ? 0.0 : real'(load_distance_sum) / real'(load_links),
                                     load_distance_max, load_distance_exact, load_links));
  endfunction

  function real report_throughput(grt_sched_tb_env env);
    int cycles;
    real rate;
    cycles = env.last_issue_cycle - env.first_issue_cycle + 1;
    rate = real'(env.exec.issues) / real'(cycles);
    grt_sched_tb_log::info($sformatf("issues per cycle %0.2f (%0d issues in %0d cycles)", rate, env.exec.issues,
                                     cycles));
    for (int p = 0; p < NumPorts; p++)
      grt_sched_tb_log::info($sformatf("port %s issued %0d", grt_sched_port_e'(p), env.exec.issues_port[p]));
    return rate;
  endfunction

  // Count the idle issue slots by cause over the select cycles of the first and last issue
  function void report_idle(grt_sched_tb_env env);
    if (env.model.idle == null) return;
    env.model.idle.report(env.first_issue_cycle - 1, env.last_issue_cycle - 1);
  endfunction

  // Share of the stream on each port group, and the issue rate that the mix and the group sizes allow
  function real group_load(string name, grt_queue_mask_t group, real rate, ref real share[NumClasses]);
    real demand;
    demand = 0.0;
    for (int c = 0; c < NumClasses; c++)
      if ((class_queues(grt_sched_class_e'(c)) & ~group) == '0) demand += share[c];
    grt_sched_tb_log::info($sformatf("port group %s share %0.3f load %0.3f of %0d ports at %0.2f per cycle", name,
                                     demand, rate * demand / real'($countones(group)), $countones(group), rate));
    return rate * demand / real'($countones(group));
  endfunction

  function real report_mix(ref real loads[3]);
    real share[NumClasses];
    real total;
    real sizes;
    real rate;
    real bound;
    real demand;
    string line;
    total = 0.0;
    foreach (knobs.class_weight[c]) total += real'(knobs.class_weight[c]);
    line = "class mix";
    for (int c = 0; c < NumClasses; c++) begin
      share[c] = c < knobs.class_weight.size() ? real'(knobs.class_weight[c]) / total : 0.0;
      if (share[c] != 0.0) line = {line, $sformatf(" %s %0.3f", grt_sched_class_e'(c), share[c])};
    end
    grt_sched_tb_log::info(line);

    // Mean group size, where a drawn size of zero presents one micro-op
    total = 0.0;
    sizes = 0.0;
    foreach (knobs.group_size_weight[n]) begin
      total += real'(knobs.group_size_weight[n]);
      sizes += real'(knobs.group_size_weight[n] * (n == 0 ? 1 : n));
    end
    rate = sizes / total * real'(1000 - knobs.bubble_rate) / 1000.0 * real'(1000 - knobs.empty_group_rate) / 1000.0;
    grt_sched_tb_log::info($sformatf("dispatch at most %0.2f micro-ops per cycle from the group sizes", rate));
    loads[0] = group_load("I0-I3", grt_queue_mask_t'(8'b0000_1111), rate, share);
    loads[1] = group_load("M0-M1", grt_queue_mask_t'(8'b0011_0000), rate, share);
    loads[2] = group_load("F0-F1", grt_queue_mask_t'(8'b1100_0000), rate, share);

    // Every set of ports carries at most one micro-op per port per cycle
    bound = rate;
    for (int set = 1; set < 2 ** NumPorts; set++) begin
      demand = 0.0;
      for (int c = 0; c < NumClasses; c++)
        if ((class_queues(grt_sched_class_e'(c)) & ~grt_queue_mask_t'(set)) == '0) demand += share[c];
      if (demand > 0.0 && real'($countones(set)) / demand < bound) bound = real'($countones(set)) / demand;
    end
    grt_sched_tb_log::info($sformatf("bound of the mix %0.2f issues per cycle (dispatch rate and port capacity, writeback conflicts not counted)",
                                     bound));
    return bound;
  endfunction

  function void check(bit condition, string message);
    if (!condition) grt_sched_tb_log::error(message);
  endfunction
endclass

// Default mix with misses, retries, redirects and flushes
class grt_sched_tb_random_mix extends grt_sched_tb_test;
endclass

// Knobs drawn from the seed
class grt_sched_tb_random_knobs extends grt_sched_tb_test;
  virtual function void configure();
    grt_sched_tb_random draw;
    draw = new(64'(knobs.seed) * 64'd101 + 64'd19);
    foreach (knobs.class_weight[i]) knobs.class_weight[i] = draw.chance(200) ? 0 : draw.range(0, 40);
    knobs.class_weight[0] += 5;
    knobs.dependent_rate = draw.range(0, 1000);
    knobs.distance_max = draw.range(1, 16);
    knobs.miss_rate = draw.range(0, 400);
    knobs.retry_rate = draw.range(0, 200);
    knobs.fill_max = draw.range(0, 60);
    knobs.fill_share_rate = draw.range(0, 1000);
    knobs.divide_max = draw.range(1, 80);
    knobs.mispredict_rate = draw.range(0, 200);
    knobs.exception_rate = draw.range(0, 20);
    knobs.bubble_rate = draw.range(0, 500);
    knobs.hole_rate = draw.range(0, 300);
    knobs.retire_idle_rate = draw.range(0, 500);
    knobs.retire_width = draw.range(1, 8);
    knobs.uops = 2500;
    knobs.cycles = 400000;
    grt_sched_tb_log::info($sformatf("class weights %p dependent rate %0d miss rate %0d mispredict rate %0d",
                                     knobs.class_weight, knobs.dependent_rate, knobs.miss_rate, knobs.mispredict_rate));
  endfunction
endclass

// Loads with frequent misses, retries and shared fills
class grt_sched_tb_random_load extends grt_sched_tb_test;
  virtual function void configure();
    knobs.class_weight = '{30, 3, 2, 1, 1, 40, 6, 6, 2, 2, 1};
    knobs.miss_rate = 250;
    knobs.retry_rate = 120;
    knobs.fill_max = 12;
    knobs.fill_share_rate = 600;
    knobs.dependent_rate = 800;
    knobs.distance_max = 4;
  endfunction
endclass

// Frequent redirects and exception flushes
class grt_sched_tb_random_squash extends grt_sched_tb_test;
  virtual function void configure();
    knobs.class_weight = '{30, 20, 3, 2, 2, 16, 6, 6, 3, 3, 1};
    knobs.mispredict_rate = 200;
    knobs.exception_rate = 15;
    knobs.miss_rate = 150;
  endfunction
endclass

// Long dividers feeding dependents, which fill the queues and the skid buffer
class grt_sched_tb_random_full extends grt_sched_tb_test;
  virtual function void configure();
    knobs.class_weight = '{30, 2, 10, 6, 2, 10, 4, 8, 2, 2, 4};
    knobs.divide_min = 20;
    knobs.divide_max = 60;
    knobs.dependent_rate = 900;
    knobs.distance_max = 3;
    knobs.bubble_rate = 0;
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 0, 1};
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(env.dispatch.ready_low_cycles > 100, "dispatch ready never stayed low, so the queues never filled");
  endfunction
endclass

// Mostly FP arithmetic, conversions and FP loads
class grt_sched_tb_random_fp extends grt_sched_tb_test;
  virtual function void configure();
    knobs.class_weight = '{10, 2, 2, 1, 6, 14, 6, 30, 8, 8, 3};
    knobs.fp_load_rate = 700;
    knobs.fp_store_rate = 700;
  endfunction
endclass

// Resets in mid-traffic
class grt_sched_tb_random_reset extends grt_sched_tb_test;
  virtual function void configure();
    knobs.reset_interval = 600;
    knobs.uops = 5000;
    knobs.cycles = 60000;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(env.resets >= 3, "fewer than three resets in mid-traffic");
  endfunction
endclass

// Replay of a Spike trace through the tag allocator
class grt_sched_tb_replay extends grt_sched_tb_test;
  virtual function void configure();
    knobs.cycles = 2000000;
    knobs.uops = 1 << 30;
    knobs.progress_interval = 20000;
  endfunction

  virtual function void build(grt_sched_tb_env env);
    if (knobs.trace_file == "") grt_sched_tb_log::error("replay needs +trace_file=PATH");
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(env.stream.dropped_sources == 0,
          $sformatf("%0d source operands of the trace have no position", env.stream.dropped_sources));
  endfunction
endclass

// Throughput on a trace with every rate at zero
class grt_sched_tb_replay_perf extends grt_sched_tb_replay;
  virtual function void configure();
    super.configure();
    knobs.quiet();
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    int cycles;
    cycles = env.last_issue_cycle - env.first_issue_cycle + 1;
    grt_sched_tb_log::info($sformatf("throughput %0.2f uops/cycle %0d uops %0d cycles",
                                     real'(env.dispatch.retired) / real'(cycles), env.dispatch.retired, cycles));
    report_chains();
    report_loads();
  endfunction
endclass

// Issues per cycle on a saturating independent stream
class grt_sched_tb_perf_issue extends grt_sched_tb_test;
  virtual function void configure();
    knobs.quiet();
    knobs.class_weight = '{40, 10, 8, 0, 6, 18, 0, 16, 4, 4, 0};
    knobs.dependent_rate = 0;
    knobs.uops = 8000;
    knobs.count_idle = 1'b1;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    real loads[3];
    void'(report_mix(loads));
    void'(report_throughput(env));
    report_idle(env);
  endfunction
endclass

// Full groups of truly independent micro-ops, each port group loaded to three quarters
class grt_sched_tb_perf_wide extends grt_sched_tb_test;
  real target_rate = 5.7;
  real max_load = 0.75;

  virtual function void configure();
    knobs.quiet();
    knobs.class_weight = '{42, 8, 0, 0, 0, 18, 7, 25, 0, 0, 0};
    knobs.dependent_rate = 0;
    knobs.source_registers = 4;
    knobs.dest_first = 4;
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 0, 1};
    knobs.retire_idle_rate = 0;
    knobs.uops = 12000;
    knobs.count_idle = 1'b1;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    real loads[3];
    real rate;
    void'(report_mix(loads));
    foreach (loads[g]) check(loads[g] <= max_load + 1.0e-9, $sformatf("port group %0d is loaded to %0.3f", g, loads[g]));
    grt_sched_tb_log::info($sformatf("short groups while ready allowed a full one: %0d", env.dispatch.short_groups));
    rate = report_throughput(env);
    report_idle(env);
    check(rate >= target_rate, $sformatf("%0.2f issues per cycle, below the target of %0.2f", rate, target_rate));
  endfunction
endclass

// Single-cycle chains
class grt_sched_tb_perf_chain extends grt_sched_tb_test;
  virtual function void configure();
    knobs.quiet();
    knobs.class_weight = '{90, 10, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    knobs.dependent_rate = 1000;
    knobs.distance_min = 1;
    knobs.distance_max = 2;
    knobs.uops = 6000;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    report_chains();
    void'(report_throughput(env));
  endfunction
endclass

// Load-hit dependent distance
class grt_sched_tb_perf_load extends grt_sched_tb_test;
  virtual function void configure();
    knobs.quiet();
    knobs.class_weight = '{40, 0, 0, 0, 0, 40, 0, 20, 0, 0, 0};
    knobs.fp_load_rate = 300;
    knobs.dependent_rate = 900;
    knobs.distance_min = 1;
    knobs.distance_max = 3;
    knobs.uops = 6000;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    report_loads();
    void'(report_throughput(env));
  endfunction
endclass
