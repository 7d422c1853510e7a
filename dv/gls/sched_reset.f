dv/gls/grt_gls_sched_pkg.sv
dv/gls/grt_gls_sched_reset_tb.sv
