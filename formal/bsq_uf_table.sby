# Cluster table proof, bounded to 14 steps, 8-bit labels and 4 clusters
[tasks]
bmc
cover

[options]
bmc: mode bmc
cover: mode cover
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G Labels=4 --top bsq_uf_table_props bsq_pkg.sv bsq_ram_1r1w.sv bsq_uf_root_flags.sv bsq_uf_table.sv bsq_uf_table_shadow.sv bsq_uf_table_props.sv
prep -top bsq_uf_table_props

[files]
../rtl/bsq_pkg.sv
../rtl/bsq_ram_1r1w.sv
../rtl/bsq_uf_root_flags.sv
../rtl/bsq_uf_table.sv
bsq_uf_table_shadow.sv
bsq_uf_table_props.sv
