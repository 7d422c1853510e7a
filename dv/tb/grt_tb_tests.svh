// Tests

class grt_tb_test;
  // Set the knobs before the components are built
  virtual function void configure(grt_tb_knobs knobs);
  endfunction

  // Load scripts once the components exist
  virtual function void setup(grt_tb_env env);
  endfunction

  // Run before the inputs of every cycle are driven
  virtual function void cycle(grt_tb_env env);
  endfunction

  // Check measurements at the end
  virtual function void finish(grt_tb_env env);
  endfunction
endclass

class grt_tb_random_int extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 1;
    knobs.cycles = 20000;
    knobs.wrong_mispredict_rate = 150;
    knobs.min_redirects = 20;
    knobs.min_flushes = 20;
    knobs.min_wrong_redirects = 80;
    knobs.min_nested_walks = 20;
    knobs.min_walk_restores = 10;
  endfunction
endclass

class grt_tb_random_mix extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 2;
    knobs.cycles = 20000;
    knobs.mix_weight = '{25, 8, 5, 5, 3, 8, 6, 8, 6, 12, 2, 2};
    knobs.fma_burst_rate = 15;
    knobs.wrong_mispredict_rate = 150;
    knobs.min_redirects = 20;
    knobs.min_flushes = 20;
    knobs.min_splits = 50;
    knobs.min_wrong_redirects = 40;
    knobs.min_nested_walks = 4;
    knobs.min_walk_restores = 6;
  endfunction
endclass

class grt_tb_random_fp extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 3;
    knobs.cycles = 20000;
    knobs.mix_weight = '{4, 2, 1, 8, 3, 25, 30, 5, 4, 5, 0, 0};
    knobs.fma_burst_rate = 10;
    knobs.latency_min = 4;
    knobs.latency_max = 20;
    knobs.retire_max = 4;
    knobs.retire_idle_rate = 300;
    knobs.wrong_mispredict_rate = 200;
    knobs.min_redirects = 5;
    knobs.min_flushes = 5;
    knobs.min_fp_stalls = 200;
    knobs.min_wrong_redirects = 4;
  endfunction
endclass

class grt_tb_random_reset extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 4;
    knobs.cycles = 20000;
    knobs.mix_weight = '{25, 8, 5, 5, 3, 8, 6, 8, 6, 12, 2, 2};
    knobs.fma_burst_rate = 10;
    knobs.reset_interval = 1200;
    knobs.reset_cycles_max = 5;
    knobs.reset_garbage = 1'b1;
    knobs.wrong_mispredict_rate = 150;
    knobs.min_resets = 10;
    knobs.min_redirects = 10;
    knobs.min_flushes = 10;
    knobs.min_wrong_redirects = 48;
    knobs.min_nested_walks = 4;
    knobs.min_walk_restores = 8;
  endfunction
endclass

class grt_tb_random_moves extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 7;
    knobs.cycles = 20000;
    knobs.mix_weight = '{20, 6, 4, 4, 2, 8, 3, 4, 30, 12, 2, 2};
    knobs.move_form_weight = '{6, 1, 1, 1, 5, 1};
    knobs.move_chain_rate = 350;
    knobs.move_shared_rate = 250;
    knobs.mispredict_rate = 60;
    knobs.wrong_mispredict_rate = 200;
    knobs.exception_rate = 3;
    knobs.dispatch_ready_rate = 750;
    knobs.retire_max = 6;
    knobs.retire_idle_rate = 150;
    knobs.branch_latency_min = 5;
    knobs.branch_latency_max = 40;
    knobs.min_redirects = 20;
    knobs.min_walks = 50;
    knobs.min_walk_flushes = 3;
    knobs.min_flushes = 30;
    knobs.min_eliminated = 4000;
    knobs.min_count_fallbacks = 600;
    knobs.min_queue_fallbacks = 600;
    knobs.min_shared_releases = 2000;
    knobs.min_wrong_redirects = 70;
    knobs.min_nested_walks = 10;
    knobs.min_walk_restores = 7;
  endfunction
endclass

class grt_tb_random_walk extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 8;
    knobs.cycles = 20000;
    knobs.mix_weight = '{30, 8, 5, 4, 2, 8, 3, 4, 10, 15, 2, 3};
    knobs.move_chain_rate = 200;
    knobs.move_shared_rate = 100;
    knobs.mispredict_rate = 80;
    knobs.wrong_mispredict_rate = 200;
    knobs.exception_rate = 8;
    knobs.branch_latency_min = 40;
    knobs.branch_latency_max = 150;
    knobs.walk_idle_rate = 300;
    knobs.min_redirects = 150;
    knobs.min_walks = 90;
    knobs.min_walk_flushes = 5;
    knobs.min_flushes = 20;
    knobs.min_eliminated = 1000;
    knobs.min_wrong_redirects = 100;
    knobs.min_nested_walks = 38;
    knobs.min_walk_restores = 9;
    knobs.min_walked_redirected = 50;
  endfunction

  // Most mispredicts must walk
  virtual function void finish(grt_tb_env env);
    $display("walks %0d of %0d redirects, %0d entries walked, walk resume %0d cycles after done",
             env.walks, env.redirects, env.walked, env.resume_max[2]);
    if (env.walks * 2 <= env.redirects)
      grt_tb_log::error($sformatf("only %0d of %0d redirects walked", env.walks, env.redirects));
    if (env.walked_eliminated == 0 || env.walked_checkpoints == 0)
      grt_tb_log::error($sformatf("walked %0d eliminated moves and %0d checkpoints", env.walked_eliminated,
                                  env.walked_checkpoints));
  endfunction
endclass

// Vector-heavy mix that runs the vector free list dry and splits groups on vector lookups
class grt_tb_random_vector extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    if (!VectorBuild) grt_tb_log::error("random_vector runs only in the vector build");
    knobs.seed = 11;
    knobs.cycles = 30000;
    knobs.mix_weight = '{20, 6, 4, 3, 2, 5, 3, 4, 6, 10, 2, 2};
    knobs.vector_rate = 350;
    knobs.vector_mix_weight = '{10, 4, 5, 4, 5, 3, 2, 2};
    knobs.vector_mask_rate = 350;
    knobs.vector_burst_rate = 20;
    knobs.latency_max = 12;
    knobs.branch_latency_min = 10;
    knobs.branch_latency_max = 60;
    knobs.min_redirects = 50;
    knobs.min_flushes = 30;
    knobs.min_walks = 30;
    knobs.min_vector_stalls = 500;
    knobs.min_vector_splits = 400;
    knobs.min_four_sources = 3000;
    knobs.min_masked_memory = 500;
    knobs.min_indexed_memory = 400;
    knobs.min_vector_scalar = 1500;
  endfunction
endclass

// Wrong-path mispredicts resolve ahead of a slow correct-path one and are recovered inside each other
class grt_tb_random_nested extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 9;
    knobs.cycles = 20000;
    knobs.mix_weight = '{30, 8, 5, 4, 2, 8, 3, 4, 10, 15, 2, 3};
    knobs.move_chain_rate = 200;
    knobs.move_shared_rate = 100;
    knobs.mispredict_rate = 80;
    knobs.wrong_mispredict_rate = 300;
    knobs.mispredict_latency_min = 20;
    knobs.mispredict_latency_max = 60;
    knobs.exception_rate = 12;
    knobs.branch_latency_min = 20;
    knobs.branch_latency_max = 80;
    knobs.walk_beat_max = 4;
    knobs.walk_idle_rate = 300;
    knobs.min_redirects = 350;
    knobs.min_flushes = 50;
    knobs.min_walks = 200;
    knobs.min_eliminated = 1000;
    knobs.min_wrong_redirects = 250;
    knobs.min_nested_walks = 70;
    knobs.min_walk_restores = 30;
    knobs.min_walk_flushes = 25;
    knobs.min_walked_uncheckpointed = 1000;
    knobs.min_walked_redirected = 80;
    knobs.min_walked_restored = 8;
  endfunction
endclass

class grt_tb_perf_int extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 5;
    knobs.cycles = 12000;
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 1};
    knobs.bubble_rate = 0;
    knobs.mix_weight = '{48, 22, 10, 0, 0, 0, 0, 0, 3, 15, 1, 1};
    knobs.vector_rate = 0;
    knobs.int_source_weight = '{1, 6, 4};
    knobs.x0_source_rate = 20;
    knobs.x0_dest_rate = 5;
    knobs.hot_register_rate = 200;
    knobs.mispredict_rate = 0;
    knobs.exception_rate = 0;
    knobs.dispatch_ready_rate = 1000;
    knobs.retire_idle_rate = 0;
    knobs.retire_min = RetireWidth;
    knobs.latency_min = 1;
    knobs.latency_max = 4;
    knobs.wakeup_stall_rate = 0;
    knobs.resolve_stall_rate = 0;
    knobs.throughput_start = 1000;
    knobs.throughput_min = 5.7;
  endfunction

  virtual function void finish(grt_tb_env env);
    real measured;
    measured = env.throughput();
    $display("throughput %.3f uops/cycle over %0d cycles", measured, env.cycle - env.knobs.throughput_start);
    if (measured < env.knobs.throughput_min)
      grt_tb_log::error($sformatf("throughput %.3f is below %.1f", measured, env.knobs.throughput_min));
  endfunction
endclass

class grt_tb_perf_redirect extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 6;
    knobs.cycles = 20000;
    knobs.bubble_rate = 0;
    knobs.mispredict_rate = 150;
    knobs.exception_rate = 5;
    knobs.dispatch_ready_rate = 1000;
    knobs.latency_max = 8;
    knobs.redirect_resume_max = 2;
    knobs.flush_resume_max = 3;
    knobs.walk_resume_max = 1;
    knobs.min_redirects = 100;
    knobs.min_flushes = 50;
  endfunction

  virtual function void finish(grt_tb_env env);
    $display("redirect resume %0d cycles (%0d redirects measured)", env.resume_max[0], env.resume_count[0]);
    $display("flush resume %0d cycles (%0d flushes measured)", env.resume_max[1], env.resume_count[1]);
    $display("walk resume %0d cycles after done (%0d walks measured)", env.resume_max[2], env.resume_count[2]);
    if (env.resume_count[0] == 0 || env.resume_count[1] == 0 || env.resume_count[2] == 0)
      grt_tb_log::error("no recovery was measured");
    if (env.resume_max[2] > env.knobs.walk_resume_max)
      grt_tb_log::error($sformatf("walk resume %0d cycles after done is above %0d", env.resume_max[2],
                                  env.knobs.walk_resume_max));
    if (env.resume_max[0] > env.knobs.redirect_resume_max)
      grt_tb_log::error($sformatf("redirect resume %0d cycles is above %0d", env.resume_max[0],
                                  env.knobs.redirect_resume_max));
    if (env.resume_max[1] > env.knobs.flush_resume_max)
      grt_tb_log::error($sformatf("flush resume %0d cycles is above %0d", env.resume_max[1],
                                  env.knobs.flush_resume_max));
  endfunction
endclass

// Correct path from the trace in +trace_file
class grt_tb_replay extends grt_tb_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 9;
    void'($value$plusargs("trace_file=%s", knobs.trace_file));
  endfunction

  // Allow far more cycles than the trace needs, so that the watchdog finds a hang first
  virtual function void setup(grt_tb_env env);
    if (env.stream.trace == null) grt_tb_log::error("no trace given, run with +trace_file=PATH");
    env.knobs.cycles = 20000 + 50 * env.stream.trace.entries.size();
  endfunction

  virtual function void finish(grt_tb_env env);
    $display("retired %0d of %0d trace entries", env.stream.retired_end, env.stream.trace.entries.size());
    if (!env.stream.trace_retired())
      grt_tb_log::error($sformatf("cycle limit reached%s", env.stream.trace_progress()));
  endfunction
endclass

class grt_tb_replay_perf extends grt_tb_replay;
  virtual function void configure(grt_tb_knobs knobs);
    super.configure(knobs);
    knobs.seed = 10;
    knobs.group_size_weight = '{0, 0, 0, 0, 0, 1};
    knobs.bubble_rate = 0;
    knobs.mispredict_rate = 0;
    knobs.exception_rate = 0;
    knobs.dispatch_ready_rate = 1000;
    knobs.retire_idle_rate = 0;
    knobs.retire_min = RetireWidth;
    knobs.latency_min = 1;
    knobs.latency_max = 4;
    knobs.wakeup_stall_rate = 0;
    knobs.resolve_stall_rate = 0;
  endfunction

  // Count from the first take to the last, without the cycles that S2 waits for free tags or dispatch
  virtual function void finish(grt_tb_env env);
    int span;
    int cycles;
    super.finish(env);
    span = env.last_take_cycle - env.first_take_cycle + 1;
    cycles = span - env.held_at_last_take;
    if (env.taken != env.stream.trace.entries.size())
      grt_tb_log::error($sformatf("%0d micro-ops taken for %0d trace entries", env.taken,
                                  env.stream.trace.entries.size()));
    $display("throughput %.2f uops/cycle %0d uops %0d cycles", real'(env.taken) / real'(cycles), env.taken, cycles);
    $display("over every cycle %.2f uops/cycle in %0d cycles, %0d of them waiting for free tags or dispatch",
             real'(env.taken) / real'(span), span, env.held_at_last_take);
  endfunction
endclass

// Build a test by name, with its default seed unless one is given
function automatic grt_tb_env grt_tb_create(string name, int unsigned seed, bit seed_given);
  grt_tb_random_int random_int;
  grt_tb_random_mix random_mix;
  grt_tb_random_fp random_fp;
  grt_tb_random_reset random_reset;
  grt_tb_random_moves random_moves;
  grt_tb_random_walk random_walk;
  grt_tb_random_vector random_vector;
  grt_tb_random_nested random_nested;
  grt_tb_perf_int perf_int;
  grt_tb_perf_redirect perf_redirect;
  grt_tb_replay replay;
  grt_tb_replay_perf replay_perf;
  grt_tb_test test;
  grt_tb_knobs knobs;
  grt_tb_env env;
  case (name)
    "random_int": begin
      random_int = new();
      test = random_int;
    end
    "random_mix": begin
      random_mix = new();
      test = random_mix;
    end
    "random_fp": begin
      random_fp = new();
      test = random_fp;
    end
    "random_reset": begin
      random_reset = new();
      test = random_reset;
    end
    "random_moves": begin
      random_moves = new();
      test = random_moves;
    end
    "random_walk": begin
      random_walk = new();
      test = random_walk;
    end
    "random_vector": begin
      random_vector = new();
      test = random_vector;
    end
    "random_nested": begin
      random_nested = new();
      test = random_nested;
    end
    "perf_int": begin
      perf_int = new();
      test = perf_int;
    end
    "perf_redirect": begin
      perf_redirect = new();
      test = perf_redirect;
    end
    "replay": begin
      replay = new();
      test = replay;
    end
    "replay_perf": begin
      replay_perf = new();
      test = replay_perf;
    end
    default: begin
      test = grt_tb_directed_test(name);
      if (test == null) return null;
    end
  endcase
  knobs = new();
  test.configure(knobs);
  knobs.test_name = name;
  if (seed_given) knobs.seed = seed;
  env = new(test, knobs);
  return env;
endfunction
