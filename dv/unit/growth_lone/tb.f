+define+TB_GROWTH_LONE
rtl/bsq_pkg.sv
rtl/bsq_growth_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
rtl/bsq_growth_list.sv
rtl/bsq_growth_label.sv
rtl/bsq_growth_grow.sv
rtl/bsq_growth_fuse.sv
rtl/bsq_growth_engine.sv
dv/model/bsq_model_pkg.sv
dv/tb/bsq_tb_pkg.sv
dv/unit/growth/tb_growth.sv
