# timing and size of the synthesized netlist at one corner
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# the reset is one unbuffered net until placement, so its paths are left to the layout
set_false_path -from [get_ports i_rst_n]

proc path_text {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  return "[format %.1f [get_property $path slack]] ps from $start to $end"
}

proc worst_path {delay ends} {
  set paths [find_timing_paths -to $ends -path_delay $delay -group_path_count 1 -sort_by_slack]
  if {[llength $paths] == 0} {
    return "no path"
  }
  return [path_text [lindex $paths 0]]
}

proc unit_of {name} {
  set head [lindex [split $name /] 0]
  if {[lsearch -exact $::env(UNITS) $head] < 0} {
    return top
  }
  return $head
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

# size of each unit
if {[llength $::env(UNITS)] > 0} {
  set areas [dict create]
  foreach unit [concat $::env(UNITS) top] {
    set cells($unit) 0
    set area($unit) 0.0
    set flop_count($unit) 0
    set ends($unit) {}
  }
  foreach cell [get_cells -hierarchical *] {
    if {[get_property $cell is_hierarchical]} {
      continue
    }
    set unit [unit_of [get_full_name $cell]]
    set ref [get_property $cell ref_name]
    if {![dict exists $areas $ref]} {
      dict set areas $ref [get_property [get_property $cell liberty_cell] area]
    }
    incr cells($unit)
    set area($unit) [expr {$area($unit) + [dict get $areas $ref]}]
  }
  foreach flop $flops {
    incr flop_count([unit_of [get_full_name $flop]])
  }
  foreach pin $data_pins {
    lappend ends([unit_of [get_full_name $pin]]) $pin
  }
  foreach unit [concat $::env(UNITS) top] {
    puts [format "%s: cells %d, area %.1f um2, flops %d" $unit $cells($unit) $area($unit) $flop_count($unit)]
  }
  foreach unit $::env(UNITS) {
    if {[llength $ends($unit)] == 0} {
      puts "$unit: no register endpoints"
      continue
    }
    puts "$unit: [llength $ends($unit)] endpoints"
    puts "$unit: worst setup [worst_path max $ends($unit)]"
    puts "$unit: worst hold [worst_path min $ends($unit)]"
  }

  # paths from a flop of one unit into another unit, worst for each receiving unit
  set clock_pins [all_registers -clock_pins]
  set unit_inputs {}
  foreach unit $::env(UNITS) {
    foreach pin [get_pins $unit/*] {
      if {[get_property $pin direction] == "input" && [get_name $pin] != "i_clk"} {
        lappend unit_inputs $pin
      }
    }
  }
  foreach delay {max min} check {setup hold} {
    set paths [find_timing_paths -from $clock_pins -through $unit_inputs -path_delay $delay \
      -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
    set worst [dict create]
    foreach path $paths {
      set to [unit_of [get_full_name [get_property $path endpoint]]]
      if {![dict exists $worst $to]} {
        dict set worst $to $path
      }
    }
    puts "between units, $check: [llength $paths] endpoints"
    dict for {to path} $worst {
      puts "between units, $check, into $to: [path_text $path]"
    }
    report_checks -from $clock_pins -through $unit_inputs -path_delay $delay \
      -group_path_count 5 -format end
    report_checks -from $clock_pins -through $unit_inputs -path_delay $delay -format full
  }
}

report_checks -path_delay max -group_path_count 3 -format end
report_checks -path_delay min -group_path_count 3 -format end
report_worst_slack -max
report_worst_slack -min
report_tns
