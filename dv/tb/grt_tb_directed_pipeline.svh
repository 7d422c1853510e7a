// Directed tests of the rename pipeline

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

