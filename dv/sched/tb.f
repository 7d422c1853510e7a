+incdir+dv/sched
dv/sched/grt_sched_tb_pkg.sv
dv/sched/grt_sched_tb.sv
