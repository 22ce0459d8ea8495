--top-module tb_model_lone_defect
+define+BSQ_NO_PREDECODE
rtl/bsq_pkg.sv
dv/model/bsq_model_pkg.sv
dv/unit/model_lone_defect/tb_model_lone_defect.sv
