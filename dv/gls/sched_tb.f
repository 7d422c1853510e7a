rtl/sched/grt_sched_pkg.sv
dv/gls/grt_gls_sched_pkg.sv
dv/gls/grt_gls_sched.sv
