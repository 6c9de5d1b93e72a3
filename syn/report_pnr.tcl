source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set out [open $::env(FGR_REPORT) w]

# ROUTED NETS
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $out "routed nets $routed_nets of $signal_nets"

# ROUTER DRC
# The detailed router writes its report at the end of its last iteration, one
# "violation type" line per violation. A missing report is left out of the
# figures, so the check after this script fails.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set drc [open $drc_file]
  set drc_count [regexp -all -line {^\s*violation type} [read $drc]]
  close $drc
  puts $out "router DRC violations $drc_count"
}

# EXTRACTION PER CORNER
# The platform has one OpenRCX rule deck, so each timing corner gets its own
# extraction and SPEF from that deck, and OpenSTA reads each SPEF back for its
# corner as the flow's final report does.
define_process_corner -ext_model_index 0 X
foreach corner $::env(CORNERS) {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  set spef $::env(RESULTS_DIR)/fgr_route_${corner}.spef
  write_spef $spef
  read_spef -corner $corner $spef
}
file delete $::env(DESIGN_NAME).totCap

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts $out [format "%s corner worst setup slack %.3f ns, worst hold slack %.3f ns" \
    $corner $setup $hold]
  report_checks -corner $corner -path_delay max -digits 3 > \
    $::env(REPORTS_DIR)/fgr_route_${corner}_setup.rpt
  report_checks -corner $corner -path_delay min -digits 3 > \
    $::env(REPORTS_DIR)/fgr_route_${corner}_hold.rpt
}

# CELLS AND AREA
set insts [[ord::get_db_block] getInsts]
puts $out "instances [llength $insts]"
set die [[ord::get_db_block] getDieArea]
puts $out [format "die %.1f x %.1f um" \
  [ord::dbu_to_microns [$die dx]] [ord::dbu_to_microns [$die dy]]]
close $out
exit 0
