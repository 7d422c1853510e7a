rtl/sched/grt_sched_pkg.sv
rtl/sched/grt_sched_wake.sv
rtl/sched/grt_sched_load.sv
rtl/sched/checkers/grt_sched_wake_checker.sv
rtl/sched/checkers/grt_sched_load_checker.sv
dv/sched_unit/grt_sched_wake_tb.sv
