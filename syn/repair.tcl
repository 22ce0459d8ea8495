# Sourced before clock tree synthesis and before global routing. A unit laid
# out alone sees its inputs change 50 ps after the clock edge at its ports
# (the minimum input delay of the constraints) while its clock tree puts
# about 300 ps of latency on its flops, so every flop fed from a port needs
# that much hold delay. Timing repair may therefore use the library's hold
# buffers (HB1xp67 to HB4xp67), which the platform keeps out of every other
# step with the other fractional drive strengths, and may insert as many
# buffers as the design has instances rather than the flow's 20 %. No
# constraint is changed.
set ::bsq_hold_buffers [get_lib_cells {HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R
  HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R}]

if {[llength [info procs bsq_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper bsq_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    unset_dont_use $::bsq_hold_buffers
    bsq_flow_repair_timing_helper {*}$args -max_buffer_percent 100
    set_dont_use $::bsq_hold_buffers
  }
}
