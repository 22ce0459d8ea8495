rtl/bsq_pkg.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_vertex_plane_locate.sv
rtl/bsq_vertex_plane_read.sv
rtl/bsq_vertex_plane.sv
dv/model/bsq_model_pkg.sv
dv/unit/plane/tb_plane.sv
