// Test table

function automatic grt_sched_tb_test grt_sched_tb_new_test(string name);
  grt_sched_tb_random_mix random_mix;
  grt_sched_tb_random_knobs random_knobs;
  grt_sched_tb_random_load random_load;
  grt_sched_tb_random_squash random_squash;
  grt_sched_tb_random_full random_full;
  grt_sched_tb_random_fp random_fp;
  grt_sched_tb_random_reset random_reset;
  grt_sched_tb_replay replay;
  grt_sched_tb_replay_perf replay_perf;
  grt_sched_tb_perf_issue perf_issue;
  grt_sched_tb_perf_wide perf_wide;
  grt_sched_tb_perf_chain perf_chain;
  grt_sched_tb_perf_load perf_load;
  grt_sched_tb_dir_alu_chain dir_alu_chain;
  grt_sched_tb_dir_mul_alu_wb dir_mul_alu_wb;
  grt_sched_tb_dir_f2i_wb3 dir_f2i_wb3;
  grt_sched_tb_dir_div_notice dir_div_notice;
  grt_sched_tb_dir_load_hit dir_load_hit;
  grt_sched_tb_dir_miss_tree dir_miss_tree;
  grt_sched_tb_dir_pointer_miss dir_pointer_miss;
  grt_sched_tb_dir_retry dir_retry;
  grt_sched_tb_dir_fill_status dir_fill_status;
  grt_sched_tb_dir_shared_fill dir_shared_fill;
  grt_sched_tb_dir_redirect_shadow dir_redirect_shadow;
  grt_sched_tb_dir_flush_delay dir_flush_delay;
  grt_sched_tb_dir_full_queue dir_full_queue;
  grt_sched_tb_dir_five_loads dir_five_loads;
  grt_sched_tb_dir_arrival_cancel dir_arrival_cancel;
  grt_sched_tb_dir_reset_dispatch dir_reset_dispatch;
  grt_sched_tb_dir_queues_full dir_queues_full;
`ifdef GRT_VECTOR
  grt_sched_tb_random_vector random_vector;
  grt_sched_tb_random_vector_squash random_vector_squash;
  grt_sched_tb_dir_vector_notice dir_vector_notice;
  grt_sched_tb_dir_vector_indexed_store dir_vector_indexed_store;
`endif
  case (name)
    "random_mix": begin random_mix = new(); return random_mix; end
    "random_knobs": begin random_knobs = new(); return random_knobs; end
    "random_load": begin random_load = new(); return random_load; end
    "random_squash": begin random_squash = new(); return random_squash; end
    "random_full": begin random_full = new(); return random_full; end
    "random_fp": begin random_fp = new(); return random_fp; end
    "random_reset": begin random_reset = new(); return random_reset; end
    "replay": begin replay = new(); return replay; end
    "replay_perf": begin replay_perf = new(); return replay_perf; end
    "perf_issue": begin perf_issue = new(); return perf_issue; end
    "perf_wide": begin perf_wide = new(); return perf_wide; end
    "perf_chain": begin perf_chain = new(); return perf_chain; end
    "perf_load": begin perf_load = new(); return perf_load; end
    "dir_alu_chain": begin dir_alu_chain = new(); return dir_alu_chain; end
    "dir_mul_alu_wb": begin dir_mul_alu_wb = new(); return dir_mul_alu_wb; end
    "dir_f2i_wb3": begin dir_f2i_wb3 = new(); return dir_f2i_wb3; end
    "dir_div_notice": begin dir_div_notice = new(); return dir_div_notice; end
    "dir_load_hit": begin dir_load_hit = new(); return dir_load_hit; end
    "dir_miss_tree": begin dir_miss_tree = new(); return dir_miss_tree; end
    "dir_pointer_miss": begin dir_pointer_miss = new(); return dir_pointer_miss; end
    "dir_retry": begin dir_retry = new(); return dir_retry; end
    "dir_fill_status": begin dir_fill_status = new(); return dir_fill_status; end
    "dir_shared_fill": begin dir_shared_fill = new(); return dir_shared_fill; end
    "dir_redirect_shadow": begin dir_redirect_shadow = new(); return dir_redirect_shadow; end
    "dir_flush_delay": begin dir_flush_delay = new(); return dir_flush_delay; end
    "dir_full_queue": begin dir_full_queue = new(); return dir_full_queue; end
    "dir_five_loads": begin dir_five_loads = new(); return dir_five_loads; end
    "dir_arrival_cancel": begin dir_arrival_cancel = new(); return dir_arrival_cancel; end
    "dir_reset_dispatch": begin dir_reset_dispatch = new(); return dir_reset_dispatch; end
    "dir_queues_full": begin dir_queues_full = new(); return dir_queues_full; end
`ifdef GRT_VECTOR
    "random_vector": begin random_vector = new(); return random_vector; end
    "random_vector_squash": begin random_vector_squash = new(); return random_vector_squash; end
    "dir_vector_notice": begin dir_vector_notice = new(); return dir_vector_notice; end
    "dir_vector_indexed_store": begin dir_vector_indexed_store = new(); return dir_vector_indexed_store; end
`endif
    default: return null;
  endcase
endfunction

// Build a test's knobs and environment
function automatic grt_sched_tb_env grt_sched_tb_create(string name, int unsigned seed, bit seed_given);
  grt_sched_tb_test test;
  grt_sched_tb_knobs knobs;
  grt_sched_tb_env env;
  string trace_file;
  test = grt_sched_tb_new_test(name);
  if (test == null) return null;
  knobs = new();
  knobs.test_name = name;
  if (seed_given) knobs.seed = seed;
  if ($value$plusargs("trace_file=%s", trace_file)) knobs.trace_file = trace_file;
  test.knobs = knobs;
  test.configure();
  env = new(test, knobs);
  return env;
endfunction
