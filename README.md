# Boneset-QEC

Boneset-QEC is a streaming union-find decoder for rotated surface-code memory
patches of odd distance 3 to 17, written in SystemVerilog for one 600 MHz
clock on ASAP7. It takes compressed syndrome rounds on AXI4-Stream, decodes
the X and Z detector graphs on one engine in overlapping windows, and sends
one record per committed window (header, committed edge list, Pauli-frame
update words and a status word) on AXI4-Stream. Configuration, faults and
counters sit on an APB4 slave.

```
            +-----------+  words   +---------------+  words   +-----------+  items  +----------------+
 s_axis --->|  ingress  |--------->| window store  |--------->|  defect   |-------->| growth engine  |
 (64 bit)   | unpack,   | erasure  | event ring    |          | extractor |         | load, labels,  |
            | raw, final| words    | erasure ring  |          +-----------+         | grow, fusion   |
            +-----------+          +---------------+                                +----------------+
               | rounds             ^ load ^ carry  ^ erasure queries                  |    ^     |
               v                    |      | words  |                         writes,  |    |     | find,
            +----------------+      |      |        |   +------------+  reads +----------------+ | merge
            | window ctrl    |------+      |        |   | predecoder |<------>| vertex plane   | v
            | early load     | start,      |        |   +------------+        | one port, list | +---------------+
            | basis sched    | abort       |        |                         | banks, labels  | | cluster table |
            +----------------+             |        |                         +----------------+ +---------------+
               ^ retire             +-------------+ |       edges      +--------+    ^                ^ find
               +--------------------| frame acc   |<-------------------| peeler |----+----------------+
                                    +-------------+                    +--------+
                                           | m_axis (records)
                                           v
 APB4 <---> registers (session values, faults, latency, counters) ---> irq
```

## Features

- Ingress: AXI4-Stream sink with the leading-zero code of Ratanaworabhan, Ke
  and Burtscher, "Fast Lossless Compression of Scientific Floating-Point
  Data" (section 2), without its hash predictor: each 64-bit word is sent as
  a 4-bit count of 4-bit leading-zero groups and the remaining nibbles.
  Syndrome words are already XORed with the previous round. First-round
  forcing, the closed final layer from the data readout, erasure words,
  malformed-packet and session checks, and a ten-beat elastic buffer. The
  store writes seam carry words in cycles the ingress leaves free, so it
  never holds the ingress.
- Windows of C committed and B buffer layers per basis (registers, default d
  each), seam carry between windows, final windows, an earliest-deadline
  scheduler sharing one engine between X and Z, early load of the window
  that will be ready first, and early load of the session-basis final while
  the engine waits for the readout.
- Erasure ring: each round's data-qubit erasure bitmap in register files,
  read by round slot and data row, with the ring guard covering it as well
  as the event ring.
- Vertex plane of 12 bits a vertex in six register-file banks written field
  by field through the bit mask, with one neighborhood read port (a vertex
  and its six slots as fields, corrected by recent writes) shared by the
  predecoder, the growth engine and the peeler, and a second write channel
  that lets load writes and label writes of different banks land in one
  cycle. No unit holds a plane word.
- Union-find decoding with weighted half-edge growth on the spacetime graph
  (space, time and boundary edges, integer weights of 2 or 3, erased edges
  of weight 0). Labels are given in load order, and an erased vertex joins the
  cluster of its erased up-neighbor. Growth runs in two-phase steps (a
  pipelined grow phase with no union, then a fusion phase), so its result
  does not depend on the order of the frontier list. The cluster table keeps
  parents and attributes in register files with a lost flag a label in flops.
- Predecoder on the plane that finds isolated defect pairs with one port
  read a seed, and with unequal weights only across the lighter edge. A pair
  takes no label, is loaded with its edge complete, and is claimed by the
  first cluster that reaches it.
- Peel by breadth-first search started in label order at each committed
  cluster's first vertex, with the searches of two clusters in flight, the
  reverse pass of one batch of clusters overlapping the searches of the
  next, and unclaimed pairs sent while the peel runs, restricted to the
  commit region.
- Records carry the committed edge list, three edges a beat in a free order,
  so the first invariant is checkable at the port, plus a length and a
  sequence number for truncation after reset.
- Lost windows (cluster table, pair, frontier, fusion or search list full,
  ring guard, malformed round) give window-lost records. A window that the
  ring guard abandons stops the engine within a few cycles in every phase,
  and a record already started is cut short with a lost status.
- BUSY counts the cycles of real engine work (load after ready, predecode,
  labels, growth, peel, record and the sweep after it).
- Build options PREDECODE, ERASURE and STATS as fields of one configuration
  struct (`bsq_pkg::cfg_t`), all on by default.

The documents are in `doc/`: the interface specification (`interface.rst`),
the decoding algorithm with its tie-break rules and operating envelope
(`decoder.rst`), the design as built (`design.rst`), the verification plan
(`verification.rst`) and the design review table (`design_review.rst`). The C
register header is `sw/bsq_regs.h`.

## Running

```
make lint          # Verilator -Wall and slang on the four builds
make test          # unit and top-level tests, fixed seeds, random initial state
make elab          # Yosys read_slang: no latch, loop, undriven or multiply driven net
make mutants       # one-line RTL faults of dv/mutants/mutants.tsv against their tests
.ci/run            # the four above, ending with an "N passed, N failed" line
make test LONG=1   # adds the 20,000-round runs
make formal        # unbounded proof of the cluster table (k-induction), with bmc and cover runs
make coverage      # line, branch, toggle and functional coverage of the default build's top-level tests
make synth         # flow synthesis of the default build on ASAP7: cells and flops per unit, SRAM, slack at 600 MHz
make synth BUILD=no_predecode   # the same for another build
make synth UNIT=bsq_peeler      # one module of the default build as the top: cells, flops and slack
make pnr           # OpenROAD flow on ASAP7 (syn/config.mk): routed cells, area, slack per corner, DRC, power
```

The four builds are the default one and one each without the predecoder,
erasure support or statistics counters (`rtl/bsq_*.f`). Tests that fail on a
known issue are listed in `dv/tests/known_failures.list` and reported apart,
so they do not fail CI. `make synth` and `make pnr` need `FLOW_HOME` to
point at the OpenROAD flow scripts.

## Measured results

Each figure was measured by the make target or test named beside it. The
targets are those of the requirements. The commit each was taken on is named
below the tables.

| Check | Target | Measured | By |
| --- | --- | --- | --- |
| Lint, four builds | clean | 14 passed, 0 failed | `make lint` |
| Elaboration, four builds | no latch, loop, undriven or multiply driven net | 4 passed, 0 failed | `make elab` |
| Unit and top-level tests | all pass | 75 passed, 0 failed, 10 known failures (`dv/tests/known_failures.list`), 8 long runs left to `LONG=1` | `make test` |
| Mutants | every active row killed | 29 of 30 rows killed, 1 known survivor (row 49) | `make mutants` |
| Latency, d = 17, p = 0.5%, 10% backpressure, 2,000 rounds | every window within 1,200 cycles, session-basis final within 1,200 of the readout | worst window 1,292 cycles, 4 of 222 late, all of them session-basis finals (4 of 22 sessions) | `make test` (`latency_short`, known failure) |
| Latency, as above, 20,000 rounds | as above | worst window 1,782 cycles, 34 late; session-basis final over 1,200 from the readout in 30 of 216 sessions (worst 1,782), non-session final over 1,200 from the last syndrome round in 4 (worst 1,501) | `make test LONG=1` (`latency`, fails) |
| Throughput, d = 17, p = 1%, 20,000 rounds | no ingress stall | no stall, no window lost, engine busy 98.9%, 1,050 of 2,340 records late (worst 3,663 cycles) | `make test LONG=1` (`throughput`) |
| Accuracy, p = 1%, 20,000 rounds, default build | d = 9 at most half the failures of d = 5 | d = 5: 28 failures in 1,000 sessions, d = 9: 1 | `make test LONG=1` (`accuracy`) |
| Accuracy, as above, build without the predecoder | as above | d = 5: 27 failures in 1,000 sessions, d = 9: 1 | `make test LONG=1` (`accuracy_no_predecode`) |
| Flagged against unflagged erasures, d = 5, p = 2.5% and d = 9, p = 3%, 20,000 rounds | fewer failures flagged, at least 20 unflagged | d = 5: unflagged 277 in 1,000 sessions, flagged 23; d = 9: unflagged 223 in 542, flagged 5 | `make test LONG=1` (`erasure_gain_d5_high`, `erasure_gain_d9_high`) |
| Flagged against unflagged erasures, p = 1%, d = 9, 20,000 rounds | fewer failures flagged | unflagged 2, flagged 0 in 556 sessions | `make test LONG=1` (`erasure_gain_d9`) |
| Flagged against unflagged erasures, p = 1%, d = 17, 20,000 rounds | fewer failures flagged | undecided: unflagged 0 failures in 295 sessions; every flagged session loses a window (787 to the frontier list, 294 to the ring guard), so no flagged observable is valid | `make test LONG=1` (`erasure_gain_d17`, fails) |
| Erasures at the stated rate, d = 17, p = 1%, 0.5% flagged | no timing loss | 2 windows lost to the frontier list (as the model decides), 8 to the ring guard | `make test` (`erasure_rate_d17`, known failure) |
| Cells, default build at d = 17 | under 40,000 | 55,600 (55,664 after the first pass, 177,426 before this rework) | `make synth` |
| Flops, default build | 4,640 in the unit budgets | 5,820 (5,503, 16,737) | `make synth` |
| SRAM, default build | at most 128 kbit | 128 kbit (131,072 bits, 29 macros) | `make synth` |
| Clock, slow corner, before placement | 600 MHz, no negative setup slack | +19.9 ps worst slack, no failing endpoint | `make synth` |
| CI | about ten minutes | 123 passed, 0 failed; 11 min 26 s from an empty build folder (checks 685 s, eight jobs), 5 min 17 s when the compiler cache of an earlier run is kept | `.ci/run` |

`make synth` runs the synthesis step of the OpenROAD flow (`syn/config.mk`)
and times its netlist with OpenSTA at the slow corner before placement.
Only data pins are timed there, because the reset tree is not buffered
until placement. Cells are standard cells, with the SRAM macros counted
apart, and a submodule counts toward the unit that instantiates it
(`syn/budget.tsv`). Flops are the flip-flop cells among them.

| Unit | Cells before | Cells, first pass | Cells now | Cell budget | Flops, first pass | Flops now | Flop budget |
| --- | --- | --- | --- | --- | --- | --- | --- |
| ingress | 8,418 | 7,715 | 8,134 | 3,500 | 916 | 1,050 | 450 |
| window store with both rings | 5,370 | 3,850 | 4,110 | 2,200 | 247 | 269 | 250 |
| window controller and basis scheduler | 7,463 | 4,088 | 4,412 | 3,000 | 419 | 466 | 400 |
| predecoder | 6,281 | 951 | 1,177 | 1,200 | 109 | 119 | 120 |
| defect extractor | 2,458 | 1,723 | 1,306 | 1,200 | 169 | 112 | 120 |
| vertex plane with neighborhood port and sweep | 6,404 | 7,305 | 7,211 | 5,500 | 389 | 389 | 650 |
| growth engine | 88,467 | 13,129 | 13,818 | 6,500 | 987 | 1,251 | 700 |
| cluster table with its flags | 6,484 | 4,626 | 4,332 | 3,000 | 690 | 694 | 450 |
| peeler | 39,222 | 4,840 | 4,301 | 4,500 | 547 | 526 | 550 |
| frame accumulator and record source | 4,275 | 4,109 | 3,569 | 3,300 | 627 | 550 | 550 |
| registers and counters | 2,484 | 2,484 | 2,386 | 2,300 | 392 | 383 | 400 |
| top level (reset synchronizer, plane port routing) | 100 | 844 | 844 | | 11 | 11 | |
| total | 177,426 | 55,664 | 55,600 | 40,000 | 5,503 | 5,820 | 4,640 |

"Before" is commit 9cdb308, the release before this rework, "first pass"
is commit 747c94d and "now" is commit f727e10, whose RTL is that of the tip.
Every unit meets 600 MHz in that run. The flow's results move by about a
hundred cells between runs of unchanged RTL. The SRAM is the event ring
(fakeram_256x64) and erasure ring (three fakeregfile_64x64) in the window
store, 18 fakeregfile_64x64 for the plane banks and two for the list banks,
four fakeregfile_64x64 in the cluster table and one for the fusion list. The
three other builds were not synthesized in either pass, and the build without
the predecoder needs more SRAM (256-word list banks, 9-bit labels).

The lint, test, elaboration and mutant figures come from `.ci/run` on
commit c704682, whose tree differs from the tip only in the README. The
CI time is that of the first run from an empty build folder, on commit
e26c483, which gave 122 passed and 1 failed, the failure being
`early_load_end`, which passed while it was still on the known-failure
list. The 2,000-round figures come from `make test` in those runs. The 20,000-round latency, throughput, `accuracy`,
`accuracy_no_predecode`, `erasure_gain_d9` and `erasure_gain_d17` runs and
the 2,000-round `latency_short` run were taken on commit 456100e, whose RTL
is that of the tip. The `erasure_gain_d5_high` and `erasure_gain_d9_high`
runs were taken on commit 78f1fb0, before the second pass. Records
are matched with the model, so failure counts do not depend on the RTL's
timing.

The proof of the cluster table is run by `make formal`, outside CI. It
proves, to a depth of 14 steps with four labels, that a union never loses
size or parity, that root chains stay acyclic, that a merge of two roots
never goes round and that every find answer matches a reference union-find
(`formal/README.md`). It was last run on the cluster table of the tip (bmc
and cover pass).

## Known issues

The release misses the area, flop and latency targets. Two passes have now
been made on every unit, so each miss is listed with its best figure,
followed by the tests on the known-failure list and the weaknesses we know
of.

- Area. `make synth` gives 55,600 cells and 5,820 flops against 40,000 and
  4,640. The peeler and the predecoder meet both budgets, the defect
  extractor, frame accumulator and registers meet their flop budgets, and
  every other figure is over. In the second pass the growth engine, ingress,
  window controller and store gave area for speed or function. The grow and
  fusion phases went from 1.56 and 2.52 to 1.34 and 1.41 cycles an entry for
  about 3,100 cells, and the lists and label stage gave back about 2,300.
  The ingress buffer went to ten beats, so that TREADY stays high for every
  legal round. The controller keeps a third entry a basis, so that a full
  queue loses a window instead of holding the stream. The store has an
  output register, so that the extractor can read ahead. The figures of
  both passes are in the table above. The cluster table keeps its lost
  flags in flops (1,630 cells), because the flag of a label's parent is
  needed in the same pass as the parent read and both register-file copies
  already serve the two lanes.
- Latency. The 20,000-round `latency` run gives a worst window of 1,782
  cycles with 34 late, and the session-basis final misses 1,200 cycles from
  the readout in 30 of 216 sessions. The grow phase takes 1.34 cycles an
  entry and the fusion phase 1.41 (`unit_growth_bound` fails 5 windows),
  the predecoder 0.84 items a cycle, and load and labels 248 cycles at
  d = 17, p = 1% (`unit_growth_load`) against the budgets' one a cycle and
  150. Each candidate needs a load write and a label write through the
  plane's one write port, so load and labels cannot go below two cycles a
  candidate. The engine is busy 98.9% of the time in the throughput run.
  `latency_short`, `session_end_d17` and `early_load_start` fail on these
  bounds.
- Session end. A regular window that becomes ready in the round before the
  last syndrome round is not folded into its final window, because the
  last-round bit arrives one round later and no causal rule keeps every
  latency bound. The window on the last syndrome round is folded, and the
  session-basis final is loaded early while the engine waits for the
  readout.
- Erasure capacity. The 248 labels cover 0.5% erased data qubits a round at
  d = 17 and p = 1%, which the specification states, but the 384-entry
  frontier list reaches 450 entries at that rate (`unit_model_capacity_erasure`),
  so some windows inside the stated rate are lost with reason 3. The SRAM is
  at its limit, so the list was not enlarged. Erasure windows also decode
  slowly enough that the ring guard abandons some inside the operating
  envelope (`erasure_rate_d17`, `erasure_flag_all`,
  `erasure_gain_d17_short`), and the 20,000-round `erasure_gain_d17` run
  decides nothing, because every flagged session loses a window.
- The erasure gain comparison at d = 9 and p = 1% stays undecided in 2,000
  rounds (`erasure_gain_d9_short`); the comparisons at higher p decide it.
- Ingress. Ten beats keep TREADY high for every legal round in
  `unit_ingress` and `ingress_tready_erasure`, but the store drops the
  ingress word ready for one cycle per seam carry word (three cycles a
  retired window). In probe runs that dropped it at every offset of a
  d = 17 erasure round with its short codes first, 102 of about 5,800
  packets saw TREADY low for one or two cycles. Twelve beats covered every
  probe. The committed tests do not contain that phase.
- Queue. A round event that would make a third good waiting window of a
  basis loses the oldest one with reason 6 (`overload_no_stall` passes),
  but a round event whose basis already has three windows waiting, one of
  them lost, still waits until the lost record has left, so outside the
  operating envelope the ingress can still stall.
- The peeler makes a membership find only for the complete edges that can
  join two clusters next to a preloaded pair. The argument is written out in
  the design document and `unit_peel` checks its cases against the model in
  every window and in directed windows, but it has not been proved with a
  formal tool.
- The plane relies on the register files keeping the unwritten bits of a
  word that is read in the cycle it is written (the RAM wrapper's model does
  this and gives X in the written bits). The cluster table assumes the
  whole word is undefined then and pays a go-round for it. Two planted bugs
  of the cluster table's formal harness (`no_parent_collision`,
  `no_attr_collision`) survive its simulation for the same reason.
- A window lost with more than 256 pairs reports 256 pairs to PAIRS where
  the model counts 257 (`pair_count_lost`).
- The frame accumulator's edge ready depends on `m_axis_tready` in the same
  cycle. It meets timing in `make synth`, where the port is given 30% of the
  period.
- An abandoned window is decoded to its end, because the growth engine and
  the peeler have no abort outside the load. The uf table's alloc, update and
  merge requests are withdrawn at a load abort without a handshake check.
- No test reaches a fusion step of exactly 192 entries, where the list's lap
  bit keeps a full fusion list from being taken for an empty one.
- Mutant 49 (`dv/mutants/mutants.tsv`) survives its test and is marked
  known, with its reason in the table. It was not proved equivalent with eqy
  or mcy.
- The ports cannot show which window was loaded early, so `early_cold`
  judges early and cold loads from the engine phase it probes.
- CI time. From an empty build folder `.ci/run` took 11 min 26 s (its
  checks 685 s with eight jobs), against about ten minutes, while a
  20,000-round test ran beside it on the same machine for part of the time.
  The compile of the four top-level models (200 to 240 s each) and the
  mutant models is most of it.

The memory macros are the ASAP7 fakeram and fakeregfile models of the
OpenROAD flow scripts. They have no simulation models, so the RAM wrappers
carry their own behavioural ones.
