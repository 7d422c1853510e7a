rtl/grt_pkg.sv
dv/gls/grt_gls_pkg.sv
dv/gls/grt_gls_rename.sv
