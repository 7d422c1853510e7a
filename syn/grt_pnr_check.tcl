# Layout sign-off at both corners

package require json

set misses {}
proc miss {reason} {
  global misses
  lappend misses $reason
  puts "  miss: $reason"
}

# Read one metric of a flow report, failing on a missing file or key
proc metric {file key} {
  if {![file readable $file]} {
    miss "missing $file"
    return ""
  }
  set channel [open $file]
  set metrics [json::json2dict [read $channel]]
  close $channel
  if {![dict exists $metrics $key]} {
    miss "no $key in $file"
    return ""
  }
  return [dict get $metrics $key]
}

set results $::env(PNR_RESULTS)
set logs $::env(PNR_LOGS)
set reports $::env(PNR_REPORTS)
set period $::env(PNR_PERIOD)
set corners {WC BC}

# Size from the final report
puts "reading the flow's metrics"
set rows {}
lappend rows [list "standard cells" [metric $logs/6_report.json finish__design__instance__count__stdcell]]
lappend rows [list "cell area (um^2)" [metric $logs/6_report.json finish__design__instance__area__stdcell]]
lappend rows [list "utilization" [metric $logs/6_report.json finish__design__instance__utilization__stdcell]]

# Count router violations in the DRC report
set drc_file $reports/5_route_drc.rpt
if {[file readable $drc_file]} {
  set channel [open $drc_file]
  set drc [regexp -all -line {^\s*violation type:} [read $channel]]
  close $channel
  lappend rows [list "DRC violations" $drc]
  if {$drc > 0} {
    miss "$drc router DRC violations"
  }
} else {
  miss "missing $drc_file"
}

# Load the routed design and its parasitics at both corners
foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file readable $results/$name]} {
    miss "missing $results/$name"
  }
}
if {[llength $misses] == 0} {
  puts "timing WC and BC on $results/6_final.odb"
  define_corners {*}$corners
  foreach corner $corners {
    foreach lib $::env(${corner}_LIB_FILES) {
      read_liberty -corner $corner $lib
    }
  }
  read_db $results/6_final.odb
  read_sdc $results/6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $results/6_final.spef

  # Clock period
  foreach clock [all_clocks] {
    set clock_period [get_property $clock period]
    lappend rows [list "clock [get_name $clock] (ps)" $clock_period]
    if {abs($clock_period - $period) > 0.01} {
      miss "clock [get_name $clock] period $clock_period ps, expected $period ps"
    }
  }

  # Worst and total negative slack per corner
  foreach corner $corners {
    foreach {check min_max} {setup -max hold -min} {
      set worst [sta::worst_slack -scene $corner $min_max]
      set total [sta::total_negative_slack -scene $corner $min_max]
      lappend rows [list "$corner $check slack (ps)" [format "%.1f (TNS %.1f)" $worst $total]]
      if {$worst < 0 || $total < 0 || abs($worst) >= 1e29} {
        miss "$check slack at $corner: worst $worst ps, TNS $total ps"
      }
    }
  }

  # Signal nets with two or more pins and no wire
  set nets 0
  set unrouted 0
  foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
      continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
      continue
    }
    incr nets
    if {[$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  lappend rows [list "routed nets" "[expr {$nets - $unrouted}] of $nets"]
  if {$unrouted > 0 || $nets == 0} {
    miss "$unrouted of $nets signal nets unrouted"
  }

  # Keep the worst paths of each corner for the log
  foreach corner $corners {
    foreach min_max {max min} {
      puts "== worst $min_max path at $corner"
      report_checks -scenes $corner -path_delay $min_max -format full_clock_expanded
    }
  }
}

# Report
puts ""
foreach row $rows {
  puts [format "%-24s %s" {*}$row]
}
if {[llength $misses] > 0} {
  puts "sign-off FAIL, [llength $misses] misses"
  exit 1
}
puts "sign-off PASS"
exit 0
