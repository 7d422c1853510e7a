`verilator_config
// Lint waivers of the scheduler
// The shared package also gives sizes that only the checkers read, or none of the RTL yet
lint_off -rule UNUSEDPARAM -file "*/grt_sched_pkg.sv" -match "*'EntryBits'*"
lint_off -rule UNUSEDPARAM -file "*/grt_sched_pkg.sv" -match "*'ReserveDepth'*"
// A queue derives a source's domain from its position, so it drops the domain that the shared
// snoop rule of the package returns
lint_off -rule UNUSEDSIGNAL -file "*/grt_iq.sv" -match "*'woken'*"
// Port-table reads take whole-number indices, of which the tables use only the low bits
lint_off -rule UNUSEDSIGNAL -file "*/grt_sched_wake.sv" -match "Bits of function variable are not used*"
