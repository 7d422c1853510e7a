# Gorget-RAT timing constraints
# Times are in ps, the unit of the ASAP7 libraries.

# Core clock at 320 MHz
create_clock -name clk_i -period 3125 [get_ports clk_i]

# Port budgets
# An input driven from a neighbour's flop gets that flop's clock-to-output delay and the
# wire to the block, and an input formed by the neighbour's logic gets a third of the cycle.
# Outputs are budgeted the same way on the receiving side. The -min input delay is the
# fastest clock-to-output of a neighbour's flop. The -min output delay is minus the hold time
# of a flop that takes the port directly, and zero where logic lies in between.
set flop_in_max 350
set logic_in_max 1050
set flop_in_min 25
set flop_out_max 350
set logic_out_max 1050
set flop_out_min -15
set logic_out_min 0

# Decode group, held in the decoder's output register until taken
set_input_delay -clock clk_i -max $flop_in_max [get_ports {decode_rename_valid_s1 decode_rename_uop_s1*}]
set_input_delay -clock clk_i -min $flop_in_min [get_ports {decode_rename_valid_s1 decode_rename_uop_s1*}]

# Decode handshake, which holds the decoder's group and lets dispatch capture payload, both
# through logic
set_output_delay -clock clk_i -max $logic_out_max [get_ports {rename_decode_ready_s1 rename_decode_take_s1*}]
set_output_delay -clock clk_i -min $logic_out_min [get_ports {rename_decode_ready_s1 rename_decode_take_s1*}]

# Dispatch ready, formed from dispatch queue occupancy through logic
set_input_delay -clock clk_i -max $logic_in_max [get_ports dispatch_rename_ready_s2]
set_input_delay -clock clk_i -min $flop_in_min [get_ports dispatch_rename_ready_s2]

# Advance and kill, which enable or drop dispatch's copy of the S2 payload through logic
set_output_delay -clock clk_i -max $logic_out_max [get_ports {rename_dispatch_advance_s2 rename_dispatch_kill_s2}]
set_output_delay -clock clk_i -min $logic_out_min [get_ports {rename_dispatch_advance_s2 rename_dispatch_kill_s2}]

# Renamed group, written into dispatch's queue through its slot routing
set_output_delay -clock clk_i -max $logic_out_max [get_ports {rename_dispatch_valid_s3 rename_dispatch_uop_s3*}]
set_output_delay -clock clk_i -min $logic_out_min [get_ports {rename_dispatch_valid_s3 rename_dispatch_uop_s3*}]

# Wakeups, driven by the issue scheduler's delay-line flops (sched_rename_wakeup_dl) with no
# logic after them
set_input_delay -clock clk_i -max $flop_in_max [get_ports exec_rename_wakeup_wb*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports exec_rename_wakeup_wb*]

# Resolutions and redirects, formed by the branch unit's compare in the same cycle
set_input_delay -clock clk_i -max $logic_in_max [get_ports {branch_rename_resolve_ex* branch_rename_redirect_ex*}]
set_input_delay -clock clk_i -min $flop_in_min [get_ports {branch_rename_resolve_ex* branch_rename_redirect_ex*}]

# Retirements and flush, formed by the reorder buffer's commit logic at its head
set_input_delay -clock clk_i -max $logic_in_max [get_ports {rob_rename_retire_rt* rob_rename_flush_rt}]
set_input_delay -clock clk_i -min $flop_in_min [get_ports {rob_rename_retire_rt* rob_rename_flush_rt}]

# Walk beats, read from the reorder buffer at its walk pointer through logic
set_input_delay -clock clk_i -max $logic_in_max [get_ports {rob_rename_walk_wk* rob_rename_walk_done_wk}]
set_input_delay -clock clk_i -min $flop_in_min [get_ports {rob_rename_walk_wk* rob_rename_walk_done_wk}]

# Stall status, counted by the performance counters in a flop
set_output_delay -clock clk_i -max $flop_out_max [get_ports rename_status_stall_s2*]
set_output_delay -clock clk_i -min $flop_out_min [get_ports rename_status_stall_s2*]

# Reset, released by the core's reset synchronizer flop
set_input_delay -clock clk_i -max $flop_in_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $flop_in_min [get_ports rst_ni]

# Leave the reset arcs into flop reset pins untimed in the timing run after synthesis, which
# sets grt_before_layout, because the reset net is still unbuffered there and drives every flop.
# The layout flow leaves the variable unset, so it buffers the reset net and times these arcs.
# The data paths from rst_ni to the decode handshake and the kill are always timed.
if {[info exists ::grt_before_layout]} {
  set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
}
