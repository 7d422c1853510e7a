// Directed tests of the walk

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

