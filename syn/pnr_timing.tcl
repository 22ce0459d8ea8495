# Slack of the routed block at each corner, with the extracted parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

sta::redirect_file_begin $::env(REPORTS_DIR)/bsq_corners.txt
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    puts "== $delay slack at $corner"
    report_checks -path_delay $delay -scenes $corner -format slack_only -digits 1
  }
}
puts "== worst setup path at WC"
report_checks -path_delay max -scenes WC -fields {fanout capacitance slew} -digits 1
puts "== worst hold path at BC"
report_checks -path_delay min -scenes BC -digits 1
puts "== routed nets"
set signal_nets 0
set routed_nets 0
set unrouted {}
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK RESET SCAN} || [$net isSpecial]} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL" && [$net getWire] ne ""} {
    incr routed_nets
  } elseif {[llength $unrouted] < 10} {
    lappend unrouted [$net getName]
  }
}
puts "signal nets $routed_nets routed of $signal_nets"
foreach name $unrouted {
  puts "unrouted $name"
}
puts "== end"
sta::redirect_file_end
