# routed nets, then setup and hold at each corner of the routed design
read_db $::env(ODB)

# a signal net with two or more pins and no wire is unrouted
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted nets: $unrouted"

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIBS) {
    read_liberty -corner $corner $lib
  }
}
read_sdc $::env(SDC)
read_spef $::env(SPEF)
puts "constraints: [file normalize $::env(SDC)]"

# the clock trees are timed as built, and the virtual port clock stays ideal
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    set_propagated_clock $clock
  }
}
set names {}
foreach clock [all_clocks] {
  lappend names [get_property $clock name]
}
puts "clocks: [lsort $names]"

foreach corner {WC BC} {
  puts "corner $corner setup"
  report_checks -path_delay max -scenes $corner -format slack_only -digits 1
  puts "corner $corner hold"
  report_checks -path_delay min -scenes $corner -format slack_only -digits 1
}

# every endpoint and every port constrained, no clock missing, no loop; the
# command lists what it finds and returns 1 only when it finds nothing
set clean [check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -no_clock -loops \
  -generated_clocks]
puts "constraint check: [expr {$clean ? {clean} : {failed}}]"
