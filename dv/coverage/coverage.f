dv/coverage/bsq_coverage.sv
dv/coverage/bsq_coverage_exit.cpp
