rtl/grt_pkg.sv
rtl/grt_busy.sv
rtl/checkers/grt_busy_checker.sv
rtl/checkers/grt_busy_cover.sv
dv/unit/grt_busy_tb.sv
