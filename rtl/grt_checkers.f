rtl/checkers/grt_steer_checker.sv
rtl/checkers/grt_map_checker.sv
rtl/checkers/grt_free_checker.sv
rtl/checkers/grt_busy_checker.sv
rtl/checkers/grt_mvelim_checker.sv
rtl/checkers/grt_retire_checker.sv
rtl/checkers/grt_recover_checker.sv
rtl/checkers/grt_rename_checker.sv
rtl/checkers/grt_cover.sv
rtl/checkers/grt_busy_cover.sv
