rtl/bsq_pkg.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_erasure_ring.sv
dv/model/bsq_model_pkg.sv
dv/unit/erasure_ring/tb_erasure_ring.sv
