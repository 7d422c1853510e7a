# Gorget-RAT issue scheduler timing constraints
# Times are in ps, the unit of the ASAP7 libraries.

# Core clock at 320 MHz
set clk_period 3125
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets, the same as the rename block's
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

# Dispatch group, held in dispatch's output register for its one cycle
set_input_delay -clock clk_i -max $flop_in_max [get_ports {dispatch_sched_valid_dp dispatch_sched_uop_dp*}]
set_input_delay -clock clk_i -min $flop_in_min [get_ports {dispatch_sched_valid_dp dispatch_sched_uop_dp*}]

# Dispatch ready, which enables dispatch's output register through its advance logic
set_output_delay -clock clk_i -max $logic_out_max [get_ports sched_dispatch_ready_dp]
set_output_delay -clock clk_i -min $logic_out_min [get_ports sched_dispatch_ready_dp]

# Issue outputs, decoded by the register-file read and the payload read in the next stage
set_output_delay -clock clk_i -max $logic_out_max [get_ports sched_exec_issue_is*]
set_output_delay -clock clk_i -min $logic_out_min [get_ports sched_exec_issue_is*]

# Load status, formed by the data cache's tag compare in the same cycle
set_input_delay -clock clk_i -max $logic_in_max [get_ports load_sched_status_ls*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports load_sched_status_ls*]

# Fills, sent from the miss handling's response register
set_input_delay -clock clk_i -max $flop_in_max [get_ports mem_sched_fill_ls*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports mem_sched_fill_ls*]

# Cancel and confirm masks, applied by execution to its in-flight vectors through logic
set_output_delay -clock clk_i -max $logic_out_max [get_ports {sched_exec_cancel_cm* sched_exec_confirm_cm*}]
set_output_delay -clock clk_i -min $logic_out_min [get_ports {sched_exec_cancel_cm* sched_exec_confirm_cm*}]

# Divider notices, raised from each divider's iteration counter
set_input_delay -clock clk_i -max $flop_in_max [get_ports exec_sched_notice_ex*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports exec_sched_notice_ex*]

# Vector load notice, sent from a flop of the vector load unit like the divider notices, vector
# build only
set vector_notice [get_ports -quiet vmem_sched_notice_ex*]
if {[llength $vector_notice] > 0} {
  set_input_delay -clock clk_i -max $flop_in_max $vector_notice
  set_input_delay -clock clk_i -min $flop_in_min $vector_notice
}

# Redirect, formed by the branch unit's compare in the same cycle
set_input_delay -clock clk_i -max $logic_in_max [get_ports branch_sched_redirect_ex*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports branch_sched_redirect_ex*]

# Flush, formed by the reorder buffer's commit logic at its head
set_input_delay -clock clk_i -max $logic_in_max [get_ports rob_sched_flush_rt*]
set_input_delay -clock clk_i -min $flop_in_min [get_ports rob_sched_flush_rt*]

# Confirmed wakeups, wired straight to the rename block's wakeup input, which budgets them as
# an input from a flop. Require the port to settle by flop_in_max and to hold until flop_in_min,
# so that both blocks' budgets fit in one cycle.
set_output_delay -clock clk_i -max [expr {$clk_period - $flop_in_max}] [get_ports sched_rename_wakeup_dl*]
set_output_delay -clock clk_i -min [expr {-$flop_in_min}] [get_ports sched_rename_wakeup_dl*]

# Free counts, sampled by the performance counters in a flop
set_output_delay -clock clk_i -max $flop_out_max [get_ports sched_status_free_qw*]
set_output_delay -clock clk_i -min $flop_out_min [get_ports sched_status_free_qw*]

# Reset, released by the core's reset synchronizer flop
set_input_delay -clock clk_i -max $flop_in_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $flop_in_min [get_ports rst_ni]

# Leave the reset arcs into flop reset pins untimed in the timing run after synthesis, which
# sets grt_before_layout, because the reset net is still unbuffered there and drives every flop.
if {[info exists ::grt_before_layout]} {
  set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
}
