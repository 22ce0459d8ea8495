`verilator_config
// Coverage of the RTL and the covergroups only
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/model/*"
