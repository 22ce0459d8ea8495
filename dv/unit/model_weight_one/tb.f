--top-module tb_model
+define+MODEL_WEIGHT_ONE
rtl/bsq_pkg.sv
dv/model/bsq_model_pkg.sv
dv/unit/model/tb_model.sv
