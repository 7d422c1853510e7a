-D FORMAL
-D GRT_SCHED_SMALL
--top grt_sched_formal_harness
grt_sched_pkg.sv
grt_sched_dispatch.sv
grt_iq_age.sv
grt_iq.sv
grt_sched_wake.sv
grt_sched_load.sv
grt_sched.sv
grt_sched_formal_pkg.sv
grt_sched_formal_harness.sv
