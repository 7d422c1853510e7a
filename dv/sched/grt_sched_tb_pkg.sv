// Scheduler testbench package

package grt_sched_tb_pkg;
  import grt_sched_pkg::*;

  typedef class grt_sched_tb_test;

  `include "grt_sched_tb_util.svh"
  `include "grt_sched_tb_knobs.svh"
  `include "grt_sched_tb_uop.svh"
  `include "grt_sched_tb_program.svh"
  `include "grt_sched_tb_dispatch.svh"
  `include "grt_sched_tb_exec.svh"
  `include "grt_sched_tb_idle.svh"
  `include "grt_sched_tb_model.svh"
  `include "grt_sched_tb_env.svh"
  `include "grt_sched_tb_tests.svh"
  `include "grt_sched_tb_directed.svh"
  `include "grt_sched_tb_cover.svh"
  `include "grt_sched_tb_vector.svh"
  `include "grt_sched_tb_create.svh"
endpackage
