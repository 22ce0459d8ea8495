# Cluster table proofs

The cluster table (`rtl/bsq_uf_table.sv`) is checked by SymbiYosys against a
reference union-find kept in the harness `bsq_uf_table_props`. The harness
drives the table's request ports as free inputs, computes every expected
response when the request is accepted and compares it with the response when
it comes back. A second module, `bsq_uf_table_shadow`, is bound into the table
and keeps a copy of the parent and attribute entries, written from the table's
own write ports, so we can look at the store directly without hierarchical
references.

Run it with `formal/run.sh` from anywhere. The script runs every task of
`bsq_uf_table.sby` side by side, writes to `build/formal/` and fails unless
each task reports PASS. The same harness runs in simulation as the unit test
`dv/unit/uf_formal_props` (200,000 cycles of random requests, 10 labels).

## Configuration and depth

| Item | Value |
| --- | --- |
| Label width | 8 bits, the smallest the table elaborates with |
| Cluster capacity | 4 labels in the proof, 10 in the simulation |
| Engine | smtbmc with Bitwuzla |
| Task `bmc` | bounded model check, 13 steps, reset in step 0 |
| Task `cover` | every cover statement reached within 13 steps |

The proof is bounded. Each step costs about three times the previous one.
The `bmc` task takes about 18 minutes at 13 steps (4 minutes at 12), the
`cover` task about 15 seconds. An unbounded proof (k-induction or abc pdr)
was not attempted.

## Properties

| Name | Module | Checks |
| --- | --- | --- |
| `a_find_rsp_0`, `a_find_rsp_1`, `a_peel_rsp` | props | label, root, root attributes and tag of every find answer equal the reference |
| `a_merge_rsp` | props | survivor, absorbed label, joined flag and survivor attributes of every merge equal the reference (size the sum, parity the XOR, flags the OR, survivor's own seed) |
| `a_alloc_rsp` | props | labels count up from 0 after a clear, the full flag is set past the capacity |
| `a_rsp_expected`, `a_rsp_one_kind`, `a_find_rsp_valid` | props | answers come back in acceptance order, one operation at a time |
| `a_rsp_latency` | props | every operation answers within 16 cycles of its acceptance |
| `a_one_accept`, `a_queue_room` | props | one operation is accepted a cycle, at most three answers are outstanding |
| `a_size_kept`, `a_parity_kept` | shadow | once drained, the sizes of the roots add up to the sizes allocated and added, and their parities XOR to the parities allocated and flipped |
| `a_active_count` | shadow | once drained, `active_count_o` equals the roots with odd parity and no boundary |
| `a_chains_acyclic`, `a_parents_in_range` | shadow | in every cycle, following parents from any allocated label reaches a root within (labels - 1) steps and never leaves the allocated labels |
| `a_writes_allocated`, `a_all_written` | shadow | writes touch allocated labels only, and every allocation is written |
| `a_parent_read_forwarded`, `a_attr_read_forwarded` | shadow | a read of a word that was being written is only used when the entry is forwarded |

Every property is written once as a clocked assertion of a single expression,
which Yosys takes, and again as an implication (the `s_` names) for
simulation only.

The table is "drained" when every operation that answers has answered and
no update was accepted after the last of them, which is how the growth
engine uses a find as a fence.

## Assumptions

* Reset is low in step 0 only. Clear comes only when the table is drained
  and no request is offered in the same cycle.
* Requests name labels that have been accepted for allocation.
* Allocations carry size 1 or 2, as the load rules allocate, and the total
  size stays below the 13-bit limit.

## Known limits

* Yosys reads the RAM wrapper with `SYNTHESIS` defined, so a read of a word
  written in the same cycle returns the old word rather than X. The two
  `read_forwarded` properties stand in for the X model, and the simulation
  runs the X model itself.
* With four labels every parent entry sits in one parent word and the labels
  use two attribute words, so hazards between different parent words are not
  reached in the proof. The simulation with 10 labels reaches them.
* The bound of 13 steps allows only a few operations before the last answer.
  A planted path-compression bug (compression making the label its own root)
  needs a chain of two merges and two finds of the same label, so the proof
  finds it in step 12 but not within 10 steps.
* The shadow is connected to internal names of the table (write ports, read
  enables, execute stage, forwarding registers), so it must follow renames
  there.
* The expected-answer queue holds four entries. A table that keeps more than
  three answers outstanding fails `a_queue_room`, and the queue must then be
  made deeper.

## Deliberate test bugs

`formal/mutants.sh sim` and `formal/mutants.sh formal DEPTH` apply each of
these deliberate test bugs to a copy of the table in `build/formal/mutants`
and expect a failing check. They never touch `rtl/`.

| Name | Bug |
| --- | --- |
| `tie_break` | on equal size the larger root label survives |
| `parity` | the survivor keeps its own parity |
| `size_drop` | sizes are ORed instead of added |
| `no_par_fwd` | last cycle's parent write is not forwarded to operand a |
| `no_attr_fwd` | last cycle's attribute write is not forwarded to operand b |
| `hazard_off` | no stall on a read of a word being written |
| `compress_self` | path compression makes the label its own root |
| `compress_cycle` | path compression points the root back at the label |
| `active_drop` | an active allocation does not count as active |

In simulation every one is caught. `parity` and `size_drop` are caught first
by the table's own assertions, which Yosys does not read. In the proof at 10
steps all but `compress_self` and `compress_cycle` are caught, and at 13
steps those two are caught as well (`a_find_rsp_0` in step 12 and
`a_chains_acyclic` in step 11).
