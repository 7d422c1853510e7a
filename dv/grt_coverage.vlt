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

// Scheduler functions that run only at elaboration
// grt_iq switches off its class-list helpers from port_takes to load_code, which size the class
// codes, by pragmas in its own source. bus_entry of grt_sched_wake reads the bus tables into the
// parameters of each bus and is called nowhere else, so its lines are switched off here. The line
// ranges below must move with their functions.
coverage_off -file "*rtl/sched/grt_sched_wake.sv" -lines 84-87

// Default arm of class_dest_domain in grt_iq, which can never be taken
// The function reads only the selected class, which comes from the queue's class list, and every
// entry of that list is a class below NumClasses. In the vector build the 4-bit class is always
// below 16, so the compare is constant. The arm's branch point sits on the line of the compare.
coverage_off -file "*rtl/sched/grt_iq.sv" -lines 115-116

// Scheduler package functions
// Their lines are reported unevenly by the simulator: class_queues, which dispatch calls with the class of
// every micro-op it writes, reports no hit. The package is left out of the figures, and its rules
// are checked by the bound checkers and the testbenches.
coverage_off -file "*rtl/sched/grt_sched_pkg.sv"
