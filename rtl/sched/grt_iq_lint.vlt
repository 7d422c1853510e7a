`verilator_config
// Lint waivers of an issue queue linted alone
// The queue uses only part of the block's package
lint_off -rule UNUSEDPARAM -file "*/grt_sched_pkg.sv"
