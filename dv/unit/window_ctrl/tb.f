rtl/bsq_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_erasure_ring.sv
rtl/bsq_window_store.sv
rtl/bsq_window_ctrl.sv
rtl/bsq_basis_sched.sv
dv/unit/window_ctrl/tb_window_ctrl.sv
