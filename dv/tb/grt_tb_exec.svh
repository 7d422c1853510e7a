// Execution units and branch unit

class grt_tb_exec;
  grt_tb_env env;
  grt_tb_knobs knobs;
  grt_tb_random rng;

  // Physical value files
  grt_tb_value_t value[NumDomains][256];
  bit written[NumDomains][256];
  int wake_cycle[NumDomains][256];

  grt_tb_uop waiting[$];
  grt_tb_uop running[$];

  // Events driven in this cycle
  grt_tb_uop wakeups[$];
  grt_tb_uop resolutions[$];
  grt_tb_uop redirect_branch;

  function new(grt_tb_env env, grt_tb_knobs knobs);
    this.env = env;
    this.knobs = knobs;
    rng = new(64'(knobs.seed) * 64'd101 + 64'd5);
  endfunction

  // Load the reset values, every tag ready
  function void restart();
    for (int d = 0; d < NumDomains; d++)
      for (int t = 0; t < 256; t++) begin
        value[d][t] = '0;
        written[d][t] = 1'b1;
        wake_cycle[d][t] = -1;
      end
    for (int r = 1; r < 32; r++) value[0][r - 1] = env.stream.initial_value[0][r];
    for (int d = 1; d < NumDomains; d++)
      for (int r = 0; r < 32; r++) value[d][r] = env.stream.initial_value[d][r];
    waiting.delete();
    running.delete();
    wakeups.delete();
    resolutions.delete();
    redirect_branch = null;
  endfunction

  function void allocate(int domain, grt_tag_t tag);
    written[domain][tag] = 1'b0;
    wake_cycle[domain][tag] = -1;
  endfunction

  // Enter a presented micro-op with the ready bits from rename
  function void dispatch(grt_tb_uop uop, int cycle);
    if (uop.renamed.eliminated) begin
      uop.result = uop.inst.result;
      uop.completed = 1'b1;
      return;
    end
    for (int k = 0; k < NumSources; k++) uop.source_ready[k] = !uop.renamed.src[k].valid || uop.renamed.src[k].ready;
    waiting.push_back(uop);
  endfunction

  // Pick wakeups, resolutions and the redirect
  function void drive(grt_tb_ports ports, int cycle);
    grt_tb_uop uop;
    int limit[NumDomains];
    int count[NumDomains];
    int start[NumDomains];
    int resolve_limit;
    int d;
    wakeups.delete();
    resolutions.delete();
    redirect_branch = null;
    for (d = 0; d < NumDomains; d++) begin
      limit[d] = rng.chance(knobs.wakeup_stall_rate) ? rng.range(0, WakeupWidth - 1) : WakeupWidth;
      count[d] = 0;
      start[d] = rng.range(0, WakeupWidth - 1);
    end
    resolve_limit = rng.chance(knobs.resolve_stall_rate) ? rng.range(0, ResolveWidth - 1) : ResolveWidth;

    foreach (running[i]) begin
      uop = running[i];
      if (uop.done_cycle > cycle) continue;

      // Write back at most six per domain, the rest wait
      if (uop.has_dest() && !uop.written_back) begin
        d = int'(uop.renamed.dest.domain);
        if (count[d] < limit[d]) begin
          ports.wakeup[d][(start[d] + count[d]) % WakeupWidth].valid = 1'b1;
          ports.wakeup[d][(start[d] + count[d]) % WakeupWidth].tag = uop.renamed.dest.tag;
          count[d]++;
          wakeups.push_back(uop);
        end
      end

      // Resolve branches that hold a checkpoint, and pick the oldest mispredict
      if (grt_tb_needs_checkpoint(uop.inst.decode) && !uop.resolved) begin
        if (uop.mispredict) begin
          if (redirect_branch == null || uop.uid < redirect_branch.uid) redirect_branch = uop;
        end else if (uop.renamed.checkpoint_valid && resolutions.size() < resolve_limit) begin
          ports.resolve[(resolutions.size() + cycle) % ResolveWidth].valid = 1'b1;
          ports.resolve[(resolutions.size() + cycle) % ResolveWidth].checkpoint = uop.renamed.checkpoint;
          resolutions.push_back(uop);
        end
      end
    end

    // Send the checkpoint field as garbage when there is none
    if (redirect_branch != null) begin
      ports.redirect.valid = 1'b1;
      ports.redirect.checkpoint_valid = redirect_branch.renamed.checkpoint_valid;
      ports.redirect.checkpoint = redirect_branch.renamed.checkpoint_valid ? redirect_branch.renamed.checkpoint :
                                  grt_checkpoint_t'(rng.next());
    end
  endfunction

  // Write back and snoop in the cycle the wakeups are driven
  function void apply(int cycle);
    int d;
    foreach (wakeups[i]) begin
      d = int'(wakeups[i].renamed.dest.domain);
      grt_tb_log::trace($sformatf("wakeup %s: domain %0d tag %0d", wakeups[i].describe(), d, wakeups[i].renamed.dest.tag));
      value[d][wakeups[i].renamed.dest.tag] = wakeups[i].result;
      written[d][wakeups[i].renamed.dest.tag] = 1'b1;
      wake_cycle[d][wakeups[i].renamed.dest.tag] = cycle;
      wakeups[i].written_back = 1'b1;
    end
    foreach (resolutions[i]) begin
      resolutions[i].resolved = 1'b1;
      env.model.release_checkpoint(resolutions[i].renamed.checkpoint);
    end
  endfunction

  function bit source_ready(grt_tb_uop uop, int k);
    grt_src_out_t source;
    source = uop.renamed.src[k];
    return uop.source_ready[k] || wake_cycle[int'(source.domain)][source.tag] >= uop.present_cycle;
  endfunction

  // Read the sources by tag and check them against program order
  function void issue(grt_tb_uop uop, int cycle);
    grt_tb_value_t values[NumSources];
    grt_src_out_t source;
    int d;
    int latency;
    for (int k = 0; k < NumSources; k++) begin
      values[k] = '0;
      source = uop.renamed.src[k];
      if (!source.valid) continue;
      d = int'(source.domain);
      if (!written[d][source.tag])
        grt_tb_log::error($sformatf("%s: issued, but source %0d tag %0d was never written", uop.describe(), k,
                                    source.tag));
      values[k] = value[d][source.tag];
      if (!uop.wrong_path && values[k] != uop.inst.source_value[k])
        grt_tb_log::error($sformatf("%s: source %0d %s tag %0d read %h, expected %h", uop.describe(), k,
                                    grt_tb_register(uop.inst.decode.src[k].domain, int'(uop.inst.decode.src[k].index)),
                                    source.tag, values[k], uop.inst.source_value[k]));
    end
    uop.result = uop.inst.compute(values);
    if (uop.inst.latency != 0) latency = uop.inst.latency;
    else if (uop.mispredict && !uop.wrong_path && knobs.mispredict_latency_max != 0)
      latency = rng.range(knobs.mispredict_latency_min, knobs.mispredict_latency_max);
    else if (uop.renamed.checkpoint_valid && !uop.mispredict && knobs.branch_latency_max != 0)
      latency = rng.range(knobs.branch_latency_min, knobs.branch_latency_max);
    else latency = rng.range(knobs.latency_min, knobs.latency_max);
    uop.done_cycle = cycle + latency;
  endfunction

  // Issue ready micro-ops and complete finished ones
  function void step(int cycle);
    grt_tb_uop uop;
    bit ready;
    for (int i = 0; i < waiting.size(); i++) begin
      uop = waiting[i];
      ready = 1'b1;
      for (int k = 0; k < NumSources; k++) ready = ready && source_ready(uop, k);
      if (!ready) continue;
      issue(uop, cycle);
      running.push_back(uop);
      waiting.delete(i);
      i--;
    end
    for (int i = 0; i < running.size(); i++) begin
      uop = running[i];
      if (uop.done_cycle > cycle) continue;
      if (uop.has_dest() && !uop.written_back) continue;
      if ((uop.renamed.checkpoint_valid || uop.mispredict) && !uop.resolved) continue;
      uop.completed = 1'b1;
      running.delete(i);
      i--;
    end
  endfunction

  // Drop squashed micro-ops so that nothing more is sent for them
  function void squash();
    for (int i = 0; i < waiting.size(); i++)
      if (waiting[i].squashed) begin
        waiting.delete(i);
        i--;
      end
    for (int i = 0; i < running.size(); i++)
      if (running[i].squashed) begin
        running.delete(i);
        i--;
      end
  endfunction
endclass
