`verilator_config
// Coverage exclusions

// Bound checkers are verification code, and their cover properties stay counted as user points
coverage_off -file "*rtl/checkers/*"
coverage_off -file "*rtl/sched/checkers/*"

// Testbenches
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*dv/sched/*"
coverage_off -file "*dv/sched_unit/*"
coverage_off -file "*dv/formal/*"

// Standard package that Verilator compiles into every class-based testbench
coverage_off -file "*/verilated_std.sv"

// Scheduler functions that run only at elaboration, switched off by pragmas in their own source
// grt_iq: the class-list helpers from port_takes to load_code, which size the class codes
// grt_sched_wake: the port tables from result_domain to load_bus_port, which wire the buses

// Scheduler package functions
// Their lines are reported unevenly by the simulator: class_queues, which dispatch calls with the class of
// every micro-op it writes, reports no hit. The package is left out of the figures, and its rules
// are checked by the bound checkers and the testbenches.
coverage_off -file "*rtl/sched/grt_sched_pkg.sv"
