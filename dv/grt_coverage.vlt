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
