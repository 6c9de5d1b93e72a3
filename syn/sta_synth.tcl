# SLOW CORNER SETUP
foreach lib $::env(FGR_SLOW_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FGR_NETLIST)
link_design fgr_top
read_sdc $::env(FGR_SDC)

# REPORTS
set report $::env(FGR_REPORT)
report_checks -path_delay max -group_path_count 5 -fields {fanout slew cap} -digits 3 > $report
report_tns -digits 3 >> $report

# MACRO PINS
# all_registers leaves out the SRAM macros, so their port clocks (A_CLK, B_CLK)
# are added to the start points and their other inputs to the end points, as
# after placement.
set macro_clocks {}
set macro_inputs {}
foreach pin [get_pins -of_objects [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]] {
  if {[get_property $pin direction] ne "input"} {
    continue
  }
  if {[regexp {^[AB]_CLK$} [get_property $pin lib_pin_name]]} {
    lappend macro_clocks $pin
  } else {
    lappend macro_inputs $pin
  }
}
set reg_from [concat [all_registers -clock_pins] $macro_clocks]
set reg_to   [concat [all_registers -data_pins] $macro_inputs]

# The reset net and the enables of wide registers are not buffered until
# placement, so register-to-register paths are reported apart from the paths
# that begin at the reset port.
set data_from $reg_from
foreach port [all_inputs -no_clocks] {
  if {[get_property $port name] ne "i_rst_n"} {
    lappend data_from $port
  }
}
report_checks -path_delay max -from $data_from -group_path_count 5 -digits 3 >> $report
report_checks -path_delay max -from $reg_from -to $reg_to -group_path_count 10 -digits 3 >> $report

set all_slack  [worst_slack -max]
set data_paths [find_timing_paths -path_delay max -from $data_from -group_path_count 1]
set data_slack [get_property [lindex $data_paths 0] slack]
set reg_paths  [find_timing_paths -path_delay max -from $reg_from -to $reg_to -group_path_count 1]
set reg_slack  [get_property [lindex $reg_paths 0] slack]
set macros     [llength [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *]]
set macro_pins [llength $macro_clocks]

puts [format "SLACK_ALL %.3f" $all_slack]
puts [format "SLACK_DATA %.3f" $data_slack]
puts [format "SLACK_REG %.3f" $reg_slack]
puts "MACROS $macros"
puts "MACRO_CLOCK_PINS $macro_pins"
