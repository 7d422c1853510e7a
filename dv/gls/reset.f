dv/gls/grt_gls_pkg.sv
dv/gls/grt_gls_reset_tb.sv
