# Timing setup of a synthesized netlist

# Read both corners
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}

# Read the netlist and the constraints
read_verilog $::env(STA_NETLIST)
link_design $sta_design
set ::grt_before_layout 1
read_sdc $::env(STA_SDC)

# Pick the pins whose names match a pattern
proc match_pins {pins pattern} {
  set matched {}
  foreach pin $pins {
    if {[regexp -- $pattern [get_full_name $pin]]} {
      lappend matched $pin
    }
  }
  return $matched
}

# Pick the ports whose names match a pattern
proc match_ports {pattern} {
  return [match_pins [get_ports *] $pattern]
}
