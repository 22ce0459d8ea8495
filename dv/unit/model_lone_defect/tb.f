--top-module tb_model_lone_defect
rtl/bsq_pkg.sv
dv/model/bsq_model_pkg.sv
dv/unit/model_lone_defect/tb_model_lone_defect.sv
