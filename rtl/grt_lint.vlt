`verilator_config
// Lint waivers
// The free count is a status port of every free list, read by the unit testbench only
lint_off -rule UNUSEDSIGNAL -file "*/grt_rename.sv" -match "*free_status_count*"
