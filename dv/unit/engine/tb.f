rtl/bsq_pkg.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_vertex_plane.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
rtl/bsq_growth_pipe.sv
rtl/bsq_growth_neighbors.sv
rtl/bsq_growth_frontier.sv
rtl/bsq_growth_engine.sv
rtl/bsq_peeler_lookup.sv
rtl/bsq_peeler_order.sv
rtl/bsq_peeler_scan.sv
rtl/bsq_peeler_walk.sv
rtl/bsq_peeler_hold.sv
rtl/bsq_peeler.sv
dv/model/bsq_model_pkg.sv
dv/tb/bsq_tb_pkg.sv
dv/unit/engine/tb_engine.sv
