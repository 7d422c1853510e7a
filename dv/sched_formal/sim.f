+define+GRT_SCHED_SMALL
+define+GRT_SCHED_FORMAL_TRACK
+define+GRT_SCHED_FORMAL_AGE
+define+GRT_SCHED_FORMAL_WB
+define+GRT_SCHED_FORMAL_WAKEUP
+define+GRT_SCHED_FORMAL_PROGRESS
+define+GRT_SCHED_FORMAL_LEMMAS
+define+GRT_SCHED_FORMAL_PRODUCERS
dv/sched_formal/grt_sched_formal_pkg.sv
dv/sched_formal/grt_sched_formal_harness.sv
dv/sched_formal/grt_sched_formal_sim.sv
