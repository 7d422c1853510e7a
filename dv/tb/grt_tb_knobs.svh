// Test knobs

class grt_tb_knobs;
  string test_name = "random_int";
  int unsigned seed = 1;
  int cycles = 20000;
  int progress_interval = 2000;
  int watchdog_cycles = 5000;

  // Correct path from a commit-log trace, random when empty
  string trace_file = "";

  // Decoder
  int group_size_weight[$] = '{1, 1, 1, 2, 3, 12};
  int bubble_rate = 40;
  bit junk_invalid_slots = 1'b1;
  int mispredict_rate = 40;

  // Wrong-path conditional branches and jalr marked mispredicted, per thousand
  int wrong_mispredict_rate = 0;

  // Stream mix, indexed by grt_tb_kind_e
  int mix_weight[$] = '{40, 12, 8, 0, 0, 0, 0, 0, 4, 15, 2, 2};
  int int_source_weight[$] = '{1, 5, 4};
  int x0_source_rate = 40;
  int x0_dest_rate = 30;
  int hot_register_rate = 500;
  int fma_burst_rate = 0;

  // Vector mix, in the vector build only: share of the stream and weights indexed by grt_tb_vector_e
  int vector_rate = VectorBuild ? 120 : 0;
  int vector_mix_weight[$] = '{10, 3, 4, 3, 4, 2, 2, 1};
  int vector_source_weight[$] = '{1, 4, 2};
  int vector_addressing_weight[$] = '{3, 2, 2};
  int vector_mask_rate = 250;
  int vector_burst_rate = 0;

  // Move forms, indexed by grt_tb_move_e
  int move_form_weight[$] = '{2, 1, 1, 1, 1, 0};
  int move_chain_rate = 0;
  int move_shared_rate = 0;

  // Dispatch and reorder buffer
  int rob_entries = 256;
  int dispatch_ready_rate = 850;
  int retire_min = 1;
  int retire_max = RetireWidth;
  int retire_idle_rate = 100;
  int exception_rate = 2;

  // Execution and branch unit
  int latency_min = 1;
  int latency_max = 20;
  int wakeup_stall_rate = 100;
  int resolve_stall_rate = 100;
  bit redirect_with_flush = 1'b1;

  // Correct branches with a checkpoint hold it this long, 0 for the normal latency
  int branch_latency_min = 0;
  int branch_latency_max = 0;

  // Correct-path mispredicts take this long, 0 for the normal latency
  int mispredict_latency_min = 0;
  int mispredict_latency_max = 0;

  // Walk beats of the reorder buffer
  int walk_beat_min = 1;
  int walk_beat_max = WalkWidth;
  int walk_idle_rate = 250;

  // Reset in traffic, 0 for none
  int reset_interval = 0;
  int reset_cycles_max = 4;
  bit reset_garbage = 1'b0;

  // Checks that can be relaxed by a directed test
  bit check_tag_order = 1'b1;
  bit check_take_stall = 1'b1;

  // Minimum event counts for the test to count
  int min_redirects = 0;
  int min_flushes = 0;
  int min_splits = 0;
  int min_fp_stalls = 0;
  int min_resets = 0;
  int min_walks = 0;
  int min_walk_flushes = 0;
  int min_wrong_redirects = 0;
  int min_nested_walks = 0;
  int min_walk_restores = 0;
  int min_walked_uncheckpointed = 0;
  int min_walked_redirected = 0;
  int min_walked_restored = 0;
  int min_eliminated = 0;
  int min_count_fallbacks = 0;
  int min_queue_fallbacks = 0;
  int min_shared_releases = 0;
  int min_vector_stalls = 0;
  int min_vector_splits = 0;
  int min_four_sources = 0;
  int min_masked_memory = 0;
  int min_indexed_memory = 0;
  int min_vector_scalar = 0;

  // Measurements
  int throughput_start = -1;
  real throughput_min = 0.0;
  int redirect_resume_max = 0;
  int flush_resume_max = 0;
  int walk_resume_max = 0;

  // Set a mix weight by kind
  function void weight(grt_tb_kind_e kind, int value);
    mix_weight[kind] = value;
  endfunction

  // Clear the vector share too, so that a directed mix stays exactly as given
  function void clear_mix();
    foreach (mix_weight[i]) mix_weight[i] = 0;
    vector_rate = 0;
  endfunction
endclass
