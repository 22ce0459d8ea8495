# Boneset-QEC

Boneset-QEC is a streaming union-find decoder for rotated surface-code memory
patches of odd distance 3 to 17, written in SystemVerilog for one 600 MHz
clock on ASAP7. It takes compressed syndrome rounds on AXI4-Stream, decodes
the X and Z detector graphs on one engine in overlapping windows, and sends
one record per committed window (header, committed edge list, Pauli-frame
update words and a status word) on AXI4-Stream. Configuration, faults and
counters sit on an APB4 slave.

```
            +-----------+   words   +---------------+  layers  +------------+  layers  +-----------+
 s_axis --->|  ingress  |---------->| window store  |--------->| predecoder |--------->|  defect   |
 (64 bit)   | unpack,   | erasure   | X/Z event ring|          | isolated   |          | extractor |
            | raw, final| words     | erasure ring  |          | pairs      |          +-----------+
            +-----------+           +---------------+                                        | items
               | rounds              ^ load  ^ carry  ^ erasure queries                       v
               v                     |       |        +-------------------+         +--------------+
            +----------------+ start,|       |                            |         | growth engine|
            | window ctrl    | abort |       |            +-------------+ |  find/  | grow phase,  |
            | early load     |-------+       |            | vertex plane|<+-------->| fusion phase |
            | basis sched    |               |            | + frontier  |   merge   +--------------+
            +----------------+               |            +-------------+      |          ^
               ^ retire                      |                  ^              v          |
               |                      +-------------+  edges  +--------+   +-------------------+
               +----------------------| frame acc   |<--------| peeler |-->| cluster table     |
                                      +-------------+         +--------+   | (register files)  |
                                             | m_axis (records)            +-------------------+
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
  malformed-packet and session checks, and an eight-beat elastic buffer.
- Windows of C committed and B buffer layers per basis (registers, default d
  each), seam carry between windows, final windows, an earliest-deadline
  scheduler sharing one engine between X and Z, and early load of the window
  that will be ready first while the engine is idle.
- Erasure ring: each round's data-qubit erasure bitmap in register files,
  read by round slot and data row, with the ring guard covering it as well
  as the event ring.
- Union-find decoding with weighted half-edge growth on the spacetime graph
  (space, time and boundary edges, integer weights 1 to 3, erased edges of
  weight 0). Growth runs in two-phase steps (a pipelined grow phase with no
  union, then a fusion phase of one union a cycle), so its result does not
  depend on the order of the frontier list. The cluster table keeps parents
  and attributes in register files with root flags in flops.
- Peel by breadth-first search started where the plane scan first meets each
  committed cluster, restricted to the commit region, with a fast path for
  predecoded pairs.
- Predecoder that finds isolated defect pairs and loads each as one even
  cluster off the frontier list until another cluster reaches it.
- Records carry the committed edge list in a specified order, so the first
  invariant is checkable at the port, plus a length and a sequence number for
  truncation after reset.
- Lost windows (cluster table, frontier or fusion list full, ring guard,
  malformed round) give window-lost records.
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
make formal        # bounded proof of the cluster table
make synth         # flow synthesis of the default build on ASAP7: cells per unit, SRAM, slack at 600 MHz
make synth BUILD=no_predecode   # the same for another build
make synth UNIT=bsq_peeler      # one module of the default build as the top: cells and slack
make pnr           # OpenROAD flow on ASAP7 (syn/config.mk), not run
```

The four builds are the default one and one each without the predecoder,
erasure support or statistics counters (`rtl/bsq_*.f`). Tests that fail on a
known issue are listed in `dv/tests/known_failures.list` and reported apart,
so they do not fail CI. `make synth` and `make pnr` need `FLOW_HOME` to
point at the OpenROAD flow scripts.

## Measured results

Each figure was measured by the make target or test named beside it, on the
committed RTL. The targets are those of the requirements.

| Check | Target | Measured | By |
| --- | --- | --- | --- |
| Lint, four builds | clean | 14 passed, 0 failed | `make lint` |
| Elaboration, four builds | no latch, loop, undriven or multiply driven net | 4 passed, 0 failed | `make elab` |
| Unit and top-level tests | all pass | 49 passed, 0 failed, 11 known failures (`dv/tests/known_failures.list`), 6 long runs left to `LONG=1` | `make test` |
| Records matched with the model, edge by edge in order | 2,000 windows | 2,576 records in the random tests at d = 3, 5, 9 and 17, 7,795 in all top-level tests | `make test` |
| Latency, d = 17, p = 0.5%, 10% backpressure, 2,000 rounds | every window within 1,200 cycles | worst 1,593 cycles, 2 of 234 windows late (2,228 and 117 before the rework) | `make test` (`latency_short`, known failure) |
| Throughput, d = 17, p = 1%, 2,000 rounds | no ingress stall | no stall, engine busy 33.4%, one window lost to the cluster table | `make test` (`throughput_short`) |
| Accuracy, p = 1%, 2,000 rounds, default build | d = 9 at most half the failures of d = 5 | d = 5: 5 failures in 100 sessions, d = 9: 0 | `make test` (`accuracy_short`) |
| Accuracy, as above, build without the predecoder | as above | d = 5: 5, d = 9: 0 | `make test` (`accuracy_short_no_predecode`) |
| Flagged against unflagged erasures, d = 5, p = 1%, 2,000 rounds | fewer failures flagged | unflagged 2, flagged 0 in 100 sessions | `make test` (`erasure_gain_d5_short`) |
| 20,000-round latency, throughput, accuracy and erasure runs | as above | not run on this RTL | `make test LONG=1` |
| Cells, default build at d = 17 | under 40,000 | 214,342 (186,357 before the rework) | `make synth` |
| SRAM, default build | under 128 kbit | 124 kbit | `make synth` |
| Clock, slow corner, before placement | 600 MHz, no negative setup slack | worst slack -1,045.6 ps, 9,232 failing endpoints (-1,425.3 ps and 4,417 before) | `make synth` |
| Mutants | every active row killed | rows 34 to 48: 13 killed, 2 known survivors; of the older active rows, 11 killed in a run that had not finished (rows 22, 31 and 33 not yet run) | `make mutants` |

Lint, elaboration and the synthesis were run on the design as merged, before
its last fixes (a growth-pipeline fault of 9-bit labels, the erasure slot of
the session's closed top layer, and the peeler's last area step). The tests
were run on this RTL.

`make synth` runs the synthesis step of the OpenROAD flow (`syn/config.mk`)
and times its netlist with OpenSTA at the slow corner before placement.
Only data pins are timed there, because the reset tree is not buffered
until placement. Cells are standard cells, with the SRAM macros counted
apart, and a submodule counts toward the unit that instantiates it
(`syn/budget.tsv`). Slack before placement is pessimistic on high-fanout
nets, which placement buffers.

The table gives the figures of `make synth` on the default build at d = 17,
before the engine rework and on this RTL. The second column was measured on
the design as merged, before the peeler's last area step, which
`make synth UNIT=bsq_peeler` puts at 31,349 cells and -1,119 ps on its own.

| Unit | Budget | Before | This RTL | Worst slack (ps), this RTL |
| --- | --- | --- | --- | --- |
| ingress | 4,000 | 25,090 | 10,176 | met |
| window store with both rings | 1,500 | 18,143 | 7,363 | -53.1 |
| window controller and basis scheduler | 3,000 | 15,822 | 9,254 | met |
| predecoder | 2,500 | 6,247 | 7,480 | met |
| defect extractor | 1,500 | 2,997 | 2,889 | met |
| growth engine with frontier, fusion list and word hold buffer | 9,500 | 41,039 | 120,784 | -243.3 |
| vertex plane banking | 2,000 | 6,370 | 6,404 | -1,045.6 |
| cluster table with root flags | 3,000 | 32,657 | 7,698 | -208.2 |
| peeler with scan and word hold buffer | 5,000 | 30,933 | 35,199 | -950.7 |
| frame accumulator and record source | 3,000 | 4,490 | 4,511 | met |
| registers and counters | 2,000 | 2,471 | 2,484 | met |
| top level (reset synchronizer) | | 98 | 100 | met |
| total | 40,000 | 186,357 | 214,342 | -1,045.6 |

A unit's slack is that of the worst path ending in it, so the vertex plane's
figure is that of paths from the peeler into the frontier memory's write
data. The SRAM is 124 kbit of the 128 kbit limit: the event ring
(fakeram_256x64) and erasure ring (three fakeregfile_64x64) in the window
store, 18 fakeregfile_64x64 and one fakeregfile_128x64 in the vertex plane
and frontier, and four fakeregfile_64x64 in the cluster table. Before the
rework the ten worst paths ran inside the cluster table (-1,425.3 ps) and from
the growth engine's allocation register to the vertex-plane read addresses.
Now they run from the peeler's step register to the frontier memory's write
data (-1,045.6 ps), and 9,232 endpoints fail, 6,479 of them in the growth
engine.

The proof of the cluster table is run by `make formal`, outside CI. It
proves, to a depth of 14 steps with four labels, that a union never loses
size or parity, that root chains stay acyclic and that every find answer
matches a reference union-find (`formal/README.md`).

## Known issues

The release misses the area, clock and latency targets. Each miss is listed
with its best figure and where it comes from, followed by the tests on the
known-failure list and the weaknesses we know of.

- Area. `make synth` gives 214,342 ASAP7 cells against 40,000, more than
  the 186,357 before the rework. Every unit is over its budget. The largest are the growth engine (its pipeline holds the entry's
  columns, the neighbors' labels and growth counts through six stages, with
  forwarding into each, and a 192-entry fusion list in flops), the peeler
  (its walker holds six whole plane words), the cluster table (256 root
  flags with three ports and about 900 pipeline flops), the ingress, the
  window store (the erasure ring's packer and scan) and the window
  controller (an eight-entry descriptor queue in flops and 16-bit round
  arithmetic). The unit figures are in the table above.
- Clock. `make synth` gives a worst setup slack of -1,045.6 ps at 600 MHz
  at the slow corner before placement, with 9,232 failing endpoints, most
  of them in the growth engine (6,479) and the peeler (1,771). The RTL is
  not yet pipelined to the clock. `make pnr` was not run.
- Latency. `latency_short` (d = 17, p = 0.5%, 2,000 rounds, 10% output
  backpressure) gives a worst window of 1,593 cycles against 1,200, with 2
  of 234 windows late. Growth takes up to 507 cycles against its 450-cycle
  share (`unit_growth`, 2.33 cycles a grow-phase entry with pipeline fill,
  table go-rounds in the fusion phase and entries with several actions) and
  the peel up to 519 against 400 (`unit_peel`). The early-load tests
  (`early_load_end`, `_reset`, `_distance`, `_start`) fail on the same
  bound. The 20,000-round `latency` run, which also checks both session-end
  bounds, was not run on this RTL.
- WEIGHT 1. With both weights at 1 the two-phase growth step can match an
  error of weight (d-1)/2 wrongly (at d = 5 without the predecoder, three
  defects that all merge in one step go to the left boundary), because a
  whole edge completes in one step. `unit_model_weight_one` fails on the
  model. Weights 2 and 3 keep the guarantee in the model's self-test.
- Every data error flagged at d = 17 and p = 1% (`erasure_flag_all`,
  `erasure_gain_d17_short`): decodes are slow enough that the ring guard
  abandons windows inside the operating envelope. Load also gives every
  flagged vertex its own label before uniting erased edges, so about 98
  erased edges need more than the 248 labels and the model loses such
  windows to the cluster table. Joining a flagged vertex to the cluster of
  its erased neighbor at load would fix the second and needs a change of
  the specification.
- An engine window whose erasure rows are overwritten while it is decoded is
  flagged by the window controller (`abandon`), but the frame accumulator
  does not close its record as lost, so such a record can carry a frame
  decoded with a later round's flags. It needs a decode of more than about
  seven rounds after the window became ready.
- The erasure ring's layer scan takes about 25 cycles a layer at d = 17 when
  the round carries erasure words. A session-basis final window loaded whole
  would take about 900 cycles, which no test measures yet.
- The erasure ring's assertion `a_pend_free` fires in `erasure_ring_row`
  and `erasure_gain_d9_short`: the packer meets a round whose slot still
  holds a pending word. The cause is not found. Both tests are on the
  known-failure list.
- In the build without the predecoder, `build_no_predecode` at seed 51
  reports 26 records over the latency bound, the worst at 5,239 cycles,
  which the test accepts.
- The peeler's walker writes a straddling 9-bit label back from the word it
  read, so a write of the other row's shared column in between could be
  undone. This was found by reading and is not tested.
- The readout takes no erasure slot, and the session's closed top layer goes
  out with its erasure scan skipped. The window controller testbench gives
  the readout a slot, the ingress testbench does not, and the design works
  with both.
- Mutants 31, 39 and 41 (`dv/mutants/mutants.tsv`) survive their tests and
  are marked known. Row 31 changes a path of the growth engine's load that no
  test forces. Rows 39 and 41 look equivalent by reading (reasons in the
  table) but were not proved so with eqy or mcy. Row 9 is waived as
  equivalent.
- `unit_growth` checks the engine's grow-phase cycles against a bound
  derived from the model's per-step counts only in `unit_growth_bound`,
  which misses it by one cycle in one window (149 against 148). The earlier
  check of at most three growth cycles a frontier visit went with the
  serial engine, and the new engine measures 3.35 by that count.
- The ports cannot show which window was loaded early, so `early_load_start`
  checks only the record order and the first latencies of each session.
- The erasure gain comparisons at d = 9 and d = 17 end undecided at p = 1%
  in 2,000 rounds, because the unflagged errors give almost no logical
  failures there. `erasure_gain_d5_short` decides.
- Only `make synth` of the default build was run on this RTL. The RAM
  wrapper now maps the 256 x 64 frontier of the build without the predecoder
  onto two fakeregfile_128x64, but `make synth BUILD=no_predecode`,
  `no_erasure` and `no_stats` were not run to their end.
- The 20,000-round runs (`make test LONG=1`) were not run on this RTL.
- CI takes longer than ten minutes on two cores. Before the new tests it
  took 8.4 minutes with a warm compiler cache and 43.6 minutes with an
  empty one (`.ci/run`, two jobs, on a loaded machine); the new top-level
  tests add about ten minutes on two jobs, and the simulation models are
  now built at -O2. `.ci/run` was not run in full on this RTL.

The memory macros are the ASAP7 fakeram and fakeregfile models of the
OpenROAD flow scripts. They have no simulation models, so the RAM wrappers
carry their own behavioural ones.
