+define+GRT_VECTOR
rtl/grt_pkg.sv
rtl/grt_steer.sv
rtl/grt_map_table.sv
rtl/grt_imap.sv
rtl/grt_fmap.sv
rtl/grt_vmap.sv
rtl/grt_free.sv
rtl/grt_busy.sv
rtl/grt_mvelim.sv
rtl/grt_retire.sv
rtl/grt_recover.sv
rtl/grt_rename.sv
