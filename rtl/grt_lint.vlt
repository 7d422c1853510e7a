`verilator_config
// Lint waivers
// The elimination queue depth is part of the package sizes before the queue is built
lint_off -rule UNUSEDPARAM -file "*/grt_pkg.sv" -match "*ElimQueueDepth*"
// The free count is a status port of every free list, read by the unit testbench only
lint_off -rule UNUSEDSIGNAL -file "*/grt_rename.sv" -match "*free_status_count*"
