// Directed tests

class grt_sched_tb_directed extends grt_sched_tb_test;
  grt_sched_tb_program stream;

  virtual function void configure();
    knobs.quiet();
    knobs.cycles = 20000;
    knobs.watchdog_cycles = 1000;
  endfunction

  virtual function void build(grt_sched_tb_env env);
    stream = env.stream;
    stream.fixed = 1'b1;
    add_program();
  endfunction

  virtual function void add_program();
  endfunction

  // The last dispatch of a stream entry
  function grt_sched_tb_uop uop(grt_sched_tb_env env, grt_sched_tb_inst inst);
    if (!env.dispatch.by_pos.exists(inst.pos)) grt_sched_tb_log::error($sformatf("%s was never presented", inst.describe()));
    return env.dispatch.by_pos[inst.pos];
  endfunction

  function grt_sched_tb_instance last_select(grt_sched_tb_env env, grt_sched_tb_inst inst);
    grt_sched_tb_uop entry;
    entry = uop(env, inst);
    if (entry.instances.size() == 0) grt_sched_tb_log::error($sformatf("%s was never selected", entry.describe()));
    return entry.instances[$];
  endfunction

  // A port may take an older micro-op in the expected cycle, which the order checks cover
  function bit older_taken(grt_sched_tb_env env, int port, int cycle, longint number);
    return env.model.select_tag[port][cycle % HistoryDepth] == cycle &&
           env.model.select_number[port][cycle % HistoryDepth] < number;
  endfunction

  function void expect_select(grt_sched_tb_env env, grt_sched_tb_instance run, int cycle, string what);
    if (run.select_cycle == cycle) return;
    if (run.select_cycle > cycle && (older_taken(env, run.port, cycle, run.uop.number) ||
                                     !env.model.eligible(run.uop, run.port, cycle)))
      return;
    grt_sched_tb_log::error($sformatf("%s: %s selected in %0d, expected %0d", what, run.uop.describe(),
                                      run.select_cycle, cycle));
  endfunction

  // Every select of a class on a port in a cycle
  function int selects_at(grt_sched_tb_env env, int port, grt_sched_class_e op_class, int cycle);
    int count;
    count = 0;
    foreach (env.dispatch.by_pos[pos])
      foreach (env.dispatch.by_pos[pos].instances[i])
        if (env.dispatch.by_pos[pos].instances[i].port == port && env.dispatch.by_pos[pos].inst.op_class == op_class &&
            env.dispatch.by_pos[pos].instances[i].select_cycle == cycle)
          count++;
    return count;
  endfunction
endclass

// One long single-cycle chain across the ALU ports, then a chain of jumps with a link
class grt_sched_tb_dir_alu_chain extends grt_sched_tb_directed;
  grt_sched_tb_inst chain[$];
  int port_links[NumPorts];

  virtual function void add_program();
    string previous;
    string next;
    previous = "x1";
    for (int i = 0; i < 64; i++) begin
      next = $sformatf("x%0d", 5 + i % 8);
      chain.push_back(stream.add(GRT_CLASS_ALU, next, previous, "x2"));
      previous = next;
    end
    for (int i = 0; i < 32; i++) begin
      next = $sformatf("x%0d", 5 + i % 8);
      chain.push_back(stream.add(GRT_CLASS_BRANCH, next, previous));
      previous = next;
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance parent;
    grt_sched_tb_instance child;
    for (int i = 1; i < chain.size(); i++) begin
      parent = last_select(env, chain[i - 1]);
      child = last_select(env, chain[i]);
      check(child.select_cycle == parent.select_cycle + 1,
            $sformatf("chain link %0d selected in %0d, its producer in %0d", i, child.select_cycle, parent.select_cycle));
      port_links[child.port]++;
    end
    for (int p = 0; p < 4; p++) grt_sched_tb_log::info($sformatf("chain links on port %s: %0d", grt_sched_port_e'(p), port_links[p]));
  endfunction
endclass

// Multiply and ALU micro-ops that share int WB2
class grt_sched_tb_dir_mul_alu_wb extends grt_sched_tb_directed;
  grt_sched_tb_inst muls[$];

  virtual function void add_program();
    for (int round = 0; round < 8; round++) begin
      muls.push_back(stream.add(GRT_CLASS_MUL, "x5", "x1", "x2"));
      for (int i = 0; i < 11; i++) void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 6 + i), "x3", "x4"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance multiply;
    int blocked;
    foreach (muls[i]) begin
      multiply = last_select(env, muls[i]);
      check(selects_at(env, int'(GRT_PORT_I2), GRT_CLASS_ALU, multiply.select_cycle + 2) == 0,
            $sformatf("ALU selected on I2 in %0d into the writeback slot of the multiply of %0d",
                      multiply.select_cycle + 2, multiply.select_cycle));
    end
    blocked = 0;
    foreach (muls[i]) if (selects_at(env, int'(GRT_PORT_I2), GRT_CLASS_ALU, last_select(env, muls[i]).select_cycle + 1) != 0) blocked++;
    grt_sched_tb_log::info($sformatf("I2 took an ALU in the cycle after %0d of %0d multiplies", blocked, muls.size()));
  endfunction
endclass

// FP-to-int on F0 against the I3 ALU on int WB3
class grt_sched_tb_dir_f2i_wb3 extends grt_sched_tb_directed;
  grt_sched_tb_inst moves[$];

  virtual function void add_program();
    for (int round = 0; round < 12; round++) begin
      moves.push_back(stream.add(GRT_CLASS_F2I, $sformatf("x%0d", 20 + round % 4), "f1"));
      for (int i = 0; i < 8; i++) void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 5 + i), "x3", "x4"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance move;
    foreach (moves[i]) begin
      move = last_select(env, moves[i]);
      check(selects_at(env, int'(GRT_PORT_I3), GRT_CLASS_ALU, move.select_cycle + 1) == 0,
            $sformatf("ALU selected on I3 in %0d into the int WB3 slot of the FP-to-int move of %0d",
                      move.select_cycle + 1, move.select_cycle));
    end
  endfunction
endclass

// A divider notice while I3 and F0 keep issuing into int WB3
class grt_sched_tb_dir_div_notice extends grt_sched_tb_directed;
  grt_sched_tb_inst divides[$];
  grt_sched_tb_inst dependents[$];

  virtual function void add_program();
    grt_sched_tb_inst divide;
    for (int round = 0; round < 6; round++) begin
      divide = stream.add(GRT_CLASS_DIV, "x5", "x1", "x2");
      divide.divide_latency = 6 + round;
      divides.push_back(divide);
      for (int chain = 0; chain < 4; chain++)
        for (int i = 0; i < 5; i++)
          void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 8 + chain), i == 0 ? "x3" : $sformatf("x%0d", 8 + chain)));
      for (int i = 0; i < 4; i++) void'(stream.add(GRT_CLASS_F2I, $sformatf("x%0d", 16 + i), "f1"));
      dependents.push_back(stream.add(GRT_CLASS_MUL, "x6", "x5", "x4"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_instance divide;
    grt_sched_tb_instance dependent;
    int notice;
    foreach (divides[i]) begin
      divide = last_select(env, divides[i]);
      dependent = last_select(env, dependents[i]);
      notice = divide.notice_cycle;
      check(selects_at(env, int'(GRT_PORT_I3), GRT_CLASS_ALU, notice + WbNotice - 1) == 0,
            $sformatf("ALU selected on I3 in %0d into the slot of the divide notice of %0d", notice + WbNotice - 1, notice));
      check(selects_at(env, int'(GRT_PORT_F0), GRT_CLASS_F2I, notice + WbNotice - 2) == 0,
            $sformatf("FP-to-int selected on F0 in %0d into the slot of the divide notice of %0d", notice + WbNotice - 2,
                      notice));
      expect_select(env, dependent, notice + WbNotice, "dependent of a divide notice");
    end
  endfunction
endclass

// Dependents of hitting loads, selected four cycles after the load
class grt_sched_tb_dir_load_hit extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[$];
  grt_sched_tb_inst dependents[$];

  virtual function void add_program();
    grt_sched_tb_inst load;
    for (int round = 0; round < 8; round++) begin
      load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
      load.group_start = 1'b1;
      loads.push_back(load);
      dependents.push_back(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
      loads.push_back(load);
      dependents.push_back(stream.add(GRT_CLASS_MUL, "x7", "x5", "x5"));
      load = stream.add(GRT_CLASS_LOAD, "f5", "x1");
      loads.push_back(load);
      dependents.push_back(stream.add(GRT_CLASS_FMA, "f6", "f5", "f1", "f2"));
      loads.push_back(load);
      dependents.push_back(stream.add(GRT_CLASS_F2I, "x8", "f5"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    foreach (loads[i])
      expect_select(env, last_select(env, dependents[i]), last_select(env, loads[i]).select_cycle + 4,
                    "load-hit dependent");
    report_loads();
  endfunction
endclass

// A miss with two dependents and a grandchild
class grt_sched_tb_dir_miss_tree extends grt_sched_tb_directed;
  grt_sched_tb_inst load;
  grt_sched_tb_inst child[2];
  grt_sched_tb_inst grandchild;

  virtual function void add_program();
    load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
    load.load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
    load.fill_delay = 9;
    child[0] = stream.add(GRT_CLASS_ALU, "x6", "x5", "x2");
    child[1] = stream.add(GRT_CLASS_ALU, "x7", "x5", "x3");
    grandchild = stream.add(GRT_CLASS_ALU, "x8", "x6", "x7");
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop entry;
    grt_sched_tb_instance first;
    grt_sched_tb_instance replay;
    entry = uop(env, load);
    check(entry.instances.size() == 2, $sformatf("missed load selected %0d times", entry.instances.size()));
    first = entry.instances[0];
    replay = entry.instances[1];
    check(replay.select_cycle == first.fill_cycle + 1,
          $sformatf("missed load selected again in %0d, fill in %0d", replay.select_cycle, first.fill_cycle));
    // A dependent that loses the speculative select to an older one waits for the replay
    for (int i = 0; i < 2; i++) begin
      if (uop(env, child[i]).instances.size() == 2)
        expect_select(env, uop(env, child[i]).instances[0], first.select_cycle + 4, "speculative dependent");
      expect_select(env, last_select(env, child[i]), replay.select_cycle + 4, "replayed dependent");
    end
    check(uop(env, child[0]).instances.size() == 2, "the oldest dependent was not selected on the missed value");
    expect_select(env, last_select(env, grandchild), replay.select_cycle + 5, "grandchild");
    check(uop(env, grandchild).instances.size() == 1, "grandchild selected on the missed value");
  endfunction
endclass

// A pointer chase whose first load misses
class grt_sched_tb_dir_pointer_miss extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[3];
  grt_sched_tb_inst user;

  virtual function void add_program();
    loads[0] = stream.add(GRT_CLASS_LOAD, "x5", "x1");
    loads[0].load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
    loads[0].fill_delay = 6;
    loads[1] = stream.add(GRT_CLASS_LOAD, "x6", "x5");
    loads[2] = stream.add(GRT_CLASS_LOAD, "x7", "x6");
    user = stream.add(GRT_CLASS_ALU, "x8", "x7", "x2");
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop second;
    second = uop(env, loads[1]);
    check(second.instances.size() == 2, $sformatf("second load selected %0d times", second.instances.size()));
    check(second.instances[0].cancelled && !second.instances[0].status_sent,
          "the speculative select of the second load was not cancelled");
    expect_select(env, second.instances[0], uop(env, loads[0]).instances[0].select_cycle + 4, "speculative pointer load");
    expect_select(env, second.instances[1], last_select(env, loads[0]).select_cycle + 4, "replayed pointer load");
    expect_select(env, last_select(env, loads[2]), second.instances[1].select_cycle + 4, "third load");
    expect_select(env, last_select(env, user), last_select(env, loads[2]).select_cycle + 4, "user of the chase");
  endfunction
endclass

// Retries, each selected again two cycles after the status
class grt_sched_tb_dir_retry extends grt_sched_tb_directed;
  grt_sched_tb_inst load;

  virtual function void add_program();
    load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
    load.load_plan = '{GRT_TB_OUTCOME_RETRY, GRT_TB_OUTCOME_RETRY, GRT_TB_OUTCOME_HIT};
    void'(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
    void'(stream.add(GRT_CLASS_STORE, "-", "x1", "x6"));
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop entry;
    entry = uop(env, load);
    check(entry.instances.size() == 3, $sformatf("retried load selected %0d times", entry.instances.size()));
    for (int i = 1; i < entry.instances.size(); i++)
      check(entry.instances[i].select_cycle == entry.instances[i - 1].select_cycle + 6,
            $sformatf("retry %0d selected in %0d, previous select in %0d", i, entry.instances[i].select_cycle,
                      entry.instances[i - 1].select_cycle));
  endfunction
endclass

// Fills in the status cycle, the mask cycle and later
class grt_sched_tb_dir_fill_status extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[$];

  virtual function void add_program();
    grt_sched_tb_inst load;
    for (int delay = 0; delay < 4; delay++) begin
      load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
      load.load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
      load.fill_delay = delay;
      load.group_start = 1'b1;
      loads.push_back(load);
      void'(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
      for (int i = 0; i < 8; i++) void'(stream.add(GRT_CLASS_MUL, "x7", "x6", "x2"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop entry;
    int expected;
    foreach (loads[i]) begin
      entry = uop(env, loads[i]);
      check(entry.instances.size() == 2, $sformatf("load %0d selected %0d times", i, entry.instances.size()));
      expected = entry.instances[0].select_cycle + 6;
      if (entry.instances[0].fill_cycle + 1 > expected) expected = entry.instances[0].fill_cycle + 1;
      check(entry.instances[1].select_cycle == expected,
            $sformatf("load with fill %0d cycles after its status selected again in %0d, expected %0d", i,
                      entry.instances[1].select_cycle, expected));
    end
  endfunction
endclass

// Two loads waiting for one fill
class grt_sched_tb_dir_shared_fill extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[2];

  virtual function void add_program();
    loads[0] = stream.add(GRT_CLASS_LOAD, "x5", "x1");
    loads[0].load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
    loads[0].fill_delay = 10;
    loads[1] = stream.add(GRT_CLASS_LOAD, "f5", "x2");
    loads[1].load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
    loads[1].fill_with = loads[0].pos;
    void'(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
    void'(stream.add(GRT_CLASS_FMA, "f6", "f5", "f1"));
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop entries[2];
    for (int i = 0; i < 2; i++) begin
      entries[i] = uop(env, loads[i]);
      check(entries[i].instances.size() == 2, $sformatf("load %0d selected %0d times", i, entries[i].instances.size()));
    end
    check(entries[0].instances[0].fill_id == entries[1].instances[0].fill_id, "the loads did not share a fill");
    for (int i = 0; i < 2; i++)
      expect_select(env, entries[i].instances[1], entries[0].instances[0].fill_cycle + 1, "load woken by a shared fill");
  endfunction
endclass

// Redirects inside load shadows, on a branch older and on one younger than the load
class grt_sched_tb_dir_redirect_shadow extends grt_sched_tb_directed;
  grt_sched_tb_inst branches[$];
  grt_sched_tb_inst loads[$];

  virtual function void configure();
    super.configure();
    knobs.squashed_status_rate = 1000;
  endfunction

  virtual function void add_program();
    grt_sched_tb_inst load;
    grt_sched_tb_inst branch;
    for (int round = 0; round < 4; round++) begin
      load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
      load.load_plan = round % 2 == 0 ? '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT} : '{GRT_TB_OUTCOME_HIT};
      load.fill_delay = 5;
      load.group_start = 1'b1;
      branch = stream.add(GRT_CLASS_BRANCH, "-", "x2");
      branch.mispredict_set = 1'b1;
      branch.mispredict = 1'b1;
      void'(stream.add(GRT_CLASS_ALU, "x6", "x5", "x2"));
      void'(stream.add(GRT_CLASS_ALU, "x7", "x6", "x2"));
      loads.push_back(load);
      branches.push_back(branch);

      branch = stream.add(GRT_CLASS_BRANCH, "-", "x3");
      branch.mispredict_set = 1'b1;
      branch.mispredict = 1'b1;
      branch.group_start = 1'b1;
      load = stream.add(GRT_CLASS_LOAD, "x8", "x1");
      load.load_plan = round % 2 == 0 ? '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT} : '{GRT_TB_OUTCOME_HIT};
      load.fill_delay = 5;
      void'(stream.add(GRT_CLASS_ALU, "x9", "x8", "x2"));
      loads.push_back(load);
      branches.push_back(branch);
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(env.exec.redirects == branches.size(), $sformatf("%0d redirects, expected %0d", env.exec.redirects,
                                                           branches.size()));
  endfunction
endclass

// An exception flush with loads waiting for fills and an older wakeup still in the delay line
class grt_sched_tb_dir_flush_delay extends grt_sched_tb_directed;
  virtual function void add_program();
    grt_sched_tb_inst first;
    grt_sched_tb_inst excepting;
    grt_sched_tb_inst load;
    for (int round = 0; round < 4; round++) begin
      first = stream.add(GRT_CLASS_ALU, "x5", "x1", "x2");
      first.group_start = 1'b1;
      excepting = stream.add(GRT_CLASS_ALU, "x6", "x2", "x3");
      excepting.raise_exception = 1'b1;
      load = stream.add(GRT_CLASS_LOAD, "x8", "x1");
      load.load_plan = '{GRT_TB_OUTCOME_MISS};
      load.fill_delay = 30;
      load = stream.add(GRT_CLASS_LOAD, "f8", "x4");
      load.load_plan = '{GRT_TB_OUTCOME_MISS};
      load.fill_with = load.pos - 1;
      void'(stream.add(GRT_CLASS_ALU, "x7", "x5", "x8"));
      void'(stream.add(GRT_CLASS_STORE, "-", "x5", "f8"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(env.exec.flushes == 4, $sformatf("%0d flushes, expected 4", env.exec.flushes));
  endfunction
endclass

// A full port behind a long divide, with the skid buffer full behind it
class grt_sched_tb_dir_full_queue extends grt_sched_tb_directed;
  int low_after_first;
  bit presented;

  virtual function void add_program();
    grt_sched_tb_inst divide;
    divide = stream.add(GRT_CLASS_DIV, "x5", "x1", "x2");
    divide.divide_latency = 120;
    for (int i = 0; i < 40; i++) void'(stream.add(GRT_CLASS_MUL, $sformatf("x%0d", 6 + i % 20), "x5", "x3"));
    for (int i = 0; i < 24; i++) void'(stream.add(GRT_CLASS_ALU, $sformatf("x%0d", 6 + i % 20), "x4", "x3"));
  endfunction

  virtual function void on_cycle(grt_sched_tb_env env);
    if (env.dispatch.presented != 0 && !env.ports.dispatch_ready && !env.in_reset) low_after_first++;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(low_after_first > 50, $sformatf("dispatch ready low in only %0d cycles behind a full port", low_after_first));
    grt_sched_tb_log::info($sformatf("dispatch ready low in %0d cycles behind the full port", low_after_first));
  endfunction
endclass

// Five loads in one group, more than the two load queues can write in one cycle
class grt_sched_tb_dir_five_loads extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[$];

  // Present full groups, so that each round's five loads share one group whatever the ready timing
  virtual function void configure();
    super.configure();
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 0, 1};
  endfunction

  virtual function void add_program();
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 5; i++) begin
        loads.push_back(stream.add(GRT_CLASS_LOAD, i % 2 == 0 ? $sformatf("x%0d", 5 + i) : $sformatf("f%0d", 5 + i),
                                    "x1"));
        if (i == 0) loads[$].group_start = 1'b1;
      end
      void'(stream.add(GRT_CLASS_ALU, "x12", "x5", "x7"));
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    for (int i = 0; i < loads.size(); i += 5) begin
      int first;
      int last;
      first = Never;
      last = 0;
      for (int j = i; j < i + 5; j++) begin
        check(uop(env, loads[j]).slot == j - i, "the five loads were not presented in one group");
        if (last_select(env, loads[j]).select_cycle < first) first = last_select(env, loads[j]).select_cycle;
        if (last_select(env, loads[j]).select_cycle > last) last = last_select(env, loads[j]).select_cycle;
      end
      grt_sched_tb_log::info($sformatf("group of five loads presented in %0d selected from %0d to %0d",
                                       uop(env, loads[i]).present_cycle, first, last));
    end
  endfunction
endclass

// A source presented while its load's broadcast sits in the delay line, around the cycle of its cancel
class grt_sched_tb_dir_arrival_cancel extends grt_sched_tb_directed;
  grt_sched_tb_inst loads[$];
  grt_sched_tb_inst users[$];
  int offsets[$];

  virtual function void add_program();
    grt_sched_tb_inst load;
    grt_sched_tb_inst user;
    for (int offset = 2; offset <= 7; offset++) begin
      load = stream.add(GRT_CLASS_LOAD, "x5", "x1");
      load.load_plan = '{GRT_TB_OUTCOME_MISS, GRT_TB_OUTCOME_HIT};
      load.fill_delay = 8;
      load.group_start = 1'b1;
      user = stream.add(GRT_CLASS_ALU, "x6", "x5", "x2");
      user.present_after = load.pos;
      user.present_offset = offset;
      user.group_start = 1'b1;
      void'(stream.add(GRT_CLASS_ALU, "x7", "x6", "x5"));
      loads.push_back(load);
      users.push_back(user);
      offsets.push_back(offset);
    end
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    grt_sched_tb_uop user;
    grt_sched_tb_uop load;
    foreach (users[i]) begin
      user = uop(env, users[i]);
      load = uop(env, loads[i]);
      check(user.present_cycle == load.instances[0].select_cycle + offsets[i],
            $sformatf("user presented in %0d, expected %0d", user.present_cycle,
                      load.instances[0].select_cycle + offsets[i]));
      expect_select(env, last_select(env, users[i]), last_select(env, loads[i]).select_cycle + 4,
                    "user of the replayed load");
      grt_sched_tb_log::info($sformatf("user presented %0d cycles after the load, ready %0d, selected %0d times",
                                       offsets[i], user.src[0].ready, user.instances.size()));
    end
  endfunction
endclass

// A reset in mid-traffic, then a group in the first cycle that dispatch may present
class grt_sched_tb_dir_reset_dispatch extends grt_sched_tb_test;
  int reset_cycle = 400;
  int release_cycle = -1;
  int first_ready = -1;
  int first_present = -1;

  virtual function void configure();
    knobs.uops = 2000;
    knobs.bubble_rate = 0;
  endfunction

  virtual function void on_drive(grt_sched_tb_env env);
    if (env.cycle == env.first_cycle && env.resets == 1) release_cycle = env.cycle;
    if (release_cycle >= 0 && first_present < 0 && env.ports.dispatch_valid) first_present = env.cycle;
  endfunction

  virtual function void on_cycle(grt_sched_tb_env env);
    if (env.cycle == reset_cycle) env.force_reset(3);
    if (release_cycle >= 0 && first_ready < 0 && env.ports.dispatch_ready) first_ready = env.cycle;
  endfunction

  virtual function void finish(grt_sched_tb_env env);
    check(release_cycle >= 0, "no reset in mid-traffic");
    check(first_present == release_cycle + 2,
          $sformatf("first group after reset presented in %0d, expected the third cycle with reset high, %0d",
                    first_present, release_cycle + 2));
    grt_sched_tb_log::info($sformatf("first cycle after reset %0d, ready first high in %0d, first group in %0d",
                                     release_cycle, first_ready, first_present));
  endfunction
endclass
