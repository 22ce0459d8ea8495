rtl/bsq_pkg.sv
rtl/bsq_regs.sv
dv/unit/regs/tb_regs.sv
