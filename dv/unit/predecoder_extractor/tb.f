rtl/bsq_pkg.sv
rtl/bsq_predecoder.sv
rtl/bsq_defect_extractor.sv
dv/model/bsq_model_pkg.sv
dv/unit/predecoder_extractor/tb_predecoder_extractor.sv
