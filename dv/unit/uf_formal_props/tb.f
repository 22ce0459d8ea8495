+incdir+formal
rtl/bsq_pkg.sv
formal/model/bsq_ram_1r1w.sv
rtl/bsq_uf_root_flags.sv
rtl/bsq_uf_table.sv
formal/bsq_uf_table_shadow.sv
formal/bsq_uf_table_props.sv
dv/unit/uf_formal_props/uf_formal_props_driver.sv
dv/unit/uf_formal_props/tb_uf_formal_props.sv
--top-module tb_uf_formal_props
