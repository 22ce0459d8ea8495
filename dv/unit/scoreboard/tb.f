--top-module tb_scoreboard
rtl/bsq_pkg.sv
dv/model/bsq_model_pkg.sv
dv/tb/bsq_scoreboard.sv
dv/unit/scoreboard/tb_scoreboard.sv
