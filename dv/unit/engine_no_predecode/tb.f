+define+BSQ_NO_PREDECODE
rtl/bsq_pkg.sv
rtl/bsq_growth_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
rtl/bsq_vertex_plane_locate.sv
rtl/bsq_vertex_plane_read.sv
rtl/bsq_vertex_plane.sv
rtl/bsq_predecoder.sv
rtl/bsq_growth_list.sv
rtl/bsq_growth_label.sv
rtl/bsq_growth_grow.sv
rtl/bsq_growth_fuse.sv
rtl/bsq_growth_engine.sv
rtl/bsq_peeler_scan.sv
rtl/bsq_peeler_lookup.sv
rtl/bsq_peeler_climb.sv
rtl/bsq_peeler_walk.sv
rtl/bsq_peeler_order.sv
rtl/bsq_peeler.sv
dv/model/bsq_model_pkg.sv
dv/tb/bsq_tb_pkg.sv
dv/unit/engine/tb_engine.sv
