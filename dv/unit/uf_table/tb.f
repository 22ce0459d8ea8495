rtl/bsq_pkg.sv
rtl/bsq_ram_1r1w.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
dv/unit/uf_table/tb_uf_table.sv
