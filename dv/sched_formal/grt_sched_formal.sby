[tasks]
track track_bmc
track_bug track_bmc
track_deep track_bmc
age age_bmc
age_bug age_bmc
age_deep age_bmc
wb wb_bmc
wb_bug wb_bmc
wb_deep wb_bmc
wakeup wakeup_bmc
wakeup_bug wakeup_bmc
wakeup_deep wakeup_bmc
progress progress_bmc
progress_bug progress_bmc
progress_deep progress_bmc
age_induction

[options]
track: mode bmc
track: depth 11
age: mode bmc
age: depth 11
wb: mode bmc
wb: depth 11
wakeup: mode bmc
wakeup: depth 11
progress: mode bmc
progress: depth 11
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
track_deep: depth 16
age_deep: mode bmc
age_deep: depth 16
wb_deep: mode bmc
wb_deep: depth 16
wakeup_deep: mode bmc
wakeup_deep: depth 16
progress_deep: mode bmc
progress_deep: depth 16
age_induction: mode prove
age_induction: depth 2

[engines]
smtbmc yices

[script]
track_bmc: read_slang -D GRT_SCHED_FORMAL_TRACK -f sched_formal.f
age_bmc: read_slang -D GRT_SCHED_FORMAL_AGE -f sched_formal.f
age_induction: read_slang -D GRT_SCHED_FORMAL_AGE -D GRT_SCHED_FORMAL_INDUCTION -f sched_formal.f
wb_bmc: read_slang -D GRT_SCHED_FORMAL_WB -f sched_formal.f
wakeup_bmc: read_slang -D GRT_SCHED_FORMAL_WAKEUP -f sched_formal.f
progress_bmc: read_slang -D GRT_SCHED_FORMAL_PROGRESS -f sched_formal.f
prep -top grt_sched_formal_harness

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
