-D FORMAL
-D GRT_SMALL
-D GRT_NARROW
--top grt_formal_harness
grt_pkg.sv
grt_steer.sv
grt_map_table.sv
grt_imap.sv
grt_fmap.sv
grt_free.sv
grt_busy.sv
grt_mvelim.sv
grt_retire.sv
grt_recover.sv
grt_rename.sv
grt_formal_pkg.sv
grt_formal_harness.sv
