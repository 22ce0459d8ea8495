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
  the engine waits for the readout. An early-loaded window that the last
  syndrome round turns into its basis' final is kept and decoded as that
  final. Queued windows name their session in a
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
  does not depend on the order of the frontier list. The grow phase takes two
  entries a cycle and reads the plane only for those of active clusters.
  Without the predecoder a vertex is labelled as soon as its row is
  complete, and a defect with no erased edge takes its first growth step
  with its label, its unions going out during the load, so a window without
  erasure starts growth at its second step. The cluster table keeps
  parents and attributes in register files with a lost flag a label in flops.
- Predecoder on the plane that finds isolated defect pairs with one port
  read a seed, and with unequal weights only across the lighter edge. A pair
  takes no label, is loaded with its edge complete, and is claimed by the
  first cluster that reaches it.
- Peel by breadth-first search started in label order at each committed
  cluster's first vertex, with the searches of two clusters in flight (four
  without the predecoder, where a found vertex's first child also goes
  straight to the port), an even cluster of two vertices finished at its
  start's answer, the reverse pass of one batch of clusters overlapping the searches of the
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
- The plane's clear sweep after a window runs under the next one, one sweep
  address a bank, and a load item waits only until its layer is clear.
- BUSY counts the cycles of real engine work (load after ready, predecode,
  labels, growth, peel and record).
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
make pnr           # every unit of the default build through the OpenROAD flow on ASAP7, and the netlist test
make netlist       # netlist line of the test list replayed on the flow's netlist in Icarus from X, with the reset check
```

The four builds are the default one and one each without the predecoder,
erasure support or statistics counters (`rtl/bsq_*.f`). Tests that fail on a
known issue are listed in `dv/tests/known_failures.list` with the lines their
runs must print, and are reported apart, so they do not fail CI. Any other
failure of a listed test, a pass among them, fails. `make synth` and `make pnr` need `FLOW_HOME` to
point at the OpenROAD flow scripts. `make pnr` runs for more than two
hours on eight cores, most of it in the vertex plane's detailed routing.

## Measured results

Each figure was measured by the make target or test named beside it. The
targets are those of the requirements. The commit each was taken on is named
below the tables.

| Check | Target | Measured | By |
| --- | --- | --- | --- |
| Lint, four builds | clean | 14 passed, 0 failed | `make lint` |
| Elaboration, four builds | no latch, loop, undriven or multiply driven net | 4 passed, 0 failed | `make elab` |
| Unit and top-level tests | all pass | 140 passed, 0 failed, 10 known failures (`dv/tests/known_failures.list`), 11 long runs left to `LONG=1` | `make test` |
| Mutants | every active row killed | 43 active rows: 42 killed, 1 known survivor (row 49); row 83 inactive, row 97 waived as equivalent | `make mutants` |
| Latency, d = 17, p = 0.5%, 10% backpressure, 2,000 rounds | every window within 1,200 cycles, session-basis final within 1,200 of the readout | worst window 858 cycles, none late (222 windows); without the predecoder 741 cycles, none late | `make test` (`latency_short`, `latency_short_no_predecode`) |
| Latency as above, one session of 1,000 rounds, readout 600 to 1,200 cycles after the last round | every window within 1,200 cycles | worst window 706 cycles (117 windows); without the predecoder 646 cycles; two noise draws 964 cycles, without the predecoder 854 (234 windows); none late | `make test` (`latency_session`, `latency_session_draws_short` and their no_predecode lines) |
| As above, 14 noise draws | as above | worst window 1,033 cycles; without the predecoder 796 cycles; none late (1,638 windows) | `make test LONG=1` (`latency_session_draws`, `latency_session_draws_no_predecode`) |
| Session end, d = 17, C = B = 17, every residue of the session length | non-session final within 1,200 of the last syndrome round, session-basis final within 1,200 of the readout | worst 789 cycles (170 records), seed 1 1,126 cycles; without the predecoder 706 cycles; none late | `make test` (`session_end_d17`, `session_end_d17_seed1`, `session_end_d17_no_predecode`) |
| Session end, sessions of 17 to 50 rounds of either basis, readout 600 cycles after the last round, sink not ready every tenth cycle | as above | worst 843 cycles; without the predecoder 683 cycles; none late (226 records) | `make test` (`session_end_sweep`, `session_end_sweep_no_predecode`) |
| Session end where the session basis holds its early load at the last syndrome round, sessions of 28 to 34 and 45 to 51 rounds of either basis, four noise draws each, conditions as above | as above | worst 1,126 cycles; without the predecoder 1,104 cycles; none late (453 records) | `make test` (`session_end_basis_early`, `session_end_basis_early_no_predecode`) |
| Early load dropped for the other basis, d = 17 | every window within 1,200 cycles | worst 1,889 cycles, 9 late; without the predecoder 1,403 cycles, 6 late | `make test` (`early_load_start`, `early_load_start_no_predecode`, known failures) |
| Throughput, d = 17, p = 1%, 2,000 rounds | no ingress stall, busy fraction printed | no stall, BUSY 21.0% of the cycles (234 windows) | `make test` (`throughput_short`) |
| Back-to-back sessions, d = 13 to 17 with one- and two-round sessions between long ones, p = 1%, sink ready every other cycle | no ingress stall | no stall, STALLS 0, no window lost (318 windows) | `make test` (`back_to_back`) |
| Second invariant, lone defect of a weight-(d-1)/2 chain at every row, side and commit layer, d = 3 to 17, weights of 2 and 3, both builds | no window lost, no logical failure | none lost, residual syndrome and logical parity zero; largest cluster 1,104 vertices, search ring 249 of 256 | `make test` (`unit_model_lone_defect`, `lone_defect_d13`, `lone_defect_d17`, `lone_sweep_d13`, `lone_sweep_d17` and their no_predecode lines) |
| Accuracy, p = 1%, C = B = d, 40-round sessions, 20,000 rounds at each of d = 5 and 9 | d = 9 at most half the failures of d = 5 | default build 30 and 4, without the predecoder 29 and 4 (500 sessions, 7,500 and 4,000 windows each, none lost) | `make test LONG=1` (`accuracy`, `accuracy_no_predecode`) |
| Latency, 20,000 rounds | as above | worst window 1,320 cycles, 1 of 2,213 late, a session-basis final; without the predecoder 1,137 cycles, none late | `make test LONG=1` (`latency`, `latency_no_predecode`) |
| Throughput, 20,000 rounds | as above | no stall, BUSY 20.1% (2,340 windows); without the predecoder no stall, BUSY 16.1% | `make test LONG=1` (`throughput`; the no_predecode run by hand with the same plusargs) |
| Erasure rate covered at d = 17, p = 1% | no window lost in 20,000 rounds (plan 0.5%) | 0.1% of the data qubits a round, frontier list at 384 of 384 entries | `make test` (`unit_model_erasure_rate`, `erasure_rate_d17`) |
| Cells, default build at d = 17, after synthesis | 40,000 after layout, less the layout margin | 64,123 | `make synth` |
| Engine units (plane, predecoder, growth engine, cluster table, peeler) | 19,500 cells, 2,500 flops | 38,184 cells, 3,653 flops | `make synth` |
| Front end and record path | 14,500 cells, 2,000 flops | 25,079 cells, 3,320 flops | `make synth` |
| SRAM, default build | at most 128 kbit | 128 kbit (131,072 bits, 29 macros) | `make synth` |
| Clock, slow corner, before placement | 600 MHz, no negative setup slack | +39.4 ps worst slack (ingress buffer read address to the raw-value register) | `make synth` |
| Port paths, slow corner, before placement | 30% of the period outside the block, BUFx2 drive, 4 fF load | every port meets, worst PADDR to PRDATA +199.1 ps | `make synth` |
| Layout of the default build, unit by unit | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners | 13 of 14 units routed with no DRC violation and no negative slack at either corner: 11 in the run of commit 71e35ac, the cluster table again with the hold margin and the predecoder with its request path shortened (commit 8ff2fac); the vertex plane did not finish detailed routing (see below), so `make pnr` has not passed in one run | `make pnr` |
| Netlist test | one top-level test passes on the synthesized netlist, every control output known after reset from X | PASS: 7 records and 47 APB accesses as the model expects, control outputs known from reset release on (commits 71e35ac and b3cf091) | `make netlist` (also run by `make pnr`) |
| Proof of the cluster table | unbounded | union keeps size and parity, root chains acyclic: proved by k-induction at four labels; bmc 12 steps and cover pass | `make formal` |
| Coverage of the default build's top-level tests | 90% of lines and branches | lines 99.8%, branches 98.3%, toggles 95.0%, 63 of 70 covergroup bins (an earlier revision) | `make coverage` |
| CI | about ten minutes | 200 passed, 0 failed in 16 min 37 s with an empty HOME from an empty build folder (eight jobs, beside a two-thread layout run, commit b3cf091); 200 passed, 0 failed in 24 min 34 s on commit 8ff2fac beside two layout runs | `.ci/run` |

The requirements name a build only for the area target, so the latency and
throughput targets hold for every build. `make test` runs the 2,000-round
latency and session-end tests and the one-session latency tests on the
default build and on the build without the predecoder. The builds without
erasure support or statistics counters were last run through these tests on
commit 5bfe13f, where they gave the default build's figures to within a few
cycles. The throughput runs are at p = 1%, where the latency bound is not
promised, so their late records (63 of 234 in `throughput_short`, the worst
4,355 cycles) count against no target.

`make synth` runs the synthesis step of the OpenROAD flow (`syn/config.mk`)
and times its netlist with OpenSTA at the slow corner before placement.
Only data pins are timed there, because the reset tree is not buffered
until placement. Cells are standard cells, with the SRAM macros counted
apart, and a submodule counts toward the unit that instantiates it
(`syn/budget.tsv`). Flops are the flip-flop cells among them.

| Unit | Cells | Cell budget | Flops | Flop budget |
| --- | --- | --- | --- | --- |
| ingress | 7,848 | 3,300 | 1,050 | 450 |
| window store with both rings | 4,298 | 2,100 | 355 | 250 |
| window controller and basis scheduler | 6,066 | 2,800 | 873 | 350 |
| predecoder | 3,811 | 1,200 | 250 | 120 |
| defect extractor | 1,356 | 1,100 | 112 | 110 |
| vertex plane with neighborhood port and sweep | 7,884 | 5,000 | 456 | 650 |
| growth engine | 15,145 | 6,000 | 1,461 | 700 |
| cluster table with root flags | 4,385 | 2,900 | 693 | 450 |
| peeler | 6,959 | 4,400 | 793 | 550 |
| frame accumulator and record source | 3,333 | 3,300 | 548 | 500 |
| registers and counters | 2,178 | 1,900 | 382 | 340 |
| top level (reset synchronizer, plane port `bsq_plane_port`) | 860 |  | 11 |  |
| total | 64,123 | 34,000 of the 40,000 | 6,984 | 4,470 |

The figures are those of commit 71e35ac, whose RTL differs from the tip's
only in the predecoder's request read (commit 8ff2fac).
The flow's results move by about a hundred cells a unit between runs of
unchanged RTL. The SRAM is the event ring
(fakeram_256x64) and erasure ring (three fakeregfile_64x64) in the window
store, 18 fakeregfile_64x64 for the plane banks and two for the list banks,
four fakeregfile_64x64 in the cluster table and one for the fusion list. The
build without the predecoder gives 75,051 cells and 8,643 flops (`make synth
BUILD=no_predecode`, commit 487abc0), of which 21,492 cells and 2,368 flops
are the growth engine and 13,255 and 1,510 the peeler, and its worst path is
the same ingress path, at -0.2 ps. The builds without erasure support or
statistics counters were not synthesized whole.

The ports are timed with the period of 1,666.667 ps, 30% of it taken outside
the block on every input and output, a BUFx2 driving every input and 4 fF on
every output. Every path meets at the slow corner, the worst being the
ingress path from the buffer's read address to the raw-value register
(+39.4 ps, a margin within the flow's run-to-run spread on this path).

`make pnr` lays out the default build unit by unit, because at about
64,000 cells it is past the 40,000 within which the block would be laid
out whole. Every module that the top instantiates goes alone through the
stock flow with `syn/config.mk` and `syn/constraint.sdc`, so each unit's
ports carry the block's input and output delays, and the routed layout is
timed at both corners with its extracted parasitics
(`syn/pnr_timing.tcl`, judged by `scripts/pnr_report.py`). The plane port
glue sits in its own module, `bsq_plane_port`, so the top holds no logic.
Four flow settings differ from the platform's defaults. Timing repair may
place the library's hold buffers (HB1xp67 to HB4xp67) and up to as many
buffers as the unit has instances (`syn/repair.tcl`), because a unit alone
sees its inputs 50 ps after the clock edge at its ports while its clock
tree puts about 300 ps of latency on its flops. A unit with many more ports
than cells gets a core large enough for its pins and at least 20 um a side
(`syn/floorplan.tcl`). Hold repair aims 10 ps above zero
(`HOLD_SLACK_MARGIN`), because detailed routing can take a few picoseconds
off a repaired path. `make pnr` runs four units at a time
(`PNR_JOBS=4`, two cores each, each unit's flow one step at a time). The
netlist test of the whole block runs beside them (`doc/verification.rst`,
Netlist test).

| Unit | Cells | Flops | Repair buffers | Core um2 | Setup WC ps | Hold WC ps | Setup BC ps | Hold BC ps | Nets routed | DRC | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `bsq_growth_engine` | 16,298 | 1,461 | 2,287 | 5,248 | +31.1 | +41.3 | +355.7 | +25.5 | 16,748 of 16,748 | 0 | PASS |
| `bsq_vertex_plane` | | | | | | | | | | | not finished, stopped in detailed routing (see below) |
| `bsq_ingress` | 8,213 | 1,050 | 771 | 2,640 | +25.0 | +18.5 | +519.9 | +24.1 | 8,279 of 8,279 | 0 | PASS |
| `bsq_peeler` | 7,517 | 793 | 1,120 | 2,122 | +38.5 | +10.4 | +375.2 | +21.5 | 7,839 of 7,839 | 0 | PASS |
| `bsq_window_ctrl` | 6,297 | 871 | 509 | 2,045 | +81.3 | +18.9 | +394.9 | +20.2 | 6,355 of 6,355 | 0 | PASS |
| `bsq_uf_table` | 4,934 | 693 | 492 | 3,866 | +587.1 | +8.2 | +891.5 | -0.4 | 5,181 of 5,181 | 0 | MISS hold slack -0.4 ps at BC |
| `bsq_uf_table`, again with the hold margin | 4,968 | 693 | 526 | 3,866 | +573.9 | +27.1 | +892.0 | +18.0 | 5,215 of 5,215 | 0 | PASS |
| `bsq_window_store` | 5,182 | 355 | 825 | 4,800 | +91.4 | +0.1 | +496.3 | +4.6 | 5,691 of 5,691 | 0 | PASS |
| `bsq_predecoder` | 3,609 | 250 | 308 | 1,060 | -4.7 | +6.6 | +350.7 | +23.3 | 3,673 of 3,673 | 0 | MISS setup slack -4.7 ps at WC |
| `bsq_predecoder`, again with the hold margin | 3,611 | 250 | 310 | 1,060 | -11.3 | +16.7 | +349.3 | +26.3 | 3,675 of 3,675 | 0 | MISS setup slack -11.3 ps at WC |
| `bsq_predecoder`, commit 8ff2fac | 3,560 | 250 | 338 | 1,036 | +20.3 | +14.2 | +380.9 | +27.0 | 3,626 of 3,626 | 0 | PASS |
| `bsq_frame_acc` | 3,639 | 548 | 432 | 1,224 | +174.0 | +10.9 | +442.2 | +24.6 | 3,757 of 3,757 | 0 | PASS |
| `bsq_regs` | 2,634 | 382 | 237 | 796 | +43.5 | +11.4 | +380.6 | +22.7 | 2,685 of 2,685 | 0 | PASS |
| `bsq_defect_extractor` | 1,409 | 112 | 162 | 393 | +39.6 | +8.3 | +382.2 | +28.7 | 1,487 of 1,487 | 0 | PASS |
| `bsq_basis_sched` | 129 | 2 | 47 | 393 | +889.9 | +53.9 | +1039.8 | +45.4 | 174 of 174 | 0 | PASS |
| `bsq_plane_port` | 2,127 | 9 | 1,348 | 4,248 | +244.4 | +41.1 | +426.9 | +30.3 | 3,039 of 3,039 | 0 | PASS |
| `bsq_reset_sync` | 12 | 2 | 2 | 393 | +949.3 | +74.8 | +1065.5 | +34.1 | 14 of 14 | 0 | PASS |
| total of the first run, without the vertex plane | 62,000 | | 8,540 | | | | | | | | |

The table comes from a plain `make pnr` of commit 71e35ac from a clean
tree on eight cores, which took 2 h 17 min with other flow runs beside it.
Its vertex plane was stopped in the first pass of detailed routing, to give
its cores to a run of the same unit that was an hour ahead (below). The
summary ended `FAIL bsq_vertex_plane, bsq_uf_table, bsq_predecoder`, and
the netlist test passed. The cluster table missed hold by 0.4 ps on a
register-file write address after detailed routing, so commit b3cf091 makes
hold repair aim 10 ps above zero (`HOLD_SLACK_MARGIN`). With it the cluster
table passes (`make pnr PNR_UNITS=bsq_uf_table`, which also passed the
netlist test again) and the predecoder still missed setup, by 11.3 ps, on
its path from `in_valid_i` to `nbr_req_o`. Commit 8ff2fac reads the queue
entry for that request by the scan's index, so `in_valid_i` only picks
between the entry and the input at the port (proved equivalent with Yosys),
and the predecoder then passes with +20.3 ps (its result rule of `make
pnr`). The other units were not laid out again with the margin or after
that change, whose RTL is the predecoder's alone. The vertex plane's
run took its steps up to placement from an earlier `make pnr` whose
settings up to placement are those of the tip, and ran from clock tree
synthesis on with the tip's repair settings but without the hold margin.
Clock tree synthesis gave it 2,259 hold buffers (8,754 with BUFx2 alone in
the earlier run). Detailed routing went from 9,775 violations after its
first pass to 23 after its 27th, and the run had not finished when these
figures were written, so the vertex plane has no routed slack or DRC figure.

The lint, test, elaboration and mutant figures come from `.ci/run` on
commits b3cf091 and 8ff2fac from empty build folders, with the same counts
as before except the new `netlist` test. The second tree differs from the
tip in documents only. The RTL changes since the commits named below keep the block's
behaviour cycle for cycle. The plane port module and the extractor's ready
logic were proved equivalent to the logic they replace with Yosys
(`equiv_induct`), and the two registers given a reset are never read
before their first write. The 20,000-round latency, latency-draw, throughput and
accuracy figures of the build without the predecoder come from runs of the
simulation models of commit 487abc0, whose RTL is logically that of the tip.
Those of the default build come from commit 0c0292b (latency, latency draws
and throughput), whose default-build RTL is logically that of the tip, and
from commit d797655 (accuracy), whose RTL is that of 5bfe13f. The proof ran on commit 0f844b0, whose cluster table is that of
the tip. Coverage was measured on commit 5486d12 and was not measured again
(`doc/verification.rst`, Coverage).

## Known issues

Both builds meet the latency target in the 2,000-round runs, the one-session
runs over 14 noise draws and the session-end runs, and the build without
the predecoder also in the 20,000-round run. Both miss it where a dropped
early load is loaded again, and the default build also at one session end of
the 20,000-round run. The area target is missed.

- Area. `make synth` gives 64,123 cells and 6,984 flops. With the 4.4% that
  the whole-block layout of commit dc619ff added up to global routing,
  synthesis must stay under about 38,300. The engine units measure 38,184
  against 19,500 and the front end 25,079 against 14,500, and only the plane's flops meet their budget
  (`syn/budget.tsv`). The grow phase that takes two entries a cycle and
  skips the plane read of even clusters costs the growth engine about 3,000
  cells and 250 flops, and the peel's two-vertex path, label table reads
  ahead and label walk about 840 cells and 120 flops (two root slots and 8
  finds ahead in the default build, four and 32 without the predecoder).
  The default build, which carries the area target, gets little from the
  grow phase's skipping, because its predecoder already takes the isolated
  pairs. The early load kept as a final costs the window controller about
  110 cells (`make synth UNIT=bsq_window_ctrl`) and the sweep under the next
  window costs the plane about 270 cells and 48 flops (`make synth
  UNIT=bsq_vertex_plane`), both in every build. The predecoder keeps an
  eight-item queue and two read-ahead answers (3,811 cells against 1,200),
  and the ingress keeps its ten beats in flops (640 of its 1,050), because
  no SRAM is left.
- Clock. `make synth` meets at the slow corner, but its worst path, in the
  ingress from the buffer's read address to the raw-value register, has
  only +39.4 ps, within the flow's run-to-run spread on that path (+1.5 ps
  in a run with flow settings, since undone, that let synthesis use the hold
  buffers as logic buffers), so it can fail in another run
  and should get a register stage before a release. Its unit layout in
  `make pnr` has +25.0 ps at the slow corner.
  In the synthesis of the build without the predecoder it failed by 0.2 ps.
  The default build's peeler, synthesized alone, has +4.8 ps on its judge's
  path to the plane write (`make synth UNIT=bsq_peeler`), also too little.
- Latency at session end, default build. In 7 of every 17 session lengths
  the session basis holds the early load when the last syndrome round
  arrives, so the other basis' final is loaded cold and the session-basis
  final waits behind it and loads cold too (`session_end_basis_early` runs
  those lengths). Behind a heavy non-session final (five or more growth
  steps) the session-basis final can then leave more than 1,200 cycles
  after the readout. The 20,000-round `latency` run gives 1 of 2,213 records late,
  such a session-basis final at 1,320 cycles. `early_load_start` fails: 9
  windows leave up to 1,889 cycles after their last round when a dropped
  early load is loaded again, and 6 up to 1,403 cycles without the
  predecoder (`early_load_start_no_predecode`). A cold load of a whole window at d = 17,
  p = 0.5% takes about 212 cycles on average and 256 at worst
  (`unit_growth_load`) against 150. At the top a cold load that starts
  under the sweep also waits for the sweep of the plane bank that holds
  labels 0 to 127, because that bank's sweep yields to every label-table
  write. The peel misses its bound of one cycle a
  searched vertex plus one a label plus 48 in 39 of 57 windows
  (`unit_peel_bound`), because each search level of a cluster of more than
  two vertices costs about six cycles in the default build.
- Growth at load. Without the predecoder, a window with a vertex next to an
  erased edge still runs the grow phase of step 1 over every entry of an
  odd cluster, so it gains only the unions found at load. In such a window
  those unions come before the ones of step 1, so another label can become
  a root, and a vertex that step 1 drops at load stays in the frontier
  count until step 1 ends, where the model releases it as it reaches it. A
  window within a few entries of the frontier or fusion list's capacity can
  then be lost by the block and not by the model (decoding algorithm,
  Step 1 at load). No test builds such a window. The reads of vertices
  grown at load wait while the sweep has not passed the layer above, and
  no test fails without that wait, so only the assertion `a_read_swept`
  guards it. Growth at load adds about 2,300 cells and 380 flops to that
  build's growth engine (`make synth BUILD=no_predecode
  UNIT=bsq_growth_engine`), and none to the default build.
- Growth order. The grow phase pushes the skipped entries of even clusters
  back out of order with the pushes of the entries it evaluates, so from the
  next step on its frontier list is in another order than the model's. The
  decoding algorithm allows that for a block that reorders (Growth, Order
  within a step): labels, the fusion list and the g of a vertex whose edges
  are all complete can differ, and a window whose frontier or fusion list
  ends within an entry of its capacity can be lost by the block and not by
  the model, or the reverse. No test compares the lists' order, and no test
  has shown such a difference.
- Large clusters. A cluster larger than the search list is searched as a
  tree in the plane at about 3 cycles a vertex for its two searches and path
  walks (1,516 peel cycles for
  the 370-vertex cluster of d = 13, 3,587 for 1,104 vertices at d = 17), so
  such a window is late. The search ring of the default build needs 249 of
  its 256 entries for the worst lone defect at d = 17. The reference model
  applies the ring only to clusters that hold a defect, while the block also
  searches a committed cluster of erased vertices without a defect, so a
  window whose defect-free erased cluster passes the ring would be lost in
  the block alone. No test reaches that.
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
  envelope, so there the ingress can still stall (`overload_no_stall_p3`,
  8,631 stall cycles and 265 windows lost to the queue at d = 17,
  C = B = 4, p = 3%).
- DEFECTS and PAIRS count a window's events one a cycle after its load and
  labels, so a CLEAR in that count keeps the rest of the window
  (specified in the interface specification, Registers). `clear_events`
  sweeps CLEAR around the record and stall events only, because the ports
  cannot place the others to the cycle.
- The store drops the ingress word ready for a cycle when a second carry
  burst arrives while the first still waits. The frame accumulator never
  sends two so close, but `unit_extractor` does.
- A window lost with more than 256 pairs reports 256 pairs to PAIRS where
  the model counts 257 (`pair_count_lost`).
- No test reaches a fusion step of exactly 192 entries, where the list's lap
  bit keeps a full fusion list from being taken for an empty one.
- Mutant 49 survives its test and is marked known. Mutant 83 makes the
  extractor testbench run into the wall-clock time-out before its cycle
  watchdog, which is no kill, so it stays inactive. Mutant 97 sets a bit
  that no logic reads and is waived as equivalent (`dv/mutants/row97.eqy`).
  No row lies over the session table, the reshape of an early window or the
  sweep under the next window, because the draws over those files fell
  elsewhere. Of the rows over growth at load only row 98 (the read's wait)
  lies in logic built only without the predecoder.
- CI. From an empty build folder `.ci/run` took 16 min 37 s with eight
  jobs beside a two-thread layout run, most of it the 37 model compiles
  (about 2,800 CPU seconds), against the aim of about ten minutes. A second
  run in an earlier build folder, which kept its compiler cache, took
  9 min 26 s.
- Coverage was not measured on this revision. On an earlier one it had no
  reset in the label, grow, fusion, search, reverse or tail phases, and the
  cluster table's full answer never reached the top (`doc/verification.rst`,
  Coverage). The proof's answer checks (finds and merges against a
  reference union-find) are bounded to 12 steps.
- The load waits for the sweep only at the start of a window, and in the
  default build no top-level test has a load catch up with the sweep, so
  only `unit_engine` and the no_predecode top tests exercise that wait
  there. The neighborhood and write ports have no ready, so a client that
  reads ahead of the load, such as the reads of growth at load, relies on
  its own wait and is checked only by the assertions.
- No unit testbench drives the reshape of an early window into a final in
  the extractor, plane, growth engine or peeler; the top-level tests and the
  window controller's unit test cover it, and the functional coverage has
  no bin for it.
- Without the predecoder the new peel paths (first child sent straight to
  the port, second appender register, batch sizing, label walk skips) are
  checked by `unit_peel_no_predecode` and the top-level tests only, because
  `unit_peel_small_list`, `unit_peel_plane` and `unit_peel_bound` run the
  default build.
- With two erased qubits in each of the last three rounds, finals take up
  to 1,089 cycles in the default build and 1,338 without the predecoder (3
  late records, `final_kept_erased` and its no_predecode line). The latency target is stated without erasures, so
  the test prints these figures and does not fail on them.
- The ports cannot show which window was loaded early, so `early_cold`
  judges early and cold loads from the engine phase it probes.
- Layout. `make pnr` has not passed in one run. Every unit but the vertex
  plane passed on the tip's RTL, but the units were not all laid out with
  the tip's settings in one run (see the layout figures above). The vertex plane's
  detailed routing converges slowly around its 20 register files, whose
  210 pins each sit on one edge with 4 um channels between the macros, and
  it runs for hours. The window store meets hold at the slow corner by only
  +0.1 ps. The layouts of the units other than the cluster table and the
  predecoder were not run again after the hold margin was added. The units are timed after routing only against
  the SDC on their own ports, so a path between two units is checked there
  in its two halves, each within 70% of the period, and as a whole only
  before placement by `make synth`. In the whole-block layout that was
  stopped in detailed routing (commit dc619ff), two such paths failed after
  global routing, from the window controller's descriptor register to
  `m_axis_tdata` (-178.9 ps) and from `paddr` to `prdata` (-183.9 ps in an
  earlier run), because their ends sit on opposite sides of the die. A unit
  alone takes its inputs 50 ps after the clock edge against about 300 ps of
  clock latency on its flops, so much of the hold repair in the unit
  layouts (8,540 repair buffers in the 13 finished units) would not be needed in the
  block.
- The netlist test models a read of a register-file word in the cycle it
  is written as the RAM wrapper's simulation does, with the written bits X
  and the others kept, because the plane relies on that (see the plane's
  entry above). With the whole word X the test fails at cycle 3,629. The
  window store's output word and the predecoder's probe index have a reset
  only so that their unknown start does not get past the valids that mask
  them in the netlist.
