[tasks]
track track_bmc bz
track_bug track_bmc bz
track_deep track_bmc bz
age age_bmc yi
age_bug age_bmc yi
age_deep age_bmc yi
wb wb_bmc yi
wb_bug wb_bmc yi
wb_deep wb_bmc yi
wakeup wakeup_bmc yi
wakeup_bug wakeup_bmc yi
wakeup_deep wakeup_bmc yi
progress progress_bmc yi
progress_bug progress_bmc yi
progress_deep progress_bmc yi
age_induction yi
track_induction yi
wb_induction yi
wakeup_induction yi
progress_induction yi
cover_8 cover
cover_10 cover
cover_12 cover

[options]
track: mode bmc
track: depth 6
age: mode bmc
age: depth 7
wb: mode bmc
wb: depth 10
wakeup: mode bmc
wakeup: depth 8
progress: mode bmc
progress: depth 12
track_bug: mode bmc
track_bug: depth 12
age_bug: mode bmc
age_bug: depth 12
wb_bug: mode bmc
wb_bug: depth 12
wakeup_bug: mode bmc
wakeup_bug: depth 12
progress_bug: mode bmc
progress_bug: depth 12
track_deep: mode bmc
track_deep: depth 8
age_deep: mode bmc
age_deep: depth 9
wb_deep: mode bmc
wb_deep: depth 14
wakeup_deep: mode bmc
wakeup_deep: depth 11
progress_deep: mode bmc
progress_deep: depth 14
age_induction: mode prove
age_induction: depth 2
track_induction: mode prove
track_induction: depth 2
wb_induction: mode prove
wb_induction: depth 4
wakeup_induction: mode prove
wakeup_induction: depth 4
progress_induction: mode prove
progress_induction: depth 4
cover: mode cover
cover_8: depth 8
cover_10: depth 10
cover_12: depth 12

[engines]
bz: smtbmc bitwuzla
cover: smtbmc yices
yi: smtbmc yices

[script]
track_bmc: read_slang -D GRT_SCHED_FORMAL_TRACK -f sched_formal.f
age_bmc: read_slang -D GRT_SCHED_FORMAL_AGE -f sched_formal.f
age_induction: read_slang -D GRT_SCHED_FORMAL_AGE -D GRT_SCHED_FORMAL_INDUCTION -f sched_formal.f
track_induction: read_slang -D GRT_SCHED_FORMAL_TRACK -D GRT_SCHED_FORMAL_INDUCTION -D GRT_SCHED_FORMAL_LEMMAS -f sched_formal.f
wb_induction: read_slang -D GRT_SCHED_FORMAL_WB -D GRT_SCHED_FORMAL_INDUCTION -D GRT_SCHED_FORMAL_LEMMAS -f sched_formal.f
wakeup_induction: read_slang -D GRT_SCHED_FORMAL_WAKEUP -D GRT_SCHED_FORMAL_INDUCTION -D GRT_SCHED_FORMAL_LEMMAS -D GRT_SCHED_FORMAL_PRODUCERS -f sched_formal.f
progress_induction: read_slang -D GRT_SCHED_FORMAL_PROGRESS -D GRT_SCHED_FORMAL_AGE -D GRT_SCHED_FORMAL_INDUCTION -D GRT_SCHED_FORMAL_LEMMAS -D GRT_SCHED_FORMAL_PRODUCERS -f sched_formal.f
wb_bmc: read_slang -D GRT_SCHED_FORMAL_WB -f sched_formal.f
wakeup_bmc: read_slang -D GRT_SCHED_FORMAL_WAKEUP -f sched_formal.f
progress_bmc: read_slang -D GRT_SCHED_FORMAL_PROGRESS -f sched_formal.f
cover: read_slang -D GRT_SCHED_FORMAL_COVER -f sched_formal.f
prep -top grt_sched_formal_harness
memory_map -rom-only

[files]
sched_formal.f
../../rtl/sched/grt_sched_pkg.sv
../../rtl/sched/grt_sched_dispatch.sv
../../rtl/sched/grt_iq_age.sv
../../rtl/sched/grt_iq.sv
../../rtl/sched/grt_sched_wake.sv
../../rtl/sched/grt_sched_load.sv
../../rtl/sched/grt_sched.sv
grt_sched_formal_pkg.sv
grt_sched_formal_harness.sv
