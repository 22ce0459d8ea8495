# Boneset-QEC timing constraints, 600 MHz (times in ps, loads in fF)
# The same file constrains a single unit as the top, whose ports are clk_i
# and rst_ni.
set clk_period 1666.667
if {[llength [get_ports -quiet clk]]} {
  set clock_port clk
  set reset_port rst_n
} else {
  set clock_port clk_i
  set reset_port rst_ni
}
create_clock -name core_clock -period $clk_period [get_ports $clock_port]

# Ports: the logic outside the block takes up to 30 % of the period, and the
# receiving flops need 50 ps of hold (the negative minimum output delay).
set input_max [expr {0.30 * $clk_period}]
set input_min 50
set output_max [expr {0.30 * $clk_period}]
set output_min -50

set_input_delay -max $input_max -clock core_clock [all_inputs -no_clocks]
set_input_delay -min $input_min -clock core_clock [all_inputs -no_clocks]
set_output_delay -max $output_max -clock core_clock [all_outputs]
set_output_delay -min $output_min -clock core_clock [all_outputs]

# Every input is driven by a small buffer of the library, and every output
# sees the input pins of about four such buffers (fF)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4.0 [all_outputs]

# The block's rst_n is asserted asynchronously and only reaches the two-flop
# reset synchronizer, which releases it on the clock, so no path from it is
# timed, at the block or at the synchronizer laid out alone. Every other unit
# takes its reset from the synchronizer's flop, so recovery and removal at
# its flops are timed from its rst_ni like any other input.
if {$::env(DESIGN_NAME) in {bsq_decoder bsq_reset_sync}} {
  set_false_path -from [get_ports $reset_port]
}
