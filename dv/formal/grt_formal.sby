[tasks]
tag_state
tag_alloc
map_recovery
tag_state_deep
tag_alloc_deep
map_recovery_deep
walk_reach
walk_late

[options]
mode bmc
tag_state: depth 4
tag_alloc: depth 4
map_recovery: depth 6
tag_state_deep: depth 14
tag_alloc_deep: depth 14
map_recovery_deep: depth 14
walk_reach: depth 14
walk_reach: skip 13
walk_late: depth 13

[engines]
tag_state: abc bmc3
tag_alloc: abc bmc3
map_recovery: abc bmc3
tag_state_deep: abc bmc3
tag_alloc_deep: abc bmc3
map_recovery_deep: abc bmc3
walk_reach: smtbmc yices
walk_late: smtbmc yices

[script]
tag_state: read_slang -D GRT_FORMAL_TAG_STATE -f formal.f
tag_alloc: read_slang -D GRT_FORMAL_TAG_ALLOC -f formal.f
map_recovery: read_slang -D GRT_FORMAL_MAP_RECOVERY -f formal.f
tag_state_deep: read_slang -D GRT_FORMAL_TAG_STATE -f formal.f
tag_alloc_deep: read_slang -D GRT_FORMAL_TAG_ALLOC -f formal.f
map_recovery_deep: read_slang -D GRT_FORMAL_MAP_RECOVERY -f formal.f
walk_reach: read_slang -D GRT_FORMAL_WALK_LATE -D GRT_FORMAL_WALK_GUIDE -f formal.f
walk_late: read_slang -D GRT_FORMAL_WALK_LATE -f formal.f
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
