# Setup timing of the synthesized netlist at the slow corner, before placement
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Before placement the synchronized reset is one unbuffered net with a pin
# on nearly every flop, so the recovery and removal checks and the paths from
# the reset synchronizer are left to make pnr. A unit as the top has its
# reset port excluded by the SDC instead.
set sta_recovery_removal_checks_enabled 0
if {$::env(DESIGN_NAME) == "bsq_decoder"} {
  set synchronizer [get_cells u_reset_sync/*]
  if {[llength $synchronizer] == 0} {
    error "no reset synchronizer cells found"
  }
  set_false_path -from $synchronizer
}

sta::redirect_file_begin $::env(REPORTS_DIR)/synth_timing.txt

puts "== worst setup slack"
report_worst_slack -max -digits 1

puts "== ten worst paths"
report_checks -path_delay max -group_path_count 10 -sort_by_slack -format summary -digits 1

puts "== failing endpoints"
report_checks -path_delay max -group_path_count 1000000 -slack_max 0 -sort_by_slack \
  -format end -digits 1

puts "== worst path"
report_checks -path_delay max -fields {fanout capacitance slew} -digits 1

# Port paths, the worst one of each bus, so every interface is judged apart
proc port_buses {ports} {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [regsub {\[\d+\]$} [get_full_name $port] ""] $port
  }
  return $buses
}

puts "== input ports"
dict for {bus ports} [port_buses [all_inputs -no_clocks]] {
  puts "port $bus"
  report_checks -path_delay max -from $ports -format summary -digits 1
}

puts "== output ports"
dict for {bus ports} [port_buses [all_outputs]] {
  puts "port $bus"
  report_checks -path_delay max -to $ports -format summary -digits 1
}

puts "== port to port paths"
report_checks -path_delay max -from [all_inputs -no_clocks] -to [all_outputs] -group_path_count 20 \
  -sort_by_slack -format summary -digits 1

puts "== end"
sta::redirect_file_end
