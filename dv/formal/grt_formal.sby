[tasks]
pipeline
checkpoints
maps
stage2
free_list
sharers
invariants
tag_state
tag_alloc
map_recovery
bounded
walk_reach
walk_late

[options]
pipeline: mode prove
pipeline: depth 1
checkpoints: mode prove
checkpoints: depth 1
maps: mode prove
maps: depth 1
stage2: mode prove
stage2: depth 1
free_list: mode prove
free_list: depth 1
sharers: mode prove
sharers: depth 1
invariants: mode bmc
invariants: depth 1
tag_state: mode bmc
tag_state: depth 5
tag_alloc: mode bmc
tag_alloc: depth 6
map_recovery: mode bmc
map_recovery: depth 6
bounded: mode bmc
bounded: depth 13
walk_reach: mode bmc
walk_reach: depth 13
walk_reach: skip 12
walk_late: mode bmc
walk_late: depth 12

[engines]
pipeline: smtbmc yices
checkpoints: smtbmc yices
maps: smtbmc yices
stage2: smtbmc yices
free_list: smtbmc yices
sharers: smtbmc yices
invariants: smtbmc yices
tag_state: abc bmc3
tag_alloc: abc bmc3
map_recovery: abc bmc3
bounded: abc bmc3
walk_reach: smtbmc yices
walk_late: smtbmc yices

[script]
pipeline: read_slang -D GRT_FORMAL_GROUP=1 -f lemmas.f -f formal.f
checkpoints: read_slang -D GRT_FORMAL_GROUP=2 -f lemmas.f -f formal.f
maps: read_slang -D GRT_FORMAL_GROUP=3 -f lemmas.f -f formal.f
stage2: read_slang -D GRT_FORMAL_GROUP=4 -f lemmas.f -f formal.f
free_list: read_slang -D GRT_FORMAL_GROUP=5 -f lemmas.f -f formal.f
sharers: read_slang -D GRT_FORMAL_GROUP=6 -f lemmas.f -f formal.f
invariants: read_slang -D GRT_FORMAL_GROUP=7 -D GRT_FORMAL_ANY_STATE -f lemmas.f -f formal.f
tag_state: read_slang -D GRT_FORMAL_TAG_STATE -f formal.f
tag_alloc: read_slang -D GRT_FORMAL_TAG_ALLOC -f formal.f
map_recovery: read_slang -D GRT_FORMAL_MAP_RECOVERY -f formal.f
bounded: read_slang -D GRT_FORMAL_TAG_STATE -D GRT_FORMAL_TAG_ALLOC -D GRT_FORMAL_MAP_RECOVERY -f formal.f
walk_reach: read_slang -D GRT_FORMAL_WALK_LATE -D GRT_FORMAL_WALK_GUIDE -f formal.f
walk_late: read_slang -D GRT_FORMAL_WALK_LATE -f formal.f
prep -top grt_formal_harness

[files]
formal.f
lemmas.f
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
