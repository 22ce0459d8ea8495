# Cluster table proofs

The cluster table (`rtl/bsq_uf_table.sv`) is checked by SymbiYosys against a
reference union-find kept in the harness `bsq_uf_table_props`. The harness
drives the table's request ports as free inputs, computes every expected
response when the request is accepted and compares it with the response when
it comes back. A second module, `bsq_uf_table_shadow`, is bound into the table
and keeps a copy of the parent and attribute entries, written from the
execute stage's label writes, so we can look at the store directly. The
harness builds the table with `Interleave` off, so that labels 4k to 4k + 3
share a word and every read of the proof's four labels meets every write.

Run it with `make formal` (that is, `formal/run.sh`). The script runs every
task of `bsq_uf_table.sby` side by side, writes to `build/formal/` and fails
unless each task reports PASS, so an undecided induction fails the target.
The same harness runs in simulation as the unit test `dv/unit/uf_formal_props`
(200,000 cycles of random requests, 10 labels), with every invariant below
as a concurrent assertion.

## Tasks

| Task | Mode | Result |
| --- | --- | --- |
| `prove_structure` | k-induction of depth 1 | unbounded: the invariants and properties of the store's shape, the pipeline and the handshakes |
| `prove_attributes` | k-induction of depth 1, assuming the invariants of `prove_structure` | unbounded: `a_attr_current` and the attribute invariants |
| `prove_totals` | k-induction of depth 1, assuming the invariants of both proofs above | unbounded: `a_size_kept`, `a_parity_kept`, `a_active_count` and the total invariants |
| `bmc` | bounded model check, 12 steps (0 to 11), reset in step 0 | every property, the answer checks included, within 12 steps only |
| `cover` | cover, 14 steps | every cover statement reached |

Every task uses smtbmc with Bitwuzla. A proof assumes only invariants that
an earlier proof has shown without them, so the three proofs together are
unbounded. The split keeps each induction small enough to decide: one task
with all of them was still open after six minutes, while the structural part
alone takes under two.

The answer checks (`a_find_rsp_*`, `a_peel_rsp`, `a_merge_rsp`, `a_alloc_rsp`,
`a_rsp_latency`) compare the table with the reference union-find through
the queue of expected answers, which no invariant ties to the pipeline yet.
They are removed from the proofs and hold only within the 12 steps of
`bmc`. The run times of each task are printed by `make formal`.

## Register file model

The proof and the unit test read the table with their own model of
`bsq_ram_1r1w` (`model/bsq_ram_1r1w.sv`) in place of the RTL wrapper. The
Liberty and LEF of the register files leave open what a read returns for a
word written in the same cycle, the bits outside the write mask included, so
the model returns any value for the whole word (a free input in the proof, a
random word in simulation). The RTL wrapper keeps the other labels of the
word, which hid a table that takes such a read as valid. The proof keeps only
word 0 of each memory (`BSQ_RAM_KEPT=1`), which holds all four labels, and a
read of any other word returns any value, so the smaller model can only make
the proof harder.

## Properties

| Name | Module | Checks |
| --- | --- | --- |
| `a_find_rsp_0`, `a_find_rsp_1`, `a_peel_rsp` | props | label, root, root attributes and tag of every find answer equal the reference, an update taken in the same cycle applied first |
| `a_merge_rsp` | props | survivor, absorbed label, joined flag and survivor attributes of every merge equal the reference (size the sum, parity the XOR, flags the OR) |
| `a_alloc_rsp` | props | labels count up from 0 after a clear, the full flag is set past the capacity |
| `a_rsp_expected`, `a_rsp_one_kind`, `a_find_rsp_valid` | props | answers come back in acceptance order, one operation at a time |
| `a_rsp_latency` | props | every operation answers within 64 cycles of its acceptance |
| `a_one_accept`, `a_ready_same`, `a_queue_room` | props | one operation is accepted a cycle (an update may come with a lane-0 find), every ready is the same signal, at most seven answers are outstanding |
| `a_size_kept`, `a_parity_kept` | shadow | once drained, the sizes of the roots add up to the sizes allocated and added, and their parities XOR to the parities allocated and flipped |
| `a_active_count` | shadow | once drained, `active_count_o` equals the roots with odd parity and no boundary |
| `a_chains_acyclic`, `a_parents_in_range` | shadow | in every cycle, following parents from any written label reaches a root within (labels - 1) steps and never leaves the written labels |
| `a_writes_allocated`, `a_all_written` | shadow | allocations write allocated labels only, and every allocation is written |
| `a_root_current`, `a_attr_current` | shadow | a lane that the execute stage takes as finished names a root of the store, and holds that root's current attributes, so every correction of a read is right |
| `a_root_merge_no_round` | shadow | a merge whose two lanes stage 2 found finished never goes round in stage 3, so such merges run at one a cycle |

The table is "drained" when every operation that answers has answered and
no update was accepted after the last of them, which is how the growth
engine uses a find as a fence.

## Invariants

The properties alone are not inductive, so `bsq_uf_table_invariants.svh`
(included by the harness) adds the invariants below. They reach into the
table, the shadow, the root flags and the register file model by
hierarchical reference, so they must follow renames there. The proof takes
them as immediate assertions of one expression each, which hold in the state
that the next one is built from. Simulation takes the same expressions as
concurrent assertions.

| Name | Holds in every cycle |
| --- | --- |
| `a_inv_shape` | every valid stage holds a known operation with the lanes its kind uses |
| `a_inv_count` | the table, the shadow and the reference agree on the labels allocated, at most the capacity, and the labels written are those answered plus the answer in flight |
| `a_inv_alloc` | a label is allocated exactly when it is written or its allocation is in a stage, never both, and allocations in flight name distinct labels |
| `a_inv_store` | the parent of a written label is written, and its root is a root |
| `a_inv_ram`, `a_inv_ram_attr` | both copies of word 0 hold the store, but for the label written in this cycle |
| `a_inv_writes`, `a_inv_writes_attr` | the writes in flight (this cycle's and the one before) are in the store unless replaced, name written labels, and their slot masks match their labels |
| `a_inv_flags` | the lost flag of a label is set exactly when it is written and not its own root, but for the loser of the union in flight |
| `a_inv_union` | the union in flight wrote its loser's parent and its survivor's attributes, and the survivor is a root |
| `a_inv_lanes` | every lane in a stage, ghosts included, names allocated labels of one cluster, a label not yet written has its allocation in an older stage, and a lane that has walked starts at a label that is not a root |
| `a_inv_stage1` | a parent read that met no foreign write equals the store's parent, or the label itself for a fresh allocation |
| `a_inv_stage2`, `a_inv_stage2_attr` | the parent held in stage 2 is in the lane's cluster (the label itself after a foreign write), and its attributes equal the store's |
| `a_inv_stage3`, `a_inv_stage3_attr` | a lane finished in stage 3 holds a root and its attributes, the others a label of their cluster |
| `a_inv_held` | a held compression points its label into its own cluster and never at a label below it |
| `a_inv_totals` | the sizes and parities of the roots plus those of the operations in flight equal the totals accepted, and `active_count_o` counts the roots that are odd and off the boundary |
| `a_inv_order` | answers owed equal the answering operations in the stages plus the answer registers, the youngest operation in flight decides whether the last request was an update, a go-round was foreseen, ghosts follow a go-round, a held compression means the table is not drained, and one answer register is valid at most |

The age of the stages is what makes "drained" provable. Stage 3 holds the
oldest operation unless ghosts wait. In the cycle after a go-round stage 1
holds the operation that went round (the oldest) and stage 2 the youngest
ghost, and a cycle later stage 2 holds the oldest and stage 3 the youngest.

## Assumptions

* Reset is low in step 0 only. Clear comes only when the table is drained
  and no request is offered in the same cycle.
* One kind of request is offered a cycle, or an update together with a find
  on lane 0 alone, because the readies do not arbitrate between ports.
* Requests name labels that have been accepted for allocation.
* Allocations carry size 1 or 2, updates add 0 to 3, and the total size
  stays below the 13-bit limit.

## Known limits

* Four labels fill one parent word and one attribute word, so every read
  meets every write, but hazards between different words are not reached in
  the proof. The simulation with 10 labels reaches them, and checks the
  register file invariants only for word 0.
* The answer checks are bounded (see the tasks above). Each bmc step costs
  about twice the one before, and step 12 was still open after 15 minutes.
* Yosys defines `SYNTHESIS`, so the table's own assertions (its invariants
  and handshake properties) run in simulation only.
* The expected-answer queue holds eight entries. A table that keeps more
  than seven answers outstanding fails `a_queue_room`, and the queue must
  then be made deeper.

## Deliberate test bugs

`formal/mutants.sh sim [NAME...]` and `formal/mutants.sh formal DEPTH
[NAME...]` apply each of these deliberate test bugs (or the named ones) to a
copy of the table in `build/formal/mutants` and expect a failing check. The
formal mode runs the `bmc` task to the given depth, so a kill is a real
trace from reset. They never touch `rtl/`.

| Name | Bug |
| --- | --- |
| `tie_break` | on equal size the larger root label survives |
| `parity` | the survivor keeps its own parity |
| `size_drop` | sizes are ORed instead of added |
| `no_parent_forward` | a parent read misses the write of its own label made in the cycle after it |
| `no_parent_met` | a parent read misses the write of its own label that it met |
| `no_attr_forward` | an attribute read misses the write of its own root made in the cycle after it |
| `no_late_forward` | stage 3 misses the attribute write made in the cycle before it |
| `no_parent_collision` | a parent read that met a write to another label of its word is taken as read |
| `no_attr_collision` | an attribute read that met a write to another label of its word is taken as read |
| `no_moved_check` | a parent that lost the union of the cycle before is taken as a root |
| `no_joined_check` | a parent that loses the union in stage 3 in the same cycle is taken as a root |
| `no_fresh_check` | a label allocated just ahead is read as if its self pointer were written |
| `ghost_executes` | a ghost executes in stage 3 like a live operation |
| `loser_stays_root` | a union never sets the loser's lost flag |
| `held_self` | a held compression makes the label its own root |
| `compress_self` | path compression makes the label its own root |
| `active_drop` | an allocation does not count as active |

On this version of the table every bug is caught. `formal/mutants.sh formal
8` kills 11 of them: `parity` and `size_drop` by `a_inv_parity` and
`a_inv_size`, `no_parent_forward`, `no_parent_met`, `no_fresh_check` and
`no_parent_collision` by `a_inv_stage1`, `no_attr_forward` and
`no_attr_collision` by `a_inv_stage2_attr`, `no_late_forward` by
`a_inv_stage3_attr`, `no_joined_check` by `a_inv_stage3` and `active_drop`
by `a_inv_active`. The other six need more than 8 steps and are caught by
`formal/mutants.sh sim`: `tie_break` by `a_merge_rsp`, `no_moved_check` by
`a_root_current`, `ghost_executes` by the table's `a_ghost_quiet`,
`loser_stays_root` and `compress_self` by `a_inv_flags`, and `held_self` by
the table's own assertion on held compressions. The two collision bugs
survived before, because the RTL wrapper's model keeps the other labels of a
word that is read and written in the same cycle.
