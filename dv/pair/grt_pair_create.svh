// Test table

function automatic grt_pair_env grt_pair_create(string name, int unsigned seed, bit seed_given);
  grt_pair_random random;
  grt_pair_random_full random_full;
  grt_pair_replay replay;
  grt_pair_test test;
  grt_tb_knobs knobs;
  grt_sched_tb_knobs sched_knobs;
  grt_pair_env env;
  case (name)
    "random": begin
      random = new();
      test = random;
    end
    "random_full": begin
      random_full = new();
      test = random_full;
    end
    "replay": begin
      replay = new();
      test = replay;
    end
    default: return null;
  endcase
  knobs = new();
  test.configure(knobs);
  knobs.test_name = name;
  if (seed_given) knobs.seed = seed;
  sched_knobs = new();
  sched_knobs.test_name = name;
  sched_knobs.seed = knobs.seed;
  test.configure_sched(sched_knobs);
  env = new(test, knobs, sched_knobs);
  return env;
endfunction
