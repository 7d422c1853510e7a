+incdir+dv/tb
+incdir+dv/sched
+incdir+dv/pair
dv/tb/grt_tb_pkg.sv
dv/sched/grt_sched_tb_pkg.sv
dv/pair/grt_pair_pkg.sv
dv/pair/grt_pair_tb.sv
