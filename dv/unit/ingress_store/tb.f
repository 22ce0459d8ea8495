--top-module tb_ingress_store
rtl/bsq_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_erasure_ring.sv
rtl/bsq_window_store.sv
rtl/bsq_ingress_buffer.sv
rtl/bsq_ingress_unpack.sv
rtl/bsq_ingress_readout.sv
rtl/bsq_ingress.sv
dv/unit/ingress_store/tb_ingress_store.sv
