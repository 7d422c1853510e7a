// Pairing testbench package

package grt_pair_pkg;
  import grt_pkg::*;
  import grt_tb_pkg::*;
  import grt_sched_pkg::*;
  import grt_sched_tb_pkg::*;

  typedef class grt_pair_env;

  `include "grt_pair_inst.svh"
  `include "grt_pair_tests.svh"
  `include "grt_pair_link.svh"
  `include "grt_pair_env.svh"
  `include "grt_pair_create.svh"
endpackage
