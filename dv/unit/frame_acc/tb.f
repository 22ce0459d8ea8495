rtl/bsq_pkg.sv
rtl/bsq_frame_acc.sv
dv/model/bsq_model_pkg.sv
dv/unit/frame_acc/tb_frame_acc.sv
