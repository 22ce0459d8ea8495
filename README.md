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
  the engine waits for the readout. Queued windows name their session in a
  five-entry session table, so a session can start while windows of earlier
  sessions still wait.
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
  commit region. A cluster larger than the search list (such as the ball
  that one defect grows to before it meets a side boundary, 1,104 vertices
  at d = 17) is searched alone with its tree kept in the plane, the list
  holding only the vertices found and not yet expanded.
- Records carry the committed edge list, three edges a beat in a free order,
  so the first invariant is checkable at the port, plus a length and a
  sequence number for truncation after reset.
- Lost windows (cluster table, pair, frontier, fusion list or search ring
  full, ring guard, malformed round) give window-lost records. A window that
  the ring guard abandons stops the engine within a few cycles in every
  phase, and a record already started is cut short with a lost status, as
  is one whose search ring fills after its first edges.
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
| Unit and top-level tests | all pass | 85 passed, 0 failed, 10 known failures (`dv/tests/known_failures.list`), 8 long runs left to `LONG=1` | `make test` |
| Mutants | every active row killed | 34 active rows: 33 killed, 1 known survivor (row 49); row 83 inactive | `make mutants` |
| Latency, d = 17, p = 0.5%, 10% backpressure, 2,000 rounds | every window within 1,200 cycles, session-basis final within 1,200 of the readout | worst window 1,051 cycles, none late (222 windows) | `make test` (`latency_short`) |
| Session end, d = 17, C = B = 17, every residue of the session length | non-session final within 1,200 of the last syndrome round, session-basis final within 1,200 of the readout | worst 1,161 cycles, none late (38 sessions) | `make test` (`session_end_d17`) |
| Session end as above, seeds 1 to 40 in place of the listed seed | as above | 22 of 40 runs fail: 28 session-basis finals late, worst 1,521 cycles after the readout, and 4 non-session finals late, worst 1,396 | `session_end_d17` through `scripts/run_test.sh` with `+SEED=1` to `+SEED=40` |
| Early load dropped for the other basis, d = 17 | every window within 1,200 cycles | worst 2,656 cycles, 14 late | `make test` (`early_load_start`, known failure) |
| Throughput, d = 17, p = 1%, 2,000 rounds | no ingress stall, busy fraction printed | no stall, BUSY 24.6% of the cycles (234 windows) | `make test` (`throughput_short`) |
| Latency and throughput, 20,000 rounds | as above | not run on this build (see below) | `make test LONG=1` |
| Erasure rate covered at d = 17, p = 1% | no window lost in 20,000 rounds (plan 0.5%) | 0.1% of the data qubits a round, frontier list at 384 of 384 entries | `make test` (`unit_model_erasure_rate`, `erasure_rate_d17`) |
| Cells, default build at d = 17, after synthesis | 40,000 after layout, less the layout margin | 56,818 (55,600 before this revision) | `make synth` |
| Engine units (plane, predecoder, growth engine, cluster table, peeler) | 19,500 cells, 2,500 flops | 31,634 cells, 2,925 flops (30,839 before) | `make synth` |
| Front end and record path | 14,500 cells, 2,000 flops | 24,341 cells, 2,965 flops (23,917 before) | `make synth` |
| SRAM, default build | at most 128 kbit | 128 kbit (131,072 bits, 29 macros) | `make synth` |
| Clock, slow corner, before placement | 600 MHz, no negative setup slack | +21.1 ps worst slack, no failing endpoint | `make synth` |
| Cells added by layout | measured once | 55,629 after synthesis, 57,862 after global routing (+4.0%, with 3,527 hold buffers), tap and endcap cells left out | `make pnr` (stopped in detailed routing) |
| Proof of the cluster table | unbounded | union keeps size and parity, root chains acyclic: proved by k-induction at four labels; bmc 12 steps and cover pass | `make formal` |
| Coverage of the default build's top-level tests | 90% of lines and branches | lines 99.8%, branches 98.3%, toggles 95.0%, 63 of 70 covergroup bins | `make coverage` |
| CI | about ten minutes | 137 passed, 0 failed; 11 min 52 s from an empty build folder and compiler cache (checks 701 s, eight jobs), 5 min 24 s with the compiler cache of that run | `.ci/run` |

The requirements name a build only for the area target, so the latency and
throughput targets hold for every build. `make test` runs the latency,
session-end and throughput tests on the default build only. For the table
below the same tests, with their listed seeds, were run on the model of
each build (`make build/test/top_<build>/build.done`, then
`scripts/run_test.sh` with the test's plusargs) on commit 5bfe13f, whose RTL
is that of the tip, and so were the session-end runs with seeds 1 to 40. The
throughput run is at p = 1%, where the latency bound is not promised, so
its late records count against no target.

| Build | `latency_short` | `session_end_d17` | `throughput_short` |
| --- | --- | --- | --- |
| default | worst window 1,051 cycles, none late (222 windows) | worst 1,161 cycles, none late | no stall, BUSY 24.6%, 100 of 234 records late (worst 2,655 cycles) |
| `no_predecode` | misses: worst window 2,471 cycles, 51 of 222 late | misses: worst 2,457 cycles, 62 late | no stall, BUSY 43.6%, 233 of 234 records late (worst 4,894 cycles) |
| `no_erasure` | worst window 1,049 cycles, none late | worst 1,162 cycles, none late | no stall, BUSY 24.6%, 100 of 234 records late (worst 2,637 cycles) |
| `no_stats` | worst window 1,051 cycles, none late | worst 1,161 cycles, none late | no stall, BUSY not mapped, 100 of 234 records late (worst 2,655 cycles) |

`make synth` runs the synthesis step of the OpenROAD flow (`syn/config.mk`)
and times its netlist with OpenSTA at the slow corner before placement.
Only data pins are timed there, because the reset tree is not buffered
until placement. Cells are standard cells, with the SRAM macros counted
apart, and a submodule counts toward the unit that instantiates it
(`syn/budget.tsv`). Flops are the flip-flop cells among them.

| Unit | Cells, last revision | Cells now | Cell budget | Flops, last revision | Flops now | Flop budget |
| --- | --- | --- | --- | --- | --- | --- |
| ingress | 8,134 | 7,923 | 3,300 | 1,050 | 1,050 | 450 |
| window store with both rings | 4,110 | 4,244 | 2,100 | 269 | 355 | 250 |
| window controller and basis scheduler | 4,412 | 5,183 | 2,800 | 466 | 519 | 350 |
| predecoder | 1,177 | 3,592 | 1,200 | 119 | 250 | 120 |
| defect extractor | 1,306 | 1,352 | 1,100 | 112 | 112 | 110 |
| vertex plane with neighborhood port and sweep | 7,211 | 7,592 | 5,000 | 389 | 408 | 650 |
| growth engine | 13,818 | 11,031 | 6,000 | 1,251 | 994 | 700 |
| cluster table with its flags | 4,332 | 4,437 | 2,900 | 694 | 694 | 450 |
| peeler | 4,301 | 4,982 | 4,400 | 526 | 579 | 550 |
| frame accumulator and record source | 3,569 | 3,304 | 3,300 | 550 | 548 | 500 |
| registers and counters | 2,386 | 2,335 | 1,900 | 383 | 381 | 340 |
| top level (reset synchronizer, plane port routing) | 844 | 843 | | 11 | 11 | |
| total | 55,600 | 56,818 | 34,000 of the 40,000 | 5,820 | 5,901 | 4,470 |

"Last revision" is commit f727e10 and "now" is commit c3c5709, whose RTL is
that of the tip. Every unit meets 600 MHz in that run. The flow's results
move by about a hundred cells between runs of unchanged RTL. The SRAM is the
event ring (fakeram_256x64) and erasure ring (three fakeregfile_64x64) in the
window store, 18 fakeregfile_64x64 for the plane banks and two for the list
banks, four fakeregfile_64x64 in the cluster table and one for the fusion
list. The three other builds were not synthesized.

The layout run took commit 71a97d1 (the RTL of the last revision) through
the stock flow with `syn/config.mk` and `syn/constraint.sdc` on a copy of
the tree: 29 macros placed with a 2 um halo in a 193 um square die at 40%
utilization, placement density 0.60, 600 MHz at both corners. After
clock-tree synthesis and global routing it held 57,862 standard cells
(3,269 tap and endcap cells left out) against 55,629 synthesized, so layout
added 4.0%, nearly all of it hold buffers, and synthesis must stay under
about 38,400 cells for the 40,000 limit. Setup slack after global routing
was -195 ps and hold slack +8.7 ps (worst of both corners). Detailed
routing ran for 31 minutes in 17 GB and reached 70% of its first pass with
8,821 violations, and it was stopped there to free the memory for the test
runs, so no routed netlist, DRC count, post-route slack or power figure
exists yet, and the netlist smoke test has not been run.

The lint, test, elaboration and mutant figures come from `.ci/run` on
commit 5a1a011. The tip differs from it in the README and in one change
that moves the busy event to the window controller alone, after which
`make lint`, `make elab`, `top_smoke`, `top_registers`,
`top_throughput_short` (BUSY 24.6% as before), `top_busy_early`,
`unit_growth` and `unit_engine` were run again and pass; the whole of
`.ci/run` was not. The run
from an empty build folder was on commit 56a4d61 and gave 136 passed and 1
failed, the failure being `overload_no_stall` before its stimulus moved to
weights of 3. The 2,000-round figures come from `make test` in those runs. The 20,000-round runs were not repeated on
this build; on commit 456100e of the last revision `latency` gave a worst
window of 1,782 cycles with 34 late, `throughput` passed with no stall,
`accuracy` gave 28 failures at d = 5 and 1 at d = 9 (27 and 1 without the
predecoder), and the erasure comparisons at d = 5, p = 2.5% and d = 9,
p = 3% passed. The proof ran on commit ed98e8e, whose cluster table is that
of the tip. Coverage was measured on commit 5486d12, before the reworked
peeler, load path, growth engine and window controller were merged
(`doc/verification.rst`, Coverage).

## Known issues

This revision is the first pass at the latency revision. The default build
meets the latency target in the 2,000-round run. The target is missed where
a dropped early load is loaded again, at session end too, and in the build
without the predecoder, and the area targets are missed.

- Area. `make synth` gives 56,818 cells and 5,901 flops. With the 4.0% that
  layout adds, synthesis must stay under about 38,400. The engine units
  measure 31,634 against 19,500 and the front end 24,341 against 14,500.
  The unit budgets now add up to the group budgets (`syn/budget.tsv`), and
  only the plane's flops meet theirs. This pass gave area for latency: the
  read-once predecoder keeps an eight-item queue and two read-ahead
  answers (3,592 cells against 1,200), the interleaved searches cost the
  peeler 680 cells, the store's carry registers cost 86 flops, and a fourth
  queue entry a basis costs the controller about 400 cells. The growth
  engine gave back 2,790 cells (fusion waiting list, one grow slot, index
  pushes) at unchanged speed. The ingress keeps its ten beats in flops (640
  of its 1,050), because no SRAM is left for them.
- Latency. `early_load_start` fails: 14 windows leave up to 2,656 cycles
  after their last round when a dropped early load is loaded again. The
  session end has the same miss. At d = 17, C = B = 17, p = 0.5% and 10%
  backpressure, the session-basis window that becomes the final at the last
  syndrome round loses its early load then, and the final loads cold behind
  the other basis' final once the readout arrives. `session_end_d17` passes
  at its listed seed, but with seeds 1 to 40 such finals leave up to 1,521
  cycles after the readout. In the same runs a few non-session finals are
  late without a cold load, because their growth and search run long. A
  cold load of a whole window at d = 17, p = 0.5% takes 212 cycles on
  average and 256 at worst (`unit_growth_load`) against 150, because the
  windows hold up to 169 items and the predecoder queue fills. The peel
  misses its bound of one cycle a searched vertex plus one a label plus 48
  in 38 of 47 windows (`unit_peel_bound`, worst 329 cycles over), because
  each search level costs about six cycles and starts wait for label-table
  reads. Growth misses its bound in 7 windows (`unit_growth_bound`, worst
  751 cycles against 693). The 20,000-round latency run was not repeated on
  this build.
- Latency without the predecoder. The build without the predecoder misses
  the latency target in `latency_short` and `session_end_d17` (see the
  table by build under Measured results). `make test` runs neither test on
  that build, so no listed test fails on it.
- Erasure capacity. The frontier list covers 0.1% erased data qubits a round
  at d = 17 and p = 1%, not the planned 0.5%. At 0.5% windows are lost to the
  384-entry list and to the ring guard (`erasure_rate_d17_envelope`,
  `unit_model_capacity_erasure`, `erasure_flag_all`,
  `erasure_gain_d17_short`). The SRAM is at its limit, so the list was not
  enlarged. Above the covered rate, windows are lost with their faults and
  never give a wrong frame (`erasure_above_d17`).
- The erasure gain comparison at d = 9 and p = 1% stays undecided in 2,000
  rounds (`erasure_gain_d9_short`); the comparisons at higher p decide it.
- The plane relies on a register file keeping the unwritten bits of a word
  that is read in the cycle it is written, now on both write channels
  (`unit_plane` counts 2,639 such reads). The Liberty does not say what such
  a read returns. Keeping the two a cycle apart needs a write queue at each
  bank.
- Queue. A round event that would make a window waits while the four queue
  entries of its basis are taken, which happens only outside the operating
  envelope, so there the ingress can still stall. The window descriptor
  keeps its own copy of the session values, because a new session can be
  loaded while the last window of the previous one is decoding.
- The store drops the ingress word ready for a cycle when a second carry
  burst arrives while the first still waits. The frame accumulator never
  sends two so close, but `unit_extractor` does.
- A window lost with more than 256 pairs reports 256 pairs to PAIRS where
  the model counts 257 (`pair_count_lost`).
- No test reaches a fusion step of exactly 192 entries, where the list's lap
  bit keeps a full fusion list from being taken for an empty one.
- Mutant 49 survives its test and is marked known. Mutant 83 makes the
  extractor testbench run into the wall-clock time-out before its cycle
  watchdog, which is no kill, so it stays inactive.
- Coverage has no reset in the label, grow, fusion, search, reverse or tail
  phases, and the cluster table's full answer never reaches the top
  (`doc/verification.rst`, Coverage). The proof's answer checks (finds and
  merges against a reference union-find) are bounded to 12 steps.
- The early-load abort sweeps the plane without waiting for cluster-table
  answers already in flight. The sweep is far longer than the table's
  answer time, but nothing checks it.
- The ports cannot show which window was loaded early, so `early_cold`
  judges early and cold loads from the engine phase it probes.
- Layout. The routed figures, the netlist smoke test and a layout of this
  build are still to come (see above).
- Overload. At d = 17, C = B = 4 and p = 3%, far outside the operating
  envelope, round events wait behind lost windows and `s_axis_tready` falls
  for 10,886 cycles (`overload_no_stall_p3`). The overload test at p = 2%
  now runs with weights of 3, because with weights of 2 this build keeps up
  well enough that no window was lost to the queue or the ring guard, which
  the test needs.
