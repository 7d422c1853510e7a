// Test knobs

class grt_sched_tb_knobs;
  string test_name = "random_mix";
  int unsigned seed = 1;
  int uops = 4000;
  int cycles = 40000;
  int progress_interval = 2000;
  int watchdog_cycles = 3000;

  // Correct path from a commit-log trace, random when empty
  string trace_file = "";

  // Stream mix, indexed by grt_sched_class_e
  int class_weight[$] = '{40, 8, 5, 2, 2, 14, 8, 8, 3, 3, 1};
  int fp_load_rate = 300;
  int fp_store_rate = 300;
  int dest_branch_rate = 300;
  int second_source_rate = 700;
  int third_source_rate = 500;

  // Registers that random sources read and destinations write, the others never
  int source_registers = ArchRegisters;
  int dest_first = 0;

  // Dependency distance: a source reads the destination of an older micro-op this far back
  int dependent_rate = 600;
  int distance_min = 1;
  int distance_max = 8;

  // Dispatch
  int group_size_weight[$] = '{0, 1, 1, 1, 1, 2, 8};
  int bubble_rate = 50;
  int hole_rate = 50;
  int rob_skip_rate = 20;
  int empty_group_rate = 10;

  // Load pipe, rates per thousand of executed loads
  int miss_rate = 100;
  int retry_rate = 40;
  int fill_min = 0;
  int fill_max = 30;
  int fill_share_rate = 300;
  int squashed_status_rate = 500;
  int stray_status_rate = 10;

  // Dividers
  int divide_min = 1;
  int divide_max = 24;

  // Vector operands, and the vector load unit's cycles from select to notice
  int accumulator_rate = 300;
  int masked_rate = 200;
  int vector_scalar_rate = 400;
  int fp_scalar_rate = 300;
  int stride_rate = 300;
  int index_rate = 200;
  int vector_load_min = 1;
  int vector_load_max = 30;

  // Branch unit and reorder buffer
  int mispredict_rate = 30;
  int exception_rate = 3;
  int retire_width = 8;
  int retire_idle_rate = 100;

  // Reset in mid-traffic, 0 for none
  int reset_interval = 0;
  int reset_cycles_max = 4;

  // Scheduler model checks of select order and idle ports
  bit check_order = 1'b1;

  // Cause of every idle issue slot, counted by the measurement tests
  bit count_idle;

  function void clear_mix();
    class_weight = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
  endfunction

  function void quiet();
    miss_rate = 0;
    retry_rate = 0;
    mispredict_rate = 0;
    exception_rate = 0;
    bubble_rate = 0;
    hole_rate = 0;
    rob_skip_rate = 0;
    empty_group_rate = 0;
    stray_status_rate = 0;
  endfunction
endclass
