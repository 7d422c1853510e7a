# Static timing of the synthesized scheduler netlist

# Read the libraries, the netlist and the constraints
set sta_design grt_sched
source [file join [file dirname [info script]] grt_sta_setup.tcl]

# Pick the register pins of a unit, failing the run when none match
proc unit_pins {pins pattern} {
  global failed
  set matched [match_pins $pins $pattern]
  if {[llength $matched] == 0} {
    puts "no register matches $pattern"
    set failed 1
  }
  return $matched
}
set failed 0

set clock_pins [all_registers -clock_pins]
set data_pins [all_registers -data_pins]

# Registers of each unit
# A kept module joins its path with a slash and a flattened one with a dot, so
# either separator matches.
set queue {^g_queue\[[0-9]+\][./]u_grt_iq[./]}
set dispatch {^u_grt_sched_dispatch[./]}
set delay {^u_grt_sched_wake[./]delay_}
set wake {^u_grt_sched_wake[./]}
set load {^u_grt_sched_load[./]}

# Select loop: queue state and reservations through select, broadcast and tag match back into
# the queues
group_path -name select_loop \
  -from [concat [unit_pins $clock_pins $queue] [unit_pins $clock_pins $wake] [unit_pins $clock_pins $load]] \
  -to [unit_pins $data_pins $queue]

# Queue write: the skid head through the queue choice into the queue entries
group_path -name queue_write \
  -from [unit_pins $clock_pins $dispatch] \
  -to [unit_pins $data_pins $queue]

# Arrival: presented group, broadcasts, delay line and masks into the skid buffer
group_path -name arrival \
  -to [unit_pins $data_pins $dispatch]

# Delay line and the wake unit's other state
group_path -name delay_line \
  -to [unit_pins $data_pins $delay]
group_path -name broadcast \
  -to [concat [match_pins [unit_pins $data_pins $wake] {^u_grt_sched_wake[./](?!delay_)}] \
    [unit_pins $data_pins $load]]

# Combinational paths to the outputs
group_path -name ports \
  -to [all_outputs]

# Report the worst setup paths of each stage at the slow corner
puts "== setup paths by stage, corner WC"
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1

# Summarize each stage
proc stage_slack {group} {
  set ends [find_timing_paths -path_delay max -corner WC -path_group $group -group_path_count 1]
  if {[llength $ends] == 0} {
    puts "stage $group: no path"
    return
  }
  set end [lindex $ends 0]
  set start [get_full_name [get_property $end startpoint]]
  set finish [get_full_name [get_property $end endpoint]]
  puts [format "stage %s: worst setup slack %.1f ps from %s to %s" \
    $group [get_property $end slack] $start $finish]
}

# Find the worst slack of any path into the given ports
proc port_slack {ports delay corner} {
  set worst ""
  foreach path [find_timing_paths -path_delay $delay -corner $corner -to $ports -group_path_count 1] {
    set slack [get_property $path slack]
    if {$worst eq "" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}

# Pick the confirmed wakeup ports, which carry the rename block's flop input budget
set wakeup_ports [get_ports -quiet sched_rename_wakeup_dl*]
if {[llength $wakeup_ports] == 0} {
  puts "no port matches sched_rename_wakeup_dl"
  set failed 1
}

puts "== summary"
if {$failed} {
  puts "stage registers incomplete"
} else {
  foreach group {select_loop queue_write arrival delay_line broadcast ports} {
    stage_slack $group
  }
  puts [format "link sched_rename_wakeup_dl: worst setup slack %.1f ps at WC, worst hold slack %.1f ps at BC" \
    [port_slack $wakeup_ports max WC] [port_slack $wakeup_ports min BC]]
}
puts [format "overall: worst setup slack %.1f ps at WC" [worst_slack -max -corner WC]]
puts [format "overall: worst hold slack %.1f ps at BC" [worst_slack -min -corner BC]]
puts "== end"
