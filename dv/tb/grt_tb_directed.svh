// Directed tests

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
  int due_now[2];

  // Free tags as the stall check of the previous cycle saw them, without the pushes at its end.
  int available_seen[2];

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
    for (int d = 0; d < 2; d++) available_seen[d] = env.model.available(d) - due_now[d];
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
    due_now = '{0, 0};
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

// Six chained writes of x5 in one group, then readers in the next group
class grt_tb_dir_chain6 extends grt_tb_directed;
  int rounds = 30;
  grt_tag_t chain_tag[int];
  int chain_present[int];
  int chains;
  int whole_takes;
  int readers[3];
  int behind[3];
  int ready_low_until = -1;
  int delayed_round = -1;
  int stalled_round = -1;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 500;
    knobs.progress_interval = 100;
    knobs.latency_max = 1;
  endfunction

  // Round r holds the chain at 12r to 12r+5 and readers of x5 at 12r+6 to 12r+8.
  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < DecodeWidth; i++) void'(addi(5, 5));
      void'(addi(6, 5));
      void'(add(7, 6, 5));
      void'(load(8, 5));
      void'(addi(9, 9));
      void'(store(9, 6));
      void'(addi(10, 10));
    end
    for (int i = 0; i < 120; i++) void'(addi(11 + i % 6, 11 + (i + 1) % 6));
  endfunction

  function int round_of(grt_tb_uop uop);
    return uop.inst.pos < rounds * 12 ? uop.inst.pos / 12 : -1;
  endfunction

  // Vary reader timing
  virtual function void stimulate();
    int round;
    if (env.dispatch.stage2.size() != 0) begin
      round = round_of(env.dispatch.stage2[0]);
      if (round >= 0 && env.dispatch.stage2[0].inst.pos % 12 == 0) begin
        if (round % 3 == 1 && delayed_round != round && env.decoder.group.size() == 0) begin
          env.decoder.resume_cycle = env.cycle + 2;
          delayed_round = round;
        end
        if (round % 3 == 2 && stalled_round != round) begin
          ready_low_until = env.cycle + 2;
          stalled_round = round;
        end
      end
    end
    if (env.cycle <= ready_low_until) force_ready(1'b0);
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int round;
    int slot;
    int pos;
    grt_tag_t expected;

    // Check whole chain takes
    if (env.ports.take != '0 && env.dispatch.stage2.size() != 0) begin
      uop = env.dispatch.stage2[0];
      if (round_of(uop) >= 0 && uop.inst.pos % 12 == 0) begin
        if (env.dispatch.stage2.size() != DecodeWidth || !env.ports.decode_ready)
          fail($sformatf("chain group of round %0d taken as %b", round_of(uop), env.ports.take));
        whole_takes++;
      end
    end

    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      round = round_of(uop);
      if (round < 0) continue;
      pos = uop.inst.pos;
      slot = pos % 12;
      if (slot < DecodeWidth) begin
        // Check the chain
        if (uop.renamed.src[0].tag != uop.renamed.dest.old_tag)
          fail($sformatf("%s: source tag %0d differs from old tag %0d", uop.describe(), uop.renamed.src[0].tag,
                         uop.renamed.dest.old_tag));
        if (slot != 0 || round != 0) begin
          expected = chain_tag[slot != 0 ? pos - 1 : pos - 7];
          if (uop.renamed.src[0].tag != expected)
            fail($sformatf("%s: x5 source tag %0d, expected %0d", uop.describe(), uop.renamed.src[0].tag, expected));
        end
        if (slot != 0 && uop.renamed.src[0].ready)
          fail($sformatf("%s: source written by slot %0d of its own group is reported ready", uop.describe(), slot - 1));
        if (uop.renamed.dest.tag == uop.renamed.dest.old_tag)
          fail($sformatf("%s: new tag equals old tag %0d", uop.describe(), uop.renamed.dest.tag));
        chain_tag[pos] = uop.renamed.dest.tag;
        if (slot == DecodeWidth - 1) begin
          chain_present[round] = previous;
          chains++;
        end
      end else if (slot <= 8) begin
        // Check the readers
        if (!chain_tag.exists(round * 12 + 5)) fail($sformatf("%s: presented before its chain", uop.describe()));
        expected = chain_tag[round * 12 + 5];
        if (uop.renamed.src[slot == 7 ? 1 : 0].tag != expected)
          fail($sformatf("%s: x5 source tag %0d, expected %0d of the last chain slot", uop.describe(),
                         uop.renamed.src[slot == 7 ? 1 : 0].tag, expected));
        readers[round % 3]++;
        if (previous == chain_present[round] + 1) behind[round % 3]++;
      end
    end
  endfunction

  virtual function void conclude();
    require("chain groups checked", chains, rounds);
    require("chain groups taken whole", whole_takes, rounds);
    require("readers in back-to-back rounds", readers[0], rounds);
    require("readers in rounds with a decode gap", readers[1], rounds);
    require("readers in rounds with the chain held in S2", readers[2], rounds);
    require("readers presented right behind their chain", behind[0] + behind[2], rounds);
    require("readers presented later than right behind", readers[1] - behind[1], rounds);
    require("departed sources right behind", departed_sources[0], rounds / 3);
  endfunction
endclass

// Cross-domain moves whose sources are written earlier in the same group
class grt_tb_dir_cross_move extends grt_tb_directed;
  int rounds = 20;
  int to_fp;
  int to_int;
  int memory_ops;
  int across_split;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 400;
    knobs.progress_interval = 100;
    knobs.dispatch_ready_rate = 750;
    knobs.bubble_rate = 150;
  endfunction

  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      // Chain through both domains
      void'(addi(5, 6));
      void'(fmv_d_x(3, 5));
      void'(fadd(4, 3, 3));
      void'(fmv_x_d(7, 4));
      void'(fld(8, 7));
      void'(addi(8, 7));

      // Reuse index 3 in both domains
      void'(addi(3, 9));
      void'(fmv_d_x(3, 3));
      void'(fmv_x_d(3, 3));
      void'(fadd(3, 3, 3));
      void'(fmv_d_x(5, 3));
      void'(fmv_x_d(10, 5));

      // Split before slot 4, so the last move reads the first part
      void'(fma(1, 1, 2, 4));
      void'(fma(2, 4, 6, 7));
      void'(fma(9, 9, 2, 1));
      void'(fmv_x_d(11, 2));
      void'(fma(12, 12, 1, 9));
      void'(fmv_d_x(13, 11));
    end
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    grt_tb_part part;
    grt_tb_uop producer;
    grt_decode_uop_t decode;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      decode = uop.inst.decode;
      if (!part_of.exists(uop.uid) || uop.inst.pos >= rounds * 18) continue;
      part = part_of[uop.uid];
      if (decode.memory) begin
        if (uop.renamed.crossing) fail($sformatf("%s: memory op flagged crossing", uop.describe()));
        memory_ops++;
      end
      if (uop.inst.name != "fmv.d.x" && uop.inst.name != "fmv.x.d") continue;

      // Check crossing and source
      if (!uop.renamed.crossing) fail($sformatf("%s: crossing is low", uop.describe()));
      if (uop.renamed.src[0].domain != decode.src[0].domain || uop.renamed.dest.domain == uop.renamed.src[0].domain)
        fail($sformatf("%s: source domain %0d, destination domain %0d", uop.describe(), uop.renamed.src[0].domain,
                       uop.renamed.dest.domain));
      producer = part.writer(decode.src[0].domain, decode.src[0].index, uop.slot);
      if (producer != null) begin
        if (uop.renamed.src[0].tag != producer.renamed.dest.tag)
          fail($sformatf("%s: source tag %0d, expected %0d from slot %0d", uop.describe(), uop.renamed.src[0].tag,
                         producer.renamed.dest.tag, producer.slot));
        if (decode.dest.domain == GRT_DOMAIN_FP) to_fp++;
        else to_int++;
      end else if (part.prior != null && uop.slot == 5) begin
        producer = part.prior.writer(decode.src[0].domain, decode.src[0].index, DecodeWidth);
        if (producer != null && producer.slot == 3) across_split++;
      end
    end
  endfunction

  virtual function void conclude();
    require("fmv.d.x reading an earlier slot", to_fp, 3 * rounds);
    require("fmv.x.d reading an earlier slot", to_int, 3 * rounds);
    require("memory ops with a source in another domain", memory_ops, rounds);
    require("fmv.d.x reading the first part of its split group", across_split, rounds);
  endfunction
endclass

// Back-to-back writers of x5, also across the parts of a split group, then no tag may leak
class grt_tb_dir_back_to_back extends grt_tb_directed;
  int rounds = 24;
  int script_end;
  int phase;
  int phase_cycle;
  int head_start;
  int dry_stalls;
  int ready_low_until = -1;
  int held_round = -1;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 200;
  endfunction

  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      // A writes x5 in slot 3
      void'(addi(9, 9));
      void'(add(10, 9, 11));
      void'(load(12, 10));
      void'(addi(5, 5));
      void'(addi(13, 12));
      void'(addi(14, 14));

      // B reads and writes x5 in slot 0, and again in slot 2
      void'(addi(5, 5));
      void'(add(15, 5, 13));
      void'(addi(5, 15));
      void'(addi(16, 5));
      void'(addi(9, 5));
      void'(addi(11, 16));

      // Split group, the second part rewrites f5 and x5 of the first part
      void'(fma(1, 1, 2, 3));
      void'(fma(2, 4, 5, 6));
      void'(fma(5, 5, 7, 8));
      void'(fmv_x_d(5, 2));
      void'(fma(5, 5, 2, 9));
      void'(addi(5, 5));
    end
    script_end = rounds * 18;
  endfunction

  virtual function void stimulate();
    int round;
    int pos;
    case (phase)
      // Hold A or B in S2 in some rounds
      0: begin
        if (env.dispatch.stage2.size() != 0) begin
          pos = env.dispatch.stage2[0].inst.pos;
          round = pos / 18;
          if (pos < script_end && held_round != round &&
              ((pos % 18 == 0 && round % 3 == 1) || (pos % 18 == 6 && round % 3 == 2))) begin
            ready_low_until = env.cycle + 3;
            held_round = round;
          end
        end
        if (env.cycle <= ready_low_until) force_ready(1'b0);
        if (env.decoder.next_pos >= script_end) begin
          phase = 1;
          grt_tb_log::info("script done, draining");
        end
      end

      // Drain everything
      1: begin
        stop_decode();
        if (env.decoder.group.size() == 0 && !env.dispatch.busy() && env.model.pushes.size() == 0) begin
          if (env.model.available(0) != int_free_full() || env.model.available(1) != fp_free_full())
            fail($sformatf("free lists hold %0d/%0d tags after draining, expected %0d/%0d",
                           env.model.available(0), env.model.available(1), int_free_full(), fp_free_full()));
          start_dry(2, GRT_TB_FP_ARITH);
        end
      end

      // Run one domain dry with retirement held
      2, 4: begin
        force_retire(0);
        if (phase_cycle >= 3) begin
          env.knobs.clear_mix();
          env.knobs.weight(GRT_TB_ALU, 1);
          phase++;
          grt_tb_log::info("free list ran dry, draining");
        end
      end

      3, 5: begin
        stop_decode();
        if (env.decoder.group.size() == 0 && !env.dispatch.busy() && env.model.pushes.size() == 0) begin
          if (phase == 3) start_dry(4, GRT_TB_ALU);
          else phase = 6;
        end
      end

      default: stop_decode();
    endcase
  endfunction

  function void start_dry(int next, grt_tb_kind_e kind);
    int d;
    d = kind == GRT_TB_ALU ? 0 : 1;
    env.knobs.clear_mix();
    env.knobs.weight(kind, 1);
    env.decoder.resume_cycle = env.cycle;
    head_start = env.model.head[d];
    phase = next;
    phase_cycle = 0;
    grt_tb_log::info($sformatf("running the %s free list dry", d == 0 ? "integer" : "floating-point"));
  endfunction

  // Count pops before the stall
  virtual function void review(int previous);
    int d;
    if (phase != 2 && phase != 4) return;
    d = phase == 2 ? 1 : 0;
    if (env.ports.stall[d] !== 1'b1) return;
    if (phase_cycle == 0) begin
      grt_tb_log::info($sformatf("domain %0d stalled after %0d pops with %0d free", d, env.model.head[d] - head_start,
                                 available_seen[d]));
      if (env.model.head[d] - head_start + available_seen[d] != (d == 0 ? int_free_full() : fp_free_full()))
        fail($sformatf("domain %0d stalled after %0d pops with %0d free, the list did not start full", d,
                       env.model.head[d] - head_start, available_seen[d]));
      if (available_seen[d] >= DecodeWidth) fail($sformatf("domain %0d stalled with %0d free", d, available_seen[d]));
      dry_stalls++;
    end
    phase_cycle++;
  endfunction

  virtual function void conclude();
    require("old tags from the group right behind", departed_old_tags[0], rounds);
    require("old tags across a split group", departed_old_tags[1], 2 * rounds);
    require("sources across a split group", departed_sources[1], 3 * rounds);
    require("in-group old tags", group_old_tags, rounds);
    require("free lists run dry after draining", dry_stalls, 2);
    if (phase != 6) fail($sformatf("ended in phase %0d", phase));
  endfunction
endclass

// A consumer stalls in S2 after its producer left, on dispatch ready and on a dry free list
class grt_tb_dir_stall_departed extends grt_tb_directed;
  int rounds = 16;
  int script_end;
  int ready_low_until = -1;
  int phase;
  int episode;
  int stall_cycles;
  int trickle_cycles;
  grt_tb_part stalled;
  int woken_in_s2;
  int not_woken;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 250;
  endfunction

  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    int latency[4] = '{1, 2, 5, 40};
    for (int r = 0; r < rounds; r++) begin
      // A writes x5 with a latency that varies by round
      void'(addi(1, 1));
      void'(addi(2, 1));
      void'(addi(3, 3));
      void'(addi(4, 2));
      inst = addi(5, 4);
      inst.latency = latency[r % 4];
      void'(addi(7, 7));

      // B reads x5 and x2 from A
      void'(add(6, 5, 2));
      void'(addi(8, 5));
      void'(addi(9, 6));
      void'(addi(10, 1));
      void'(addi(11, 11));
      void'(addi(12, 12));

      // Separate rounds
      for (int i = 0; i < DecodeWidth; i++) void'(addi(20 + i, 20 + i));
    end
    script_end = rounds * 18;

    // Add the dry-phase stream
    for (int i = 0; i < 600; i++) begin
      void'(addi(5, 5));
      void'(addi(20, 5));
      void'(addi(21, 20));
      void'(addi(22, 21));
      void'(addi(5, 22));
      void'(addi(23, 5));
    end
  endfunction

  virtual function void stimulate();
    grt_tb_uop first;
    case (phase)
      // Hold B behind A
      0: begin
        if (held_part != null && held_part.entered == env.cycle && held_part.prior != null &&
            held_part.prior.departed == env.cycle - 1) begin
          first = held_part.uops[0];
          if (first.inst.pos < script_end && first.inst.pos % 18 == 6) ready_low_until = env.cycle + 4;
        end
        if (env.cycle <= ready_low_until) force_ready(1'b0);
        if (env.decoder.next_pos >= script_end) begin
          phase = 1;
          grt_tb_log::info("running the integer free list dry");
        end
      end

      // Run the list dry
      1: begin
        force_retire(0);
        if (held_part != null && held_part.free_stalls >= 5) begin
          phase = 2;
          stalled = held_part;
          trickle_cycles = 0;
        end
      end

      // Return tags one at a time
      2: begin
        force_retire(1);
        trickle_cycles++;
        if (stalled.departed >= 0) begin
          phase = 3;
          stall_cycles = 0;
          episode++;
          grt_tb_log::info($sformatf("stalled group left S2 after %0d cycles", trickle_cycles));
        end else if (trickle_cycles > 100) begin
          fail("stalled group did not leave S2 while tags returned");
        end
      end

      // Retire freely
      default: begin
        stall_cycles++;
        if (stall_cycles > 40 && episode < 4) phase = 1;
      end
    endcase
  endfunction

  // Check ready bits after the stall
  virtual function void review(int previous);
    grt_tb_uop uop;
    grt_tb_part part;
    grt_tb_uop producer;
    int woken;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (!part_of.exists(uop.uid)) continue;
      part = part_of[uop.uid];
      if (part.prior == null || part.ready_stalls < 2) continue;
      for (int k = 0; k < NumSources; k++) begin
        if (!grt_tb_renamed(uop.inst.decode.src[k]) ||
            part.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, uop.slot) != null)
          continue;
        producer = part.prior.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, DecodeWidth);
        if (producer == null) continue;
        woken = env.exec.wake_cycle[int'(uop.inst.decode.src[k].domain)][producer.renamed.dest.tag];
        if (woken >= part.entered && woken < previous) begin
          if (!uop.renamed.src[k].ready)
            fail($sformatf("%s: source %0d was woken in cycle %0d while it waited in S2, but is not ready",
                           uop.describe(), k, woken));
          woken_in_s2++;
        end else if (woken < 0 || woken >= previous) begin
          not_woken++;
        end
      end
    end
  endfunction

  virtual function void conclude();
    require("departed sources woken while their consumer waited in S2", woken_in_s2, rounds / 2);
    require("departed sources not yet woken at presentation", not_woken, rounds / 8);
    require("sources from the departed group read after a dispatch-ready stall", departed_sources[2], rounds);
    require("sources from the departed group read after a free-list stall", departed_sources[3], 4);
    require("dry free-list episodes", episode, 4);
  endfunction
endclass

// An FP-only stream runs the FP free list dry while the integer list stays full
class grt_tb_dir_fp_dry extends grt_tb_directed;
  int episodes = 5;
  int phase;
  int episode;
  int phase_cycles;
  int fp_stalls;
  int resumes;
  grt_tb_part stalled;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.latency_max = 6;
    knobs.hot_register_rate = 500;
    knobs.clear_mix();
    knobs.weight(GRT_TB_FP_ARITH, 2);
    knobs.weight(GRT_TB_FMA, 1);
    knobs.min_fp_stalls = 50;
  endfunction

  virtual function void stimulate();
    case (phase)
      // Run the FP list dry
      0: begin
        force_retire(0);
        if (held_part != null && held_part.free_stalls >= 10) begin
          stalled = held_part;
          phase = 1;
          phase_cycles = 0;
          grt_tb_log::info($sformatf("floating-point list dry in episode %0d, returning tags", episode));
        end
      end

      // Return tags one at a time
      1: begin
        force_retire(1);
        phase_cycles++;
        if (stalled.departed >= 0) begin
          resumes++;
          episode++;
          phase = 2;
          phase_cycles = 0;
          grt_tb_log::info($sformatf("renaming resumed after %0d cycles", stalled.departed - stalled.entered));
        end else if (phase_cycles > 60) begin
          fail("stalled FP group did not leave S2 while tags returned");
        end
      end

      // Retire freely
      2: begin
        phase_cycles++;
        if (phase_cycles > 60 && episode < episodes) phase = 0;
      end
    endcase
  endfunction

  virtual function void review(int previous);
    if (env.ports.stall[0] !== 1'b0)
      fail($sformatf("integer stall status is high in an FP-only stream (%0d integer tags free)",
                     env.model.available(0)));
    if (env.model.available(0) != int_free_full())
      fail($sformatf("integer list holds %0d tags in an FP-only stream", env.model.available(0)));
    if (env.ports.stall[1] === 1'b1) fp_stalls++;
  endfunction

  virtual function void conclude();
    require("cycles with the FP stall status high", fp_stalls, 10 * episodes);
    require("FP stalls released by returned tags", resumes, episodes);
  endfunction
endclass

// The integer list runs empty, then tags return one at a time with pops right behind them
class grt_tb_dir_int_dry extends grt_tb_directed;
  int episodes = 3;
  int phase;
  int episode;
  int phase_cycles;
  bit emptied;
  int behind_pops;
  int empty_pushes;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1800;
    knobs.progress_interval = 300;
    knobs.latency_max = 3;
    knobs.int_source_weight = '{0, 1, 1};
  endfunction

  virtual function void stimulate();
    case (phase)
      // Fill without retirement
      0: begin
        force_retire(0);
        if (held_part != null && held_part.free_stalls >= 2) begin
          env.knobs.group_size_weight = '{1, 0, 0, 0, 0, 0};
          phase = 1;
          phase_cycles = 0;
          grt_tb_log::info($sformatf("integer list empty in episode %0d, returning one tag per cycle", episode));
        end
      end

      // Trickle single-slot groups
      1: begin
        force_retire(1);
        phase_cycles++;
        if (phase_cycles >= 150) begin
          env.knobs.group_size_weight = '{0, 0, 0, 0, 0, 1};
          phase = 2;
          phase_cycles = 0;
          episode++;
        end
      end

      2: begin
        phase_cycles++;
        if (phase_cycles > 40 && episode < episodes) phase = 0;
      end
    endcase
  endfunction

  // Count pops behind pushes
  virtual function void review(int previous);
    int need;
    need = 0;
    foreach (stage2_seen[i])
      if (grt_tb_renamed(stage2_seen[i].inst.decode.dest) && stage2_seen[i].inst.decode.dest.domain == GRT_DOMAIN_INT)
        need++;
    if (env.ports.advance && need != 0 && emptied && available_seen[0] >= 1) begin
      behind_pops++;
      if (available_seen[0] == 1) empty_pushes++;
    end
    emptied = (env.ports.advance ? available_seen[0] - need : available_seen[0]) == 0;
  endfunction

  virtual function void conclude();
    require("pops right behind a push into an empty list", behind_pops, 100 * episodes);
    require("pops of the only tag in the list", empty_pushes, 50 * episodes);
    require("integer pops", env.model.head[0], 2 * PhysRegs[0]);
  endfunction
endclass

// A redirect with a checkpoint in the cycle of eight retirements and an offered group
class grt_tb_dir_redirect_retire extends grt_tb_directed;
  int rounds = 8;
  grt_tb_inst branches[$];
  int round;
  int phase;
  int phase_cycles;
  int fired_cycle = -1;
  int same_cycle;
  int dry_stalls;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1400;
    knobs.progress_interval = 200;
    knobs.latency_max = 3;
    knobs.hot_register_rate = 1000;
    knobs.min_redirects = rounds;
    knobs.min_flushes = 1;
  endfunction

  // Build rounds of 18
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < 17; i++) void'(add(1 + i % 6, 1 + (i + 1) % 6, 1 + (i + 3) % 6));
      branches.push_back(branch(1, 2, 1'b1, 100000));
    end

    // Add a flush and a dry run
    for (int i = 0; i < 12; i++) void'(addi(1 + i % 6, 1 + (i + 2) % 6));
    inst = addi(7, 1);
    inst.force_exception = 1'b1;
    for (int i = 0; i < 600; i++) void'(add(1 + i % 8, 1 + (i + 1) % 8, 1 + (i + 5) % 8));
  endfunction

  function bit head_ready(grt_tb_uop branch_uop);
    if (env.dispatch.rob.size() < RetireWidth) return 1'b0;
    for (int i = 0; i < RetireWidth; i++)
      if (!env.dispatch.rob[i].completed || env.dispatch.rob[i].uid >= branch_uop.uid) return 1'b0;
    return 1'b1;
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    case (phase)
      // Arm the round
      0: begin
        force_retire(0);
        env.knobs.clear_mix();
        env.knobs.weight(round % 2 == 0 ? GRT_TB_ALU : GRT_TB_FMA, 1);
        uop = running(branches[round]);
        if (uop != null && !uop.renamed.checkpoint_valid)
          fail($sformatf("%s got no checkpoint", uop.describe()));
        if (uop != null && head_ready(uop) && env.dispatch.stage2.size() != 0 &&
            (env.decoder.group.size() != 0 || env.cycle >= env.decoder.resume_cycle)) begin
          force_retire(RetireWidth);
          void'(release_branch(uop));
          fired_cycle = env.cycle;
          phase = 1;
        end
      end

      1: begin
        force_retire(0);
        if (fired_cycle < 0) begin
          round++;
          phase = round == rounds ? 2 : 0;
        end
      end

      // Wait for the flush
      2: begin
        env.knobs.clear_mix();
        env.knobs.weight(GRT_TB_ALU, 1);
        if (env.flushes != 0) phase_cycles++;
        if (phase_cycles > 10) begin
          phase = 3;
          phase_cycles = 0;
          grt_tb_log::info("running the integer list dry");
        end
      end

      3: begin
        force_retire(0);
        if (phase_cycles >= 3) phase = 4;
      end

      default: ;
    endcase
  endfunction

  virtual function void review(int previous);
    if (previous == fired_cycle) begin
      if (!redirected || retired_seen != RetireWidth || !env.decoder.offered)
        fail($sformatf("round %0d: redirect %b with %0d retirements and offered group %b", round, redirected,
                       retired_seen, env.decoder.offered));
      if (env.ports.take != '0 || env.ports.decode_ready)
        fail($sformatf("group taken in the redirect cycle (take %b)", env.ports.take));
      same_cycle++;
      grt_tb_log::info($sformatf("round %0d: redirect with eight retirements and an offered group", round));
      fired_cycle = -1;
    end
    if (phase == 3 && env.ports.stall[0] === 1'b1) begin
      if (phase_cycles == 0) begin
        grt_tb_log::info($sformatf("integer list dry with %0d free", available_seen[0]));
        dry_stalls++;
      end
      phase_cycles++;
    end
  endfunction

  virtual function void conclude();
    require("redirects with eight retirements and an offered group", same_cycle, rounds);
    require("the same, counted by the environment", env.wide_retire_redirects, rounds);
    require("integer list run dry after the redirects", dry_stalls, 1);
  endfunction
endclass

// Reset asserted in mid-traffic at different pipeline states
class grt_tb_dir_reset extends grt_tb_directed;
  typedef enum int {
    HELD,
    PRESENTING,
    SPLIT,
    FLUSH_NEXT,
    FLUSH_COPY,
    REDIRECT,
    RETIRING,
    FP_DRY,
    INT_DRY,
    FIRST_GROUP,
    STATES
  } state_e;

  int passes = 2;
  int target;
  int settle_until;
  int requested = -1;
  int resets_before;
  int redirects_before;
  int flushes_before;
  int expect_redirects;
  int expect_flushes;
  int reached[STATES];
  int first_ready;
  bit quiet_next;
  bit drained;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 4000;
    knobs.progress_interval = 500;
    knobs.reset_interval = 1000000;
    knobs.reset_cycles_max = 3;
    knobs.reset_garbage = !$test$plusargs("quiet_reset");
    knobs.min_resets = passes * STATES;
    knobs.dispatch_ready_rate = 900;
    knobs.retire_idle_rate = 100;
    knobs.latency_max = 10;
    settle_until = 100;
    varied_mix(knobs);
  endfunction

  function void varied_mix(grt_tb_knobs knobs);
    knobs.mispredict_rate = 30;
    knobs.group_size_weight = '{1, 1, 1, 2, 3, 12};
    knobs.mix_weight = '{25, 8, 5, 5, 3, 8, 6, 8, 0, 12, 2, 2};
    knobs.fma_burst_rate = 10;
  endfunction

  function void only(grt_tb_kind_e kind);
    env.knobs.group_size_weight = '{0, 0, 0, 0, 0, 1};
    env.knobs.clear_mix();
    env.knobs.weight(kind, 1);
    env.knobs.fma_burst_rate = 0;
  endfunction

  // Ask for reset at a cycle, the first group after it is whole integer work
  function void request(int at, int redirects, int flushes);
    env.next_reset = at;
    requested = at;
    resets_before = env.resets;
    redirects_before = env.redirects;
    flushes_before = env.flushes;
    expect_redirects = redirects;
    expect_flushes = flushes;
    only(GRT_TB_ALU);
  endfunction

  function int state();
    return target % STATES;
  endfunction

  function bit s2_free_to_advance();
    int need[2];
    need = '{0, 0};
    foreach (env.dispatch.stage2[i])
      if (grt_tb_renamed(env.dispatch.stage2[i].inst.decode.dest))
        need[int'(env.dispatch.stage2[i].inst.decode.dest.domain)]++;
    return env.model.available(0) >= need[0] && env.model.available(1) >= need[1] &&
           env.knobs.rob_entries - env.dispatch.rob.size() - env.dispatch.stage3.size() >= DecodeWidth;
  endfunction

  function bit head_retires(int count);
    if (env.dispatch.rob.size() < count) return 1'b0;
    for (int i = 0; i < count; i++)
      if (!env.dispatch.rob[i].completed || env.dispatch.rob[i].wrong_path ||
          (env.dispatch.rob[i].mispredict && !env.dispatch.rob[i].renamed.checkpoint_valid))
        return 1'b0;
    return 1'b1;
  endfunction

  function grt_tb_uop pending_mispredict();
    foreach (env.exec.running[i])
      if (env.exec.running[i].mispredict && env.exec.running[i].renamed.checkpoint_valid &&
          !env.exec.running[i].resolved && env.exec.running[i].done_cycle > env.cycle)
        return env.exec.running[i];
    return null;
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;

    // Confirm the requested state
    if (requested >= 0) begin
      if (env.resets == resets_before) begin
        if (quiet_next) begin
          delay_redirects();
          force_retire(0);
        end
        return;
      end
      if (env.redirects - redirects_before != expect_redirects || env.flushes - flushes_before != expect_flushes) begin
        grt_tb_log::info($sformatf("state %s disturbed by a recovery, trying again", state_name(state())));
      end else begin
        reached[state()]++;
        target++;
      end
      requested = -1;
      quiet_next = 1'b0;
      drained = 1'b0;
      settle_until = env.cycle + 100;
    end
    if (env.cycle == env.first_after_reset + 2) varied_mix(env.knobs);
    if (target >= passes * STATES) return;

    // Reset behind the first group
    if (state() == FIRST_GROUP) begin
      if (env.cycle == env.first_after_reset + 1 && env.dispatch.stage2.size() != 0) begin
        delay_redirects();
        force_retire(0);
        request(env.cycle + 1, 0, 0);
      end else if (env.cycle > env.first_after_reset + 1 && env.cycle >= settle_until) begin
        target++;
        grt_tb_log::info("missed the first group state, moving on");
      end
      return;
    end
    if (env.cycle < settle_until) return;

    // Skip a state that never comes, so its final count fails.
    if (env.cycle > settle_until + 400) begin
      grt_tb_log::info($sformatf("state %s not reached, moving on", state_name(state())));
      target++;
      drained = 1'b0;
      settle_until = env.cycle + 20;
      varied_mix(env.knobs);
      return;
    end

    case (state())
      HELD: begin
        if (env.dispatch.stage2.size() != 0 && env.decoder.group.size() != 0) begin
          force_ready(1'b0);
          delay_redirects();
          force_retire(0);
          request(env.cycle + 1, 0, 0);
        end
      end

      PRESENTING: begin
        if (env.dispatch.stage2.size() != 0 && s2_free_to_advance()) begin
          force_ready(1'b1);
          delay_redirects();
          force_retire(0);
          request(env.cycle + 1, 0, 0);
        end
      end

      SPLIT: begin
        only(GRT_TB_FMA);
        if (env.decoder.taken != '0) begin
          force_ready(1'b0);
          delay_redirects();
          force_retire(0);
          request(env.cycle + 1, 0, 0);
        end
      end

      FLUSH_NEXT, FLUSH_COPY: begin
        if (env.dispatch.rob.size() != 0 && head_retires(1) &&
            env.dispatch.rob[0].inst.pos > env.dispatch.last_exception_pos) begin
          env.dispatch.rob[0].inst.force_exception = 1'b1;
          force_retire(1);
          delay_redirects();
          request(env.cycle + (state() == FLUSH_NEXT ? 1 : 2), 0, 1);
          quiet_next = 1'b1;
        end
      end

      REDIRECT: begin
        env.knobs.mispredict_rate = 300;
        uop = pending_mispredict();
        if (uop != null) begin
          void'(release_branch(uop));
          force_retire(0);
          request(env.cycle + 1, 1, 0);
        end
      end

      RETIRING: begin
        if (head_retires(RetireWidth)) begin
          force_retire(RetireWidth);
          delay_redirects();
          request(env.cycle + 1, 0, 0);
        end
      end

      // Drain the reorder buffer first, so the free list runs dry before it fills.
      FP_DRY, INT_DRY: begin
        only(state() == FP_DRY ? GRT_TB_FP_ARITH : GRT_TB_ALU);
        if (!drained) begin
          stop_decode();
          drained = env.decoder.group.size() == 0 && !env.dispatch.busy();
          return;
        end
        allow_decode();
        force_retire(0);
        if (held_part != null && held_part.free_stalls >= 2) begin
          delay_redirects();
          request(env.cycle + 1, 0, 0);
        end
      end

      default: ;
    endcase
  endfunction

  // Check the first take after reset
  virtual function void review(int previous);
    if (previous != env.first_after_reset || env.resets == 0) return;
    if (env.ports.decode_ready !== 1'b1 || env.ports.take == '0)
      fail($sformatf("first cycle after reset: decode ready %b take %b", env.ports.decode_ready, env.ports.take));
    first_ready++;
  endfunction

  function string state_name(int value);
    state_e named;
    named = state_e'(value);
    return named.name();
  endfunction

  virtual function void conclude();
    for (int s = 0; s < STATES; s++) require($sformatf("resets in state %s", state_name(s)), reached[s], passes);
    require("groups taken in the first cycle after reset", env.reset_takes, env.resets);
    require("of them checked for decode ready", first_ready, env.resets - 1);
  endfunction
endclass

// Shared checks of the first correct-path group after a recovery
class grt_tb_resume extends grt_tb_directed;
  int recovery_cycle = -1;
  int resume_pos;
  int expect_take;
  bit resume_checked;
  bit written[2][32];
  grt_tb_part resume_part;
  int resumed;
  int restored_sources;
  int killed_groups;

  // Note squashed writes
  function void note_squashed();
    for (int d = 0; d < 2; d++) for (int r = 0; r < 32; r++) written[d][r] = 1'b0;
    foreach (rob_seen[i]) note_write(rob_seen[i]);
    foreach (stage3_seen[i]) note_write(stage3_seen[i]);
    if (stage2_seen.size() != 0) killed_groups++;
  endfunction

  function void note_write(grt_tb_uop uop);
    if (uop.squashed && uop.renamed.dest.valid === 1'b1)
      written[int'(uop.renamed.dest.domain)][uop.renamed.dest.index] = 1'b1;
  endfunction

  // Check the resumed group
  function void check_resume(int previous);
    grt_tb_uop uop;
    if (previous == expect_take) begin
      if (env.ports.take == '0 || env.ports.decode_ready !== 1'b1)
        fail($sformatf("correct-path group not taken whole %0d cycles after the recovery (take %b ready %b)",
                       expect_take - recovery_cycle, env.ports.take, env.ports.decode_ready));
      uop = env.dispatch.stage2[0];
      if (uop.wrong_path || uop.inst.pos != resume_pos)
        fail($sformatf("%s taken after the recovery, expected position %0d", uop.describe(), resume_pos));
      resume_part = held_part;
      resume_checked = 1'b0;
      resumed++;
    end else if (previous > recovery_cycle && previous < expect_take && env.ports.take != '0) begin
      fail($sformatf("group taken %0d cycles after the recovery", previous - recovery_cycle));
    end
    if (resume_part == null || resume_checked) return;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (part_of[uop.uid] != resume_part) continue;
      resume_checked = 1'b1;
      for (int k = 0; k < NumSources; k++)
        if (grt_tb_renamed(uop.inst.decode.src[k]) &&
            written[int'(uop.inst.decode.src[k].domain)][uop.inst.decode.src[k].index] &&
            resume_part.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, uop.slot) == null)
          restored_sources++;
    end
  endfunction
endclass

// The first correct-path group after a redirect with a checkpoint
class grt_tb_dir_redirect_resume extends grt_tb_resume;
  int rounds = 16;
  grt_tb_inst branches[$];
  int round;
  int wait_cycles;
  int ready_low_until = -1;
  int fired_cycle = -1;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 150;
    knobs.hot_register_rate = 1000;
    knobs.min_redirects = rounds;
  endfunction

  // Build rounds of 18
  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      void'(addi(1, 2));
      void'(add(2, 1, 3));
      void'(addi(3, 3));
      void'(addi(4, 1));
      void'(add(5, 4, 2));
      branches.push_back(branch(5, 6, 1'b1, 100000));
      void'(add(6, 1, 2));
      void'(add(1, 3, 4));
      void'(addi(2, 5));
      void'(add(3, 6, 1));
      void'(addi(4, 2));
      void'(addi(5, 3));
      for (int i = 0; i < DecodeWidth; i++) void'(addi(1 + i, 1 + (i + 1) % 6));
    end
  endfunction

  // Fire the round's branch
  virtual function void stimulate();
    grt_tb_uop uop;
    if (env.cycle <= ready_low_until) force_ready(1'b0);
    if (round >= rounds || fired_cycle >= 0) return;
    uop = running(branches[round]);
    if (uop == null) return;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    wait_cycles++;
    if (round % 3 == 1 && wait_cycles == 3) ready_low_until = env.cycle + 3;
    if (wait_cycles < (round % 3 == 2 ? 1 : 5)) return;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    wait_cycles = 0;
    round++;
  endfunction

  virtual function void review(int previous);
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      recovery_cycle = previous;
      expect_take = previous + 1;
      resume_pos = branches[round - 1].pos + 1;
      note_squashed();
      fired_cycle = -1;
    end
    check_resume(previous);
  endfunction

  virtual function void conclude();
    require("groups taken one cycle after a redirect", resumed, rounds);
    require("resumed sources the wrong path had overwritten", restored_sources, 2 * rounds);
    require("redirects that dropped a group in S2", killed_groups, rounds / 2);
    if (env.resume_max[0] != 1) fail($sformatf("redirect resume took up to %0d cycles", env.resume_max[0]));
  endfunction
endclass

// The first correct-path group after an exception flush
class grt_tb_dir_flush_resume extends grt_tb_resume;
  int rounds = 30;
  int late_offers;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 250;
    knobs.dispatch_ready_rate = 850;
    knobs.hot_register_rate = 1000;
    knobs.min_flushes = rounds;
  endfunction

  // Put an exception at every 24th micro-op, which always starts a group.
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds + 4; r++)
      for (int i = 0; i < 24; i++) begin
        inst = add(1 + rng.range(0, 5), 1 + rng.range(0, 5), 1 + rng.range(0, 5));
        inst.force_exception = i == 0 && r != 0;
      end
  endfunction

  virtual function void review(int previous);
    if (flushed) begin
      recovery_cycle = previous;
      expect_take = previous + 3;
      resume_pos = env.dispatch.flush_resume_pos;
      note_squashed();

      // Offer the replay late in every other flush
      if (env.flushes % 2 == 0) begin
        env.decoder.resume_cycle = expect_take;
        late_offers++;
      end
    end
    check_resume(previous);
  endfunction

  virtual function void conclude();
    require("groups taken three cycles after a flush", resumed, rounds);
    require("of them offered first in that cycle", late_offers, rounds / 2);
    require("flushes that dropped a group in S2", killed_groups, rounds / 2);
    require("resumed sources the squashed work had overwritten", restored_sources, rounds);
    if (env.resume_max[1] != 3) fail($sformatf("flush resume took up to %0d cycles", env.resume_max[1]));
  endfunction
endclass

// A redirect while the last two slots of a split wrong-path FMA group wait
class grt_tb_dir_split_withdraw extends grt_tb_directed;
  int rounds = 12;
  grt_tb_inst branches[$];
  int round;
  int fire_at = -1;
  int fired_cycle = -1;
  int whole_after;
  int held_withdrawals;
  bit withdrawn[int];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 150;
    knobs.hot_register_rate = 0;
    knobs.clear_mix();
    knobs.weight(GRT_TB_FMA, 1);
    knobs.min_redirects = rounds;
  endfunction

  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      void'(addi(1, 2));
      void'(addi(2, 3));
      void'(add(3, 1, 2));
      void'(addi(4, 3));
      void'(addi(5, 4));
      branches.push_back(branch(5, 1, 1'b1, 100000));
      for (int i = 0; i < 2 * DecodeWidth; i++) void'(add(1 + i % 6, 1 + (i + 1) % 6, 1 + (i + 2) % 6));
    end
  endfunction

  function bit waiting_split();
    return env.decoder.group.size() == DecodeWidth && env.decoder.taken == 6'b001111 &&
           env.decoder.group[0].wrong_path;
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    if (round >= rounds || fired_cycle >= 0) return;
    uop = running(branches[round]);
    if (uop == null) return;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));

    // Fire with slots 4 and 5 waiting
    if (fire_at < 0 && waiting_split()) fire_at = env.cycle + (round % 2 == 0 ? 0 : 2);
    if (fire_at < 0) return;
    if (env.cycle < fire_at) begin
      force_ready(1'b0);
      return;
    end
    if (!waiting_split()) fail(
        $sformatf("slots 4 and 5 no longer wait at the redirect (taken %b)", env.decoder.taken));
    if (round % 2 != 0) held_withdrawals++;
    for (int i = 4; i < DecodeWidth; i++) begin
      dropped.push_back(env.decoder.group[i]);
      withdrawn[env.decoder.group[i].uid] = 1'b1;
    end
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    fire_at = -1;
    round++;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    foreach (env.dispatch.stage2[i])
      if (withdrawn.exists(env.dispatch.stage2[i].uid))
        fail($sformatf("%s was withdrawn, but entered S2", env.dispatch.stage2[i].describe()));
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      if (stage2_seen.size() != 4) fail($sformatf("S2 held %0d slots at the redirect", stage2_seen.size()));
    end
    if (previous == fired_cycle + 1) begin
      if (env.ports.take !== 6'b111111 || env.ports.decode_ready !== 1'b1)
        fail($sformatf("group after the redirect taken as %b, ready %b", env.ports.take, env.ports.decode_ready));
      uop = env.dispatch.stage2[0];
      if (uop.wrong_path || uop.inst.pos != branches[round - 1].pos + 1)
        fail($sformatf("%s taken after the redirect", uop.describe()));
      whole_after++;
      fired_cycle = -1;
    end
  endfunction

  virtual function void conclude();
    require("redirects with slots 4 and 5 waiting", whole_after, rounds);
    require("of them with S2 held before the redirect", held_withdrawals, rounds / 2);
  endfunction
endclass

// Checkpoints released by a redirect are reused at once, and one of the new owners mispredicts
class grt_tb_dir_checkpoint_reuse extends grt_tb_directed;
  int rounds = 8;
  grt_tb_inst older[$];
  grt_tb_inst first_wrong[$];
  grt_tb_inst survivor[$];
  grt_tb_inst second_wrong[$];
  int round;
  int phase;
  int phase_cycles;
  int fired_cycle = -1;
  int first_redirect;
  bit [NumCheckpoints-1:0] released;
  int reused;
  int same_cycle_resolves;
  int full_redirects;
  int s2_branch_kills;
  grt_tb_uop keep[$];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 250;
    knobs.hot_register_rate = 1000;
    knobs.clear_mix();
    knobs.weight(GRT_TB_ALU, 1);
    knobs.weight(GRT_TB_BRANCH, 1);
    knobs.min_redirects = 2 * rounds;
  endfunction

  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      void'(addi(5, 5));
      older.push_back(branch(5, 6, 1'b0, 100000));
      void'(addi(6, 5));
      void'(addi(7, 6));
      void'(addi(8, 7));
      first_wrong.push_back(branch(8, 5, 1'b1, 100000));
      survivor.push_back(branch(5, 7, 1'b0, 100000));
      void'(addi(5, 6));
      second_wrong.push_back(branch(5, 8, 1'b1, 100000));
      void'(addi(6, 5));
      void'(addi(7, 6));
      void'(addi(8, 7));
    end
  endfunction

  // Hold wrong-path checkpoints
  function void hold_wrong_path();
    foreach (env.exec.running[i])
      if (env.exec.running[i].wrong_path && env.exec.running[i].renamed.checkpoint_valid)
        env.exec.running[i].done_cycle = env.cycle + 100000;
  endfunction

  function grt_tb_uop wrong_path_branch();
    foreach (env.exec.running[i])
      if (env.exec.running[i].wrong_path && env.exec.running[i].renamed.checkpoint_valid &&
          !env.exec.running[i].resolved)
        return env.exec.running[i];
    return null;
  endfunction

  function bit fire(grt_tb_inst inst, int wait_limit);
    grt_tb_uop uop;
    grt_tb_uop younger;
    uop = running(inst);
    if (uop == null) return 1'b0;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    phase_cycles++;
    if (held_checkpoints() != NumCheckpoints && phase_cycles < wait_limit) return 1'b0;
    if (held_checkpoints() == NumCheckpoints) full_redirects++;

    // Resolve a younger branch too
    younger = wrong_path_branch();
    if (younger != null) begin
      younger.done_cycle = env.cycle;
      same_cycle_resolves++;
    end
    released = env.model.held;
    foreach (keep[i]) released[keep[i].renamed.checkpoint] = 1'b0;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    phase_cycles = 0;
    return 1'b1;
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    if (round >= rounds) return;
    hold_wrong_path();
    case (phase)
      // Fire the first branch
      0: begin
        keep.delete();
        uop = running(older[round]);
        if (uop != null) keep.push_back(uop);
        if (keep.size() != 0 && fire(first_wrong[round], 40)) phase = 1;
      end

      // Fire a reused checkpoint
      1: begin
        if (fired_cycle < 0) begin
          keep.delete();
          keep.push_back(running(older[round]));
          uop = running(survivor[round]);
          if (uop != null) keep.push_back(uop);
          if (uop != null && fire(second_wrong[round], 20)) phase = 2;
        end
      end

      // Resolve the survivors
      2: begin
        if (fired_cycle < 0) begin
          phase_cycles++;
          if (phase_cycles == 6) begin
            foreach (keep[i])
              if (env.model.held[keep[i].renamed.checkpoint] !== 1'b1)
                fail($sformatf("%s lost its checkpoint %0d", keep[i].describe(), keep[i].renamed.checkpoint));
            foreach (keep[i]) void'(release_branch(keep[i]));
            phase_cycles = 0;
            phase = 0;
            round++;
          end
        end
      end
    endcase
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      if (phase == 1) first_redirect = previous;
      foreach (stage2_seen[i])
        if (grt_tb_needs_checkpoint(stage2_seen[i].inst.decode)) begin
          s2_branch_kills++;
          break;
        end
      fired_cycle = -1;
    end

    // Count reused checkpoints
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (phase != 1 || uop.wrong_path || !grt_tb_needs_checkpoint(uop.inst.decode)) continue;
      if (uop.inst != survivor[round] && uop.inst != second_wrong[round]) continue;
      if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
      if (previous - first_redirect > 3)
        fail($sformatf("%s presented %0d cycles after the redirect", uop.describe(), previous - first_redirect));
      if (released[uop.renamed.checkpoint]) reused++;
    end
  endfunction

  virtual function void conclude();
    require("rounds", round, rounds);
    require("new branches given a checkpoint the redirect released", reused, 2 * rounds);
    require("redirects with every checkpoint held", full_redirects, rounds);
    require("younger branches resolved in the redirect cycle", same_cycle_resolves, rounds);
    require("redirects that dropped a branch in S2", s2_branch_kills, 2);
  endfunction
endclass

// A branch-dense search loop, then the checkpoint split rule at its boundaries
class grt_tb_dir_branch_dense extends grt_tb_directed;
  int loop_groups = 200;
  int loop_end;
  int loop_uops;
  int first_present = -1;
  int last_present;
  int full_checkpoint_groups;
  int loop_splits;

  // Checked groups and their holders
  int gate_pos[$];
  int check_pos[$];
  int check_free[$];
  bit [DecodeWidth-1:0] check_take[$];
  int holder_first[$];
  int holder_count[$];
  grt_tb_inst holders[$];
  int variant;
  int release_variant = -1;
  int splits_seen;
  int whole_seen;
  int jal_seen;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 150;
    knobs.retire_min = RetireWidth;
    knobs.latency_max = 1;
  endfunction

  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;

    // Search loop of lw, beq, addi, bne, unrolled on two pointers so that execution keeps up
    for (int i = 0; i < loop_groups * DecodeWidth / 4; i++) begin
      void'(load(10 + 5 * (i % 2), 11 + 5 * (i % 2)));
      void'(branch(10 + 5 * (i % 2), 12));
      void'(addi(11 + 5 * (i % 2), 11 + 5 * (i % 2)));
      inst = branch(11 + 5 * (i % 2), 13);
      inst.name = "bne";
    end
    loop_end = loop_groups * DecodeWidth;

    // Add four-branch groups
    checked("beq beq beq beq", 8, 6'b000111);
    checked("beq beq beq beq", 4, 6'b000111);
    checked("beq beq beq beq", 3, 6'b111111);
    checked("beq beq beq beq beq", 2, 6'b111111);
    checked("beq beq beq beq", 0, 6'b111111);

    // Add jal and jalr groups
    checked("jal beq beq jal beq jal", 8, 6'b111111);
    checked("jal beq beq beq jal beq", 8, 6'b011111);
    checked("jalr beq beq beq", 8, 6'b000111);
    for (int i = 0; i < 60; i++) void'(addi(1 + i % 6, 1 + (i + 1) % 6));
  endfunction

  // Emit holders and a checked group
  function void checked(string ops, int free, bit [DecodeWidth-1:0] take);
    string names[$];
    string word;
    int held;
    int slot;
    grt_tb_inst inst;
    word = "";
    for (int i = 0; i <= ops.len(); i++)
      if (i == ops.len() || ops[i] == " ") begin
        names.push_back(word);
        word = "";
      end else begin
        word = {word, ops[i]};
      end

    gate_pos.push_back(env.stream.script.size());
    holder_first.push_back(holders.size());
    holder_count.push_back(NumCheckpoints - free);
    held = 0;
    while (held < NumCheckpoints - free) begin
      for (slot = 0; slot < DecodeWidth; slot++)
        if (slot < CheckpointsPerGroup && held < NumCheckpoints - free) begin
          holders.push_back(branch(1, 2, 1'b0, 100000));
          held++;
        end else begin
          void'(addi(3 + slot, 3));
        end
    end

    check_pos.push_back(env.stream.script.size());
    check_free.push_back(free);
    check_take.push_back(take);
    for (slot = 0; slot < DecodeWidth; slot++) begin
      if (slot >= names.size()) void'(addi(3 + slot, 4));
      else if (names[slot] == "beq") void'(branch(1 + slot, 2));
      else if (names[slot] == "jal") void'(jal(1));
      else void'(jalr(0, 1));
    end
  endfunction

  // Gate decode on checkpoints
  virtual function void stimulate();
    bit blocked;
    if (release_variant >= 0) begin
      for (int i = 0; i < holder_count[release_variant]; i++)
        void'(release_branch(running(holders[holder_first[release_variant] + i])));
      release_variant = -1;
    end
    if (variant >= check_pos.size() || env.decoder.group.size() != 0) return;
    blocked = 1'b0;
    if (env.decoder.next_pos == gate_pos[variant])
      blocked = held_checkpoints() != 0 || env.dispatch.stage2.size() != 0 || env.dispatch.stage3.size() != 0;
    if (env.decoder.next_pos == check_pos[variant])
      blocked = held_checkpoints() != holder_count[variant] || env.dispatch.stage2.size() != 0 ||
                env.dispatch.stage3.size() != 0;
    if (blocked) stop_decode();
    else allow_decode();
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int checkpoints;

    // Measure the loop
    checkpoints = 0;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.inst.decode.branch == GRT_BRANCH_JAL) begin
        if (uop.renamed.checkpoint_valid) fail($sformatf("%s holds a checkpoint", uop.describe()));
        jal_seen++;
      end
      if (uop.inst.pos >= loop_end) continue;
      if (first_present < 0) first_present = previous;
      last_present = previous;
      loop_uops++;
      checkpoints += int'(uop.renamed.checkpoint_valid);
    end
    if (checkpoints == CheckpointsPerGroup) full_checkpoint_groups++;
    if (env.ports.take != '0 && env.dispatch.stage2[0].inst.pos < loop_end && env.ports.take !== 6'b111111)
      loop_splits++;

    // Check a checked group
    if (variant < check_pos.size() && env.ports.take != '0 && env.dispatch.stage2[0].inst.pos == check_pos[variant]) begin
      if (env.model.free_checkpoints() != check_free[variant])
        fail($sformatf("checked group %0d offered with %0d checkpoints free, expected %0d", variant,
                       env.model.free_checkpoints(), check_free[variant]));
      if (env.ports.take !== check_take[variant])
        fail($sformatf("checked group %0d taken as %b with %0d checkpoints free, expected %b", variant, env.ports.take,
                       check_free[variant], check_take[variant]));
      if (check_take[variant] == 6'b111111) whole_seen++;
      else splits_seen++;
      grt_tb_log::info($sformatf("checked group %0d taken as %b with %0d checkpoints free", variant, env.ports.take,
                                 check_free[variant]));
      release_variant = variant;
      variant++;
    end

    // Check holders
    foreach (stage3_seen[i])
      if (stage3_seen[i].inst.latency == 100000 && !stage3_seen[i].renamed.checkpoint_valid)
        fail($sformatf("%s holds no checkpoint", stage3_seen[i].describe()));
  endfunction

  virtual function void conclude();
    real rate;
    rate = real'(loop_uops) / real'(last_present - first_present + 1);
    grt_tb_log::info($sformatf("search loop renamed %0d micro-ops in %0d cycles, %.3f per cycle", loop_uops,
                               last_present - first_present + 1, rate));
    if (loop_uops != loop_end) fail($sformatf("search loop presented %0d of %0d micro-ops", loop_uops, loop_end));
    if (rate < 5.9) fail($sformatf("search loop renamed %.3f micro-ops per cycle", rate));
    if (loop_splits != 0) fail($sformatf("%0d loop groups were split", loop_splits));
    require("loop groups with three checkpoints", full_checkpoint_groups, 2);
    require("checked groups split before the fourth branch", splits_seen, 4);
    require("checked groups taken whole", whole_seen, 4);
    require("jal checked without a checkpoint", jal_seen, 5);
  endfunction
endclass

// Payload of split FMA groups next to redirects
class grt_tb_dir_split_payload extends grt_tb_directed;
  int rounds = 15;
  grt_tb_inst branches[$];
  int round;
  int fire_at = -1;
  int fired_cycle = -1;
  int last_redirect = -100;
  int fired[3];
  int second_part_slots;
  int near_redirect;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1000;
    knobs.progress_interval = 200;
    knobs.hot_register_rate = 0;
    knobs.clear_mix();
    knobs.weight(GRT_TB_FMA, 1);
    knobs.min_redirects = rounds;
    knobs.min_splits = 4 * rounds;
  endfunction

  // Build rounds of four groups
  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < DecodeWidth; i++) void'(fma(8 + i, i, i + 1, 16 + i));
      for (int i = 0; i < DecodeWidth - 1; i++) void'(fma(20 + i, 8 + i, 9 + i, 2 * i));
      branches.push_back(branch(1, 2, 1'b1, 100000));
      for (int i = 0; i < DecodeWidth; i++) void'(fma(2 + i, 20 + i % 5, 8 + i, 26 + i));
      for (int i = 0; i < DecodeWidth; i++) void'(fma(14 + i, 2 + i, 21 + i % 4, 9 + i));
    end
  endfunction

  function bit wrong_part(int first_slot, int size);
    return env.dispatch.stage2.size() == size && env.dispatch.stage2[0].slot == first_slot &&
           env.dispatch.stage2[0].wrong_path;
  endfunction

  function bit waiting_split();
    return env.decoder.group.size() == DecodeWidth && env.decoder.taken == 6'b001111 &&
           env.decoder.group[0].wrong_path;
  endfunction

  // Fire by mode
  virtual function void stimulate();
    grt_tb_uop uop;
    int mode;
    if (round >= rounds || fired_cycle >= 0) return;
    uop = running(branches[round]);
    if (uop == null) return;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    mode = round % 3;
    if (fire_at < 0) begin
      if (mode == 0 && waiting_split()) fire_at = env.cycle + 2;
      if (mode == 1 && wrong_part(4, 2)) fire_at = env.cycle;
      if (mode == 2 && wrong_part(0, 4) && waiting_split()) fire_at = env.cycle;
    end
    if (fire_at < 0) return;
    if (env.cycle < fire_at) begin
      force_ready(1'b0);
      return;
    end
    if (mode != 1) begin
      if (!waiting_split()) fail($sformatf("slots 4 and 5 no longer wait (taken %b)", env.decoder.taken));
      for (int i = 4; i < DecodeWidth; i++) dropped.push_back(env.decoder.group[i]);
    end
    void'(release_branch(uop));
    fired[mode]++;
    fired_cycle = env.cycle;
    fire_at = -1;
    round++;
  endfunction

  virtual function void review(int previous);
    grt_tb_part part;
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      last_redirect = previous;
      fired_cycle = -1;
    end

    // Count split parts
    foreach (stage3_seen[i]) begin
      if (!part_of.exists(stage3_seen[i].uid)) continue;
      part = part_of[stage3_seen[i].uid];
      if (part.uops[0].slot != 0) second_part_slots++;
      if (previous - last_redirect <= 4 && (part.uops[0].slot != 0 || part.uops.size() != DecodeWidth)) near_redirect++;
    end
  endfunction

  virtual function void conclude();
    require("redirects with slots 4 and 5 held", fired[0], rounds / 3);
    require("redirects with a second part in S2", fired[1], rounds / 3);
    require("redirects with a first part in S2 and the rest waiting", fired[2], rounds / 3);
    require("presented slots of second parts", second_part_slots, 8 * rounds);
    require("split-part slots presented within four cycles of a redirect", near_redirect, 4 * rounds);
  endfunction
endclass

// Moves that are not candidates run as ordinary micro-ops
class grt_tb_dir_move_forms extends grt_tb_directed;
  int rounds = 24;
  int ordinary[string];
  int contrast;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 700;
    knobs.progress_interval = 150;
  endfunction

  // Build rounds of two groups, each form next to a real candidate
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      void'(addi(10, 11 + r % 4));
      void'(li(5));
      void'(mv(0, 10));
      void'(mv(10, 10));
      void'(fmv(3, 3));
      void'(mv(12, 10));
      inst = fmv_x_d(13, 3);
      inst.name = "fmv.x.d move";
      inst.decode.move = 1'b1;
      inst.copy = 1'b1;
      inst = fmv_d_x(4, 12);
      inst.name = "fmv.d.x move";
      inst.decode.move = 1'b1;
      inst.copy = 1'b1;
      void'(add(14, 5, 10));
      void'(fadd(5, 3, 4));
      void'(fmv(6, 5));
      void'(add(15, 13, 12));
    end
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || uop.inst.pos >= rounds * 12) continue;
      if (uop.inst.name == "mv" || uop.inst.name == "fmv.d") begin
        contrast += int'(uop.renamed.eliminated);
      end else if (uop.inst.decode.move) begin
        if (uop.renamed.eliminated) fail($sformatf("%s: eliminated, but it is not a candidate", uop.describe()));
        if (uop.renamed.dest.valid && uop.renamed.dest.tag == uop.renamed.dest.old_tag)
          fail($sformatf("%s: kept tag %0d instead of allocating", uop.describe(), uop.renamed.dest.tag));
        if (!ordinary.exists(uop.inst.name)) ordinary[uop.inst.name] = 0;
        ordinary[uop.inst.name]++;
      end
    end
  endfunction

  virtual function void conclude();
    string forms[6] = '{"li", "addi x0", "mv self", "fmv.d self", "fmv.x.d move", "fmv.d.x move"};
    foreach (forms[i]) require($sformatf("%s renamed as an ordinary micro-op", forms[i]),
                               ordinary.exists(forms[i]) ? ordinary[forms[i]] : 0, rounds);
    require("candidates next to them eliminated", contrast, 2 * rounds);
  endfunction
endclass

// Consumers of an eliminated move in its own group and in the next
class grt_tb_dir_elim_consumer extends grt_tb_directed;
  int rounds = 30;
  int same_part[2];
  int next_part[2];
  int fresh_roots;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 900;
    knobs.progress_interval = 150;
  endfunction

  // Round r: x1 written with a varied latency, then moves and consumers in the next two groups
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    int latency[5] = '{1, 2, 3, 6, 20};
    for (int r = 0; r < rounds; r++) begin
      inst = addi(1, 9);
      inst.latency = latency[r % 5];
      void'(addi(20, 20));
      void'(addi(21, 21));
      void'(addi(22, 22));
      void'(addi(23, 23));
      void'(addi(24, 24));

      void'(mv(2, 1));
      void'(add(3, 2, 20));
      void'(mv(6, 25 + r % 3));
      void'(add(7, 6, 6));
      void'(addi(8, 9));
      void'(mv(10, 8));

      void'(add(11, 2, 6));
      void'(add(12, 10, 10));
      void'(addi(13, 2));
      void'(addi(14, 13));
      void'(add(15, 10, 3));
      void'(addi(16, 16));
    end
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    grt_tb_uop producer;
    grt_tb_part part;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || uop.inst.pos >= rounds * 18 || !part_of.exists(uop.uid)) continue;
      part = part_of[uop.uid];
      if (uop.inst.name == "mv" && uop.renamed.eliminated && uop.root >= 1000) fresh_roots++;
      for (int k = 0; k < 2; k++) begin
        if (!grt_tb_renamed(uop.inst.decode.src[k])) continue;
        producer = part.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, uop.slot);
        if (producer != null) begin
          if (producer.renamed.eliminated) same_part[uop.renamed.src[k].ready]++;
        end else if (part.prior != null) begin
          producer = part.prior.writer(uop.inst.decode.src[k].domain, uop.inst.decode.src[k].index, DecodeWidth);
          if (producer != null && producer.renamed.eliminated) next_part[uop.renamed.src[k].ready]++;
        end
      end
    end
  endfunction

  virtual function void conclude();
    require("consumers in the move's part, ready", same_part[1], rounds);
    require("consumers in the move's part, not ready", same_part[0], rounds / 2);
    require("consumers in the part behind the move, ready", next_part[1], rounds / 4);
    require("consumers in the part behind the move, not ready", next_part[0], rounds / 4);
    require("moves of a tag allocated earlier in their part", fresh_roots, rounds / 3);
  endfunction
endclass

// x1, x4 and x7 share a tag, so of mv x5,x1 and mv x6,x4 in one group only the first is eliminated
class grt_tb_dir_shared_root extends grt_tb_directed;
  int rounds = 24;
  int round;
  int group_pos[$];
  grt_tb_inst last_sharer[$];
  int variant_seen[3];
  int departed;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 2000;
    knobs.progress_interval = 400;
  endfunction

  // Variant r % 3 keeps the sharers in flight, committed, or in the group right ahead
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      inst = write(fp, 1, 9);
      if (r % 3 == 0) inst.latency = 40;
      void'(copy(fp, 4, 1));
      last_sharer.push_back(copy(fp, 7, 1));
      pad_to(0);
      group_pos.push_back(env.stream.script.size());
      void'(copy(fp, 5, 1));
      void'(copy(fp, 6, 4));
      pad_to(0);
    end
  endfunction

  // Gate the checked group by variant
  virtual function void stimulate();
    grt_tb_uop sharer;
    if (round >= rounds || env.decoder.group.size() != 0) return;
    if (round + 1 < rounds && env.decoder.next_pos == group_pos[round + 1]) stop_decode();
    if (env.decoder.next_pos != group_pos[round]) return;
    sharer = find(last_sharer[round]);
    case (round % 3)
      0: if (sharer == null || env.cycle < sharer.present_cycle + 3) stop_decode();
      1: if (sharer != null || env.dispatch.busy() || env.model.effects.size() != 0) stop_decode();
      default: ;
    endcase
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.wrong_path || round >= rounds || uop.inst.pos != group_pos[round] + uop.slot || uop.slot > 1) continue;
      if (uop.slot == 0) begin
        if (!uop.renamed.eliminated) fail($sformatf("%s: first move of the shared tag not eliminated", uop.describe()));
      end else begin
        if (uop.renamed.eliminated)
          fail($sformatf("%s: second move of the shared tag eliminated past the count", uop.describe()));
        if (uop.root_count != 2 || uop.root_sharers != 1)
          fail($sformatf("%s: root count %0d with %0d earlier sharers, expected 2 and 1", uop.describe(),
                         uop.root_count, uop.root_sharers));
        if (round % 3 == 0 && env.model.sharers[int'(uop.renamed.dest.domain)][uop.renamed.src[0].tag] != 0)
          fail($sformatf("round %0d: the sharers were committed before the checked group", round));
        if (round % 3 == 1 && env.model.sharers[int'(uop.renamed.dest.domain)][uop.renamed.src[0].tag] != 2)
          fail($sformatf("round %0d: the sharers were not committed before the checked group", round));
        if (round % 3 == 2 && part_of.exists(uop.uid) && part_of[uop.uid].prior != null &&
            part_of[uop.uid].prior.writer(uop.inst.decode.src[0].domain, 4, DecodeWidth) != null)
          departed++;
        variant_seen[round % 3]++;
        round++;
      end
    end
  endfunction

  virtual function void conclude();
    require("checked groups with the sharers in flight", variant_seen[0], rounds / 3);
    require("checked groups with the sharers committed", variant_seen[1], rounds / 3);
    require("checked groups right behind the sharers", variant_seen[2], rounds / 3);
    require("of them reading x4 from the group that left S2 before", departed, rounds / 3);
  endfunction
endclass

// A squashed move at a saturated sharer count leaves the count exact and the tag freed with its last reference
class grt_tb_dir_elim_saturate extends grt_tb_directed;
  int rounds = 9;
  int round;
  int phase;
  bit armed;
  bit loaded;
  int fired_cycle = -1;
  int round_start[$];
  grt_tb_inst root_write[$];
  grt_tb_inst trigger[$];
  grt_tb_inst saturating[$];
  grt_tb_inst past_limit[$];
  grt_tb_inst again[$];
  grt_tb_inst over[$];
  grt_tb_inst last_release[$];
  grt_tb_inst holders[$];
  grt_tb_inst releasing[$];
  int released_round = -1;
  grt_tb_uop squashed_move;
  grt_tag_t root_tag[int];
  grt_tag_t freed[$];
  int recovered[3];
  int walked_moves;
  int reallocated;
  int early_free;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1200;
    knobs.progress_interval = 300;
    knobs.min_redirects = 2 * rounds / 3;
    knobs.min_flushes = rounds / 3;
  endfunction

  // Variant r % 3 recovers by a checkpoint, by a walk, or by a flush
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      pad_to(0);
      round_start.push_back(env.stream.script.size());
      if (r % 3 == 1) for (int i = 0; i < NumCheckpoints; i++) holders.push_back(holder());
      pad_to(0);
      root_write.push_back(addi(1, 9));
      void'(mv(2, 1));
      void'(mv(3, 1));
      if (r % 3 != 2) begin
        pad_to(DecodeWidth - 1);
        trigger.push_back(branch(0, 0, 1'b1, 100000));
        saturating.push_back(mv(4, 1));
        past_limit.push_back(mv(8, 1));
        void'(env.stream.script.pop_back());
        void'(env.stream.script.pop_back());
        again.push_back(mv(5, 1));
        over.push_back(mv(6, 1));
      end else begin
        pad_to(0);
        inst = addi(11, 11);
        inst.force_exception = 1'b1;
        inst.latency = 100000;
        trigger.push_back(inst);
        saturating.push_back(mv(4, 1));
        past_limit.push_back(mv(8, 1));
        again.push_back(saturating[r]);
        over.push_back(past_limit[r]);
      end

      // Release the references one by one
      void'(addi(1, 9));
      void'(addi(2, 9));
      void'(addi(3, 9));
      last_release.push_back(addi(r % 3 == 2 ? 4 : 5, 9));
      for (int i = 0; i < 40; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
    end
    for (int i = 0; i < 260; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    release_held(releasing);
    if (round >= rounds) return;

    // Start a round once the previous one is done, with its squashed moves on the wrong path
    if (round + 1 < rounds && env.decoder.next_pos == round_start[round + 1] && env.decoder.group.size() == 0)
      stop_decode();
    if (phase == 0 && !loaded) begin
      if (round % 3 != 2) begin
        env.stream.wrong_script.push_back(saturating[round]);
        env.stream.wrong_script.push_back(past_limit[round]);
      end
      loaded = 1'b1;
    end

    // Release the holders after the walk
    if (round % 3 == 1 && phase != 0 && fired_cycle < 0 && !env.dispatch.walking && released_round != round) begin
      for (int i = 0; i < NumCheckpoints; i++) releasing.push_back(holders.pop_front());
      released_round = round;
      release_held(releasing);
    end
    if (phase != 0 || !armed) return;

    // Fire once the squashed moves are renamed
    uop = running(trigger[round]);
    if (uop == null) return;
    if (round % 3 == 0 && !uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    if (round % 3 == 1 && uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", uop.describe()));
    trigger[round].latency = 1;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    armed = 1'b0;
    phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    bit last;

    // Count reallocations of freed root tags
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (uop.renamed.dest.valid && !uop.renamed.eliminated && uop.renamed.dest.domain == GRT_DOMAIN_INT)
        foreach (freed[k])
          if (freed[k] == uop.renamed.dest.tag) begin
            freed.delete(k);
            reallocated++;
            break;
          end
    end
    if (round >= rounds) return;
    if (previous == fired_cycle) begin
      if (round % 3 != 2 && !redirected) fail($sformatf("round %0d: no redirect after firing", round));
      fired_cycle = -1;
    end

    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];

      // Check the squashed path
      if (phase == 0 && uop.inst == saturating[round]) begin
        if (!uop.renamed.eliminated)
          fail($sformatf("%s: not eliminated at a sharer count of %0d", uop.describe(), uop.root_count));
        squashed_move = uop;
      end
      if (phase == 0 && uop.inst == past_limit[round]) begin
        if (uop.renamed.eliminated || uop.root_count + uop.root_sharers != 3)
          fail($sformatf("%s: eliminated %b with %0d sharers, expected 0 and 3", uop.describe(),
                         uop.renamed.eliminated, uop.root_count + uop.root_sharers));
        armed = 1'b1;
      end
      if (uop.inst == root_write[round] && !uop.wrong_path) root_tag[round] = uop.renamed.dest.tag;

      // Check the same moves after the recovery
      if (phase == 1 && uop.inst == again[round] && !uop.wrong_path) begin
        if (!uop.renamed.eliminated || uop.root_count + uop.root_sharers != 2)
          fail($sformatf("%s: eliminated %b with %0d sharers after the recovery, expected 1 and 2", uop.describe(),
                         uop.renamed.eliminated, uop.root_count + uop.root_sharers));
      end
      if (phase == 1 && uop.inst == over[round] && !uop.wrong_path) begin
        if (uop.renamed.eliminated) fail($sformatf("%s: eliminated past the count after the recovery", uop.describe()));
        if (round % 3 == 1) begin
          if (squashed_move == null || !squashed_move.walked) fail("the squashed eliminated move was not walked");
          walked_moves++;
        end
        recovered[round % 3]++;
        phase = 2;
      end
    end

    // Check that the root tag is freed by its last release only, the model having applied the whole group
    last = 1'b0;
    foreach (env.dispatch.retiring[i]) last |= round < rounds && env.dispatch.retiring[i].inst == last_release[round];
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      if (phase != 2 || !root_tag.exists(round)) break;
      if (uop.inst == last_release[round]) begin
        if (env.model.refs[0][root_tag[round]] != 0 || env.model.sharers[0][root_tag[round]] != 0)
          fail($sformatf("round %0d: tag %0d still has %0d references after its last release", round,
                         root_tag[round], env.model.refs[0][root_tag[round]]));
        freed.push_back(root_tag[round]);
        grt_tb_log::info($sformatf("round %0d: tag %0d freed with its last reference", round, root_tag[round]));
        round++;
        phase = 0;
        loaded = 1'b0;
        squashed_move = null;
        break;
      end else if (!last && env.model.refs[0][root_tag[round]] == 0) begin
        early_free++;
      end
    end
  endfunction

  virtual function void conclude();
    require("recoveries by a checkpoint with the count exact afterwards", recovered[0], rounds / 3);
    require("recoveries by a walk with the count exact afterwards", recovered[1], rounds / 3);
    require("recoveries by a flush with the count exact afterwards", recovered[2], rounds / 3);
    require("squashed eliminated moves walked", walked_moves, rounds / 3);
    require("root tags reallocated after their last release", reallocated, rounds);
    if (early_free != 0) fail($sformatf("%0d root tags lost their references before the last release", early_free));
  endfunction
endclass

// A full elimination queue renames candidates as ordinary moves
class grt_tb_dir_elim_queue_full extends grt_tb_directed;
  int rounds = 6;
  int round;
  int phase;
  int round_start[$];
  int check_pos[$];
  int after_pos[$];
  int drained_pos[$];
  int checked[3];
  bit expected[int];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 300;
  endfunction

  // Fill the queue with 14 moves on five roots, then cross its depth within a group and at its start
  virtual function void build(grt_tb_env env);
    int dest;
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r % 2 == 1;
      pad_to(0);
      round_start.push_back(env.stream.script.size());
      for (int i = 1; i <= 6; i++) void'(write(fp, i, 9));
      dest = 10;
      for (int root = 1; root <= 5; root++)
        for (int j = 0; j < (root == 5 ? 2 : 3); j++) void'(copy(fp, dest++, root));
      pad_to(0);
      check_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 24, 1), 1'b0);
      expect_move(copy(fp, 25, 6), 1'b1);
      expect_move(copy(fp, 26, 6), 1'b0);
      expect_move(copy(fp, 27, 5), 1'b0);
      pad_to(0);
      after_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 7, 6), 1'b1);
      expect_move(copy(fp, 8, 6), 1'b0);
      pad_to(0);
      drained_pos.push_back(env.stream.script.size());
      expect_move(copy(fp, 10, 6), 1'b1);
      pad_to(0);
    end
    for (int i = 0; i < 30; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  function void expect_move(grt_tb_inst inst, bit eliminated);
    expected[env.stream.script.size() - 1] = eliminated;
  endfunction

  function bit drained();
    return env.model.elim_queue[0].size() == 0 && env.model.elim_queue[1].size() == 0 && !env.dispatch.busy();
  endfunction

  // Start each round from an empty queue with retirement held, and let it drain before the last move
  virtual function void stimulate();
    int pos;
    if (round >= rounds) return;
    pos = env.decoder.next_pos;
    if (phase == 1) force_retire(0);
    if (env.decoder.group.size() == 0 &&
        ((pos == round_start[round] && !drained()) || (pos == drained_pos[round] && (phase != 2 || !drained())) ||
         (round + 1 < rounds && pos == round_start[round + 1])))
      stop_decode();
    if (phase == 0 && pos > round_start[round]) phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    int pos;
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      pos = uop.inst.pos;
      if (uop.wrong_path || round >= rounds || !expected.exists(pos)) continue;
      if (uop.renamed.eliminated != expected[pos])
        fail($sformatf("%s: eliminated %b, expected %b (%s)", uop.describe(), uop.renamed.eliminated, expected[pos],
                       env.model.elimination_state(uop)));
      if (pos == check_pos[round] + 2) begin
        if (uop.queue_length != ElimQueueDepth - 2 || uop.earlier_candidates != 2 || uop.earlier_eliminated != 1)
          fail($sformatf("%s: queue %0d with %0d earlier candidates, %0d eliminated, expected %0d, 2 and 1",
                         uop.describe(), uop.queue_length, uop.earlier_candidates, uop.earlier_eliminated,
                         ElimQueueDepth - 2));
        checked[0]++;
      end
      if (pos == after_pos[round] + 1) begin
        if (uop.queue_length != ElimQueueDepth - 1) fail($sformatf("%s: queue %0d, expected %0d", uop.describe(),
                                                                   uop.queue_length, ElimQueueDepth - 1));
        checked[1]++;
        phase = 2;
      end
      if (pos == drained_pos[round]) begin
        if (uop.queue_length != 0) fail($sformatf("%s: queue %0d after draining", uop.describe(), uop.queue_length));
        checked[2]++;
        round++;
        phase = 0;
      end
    end
  endfunction

  virtual function void conclude();
    require("groups crossing the queue depth, counting a candidate that was not eliminated", checked[0], rounds);
    require("groups starting one below the queue depth", checked[1], rounds);
    require("moves eliminated again after the queue drained", checked[2], rounds);
    require("integer moves renamed as ordinary by queue room", env.queue_fallbacks[0], 3 * rounds / 2);
    require("floating-point moves renamed as ordinary by queue room", env.queue_fallbacks[1], 3 * rounds / 2);
  endfunction
endclass

// An eliminated move retires in the same group as the release of its tag
class grt_tb_dir_elim_retire_release extends grt_tb_directed;
  int rounds = 16;
  int round;
  int phase;
  grt_tb_inst moves[$];
  grt_tb_inst first_release[$];
  grt_tb_inst second_release[$];
  grt_tb_uop released_last;
  grt_tag_t pending[$];
  grt_domain_e pending_domain[$];
  int same_group;
  int double_release;
  int reallocated;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1800;
    knobs.progress_interval = 300;
  endfunction

  // Round r: mv x2,x1 then the releases of x1 and x2, retired in the chunks of variant r % 4
  virtual function void build(grt_tb_env env);
    bit fp;
    for (int r = 0; r < rounds; r++) begin
      fp = r >= rounds / 2;
      pad_to(0);
      void'(write(fp, 1, 9));
      moves.push_back(copy(fp, 2, 1));
      first_release.push_back(write(fp, 1, 10));
      second_release.push_back(write(fp, 2, 11));
      for (int i = 0; i < 30; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
    end
    for (int i = 0; i < 260; i++) void'(addi(12 + i % 6, 12 + (i + 1) % 6));
  endfunction

  // Hold the move at the head until the releases behind it have completed
  virtual function void stimulate();
    int index;
    if (round >= rounds || phase != 0) return;
    index = -1;
    foreach (env.dispatch.rob[i]) if (env.dispatch.rob[i].inst == moves[round]) index = i;
    if (index < 0) return;
    if (index != 0 || env.dispatch.rob.size() < 3 || !env.dispatch.rob[1].completed || !env.dispatch.rob[2].completed) begin
      force_retire(index);
      return;
    end
    if (env.dispatch.rob[1].inst != first_release[round] || env.dispatch.rob[2].inst != second_release[round])
      fail("the releases do not follow the move in the reorder buffer");
    if (!env.dispatch.rob[0].renamed.eliminated) fail($sformatf("%s: not eliminated", env.dispatch.rob[0].describe()));
    case (round % 4)
      0: env.dispatch.retire_pattern = '{3};
      1: env.dispatch.retire_pattern = '{2, 1};
      2: env.dispatch.retire_pattern = '{1, 2};
      default: env.dispatch.retire_pattern = '{1, 1, 1};
    endcase
    phase = 1;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    bit has_move;
    int releases;
    int d;

    // Classify the retirement group
    has_move = 1'b0;
    releases = 0;
    foreach (env.dispatch.retiring[i]) begin
      uop = env.dispatch.retiring[i];
      if (round >= rounds) break;
      if (uop.inst == moves[round]) has_move = 1'b1;
      if (uop.inst == first_release[round] || uop.inst == second_release[round]) releases++;
      if (uop.inst == first_release[round] && has_move) same_group++;
      if (uop.inst == second_release[round]) released_last = uop;
    end
    if (releases == 2) double_release++;

    // Check the tag is freed only by the second release
    if (released_last != null) begin
      d = int'(released_last.renamed.dest.domain);
      if (env.model.refs[d][released_last.renamed.dest.old_tag] != 0)
        fail($sformatf("%s: tag %0d still referenced after its last release", released_last.describe(),
                       released_last.renamed.dest.old_tag));
      pending.push_back(released_last.renamed.dest.old_tag);
      pending_domain.push_back(released_last.renamed.dest.domain);
      released_last = null;
      round++;
      phase = 0;
    end

    // Count reallocations
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (!uop.renamed.dest.valid || uop.renamed.eliminated) continue;
      foreach (pending[k])
        if (pending[k] == uop.renamed.dest.tag && pending_domain[k] == uop.renamed.dest.domain) begin
          pending.delete(k);
          pending_domain.delete(k);
          reallocated++;
          break;
        end
    end
  endfunction

  virtual function void conclude();
    require("eliminated moves retired with the release of their tag", same_group, rounds / 2);
    require("groups releasing the shared tag twice", double_release, rounds / 2);
    require("rounds", round, rounds);
    require("released tags reallocated", reallocated, rounds / 2);
  endfunction
endclass

// Shared stimulus of the walk tests: held checkpoints, a branch that walks, and a wrong path behind it
class grt_tb_walk_directed extends grt_tb_directed;
  int rounds = 6;
  int round;
  int phase;
  int round_start[$];
  grt_tb_inst holders[$];
  int holder_count[$];
  grt_tb_inst releasing[$];
  grt_tb_inst branches[$];
  grt_tb_inst wrong_entries[$];
  int wrong_count;
  bit loaded;
  int released_round = -1;
  int fired_cycle = -1;
  int redirect_cycle = -1;
  int done_cycle = -1;
  int take_cycle = -1;
  int expect_take = -1;
  int resumed;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 2500;
    knobs.progress_interval = 500;
    knobs.walk_beat_min = 1;
    knobs.walk_beat_max = 2;
    knobs.walk_idle_rate = 300;
    knobs.clear_mix();
    knobs.weight(GRT_TB_ALU, 4);
    knobs.weight(GRT_TB_FP_ARITH, 3);
    knobs.weight(GRT_TB_STORE, 2);
    knobs.weight(GRT_TB_MOVE, 3);
    knobs.move_chain_rate = 300;
  endfunction

  // Start a round at a group boundary with some checkpoints held
  function void start_round(int held);
    pad_to(0);
    round_start.push_back(env.stream.script.size());
    holder_count.push_back(held);
    for (int i = 0; i < held; i++) holders.push_back(holder());
  endfunction

  function void correct_path_tail();
    for (int i = 0; i < 2 * DecodeWidth; i++) void'(add(1 + i % 6, 1 + (i + 1) % 6, 1 + (i + 3) % 6));
  endfunction

  // Hold the next round back, and load its wrong path when it starts
  function void gate();
    release_held(releasing);
    if (round + 1 < rounds && env.decoder.next_pos == round_start[round + 1] && env.decoder.group.size() == 0)
      stop_decode();
    if (round < rounds && !loaded) begin
      env.stream.wrong_script.delete();
      for (int i = 0; i < wrong_count; i++) env.stream.wrong_script.push_back(wrong_entries[round * wrong_count + i]);
      loaded = 1'b1;
    end
  endfunction

  // Release the holders of this round once
  function void release_holders();
    if (released_round != round)
      for (int i = 0; i < holder_count[round]; i++) releasing.push_back(holders.pop_front());
    released_round = round;
    release_held(releasing);
  endfunction

  function void next_round();
    grt_tb_log::trace($sformatf("round %0d done", round));
    round++;
    phase = 0;
    loaded = 1'b0;
    redirect_cycle = -1;
    done_cycle = -1;
    take_cycle = -1;
    expect_take = -1;
  endfunction

  // Track the walk and the first take after it
  function void track_walk(int previous);
    grt_tb_uop first;
    if (redirect_cycle < 0) return;
    if (env.dispatch.walk_done && done_cycle < 0 && previous > redirect_cycle) done_cycle = previous;
    if (env.ports.take == '0 || take_cycle >= 0 || previous <= redirect_cycle) return;
    take_cycle = previous;
    first = env.dispatch.stage2[0];
    if (first.wrong_path) fail($sformatf("%s taken after the recovery", first.describe()));
    if (expect_take >= 0 && take_cycle != expect_take)
      fail($sformatf("first take %0d cycles after the recovery, expected %0d", take_cycle - redirect_cycle,
                     expect_take - redirect_cycle));
    if (expect_take < 0 && done_cycle >= 0 && take_cycle != done_cycle + 1)
      fail($sformatf("first take %0d cycles after done", take_cycle - done_cycle));
    resumed++;
  endfunction
endclass

// A redirect of the youngest entry walks nothing and ends with done alone
class grt_tb_dir_walk_empty extends grt_tb_walk_directed;
  int empty_done;
  int killed;
  bit hold_ready;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 10;
    knobs.min_redirects = rounds;
  endfunction

  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      start_round(NumCheckpoints);
      pad_to(DecodeWidth - 1);
      branches.push_back(branch(0, 0, 1'b1, 100000));
      correct_path_tail();
    end
  endfunction

  // Variant r % 2 holds a wrong-path group in S2 at the redirect
  virtual function void stimulate();
    grt_tb_uop uop;
    gate();
    if (round >= rounds) return;
    case (phase)
      0: begin
        uop = find(branches[round]);
        if (round % 2 == 0 && env.decoder.wrong_path) stop_decode();
        foreach (env.dispatch.stage3[i]) if (env.dispatch.stage3[i].inst == branches[round]) hold_ready = 1'b1;
        if (round % 2 == 1 && hold_ready) force_ready(1'b0);
        if (uop == null) return;
        if (uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", uop.describe()));
        if (running(branches[round]) == null || younger_than(uop) != 0 || env.dispatch.stage3.size() != 0 ||
            (env.dispatch.stage2.size() != 0) != (round % 2 == 1))
          return;
        void'(release_branch(uop));
        fired_cycle = env.cycle;
        hold_ready = 1'b0;
        phase = 1;
      end
      1: if (take_cycle >= 0) begin
        release_holders();
        phase = 2;
      end
      default: if (find(branches[round]) == null) next_round();
    endcase
  endfunction

  virtual function void review(int previous);
    if (previous == fired_cycle) begin
      if (!redirected || !env.dispatch.walking || env.dispatch.walk_queue.size() != 0)
        fail($sformatf("round %0d: redirect %b, walking %b with %0d entries", round, redirected,
                       env.dispatch.walking, env.dispatch.walk_queue.size()));
      killed += int'(stage2_seen.size() != 0);
      redirect_cycle = previous;
      expect_take = previous + 2;
      fired_cycle = -1;
    end
    if (redirect_cycle >= 0 && previous == redirect_cycle + 1) begin
      if (!env.dispatch.walk_done || env.dispatch.walk_beat.size() != 0)
        fail("the cycle after the redirect did not carry done alone");
      empty_done++;
    end
    track_walk(previous);
  endfunction

  virtual function void conclude();
    require("walks with nothing squashed", empty_done, rounds);
    require("of them with a wrong-path group killed in S2", killed, rounds / 2);
    require("groups taken in the cycle after done", resumed, rounds);
    require("walks counted by the environment", env.empty_walks, rounds);
  endfunction
endclass

// A branch at the head of a full window walks the 255 entries behind it
class grt_tb_walk_window extends grt_tb_walk_directed;
  int full_walks;
  int walk_cycles[$];
  int fill_start;
  bit sized;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 3;
    knobs.cycles = 3000;
    knobs.walk_beat_max = WalkWidth;
    knobs.min_redirects = rounds;
  endfunction

  // Two wrong-path branches hold checkpoints until the walk
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    wrong_count = 280;
    for (int r = 0; r < rounds; r++) begin
      start_round(NumCheckpoints);
      pad_to(DecodeWidth - 1);
      branches.push_back(branch(0, 0, 1'b1, 100000));
      correct_path_tail();
      for (int i = 0; i < wrong_count; i++) begin
        if (i == 60 || i == 150) inst = wrong(holder());
        else inst = env.stream.make_random();
        wrong_entries.push_back(inst);
      end
    end
    env.stream.wrong_script.delete();
  endfunction

  virtual function void stimulate();
    grt_tb_uop uop;
    gate();
    if (round >= rounds) return;
    case (phase)
      // Make the first wrong-path group three long, so that the window ends at exactly 256
      0: if (env.decoder.next_pos == branches[round].pos + 1 && env.decoder.wrong_path && !sized) begin
        env.decoder.group_sizes.push_back(3);
        sized = 1'b1;
        phase = 1;
      end

      // Let everything older than the branch retire
      1: begin
        uop = find(branches[round]);
        if (env.decoder.group_sizes.size() == 0) stop_decode();
        if (uop == null) return;
        if (uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", uop.describe()));
        release_holders();
        if (env.dispatch.rob.size() == 4 && env.dispatch.rob[0] == uop && env.dispatch.stage2.size() == 0 &&
            env.dispatch.stage3.size() == 0) begin
          phase = 2;
          fill_start = env.cycle;
        end
      end

      // Fill the window, then redirect
      2: begin
        if (env.cycle > fill_start + 600)
          fail($sformatf("the window holds only %0d entries", env.dispatch.rob.size()));
        if (env.dispatch.rob.size() != env.knobs.rob_entries) return;
        void'(release_branch(running(branches[round])));
        fired_cycle = env.cycle;
        phase = 3;
      end

      3: if (take_cycle >= 0) phase = 4;
      default: if (find(branches[round]) == null) begin
        sized = 1'b0;
        next_round();
      end
    endcase
  endfunction

  virtual function void review(int previous);
    if (previous == fired_cycle) begin
      if (!redirected || env.dispatch.walk_queue.size() != env.knobs.rob_entries - 1)
        fail($sformatf("round %0d: redirect %b with %0d entries to walk", round, redirected,
                       env.dispatch.walk_queue.size()));
      full_walks++;
      redirect_cycle = previous;
      fired_cycle = -1;
      env.stream.wrong_script.delete();
    end
    if (take_cycle < 0) begin
      track_walk(previous);
      if (take_cycle >= 0) begin
        walk_cycles.push_back(take_cycle - 1 - redirect_cycle);
        grt_tb_log::info($sformatf("round %0d: done %0d cycles after the redirect, first take in the cycle after",
                                   round, done_cycle - redirect_cycle));
      end
    end
  endfunction

  function int longest();
    int most;
    most = 0;
    foreach (walk_cycles[i]) if (walk_cycles[i] > most) most = walk_cycles[i];
    return most;
  endfunction

  virtual function void conclude();
    require("walks of a full window", full_walks, rounds);
    require("groups taken in the cycle after done", resumed, rounds);
    require("walked eliminated moves", env.walked_eliminated, rounds);
    require("walked checkpoints", env.walked_checkpoints, 2 * rounds);
  endfunction
endclass

class grt_tb_dir_walk_full extends grt_tb_walk_window;
  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.walk_beat_min = 1;
    knobs.walk_idle_rate = 300;
  endfunction
endclass

// Walk of 255 entries at full rate, measured from the redirect to the end of the walk
class grt_tb_perf_walk extends grt_tb_walk_window;
  int limit = 32;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.walk_beat_min = WalkWidth;
    knobs.walk_idle_rate = 0;
  endfunction

  virtual function void conclude();
    super.conclude();
    $display("walk %0d cycles", longest());
    if (longest() > limit) fail($sformatf("walk took %0d cycles, more than %0d", longest(), limit));
  endfunction
endclass

// A walk interrupted by the redirect of an older branch, without or with a checkpoint
class grt_tb_walk_interrupt extends grt_tb_walk_directed;
  bit outer_checkpoint;
  grt_tb_inst inner[$];
  grt_tb_uop inner_uop;
  int inner_cycle = -1;
  int outer_fired = -1;
  int variants[3];
  grt_tb_uop squashed[$];

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 9;
    knobs.min_redirects = 2 * rounds;
  endfunction

  // Round: held checkpoints, the outer branch, and a wrong path with the inner branch
  virtual function void build(grt_tb_env env);
    wrong_count = 7;
    for (int r = 0; r < rounds; r++) begin
      start_round(outer_checkpoint ? NumCheckpoints - 1 : NumCheckpoints);
      pad_to(DecodeWidth - 1);
      branches.push_back(branch(0, 0, 1'b1, 100000));
      correct_path_tail();
      for (int i = 0; i < 6; i++) wrong_entries.push_back(wrong(addi(20 + i, 21 + i)));
      inner.push_back(wrong(holder()));
      wrong_entries.push_back(inner[r]);
    end
    env.stream.wrong_script.delete();
  endfunction

  // Fire the inner branch, then the outer one by variant r % 3: mid-walk, with the final beat, with the first beat
  virtual function void stimulate();
    grt_tb_uop outer;
    gate();
    if (round >= rounds) return;
    outer = find(branches[round]);
    case (phase)
      0: begin
        inner_uop = running(inner[round]);
        if (outer != null && outer.renamed.checkpoint_valid != outer_checkpoint)
          fail($sformatf("%s: checkpoint %b", outer.describe(), outer.renamed.checkpoint_valid));
        if (inner_uop == null || younger_than(inner_uop) < 40) return;
        if (inner_uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", inner_uop.describe()));
        inner_uop.mispredict = 1'b1;
        void'(release_branch(inner_uop));
        inner_cycle = env.cycle;
        phase = 1;
      end
      1: begin
        if (!env.dispatch.walking || env.cycle < env.dispatch.walk_from) return;
        case (round % 3)
          0: if (env.dispatch.walk_queue.size() < 10 || env.dispatch.walk_queue.size() > 25) return;
          1: begin
            if (env.dispatch.walk_queue.size() > 2) return;
            env.dispatch.walk_pattern.push_back(2);
          end
          default: if (env.cycle != env.dispatch.walk_from) return;
        endcase
        squashed.delete();
        foreach (env.dispatch.rob[i]) if (env.dispatch.rob[i].uid > outer.uid) squashed.push_back(env.dispatch.rob[i]);
        void'(release_branch(running(branches[round])));
        outer_fired = env.cycle;
        phase = 2;
      end
      2: if (take_cycle >= 0) begin
        release_holders();
        phase = 3;
      end
      default: if (outer == null) next_round();
    endcase
  endfunction

  virtual function void review(int previous);
    if (previous == inner_cycle) begin
      if (!redirected || !env.dispatch.walking) fail($sformatf("round %0d: the inner branch did not walk", round));
      inner_cycle = -1;
    end
    if (previous == outer_fired) begin
      if (!redirected) fail($sformatf("round %0d: the outer branch did not redirect", round));
      if (round % 3 == 1 && !env.dispatch.walk_done)
        fail($sformatf("round %0d: the outer redirect missed the final beat", round));
      if (outer_checkpoint) begin
        if (env.dispatch.walking) fail("the walk goes on after a redirect with a checkpoint");
        expect_take = previous + 1;
      end else if (!env.dispatch.walking) begin
        fail("the walk ended at a redirect without a checkpoint");
      end
      variants[round % 3]++;
      redirect_cycle = previous;
      outer_fired = -1;
    end
    track_walk(previous);

    // Every entry behind the outer branch is walked once after a nested walk
    if (!outer_checkpoint && take_cycle == previous)
      foreach (squashed[i])
        if (!squashed[i].walked) fail($sformatf("%s was never walked", squashed[i].describe()));
  endfunction

  virtual function void conclude();
    require("outer redirects in mid-walk", variants[0], rounds / 3);
    require("outer redirects with the final beat", variants[1], rounds / 3);
    require("outer redirects with the first beat", variants[2], rounds / 3);
    require("correct-path groups taken after the recovery", resumed, rounds);
  endfunction
endclass

class grt_tb_dir_walk_nested extends grt_tb_walk_interrupt;
  virtual function void conclude();
    super.conclude();
    require("walks carried on by an older walk", env.nested_walks, rounds);
  endfunction
endclass

class grt_tb_dir_walk_checkpoint extends grt_tb_walk_interrupt;
  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    outer_checkpoint = 1'b1;
  endfunction

  virtual function void conclude();
    super.conclude();
    require("walks ended by a restore", env.walk_restores, rounds);
  endfunction
endclass

// A walk ended by the exception flush of an older micro-op
class grt_tb_dir_walk_flush extends grt_tb_walk_directed;
  grt_tb_inst excepting[$];
  int flush_at = -1;
  int variants[3];
  bit replayed;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 9;
    knobs.min_redirects = rounds;
    knobs.min_flushes = rounds;
  endfunction

  // Round: held checkpoints, a store that excepts late, and a branch in its group that walks
  virtual function void build(grt_tb_env env);
    grt_tb_inst inst;
    for (int r = 0; r < rounds; r++) begin
      start_round(NumCheckpoints);
      pad_to(0);
      inst = store(0, 0);
      inst.force_exception = 1'b1;
      inst.latency = 100000;
      excepting.push_back(inst);
      pad_to(DecodeWidth - 1);
      branches.push_back(branch(0, 0, 1'b1, 100000));
      correct_path_tail();
    end
  endfunction

  // Release the store so that its flush comes by variant r % 3: mid-walk, with the final beat, with the first beat
  function void release_store();
    grt_tb_uop uop;
    uop = running(excepting[round]);
    excepting[round].latency = 1;
    branches[round].force_mispredict = 1'b0;
    branches[round].latency = 0;
    void'(release_branch(uop));
    flush_at = env.cycle + 1;
  endfunction

  virtual function void stimulate();
    grt_tb_uop branch_uop;
    gate();
    if (round >= rounds) return;
    case (phase)
      0: begin
        branch_uop = find(branches[round]);
        if (branch_uop == null) return;
        if (branch_uop.renamed.checkpoint_valid) fail($sformatf("%s got a checkpoint", branch_uop.describe()));
        release_holders();
        if (younger_than(branch_uop) < 40 || env.dispatch.rob[0].inst != excepting[round] ||
            running(excepting[round]) == null)
          return;
        void'(release_branch(running(branches[round])));
        fired_cycle = env.cycle;
        if (round % 3 == 2) release_store();
        phase = 1;
      end
      1: begin
        if (flush_at < 0 && env.dispatch.walking && env.cycle >= env.dispatch.walk_from) begin
          if (round % 3 == 0 && env.dispatch.walk_queue.size() >= 10 && env.dispatch.walk_queue.size() <= 25)
            release_store();
          if (round % 3 == 1 && env.dispatch.walk_queue.size() <= WalkWidth) begin
            env.dispatch.walk_pattern = '{0, WalkWidth};
            release_store();
          end
        end
        if (take_cycle >= 0) phase = 2;
      end
      default: if (replayed && find(branches[round]) == null) begin
        replayed = 1'b0;
        next_round();
      end
    endcase
  endfunction

  virtual function void review(int previous);
    if (previous == fired_cycle) begin
      if (!redirected || !env.dispatch.walking) fail($sformatf("round %0d: the branch did not walk", round));
      fired_cycle = -1;
    end
    if (previous == flush_at) begin
      if (!flushed) fail($sformatf("round %0d: no flush in the expected cycle", round));
      if (round % 3 == 1 && !env.dispatch.walk_done) fail("the flush missed the final beat");
      if (round % 3 == 2 && previous != env.dispatch.walk_from) fail("the flush missed the first beat");
      if (env.dispatch.walking) fail("the walk goes on after a flush");
      variants[round % 3]++;
      redirect_cycle = previous;
      expect_take = previous + 3;
      flush_at = -1;
    end
    if (phase == 2 && seen(branches[round]) != null) replayed = 1'b1;
    track_walk(previous);
  endfunction

  virtual function void conclude();
    require("flushes in mid-walk", variants[0], rounds / 3);
    require("flushes with the final beat", variants[1], rounds / 3);
    require("flushes with the first beat", variants[2], rounds / 3);
    require("walks ended by a flush", env.walk_flushes, rounds);
    require("correct-path groups taken three cycles after the flush", resumed, rounds);
  endfunction
endclass

// Directed test factory
function automatic grt_tb_test grt_tb_directed_test(string name);
  grt_tb_dir_chain6 chain6;
  grt_tb_dir_redirect_retire redirect_retire;
  grt_tb_dir_cross_move cross_move;
  grt_tb_dir_fp_dry fp_dry;
  grt_tb_dir_reset reset;
  grt_tb_dir_redirect_resume redirect_resume;
  grt_tb_dir_flush_resume flush_resume;
  grt_tb_dir_back_to_back back_to_back;
  grt_tb_dir_stall_departed stall_departed;
  grt_tb_dir_int_dry int_dry;
  grt_tb_dir_split_withdraw split_withdraw;
  grt_tb_dir_checkpoint_reuse checkpoint_reuse;
  grt_tb_dir_branch_dense branch_dense;
  grt_tb_dir_split_payload split_payload;
  grt_tb_dir_move_forms move_forms;
  grt_tb_dir_elim_consumer elim_consumer;
  grt_tb_dir_shared_root shared_root;
  grt_tb_dir_elim_saturate elim_saturate;
  grt_tb_dir_elim_queue_full elim_queue_full;
  grt_tb_dir_elim_retire_release elim_retire_release;
  grt_tb_dir_walk_empty walk_empty;
  grt_tb_dir_walk_full walk_full;
  grt_tb_perf_walk perf_walk;
  grt_tb_dir_walk_nested walk_nested;
  grt_tb_dir_walk_checkpoint walk_checkpoint;
  grt_tb_dir_walk_flush walk_flush;
  case (name)
    "dir_chain6": begin
      chain6 = new();
      return chain6;
    end
    "dir_redirect_retire": begin
      redirect_retire = new();
      return redirect_retire;
    end
    "dir_cross_move": begin
      cross_move = new();
      return cross_move;
    end
    "dir_fp_dry": begin
      fp_dry = new();
      return fp_dry;
    end
    "dir_reset": begin
      reset = new();
      return reset;
    end
    "dir_redirect_resume": begin
      redirect_resume = new();
      return redirect_resume;
    end
    "dir_flush_resume": begin
      flush_resume = new();
      return flush_resume;
    end
    "dir_back_to_back": begin
      back_to_back = new();
      return back_to_back;
    end
    "dir_stall_departed": begin
      stall_departed = new();
      return stall_departed;
    end
    "dir_int_dry": begin
      int_dry = new();
      return int_dry;
    end
    "dir_split_withdraw": begin
      split_withdraw = new();
      return split_withdraw;
    end
    "dir_checkpoint_reuse": begin
      checkpoint_reuse = new();
      return checkpoint_reuse;
    end
    "dir_branch_dense": begin
      branch_dense = new();
      return branch_dense;
    end
    "dir_split_payload": begin
      split_payload = new();
      return split_payload;
    end
    "dir_move_forms": begin
      move_forms = new();
      return move_forms;
    end
    "dir_elim_consumer": begin
      elim_consumer = new();
      return elim_consumer;
    end
    "dir_shared_root": begin
      shared_root = new();
      return shared_root;
    end
    "dir_elim_saturate": begin
      elim_saturate = new();
      return elim_saturate;
    end
    "dir_elim_queue_full": begin
      elim_queue_full = new();
      return elim_queue_full;
    end
    "dir_elim_retire_release": begin
      elim_retire_release = new();
      return elim_retire_release;
    end
    "dir_walk_empty": begin
      walk_empty = new();
      return walk_empty;
    end
    "dir_walk_full": begin
      walk_full = new();
      return walk_full;
    end
    "perf_walk": begin
      perf_walk = new();
      return perf_walk;
    end
    "dir_walk_nested": begin
      walk_nested = new();
      return walk_nested;
    end
    "dir_walk_checkpoint": begin
      walk_checkpoint = new();
      return walk_checkpoint;
    end
    "dir_walk_flush": begin
      walk_flush = new();
      return walk_flush;
    end
    default: return null;
  endcase
endfunction
