// Directed tests of recovery, splits and checkpoints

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
    int need[NumDomains];
    bit tags;
    need = '{default: 0};
    foreach (env.dispatch.stage2[i])
      if (grt_tb_renamed(env.dispatch.stage2[i].inst.decode.dest))
        need[int'(env.dispatch.stage2[i].inst.decode.dest.domain)]++;
    tags = 1'b1;
    for (int d = 0; d < NumDomains; d++) tags &= env.model.available(d) >= need[d];
    return tags && env.knobs.rob_entries - env.dispatch.rob.size() - env.dispatch.stage3.size() >= DecodeWidth;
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
  bit written[NumDomains][32];
  grt_tb_part resume_part;
  int resumed;
  int restored_sources;
  int killed_groups;

  // Note squashed writes
  function void note_squashed();
    for (int d = 0; d < NumDomains; d++) for (int r = 0; r < 32; r++) written[d][r] = 1'b0;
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


// Restores of a checkpoint in slot 1 whose later slots write one register twice
class grt_tb_dir_restore_repeat extends grt_tb_resume;
  int rounds = 18;
  grt_tb_inst writers[$];
  grt_tb_inst branches[$];
  grt_tb_inst readers[$];
  grt_tb_inst wrong_entries[$];
  grt_tb_uop writer_uop;
  int round;
  bit loaded;
  int wait_cycles;
  int fired_cycle = -1;
  int slot1_checkpoints;
  int restored_checks;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 250;
    knobs.min_redirects = rounds;
  endfunction

  // Domain of register 5 in a round: integer, FP, or integer with FP writes after the branch
  function bit fp_round(int r);
    return r % 3 == 1;
  endfunction

  // Round: a writer of register 5, the branch in slot 1, and wrong-path slots 2 to 5 that write
  // register 5 in slots 2 and 4. The correct path resumes in slot 0 after the branch, so every
  // round is two whole groups long.
  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      writers.push_back(write(fp_round(r), 5, 1));
      branches.push_back(branch(1, 2, 1'b1, 100000));
      readers.push_back(add(7, 5, 6));
      readers.push_back(fadd(7, 5, 6));
      void'(add(8, 6, 5));
      void'(fadd(8, 6, 5));
      void'(write(fp_round(r), 9, 5));
      void'(addi(10, 6));
      for (int i = 0; i < DecodeWidth; i++) void'(addi(1 + i, 1 + (i + 1) % 6));
      if (r % 3 == 2) begin
        wrong_entries.push_back(wrong(addi(5, 6)));
        wrong_entries.push_back(wrong(fadd(5, 6, 6)));
        wrong_entries.push_back(wrong(addi(5, 5)));
        wrong_entries.push_back(wrong(fadd(5, 5, 6)));
      end else begin
        wrong_entries.push_back(wrong(write(fp_round(r), 5, 6)));
        wrong_entries.push_back(wrong(write(fp_round(r), 6, 5)));
        wrong_entries.push_back(wrong(write(fp_round(r), 5, 6)));
        wrong_entries.push_back(wrong(write(fp_round(r), 6, 6)));
      end
    end
    env.stream.wrong_script.delete();
  endfunction

  // Load the round's wrong path, and fire the branch after one to seven cycles
  virtual function void stimulate();
    grt_tb_uop uop;
    if (round < rounds && !loaded && !env.decoder.wrong_path) begin
      env.stream.wrong_script.delete();
      for (int i = 0; i < 4; i++) env.stream.wrong_script.push_back(wrong_entries[4 * round + i]);
      loaded = 1'b1;
    end
    if (round >= rounds || fired_cycle >= 0) return;
    uop = running(branches[round]);
    if (uop == null) return;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    wait_cycles++;
    if (wait_cycles < 1 + 2 * (round % 4)) return;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    wait_cycles = 0;
    round++;
    loaded = 1'b0;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    grt_domain_e domain;
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      recovery_cycle = previous;
      expect_take = previous + 1;
      resume_pos = branches[round - 1].pos + 1;
      note_squashed();
      fired_cycle = -1;
    end
    check_resume(previous);

    // Check the branch group and the restored register
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (round < rounds && uop.inst == writers[round]) writer_uop = uop;
      if (round < rounds && uop.inst == branches[round]) begin
        if (uop.slot != 1 || !uop.renamed.checkpoint_valid)
          fail($sformatf("%s in slot %0d, checkpoint %b", uop.describe(), uop.slot,
                         uop.renamed.checkpoint_valid));
        slot1_checkpoints++;
      end
      if (round == 0 || writer_uop == null) continue;
      if (uop.inst != readers[2 * round - 2] && uop.inst != readers[2 * round - 1]) continue;
      domain = fp_round(round - 1) ? GRT_DOMAIN_FP : GRT_DOMAIN_INT;
      for (int k = 0; k < NumSources; k++)
        if (grt_tb_renamed(uop.inst.decode.src[k]) && uop.inst.decode.src[k].domain == domain &&
            uop.inst.decode.src[k].index == 5) begin
          if (uop.renamed.src[k].tag != writer_uop.renamed.dest.tag)
            fail($sformatf("%s: register 5 restored to tag %0d, expected tag %0d of %s", uop.describe(),
                           uop.renamed.src[k].tag, writer_uop.renamed.dest.tag, writer_uop.describe()));
          restored_checks++;
        end
    end
  endfunction

  virtual function void conclude();
    require("branches with a checkpoint in slot 1", slot1_checkpoints, rounds);
    require("groups taken one cycle after a redirect", resumed, rounds);
    require("restored register 5 read by the first correct-path group", restored_checks, rounds);
    require("resumed sources the wrong path had overwritten", restored_sources, 2 * rounds);
  endfunction
endclass

// Restores of a checkpoint held by the first part of a split FMA group
class grt_tb_dir_split_checkpoint extends grt_tb_resume;
  int rounds = 16;
  grt_tb_inst writers[$];
  grt_tb_inst branches[$];
  grt_tb_inst readers[$];
  grt_tb_inst wrong_entries[$];
  grt_tb_uop writer_uop;
  int round;
  bit loaded;
  int wait_cycles;
  int fired_cycle = -1;
  int first_parts;
  int second_part_kills;
  int second_part_presented;
  int restored_checks;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.cycles = 1500;
    knobs.progress_interval = 250;
    knobs.hot_register_rate = 0;
    knobs.min_redirects = rounds;
    knobs.min_splits = rounds;
  endfunction

  // Round: an FMA that writes f12, the branch in slot 1, and three wrong-path FMAs that fill the
  // twelve FP lookups, so that the FMA in slot 5 writes f12 again in a second part. Every round
  // is two whole groups long, as the correct path resumes in slot 0 after the branch.
  virtual function void build(grt_tb_env env);
    for (int r = 0; r < rounds; r++) begin
      writers.push_back(fma(12, 1, 2, 3));
      branches.push_back(branch(1, 2, 1'b1, 100000));
      readers.push_back(fma(14, 12, 10, 11));
      void'(fadd(15, 12, 11));
      for (int i = 0; i < DecodeWidth + 4; i++) void'(addi(1 + i % 6, 1 + (i + 1) % 6));
      wrong_entries.push_back(wrong(fma(10, 12, 4, 5)));
      wrong_entries.push_back(wrong(fma(11, 10, 6, 7)));
      wrong_entries.push_back(wrong(fma(10, 11, 8, 9)));
      wrong_entries.push_back(wrong(fma(12, 10, 11, 13)));
    end
    env.stream.wrong_script.delete();
  endfunction

  function bit second_part_waits();
    return env.dispatch.stage2.size() == 1 && env.dispatch.stage2[0].slot == DecodeWidth - 1 &&
           env.dispatch.stage2[0].wrong_path;
  endfunction

  // Fire at once with the second part held in S2 in odd rounds, and after it left S2 in even ones
  virtual function void stimulate();
    grt_tb_uop uop;
    if (round < rounds && !loaded && !env.decoder.wrong_path) begin
      env.stream.wrong_script.delete();
      for (int i = 0; i < 4; i++) env.stream.wrong_script.push_back(wrong_entries[4 * round + i]);
      loaded = 1'b1;
    end
    if (round >= rounds || fired_cycle >= 0) return;
    if (round % 2 == 1 && second_part_waits()) force_ready(1'b0);
    uop = running(branches[round]);
    if (uop == null) return;
    if (!uop.renamed.checkpoint_valid) fail($sformatf("%s got no checkpoint", uop.describe()));
    wait_cycles++;
    if (round % 2 == 1 && !second_part_waits()) fail("the second part is not held in S2 at the redirect");
    if (round % 2 == 0 && wait_cycles < 4) return;
    void'(release_branch(uop));
    fired_cycle = env.cycle;
    wait_cycles = 0;
    round++;
    loaded = 1'b0;
  endfunction

  virtual function void review(int previous);
    grt_tb_uop uop;
    if (previous == fired_cycle) begin
      if (!redirected) fail("the branch did not redirect");
      if (stage2_seen.size() == 1 && stage2_seen[0].slot == DecodeWidth - 1) second_part_kills++;
      recovery_cycle = previous;
      expect_take = previous + 1;
      resume_pos = branches[round - 1].pos + 1;
      note_squashed();
      fired_cycle = -1;
    end
    check_resume(previous);

    // Count first parts that take the checkpoint
    if (round < rounds && env.ports.take == 6'b011111 && env.dispatch.stage2.size() == DecodeWidth - 1 &&
        env.dispatch.stage2[1].inst == branches[round])
      first_parts++;

    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (round < rounds && uop.inst == writers[round]) writer_uop = uop;
      if (round < rounds && uop.inst == branches[round] && !uop.renamed.checkpoint_valid)
        fail($sformatf("%s got no checkpoint", uop.describe()));
      if (uop.wrong_path && uop.slot == DecodeWidth - 1 && uop.inst.decode.dest.domain == GRT_DOMAIN_FP &&
          uop.inst.decode.dest.index == 12)
        second_part_presented++;

      // Check the restored f12
      if (round == 0 || writer_uop == null || uop.inst != readers[round - 1]) continue;
      if (uop.renamed.src[0].tag != writer_uop.renamed.dest.tag)
        fail($sformatf("%s: f12 restored to tag %0d, expected tag %0d of %s", uop.describe(),
                       uop.renamed.src[0].tag, writer_uop.renamed.dest.tag, writer_uop.describe()));
      restored_checks++;
    end
  endfunction

  virtual function void conclude();
    require("first parts taken with the checkpoint", first_parts, rounds);
    require("redirects that dropped the second part in S2", second_part_kills, rounds / 2);
    require("second parts presented before the redirect", second_part_presented, rounds / 2);
    require("groups taken one cycle after a redirect", resumed, rounds);
    require("restored f12 read by the first correct-path group", restored_checks, rounds);
  endfunction
endclass

// Restores in the cycle of a walk beat, of a checkpoint in slot 1 whose later slots the beat writes too
class grt_tb_dir_restore_walk extends grt_tb_walk_directed;
  grt_tb_inst writers[$];
  grt_tb_inst readers[$];
  grt_tb_inst inner[$];
  grt_tb_uop writer_uop;
  grt_tb_uop inner_uop;
  int inner_cycle = -1;
  int outer_fired = -1;
  int variants[3];
  int shared_beats;
  int restored_checks;

  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    rounds = 9;
    knobs.cycles = 4000;
    knobs.clear_mix();
    knobs.weight(GRT_TB_ALU, 1);
    knobs.min_redirects = 2 * rounds;
    knobs.min_walk_restores = rounds;
  endfunction

  // Pad to a slot, counting from the first group after the last branch
  function void pad_from(int base, int slot);
    while ((env.stream.script.size() - base) % DecodeWidth != slot) void'(addi(28 + env.stream.script.size() % 4, 28));
  endfunction

  // Round: held checkpoints, a writer of x20, the outer branch in slot 1, and a wrong path that
  // writes x20 to x22 only, with the inner branch eleven entries in
  virtual function void build(grt_tb_env env);
    int base;
    wrong_count = 4 + 8 * DecodeWidth;
    base = 0;
    for (int r = 0; r < rounds; r++) begin
      pad_from(base, 0);
      round_start.push_back(env.stream.script.size());
      holder_count.push_back(NumCheckpoints - 1);
      for (int i = 0; i < NumCheckpoints - 1; i++) holders.push_back(holder());
      pad_from(base, 0);
      writers.push_back(addi(20, 1));
      branches.push_back(branch(0, 0, 1'b1, 100000));
      base = env.stream.script.size();
      readers.push_back(add(1, 20, 21));
      void'(add(2, 22, 23));
      void'(add(3, 20, 22));
      void'(add(4, 21, 23));
      void'(addi(5, 20));
      void'(addi(6, 21));
      correct_path_tail();
      wrong_entries.push_back(wrong(addi(20, 21)));
      wrong_entries.push_back(wrong(addi(21, 20)));
      wrong_entries.push_back(wrong(addi(20, 22)));
      wrong_entries.push_back(wrong(addi(22, 20)));
      for (int i = 0; i < 8 * DecodeWidth; i++) begin
        if (i == DecodeWidth) begin
          inner.push_back(wrong(holder()));
          wrong_entries.push_back(inner[r]);
        end else begin
          wrong_entries.push_back(wrong(addi(20 + i % 3, 20 + (i + 1) % 3)));
        end
      end
    end
    env.stream.wrong_script.delete();
  endfunction

  // Fire the inner branch, then the outer one by variant r % 3: mid-walk, with the final beat, with the first beat
  virtual function void stimulate();
    grt_tb_uop outer;
    gate();
    if (round >= rounds) return;
    if (env.decoder.wrong_path && env.stream.wrong_script.size() == 0 && env.decoder.group.size() == 0)
      stop_decode();
    outer = find(branches[round]);
    case (phase)
      0: begin
        inner_uop = running(inner[round]);
        if (outer != null && (!outer.renamed.checkpoint_valid || outer.slot != 1))
          fail($sformatf("%s: slot %0d, checkpoint %b", outer.describe(), outer.slot, outer.renamed.checkpoint_valid));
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
          1: if (env.dispatch.walk_queue.size() > 2) return;
          default: if (env.cycle != env.dispatch.walk_from) return;
        endcase
        env.dispatch.walk_pattern.push_back(2);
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
    grt_tb_uop uop;
    bit shared;
    if (previous == inner_cycle) begin
      if (!redirected || !env.dispatch.walking) fail($sformatf("round %0d: the inner branch did not walk", round));
      inner_cycle = -1;
    end
    if (previous == outer_fired) begin
      if (!redirected) fail($sformatf("round %0d: the outer branch did not redirect", round));
      if (env.dispatch.walking) fail("the walk goes on after a redirect with a checkpoint");
      if (env.dispatch.walk_beat.size() == 0) fail($sformatf("round %0d: no walk beat with the restore", round));
      if (round % 3 == 1 && !env.dispatch.walk_done)
        fail($sformatf("round %0d: the restore missed the final beat", round));
      shared = 1'b0;
      foreach (env.dispatch.walk_beat[i])
        if (env.dispatch.walk_beat[i].renamed.dest.valid && env.dispatch.walk_beat[i].renamed.dest.index >= 20 &&
            env.dispatch.walk_beat[i].renamed.dest.index <= 22)
          shared = 1'b1;
      shared_beats += int'(shared);
      variants[round % 3]++;
      redirect_cycle = previous;
      expect_take = previous + 1;
      outer_fired = -1;
    end
    track_walk(previous);

    // Check the restored x20
    foreach (stage3_seen[i]) begin
      uop = stage3_seen[i];
      if (round < rounds && uop.inst == writers[round]) writer_uop = uop;
      if (writer_uop == null || uop.inst != readers[round]) continue;
      if (uop.renamed.src[0].tag != writer_uop.renamed.dest.tag)
        fail($sformatf("%s: x20 restored to tag %0d, expected tag %0d of %s", uop.describe(),
                       uop.renamed.src[0].tag, writer_uop.renamed.dest.tag, writer_uop.describe()));
      restored_checks++;
    end
  endfunction

  virtual function void conclude();
    require("restores in mid-walk", variants[0], rounds / 3);
    require("restores with the final beat", variants[1], rounds / 3);
    require("restores with the first beat", variants[2], rounds / 3);
    require("beats that write a register of the restored records", shared_beats, rounds);
    require("correct-path groups taken after the restore", resumed, rounds);
    require("restored x20 read by the first correct-path group", restored_checks, rounds);
  endfunction
endclass
