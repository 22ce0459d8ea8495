--top-module tb_model_capacity
+define+CAPACITY_ERASURE_RATE
rtl/bsq_pkg.sv
dv/model/bsq_model_pkg.sv
dv/unit/model_capacity/tb_model_capacity.sv
