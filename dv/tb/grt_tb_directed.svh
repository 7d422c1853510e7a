// Directed test base

// One group part in S2
class grt_tb_part;
  grt_tb_uop uops[$];
  int entered;
  int departed = -1;
  int ready_stalls;
  int free_stalls;
  grt_tb_part prior;

  // Find the youngest earlier writer
  function grt_tb_uop writer(grt_domain_e domain, grt_reg_t index, int before_slot);
    grt_tb_uop found;
    found = null;
    foreach (uops[i])
      if (uops[i].slot < before_slot && grt_tb_renamed(uops[i].inst.decode.dest) &&
          uops[i].inst.decode.dest.domain == domain && uops[i].inst.decode.dest.index == index)
        found = uops[i];
    return found;
  endfunction
endclass

// Shared stimulus and bookkeeping
class grt_tb_directed extends grt_tb_test;
  grt_tb_env env;
  grt_tb_random rng;

  // Previous cycle state
  int last_cycle = -10;
  int reset_count;
  int redirect_count;
  int flush_count;
  bit redirected;
  bit flushed;
  bit ready_seen;
  int retired_seen;
  int due_now[NumDomains];

  // Free tags as the stall check of the previous cycle saw them, without the pushes at its end.
  int available_seen[NumDomains];

  grt_tb_uop stage2_now[$];
  grt_tb_uop stage3_now[$];
  grt_tb_uop rob_now[$];
  grt_tb_uop stage2_seen[$];
  grt_tb_uop stage3_seen[$];
  grt_tb_uop rob_seen[$];

  // Parts in S2
  grt_tb_part held_part;
  grt_tb_part last_departed;
  grt_tb_part part_of[int];

  // Dropped and presented micro-ops
  grt_tb_uop dropped[$];
  bit presented[int];

  // Departure classes are right behind, split pair, ready stall and free-list stall.
  int payload_checks;
  int group_sources;
  int group_old_tags;
  int departed_sources[4];
  int departed_old_tags[4];

  virtual function void configure(grt_tb_knobs knobs);
    knobs.cycles = 1000;
    knobs.progress_interval = 250;
    knobs.watchdog_cycles = 2000;
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 1};
    knobs.bubble_rate = 0;
    knobs.mispredict_rate = 0;
    knobs.exception_rate = 0;
    knobs.dispatch_ready_rate = 1000;
    knobs.retire_idle_rate = 0;
    knobs.latency_min = 1;
    knobs.latency_max = 4;
    knobs.wakeup_stall_rate = 0;
    knobs.resolve_stall_rate = 0;
    knobs.x0_source_rate = 0;
    knobs.x0_dest_rate = 0;
    knobs.hot_register_rate = 800;
    knobs.clear_mix();
    knobs.weight(GRT_TB_ALU, 1);
  endfunction

  virtual function void setup(grt_tb_env env);
    this.env = env;
    rng = new(64'(env.knobs.seed) * 64'd7919 + 64'd17);
    build(env);
  endfunction

  virtual function void cycle(grt_tb_env env);
    observe();
    stimulate();
  endfunction

  virtual function void finish(grt_tb_env env);
    observe();
    foreach (dropped[i])
      if (presented.exists(dropped[i].uid))
        grt_tb_log::error($sformatf("%s was dropped by a kill or withdrawal, but presented in cycle %0d",
                                    dropped[i].describe(), dropped[i].present_cycle));
    grt_tb_log::info($sformatf("payload checks %0d, in-group sources %0d, in-group old tags %0d, dropped %0d",
                               payload_checks, group_sources, group_old_tags, dropped.size()));
    grt_tb_log::info($sformatf("departed sources %0d/%0d/%0d/%0d, old tags %0d/%0d/%0d/%0d (behind, split, ready, free)",
                               departed_sources[0], departed_sources[1], departed_sources[2], departed_sources[3],
                               departed_old_tags[0], departed_old_tags[1], departed_old_tags[2],
                               departed_old_tags[3]));
    conclude();
  endfunction

  // Per-test hooks
  virtual function void build(grt_tb_env env);
  endfunction

  virtual function void review(int previous);
  endfunction

  virtual function void stimulate();
  endfunction

  virtual function void conclude();
  endfunction

  function void fail(string message);
    grt_tb_log::error(message);
  endfunction

  function void require(string what, int count, int minimum);
    grt_tb_log::info($sformatf("%s: %0d", what, count));
    if (count < minimum) fail($sformatf("%s: %0d, the test needs at least %0d", what, count, minimum));
  endfunction

  // Observe the previous cycle
  function void observe();
    bit fresh;
    fresh = env.cycle != last_cycle + 1 || env.resets != reset_count;
    reset_count = env.resets;
    redirected = env.redirects != redirect_count;
    flushed = env.flushes != flush_count;
    redirect_count = env.redirects;
    flush_count = env.flushes;
    ready_seen = env.dispatch.dispatch_ready;
    retired_seen = env.dispatch.retiring.size();
    stage2_seen = stage2_now;
    stage3_seen = stage3_now;
    rob_seen = rob_now;
    for (int d = 0; d < NumDomains; d++) available_seen[d] = env.model.available(d) - due_now[d];
    if (fresh) begin
      stage2_seen.delete();
      stage3_seen.delete();
      rob_seen.delete();
      held_part = null;
      last_departed = null;
      part_of.delete();
    end else begin
      foreach (stage3_seen[i]) check_presented(stage3_seen[i]);
      track_parts(env.cycle - 1);
      review(env.cycle - 1);
    end
    stage2_now = env.dispatch.stage2;
    stage3_now = env.dispatch.stage3;
    rob_now = env.dispatch.rob;
    due_now = '{default: 0};
    foreach (env.model.pushes[i])
      if (env.model.pushes[i].cycle <= env.cycle) due_now[env.model.pushes[i].domain]++;
    last_cycle = env.cycle;
  endfunction

  // Track parts through S2
  function void track_parts(int previous);
    grt_tb_part part;
    if (redirected || flushed) begin
      if (held_part != null) foreach (held_part.uops[i]) dropped.push_back(held_part.uops[i]);
      held_part = null;
      last_departed = null;
      return;
    end
    if (held_part != null) begin
      if (env.ports.advance) begin
        held_part.departed = previous;
        last_departed = held_part;
        held_part = null;
      end else begin
        if (!ready_seen) held_part.ready_stalls++;
        if (env.ports.stall != '0) held_part.free_stalls++;
      end
    end
    if (env.ports.take != '0) begin
      part = new();
      part.uops = env.dispatch.stage2;
      part.entered = previous + 1;
      part.prior = last_departed;
      foreach (part.uops[i]) part_of[part.uops[i].uid] = part;
      held_part = part;
    end
  endfunction

  // Classify a departed dependency
  function int departure_kind(grt_tb_part part);
    int kind;
    grt_tb_part prior;
    prior = part.prior;
    kind = 0;
    if (part.entered == prior.departed + 1) kind |= 1;
    if (part.uops[0].slot != 0 && prior.uops[prior.uops.size() - 1].uid + 1 == part.uops[0].uid) kind |= 2;
    if (part.ready_stalls >= 2) kind |= 4;
    if (part.free_stalls >= 2) kind |= 8;
    return kind;
  endfunction

  // Check one presented micro-op
  function void check_presented(grt_tb_uop uop);
    grt_decode_uop_t decode;
    grt_rename_uop_t renamed;
    grt_tb_part part;
    grt_tb_uop producer;
    bit crossing;
    int kind;
    decode = uop.inst.decode;
    renamed = uop.renamed;
    presented[uop.uid] = 1'b1;

    // Compare with the captured payload
    if (renamed.valid !== 1'b1) fail($sformatf("%s: presented slot is not valid", uop.describe()));
    if (renamed.dest.valid !== grt_tb_renamed(decode.dest) ||
        (grt_tb_renamed(decode.dest) && (renamed.dest.domain != decode.dest.domain ||
                                         renamed.dest.index != decode.dest.index)))
      fail($sformatf("%s: presented destination (valid %b domain %0d index %0d) does not match the captured payload",
                     uop.describe(), renamed.dest.valid, renamed.dest.domain, renamed.dest.index));
    crossing = 1'b0;
    for (int k = 0; k < NumSources; k++) begin
      if (renamed.src[k].valid !== grt_tb_renamed(decode.src[k]) ||
          (grt_tb_renamed(decode.src[k]) && renamed.src[k].domain != decode.src[k].domain))
        fail($sformatf("%s: presented source %0d (valid %b domain %0d) does not match the captured payload",
                       uop.describe(), k, renamed.src[k].valid, renamed.src[k].domain));
      if (grt_tb_renamed(decode.src[k]) && decode.src[k].domain != decode.dest.domain) crossing = 1'b1;
    end
    crossing = crossing && grt_tb_renamed(decode.dest) && !decode.memory;
    if (renamed.crossing !== crossing)
      fail($sformatf("%s: crossing %b, expected %b", uop.describe(), renamed.crossing, crossing));
    payload_checks++;
    if (!part_of.exists(uop.uid)) return;
    part = part_of[uop.uid];

    // Check source tags
    for (int k = 0; k < NumSources; k++) begin
      if (!grt_tb_renamed(decode.src[k])) continue;
      producer = part.writer(decode.src[k].domain, decode.src[k].index, uop.slot);
      if (producer != null) begin
        // A source of an eliminated move can be ready, which the model checks
        if (renamed.src[k].tag != producer.renamed.dest.tag || (renamed.src[k].ready && !producer.renamed.eliminated))
          fail($sformatf("%s: source %0d has tag %0d ready %b, expected not-ready tag %0d of slot %0d",
                         uop.describe(), k, renamed.src[k].tag, renamed.src[k].ready,
                         producer.renamed.dest.tag, producer.slot));
        group_sources++;
      end else if (part.prior != null) begin
        producer = part.prior.writer(decode.src[k].domain, decode.src[k].index, DecodeWidth);
        if (producer == null) continue;
        if (renamed.src[k].tag != producer.renamed.dest.tag)
          fail($sformatf("%s: source %0d has tag %0d, expected tag %0d of %s in the part that left S2 before",
                         uop.describe(), k, renamed.src[k].tag, producer.renamed.dest.tag, producer.describe()));
        kind = departure_kind(part);
        for (int b = 0; b < 4; b++) if (kind[b]) departed_sources[b]++;
      end
    end

    // Check the old tag
    if (!grt_tb_renamed(decode.dest)) return;
    producer = part.writer(decode.dest.domain, decode.dest.index, uop.slot);
    if (producer != null) begin
      if (renamed.dest.old_tag != producer.renamed.dest.tag)
        fail($sformatf("%s: old tag %0d, expected tag %0d of slot %0d", uop.describe(), renamed.dest.old_tag,
                       producer.renamed.dest.tag, producer.slot));
      group_old_tags++;
    end else if (part.prior != null) begin
      producer = part.prior.writer(decode.dest.domain, decode.dest.index, DecodeWidth);
      if (producer == null) return;
      if (renamed.dest.old_tag != producer.renamed.dest.tag)
        fail($sformatf("%s: old tag %0d, expected tag %0d of %s in the part that left S2 before",
                       uop.describe(), renamed.dest.old_tag, producer.renamed.dest.tag, producer.describe()));
      kind = departure_kind(part);
      for (int b = 0; b < 4; b++) if (kind[b]) departed_old_tags[b]++;
    end
  endfunction

  // Append program entries
  function grt_tb_inst emit(string name);
    grt_tb_inst inst;
    inst = new();
    inst.name = name;
    inst.decode = '0;
    inst.decode.valid = 1'b1;
    inst.copy = 1'b0;
    inst.force_mispredict = 1'b0;
    inst.force_exception = 1'b0;
    inst.latency = 0;
    env.stream.script.push_back(inst);
    return inst;
  endfunction

  function grt_tb_inst int_op(string name, int rd, int rs1 = -1, int rs2 = -1);
    grt_tb_inst inst;
    inst = emit(name);
    if (rd >= 0) inst.set_dest(GRT_DOMAIN_INT, rd);
    if (rs1 >= 0) inst.set_source(0, GRT_DOMAIN_INT, rs1);
    if (rs2 >= 0) inst.set_source(1, GRT_DOMAIN_INT, rs2);
    return inst;
  endfunction

  function grt_tb_inst addi(int rd, int rs);
    return int_op("addi", rd, rs);
  endfunction

  function grt_tb_inst add(int rd, int rs1, int rs2);
    return int_op("add", rd, rs1, rs2);
  endfunction

  function grt_tb_inst load(int rd, int rs);
    grt_tb_inst inst;
    inst = int_op("lw", rd, rs);
    inst.decode.memory = 1'b1;
    return inst;
  endfunction

  function grt_tb_inst store(int rs, int base);
    grt_tb_inst inst;
    inst = int_op("sd", -1, base, rs);
    inst.decode.memory = 1'b1;
    return inst;
  endfunction

  function grt_tb_inst branch(int rs1, int rs2, bit mispredict = 1'b0, int latency = 0);
    grt_tb_inst inst;
    inst = int_op(mispredict ? "beq mispredicted" : "beq", -1, rs1, rs2);
    inst.decode.branch = GRT_BRANCH_COND;
    inst.force_mispredict = mispredict;
    inst.latency = latency;
    return inst;
  endfunction

  function grt_tb_inst jal(int rd);
    grt_tb_inst inst;
    inst = int_op("jal", rd);
    inst.decode.branch = GRT_BRANCH_JAL;
    return inst;
  endfunction

  function grt_tb_inst jalr(int rd, int rs);
    grt_tb_inst inst;
    inst = int_op("jalr", rd, rs);
    inst.decode.branch = GRT_BRANCH_JALR;
    return inst;
  endfunction

  function grt_tb_inst fma(int fd, int fs1, int fs2, int fs3);
    grt_tb_inst inst;
    inst = emit("fmadd.d");
    inst.set_dest(GRT_DOMAIN_FP, fd);
    inst.set_source(0, GRT_DOMAIN_FP, fs1);
    inst.set_source(1, GRT_DOMAIN_FP, fs2);
    inst.set_source(2, GRT_DOMAIN_FP, fs3);
    return inst;
  endfunction

  function grt_tb_inst fadd(int fd, int fs1, int fs2);
    grt_tb_inst inst;
    inst = emit("fadd.d");
    inst.set_dest(GRT_DOMAIN_FP, fd);
    inst.set_source(0, GRT_DOMAIN_FP, fs1);
    inst.set_source(1, GRT_DOMAIN_FP, fs2);
    return inst;
  endfunction

  function grt_tb_inst fmv_d_x(int fd, int rs);
    grt_tb_inst inst;
    inst = emit("fmv.d.x");
    inst.set_dest(GRT_DOMAIN_FP, fd);
    inst.set_source(0, GRT_DOMAIN_INT, rs);
    return inst;
  endfunction

  function grt_tb_inst fmv_x_d(int rd, int fs);
    grt_tb_inst inst;
    inst = emit("fmv.x.d");
    inst.set_dest(GRT_DOMAIN_INT, rd);
    inst.set_source(0, GRT_DOMAIN_FP, fs);
    return inst;
  endfunction

  function grt_tb_inst fld(int fd, int rs);
    grt_tb_inst inst;
    inst = emit("fld");
    inst.decode.memory = 1'b1;
    inst.set_dest(GRT_DOMAIN_FP, fd);
    inst.set_source(0, GRT_DOMAIN_INT, rs);
    return inst;
  endfunction

  // Force ready and retirements
  function void force_ready(bit ready);
    env.dispatch.ready_pattern.delete();
    env.dispatch.ready_pattern.push_back(ready);
  endfunction

  function void force_retire(int count);
    env.dispatch.retire_pattern.delete();
    env.dispatch.retire_pattern.push_back(count);
  endfunction

  // Gate new decode groups
  function void stop_decode();
    if (env.decoder.resume_cycle <= env.cycle) env.decoder.resume_cycle = env.cycle + 1;
  endfunction

  function void allow_decode();
    if (env.decoder.resume_cycle > env.cycle) env.decoder.resume_cycle = env.cycle;
  endfunction

  // Find a running micro-op
  function grt_tb_uop running(grt_tb_inst inst);
    foreach (env.exec.running[i])
      if (env.exec.running[i].inst == inst && !env.exec.running[i].squashed) return env.exec.running[i];
    return null;
  endfunction

  // Finish a held branch now, so a mispredicted one redirects in this cycle.
  function bit release_branch(grt_tb_uop uop);
    if (uop == null || uop.resolved || uop.squashed) return 1'b0;
    uop.done_cycle = env.cycle;
    return 1'b1;
  endfunction

  // Delay pending redirects
  function void delay_redirects();
    foreach (env.exec.running[i])
      if (env.exec.running[i].mispredict && env.exec.running[i].done_cycle <= env.cycle)
        env.exec.running[i].done_cycle = env.cycle + 1;
  endfunction

  function int int_free_full();
    return PhysRegs[0] - 31;
  endfunction

  function int fp_free_full();
    return PhysRegs[1] - 32;
  endfunction

  function int held_checkpoints();
    return $countones(env.model.held);
  endfunction

  // Emit moves in their decoded forms
  function grt_tb_inst mv(int rd, int rs);
    grt_tb_inst inst;
    inst = int_op(rd == 0 ? "addi x0" : rd == rs ? "mv self" : "mv", rd, rs);
    inst.decode.move = 1'b1;
    inst.copy = 1'b1;
    return inst;
  endfunction

  function grt_tb_inst li(int rd);
    grt_tb_inst inst;
    inst = int_op("li", rd, 0);
    inst.decode.move = 1'b1;
    inst.copy = 1'b1;
    return inst;
  endfunction

  function grt_tb_inst fmv(int fd, int fs);
    grt_tb_inst inst;
    inst = fadd(fd, fs, fs);
    inst.name = fd == fs ? "fmv.d self" : "fmv.d";
    inst.decode.move = 1'b1;
    inst.copy = 1'b1;
    return inst;
  endfunction

  // Copy within a domain, integer or floating point
  function grt_tb_inst copy(bit fp, int rd, int rs);
    return fp ? fmv(rd, rs) : mv(rd, rs);
  endfunction

  function grt_tb_inst write(bit fp, int rd, int rs);
    return fp ? fadd(rd, rs, rs) : addi(rd, rs);
  endfunction

  // Move the last emitted entry to the wrong path
  function grt_tb_inst wrong(grt_tb_inst inst);
    void'(env.stream.script.pop_back());
    env.stream.wrong_script.push_back(inst);
    return inst;
  endfunction

  // Pad with independent work until the next entry falls in a slot
  function void pad_to(int slot);
    while (env.stream.script.size() % DecodeWidth != slot) void'(addi(28 + env.stream.script.size() % 4, 28 + env.stream.script.size() % 4));
  endfunction

  function grt_tb_inst holder();
    return branch(0, 0, 1'b0, 100000);
  endfunction

  // Find a presented micro-op that is still in the reorder buffer
  function grt_tb_uop find(grt_tb_inst inst);
    foreach (env.dispatch.rob[i]) if (env.dispatch.rob[i].inst == inst) return env.dispatch.rob[i];
    return null;
  endfunction

  function grt_tb_uop seen(grt_tb_inst inst);
    foreach (stage3_seen[i]) if (stage3_seen[i].inst == inst) return stage3_seen[i];
    return null;
  endfunction

  // Release held branches once they run, and drop them when done
  function void release_held(ref grt_tb_inst insts[$]);
    grt_tb_uop uop;
    for (int i = 0; i < insts.size(); i++) begin
      uop = find(insts[i]);
      grt_tb_log::trace($sformatf("release %s", uop == null ? "a branch not in the reorder buffer" : uop.describe()));
      if (uop == null || uop.resolved || uop.completed || release_branch(running(insts[i]))) begin
        insts.delete(i);
        i--;
      end
    end
  endfunction

  // Count entries presented after a micro-op
  function int younger_than(grt_tb_uop uop);
    int count;
    count = 0;
    foreach (env.dispatch.rob[i]) count += int'(env.dispatch.rob[i].uid > uop.uid);
    return count;
  endfunction
endclass
