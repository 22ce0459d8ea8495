# Sourced before clock tree synthesis and before global routing. The flow's
# repair_timing stops hold repair once the buffers it inserted reach 20 % of
# the instances. A unit laid out alone sees its inputs arrive 50 ps after the
# clock edge at the port (the constraint's minimum input delay) while its
# clock tree puts roughly 300 ps of latency on its flops, so every flop fed
# from a port needs hold buffers, and the vertex plane has more such flops
# than the cap allows. This lifts the cap; it changes no constraint and no
# margin.
if {[llength [info procs bsq_flow_repair_timing_helper]] == 0} {
  rename repair_timing_helper bsq_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    bsq_flow_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
