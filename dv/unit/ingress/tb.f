rtl/bsq_pkg.sv
rtl/bsq_ingress_buffer.sv
rtl/bsq_ingress_unpack.sv
rtl/bsq_ingress_readout.sv
rtl/bsq_ingress.sv
dv/unit/ingress/tb_ingress.sv
