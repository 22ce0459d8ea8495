# Cluster table proofs with 8-bit labels and 4 clusters
[tasks]
prove_structure prove
prove_attributes prove
prove_totals prove
bmc
cover

[options]
prove: mode prove
prove: depth 1
bmc: mode bmc
bmc: depth 12
cover: mode cover
cover: depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D BSQ_RAM_KEPT=1 -G Labels=4 --top bsq_uf_table_props bsq_pkg.sv bsq_ram_1r1w.sv bsq_uf_root_flags.sv bsq_uf_table.sv bsq_uf_table_shadow.sv bsq_uf_table_props.sv
prep -top bsq_uf_table_props
# The answer checks against the reference union-find are bounded only
prove: chformal -assert -remove */*a_find_rsp* */*a_peel_rsp */*a_merge_rsp */*a_alloc_rsp */*a_rsp_latency
# Each proof assumes only what the proofs before it have shown
prove_structure: chformal -assert -remove */*a_inv_ram_attr */*a_inv_writes_attr */*a_inv_stage2_attr */*a_inv_stage3_attr */*a_attr_current */*a_inv_size */*a_inv_parity */*a_inv_active */*a_size_kept */*a_parity_kept */*a_active_count
prove_attributes: chformal -assert2assume */*a_all_written */*a_chains_acyclic */*a_inv_alloc */*a_inv_count */*a_inv_flags */*a_inv_held */*a_inv_lanes */*a_inv_order */*a_inv_ram */*a_inv_shape */*a_inv_stage1 */*a_inv_stage2 */*a_inv_stage3 */*a_inv_store */*a_inv_union */*a_inv_writes */*a_one_accept */*a_parents_in_range */*a_queue_room */*a_ready_same */*a_root_current */*a_root_merge_no_round */*a_rsp_expected */*a_rsp_one_kind */*a_writes_allocated
prove_attributes: chformal -assert -remove */*a_inv_size */*a_inv_parity */*a_inv_active */*a_size_kept */*a_parity_kept */*a_active_count
prove_totals: chformal -assert2assume */*a_all_written */*a_chains_acyclic */*a_inv_alloc */*a_inv_count */*a_inv_flags */*a_inv_held */*a_inv_lanes */*a_inv_order */*a_inv_ram */*a_inv_shape */*a_inv_stage1 */*a_inv_stage2 */*a_inv_stage3 */*a_inv_store */*a_inv_union */*a_inv_writes */*a_one_accept */*a_parents_in_range */*a_queue_room */*a_ready_same */*a_root_current */*a_root_merge_no_round */*a_rsp_expected */*a_rsp_one_kind */*a_writes_allocated */*a_inv_ram_attr */*a_inv_writes_attr */*a_inv_stage2_attr */*a_inv_stage3_attr */*a_attr_current

[files]
../rtl/bsq_pkg.sv
model/bsq_ram_1r1w.sv
../rtl/bsq_uf_root_flags.sv
../rtl/bsq_uf_table.sv
bsq_uf_table_shadow.sv
bsq_uf_table_props.sv
bsq_uf_table_invariants.svh
