# Elaboration checks of the scheduler

# Elaborate the top level
hierarchy -check -top grt_sched
proc
flatten
design -save elaborated

# Report loops, multiple drivers and latches
log == loops and multiple drivers
check
log == latches
select -list t:$dlatch t:$dlatchsr t:$adlatch %u %u %co1 w:* %i

# Report undriven nets
# The slang front end drives an unassigned net with x, so every x constant is
# turned into an $anyseq cell and the named nets behind those cells are listed.
tee -q setundef -anyseq
tee -q opt_clean
log == undriven nets
select -list t:$anyseq %co1 w:* %i w:$* %d
log == end

# Fail on any finding
select -assert-none t:$anyseq %co1 w:* %i w:$* %d
design -load elaborated
select -assert-none t:$dlatch t:$dlatchsr t:$adlatch
check -assert
