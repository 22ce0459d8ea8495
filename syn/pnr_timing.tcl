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
puts "== end"
sta::redirect_file_end
