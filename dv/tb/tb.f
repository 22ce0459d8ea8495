+define+BSQ_ENGINE_PHASE
+incdir+dv/tb
dv/model/bsq_model_pkg.sv
dv/tb/bsq_tb_pkg.sv
dv/tb/bsq_scoreboard.sv
dv/tb/bsq_ctrl_bfm.sv
dv/tb/bsq_sink_bfm.sv
dv/tb/bsq_apb_bfm.sv
dv/tb/bsq_protocol_checks.sv
dv/tb/tb_top.sv
