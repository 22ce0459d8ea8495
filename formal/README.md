# Cluster table proofs

The cluster table (`rtl/bsq_uf_table.sv`) is checked by SymbiYosys against a
reference union-find kept in the harness `bsq_uf_table_props`. The harness
drives the table's request ports as free inputs, computes every expected
response when the request is accepted and compares it with the response when
it comes back. A second module, `bsq_uf_table_shadow`, is bound into the table
and keeps a copy of the parent and attribute entries, written from the
execute stage's label writes, so we can look at the store directly without
hierarchical references. The harness builds the table with `Interleave` off,
so that labels 4k to 4k + 3 share a word and every read of the proof's four
labels meets every write.

Run it with `formal/run.sh` from anywhere. The script runs every task of
`bsq_uf_table.sby` side by side, writes to `build/formal/` and fails unless
each task reports PASS. The same harness runs in simulation as the unit test
`dv/unit/uf_formal_props` (200,000 cycles of random requests, 10 labels).

## Configuration and depth

| Item | Value |
| --- | --- |
| Label width | 8 bits, the smallest the table elaborates with |
| Cluster capacity | 4 labels in the proof, 10 in the simulation |
| Lost flags | one per label of the capacity, so 4 in the proof |
| Engine | smtbmc with Bitwuzla |
| Task `bmc` | bounded model check, 14 steps (0 to 13), reset in step 0 |
| Task `cover` | every cover statement reached within 14 steps |

The proof is bounded. Each step costs about three times the previous one.
On this version of the table (lost flags set from the loser write in flight,
moves to the survivor of the two unions ahead, held compressions) the `bmc`
task passed in 679 seconds and the `cover` task in 42 seconds, run side by
side by `make formal` on a loaded machine. The covers show a merge of two
roots in stage 3 (step 6), a go-round and a joined merge (step 8), a find
that answers with a root other than its label (step 9) and a drained table
after merges (step 10), so the last five steps check states after a
go-round. The table with root flags set by stage 3 passed the same 14 steps
in 599 seconds, and at 15 steps in 27 minutes. The 15-step run has not been
repeated on this version, and the default stays at 14 to keep `make formal`
near ten minutes.
An unbounded proof (k-induction or abc pdr) was not attempted.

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
| `a_chains_acyclic`, `a_parents_in_range` | shadow | in every cycle, following parents from any allocated label reaches a root within (labels - 1) steps and never leaves the allocated labels |
| `a_writes_allocated`, `a_all_written` | shadow | allocations write allocated labels only, and every allocation is written |
| `a_root_current`, `a_attr_current` | shadow | a lane that the execute stage takes as finished names a root of the store, and holds that root's current attributes, so every correction of a read is right |
| `a_root_merge_no_round` | shadow | a merge whose two lanes stage 2 found finished never goes round in stage 3, so such merges run at one a cycle |

Every property is written once as a clocked assertion of a single expression,
which Yosys takes, and again as an implication (the `s_` names) for
simulation only.

The table is "drained" when every operation that answers has answered and
no update was accepted after the last of them, which is how the growth
engine uses a find as a fence.

## Assumptions

* Reset is low in step 0 only. Clear comes only when the table is drained
  and no request is offered in the same cycle.
* One kind of request is offered a cycle, or an update together with a find
  on lane 0 alone, because the readies do not arbitrate between ports.
* Requests name labels that have been accepted for allocation.
* Allocations carry size 1 or 2, updates add 0 to 3, and the total size
  stays below the 13-bit limit.

## Known limits

* Yosys reads the RAM wrapper with `SYNTHESIS` defined, so a read of a word
  written in the same cycle returns the old word rather than X. With label
  writes the old word holds the right values of the other labels, so the
  proof cannot see a missing go-round after such a read. The simulation runs
  the X model, but that model puts X only in the bits being written and
  keeps the other labels of the word, so it cannot see a missing go-round
  either. The mutants `no_parent_collision` and `no_attr_collision` below
  survive for this reason.
* With four labels every label sits in parent word 0 and attribute word 0,
  so every read meets every write, but hazards between different words are
  not reached in the proof. The simulation with 10 labels reaches them.
* An operation answers 4 cycles after acceptance and 3 more a go-round, so
  within the bound only the first few operations can go round, and chains of
  more than two hops cannot occur with four labels.
* The shadow is connected to internal names of the table (writes, execute
  stage), so it must follow renames there.
* Yosys defines `SYNTHESIS`, so the table's own assertions (its invariants
  and handshake properties) run in simulation only. The properties above
  are the ones proved.
* The expected-answer queue holds eight entries. A table that keeps more
  than seven answers outstanding fails `a_queue_room`, and the queue must
  then be made deeper.

## Deliberate test bugs

`formal/mutants.sh sim` and `formal/mutants.sh formal DEPTH` apply each of
these deliberate test bugs to a copy of the table in `build/formal/mutants`
and expect a failing check. They never touch `rtl/`.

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

`formal/mutants.sh sim` catches 15 of the 17 on this version of the table.
`parity`, `size_drop` and `held_self` are caught first by the table's own
assertions, `compress_self` by the answer latency bound, because the wrong
parent sends the walk round for good, `tie_break` by `a_merge_rsp`,
`no_parent_met` and `no_fresh_check` by `a_find_rsp_0`, `ghost_executes` by
the table's `a_ghost_quiet`, `active_drop` by `a_active_count`, and the
other attribute and root bugs by `a_attr_current` and `a_root_current`.
`no_parent_collision` and `no_attr_collision` survive (see the known limits
above). They also survive when applied to the table before this version,
with root flags set by stage 3, so the earlier statement that the simulation
caught them did not hold in this flow. The formal mode has not been run on
this version.
