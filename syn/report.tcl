# timing and size of the synthesized netlist at one corner
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset is one unbuffered net until placement, so its paths are left to the layout
set_false_path -from [get_ports i_rst_n]

proc worst_path {delay ends} {
  set paths [find_timing_paths -to $ends -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "no path"
  }
  set path [lindex $paths 0]
  return "[format %.1f [get_property $path slack]] ps at [get_full_name [get_property $path endpoint]]"
}

set flops [all_registers -cells]
set data_pins [all_registers -data_pins]
puts "corner: $::env(CORNER_NAME)"
puts "sequential cells: [llength $flops]"

# register endpoints include input ports captured by flops
puts "worst setup, register endpoints: [worst_path max $data_pins]"
puts "worst setup, output ports: [worst_path max [all_outputs]]"
puts "worst hold, register endpoints: [worst_path min $data_pins]"
puts "worst hold, output ports: [worst_path min [all_outputs]]"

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
  puts "$unit: [llength $ends] endpoints, worst setup [worst_path max $ends]"
}

report_checks -path_delay max -group_path_count 3 -format end
report_checks -path_delay min -group_path_count 3 -format end
report_worst_slack -max
report_worst_slack -min
report_tns
