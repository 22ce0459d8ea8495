+define+TB_PEEL_SMALL_LIST
rtl/bsq_pkg.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_vertex_plane_locate.sv
rtl/bsq_vertex_plane_read.sv
rtl/bsq_vertex_plane.sv
rtl/bsq_peeler_scan.sv
rtl/bsq_peeler_lookup.sv
rtl/bsq_peeler_climb.sv
rtl/bsq_peeler_walk.sv
rtl/bsq_peeler_order.sv
rtl/bsq_peeler.sv
dv/model/bsq_model_pkg.sv
dv/unit/peel/tb_peel_plane.sv
dv/unit/peel/tb_peel.sv
