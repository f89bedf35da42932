# timing and size of the synthesized netlist at one corner
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset is one unbuffered net until placement, so its paths are left to the layout
set_false_path -from [get_ports i_rst_n]

set flops [all_registers -cells]
puts "corner: $::env(CORNER_NAME)"
puts "sequential cells: [llength $flops]"

puts "worst setup path per unit"
set data_pins [all_registers -data_pins]
foreach unit $::env(UNITS) {
  set ends {}
  foreach pin $data_pins {
    if {[string match "${unit}*" [get_full_name $pin]]} {
      lappend ends $pin
    }
  }
  if {[llength $ends] == 0} {
    puts "$unit: no register endpoints"
    continue
  }
  set path [find_timing_paths -to $ends -path_delay max -group_path_count 1]
  puts "$unit: [llength $ends] endpoints, worst slack [format %.1f [get_property [lindex $path 0] slack]] ps at [get_full_name [get_property [lindex $path 0] endpoint]]"
}

report_checks -path_delay max -group_path_count 3 -format end
report_checks -path_delay min -group_path_count 3 -format end
report_worst_slack -max
report_worst_slack -min
report_tns
