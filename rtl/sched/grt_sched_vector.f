+define+GRT_VECTOR
rtl/sched/grt_sched_pkg.sv
rtl/sched/grt_sched_dispatch.sv
rtl/sched/grt_iq_age.sv
rtl/sched/grt_iq.sv
rtl/sched/grt_sched_wake.sv
rtl/sched/grt_sched_load.sv
rtl/sched/grt_sched.sv
