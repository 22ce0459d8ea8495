rtl/bsq_pkg.sv
rtl/bsq_growth_pkg.sv
rtl/bsq_basis_sched.sv
rtl/bsq_decoder.sv
rtl/bsq_defect_extractor.sv
rtl/bsq_erasure_ring.sv
rtl/bsq_frame_acc.sv
rtl/bsq_growth_engine.sv
rtl/bsq_growth_fuse.sv
rtl/bsq_growth_grow.sv
rtl/bsq_growth_label.sv
rtl/bsq_growth_list.sv
rtl/bsq_ingress.sv
rtl/bsq_ingress_buffer.sv
rtl/bsq_ingress_readout.sv
rtl/bsq_ingress_unpack.sv
rtl/bsq_peeler.sv
rtl/bsq_peeler_lookup.sv
rtl/bsq_peeler_climb.sv
rtl/bsq_peeler_order.sv
rtl/bsq_peeler_scan.sv
rtl/bsq_peeler_walk.sv
rtl/bsq_plane_port.sv
rtl/bsq_predecoder.sv
rtl/bsq_ram_1p.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_regs.sv
rtl/bsq_reset_sync.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
rtl/bsq_vertex_plane.sv
rtl/bsq_vertex_plane_locate.sv
rtl/bsq_vertex_plane_read.sv
rtl/bsq_window_ctrl.sv
rtl/bsq_window_store.sv
