// Pairing tests

class grt_pair_test extends grt_tb_test;
  // Share of random-stream integer operations that run as multiplies and divides, per thousand
  int mul_rate = 0;
  int div_rate = 0;

  // Cycles to run after the trace has retired, before the queues must be empty
  int drain_cycles = 8;

  // Cycles in which S2 must have waited for the scheduler's dispatch ready alone
  int min_sched_held = 0;

  // Vector work that a test of the vector build must reach: micro-ops sent of each vector class, vector-load
  // notices, vector micro-ops dropped by a redirect or flush, and scalar micro-ops that read a V2S result
  int min_vector_class = 0;
  int min_vector_notices = 0;
  int min_vector_squashed = 0;
  int min_scalar_consumers = 0;

  // Raise the vector share of a random stream in the vector build, with its minimum counts
  function void vector_mix(grt_tb_knobs knobs);
    if (!grt_tb_pkg::VectorBuild) return;
    knobs.vector_rate = 300;
    knobs.vector_mix_weight = '{10, 4, 5, 4, 5, 4, 2, 2};
    knobs.vector_mask_rate = 350;
    knobs.vector_burst_rate = 10;
    knobs.min_four_sources = 300;
    knobs.min_masked_memory = 100;
    knobs.min_indexed_memory = 100;
    knobs.min_vector_scalar = 300;
    min_vector_class = 100;
    min_vector_notices = 200;
    min_vector_squashed = 100;
    min_scalar_consumers = 50;
  endfunction

  virtual function void configure_sched(grt_sched_tb_knobs knobs);
  endfunction
endclass

// Random stream with wrong paths, walks, flushes, load misses and dividers
class grt_pair_random extends grt_pair_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 21;
    knobs.cycles = 20000;
    knobs.mix_weight = '{25, 8, 5, 5, 3, 8, 6, 8, 6, 12, 2, 2};
    knobs.fma_burst_rate = 15;
    knobs.wrong_mispredict_rate = 150;
    knobs.dispatch_ready_rate = 950;
    knobs.min_redirects = 20;
    knobs.min_flushes = 10;
    knobs.min_walks = 10;
    knobs.min_wrong_redirects = 20;
    knobs.min_eliminated = 200;
    mul_rate = 60;
    div_rate = 15;
    vector_mix(knobs);

    // Hold the checkpoints of correct branches and mispredict more wrong-path branches in the vector build.
    // Its vector share thins out the branches, which would otherwise leave too few walks and wrong-path redirects.
    if (grt_tb_pkg::VectorBuild) begin
      knobs.branch_latency_min = 10;
      knobs.branch_latency_max = 60;
      knobs.wrong_mispredict_rate = 250;
    end
  endfunction

  virtual function void configure_sched(grt_sched_tb_knobs knobs);
    knobs.miss_rate = 120;
    knobs.retry_rate = 50;
  endfunction
endclass

// Long divides with dependents, which fill the queues and hold rename on the scheduler's dispatch ready
class grt_pair_random_full extends grt_pair_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 22;
    knobs.cycles = 20000;
    knobs.mix_weight = '{40, 6, 4, 2, 2, 6, 4, 4, 4, 8, 1, 1};
    knobs.hot_register_rate = 800;
    knobs.dispatch_ready_rate = 1000;
    knobs.min_redirects = 10;
    knobs.min_flushes = 5;
    mul_rate = 100;
    div_rate = 150;
    min_sched_held = 200;
    vector_mix(knobs);
  endfunction

  virtual function void configure_sched(grt_sched_tb_knobs knobs);
    knobs.divide_min = 20;
    knobs.divide_max = 60;
    knobs.miss_rate = 80;
  endfunction
endclass

// Correct path from the trace in +trace_file, with the rename replay's mispredicts and exceptions
class grt_pair_replay extends grt_pair_test;
  virtual function void configure(grt_tb_knobs knobs);
    knobs.seed = 9;
    knobs.dispatch_ready_rate = 1000;
    void'($value$plusargs("trace_file=%s", knobs.trace_file));
  endfunction

  virtual function void configure_sched(grt_sched_tb_knobs knobs);
    knobs.miss_rate = 60;
    knobs.retry_rate = 20;
  endfunction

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
