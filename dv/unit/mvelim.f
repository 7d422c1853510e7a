rtl/grt_pkg.sv
rtl/grt_mvelim.sv
rtl/checkers/grt_mvelim_checker.sv
dv/unit/grt_mvelim_tb.sv
