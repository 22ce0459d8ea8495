# Top-level testbench

The testbench drives the decoder top through its own ports only. A controller
model sends noisy syndrome rounds on `s_axis`, a sink takes the records from
`m_axis` under random backpressure, and an APB4 master sets the session
registers. Every record is compared with the reference model by the
scoreboard. On top of that, the testbench checks each record against the true
error that the controller model injected, so a record that agrees with a wrong
model still fails.

## Files

| File | Contents |
|---|---|
| `tb_top.sv` | clock, reset, DUT and BFM instances, cycle watchdog, session tracking, record checks, verdict |
| `bsq_tests.svh` | test bodies, included by `tb_top.sv` and chosen with `+TEST` |
| `bsq_trace.svh` | port trace for the netlist test, included by `tb_top.sv` and written with `+TRACE` |
| `bsq_tests_stream.svh` | back-to-back session and CLEAR tests, included by `bsq_tests.svh` |
| `bsq_tests_engine.svh` | the one-session latency test and the pair, growth, reset and ring-guard cases built from error layouts, included by `bsq_tests.svh` |
| `bsq_tests_session.svh` | one-session latency over several noise draws, session ends of every length with the readout a round after the last syndrome round, session ends whose session basis holds its early load at the last syndrome round, and the session ends around an early load kept as the final, included by `bsq_tests_engine.svh` |
| `bsq_tb_pkg.sv` | random source, lattice helpers, nibble code, window schedule, noise model, error layouts, record and APB types |
| `bsq_ctrl_bfm.sv` | controller model and syndrome stream sender |
| `bsq_sink_bfm.sv` | record sink with random backpressure or a beat every other cycle, and holds at a record's header, at its status beat or on every beat for tests that place a record in time |
| `bsq_apb_bfm.sv` | APB4 master with a task for every register, and a write whose access phase completes at a chosen edge |
| `bsq_protocol_checks.sv` | stream, APB and reset assertions |
| `bsq_scoreboard.sv` | record comparison with the reference model (`dv/model`) |
| `tb.f` | file list, used after one of the `rtl/bsq_<build>.f` lists |
| `../tests/tests.list` | one line per test: name, plusargs, build |

## Running

`make test` builds one Verilator model per build and runs every line of
`dv/tests/tests.list` except those tagged `+LONG`, which `make test LONG=1`
adds. A single test is run by hand like this:

```
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --top-module tb_top -f rtl/bsq_default.f -f dv/tb/tb.f --Mdir build/sim -o sim
build/sim/sim +verilator+rand+reset+2 +TEST=smoke +SEED=1
```

| Plusarg | Use |
|---|---|
| `+TEST=name` | test to run (default `smoke`) |
| `+SEED=n` | seed of the noise, the backpressure and the random choices |
| `+WATCHDOG=n` | cycles without progress before the test fails (default 100,000) |
| `+WINDOW_LOG` | one line per record with its latency at the ports |
| `+PACKET_LOG` | the words of every packet sent, for writing up a case |
| `+TRACE=file` | writes the stimulus at the ports, the expected APB outcomes and the model's records for `make netlist` (`dv/gate`) |
| `+DISTANCE=n` | distance of the erasure gain tests (default 9, and 5 for `erasure_gain_decided`) |
| `+P_PPM=n` | error rate in parts per million of `erasure_gain_decided` (default 25,000), `overload_no_stall` (default 20,000) and `high_rate_d17` (default 15,000) |
| `+ROUNDS=n` | rounds of each run of `erasure_gain_decided` (default 2,000, or 20,000 for the long test), of `overload_no_stall`, `high_rate_d17`, `latency_session` and `latency_session_draws` (default 1,000), and of `back_to_back` (default 2,000) |
| `+ERASE_PPM=n` | erasure flags of `erasure_rate_d17` in parts per million of the data qubits (default 1,000) |
| `+COMMIT=n`, `+WEIGHT=n` | C = B and both edge weights of `overload_no_stall` (defaults 4 and 2, the weight 2 or 3) |
| `+DRAWS=n` | noise draws of `latency_session_draws` (default 14), each a session of `+ROUNDS` rounds, and of each session length of `session_end_basis_early` (default 4) |
| `+FIRST=n`, `+LAST=n` | shortest and longest session of `session_end_sweep` in syndrome rounds (defaults 17 and 50), and the range from which `session_end_basis_early` takes its lengths (defaults 28 and 51) |
| `+LONG` | marks the 20,000-round runs in the list, ignored by the simulation |

Built with `+define+BSQ_ENGINE_PHASE`, the testbench samples the top's
`engine_phase` signal in every cycle and prints each window's latency split by
engine phase in the latency and session-end tests. The define must be left out
for a top without that signal.

A test passes when it prints `TEST PASSED`. Any error of the testbench, the
sink, the APB master, the protocol checks or the scoreboard, a watchdog expiry
or too few checked windows prints `TEST FAILED` and ends with `$fatal`.

## Controller model

The noise is phenomenological. In every round each data qubit takes an X and a
Z error with probability p each, and each stabilizer measurement flips with
probability p. Erased qubits are chosen with their own probability and take a
random error of both kinds. The readout sees one more round of data errors.
The prepared logical state is random, so the true outcome is known and is not
always zero. The non-session basis starts from random stabilizer values, so
its first round carries random events, which the block must force to zero.

Every word is sent with the nibble-count code. The count is the largest the
word allows, or a random smaller one in some random sessions. Padding and the
TUSER bits of later beats are random. Rounds start every 600 cycles unless a
test asks for another period, and beats go out one a cycle unless a test asks
for random idle cycles. A test can also fix the count of each word of the
next packet, or give count 0 to every word after the leading zero words.
Malformed packets are made as follows: short (last word
dropped, zero padding so that the padding cannot complete the missing word),
long (one extra beat), out of sequence, and a readout with the erasure bit.

## Checks

| Check | Where | Independent of the model |
|---|---|---|
| record equals the model's record, its edges compared as a multiset in any order | scoreboard | no |
| a record cut short by the ring guard carries only edges of the model's set and no frame | scoreboard | no |
| header against the window schedule (first layer, layers, commit, final, index, session-basis bit) | `tb_top` | yes |
| sequence numbers from 0 after reset | `tb_top`, scoreboard | yes |
| status length, edge count, three entries a beat with empty entries only at the end of the last edge beat, zero fields, frame bits outside the patch | sink, `tb_top` | yes |
| no edge listed twice in a record | `tb_top`, scoreboard | yes |
| frame equals the XOR of the listed space edges | `tb_top` | yes |
| logical parity equals the parity of left-boundary edges | `tb_top` | yes |
| edges lie in committed layers, time boundaries only at open ends | `tb_top` | yes |
| first invariant: edge endpoints equal the committed events, carry passed on | `tb_top` | yes |
| tainted windows lost with reason 1, other losses only for reasons the test allows | `tb_top` | yes |
| observable valid exactly when no session-basis window was lost and the session was not tainted | `tb_top` | yes |
| observable equals raw observable XOR window parities | `tb_top` | yes |
| true error XOR frames leaves no syndrome, and the observable matches its logical parity | `tb_top` | yes |
| late bit against the port latency and LAT_BOUND | `tb_top`, scoreboard | yes |
| AXI4-Stream handshake and stability on both streams | `bsq_protocol_checks` | yes |
| APB master rules, no wait states after the internal reset, idle ports in reset, no `s_axis` beat during the sweep | `bsq_protocol_checks` | yes |
| progress within the watchdog limit | `tb_top` | yes |

The second invariant is checked in the tests marked strict below. There a
session-basis logical failure is an error, and for the other basis the frames
must leave no syndrome and no logical flip either.

One reading is the testbench's own: a window-lost record is expected to carry
the same header fields (first layer, layers, commit, final, index) as the
window would have.

The late bit is checked against the latency at which the status beat was
first offered, while the latency figures and the late count use the latency
at acceptance. The two differ only when the sink holds the status beat.

## Tests

All tests run with assertions on and random initial state.

| Test | Build | What it does |
|---|---|---|
| `smoke` | default | d = 3, one ten-round session of each basis, p = 1 % |
| `netlist` | default | the short run that `make netlist` replays on the netlist: reset values, a refused write and an unmapped read, the malformed fault and its interrupt, one session at d = 3 and one at d = 5 with p = 3 % and 20 % backpressure, STATUS and counters against the model |
| `registers` | default | reset values, every field, illegal values, partial strobes, read-only and unmapped addresses, RW1C, IRQ, CLEAR, counters against the ports and the model, STATUS, LAT_MAX, LAT_LAST, LATE_COUNT |
| `random_d3`, `random_d5`, `random_d9`, `random_d17`, `random_mix` | default | random sessions with random C, B, weights (2 or 3), p (0.1 % to 2 %), basis, length, erasures, shrunk codes, idle beats and 10 % to 50 % backpressure (2,325 windows checked together in `make test`) |
| `seam` | default | measurement errors across the seam of both bases (carry), strict |
| `final_boundary` | default | a readout flip next to the left boundary, reachable only in the closed final layer, strict |
| `one_round` | default | one-round sessions at d = 3, 9 and 17 |
| `first_windows` | default | C = 1, 2, 3, 4, 5, 8, 16, 17 and 32, first commit of the other basis ceil(C/2) |
| `end_on_boundary` | default | sessions of 2C + B rounds, so the session-basis final window has C + B + 1 layers |
| `reset` | default | reset with a record cut short at the sink, then an APB access and a session start in the first cycle after reset |
| `distance_change` | default | d = 5 to 9 to 3 between sessions, registers written while windows of the old session wait, 120-cycle rounds |
| `malformed` | default | short, long, out-of-sequence and erasure-readout packets, stray packets, then 200 good rounds without a stall |
| `malformed_start` | default | session starts that are too short or too long open a tainted session, then a clean session |
| `refused` | default | sessions with C + B of 35 refused, then a legal one |
| `cluster_full` | default | 62 chains of four defects (248 labels, no pair) in a window decode, one more defect loses it with reason 2 and sets the fault, the model's labels, frontier and fusion figures checked |
| `pair_full` | default | 256 isolated time pairs in a window decode, 257 lose it with reason 3 and set the frontier fault, the model's pair and label counts checked |
| `lost_open_bottom` | default | window 0 lost to the cluster table by a burst of isolated single defects, then a cluster across its seam decoded with an open bottom, observable invalid |
| `erasure_row` | default | erasure flags on whole rows and a whole column |
| `predecode_row` | default | d = 9, errors on row edges 0-1, 2-3, 3-4 and 4-5 in rows 0, 4 and 8, strict |
| `invariant` | default | 40 sessions with random errors of weight at most (d-1)/2 inside one window span, strict |
| `latency_short`, `latency` | default | d = 17, p = 0.5 %, 10 % backpressure, 2,000 and 20,000 rounds in sessions of 85 to 101 rounds (every length residue mod C), every window within 1,200 cycles, and on every session the non-session final within 1,200 and the session-basis final within 1,800 cycles of the last syndrome round |
| `throughput_short`, `throughput` | default | d = 17, p = 1 %, 2,000 and 20,000 rounds, every session inside the envelope, no stall, no ring-guard or queue loss, losses by reason and late records printed, LOST and STALLS checked, BUSY over CYCLES beside the model's work and the phase-probe cycles, BUSY at least the probe's label, growth and peel cycles |
| `accuracy_short`, `accuracy` | default | p = 1 %, 2,000 and 20,000 rounds of each of d = 5 and d = 9, failures of d = 9 at most half those of d = 5 |
| `build_no_predecode`, `build_no_erasure`, `build_no_stats` | named build | random traffic on that build, and unmapped counters without statistics |
| `random_envelope` | default | random sessions drawn only inside the operating envelope, d from 3 to 17 |
| `erasure_ring_row` | default | whole-row erasure flags in every round of a window (d = 9) and in single rounds (d = 17), no lost window |
| `erasure_flag_all` | default | d = 17, p = 1 %, every data error flagged, 1,000 rounds, no loss to erasure capacity, the ring guard or the queue, at least 90 % of the windows decoded |
| `ring_guard_erasure` | default | rounds every 24 cycles overrun the erasure ring while the first window of the other basis decodes, which must be lost with reason 5 |
| `erasure_gain_d5_short`, `erasure_gain_d9_short`, `erasure_gain_d17_short`, `erasure_gain_d9`, `erasure_gain_d17` | default | the same errors on one seed unflagged and flagged, p = 1 %, 2,000 (500 at d = 17) or 20,000 rounds, flagged must fail less often |
| `early_load_end` | default, no_predecode | sessions that end while a session-basis window is loaded early, the non-session final first and within the bound |
| `early_load_reset` | default, no_predecode | reset during early load, APB access and session start in the first cycle after reset |
| `early_load_distance` | default, no_predecode | distance changes 17 to 5 to 9, each session ending during an early load |
| `early_load_start` | default, no_predecode | the first record of a session is window 0 of the other basis, LAT_LAST equals its latency |
| `registers_no_predecode`, `registers_no_erasure`, `registers_no_stats` | named build | the `registers` body on the other builds |
| `accuracy_short_no_predecode`, `accuracy_no_predecode` | no_predecode | the accuracy bodies on the build without the predecoder |
| `no_predecode_d17` | no_predecode | d = 17, p = 1 %, 1,000 rounds, no loss to the cluster table or frontier |
| `session_end_d17` | default | d = 17, C = B = 17, sessions of 34 to 50 rounds (every residue mod C) and of 51 and 68 rounds, folded session-basis final on a multiple of C, non-session final within 1,200 cycles of the last syndrome round, session-basis final within 1,200 cycles of the readout |
| `round_zero_meas` | default | d = 5 and 17, a round-0 measurement error of the non-session basis, which must be committed as the time boundary below layer 1, strict |
| `ring_guard_decode` | default | d = 17, p = 0.5 %, rounds 51 to 59 every 20 cycles, so the second session-basis window is still decoded when round 59 reuses its erasure slot and must be lost with reason 5, the next window without its carry, faults and counters checked |
| `early_cold` | default | the same sessions at d = 5, 9 and 17 with rounds 3,000 cycles apart (early loads) and back to back (cold loads), header, status (late bit aside), edge set and frame equal |
| `erasure_rate_d17`, `erasure_rate_d17_envelope` | default | d = 17, p = 1 %, random erasure flags on 0.1 % (the covered rate) and 0.5 % (the envelope) of the data qubits a round, no window lost |
| `erasure_above_d17` | default | d = 17, p = 1 %, flags on 1 % of the data qubits, capacity losses as window-lost records with their faults, every decoded window checked |
| `ring_guard_growth`, `ring_guard_peel` | default | d = 17, rounds 51 to 58 every 20 cycles, round 59 placed in the growth of the window of layers 17 to 50 by the phase probe, or after its header and three edge beats with the sink held, that window lost with reason 5 (cut short in the peel case), every other window decoded |
| `busy_early` | default | d = 17, p = 1 %, 1,000 rounds 600 cycles apart, BUSY between the probe's label, growth and peel cycles and CYCLES less the probe's load cycles with no window ready |
| `ingress_tready_retire` | default | d = 17 erasure rounds with seven empty words and count 0 after them, each at an offset from -40 to 0 cycles to the TLAST of a regular window's record, which the held sink releases on time (errors repeat every C rounds, so each basis's records take the same time), no stall |
| `erasure_overflow` | default | d = 17, 4 % random flags and side-column flags over one window span, capacity losses with their faults, an X window lost to the cluster table |
| `erasure_gain_d5_high_short`, `erasure_gain_d9_high_short`, `erasure_gain_d5_high`, `erasure_gain_d9_high` | default | erasure gain at d = 5, p = 2.5 % and d = 9, p = 3 %, at least 20 unflagged failures, flagged fewer |
| `lost_observable` | default | bursts of isolated single defects that lose session-basis windows (middle and final) or only windows of the other basis, observable-valid bit of the final record |
| `pair_claims` | default | d = 17, two single defects reaching both vertices of one predecoded pair in the same and in different growth steps, as the model confirms before and after the run, strict |
| `erased_middle` | default | d = 5 and 7, weight-3 errors with the middle edge erased, space and mixed chains, strict |
| `overload_no_stall` | default | d = 17, C = B = 4, p = 2 %, one round every 600 cycles, decode slower than the rounds, no stall, at least one loss to the ring guard or the queue, losses by reason printed, LOST and STALLS checked |
| `ingress_tready_erasure` | default | d = 17 erasure rounds with k leading empty words and count 0 after them, then random word layouts at d = 5 to 17, one round every 600 cycles, no stall |
| `pair_count_lost` | default | the `pair_full` bursts of 256 and 257 pairs, PAIRS after each session against the model's pair count |
| `high_rate_d17`, `high_rate_d17_frontier` | default | two seeds of d = 17, C = B = 17, p = 1.5 %, one round every 600 cycles, losses to capacity and timing allowed, every decoded window checked, the model's capacity figures printed by window |
| `back_to_back`, `back_to_back_no_predecode` | default, no_predecode | sessions of 30 to 70 rounds at d = 13 to 17 with one or two sessions of one or two rounds between them, starting with d = 17, 15 and 13 of 57, 1 and 45 Z rounds, C and B inside the envelope, p = 1 %, one packet every 600 cycles, the sink ready every other cycle, no cycle with TREADY low, STALLS zero, LOST against the lost records |
| `clear_events` | default | CLEAR completing from three cycles before to three after an ingress stall cycle of six uncompressed back-to-back d = 17 rounds after reset, and around the acceptance of the status beat of a decoded and of a lost record with LAT_BOUND 1, WINDOWS, LOST, LATE_COUNT and STALLS against the events after the CLEAR edge, LAT_LAST and LAT_MAX off the meeting edge |
| `latency_short_no_predecode`, `latency_no_predecode`, `session_end_d17_no_predecode` | no_predecode | the latency and session-end bodies on the build without the predecoder |
| `latency_session`, `latency_session_no_predecode` | default, no_predecode | one session of 1,000 rounds at d = 17, C = B = 17, p = 0.5 %, 10 % backpressure, the readout 600 to 1,200 cycles after the last round, every record within 1,200 cycles |
| `latency_session_draws_short`, `latency_session_draws` and their no_predecode lines | default, no_predecode | the `latency_session` conditions over several sessions of 1,000 rounds, each with its own noise draw and readout gap, the basis alternating (two draws, or 14 on another seed in the long run), the readout gap, late records and both finals printed for each draw |
| `session_end_sweep`, `session_end_sweep_no_predecode` | default, no_predecode | d = 17, C = B = 17, p = 0.5 %, sessions of 17 to 50 rounds in the Z basis and then in the X basis, each drained before the next, the readout 600 cycles after the last round, the sink not ready in every tenth cycle and in no other, the session-end bounds of `session_end_d17` |
| `session_end_basis_early`, `session_end_basis_early_no_predecode` | default, no_predecode | the `session_end_sweep` conditions on the sessions whose session basis holds its early load at the last syndrome round (28 to 34 and 45 to 51 rounds of each basis), four noise draws each, after a Z session of 49 rounds whose noise leaves its session-basis final late without the predecoder; the session-end bounds, every record within 1,200 cycles, and LATE_COUNT, LAT_MAX and the late fault of each session against its records |
| `final_kept_layers`, `final_kept_erased`, `final_kept_malformed`, `final_kept_next`, `final_kept_reset` and their no_predecode lines | default, no_predecode | session ends around an early load kept as the final (1 to 27 and 44 to 62 rounds, or a short list of them) at the `session_end_sweep` conditions, clean, with erased qubits in the last three rounds, with a short last round, with the next session started right after the readout, and with a reset in growth or search of either final |
| `pair_windows`, `pair_windows_no_predecode` | default, no_predecode | d = 17 and 9, weights 2 and 3, no noise, windows of both bases full of isolated time and space pairs, at the seams, on the side columns and the first and last rows, joined by or touching erased edges, two defects two edges apart, and lone defects with pairs in reach, each layout thinned until the model decodes every window within the capacities |
| `pair_growth`, `pair_growth_no_predecode` | default, no_predecode | a lone defect far from the boundaries grows for three or more steps while dozens of groups wait, with and without a pair in its reach that must grow again, d = 17 and 9, the four weight pairs, the shape checked on the model's decode of window 0 first |
| `pair_reset`, `pair_reset_no_predecode` | default, no_predecode | reset in growth and then in the search of such windows, then a full session |
| `pair_ring_guard_growth`, `pair_ring_guard_peel` and their no_predecode lines | default, no_predecode | the second session-basis window of such a layout lost to the ring guard in growth or in the search, placed by the phase probe, every other window decoded |

The random tests allow windows lost to the cluster table or frontier, which
the model predicts. Each session is marked inside or outside the operating
envelope of the decoding algorithm specification (`inside_envelope` in
`bsq_tb_pkg.sv`). A ring-guard or queue loss fails a session inside it and
is counted and printed for a session outside it. A session that follows one
outside the envelope without a drain counts as outside. At d of 9 and more
the older random tests draw C from 4 up, so most of their sessions are
outside the envelope, and `random_envelope` draws only inside it.

The erasure gain tests run the same seed twice, first with the errors only
and then with every data error also sent as an erasure flag. The noise has
its own random source there, so the packet lengths, which differ between
the two runs, cannot change the errors.

## Known issues

Tests that fail on a known issue are listed with their reasons in
`dv/tests/known_failures.list`, and the top-level README explains each one.

Other limits of the testbench:

* Verilator is a two-state simulator, so no check looks for X or Z on the
  outputs. Random initial state stands in for it.
* The non-session basis is only checked against the true error in strict
  tests, because its open top lets a correct decoder leave a residual syndrome
  near the end of a session.
* The phase table marks a window as loaded early (`tail`) when the engine is
  in its load or label phase in the cycle that accepts the window's last
  packet. A final that starts right after the last syndrome round drops an
  early load of the session basis is marked so too, although it loads cold,
  so the kind column and the early-load count of `early_cold` can count it as
  early. Its load column still shows the cold load.
* The accuracy test counts a session without a valid observable against d = 9
  and not against d = 5, and it fails when d = 5 shows no failure at all,
  because the comparison then decides nothing.
