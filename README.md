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
  malformed round) give window-lost records. A window the ring guard
  abandons after its record has started is cut short with a lost status.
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

Each figure was measured by the make target or test named beside it. The
targets are those of the requirements. Figures of the current RTL were taken
on the commits named below, which differ from the tip only where said.

| Check | Target | Measured | By |
| --- | --- | --- | --- |
| Lint, four builds | clean | 14 passed, 0 failed | `make lint` |
| Elaboration, four builds | no latch, loop, undriven or multiply driven net | 4 passed, 0 failed | `make elab` |
| Unit and top-level tests | all pass | 54 passed, 0 failed, 11 known failures (`dv/tests/known_failures.list`), 6 long runs left to `LONG=1` | `make test` |
| Mutants | every active row killed | 26 of 29 active rows killed, 3 known survivors (rows 39, 41 and 49), row 9 waived | `make mutants` |
| Latency, d = 17, p = 0.5%, 10% backpressure, 2,000 rounds | every window within 1,200 cycles, session-basis final within 1,800 of the last syndrome round | worst window 2,023 cycles, 20 of 222 late; session-basis final over 1,800 cycles in 17 of 22 sessions (worst 2,627), non-session final over 1,200 in 3 (worst 1,286) | `make test` (`latency_short`, known failure) |
| Latency, as above, 20,000 rounds | as above | worst window 2,507 cycles, 260 of 2,213 late; session-basis final over 1,800 cycles in 195 of 216 sessions (worst 3,112), non-session final over 1,200 in 63 (worst 1,899) | `make test LONG=1` (`latency`, fails) |
| Throughput, d = 17, p = 1%, 20,000 rounds | no ingress stall, no ring-guard loss | no stall, no ring-guard loss, engine busy 31.0%, one window lost to the cluster table, 2,058 of 2,340 records late | `make test LONG=1` (`throughput`) |
| Throughput, as above, 2,000 rounds | as above | no stall, no ring-guard loss, engine busy 31.8%, one window lost to the cluster table, 205 of 234 records late (worst 4,041 cycles) | `make test` (`throughput_short`) |
| Accuracy, p = 1%, 20,000 rounds, default build | d = 9 at most half the failures of d = 5 | d = 5: 27 failures in 1,000 sessions, d = 9: 1 | `make test LONG=1` (`accuracy`) |
| Accuracy, as above, build without the predecoder | as above | d = 5: 27, d = 9: 1 | `make test LONG=1` (`accuracy_no_predecode`) |
| Accuracy, 2,000 rounds, both builds | as above | d = 5: 5 failures in 100 sessions, d = 9: 0, on both builds | `make test` (`accuracy_short`, `accuracy_short_no_predecode`) |
| Flagged against unflagged erasures, p = 1%, 20,000 rounds, d = 9 | fewer failures flagged | unflagged 2, flagged 0 in 556 sessions | `make test LONG=1` (`erasure_gain_d9`) |
| The same at d = 17 | fewer failures flagged | undecided: unflagged 0 failures in 237 sessions, and the flagged run loses 1,762 windows to the cluster table and 352 to the ring guard | `make test LONG=1` (`erasure_gain_d17`, fails) |
| The same at d = 5, 2,000 rounds | fewer failures flagged | unflagged 2, flagged 0 in 100 sessions | `make test` (`erasure_gain_d5_short`) |
| Cells, default build at d = 17 | under 40,000 | 177,426 (214,342 before this round, 186,357 before the engine rework) | `make synth` |
| SRAM, default build | under 128 kbit | 127.9 kbit (131,008 bits) | `make synth` |
| Clock, slow corner, before placement | 600 MHz, no negative setup slack | -41.1 ps on 3 endpoints (-1,045.6 ps before this round, -1,425.3 ps before the engine rework) | `make synth` |
| CI | about ten minutes | about 14 minutes (842 s for the checks with an empty compiler cache, eight jobs, one synthesis running beside it) | `.ci/run` |

The lint, test, elaboration, mutant and CI figures come from `.ci/run` on
commit 0efbbe9, whose RTL differs from the tip's only in Verible formatting
of two files; lint and elaboration were run again on the tip. The
20,000-round latency, throughput and erasure runs were taken on commit
2839b8c. The later commits only stop abandoning windows without an erased
qubit, which none of those runs except `erasure_gain_d17` contains. The
20,000-round accuracy runs were taken on commit 22cb202, before this round's
rework of the units. Their records are matched with the model, so their
failure counts do not depend on the RTL's timing.

`make synth` runs the synthesis step of the OpenROAD flow (`syn/config.mk`)
and times its netlist with OpenSTA at the slow corner before placement.
Only data pins are timed there, because the reset tree is not buffered
until placement. Cells are standard cells, with the SRAM macros counted
apart, and a submodule counts toward the unit that instantiates it
(`syn/budget.tsv`).

| Unit | Budget | Before the engine rework | Before this round | This RTL | Worst slack (ps), this RTL |
| --- | --- | --- | --- | --- | --- |
| ingress | 4,000 | 25,090 | 10,176 | 8,418 | met |
| window store with both rings | 1,500 | 18,143 | 7,363 | 5,370 | met |
| window controller and basis scheduler | 3,000 | 15,822 | 9,254 | 7,463 | met |
| predecoder | 2,500 | 6,247 | 7,480 | 6,281 | met |
| defect extractor | 1,500 | 2,997 | 2,889 | 2,458 | met |
| growth engine with frontier, fusion list and word hold buffer | 9,500 | 41,039 | 120,784 | 88,467 | met |
| vertex plane banking | 2,000 | 6,370 | 6,404 | 6,404 | met |
| cluster table with root flags | 3,000 | 32,657 | 7,698 | 6,484 | -41.1 |
| peeler with scan and word hold buffer | 5,000 | 30,933 | 35,199 | 39,222 | met |
| frame accumulator and record source | 3,000 | 4,490 | 4,511 | 4,275 | met |
| registers and counters | 2,000 | 2,471 | 2,484 | 2,484 | met |
| top level (reset synchronizer) | | 98 | 100 | 100 | met |
| total | 40,000 | 186,357 | 214,342 | 177,426 | -41.1 |

Before the engine rework is commit cc0d8e5, before this round 3a211ec, and
this RTL 1f49d9f, whose RTL differs from the tip's only in Verible
formatting of two files. A unit's slack is that of the
worst path ending in it. The three failing endpoints all run from the growth
engine's load vertex register into the cluster table's first-stage bypass
compare. The same path had +48.1 ps, and no endpoint failed, in a run on
commit 36364a7, whose RTL of both units is the same. The flow's results move
between runs of unchanged RTL (the cluster table gave 6,597 cells there and
6,484 here), and we did not find what moves them. Every
unit had a second pass in this round. The growth engine's fusion list moved
into three fakeram7_64x21 macros (about 23,000 cells of flops before), and
the peeler's walker was rebuilt into five stages, which closed its timing at
the cost of about 9,000 more cells. The flow's area-oriented ABC script
(`make synth ABC_AREA=1`, not adopted) gave 196,800 cells and -174.5 ps on
commit 36364a7, against 177,572 cells and +48.1 ps with the speed script.

The SRAM is the event ring (fakeram_256x64) and erasure ring (three
fakeregfile_64x64) in the window store, 18 fakeregfile_64x64 and one
fakeregfile_128x64 in the vertex plane and frontier, four fakeregfile_64x64
in the cluster table and three fakeram7_64x21 for the fusion list.

The three other builds were synthesized on commit 22cb202, before this
round's rework, to show that each maps: without the predecoder 284,554
cells, 172 kbit of SRAM (its frontier, fusion list and 9-bit labels need
more macros) and -746.6 ps; without erasure support 210,312 cells, 112 kbit
and -816.5 ps; without statistics 213,059 cells, 124 kbit and -650.8 ps. The
area and SRAM limits apply to the default build alone.

The proof of the cluster table is run by `make formal`, outside CI. It
proves, to a depth of 14 steps with four labels, that a union never loses
size or parity, that root chains stay acyclic, that a merge of two roots
never goes round and that every find answer matches a reference union-find
(`formal/README.md`).

## Known issues

The release misses the area and latency targets, misses the clock by
41 ps on three endpoints before placement, and CI takes longer than ten
minutes. Each miss is listed with its best figure, after two passes on
every unit, followed by the tests on the known-failure list and the
weaknesses we know of.

- Area. `make synth` gives 177,426 ASAP7 cells against 40,000. Every unit is
  over its budget (table above). The growth engine's pipeline still holds
  whole label and state columns for every entry in flight with forwarding
  into each stage (about 53,000 cells), and its load datapath works on whole
  192-bit words. The peeler holds two sets of six whole plane words. The
  predecoder keeps six 144-bit planes, and the vertex plane's three-way write
  select and shared read data cost about 6,400 cells where the budget is
  2,000.
- Clock. `make synth` on the tip's RTL gives -41.1 ps on three endpoints,
  from the growth engine's load vertex register into the cluster table's
  first-stage bypass compare, a path that met timing with +48.1 ps in an
  earlier run of the same RTL of those units. Registering the request label
  at the table's input would cost a cycle of find latency at its ports. `make
  pnr` was not run, so slack after placement is unknown.
- RAM outputs still feed more than one stage of logic in places: the growth
  pipeline's stage B (field extraction and forwarding), its load word
  handling and pair lane muxes, and the peeler's capture stage (forward mux
  and lane picks). The peeler's walker is about 1,090 lines, past our split
  guideline.
- Latency. `latency_short` gives a worst window of 2,023 cycles (20 of 222 late), and the 20,000-round
  `latency` run 2,507 cycles with 260 of 2,213 windows late. Growth takes up
  to about 445 cycles of its 450-cycle share and the peel up to 460 against
  400 (`unit_growth`, `unit_peel`), and the session-basis final is loaded
  whole after a sweep. Reusing the early-loaded window as the session final
  would save about 550 cycles and was not built. The early-load tests
  (`early_load_end`, `_reset`, `_distance`, `_start`) and `session_end_d17`
  fail on the same bounds.
- WEIGHT 1. With both weights at 1 the two-phase growth step can match an
  error of weight (d-1)/2 wrongly (at d = 5 without the predecoder, three
  defects that all merge in one step go to the left boundary), because a
  whole edge completes in one step. `unit_model_weight_one` fails on the
  model. Weights 2 and 3 keep the guarantee in the model's self-test.
- Every data error flagged at d = 17 and p = 1% (`erasure_flag_all`,
  `erasure_gain_d17_short`, `erasure_gain_d17`): load gives every flagged
  vertex its own label before uniting erased edges, so windows need more than
  the 248 labels and are lost to the cluster table, and decodes are slow
  enough that the ring guard abandons others inside the operating envelope.
  Joining a flagged vertex to the cluster of its erased neighbor at load
  would fix the first and needs a change of the specification.
- An abandoned window is decoded to its end, because the growth engine and
  the peeler have no abort outside the load. Its result is dropped, but its
  engine time is lost, and the peeler's assertions that need intact erasure
  rows are switched off for it.
- A window with no erased qubit is not abandoned when the erasure ring
  passes it, because the engine reads no erasure row after its load. This
  refines the ring guard of the interface specification.
- The erasure ring's layer scan takes about 8 cycles a layer by reading of
  the RTL's schedule, so a 35-layer session final loads in about 280 cycles;
  no test measures it.
- In the build without the predecoder, `build_no_predecode` reports records
  over the latency bound (about 26 at seed 51, the worst over 5,000 cycles),
  which that test accepts.
- Mutants 39, 41 and 49 (`dv/mutants/mutants.tsv`) survive their tests and
  are marked known. They look equivalent by reading (reasons in the table)
  but were not proved so with eqy or mcy. Row 9 is waived as equivalent.
- `unit_growth_bound` checks the engine's grow-phase cycles against a bound
  derived from the model's per-step counts and misses it by two cycles in
  one window (150 against 148), one of them the fill of the hold stage that
  closed the growth pipeline's timing.
- The ports cannot show which window was loaded early, so `early_load_start`
  checks only the record order and the first latencies of each session.
  GROWTH_STEPS is never compared with the model and BUSY is only
  range-checked. The scoreboard accepts any ring-guard or queue loss, and only
  the envelope check and the directed tests limit them.
- `ring_guard_decode` relies on the window still growing 175 cycles after it
  is ready. A faster engine would make it fail as "case not reached".
- The erasure gain comparison at d = 9 ends undecided at p = 1% in 2,000
  rounds, because the unflagged errors give no logical failure there
  (`erasure_gain_d9_short`); the 20,000-round run decides it.
- The window controller now queues three descriptors per basis. Outside the
  operating envelope, round events wait (and the ingress can stall) one entry
  sooner than with four.
- The erasure ring's query answer is combinational after the register-file
  output and leaves the store. A query that meets a write to its own word
  (only for an abandoned window) answers with the bit being written.
- CI takes about 14 minutes (`.ci/run`, 842 s for the checks with an empty
  compiler cache and eight jobs, one synthesis running beside it), against
  about ten minutes. The compile of the four top-level models and the mutant models
  is most of it. `scripts/mutants.sh` (about 310 lines) replaced the
  354-line Python script but is not much shorter.

The memory macros are the ASAP7 fakeram and fakeregfile models of the
OpenROAD flow scripts. They have no simulation models, so the RAM wrappers
carry their own behavioural ones.
