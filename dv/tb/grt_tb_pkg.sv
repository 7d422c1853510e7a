// Gorget-RAT testbench package

package grt_tb_pkg;
  import grt_pkg::*;

  typedef class grt_tb_test;

  `include "grt_tb_util.svh"
  `include "grt_tb_knobs.svh"
  `include "grt_tb_uop.svh"
  `include "grt_tb_trace.svh"
  `include "grt_tb_program.svh"
  `include "grt_tb_decoder.svh"
  `include "grt_tb_model.svh"
  `include "grt_tb_dispatch.svh"
  `include "grt_tb_exec.svh"
  `include "grt_tb_env.svh"
  `include "grt_tb_tests.svh"
  `include "grt_tb_directed.svh"
  `include "grt_tb_directed_pipeline.svh"
  `include "grt_tb_directed_walk.svh"
  `include "grt_tb_directed_recovery.svh"
  `include "grt_tb_directed_elim.svh"
  `include "grt_tb_directed_list.svh"
endpackage
