--top-module tb_extractor
rtl/bsq_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_erasure_ring.sv
rtl/bsq_window_store.sv
rtl/bsq_defect_extractor.sv
dv/model/bsq_model_pkg.sv
dv/unit/extractor/tb_extractor.sv
