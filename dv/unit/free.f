rtl/grt_pkg.sv
rtl/grt_free.sv
rtl/checkers/grt_free_checker.sv
dv/unit/grt_free_tb.sv
