# Static timing of the synthesized netlist

# Read the libraries, the netlist and the constraints
set sta_design grt_rename
source [file join [file dirname [info script]] grt_sta_setup.tcl]

set clock_pins [all_registers -clock_pins]
set data_pins [all_registers -data_pins]

# Pick the register pins of a list of register names
# Yosys names some registers after the wire they drive (source_tag_q appears as
# map_busy_read_tag_s2), so the lists use the netlist names. A name that matches
# no register fails the run rather than leaving a stage short.
# A kept module joins its path with a slash and a flattened one with a dot, so
# either separator matches.
proc registers {pins names} {
  global failed
  set separator {[./]}
  set matched {}
  foreach name $names {
    set found [match_pins $pins "(^|$separator)[string map [list . $separator] $name](\\\[|\\\$)"]
    if {[llength $found] == 0} {
      puts "no register named $name"
      set failed 1
    }
    lappend matched {*}$found
  }
  return $matched
}
set failed 0

# S1 and S2 registers
set s1_state {rename_taken_s1_q rename_valid_s2_q rename_group_s2_q root_port speculative_map_q
  recover_steer_free_s1}
set s1_end {rename_group_s2_q root_port rename_taken_s1_q rename_valid_s2_q map_busy_read_tag_s2
  old_tag_q}
set s2_start {rename_group_s2_q root_port rename_valid_s2_q map_busy_read_tag_s2 old_tag_q
  map_busy_departed_tag_s2 departed_ready_s2 tag_ready_s2 u_grt_free.window_q u_grt_free.reload_q
  u_grt_free.head_q u_grt_free.free_status_count u_grt_mvelim.queue_q u_grt_mvelim.head_q
  u_grt_mvelim.tail_q u_grt_mvelim.shared_valid_q u_grt_mvelim.shared_q checkpoint_valid_q age_first_q}
set s2_end {rename_dispatch_uop_s3 rename_slot_valid_s3_q rename_dispatch_valid_s3
  speculative_map_q checkpoint_map_q map_busy_departed_tag_s2 departed_ready_s2 tag_ready_s2
  checkpoint_head_q checkpoint_tail_q u_grt_free.head_q u_grt_free.free_status_count
  u_grt_free.window_q u_grt_mvelim.queue_q u_grt_mvelim.tail_q u_grt_mvelim.shared_valid_q u_grt_mvelim.shared_q
  checkpoint_valid_q age_first_q checkpoint_record_q}

# Retirement and recovery registers
set retire_start {u_grt_retire.entry_r1 u_grt_retire.entry_valid_r1 u_grt_retire.release_mask_r2
  u_grt_retire.release_tag_r2 u_grt_retire.retire_map_write_r1 u_grt_retire.retire_mvelim_release_r1}
set retire_end {committed_map_q u_grt_free.array_q u_grt_free.window_q u_grt_free.tail_q
  u_grt_free.free_status_count u_grt_free.committed_q u_grt_mvelim.shared_valid_q u_grt_mvelim.shared_q u_grt_mvelim.head_q
  u_grt_retire.entry_r1 u_grt_retire.entry_valid_r1 u_grt_retire.release_mask_r2
  u_grt_retire.release_tag_r2 u_grt_retire.retire_map_write_r1 u_grt_retire.retire_mvelim_release_r1}
set recover_end {speculative_map_q u_grt_free.head_q u_grt_free.free_status_count
  u_grt_free.window_q u_grt_free.reload_q u_grt_mvelim.tail_q checkpoint_valid_q age_first_q
  walking_q flush_r1_q recover_map_flush_r2 rename_taken_s1_q rename_valid_s2_q}

# Group the paths of each stage, and the combinational paths to the handshake outputs
group_path -name S1 \
  -from [concat [match_ports {^decode_rename_}] [registers $clock_pins $s1_state]] \
  -to [registers $data_pins $s1_end]
group_path -name S2 \
  -from [registers $clock_pins $s2_start] \
  -to [registers $data_pins $s2_end]
group_path -name retirement \
  -from [concat [match_ports {^rob_rename_retire_rt}] [registers $clock_pins $retire_start]] \
  -to [registers $data_pins $retire_end]
group_path -name recovery \
  -from [match_ports {^(branch_rename_|rob_rename_flush_rt|rob_rename_walk)}] \
  -to [registers $data_pins $recover_end]
group_path -name handshake \
  -to [match_ports {^(rename_decode_|rename_dispatch_advance_s2|rename_dispatch_kill_s2)}]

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

puts "== summary"
if {$failed} {
  puts "stage registers incomplete"
} else {
  foreach group {S1 S2 retirement recovery handshake} {
    stage_slack $group
  }
}
puts [format "overall: worst setup slack %.1f ps at WC" [worst_slack -max -corner WC]]
puts [format "overall: worst hold slack %.1f ps at BC" [worst_slack -min -corner BC]]
puts "== end"
