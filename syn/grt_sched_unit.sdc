# Gorget-RAT scheduler unit timing constraints
# Times are in ps, the unit of the ASAP7 libraries.

# Core clock at 320 MHz
set clk_period 3125
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Port budgets of grt_sched.sdc
set flop_in_max 350
set logic_in_max 1050
set flop_in_min 25
set logic_out_max 1050
set flop_out_min -15

# Budget every port of a unit as the worst of the scheduler's ports, because a unit's ports
# meet other units of the scheduler in both flops and logic. Each input arrives a third of the
# cycle late and no earlier than a neighbour's clock-to-output, and each output leaves a third
# of the cycle and meets a flop's hold time.
set_input_delay -clock clk_i -max $logic_in_max [all_inputs -no_clocks]
set_input_delay -clock clk_i -min $flop_in_min [all_inputs -no_clocks]
set_output_delay -clock clk_i -max $logic_out_max [all_outputs]
set_output_delay -clock clk_i -min $flop_out_min [all_outputs]

# Give the confirmed wakeups of the wake unit the link budget of grt_sched.sdc, which is tighter
# than the others, because they leave the block for the rename block's wakeup input.
set wakeup_out [get_ports -quiet sched_rename_wakeup_dl*]
if {[llength $wakeup_out] > 0} {
  set_output_delay -clock clk_i -max [expr {$clk_period - $flop_in_max}] $wakeup_out
  set_output_delay -clock clk_i -min [expr {-$flop_in_min}] $wakeup_out
}

# Reset, released by the core's reset synchronizer flop
set_input_delay -clock clk_i -max $flop_in_max [get_ports rst_ni]
set_input_delay -clock clk_i -min $flop_in_min [get_ports rst_ni]

# Leave the reset arcs into flop reset pins untimed in the timing run after synthesis, which
# sets grt_before_layout, because the reset net is still unbuffered there and drives every flop.
if {[info exists ::grt_before_layout]} {
  set_false_path -from [get_ports rst_ni] -to [all_registers -async_pins]
}
