[tasks]
tag_state
tag_alloc
map_recovery
walk_cover

[options]
tag_state: mode bmc
tag_alloc: mode bmc
map_recovery: mode bmc
walk_cover: mode cover
tag_state: depth 4
tag_alloc: depth 4
map_recovery: depth 6
walk_cover: depth 18

[engines]
~walk_cover: abc bmc3
walk_cover: smtbmc yices

[script]
tag_state: read_slang -D GRT_FORMAL_TAG_STATE -f formal.f
tag_alloc: read_slang -D GRT_FORMAL_TAG_ALLOC -f formal.f
map_recovery: read_slang -D GRT_FORMAL_MAP_RECOVERY -f formal.f
walk_cover: read_slang -D GRT_FORMAL_WALK_COVER -f formal.f
prep -top grt_formal_harness

[files]
formal.f
../../rtl/grt_pkg.sv
../../rtl/grt_steer.sv
../../rtl/grt_map_table.sv
../../rtl/grt_imap.sv
../../rtl/grt_fmap.sv
../../rtl/grt_free.sv
../../rtl/grt_busy.sv
../../rtl/grt_mvelim.sv
../../rtl/grt_retire.sv
../../rtl/grt_recover.sv
../../rtl/grt_rename.sv
grt_formal_pkg.sv
grt_formal_harness.sv
