// Transaction-level scheduler model and its checks

class grt_sched_tb_model;
  grt_sched_tb_env env;
  grt_sched_tb_knobs knobs;

  // Select of every port by cycle, and the youngest micro-op selected up to each cycle
  longint select_number[NumQueues][HistoryDepth];
  int select_tag[NumQueues][HistoryDepth];
  longint youngest_number[HistoryDepth];
  int youngest_tag[HistoryDepth];
  longint youngest;

  // Writeback slot reservations and results, by slot cycle
  int reserve_tag[NumDomains][WbPorts][HistoryDepth];
  int reserve_visible[NumDomains][WbPorts][HistoryDepth];
  int result_tag[NumDomains][WbPorts][HistoryDepth];

  // Broadcasts by cycle, and the recent divides of each divider
  grt_sched_tb_instance broadcasts[int][$];
  grt_sched_tb_instance divides[NumDividers][$];
  grt_sched_tb_instance vector_loads[$];

  // Statistics
  int wakeups;
  int order_checks;
  grt_sched_tb_idle idle;

  function new(grt_sched_tb_env env, grt_sched_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    if (knobs.count_idle) idle = new(env);
    restart();
  endfunction

  function void restart();
    for (int q = 0; q < NumQueues; q++)
      for (int i = 0; i < HistoryDepth; i++) select_tag[q][i] = -1;
    for (int i = 0; i < HistoryDepth; i++) youngest_tag[i] = -1;
    for (int d = 0; d < NumDomains; d++)
      for (int w = 0; w < WbPorts; w++)
        for (int i = 0; i < HistoryDepth; i++) begin
          reserve_tag[d][w][i] = -1;
          result_tag[d][w][i] = -1;
        end
    youngest = -1;
    broadcasts.delete();
    for (int d = 0; d < NumDividers; d++) divides[d].delete();
    vector_loads.delete();
  endfunction

  function void on_present(grt_sched_tb_uop uop);
    if (idle != null) idle.on_present(uop);
  endfunction

  // Latest run of a producer whose value can reach a consumer selected in cycle select
  function grt_sched_tb_instance source_instance(grt_sched_tb_uop producer, int select);
    for (int i = producer.instances.size() - 1; i >= 0; i--)
      if (producer.instances[i].available <= select && producer.instances[i].alive_at(select))
        return producer.instances[i];
    return null;
  endfunction

  function int result_domain(grt_sched_tb_uop uop);
    return grt_sched_tb_result_domain(uop.inst.op_class, uop.dest);
  endfunction

  // Vector-load records held in the registered state of a cycle
  function int vector_records(int cycle);
    int held;
    held = 0;
    foreach (vector_loads[i]) begin
      grt_sched_tb_instance load;
      int free;
      load = vector_loads[i];
      if (load.select_cycle >= cycle) continue;
      free = load.notice_cycle + 1;
      if (load.cancelled && load.drop_cycle + 1 < free) free = load.drop_cycle + 1;
      if (load.uop.squash_cycle + 1 < free) free = load.uop.squash_cycle + 1;
      if (cycle < free) held++;
    end
    return held;
  endfunction

  // Whether a writeback slot is in the registered reservations of a cycle
  function bit reserved(int domain, int wb, int slot, int cycle);
    return reserve_tag[domain][wb][slot % HistoryDepth] == slot && reserve_visible[domain][wb][slot % HistoryDepth] <= cycle;
  endfunction

  // Writeback slot of a class on a port taken in the registered reservations of a cycle
  function bit slot_taken(grt_sched_class_e op_class, int port, int domain, int cycle);
    int slot;
    slot = cycle + grt_sched_tb_latency(op_class);
    if (grt_sched_tb_both_wb0(op_class))
      return reserved(int'(GRT_SCHED_INT), 0, slot, cycle) || reserved(int'(GRT_SCHED_FP), 0, slot, cycle);
    return reserved(domain, int'(result_wb_port(grt_sched_port_e'(port), op_class, grt_sched_domain_e'(domain))), slot,
                    cycle);
  endfunction

  function bit divider_busy(int number, int cycle);
    foreach (divides[number][i]) begin
      grt_sched_tb_instance divide;
      int free;
      divide = divides[number][i];
      if (divide.select_cycle >= cycle) continue;
      free = divide.notice_cycle + 1;
      if (divide.cancelled && divide.drop_cycle + 1 < free) free = divide.drop_cycle + 1;
      if (divide.uop.squash_cycle + 1 < free) free = divide.uop.squash_cycle + 1;
      if (cycle < free) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Whether the specification makes a micro-op of a known queue eligible for select in a cycle.
  // Every unknown counts against eligibility, so that the order checks never fail on a guess.
  function bit eligible(grt_sched_tb_uop uop, int port, int cycle);
    grt_sched_class_e op_class;
    if (cycle <= env.first_cycle || cycle < uop.present_cycle + 2) return 1'b0;

    // In the queue: a younger micro-op has been selected, and queue writes are in order
    if (!(uop.first_select >= 0 && uop.first_select < cycle)) begin
      if (youngest_tag[cycle % HistoryDepth] != cycle) return 1'b0;
      if (youngest_number[cycle % HistoryDepth] <= uop.number) return 1'b0;
    end

    // Not issued
    foreach (uop.instances[i])
      if (uop.instances[i].select_cycle < cycle && uop.instances[i].release_cycle > cycle) return 1'b0;

    // Every source can reach it
    for (int k = 0; k < NumSources; k++)
      if (uop.src[k].valid && uop.producer[k] != null && source_instance(uop.producer[k], cycle) == null)
        return 1'b0;

    // Writeback slot free, divider free and a vector-load record free
    op_class = uop.inst.op_class;
    if (grt_sched_tb_vector_load(op_class)) return vector_records(cycle) < VectorLoadRecords;
    if (grt_sched_tb_memory(op_class)) return 1'b1;
    if (class_variable(op_class)) return !divider_busy(int'(class_divider(op_class)), cycle);
    return !slot_taken(op_class, port, result_domain(uop), cycle);
  endfunction

  // The facts behind an eligibility, for error messages
  function string explain(grt_sched_tb_uop uop, int cycle);
    string text;
    grt_sched_tb_instance source;
    text = $sformatf("presented in %0d", uop.present_cycle);
    for (int k = 0; k < NumSources; k++)
      if (uop.src[k].valid && uop.producer[k] != null) begin
        source = source_instance(uop.producer[k], cycle);
        text = {text, $sformatf(", source %0d from rob %s selected in %0d", k, grt_sched_tb_rob(uop.producer[k].rob),
                                source.select_cycle)};
      end
    if (class_variable(uop.inst.op_class))
      foreach (divides[class_divider(uop.inst.op_class)][i]) begin
        grt_sched_tb_instance divide;
        divide = divides[class_divider(uop.inst.op_class)][i];
        text = {text, $sformatf(", divide rob %s selected in %0d notice %0d%s", grt_sched_tb_rob(divide.uop.rob),
                                divide.select_cycle, divide.notice_cycle, divide.cancelled ? " cancelled" : "")};
      end
    return text;
  endfunction

  // Check one select: entry state, operand timing, speculation vector and select order
  function void on_select(grt_sched_tb_uop uop, grt_sched_tb_instance run, grt_sched_issue_t issue,
                          ref grt_sched_tb_value_t values[NumSources]);
    grt_spec_t expected;
    grt_sched_tb_instance source;
    int select;
    int port;
    int first;
    select = run.select_cycle;
    port = run.port;

    // Entry state
    foreach (uop.instances[i])
      if (uop.instances[i].release_cycle > select)
        grt_sched_tb_log::error($sformatf("%s is selected in %0d while its select of %0d still holds the entry%s",
                                          uop.describe(), select, uop.instances[i].select_cycle,
                                          uop.instances[i].completed ? " (completed)" : ""));

    // Operands and vector
    expected = '0;
    for (int k = 0; k < NumSources; k++) begin
      values[k] = '0;
      if (!uop.src[k].valid) continue;
      if (uop.producer[k] == null) begin
        values[k] = env.dispatch.phys[int'(uop.src[k].domain)][uop.src[k].tag];
        continue;
      end
      source = source_instance(uop.producer[k], select);
      if (source == null)
        grt_sched_tb_log::error($sformatf("%s is selected in %0d before source %0d (tag %0d) can reach it from %s",
                                          uop.describe(), select, k, uop.src[k].tag, uop.producer[k].describe()));
      values[k] = source.value;
      expected |= source.spec;
    end
    if (issue.spec != expected && !(uop.inst.op_class == GRT_CLASS_LOAD &&
                                     issue.spec == (expected | (grt_spec_t'(1) << env.exec.own_bit(port, select)))))
      grt_sched_tb_log::error($sformatf("%s issues on port %0d with vector %h, expected %h", uop.describe(), port,
                                        issue.spec, expected));

    // Oldest eligible first, and no idle port while an entry is eligible
    if (knobs.check_order) begin
      first = uop.check_from;
      if (first < select - HistoryDepth + 2) first = select - HistoryDepth + 2;
      for (int cycle = first; cycle < select; cycle++) begin
        if (!eligible(uop, port, cycle)) continue;
        order_checks++;
        if (select_tag[port][cycle % HistoryDepth] != cycle)
          grt_sched_tb_log::error($sformatf("port %0d selects nothing in %0d while %s is eligible (selected in %0d, %s)",
                                            port, cycle, uop.describe(), select, explain(uop, cycle)));
        if (select_number[port][cycle % HistoryDepth] > uop.number)
          grt_sched_tb_log::error($sformatf("port %0d selects a younger micro-op in %0d while %s is eligible (selected in %0d, %s)",
                                            port, cycle, uop.describe(), select, explain(uop, cycle)));
      end
    end
    uop.check_from = select + 1;

    select_tag[port][select % HistoryDepth] = select;
    select_number[port][select % HistoryDepth] = uop.number;
    if (uop.number > youngest) youngest = uop.number;
  endfunction

  // Close the select history of a cycle once every port's select of it is known
  function void close_cycle(int select);
    youngest_tag[select % HistoryDepth] = select;
    youngest_number[select % HistoryDepth] = youngest;
    if (idle != null) idle.close_cycle(select);
  endfunction

  // Classes of a port whose writeback slot is reserved for a select in a cycle
  function grt_class_mask_t writeback_blocked(int port, int cycle);
    grt_class_mask_t mask;
    mask = '0;
    for (int c = 0; c < NumClasses; c++) begin
      grt_sched_class_e op_class;
      op_class = grt_sched_class_e'(c);
      if (!class_queues(op_class)[port] || class_variable(op_class) || grt_sched_tb_memory(op_class)) continue;
      mask[c] = slot_taken(op_class, port, grt_sched_tb_result_domain(op_class, '0), cycle);
    end
    return mask;
  endfunction

  // Reservation, broadcast and divider records of a new run
  function void record_instance(grt_sched_tb_instance run);
    grt_sched_class_e op_class;
    int slot;
    int visible;
    int domain;
    op_class = run.uop.inst.op_class;
    if (reserves(run.uop) || (class_variable(op_class) && run.writes)) begin
      if (class_variable(op_class)) begin
        slot = run.wb_cycle;
        visible = run.notice_cycle + 1;
        divides[run.divider].push_back(run);
        if (divides[run.divider].size() > 256) void'(divides[run.divider].pop_front());
      end else begin
        slot = run.select_cycle + run.latency;
        visible = run.select_cycle + 1;
      end
      domain = run.wb_domain;
      if (reserve_tag[domain][run.wb_port][slot % HistoryDepth] != slot ||
          reserve_visible[domain][run.wb_port][slot % HistoryDepth] > visible)
        reserve_visible[domain][run.wb_port][slot % HistoryDepth] = visible;
      reserve_tag[domain][run.wb_port][slot % HistoryDepth] = slot;
    end
    if (grt_sched_tb_vector_load(op_class)) begin
      vector_loads.push_back(run);
      if (vector_loads.size() > 256) void'(vector_loads.pop_front());
    end
    if (run.writes) broadcasts[run.broadcast_cycle].push_back(run);
  endfunction

  // Fixed latencies above one reserve their writeback slot, with or without a destination, and loads never do
  function bit reserves(grt_sched_tb_uop uop);
    grt_sched_class_e op_class;
    op_class = uop.inst.op_class;
    return !class_variable(op_class) && !grt_sched_tb_memory(op_class) && grt_sched_tb_latency(op_class) > 1;
  endfunction

  // A micro-op selected in the cycle of the squash that drops it never shows on the issue output but keeps its
  // writeback reservation, so count the slot of every queue it could have used as reserved.
  function void hidden_select(grt_sched_tb_uop uop, int cycle);
    grt_sched_class_e op_class;
    grt_queue_mask_t queues;
    int slot;
    int domain;
    int wb;
    op_class = uop.inst.op_class;
    if (!reserves(uop)) return;
    if (uop.present_cycle + 2 > cycle) return;
    queues = class_queues(op_class);
    slot = cycle + grt_sched_tb_latency(op_class);
    domain = result_domain(uop);
    for (int q = 0; q < NumQueues; q++)
      if (queues[q]) begin
        wb = int'(result_wb_port(grt_sched_port_e'(q), op_class, grt_sched_domain_e'(domain)));
        if (reserve_tag[domain][wb][slot % HistoryDepth] != slot ||
            reserve_visible[domain][wb][slot % HistoryDepth] > cycle + 1)
          reserve_visible[domain][wb][slot % HistoryDepth] = cycle + 1;
        reserve_tag[domain][wb][slot % HistoryDepth] = slot;
      end
  endfunction

  // At most one result per writeback port per cycle
  function void writeback(grt_sched_tb_instance run, int cycle);
    int index;
    index = cycle % HistoryDepth;
    if (result_tag[run.wb_domain][run.wb_port][index] == cycle)
      grt_sched_tb_log::error($sformatf("two results on writeback port %0d of domain %0d in %0d, one of %s",
                                        run.wb_port, run.wb_domain, cycle, run.uop.describe()));
    result_tag[run.wb_domain][run.wb_port][index] = cycle;
  endfunction

  // Confirmed wakeups: exactly the surviving broadcasts of three cycles before, on their writeback port
  function void check_wakeups(int cycle);
    grt_sched_tb_uop owner;
    grt_sched_tb_instance found;
    for (int d = 0; d < NumDomains; d++)
      for (int w = 0; w < WbPorts; w++) begin
        grt_sched_wakeup_t wakeup;
        wakeup = env.ports.wakeup[d][w];
        if (!wakeup.valid) continue;
        owner = env.dispatch.owner[d][wakeup.tag];
        if (owner == null)
          grt_sched_tb_log::error($sformatf("confirmed wakeup of domain %0d tag %0d on port %0d, which no micro-op writes",
                                            d, wakeup.tag, w));
        if (owner.squash_cycle < cycle)
          grt_sched_tb_log::error($sformatf("confirmed wakeup on port %0d of %s, squashed in %0d", w, owner.describe(),
                                            owner.squash_cycle));
        found = null;
        foreach (owner.instances[i])
          if (owner.instances[i].broadcast_cycle == cycle - DelayStages) found = owner.instances[i];
        if (found == null)
          grt_sched_tb_log::error($sformatf("confirmed wakeup on port %0d of %s without its broadcast in %0d", w,
                                            owner.describe(), cycle - DelayStages));
        if (!found.alive_at(cycle) || found.spec != 0)
          grt_sched_tb_log::error($sformatf("confirmed wakeup on port %0d of %s, whose select of %0d was cancelled", w,
                                            owner.describe(), found.select_cycle));
        if (found.wb_domain != d || found.wb_port != w)
          grt_sched_tb_log::error($sformatf("confirmed wakeup of %s on domain %0d port %0d, expected domain %0d port %0d",
                                            owner.describe(), d, w, found.wb_domain, found.wb_port));
        if (found.wakeup_seen || owner.wakeups != 0)
          grt_sched_tb_log::error($sformatf("second confirmed wakeup of %s", owner.describe()));
        found.wakeup_seen = 1'b1;
        owner.wakeups++;
        wakeups++;
        env.dispatch.ready[d][wakeup.tag] = 1'b1;
      end

    // Every surviving broadcast leaves, unless its micro-op is squashed in this cycle
    if (broadcasts.exists(cycle - DelayStages)) begin
      foreach (broadcasts[cycle - DelayStages][i]) begin
        grt_sched_tb_instance run;
        run = broadcasts[cycle - DelayStages][i];
        if (run.wakeup_seen || !run.alive_at(cycle) || run.uop.squash_cycle < cycle) continue;
        grt_sched_tb_log::error($sformatf("no confirmed wakeup in %0d for %s, broadcast in %0d", cycle,
                                          run.uop.describe(), run.broadcast_cycle));
      end
      broadcasts.delete(cycle - DelayStages);
    end
  endfunction

  // Outputs while in reset and in the first cycle after it
  function void check_idle_outputs(int cycle);
    if (env.ports.dispatch_ready)
      grt_sched_tb_log::error("sched_dispatch_ready is high in reset or in the first cycle after it");
    for (int p = 0; p < NumPorts; p++)
      if (env.ports.issue[p].valid) grt_sched_tb_log::error($sformatf("port %0d issues in reset", p));
    if (env.ports.cancel != 0 || env.ports.confirm != 0)
      grt_sched_tb_log::error("masks are not empty in reset");
    for (int d = 0; d < NumDomains; d++)
      for (int w = 0; w < WbPorts; w++)
        if (env.ports.wakeup[d][w].valid) grt_sched_tb_log::error("confirmed wakeup in reset");
    if (!env.in_reset)
      for (int q = 0; q < NumQueues; q++)
        if (int'(env.ports.free[q]) != QueueEntries)
          grt_sched_tb_log::error($sformatf("queue %0d reports %0d free entries in the first cycle after reset", q,
                                            env.ports.free[q]));
  endfunction
endclass
