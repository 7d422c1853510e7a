`verilator_config
// Lint waivers of an issue queue linted alone
// The queue uses only part of the block's package
lint_off -rule UNUSEDPARAM -file "*/grt_sched_pkg.sv"
// A queue derives a source's domain from its position, so it drops the domain that the shared
// snoop rule of the package returns
lint_off -rule UNUSEDSIGNAL -file "*/grt_iq.sv" -match "*'woken'*"
