rtl/sched/checkers/grt_sched_dispatch_checker.sv
rtl/sched/checkers/grt_iq_checker.sv
rtl/sched/checkers/grt_sched_wake_checker.sv
rtl/sched/checkers/grt_sched_load_checker.sv
rtl/sched/checkers/grt_sched_checker.sv
rtl/sched/checkers/grt_sched_cover.sv
