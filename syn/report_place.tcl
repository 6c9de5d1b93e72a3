source $::env(SCRIPTS_DIR)/load.tcl
load_design 3_4_place_resized.odb 2_floorplan.sdc

# PARASITICS FROM THE PLACEMENT
estimate_parasitics -placement

set corner $::env(FGR_CORNER)
set count $::env(FGR_ENDPOINTS)
set out [open $::env(FGR_REPORT) w]

# The unit is the first level of the instance name, which keeps the RTL hierarchy
# after the netlist is flattened.
proc unit_of { pin } {
  if { [$pin is_top_level_port] } {
    return "port"
  }
  set name [get_full_name [$pin instance]]
  set first [lindex [split $name "./"] 0]
  regsub {^\\} $first {} first
  return $first
}

proc logic_depth { path_end } {
  set depth 0
  foreach pin [[$path_end path] pins] {
    if { ![$pin is_top_level_port] && [get_property $pin direction] eq "output" } {
      incr depth
    }
  }
  return [expr { max($depth - 1, 0) }]
}

# REGISTER TO REGISTER
# The SRAM macros count as registers, so their clock-to-output and setup arcs
# are included. Paths that start or end at a port are left out.
set macros [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*"]
set reg_from [all_registers -clock_pins]
set reg_to [all_registers -data_pins]
foreach pin [get_pins -of_objects $macros] {
  if { [get_property $pin direction] ne "input" } {
    continue
  }
  if { [regexp {^[AB]_CLK$} [get_property $pin lib_pin_name]] } {
    lappend reg_from $pin
  } else {
    lappend reg_to $pin
  }
}
set reg_paths [find_timing_paths -path_delay max -corner $corner -from $reg_from -to $reg_to \
  -group_path_count $count -endpoint_path_count 1 -sort_by_slack]

set period [get_property [lindex [all_clocks] 0] period]
if { [llength $reg_paths] == 0 } {
  puts $out "no register-to-register path found"
  close $out
  exit 1
}
set worst [get_property [lindex $reg_paths 0] slack]
puts $out [format "%s corner worst register-to-register setup slack %.3f ns against %.2f ns" \
  $corner $worst $period]
puts $out [format "%s corner worst setup slack, all paths %.3f ns, TNS %.3f ns" \
  $corner [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max]]

# WORST ENDPOINTS
puts $out [format "%-8s %-8s %9s %6s  %-s" "end" "start" "slack" "depth" "endpoint / startpoint"]
array set per_unit {}
foreach path_end $reg_paths {
  set start [get_property $path_end startpoint]
  set end [get_property $path_end endpoint]
  set end_unit [unit_of $end]
  incr per_unit($end_unit)
  puts $out [format "%-8s %-8s %9.3f %6d  %s / %s" $end_unit [unit_of $start] \
    [get_property $path_end slack] [logic_depth $path_end] \
    [get_full_name $end] [get_full_name $start]]
}

set summary {}
foreach unit [lsort [array names per_unit]] {
  lappend summary "$unit $per_unit($unit)"
}
puts $out "endpoints by unit: [join $summary {, }]"

report_checks -corner $corner -path_delay max -format full_clock_expanded \
  -from [get_property [lindex $reg_paths 0] startpoint] \
  -to [get_property [lindex $reg_paths 0] endpoint] -fields {fanout slew cap} -digits 3 \
  > $::env(REPORTS_DIR)/fgr_place_${corner}_worst.rpt
close $out
exit 0
