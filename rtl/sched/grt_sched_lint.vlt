`verilator_config
// Lint waivers of the scheduler
