rtl/sched/grt_sched_pkg.sv
rtl/sched/grt_iq_age.sv
rtl/sched/grt_iq.sv
rtl/sched/checkers/grt_iq_checker.sv
dv/sched_unit/grt_iq_tb.sv
