rtl/bsq_pkg.sv
rtl/bsq_window_ctrl.sv
rtl/bsq_basis_sched.sv
dv/unit/window_ctrl/tb_window_ctrl.sv
