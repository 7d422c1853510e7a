// Execution pipes, load pipe, dividers and branch unit

class grt_sched_tb_exec;
  grt_sched_tb_env env;
  grt_sched_tb_knobs knobs;
  grt_sched_tb_random rng;

  // Instances still executing or dropped in this cycle
  grt_sched_tb_instance active[$];

  // Loads by status cycle and port
  grt_sched_tb_instance status_due[int][NumLoadPorts];

  // Mask bits expected from the statuses of the previous cycle, and those of squashed loads
  grt_sched_tb_instance expect_loads[int][$];
  grt_spec_t loose_bits[int];

  // Fills by identifier, and the fill ports taken per cycle
  int fill_cycle[FillIds];
  int fill_owner[FillIds];
  int fills_at[int];

  // Divider records, and the vector loads waiting for their notice with the cycles their notices take
  grt_sched_tb_instance divider[NumDividers];
  grt_sched_tb_instance vector_loads[$];
  bit vector_notice_taken[int];

  // Resolved mispredicted branches waiting to redirect, and the redirect of this cycle
  grt_sched_tb_uop resolved[$];
  grt_sched_tb_uop redirect_now;
  grt_sched_tb_uop flush_now;

  // Statistics
  int issues;
  int issues_port[NumPorts];
  int hits;
  int misses;
  int retries;
  int redirects;
  int flushes;
  int notices;
  int vector_notices;
  int vector_uops;
  int vector_speculative;
  int drops;
  int completions;
  int shared_fills;

  function new(grt_sched_tb_env env, grt_sched_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd23 + 64'd11);
    restart();
  endfunction

  function void restart();
    active.delete();
    status_due.delete();
    expect_loads.delete();
    loose_bits.delete();
    fills_at.delete();
    for (int i = 0; i < FillIds; i++) begin
      fill_cycle[i] = Never;
      fill_owner[i] = -1;
    end
    for (int d = 0; d < NumDividers; d++) divider[d] = null;
    vector_loads.delete();
    vector_notice_taken.delete();
    resolved.delete();
    redirect_now = null;
    flush_now = null;
  endfunction

  // Shadow slot bit of a load selected on a load port in a cycle
  function int own_bit(int port, int select);
    return (port - int'(GRT_PORT_M0)) * ShadowSlots + ((select - env.first_cycle) % ShadowSlots);
  endfunction

  // Pick a load's outcome from its plan or the rates
  function grt_sched_tb_outcome_e outcome(grt_sched_tb_uop uop);
    int tries;
    bit missed;
    tries = 0;
    missed = 1'b0;
    foreach (uop.instances[i]) begin
      if (uop.instances[i].status_sent && uop.instances[i].outcome == GRT_TB_OUTCOME_MISS) missed = 1'b1;
      if (uop.instances[i].status_sent) tries++;
    end
    if (uop.inst.load_plan.size() != 0) return uop.inst.load_plan.pop_front();
    if (missed || tries >= 3) return GRT_TB_OUTCOME_HIT;
    if (rng.chance(knobs.miss_rate)) return GRT_TB_OUTCOME_MISS;
    if (rng.chance(knobs.retry_rate)) return GRT_TB_OUTCOME_RETRY;
    return GRT_TB_OUTCOME_HIT;
  endfunction

  // Choose the fill of a miss whose status comes in cycle status, sharing a pending fill at the share rate.
  // A shared fill must not come before the status, because the load pipe never names an earlier fill.
  function bit plan_fill(grt_sched_tb_instance run, int status);
    int candidates[$];
    int pick;
    int delay;
    int when;
    grt_sched_tb_inst inst;
    inst = run.uop.inst;
    pick = -1;
    for (int i = 0; i < FillIds; i++)
      if (fill_cycle[i] != Never && fill_cycle[i] >= status) candidates.push_back(i);
    if (inst.fill_with >= 0) begin
      foreach (candidates[i]) if (fill_owner[candidates[i]] == inst.fill_with) pick = candidates[i];
    end else if (candidates.size() != 0 && rng.chance(knobs.fill_share_rate)) begin
      pick = candidates[rng.range(0, candidates.size() - 1)];
    end
    if (pick >= 0) begin
      run.fill_id = pick;
      run.fill_cycle = fill_cycle[pick];
      shared_fills++;
      return 1'b1;
    end

    // Open a new fill on a free identifier
    candidates.delete();
    for (int i = 0; i < FillIds; i++) if (fill_cycle[i] == Never) candidates.push_back(i);
    if (candidates.size() == 0) return 1'b0;
    pick = candidates[rng.range(0, candidates.size() - 1)];
    delay = inst.fill_delay >= 0 ? inst.fill_delay : rng.range(knobs.fill_min, knobs.fill_max);
    when = status + delay;
    while (fills_at.exists(when) && fills_at[when] >= FillPorts) when++;
    if (!fills_at.exists(when)) fills_at[when] = 0;
    fills_at[when]++;
    fill_cycle[pick] = when;
    fill_owner[pick] = inst.pos;
    run.fill_id = pick;
    run.fill_cycle = when;
    return 1'b1;
  endfunction

  // Take the micro-op on an issue port, selected in the previous cycle
  function void take_issue(int port, grt_sched_issue_t issue, int cycle);
    grt_sched_tb_uop uop;
    grt_sched_tb_instance run;
    grt_sched_tb_value_t values[NumSources];
    grt_sched_class_e op_class;
    int select;
    int latency;
    select = cycle - 1;
    uop = env.dispatch.lookup(issue.rob, select);
    if (uop == null)
      grt_sched_tb_log::error($sformatf("port %0d issues rob %s, selected in %0d, which no micro-op in the block has",
                                        port, grt_sched_tb_rob(issue.rob), select));
    op_class = uop.inst.op_class;

    // Fields and port
    if (issue.op_class != op_class)
      grt_sched_tb_log::error($sformatf("port %0d issues %s with class %s", port, uop.describe(),
                                        issue.op_class.name()));
    if (issue.dest.valid != uop.dest.valid ||
        (uop.dest.valid && (issue.dest.domain != uop.dest.domain || issue.dest.tag != uop.dest.tag)))
      grt_sched_tb_log::error($sformatf("port %0d issues %s with destination %h, expected %h", port, uop.describe(),
                                        issue.dest, uop.dest));
    for (int k = 0; k < NumSources; k++)
      if (issue.src[k].valid != uop.src[k].valid ||
          (uop.src[k].valid && (issue.src[k].domain != uop.src[k].domain || issue.src[k].tag != uop.src[k].tag)))
        grt_sched_tb_log::error($sformatf("port %0d issues %s with source %0d %h, expected tag %0d", port,
                                          uop.describe(), k, issue.src[k], uop.src[k].tag));
    if (!class_queues(op_class)[port])
      grt_sched_tb_log::error($sformatf("%s issues on port %0d, which does not take class %s", uop.describe(), port,
                                        op_class.name()));
    if (uop.queue >= 0 && uop.queue != port)
      grt_sched_tb_log::error($sformatf("%s issues on port %0d after issuing on port %0d", uop.describe(), port,
                                        uop.queue));

    // Build the run
    run = new();
    run.uop = uop;
    run.port = port;
    run.select_cycle = select;
    run.spec = issue.spec;
    run.writes = uop.dest.valid;
    run.wb_domain = grt_sched_tb_result_domain(op_class, uop.dest);
    run.wb_port = int'(result_wb_port(grt_sched_port_e'(port), op_class, grt_sched_domain_e'(run.wb_domain)));
    latency = grt_sched_tb_latency(op_class);
    if (grt_sched_tb_store(op_class)) begin
      run.writes = 1'b0;
      run.wb_cycle = select + 1;
      run.broadcast_cycle = Never;
    end else if (grt_sched_tb_vector_load(op_class)) begin
      // One notice per cycle, in any order among the loads in flight
      if (vector_loads.size() >= VectorLoadRecords)
        grt_sched_tb_log::error($sformatf("%s is selected in %0d while %0d vector loads hold every record",
                                          uop.describe(), select, vector_loads.size()));
      run.notice_cycle = select + 1 + (uop.inst.divide_latency >= 0 ? uop.inst.divide_latency :
                                       rng.range(knobs.vector_load_min, knobs.vector_load_max));
      while (vector_notice_taken.exists(run.notice_cycle)) run.notice_cycle++;
      vector_notice_taken[run.notice_cycle] = 1'b1;
      run.broadcast_cycle = run.notice_cycle + WbNotice - 1;
      run.wb_cycle = run.notice_cycle + WbNotice;
      vector_loads.push_back(run);
    end else if (class_variable(op_class)) begin
      run.divider = int'(class_divider(op_class));
      if (divider[run.divider] != null)
        grt_sched_tb_log::error($sformatf("%s is selected in %0d while divider %0d still runs %s", uop.describe(),
                                          select, run.divider, divider[run.divider].uop.describe()));
      run.notice_cycle = select + 1 +
          (uop.inst.divide_latency >= 0 ? uop.inst.divide_latency : rng.range(knobs.divide_min, knobs.divide_max));
      run.broadcast_cycle = run.notice_cycle + WbNotice - 1;
      run.wb_cycle = run.notice_cycle + WbNotice;
      divider[run.divider] = run;
    end else begin
      run.latency = latency;
      run.broadcast_cycle = select + latency - 1;
      run.wb_cycle = select + latency;
    end
    if (!run.writes) run.broadcast_cycle = Never;
    run.available = run.writes ? run.wb_cycle : Never;

    // Check the select against the scheduler model and read the sources
    env.model.on_select(uop, run, issue, values);
    run.value = uop.inst.compute(values);

    // Load pipe
    if (op_class == GRT_CLASS_LOAD) begin
      run.own_bit = own_bit(port, select);
      run.spec[run.own_bit] = 1'b1;
      run.outcome = outcome(uop);
      if (run.outcome == GRT_TB_OUTCOME_MISS && !plan_fill(run, select + 4))
        run.outcome = GRT_TB_OUTCOME_RETRY;
      if (run.outcome != GRT_TB_OUTCOME_HIT) run.value.poison = 1'b1;
      status_due[select + 4][port - int'(GRT_PORT_M0)] = run;
    end

    uop.instances.push_back(run);
    if (uop.queue < 0) uop.queue = port;
    if (uop.first_select < 0) uop.first_select = select;
    active.push_back(run);
    env.model.record_instance(run);
    issues++;
    issues_port[port]++;
    if (port >= NumScalarPorts) vector_uops++;
    if (port >= NumScalarPorts && issue.spec != 0) vector_speculative++;
    grt_sched_tb_log::trace($sformatf("issue port %0d select %0d spec %h %s", port, select, run.spec,
                                      uop.describe()));
  endfunction

  // Compare the masks with the statuses of the previous cycle and apply them to every run
  function void apply_masks(int cycle);
    grt_spec_t cancel;
    grt_spec_t confirm;
    grt_spec_t expected_cancel;
    grt_spec_t expected_confirm;
    grt_spec_t loose;
    cancel = env.ports.cancel;
    confirm = env.ports.confirm;
    expected_cancel = '0;
    expected_confirm = '0;
    loose = loose_bits.exists(cycle) ? loose_bits[cycle] : '0;

    // A status in the cycle of a squash that drops its load is ignored
    if (expect_loads.exists(cycle))
      foreach (expect_loads[cycle][i]) begin
        grt_sched_tb_instance load;
        load = expect_loads[cycle][i];
        if (load.uop.squash_cycle < cycle) loose[load.own_bit] = 1'b1;
        else if (load.outcome == GRT_TB_OUTCOME_HIT) expected_confirm[load.own_bit] = 1'b1;
        else expected_cancel[load.own_bit] = 1'b1;
      end
    if (((cancel ^ expected_cancel) & ~loose) != 0 || ((confirm ^ expected_confirm) & ~loose) != 0)
      grt_sched_tb_log::error($sformatf("masks cancel %h confirm %h, expected cancel %h confirm %h from the statuses of cycle %0d",
                                        cancel, confirm, expected_cancel, expected_confirm, cycle - 1));
    if ((cancel & confirm) != 0)
      grt_sched_tb_log::error($sformatf("cancel %h and confirm %h share a bit", cancel, confirm));
    expect_loads.delete(cycle);
    loose_bits.delete(cycle);

    foreach (active[i]) begin
      grt_sched_tb_instance run;
      run = active[i];
      if (run.dropped || run.completed) continue;
      if ((run.spec & cancel) != 0) begin
        drop(run, cycle);
        if (run.own_bit >= 0 && cancel[run.own_bit] && run.status_sent) begin
          if (run.outcome == GRT_TB_OUTCOME_MISS) begin
            run.release_cycle = run.select_cycle + 6;
            if (run.fill_cycle + 1 > run.release_cycle) run.release_cycle = run.fill_cycle + 1;
          end else begin
            run.release_cycle = run.select_cycle + 6;
          end
        end
      end
      run.spec &= ~confirm;
    end
  endfunction

  function void drop(grt_sched_tb_instance run, int cycle);
    run.dropped = 1'b1;
    run.cancelled = 1'b1;
    run.drop_cycle = cycle;
    run.release_cycle = cycle + 1;
    drops++;
    if (run.own_bit >= 0 && run.status_sent && run.select_cycle + 4 == cycle) begin
      if (!loose_bits.exists(cycle + 1)) loose_bits[cycle + 1] = '0;
      loose_bits[cycle + 1][run.own_bit] = 1'b1;
    end
    if (run.divider >= 0 && divider[run.divider] == run) divider[run.divider] = null;
    foreach (vector_loads[i]) if (vector_loads[i] == run) begin
      vector_loads.delete(i);
      break;
    end
    grt_sched_tb_log::trace($sformatf("drop select %0d %s", run.select_cycle, run.uop.describe()));
  endfunction

  // Drop the instances of squashed micro-ops at the end of the cycle
  function void squash(int cycle);
    foreach (active[i])
      if (active[i].uop.squash_cycle == cycle && !active[i].dropped && !active[i].completed) begin
        active[i].dropped = 1'b1;
        active[i].drop_cycle = cycle + 1;
        active[i].release_cycle = Never;
      end
    for (int d = 0; d < NumDividers; d++)
      if (divider[d] != null && divider[d].uop.squash_cycle <= cycle) divider[d] = null;
    for (int i = vector_loads.size() - 1; i >= 0; i--) if (vector_loads[i].uop.squash_cycle <= cycle) vector_loads.delete(i);
    for (int i = resolved.size() - 1; i >= 0; i--) if (resolved[i].squashed) resolved.delete(i);
  endfunction

  // Write back and complete every run whose slot has come and whose vector has cleared
  function void complete(int cycle);
    grt_sched_tb_instance keep[$];
    foreach (active[i]) begin
      grt_sched_tb_instance run;
      grt_sched_tb_uop uop;
      run = active[i];
      uop = run.uop;
      if (run.dropped) continue;
      if (run.wb_cycle == cycle && run.writes) env.model.writeback(run, cycle);
      if (cycle < run.wb_cycle || run.spec != 0) begin
        keep.push_back(run);
        continue;
      end
      run.completed = 1'b1;
      uop.completions++;
      completions++;
      if (uop.completions > 1)
        grt_sched_tb_log::error($sformatf("%s completes a second time (select %0d)", uop.describe(),
                                          run.select_cycle));
      uop.result = run.value;
      uop.complete_cycle = cycle;
      uop.writeback_cycle = run.wb_cycle;
      if (uop.dest.valid) env.dispatch.phys[int'(uop.dest.domain)][uop.dest.tag] = run.value;
      if (uop.inst.op_class == GRT_CLASS_LOAD) hits++;
      if (uop.inst.op_class == GRT_CLASS_BRANCH && uop.mispredict && !uop.squashed) resolved.push_back(uop);
      env.test.on_complete(env, run);
    end
    active = keep;
  endfunction

  // Statuses, fills, notices and the redirect of this cycle
  function void drive(int cycle);
    grt_sched_tb_instance run;
    int fill_port;
    env.ports.status = '0;
    env.ports.fill = '0;
    env.ports.notice = '0;
    env.ports.vector_notice = '0;
    env.ports.redirect = '0;

    // Statuses of the loads selected four cycles ago
    for (int p = 0; p < NumLoadPorts; p++) begin
      if (!status_due.exists(cycle) || status_due[cycle][p] == null) begin
        if (rng.chance(knobs.stray_status_rate)) begin
          env.ports.status[p].valid = 1'b1;
          env.ports.status[p].kind = grt_load_kind_e'(rng.range(0, 2));
          env.ports.status[p].fill_id = grt_fill_id_t'(rng.range(0, FillIds - 1));
        end
        continue;
      end
      run = status_due[cycle][p];
      if (run.cancelled) continue;
      if (run.uop.squash_cycle < cycle && !rng.chance(knobs.squashed_status_rate)) continue;
      env.ports.status[p].valid = 1'b1;
      env.ports.status[p].kind = run.outcome == GRT_TB_OUTCOME_HIT ? GRT_LOAD_HIT :
                                 run.outcome == GRT_TB_OUTCOME_MISS ? GRT_LOAD_MISS : GRT_LOAD_RETRY;
      env.ports.status[p].fill_id = grt_fill_id_t'(run.fill_id < 0 ? 0 : run.fill_id);
      if (run.uop.squash_cycle < cycle) begin
        if (!loose_bits.exists(cycle + 1)) loose_bits[cycle + 1] = '0;
        loose_bits[cycle + 1][run.own_bit] = 1'b1;
        continue;
      end
      run.status_sent = 1'b1;
      expect_loads[cycle + 1].push_back(run);
      if (run.outcome == GRT_TB_OUTCOME_MISS) misses++;
      if (run.outcome == GRT_TB_OUTCOME_RETRY) retries++;
    end
    status_due.delete(cycle);

    // Fills due in this cycle
    fill_port = 0;
    for (int i = 0; i < FillIds; i++)
      if (fill_cycle[i] == cycle) begin
        env.ports.fill[fill_port].valid = 1'b1;
        env.ports.fill[fill_port].fill_id = grt_fill_id_t'(i);
        fill_port++;
        fill_cycle[i] = Never;
        fill_owner[i] = -1;
      end
    fills_at.delete(cycle);

    // Notices of the dividers
    for (int d = 0; d < NumDividers; d++) begin
      run = divider[d];
      if (run == null || run.notice_cycle != cycle) continue;
      env.ports.notice[d].valid = 1'b1;
      env.ports.notice[d].rob = run.uop.rob;
      run.notice_sent = 1'b1;
      divider[d] = null;
      notices++;
    end

    // Notice of the vector load unit
    foreach (vector_loads[i]) begin
      run = vector_loads[i];
      if (run.notice_cycle != cycle) continue;
      env.ports.vector_notice.valid = 1'b1;
      env.ports.vector_notice.rob = run.uop.rob;
      run.notice_sent = 1'b1;
      vector_loads.delete(i);
      vector_notices++;
      break;
    end
    vector_notice_taken.delete(cycle);

    // Redirect on the oldest resolved mispredicted branch
    redirect_now = null;
    foreach (resolved[i])
      if (redirect_now == null || rob_younger(redirect_now.rob, resolved[i].rob)) redirect_now = resolved[i];
    if (redirect_now != null) begin
      foreach (resolved[i]) if (resolved[i] == redirect_now) begin
        resolved.delete(i);
        break;
      end
      redirect_now.redirected = 1'b1;
      env.ports.redirect.valid = 1'b1;
      env.ports.redirect.rob = redirect_now.rob;
      redirects++;
      grt_sched_tb_log::trace($sformatf("redirect on %s", redirect_now.describe()));
    end

    // Exception flush raised by the reorder buffer
    flush_now = null;
    env.ports.flush = '0;
    if (env.dispatch.flush_pending) begin
      flush_now = env.dispatch.flush_uop;
      env.dispatch.flush_pending = 1'b0;
      env.ports.flush.valid = 1'b1;
      env.ports.flush.rob = flush_now.rob;
      flushes++;
      grt_sched_tb_log::trace($sformatf("flush on %s", flush_now.describe()));
    end
  endfunction

  function bit idle();
    return active.size() == 0;
  endfunction
endclass
