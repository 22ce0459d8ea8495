Boneset-QEC verification
========================

We verify Boneset-QEC in simulation against a reference model that decodes
every window at transaction level. Every record the block sends is compared
field by field with the model's record. On top of that, the top-level
testbench checks each record against the error that its controller model
injected, without the model, so a record that agrees with a wrong model
still fails. All simulations run in Verilator with assertions on and random
initial state (``--x-assign unique --x-initial unique`` and
``+verilator+rand+reset+2``). The rules that fix a record are those of
*Boneset-QEC decoding algorithm* and *Boneset-QEC interface specification*.

Reference model
---------------

The model (``dv/model/bsq_model_pkg.sv``) has two levels. Class
``bsq_window`` decodes one window from its layers, erased qubits, weights,
commit length and open ends. It loads, grows and peels exactly as the
decoding algorithm describes and follows its tie-break rules to the letter:
slot order, load order (t, y, x), union by size with the smaller root label
winning a tie, peel roots in increasing label order, breadth-first order
from the seed, and the first complete boundary edge of the search. Its
results are the committed edges, the frame, the logical parity, the carry,
the lost reason, the load items the extractor must produce, the state after
growth and a count of the work done (defects, pairs, clusters, growth steps,
frontier visits, merges, fusion entries, BFS vertices, edges). It also
counts the claimed pairs whose other vertex, the one the claim entry did not
name, is reached by a second cluster, split by whether that happens in the
fusion phase of the claim or in a later step. Unit testbenches use this
class directly.

Class ``bsq_model`` holds the sessions, the window schedule of both bases,
the carries and the lost history of the whole block, and checks a record with
``check_record``. It has no notion of cycles, so it accepts a record lost with
reason 5 (ring guard) or 6 (queue full) as a timing outcome. Tests that must
not lose windows require both counts to be zero, and reason 4 is accepted
only where a test allows it. One more reading fills a gap of the
specification. In the build without erasure, erasure words are parsed and
ignored.

Scoreboard
----------

The scoreboard (``dv/tb/bsq_scoreboard.sv``) only observes the ports of the
top. It gives the model the predecoder and erasure options and the
capacities of the build's configuration (``cluster_cap``,
``frontier_depth``, ``fusion_depth``, ``bfs_depth`` and ``pair_cap``). It
decodes the nibble stream of ``s_axis`` into packets and hands them
to the model in acceptance order. It mirrors every APB write, checks its
PSLVERR and applies it, so a session start takes the register values of the
previous cycle. A reset flushes everything in flight. For each record it
checks:

* every header and status field and the frame words against the model's
  record, and the edge entries as a multiset in any order: no edge twice,
  and exactly the model's edges. A record cut short by the ring guard may
  carry only edges of the model's set,
* the first invariant of the listed edges (``check_invariant``),
* the sequence number, from 0 after reset, and the length against the beats
  received, keeping only the last beats of a record cut short by a reset,
* the latency, from the TLAST handshake of the window's last packet to the
  TLAST handshake of the record,
* the late bit. When the status beat is accepted in its first valid cycle,
  late must equal latency > LAT_BOUND. When the sink holds the beat, late = 1
  needs the latency at acceptance over the bound and late = 0 needs the
  latency at the first offer within it.

It counts errors, records checked, lost records by reason, late records and
the worst latency, and logs the model's work of every window beside its
latency. A test passes only with zero scoreboard errors. At the end a test
drains until neither the testbench nor the model expects a record, and it
fails when a session of the testbench still waits for records after the
drain limit.

Top-level testbench
-------------------

``tb_top`` drives the block through its ports only. The controller model
(``bsq_ctrl_bfm``) makes phenomenological noise. Each data qubit takes an X
and a Z error with probability p each round, each measurement flips with
probability p, and erased qubits take a random error of both kinds. It
packs each word with the nibble code, sometimes with a smaller count than
the word allows, and sends one round every 600 cycles unless a test sets
another period. It can make short, long and out-of-sequence packets and a
readout with the erasure bit. The sink (``bsq_sink_bfm``) applies random
backpressure and checks the record format on its own. The APB master
(``bsq_apb_bfm``) has a task for every register and counts every read value
or PSLVERR that differs from what the task expects.

Beside the scoreboard, ``tb_top`` checks every record without the model:
the header against its own window schedule, the frame and logical parity
against the listed edges, the first invariant, the reasons of lost windows
and the observable. In strict tests the corrected frames must also leave no
syndrome and no logical flip against the true error. ``dv/tb/README.md``
lists these checks in full.

``bsq_protocol_checks`` holds assertions on the ports. Both streams must hold
TVALID and keep their data stable until the handshake. The APB master must
follow setup and access order. The slave must complete every access in its
first access cycle once the internal reset is released. Every port must be
idle while ``rst_n`` is low, and no ``s_axis`` beat may be taken before the
clear sweep has ended. Every RTL unit carries its own assertions, and any
assertion that fires stops the simulation with a non-zero exit.

A cycle watchdog ends the test as failed when no beat is accepted on either
stream and no APB access completes for 100,000 cycles (``+WATCHDOG=n``
changes the limit). A test also fails when it checks fewer windows than it
set out to, so a run that stops early cannot pass.

When the testbench is built with ``+define+BSQ_ENGINE_PHASE``, it samples the
top's ``engine_phase`` signal (type ``engine_phase_e``) in every cycle. This
is the one probe inside the block. It serves the latency report and the
count of early and cold loads in ``early_cold``, and no record check. For each
window the latency, from its last packet to its record, is split into the
columns below, which the latency and session-end tests print beside the
model's work counts of the same window.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Column
     - Cycles
   * - wait
     - up to the previous record's TLAST, and idle cycles before the engine
       takes the window
   * - kind, load
     - load phase. The kind is tail when the engine was already loading at
       the window's ready cycle (early load), and cold otherwise
   * - label, grow, fusion
     - label, grow and fusion phases, with the number of grow and fusion
       phases beside the model's growth steps
   * - bfs, reverse, tail
     - the peeler's BFS, reverse pass and record tail, and idle cycles after
       the engine has finished, while the record waits at the sink

Without the define the tests print a line saying that the phases were not
sampled, because the signal is absent from an older top.

Unit testbenches
----------------

Each unit testbench under ``dv/unit`` builds from its own ``tb.f`` in the
default build and ends with ``TEST PASSED`` or ``TEST FAILED``. Most of them
count the special cases they reach and fail when one is never reached.

.. list-table::
   :header-rows: 1
   :widths: 20 26 54

   * - Testbench
     - Units
     - What it checks
   * - ``ingress``
     - ``bsq_ingress`` and its submodules
     - its own packet encoder and ingress model: every count nibble, codes
       across beats, all distances, slot wrap, malformed packets of every
       kind, refused and one-round sessions, closed final layer and raw
       observable at d = 3, 5 and 17, erasure entries against a full list,
       random ready on every output, overload, reset in mid-packet,
       ``session_open`` against the model's session state
   * - ``erasure_ring``
     - ``bsq_erasure_ring``
     - scans of random, whole-row and full flag maps at every odd d from 3
       to 17 in both bases against the stabilizer geometry of the reference
       model, blank and aborted scans, queries in most cycles against the
       flags written (including the even slot's tail while the odd slot is
       written), slot clears, readouts that take no slot, slot wrap
   * - ``window_ctrl``
     - window controller, basis scheduler, window store, erasure ring
     - window shapes and commit lengths from the schedule rules, layer data
       with carry and erased bitmaps, lost reasons 1, 4, 5 and 6, open bottom
       after a lost window, observable validity, grant order (earliest ready
       first, X on a tie), keep round, begin stalls behind a load, reset
       with windows waiting, loading and decoding, abandon of a decoding
       window only when it has an erased qubit
   * - ``regs``
     - register block
     - the event of every counter from three cycles before to three after a
       CLEAR write, the latency registers
   * - ``growth_lone``, ``growth_lone_no_predecode``
     - growth engine, cluster table, vertex plane
     - state after growth of a lone defect of a weight-(d-1)/2 chain at every
       d from 3 to 17, every weight pair, both bases, every row and both
       sides, against the model, with the frontier and fusion list peaks
   * - ``peel_small_list``
     - peeler, cluster table, vertex plane
     - the ``peel`` windows with a 128-entry search list, so that clusters of
       129 to 256 vertices are searched as trees, and windows lost to the
       ring with reason 3
   * - ``model_lone_defect``, ``model_lone_defect_no_predecode``
     - reference model
     - every lone-defect position at every d and weight pair: no window
       lost, both invariants, and the largest cluster, frontier, fusion list
       and search ring
   * - ``uf_table``
     - cluster table
     - every response against a behavioral union-find, directed merges on
       roots sharing one word, long find chains, random windows at full rate,
       capacity and the full response
   * - ``uf_formal_props``
     - cluster table
     - the properties of the formal harness (``formal/``) in simulation on
       random requests
   * - ``growth``
     - growth engine, cluster table, vertex plane
     - state after growth vertex by vertex (label root, g, pending, erasure)
       and root by root against ``bsq_window``, frontier capacity reached
       exactly and exceeded by one, heavy erasure, and no more than three
       growth cycles a frontier visit over 20 windows at d = 17,
       p = 0.5 %
   * - ``growth_load``
     - growth engine, cluster table
     - the windows of ``growth`` with a predecoder stand-in that answers
       every cycle: with ready ports no answer waits longer than the label
       stage's unions and the cycles in which the table takes no request
   * - ``engine``, ``engine_no_predecode``
     - growth engine, cluster table, vertex plane, peeler
     - committed edges modulo two, frame, logical parity, carry and lost
       reason against ``bsq_window`` over d = 3 to 17, p = 0.1 to 2 %, both
       bases, open and closed ends, erasures and directed windows, plus the
       peel cycles at d = 17. A closed d = 17 window with one defect, whose
       cluster outgrows the frontier capacity, must be lost with reason 3
   * - ``plane``
     - vertex plane
     - every neighborhood answer against an array model of the window, with
       writes in each cycle between a read and its answer, every slot kind at
       d = 3 to 17, the sweep, the label table, pair list and list banks, and
       the model's slot geometry against the testbench's own
   * - ``predecoder``
     - vertex plane, predecoder
     - every pair decision against the model's pairs on random windows, pairs
       that an erased edge keeps apart, the plane reads per window, flush and
       backpressure
   * - ``extractor``
     - window store, defect extractor
     - every load item (order, flags, erased slots, end markers) against the
       model's load items, windows loaded early and cold, aborted early loads,
       carry words and erasure queries
   * - ``peel``, ``peel_plane``, ``peel_no_predecode``
     - peeler (on a behavioural plane, or on the plane RTL checked against
       it)
     - every edge in order against the model, chains of two to six, odd
       clusters at a boundary, claimed and unclaimed pairs, overlap of the
       search and the reverse pass
   * - ``frame_acc``
     - frame accumulator
     - every record beat against a record model built from the descriptor
       and the committed edges, with lost-path records before and after
       engine items and random backpressure
   * - ``model``
     - reference model
     - hand-worked windows at d = 3, 5 and 7, among them a pair reached by
       two clusters in the fusion phase of its claim and in a later step,
       pairs across the lighter and the heavier edge when the weights
       differ, the record entry layout (three to a beat, window layers), the
       first invariant and settled clusters on random windows, correction of
       random errors of weight up to (d-1)/2, the d = 9 row case of the
       predecoder, erasure-only errors, nibble coding, commit coverage of a
       session and the closed final layer
   * - ``model_weight_one``
     - reference model
     - the second invariant, that is correction of random errors of weight
       up to (d-1)/2 with and without the predecoder, at every combination
       of space and time weights 2 and 3, at d = 3, 5, 9 and 17
   * - ``model_capacity``
     - reference model
     - the largest pair list, label count, frontier list, fusion list and
       cluster over 3,400 rounds at d = 17, p = 0.5 % and 1 %, decoded with
       unlimited capacities. It fails when a figure exceeds the capacity of
       the default build
   * - ``model_erasure_rate``
     - reference model
     - 20,000 rounds at d = 17, C = B = 17, p = 1 % with 0.1 % of the data
       qubits flagged a round, the erasure rate the default capacities
       cover. It fails when a window exceeds a capacity of the default
       build, and ``+ERASE_PPM`` and ``+SEED`` repeat the run at other rates
       and seeds
   * - ``model_capacity_erasure``
     - reference model
     - as ``model_capacity`` at p = 1 % with 0.5 % of the data qubits
       flagged a round, the erasure rate of the operating envelope, and it
       prints the figures at 0.75 % to 2 % without checking them
   * - ``scoreboard``
     - scoreboard
     - a behavioral stand-in of the block with planted faults, which the
       scoreboard must report (among them a dropped, a changed and a
       repeated edge, and a record cut short with an edge outside the
       model's set), records with their edges shuffled and records cut short
       by the ring guard, which it must accept, a reset that cuts a record,
       and a second
       scoreboard whose model must take the predecoder and erasure options
       and the capacities of a configuration unlike any build

Top-level tests
---------------

Every line of ``dv/tests/tests.list`` names a test body of
``dv/tb/bsq_tests.svh``, its seed and its build. Every test also runs the
scoreboard and all the checks above. The rows column names the rows of the
design review table that the test addresses.

.. list-table::
   :header-rows: 1
   :widths: 16 11 33 28 12

   * - Test
     - Build
     - Drives
     - Own checks
     - Rows
   * - ``smoke``
     - default
     - d = 3, one ten-round session of each basis, p = 1 %
     - at least 12 windows
     - R9
   * - ``registers``
     - default
     - every register and field, illegal values (among them a weight of 0
       or 1 in either WEIGHT field), partial strobes, read-only and unmapped
       addresses
     - reset values, PSLVERR, RW1C, IRQ, CLEAR, counters against the ports
       and the model, STATUS, LAT_MAX, LATE_COUNT, and LAT_LAST against the
       latency of the last record at the ports
     - R2, R7
   * - ``random_d3``, ``random_d5``, ``random_d9``, ``random_d17``,
       ``random_mix``
     - default
     - random sessions with random C, B, weights of 2 or 3, p from 0.1 to 2 %, basis,
       length, erasures, shorter codes, idle beats and 10 to 50 %
       backpressure
     - each session marked inside or outside the operating envelope, no
       ring-guard or queue loss inside it, losses outside it printed, at
       least 90 % of the target window count checked
     - R5, R9, R16
   * - ``seam``
     - default
     - measurement errors across the seam of both bases
     - strict
     - R9
   * - ``final_boundary``
     - default
     - a readout flip next to the left boundary, seen only in the closed
       final layer
     - strict
     - none
   * - ``one_round``
     - default
     - one-round sessions at d = 3, 9 and 17
     - common checks, which include the empty final record
     - R14
   * - ``first_windows``
     - default
     - C = 1, 2, 3, 4, 5, 8, 16, 17 and 32
     - first commit of the other basis is ceil(C/2)
     - R16
   * - ``end_on_boundary``
     - default
     - sessions of 2C + B rounds
     - session-basis final window of C + B + 1 layers
     - R1, S5
   * - ``reset``
     - default
     - reset while a record is at the sink, then an APB access and a session
       start in the first cycle after reset
     - one truncated record, APB waits until the internal reset is
       released, reset values, sequence from 0
     - R11, R12
   * - ``distance_change``
     - default
     - d = 5, 9 and 3 in turn, registers written while windows of the old
       session wait, 120-cycle rounds
     - common checks, which compare the latched values
     - none
   * - ``malformed``
     - default
     - short, long, out-of-sequence and erasure-readout packets inside and
       outside sessions, then 200 good rounds
     - tainted windows lost, malformed fault, no stall and no fault on the
       good rounds
     - R6, R13
   * - ``malformed_start``
     - default
     - a session-start packet too short, then one too long, each opening a
       session, then a good session
     - round 0 tainted and its windows lost, malformed fault, no fault on
       the good session
     - R13
   * - ``refused``
     - default
     - sessions with C + B of 35, then a legal one
     - refused fault after each, clear after the legal session
     - R7
   * - ``cluster_full``
     - default
     - d = 17, chains of four defects on 62 stabilizers of the even rows
       (measurement errors in rounds 1 and 3), which take 248 labels and no
       pair, then the same with one more defect from a data error on a
       boundary qubit
     - no loss at 248, one loss with reason 2 and the cluster fault at 249.
       The model's work must show 248 labels, no pair and a single growth
       step that stays below the frontier and fusion depths, and for the
       second window a loss at load
     - R3, R17
   * - ``pair_full``
     - default
     - d = 17, 256 and then 257 isolated time pairs in window 0 (one
       measurement error on each stabilizer of the even rows in rounds 0,
       3, 6 and 9, as far as needed)
     - no loss at 256, one loss with reason 3 and the frontier fault at 257.
       The model's work must show the pairs, no label, and for the second
       window a loss at load
     - R3
   * - ``lost_open_bottom``
     - default
     - window 0 lost to the cluster table by 288 isolated single defects
       (two measurement errors on each stabilizer of the even rows, two
       rounds apart), then a cluster across its seam
     - next window decoded with an open bottom, observable invalid
     - S2, S3
   * - ``erasure_row``
     - default
     - erasure flags on whole rows and a whole column
     - common checks
     - R5, R8
   * - ``predecode_row``
     - default
     - d = 9, errors on row edges 0-1, 2-3, 3-4 and 4-5 in rows 0, 4 and 8
     - strict
     - S1
   * - ``invariant``
     - default
     - 40 sessions, random errors of weight up to (d-1)/2 in one window span
     - strict, with the edge list on
     - R9, S1
   * - ``latency_short``, ``latency``
     - default
     - d = 17, C = B = 17, p = 0.5 %, 10 % backpressure, 2,000 and 20,000
       rounds in sessions of 85 to 101 rounds, so that every residue of the
       session length mod C occurs
     - every window within 1,200 cycles, none late, and the session-end
       bounds on every session. Prints each window's latency beside the
       model's work, and its cycles by phase
     - R1, R2, R10, D1, A8
   * - ``throughput_short``, ``throughput``
     - default
     - d = 17, C = B = 17, p = 1 %, no backpressure, 2,000 and 20,000 rounds
     - no stall on ``s_axis``, every session inside the operating envelope,
       no loss with reason 5 or 6, LOST against the lost records and STALLS
       zero. Prints the losses by reason, the late records, BUSY over
       CYCLES beside the model's work counts of all windows and the cycles
       of each engine phase, and fails when BUSY is below the phase-probe
       cycles of labels, growth and peel, which BUSY must count
     - R2, S4
   * - ``accuracy_short``, ``accuracy``
     - default
     - p = 1 %, 20-round sessions at d = 5 and d = 9, 2,000 and 20,000
       rounds of each
     - failures at d = 9 (invalid observables included) at most half those
       at d = 5, and d = 5 must show a failure
     - none
   * - ``build_no_predecode``
     - no_predecode
     - random traffic at d = 5, 9 and 17
     - common checks with 496 clusters and 1,024 frontier entries
     - R3
   * - ``build_no_erasure``
     - no_erasure
     - random traffic at d = 3 and 9 without erasures
     - common checks
     - none
   * - ``build_no_stats``
     - no_stats
     - random traffic at d = 3 and 9
     - counter addresses answer with PSLVERR
     - none
   * - ``random_envelope``
     - default
     - random sessions drawn only inside the operating envelope, every odd
       d from 3 to 17, d <= B <= C, p up to 1 %, weights up to 2
     - no ring-guard or queue loss
     - R2
   * - ``erasure_ring_row``
     - default
     - d = 9, a whole row flagged in every round of a window and in one
       later round; d = 17, a whole row, a whole column and four rounds of
       the last row
     - no lost window of any reason, no fault
     - R5, R8
   * - ``erasure_flag_all``
     - default
     - d = 17, C = B = 17, p = 1 %, every data error flagged, 1,000 rounds.
       The flags (2 % a round) are above the erasure rate of the operating
       envelope, so the sessions are outside it
     - no window lost to erasure capacity (reason 4), at least 90 % of the
       windows decoded, prints the losses by reason, inside and outside the
       envelope, and BUSY over CYCLES
     - R5, S6, A7
   * - ``ring_guard_erasure``
     - default
     - d = 17, p = 1 %, a different qubit flagged in every round, rounds
       every 24 cycles for 70 rounds and then every 600
     - the first window of the other basis, loaded but not retired when
       its first erasure slot is needed again, is lost with reason 5, the
       ring-guard fault is set, both final windows are decoded
     - R2, R5
   * - ``erasure_gain_d5_short``, ``erasure_gain_d9_short``,
       ``erasure_gain_d17_short``, ``erasure_gain_d9``, ``erasure_gain_d17``
     - default
     - the same errors on one seed unflagged and then with every data
       error flagged, p = 1 %, C = B = d, sessions of 4d rounds, 2,000
       rounds of each (500 at d = 17) in the short tests and 20,000 in
       the long ones, rounds every 200 cycles at d = 5, 300 at d = 9 and
       600 at d = 17
     - prints both failure counts. Flagged failures, invalid observables
       included, must be fewer than unflagged ones, and no unflagged
       failure at all fails the test as undecided
     - R8
   * - ``early_load_end``, ``early_load_end_no_predecode``
     - default, no_predecode
     - d = 5 and 17, C = B = d, sessions of (k + 1)C + B rounds (k = 1, 2),
       so the last syndrome round completes a session-basis window that is
       being loaded early
     - session-basis final of C + B + 1 layers, non-session final record
       first, every record within 1,200 cycles, the session-end bounds, no
       stall
     - R1, R15, D1
   * - ``early_load_reset``, ``early_load_reset_no_predecode``
     - default, no_predecode
     - d = 17, reset while the session-basis window 0 is loaded early (two
       rounds after the first record, and right after a first record), an
       APB access and a session start in the first cycle after each reset
     - APB waits until the internal reset is released, reset values,
       decoding from a clean state after reset, no lost or late record
     - R12, R15
   * - ``early_load_distance``, ``early_load_distance_no_predecode``
     - default, no_predecode
     - d = 17, 5 and 9 in turn, each session ending on the ready round of a
       session-basis window, the next session's registers written three
       rounds before the end
     - no lost or late record, no stall
     - R15
   * - ``early_load_start``, ``early_load_start_no_predecode``
     - default, no_predecode
     - six 40-round sessions at d = 17, C = B = 17, p = 1 %
     - the first record of each session is window 0 of the other basis,
       LAT_LAST equals its latency at the ports, every record within
       1,200 cycles
     - R15
   * - ``registers_no_predecode``, ``registers_no_erasure``,
       ``registers_no_stats``
     - named build
     - the ``registers`` test body
     - as ``registers``, with the counters unmapped without statistics
     - R7
   * - ``accuracy_short_no_predecode``, ``accuracy_no_predecode``
     - no_predecode
     - the ``accuracy_short`` and ``accuracy`` bodies
     - as ``accuracy``
     - R3
   * - ``no_predecode_d17``
     - no_predecode
     - d = 17, C = B = 17, p = 1 %, 1,000 rounds
     - no window lost to the cluster table or the frontier, no ring-guard
       or queue loss
     - R3
   * - ``session_end_d17``
     - default
     - d = 17, C = B = 17, p = 0.5 %, 10 % backpressure, sessions of 34 to
       50 rounds of each basis, so every residue of the length mod C ends a
       session, then 51 and 68 rounds
     - session-basis final of C + B + 1 layers on a multiple of C, the
       non-session final within 1,200 cycles of the last syndrome round, the
       session-basis final within 1,200 cycles of the readout and 1,800 of
       the last syndrome round, every record within 1,200 cycles, no stall.
       Prints the cycles by phase
     - R1, D1, A8
   * - ``round_zero_meas``
     - default
     - d = 5 and 17, C = B = d, no noise but one measurement error of the
       non-session basis in round 0, both session bases
     - strict. The first window of the non-session basis lists exactly one
       edge, the time boundary below layer 1 at that stabilizer
     - D2
   * - ``ring_guard_decode``
     - default
     - d = 17, C = B = 17, p = 0.5 %, an erasure flag in every round, rounds
       51 to 59 every 20 cycles, a measurement error on the seam after layer
       33
     - the window of layers 17 to 50, in the engine when round 59 begins, is
       lost with reason 5, every other window decoded, the next session-basis
       window without carry, FAULT, LOST, WINDOWS, LATE_COUNT, LAT_MAX and
       STALLS
     - R2, R5
   * - ``early_cold``
     - default
     - p = 1 %, sessions at d = 5, 9 and 17 (C = B = d, 14, 22 and 36
       rounds, some with 0.2 % erasures), run twice on one noise seed, first
       with rounds 3,000 cycles apart and then with back-to-back rounds
     - the records of the two runs have equal headers, status beats (late
       bit aside), edge sets and frames, and both match the model. With the
       phase probe, at least one early load in the spaced run and one cold
       load in the burst run
     - A4
   * - ``erasure_rate_d17``, ``erasure_rate_d17_envelope``
     - default
     - d = 17, C = B = 17, p = 1 %, random erasure flags on 0.1 % of the
       data qubits a round (the rate the capacities cover, ``+ERASE_PPM``)
       and on 0.5 % (the erasure limit of the operating envelope), 1,000
       rounds
     - every session inside the envelope, no window lost for any reason, no
       capacity or ring-guard fault
     - A7
   * - ``erasure_above_d17``
     - default
     - d = 17, C = B = 17, p = 1 %, random erasure flags on 1 % of the data
       qubits a round, 1,000 rounds, outside the envelope
     - at least one window lost to the cluster table or the frontier list,
       each loss a window-lost record, the FAULT bits of exactly the reasons
       seen, LOST against the lost records, every decoded window checked
       against the model and the true error. Prints the losses by reason
     - A7
   * - ``ring_guard_growth``, ``ring_guard_peel``
     - default
     - d = 17, C = B = 17, p = 1 %, a flagged qubit in every round, rounds
       51 to 58 every 20 cycles, then round 59, which reuses the erasure
       slot of the window of layers 17 to 50. It begins when the phase probe
       shows that window in growth, or, for the peel, after the sink has
       taken the window's header and three edge beats and holds the rest
     - that window lost with reason 5, cut short after the beats already
       taken in the peel case, every other window decoded and checked
       against the model, FAULT and LOST
     - R2, R5
   * - ``busy_early``
     - default
     - d = 17, C = B = 17, p = 1 %, one round every 600 cycles, 1,000
       rounds, so most windows are loaded early
     - BUSY at least the phase-probe cycles of labels, growth and peel, and
       at most CYCLES less the probe's load cycles in which no window was
       ready (last packet taken, record not yet), with 16 cycles a window of
       slack for the hand-overs. Prints BUSY beside the model's work counts
     - none
   * - ``back_to_back``, ``back_to_back_no_predecode``
     - default, no_predecode
     - back-to-back sessions at one packet every 600 cycles, long sessions
       of d = 13 to 17 with one- and two-round sessions between them, both
       bases, p = 1 %, a sink that takes every other beat, 2,000 rounds
     - no cycle with ``s_axis_tready`` low while a beat waits, STALLS zero
       at the end, no window lost inside the envelope, every record against
       the model
     - none
   * - ``clear_events``
     - default
     - a CTRL write with CLEAR whose access phase completes from three cycles
       before to three after the acceptance of a record's status beat (a
       decoded and a lost record, LAT_BOUND 1 so both are late) and the
       first and last stall cycles of six uncompressed d = 17 packets sent
       back to back
     - WINDOWS, LOST, LATE_COUNT and STALLS afterwards: the event of the
       CLEAR cycle is lost and later events count
     - none
   * - ``lone_defect_d13``, ``lone_defect_d17`` and their no_predecode lines
     - default, no_predecode
     - one chain of (d-1)/2 data errors on one row from the right boundary
       in round 6 (d = 13) or the middle round (d = 17), C = B = d, weights
       of 2
     - the first window decoded, its edges correct the chain (logical
       parity 0), a valid corrected observable of 0
     - V2, V3
   * - ``lone_sweep_d13``, ``lone_sweep_d17`` and their no_predecode lines
     - default, no_predecode
     - a lone defect of a weight-(d-1)/2 chain swept over the rows, sides
       and commit layers of a window, space and time weights of 2 and 3
     - no window lost, residual syndrome zero and logical parity zero for
       every window, every record against the model
     - V2, V3
   * - ``erased_load``
     - default
     - d = 17, C = B = 17, 94, 95, 96, 150 and 192 isolated erased inner
       qubits in rounds 0 to 2, then one over the frontier list and one over
       the label table
     - the block decodes every window below a capacity and loses the two
       above it with the model's reason, the model's labels and frontier
       count match the plan
     - none
   * - ``latency_short_no_predecode``, ``latency_no_predecode``,
       ``session_end_d17_no_predecode``
     - no_predecode
     - the ``latency_short``, ``latency`` and ``session_end_d17`` bodies
     - as ``latency_short`` and ``session_end_d17``
     - none
   * - ``session_end_d17_seed1``
     - default
     - the ``session_end_d17`` body with seed 1
     - as ``session_end_d17``
     - none
   * - ``ingress_tready_retire``
     - default
     - d = 17, C = B = 17, erasure rounds whose seven leading words are
       empty and whose other eight use count 0, each placed at one offset
       from -40 to 0 cycles between its first beat and the TLAST of the
       record of a regular window, while that window's carry words go to
       the store. The sink holds each record at its header and releases it
       so that its TLAST falls where the test wants. The other rounds carry
       two data errors a basis in a pattern that repeats every C rounds, so
       every regular window of a basis takes the same time from its
       release, which the first trial of each basis measures. Rounds start
       at least 600 cycles apart
     - no cycle with ``s_axis_tready`` low, every offset reached, STALLS
       equal to the stalled cycles of the stream. Prints the rounds and
       stalled cycles of each offset
     - none
   * - ``erasure_overflow``
     - default
     - d = 17, p = 0.1 %, random flags on 4 % of the data qubits for two
       window spans, then flags on every other qubit of both side columns in
       rounds 34 to 50, which in the X graph gives each flagged vertex its own
       label
     - windows lost with reason 2 or 3 as the model decides and the FAULT
       bits of exactly the reasons seen. Under the side-column flags an X
       window lost to the cluster table with the cluster fault, and both
       final windows decoded
     - A7
   * - ``erasure_gain_d5_high_short``, ``erasure_gain_d9_high_short``,
       ``erasure_gain_d5_high``, ``erasure_gain_d9_high``
     - default
     - as ``erasure_gain`` at d = 5, p = 2.5 % and d = 9, p = 3 %, rounds
       every 400 and 600 cycles, 3,000 rounds of each run in the short tests
       and 20,000 in the long ones
     - at least 20 unflagged failures, invalid observables included, or the
       test fails as undecided. Flagged failures must be fewer
     - A5, A7, R8
   * - ``lost_observable``
     - default
     - d = 17, C = B = 17, p = 0.2 %, the burst of ``lost_open_bottom`` in
       a middle span of the session basis (once with each session basis), in
       the span of the session-basis final, and in the other basis only
     - the burst loses a window of its basis, the session-basis final record
       has the observable-valid bit clear after a session-basis loss and set
       after a loss of the other basis only, and the final window itself is
       lost under the last burst
     - A11
   * - ``pair_claims``
     - default
     - d = 17, both bases, a predecoded pair (one measurement error, or one
       data error) with a single defect two edges from one vertex and two or
       three edges from the other, each defect the end of a chain to its
       nearest side boundary. Of the placements that fit, the test runs
       those in which the model's second cluster reaches the other pair
       vertex in the fusion phase of the claim (two edges) or in a later
       step (three edges), four of each kind, 16 sessions
     - strict. The model's work of the real window must show one claim and
       the same split, and every kind must have its four cases
     - A2
   * - ``erased_middle``
     - default
     - d = 5 and 7, both bases, a weight-3 error whose middle edge is erased:
       three data errors of one round along a path, or a measurement error,
       an erased data error and a measurement error across two rounds, ends
       at least two edges from the side boundaries, 24 sessions
     - strict
     - A5
   * - ``overload_no_stall``
     - default
     - d = 17, C = B = 4, weights of 3, p = 2 % without erasures, one
       round every 600 cycles, 1,000 rounds in sessions of 100. Decode falls behind the
       rounds, so the window queues fill
     - no stall on ``s_axis`` and STALLS zero, at least one window lost to
       the ring guard or the queue, LOST against the lost records at the
       ports, the ring-guard fault set exactly when reason 5 or 6 is seen. Prints
       the losses by reason
     - R2
   * - ``overload_no_stall_p3``
     - default
     - as ``overload_no_stall`` with weights of 2 and p = 3 %, so the queues
       lose many windows in a row
     - the same checks (known failure: round events wait behind lost
       windows and TREADY falls)
     - R2
   * - ``ingress_tready_erasure``
     - default
     - erasure rounds at d = 17 with k leading empty words and count 0 on
       every later word (k = 0 to 14, then 5 to 7 again), then sessions at
       d = 5 to 17 with p = 0.5 %, 0.3 % of the data qubits flagged and a
       word layout drawn per round (largest counts, random counts, count 0
       after the leading empty words, count 0 throughout)
     - no stall on ``s_axis``, STALLS equal to the stalled cycles of the
       stream. Prints the rounds that saw TREADY low and the longest wait,
       by k and by layout
     - none
   * - ``pair_count_lost``
     - default
     - the bursts of ``pair_full``, 256 isolated time pairs in window 0 and
       then 257 in a session of the other basis, with CLEAR before each
     - PAIRS after each session equal to the pairs the model counts in that
       session's windows, one loss with reason 3 and the frontier fault
     - R3
   * - ``high_rate_d17``, ``high_rate_d17_frontier``
     - default
     - d = 17, C = B = 17, p = 1.5 % without erasures, one round every 600
       cycles, 1,000 rounds in sessions of 100, on two seeds
     - common checks, losses of every reason but 1 and 4 allowed and printed.
       Prints the model's labels, pairs, largest frontier and fusion lists
       and largest cluster of every window beside its outcome at the ports
     - none
   * - ``latency_session``, ``latency_session_no_predecode``
     - default, no_predecode
     - one session of 1,000 rounds at d = 17, C = B = 17, weights of 2,
       p = 0.5 %, one round every 600 cycles, the readout 600 to 1,200
       cycles after the last round (826 at the listed seed), a sink that is
       not ready in 10 % of the cycles
     - every record within 1,200 cycles of its last packet, no stall.
       Prints the cycles of each window by engine phase
     - R10
   * - ``pair_windows``, ``pair_windows_no_predecode``
     - default, no_predecode
     - 18 sessions of 2d + 4 rounds with C = B = d (12 at d = 17 with space
       and time weights of 2/2, 3/2, 2/3 and 3/3, six at d = 9 with 2/2 and
       3/2), no noise, errors placed in both bases so that each group of
       defects is at least two edges from every other: windows full of
       adjacent time pairs or of space pairs in all four space slots, time
       pairs from layer K-1 to K at every seam and pairs in the layers around
       it, pairs on the side columns and in the first and last rows, and a
       mixed kind with pairs joined by an erased edge, erased edges without a
       defect, pairs whose vertex has another edge or its boundary edge
       erased, two defects two edges apart in space, in time and in both,
       single defects on a side boundary, and lone defects three edges from
       the sides with pairs two and three edges from them. One round every
       1,200 cycles, a sink that is not ready in 20 % of the cycles
     - every record against the model, no window lost. Each layout is thinned
       until the model decodes every window of its basis within the
       capacities of the build, because pairs that are not predecoded take
       labels and absorb neighbours
     - R9
   * - ``pair_growth``, ``pair_growth_no_predecode``
     - default, no_predecode
     - 16 sessions at d = 17 and 9 with the four weight pairs: a lone defect
       five edges (three at d = 9) from the side boundaries in the middle
       layer of window 0's commit region, and adjacent time and space pairs,
       time pairs two layers apart and single defects on the side boundaries
       kept at least eight (six) edges from it. Every other session adds a
       time pair three edges from the lone defect. One round every 1,200
       cycles, a sink that is not ready in 10 % of the cycles
     - the testbench decodes window 0 with the model before it sends the
       session and draws the layout again (thinner every other time) until
       the window grows in at least three steps, holds every placed defect,
       fits the capacities in every window, and has at least 24 (12 at
       d = 9) waiting groups. With the near pair, its vertices must end in
       the lone defect's cluster with higher growth counts than the same
       layout gives without the lone defect. The scoreboard's model must
       give window 0 the same number of steps, and every record must match
       the model
     - R9
   * - ``pair_reset``, ``pair_reset_no_predecode``
     - default, no_predecode
     - d = 17, C = B = 17, weights of 2, 60-round sessions with the
       ``pair_growth`` layout and its near pair in the session basis and the
       mixed ``pair_windows`` layout in the other, one round every 1,500
       cycles. Reset once the phase probe shows growth after session-basis
       window 0 is ready, then in the search of the next session, then a
       third session to its end
     - both resets placed in the phase, every record against the model, no
       window of the last session lost
     - R11
   * - ``pair_ring_guard_growth``, ``pair_ring_guard_peel`` and their
       no_predecode lines
     - default, no_predecode
     - d = 17, C = B = 17, an 80-round session with a lone defect in layer 25
       and pairs kept eight edges from it, an erased qubit in every round,
       one round every 1,500 cycles. Rounds 51 to 58 come 20 cycles apart and
       round 59 begins once the phase probe shows growth, or the search, of
       the second session-basis window (layers 17 to 50)
     - that window lost with reason 5 (a record cut short carries only edges
       of the model's set), every other window decoded and matching the model
     - R2
   * - ``latency_session_draws_short``, ``latency_session_draws`` and their
       no_predecode lines
     - default, no_predecode
     - the ``latency_session`` conditions over several sessions of 1,000
       rounds, each with its own noise draw and readout gap and with the
       basis alternating, drained without a reset between them. Two draws
       in ``make test``, 14 on another seed in ``make test LONG=1``
       (``+DRAWS=n``)
     - as ``latency_session``. Prints, for each draw, the readout gap, the
       late records and both finals, and then the cycles of each window by
       engine phase
     - R10
   * - ``session_end_sweep``, ``session_end_sweep_no_predecode``
     - default, no_predecode
     - d = 17, C = B = 17, p = 0.5 %, sessions of 17 to 50 rounds in the Z
       basis and then in the X basis, each drained before the next, the
       readout exactly 600 cycles after the last round, and a sink that is
       not ready in every tenth cycle and in no other
     - as ``session_end_d17``
     - R1, D1
   * - ``session_end_basis_early``, ``session_end_basis_early_no_predecode``
     - default, no_predecode
     - the ``session_end_sweep`` conditions on the sessions whose session
       basis holds its early load at the last syndrome round (28 to 34 and
       45 to 51 rounds, see below), four noise draws of each length in the
       Z basis and then in the X basis, after one Z session of 49 rounds on
       a fixed noise draw. CLEAR is written before each session
     - the session-end bounds of ``session_end_d17``, every record within
       1,200 cycles, no stall, and after each session LATE_COUNT and LAT_MAX
       equal to its late records and worst latency at the ports and the late
       fault set exactly when one was late. Prints the layers and load cycles
       of both finals of each session
     - R1, R15, D1
   * - ``final_kept_layers``, ``final_kept_layers_no_predecode``
     - default, no_predecode
     - the ``session_end_sweep`` conditions with sessions of 1 to 27 and 44
       to 62 rounds in each basis (see below)
     - every window decoded and matching the model, the session-end bounds
       of ``session_end_d17``, no stall. Prints the load cycles of both
       finals
     - R1, R14, R15, D1
   * - ``final_kept_erased`` and ``final_kept_malformed``, and their
       no_predecode lines
     - default, no_predecode
     - as ``final_kept_layers`` with 1, 2, 14, 27, 44, 48, 51, 55 and 61
       rounds in each basis. Two erased data qubits in each of the last
       three rounds, or a last round that is too short
     - every window matching the model. With the short round, the windows
       holding it and the session-basis final lost with reason 1, every
       other window decoded, and the malformed fault after each session.
       Latencies are printed and not held to the bound
     - R6, R13, R15
   * - ``final_kept_next``, ``final_kept_next_no_predecode``
     - default, no_predecode
     - the lengths of ``final_kept_erased`` without erasures, each session
       started about five cycles after the readout of the one before. The
       registers of the next session are written in the last round period
     - every window decoded and matching the model, the session-end bounds
     - R15
   * - ``final_kept_reset``, ``final_kept_reset_no_predecode``
     - default, no_predecode
     - four sessions of 61, 51, 55 and 27 rounds, reset once the phase probe
       shows growth or the search of the other final (before the readout) or
       of the session-basis final (after it). A read of DISTANCE and a
       40-round session start wait when ``rst_n`` rises
     - the read waits for the internal reset and returns 17, BASIS,
       COMMIT, BUFFER, WEIGHT and FAULT read their reset values, and every
       window of the session after each reset is decoded and matches the
       model. Its latencies are printed only
     - R11, R12, R15

The ``final_kept`` tests end sessions around the early load. At d = 17 and
C = B = 17, window 0 of the other basis (layers 1 to 26) is loaded early
from round 1, so sessions of 2 to 27 rounds end with 1 to 26 of its layers
stored, and a session of one round gives that basis an empty final. The
sessions of 44 to 62 rounds cover one commit period later on. There the
other basis' final holds 18 to 34 layers and is the early load with 44 and
52 to 61 rounds (44 and 61 fold a whole regular window into it). With 45 to
51 rounds the early load is the session-basis window of layers 17 to 50,
and 51 rounds fold it into a session-basis final of C + B + 1 layers.
Whether a final was kept from its early load or loaded again cannot change
its record, which the scoreboard compares with the model, and the ports do
not show it. The load column of the phase table does, because a kept final
has only its last layers left to load.

``session_end_basis_early`` takes the session ends where the early load at
the last syndrome round belongs to the session basis. After the last regular
windows of a session, the engine loads ahead the next window of the basis
whose countdown is smaller, and at C = B = 17 that is the session basis in
sessions of 28 to 34 rounds, of 45 to 51 rounds and so on, 7 lengths in
every 17. The test works the lengths out from the window schedule and that
rule. With 28 or 45 rounds the load is only in place when the other basis'
window that became ready one round earlier has left before the last round.
The last syndrome round drops the load, because the session-basis final
comes only with the readout, and the other final is loaded cold. The
session-basis final then starts cold once the other final has left. For
example, in a Z session of 49 rounds the Z window of layers 17 to 50 is
loaded early, round 48 makes the X final of layers 27 to 48 ready and drops
that load, and the Z final of layers 17 to 49 waits after the readout for
the X final before it loads all 33 layers. The first session of the test is
this case on a noise draw whose X window of layers 10 to 43 and X final
each grow in six steps, so the X final is still in the engine well after
the readout. Every later session takes its noise from the seed, its basis,
its length and its draw. CLEAR is written before each session, so that
LATE_COUNT and LAT_MAX hold that session's records only.

The ring guard on the window in the engine is reached with fast rounds.
``ring_guard_decode`` sends the nine rounds after the ready round of the
second session-basis window 20 cycles apart, so the round that reuses the
erasure slot of its first round begins while it still grows. The test fails
when a record beat is offered between that window's ready round and the
reuse round, or when STATUS shows no window in the engine three rounds
before, because the case would then not be reached. ``ring_guard_growth``
places the reuse round by the phase probe instead and fails when it does
not begin in growth. ``ring_guard_peel`` holds the sink after the window's
header and first edge beats, so the window stays in the engine until the
reuse round has begun. Its record must then be cut short, with type 0 and a
lost status of reason 5, and the scoreboard checks that every edge it
carries belongs to the model's set for that window.

The interface promises TREADY only for rounds that come at least one round
period apart, each at one beat a cycle. Rounds sent closer together may see
TREADY low, so ``ingress_tready_erasure`` and ``overload_no_stall`` send one
round every 600 cycles and fail on any stalled cycle. A round of d = 17 with
erasure words is 15 words. With k leading zero words coded in two nibbles
each and count 0 (17 nibbles) on the rest, it holds 2k + 17(15 - k) nibbles,
for example 180 nibbles or 12 beats at k = 5. ``overload_no_stall`` uses
C = B = 4, because at C = B = 17 the ring guard loses a waiting window long
before a third one waits, and an error rate high enough to fall behind loses
many windows to the frontier list instead.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 16 46 38

   * - Target
     - Figure
     - Measured by
   * - latency
     - every record within 1,200 cycles of its last packet at d = 17,
       C = B = 17, p = 0.5 %
     - ``latency_short``, ``latency_session`` (one session of 1,000
       rounds) and ``latency_session_draws_short`` (two) in ``make test``,
       ``latency`` and ``latency_session_draws`` (14 sessions) in
       ``make test LONG=1``
   * - session end
     - at d = 17, C = B = 17, p = 0.5 %, for every residue of the session
       length mod C, the non-session final within 1,200 cycles of the last
       syndrome round and the session-basis final within 1,200 cycles of the
       readout. The readout comes one round period (600 cycles) after that
       round, so the session-basis final is also held to 1,800 cycles from
       the last syndrome round
     - ``session_end_d17``, ``session_end_sweep``, ``final_kept_layers``,
       ``session_end_basis_early`` and ``latency_short`` in ``make test``,
       ``latency`` in ``make test LONG=1``
   * - throughput
     - one round every 600 cycles at d = 17, C = B = 17, p = 1 %, with no
       stall and no window lost to the ring guard or the queue
     - ``throughput_short`` in ``make test``, ``throughput`` in
       ``make test LONG=1``
   * - accuracy
     - at p = 1 %, logical failures at d = 9 at most half those at d = 5
     - ``accuracy_short`` in ``make test``, ``accuracy`` in
       ``make test LONG=1``
   * - clock
     - 600 MHz on ASAP7 (1.667 ns, ``syn/constraint.sdc``)
     - ``make synth`` before placement (slow corner, data pins), ``make pnr``
       after it
   * - area
     - under 40,000 cells
     - ``make synth`` (ASAP7 cells of the flow's synthesis, per unit against
       its budget)
   * - memory
     - at most 128 kbit of SRAM macros
     - ``make synth`` (macro list of the default build)

``make synth`` and ``make pnr`` need ``FLOW_HOME`` to point at the OpenROAD
flow scripts and run outside CI. The README gives
the measured figures and the targets that are not met.

Cover points
------------

The testbench has no cover properties of its own. The cover points are the
rows of the design review table, each reached by the tests named here. The
unit testbenches also fail when one of their counted cases is never
reached.

* R1: ``window_ctrl`` (finals and grant order), ``end_on_boundary``,
  ``session_end_d17``, ``session_end_sweep``, ``session_end_basis_early``,
  ``final_kept_layers``, ``latency_short``, ``latency``
* R2: ``window_ctrl`` (ring guard), ``latency_short``, ``throughput_short``,
  ``registers``, ``ring_guard_erasure``, ``ring_guard_decode``,
  ``overload_no_stall``, ``pair_ring_guard_growth``, ``pair_ring_guard_peel``
* R3, R17: ``cluster_full``, ``pair_full``, ``pair_count_lost``,
  ``build_no_predecode``, ``no_predecode_d17``
* R4: ``uf_table`` (merges on roots sharing a word), ``uf_formal_props``
* R5: ``erasure_row``, ``erasure_ring_row``, ``erasure_flag_all``,
  ``ring_guard_erasure``, ``ring_guard_decode``, the random tests, full-list
  cases of ``ingress`` and ``window_ctrl``
* R6, R13: ``malformed``, ``malformed_start``, ``final_kept_malformed``,
  ``window_ctrl``
* R7: ``registers``, ``refused``
* R8: ``predecoder``, ``erasure_row``
* R9: every top-level test, with ``invariant`` and ``seam`` as directed
  cases
* R10: ``latency_short``, ``latency``, ``latency_session``,
  ``latency_session_draws_short``, ``latency_session_draws``
* R11, R12: ``reset``, ``pair_reset``, ``final_kept_reset``, ``scoreboard``,
  the APB assertions
* R14: ``one_round``, ``final_kept_layers``
* R15: ``early_load_start``, ``early_load_end``, ``early_load_reset``,
  ``early_load_distance``, ``session_end_basis_early``, the ``final_kept``
  tests. The ports cannot show which window the engine loads early, so a
  wrong choice is caught only when its cost pushes a record past the
  latency bound
* R16: ``first_windows``, ``window_ctrl``
* S1: ``predecode_row``, ``invariant``, the d = 9 row case of ``model``
* S2, S3: ``lost_open_bottom``, ``window_ctrl``
* S4: ``throughput_short``, keep-round checks of ``window_ctrl``
* S5: ``end_on_boundary``
* S6: not fixed and not tested
* D1: ``session_end_d17``, ``session_end_sweep``, ``session_end_basis_early``,
  ``final_kept_layers``, ``latency_short``, ``latency``, ``early_load_end``
* D2: ``round_zero_meas``
* A2: ``pair_claims``. The ports do not show the growth step of a claim.
  The model's count of each window confirms that the placement reaches the
  same step or different steps, but the design's own steps are not observed
* A4: ``early_cold``, with the load kinds counted only when the phase probe
  is built in
* A5: ``erased_middle``, ``erasure_gain_d5_high_short``,
  ``erasure_gain_d9_high_short``
* A7: ``erasure_rate_d17``, ``erasure_overflow``, ``erasure_flag_all``, the
  erasure gain tests
* A8: ``session_end_d17``, ``latency_short``, ``latency``
* A11: ``lost_observable``, ``ring_guard_decode`` (ring-guard loss of a
  session-basis window, observable checked by the common record checks)

Formal
------

The cluster table is proved with SymbiYosys at four labels (8-bit labels,
``cluster_cap`` 4) against a reference union-find and a shadow copy of its
parent and attribute store. The harness, its properties, invariants and
assumptions are described beside it in ``formal/``. The register files are
replaced by a model that returns any value for a word that is read and
written in the same cycle, the bits outside the write mask included, because
the register file's Liberty leaves that read open.

``make formal`` runs the tasks below and fails unless each reports PASS. A
``prove`` task that ends undecided fails the target, and a bounded task is
reported with its depth.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Task
     - Mode
     - Shows
   * - ``prove_structure``
     - unbounded, k-induction (depth 1, Bitwuzla)
     - root chains stay acyclic and inside the written labels, a lane the
       execute stage takes as finished names a root, allocations write
       allocated labels, one operation is accepted a cycle and answers come
       back in order
   * - ``prove_attributes``
     - unbounded, k-induction (depth 1), assuming the invariants of
       ``prove_structure``
     - a finished lane holds its root's current attributes, and the register
       files and writes in flight hold the store's attributes
   * - ``prove_totals``
     - unbounded, k-induction (depth 1), assuming the invariants of the two
       proofs above
     - a union never loses size or parity: the roots and the operations in
       flight always make up every size and parity accepted, so once drained
       the roots alone do, and the active count follows the roots
   * - ``bmc``
     - bounded, 12 steps from reset
     - every property, the answer checks against the reference union-find
       included
   * - ``cover``
     - 14 steps
     - a merge of two roots in stage 3, a go-round, a find answered through a
       hop and a drained table after merges

Each proof assumes only invariants that an earlier task proved without
them, so the three together are unbounded. The answer checks (every find,
merge and allocation answer equal to the reference) are bounded to the 12
steps of ``bmc``, because no invariant yet ties the harness's queue of
expected answers to the pipeline.

``make formal`` passed every task, run side by side on a shared machine
with smtbmc and Bitwuzla: ``prove_structure`` in 44 s of wall time,
``prove_attributes`` in 28 s, ``prove_totals`` in 337 s, ``bmc`` (steps 0
to 11) in 461 s and ``cover`` in 43 s, with its five cover points reached by
step 10. An earlier run with ``bmc`` set to 14 steps was stopped after 38
minutes in step 12, because each step costs about twice the one before, so
the task is set to 12 steps. With Yices the structural
induction was still undecided after 15 minutes, and abc pdr, run for 20
minutes on the properties without the invariants, did not converge, so
Bitwuzla is the engine.

The same harness runs in simulation as ``uf_formal_props``, with every
invariant as a concurrent assertion. The deliberate test bugs of the harness
(``formal/mutants.sh``) are applied to copies of the table. With the register
file model, ``no_parent_collision`` and ``no_attr_collision`` are caught in
simulation by ``a_inv_stage1`` and ``a_inv_stage2_attr``, which the RTL
wrapper's model had hidden, because it kept the other labels of the word.

Coverage
--------

``make coverage`` builds one coverage model of the default build and runs
every line of ``dv/tests/tests.list`` that uses the default build and is not
tagged ``+LONG`` (53 tests), two at a time with ``JOBS=2``. The model is
compiled with Verilator line, toggle and user coverage. The testbench and
the reference model are left out of line and toggle coverage
(``dv/coverage/coverage.vlt``). Each test writes its own data file, also
when it ends with ``$fatal``, and ``verilator_coverage`` merges them. The
report gives the line, branch and toggle figures of every file under
``rtl/`` and in total, and the hit count of every covergroup bin. The target
fails when lines or branches are below 90 % of the RTL, when a test leaves no
data or when the exclusion list has a line without its reason. A line counts
as hit when any coverage block that contains it is hit, and a branch is one
arm of an ``if``, a ``case`` or a ``?:``. The data of a test counts whether
the test passed or not, and the report lists every test that did not pass.

The covergroups are in ``bsq_coverage`` (``dv/coverage/bsq_coverage.sv``),
which is bound into ``bsq_decoder`` and samples its ports and top-level
signals, and a few registers of the window controller and the ingress by
hierarchical reference. Verilator returns 0 from ``get_coverage()``, so the
report reads the bins from the data file.

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Covergroup
     - Sampled at
     - Bins
   * - ``cg_record``
     - the status beat of every record on ``m_axis``
     - kind (window, lost, empty final, cut short by the ring guard), basis
       and their cross, and each loss reason (1, 2, 3, 5 and 6)
   * - ``cg_backpressure``
     - every cycle with TVALID high and TREADY low on ``m_axis``
     - the beat held: header, body or status
   * - ``cg_window``
     - ``record_start`` of every window the engine decodes
     - every distance 3 to 17, both bases and their cross, and an erased
       qubit in the window
   * - ``cg_load``
     - the start of a load, an early load becoming ready, ``load_abort``
     - cold load, early load, early load ready as predicted, aborted load
   * - ``cg_erasure``
     - every round begin
     - a round with and without erasure words
   * - ``cg_reset``
     - the first cycle of every reset after the first
     - the engine phase of the cycle before it, each of the eight
   * - ``cg_corner``
     - as each case occurs
     - a committed edge across the seam (a cluster that straddles it), a
       committed space edge in the closed layer of a session-basis final
       window (an odd cluster that reaches a boundary only through the
       readout), a full answer of the cluster table, a record lost with
       reason 2, a new session with another distance while windows of the
       last one are queued, and an erasure word with a whole row flagged

Measured with ``make coverage`` on commit 5486d12 (53 tests, RTL files
under ``rtl/`` only, after the exclusions below). That commit has the packed
records but not yet the reworked peeler, load path, growth engine and window
controller, and the figures were not taken again on the later RTL:

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Figure
     - Measured
     - Target
   * - RTL lines
     - 2,131 of 2,135 (99.8 %)
     - 90 %
   * - RTL branches
     - 1,465 of 1,490 (98.3 %)
     - 90 %
   * - RTL toggles
     - 68,040 of 71,606 (95.0 %)
     - none
   * - covergroup bins
     - 63 of 70
     - every bin, or a written reason

Of the 53 tests, 39 passed, 8 failed as listed in
``dv/tests/known_failures.list`` and 6 failed on the coverage model:
``registers`` (a WEIGHT write of 1 completes without PSLVERR, which the
testbench expects) and ``random_d3``, ``random_d5``, ``random_d9``,
``random_d17`` and ``random_mix`` (records with fewer edges than the model,
for example 1 edge listed where the model has 3). They failed because the
model and the register test had moved to the revised rules before the RTL,
and they pass on the later RTL. Their data is in the figures.

Every distance from 3 to 17 was decoded in both bases, every record kind and
every loss reason was seen, and so were both load kinds, aborted and
predicted early loads, backpressure on every beat of a record, rounds and
windows with erasures, and five of the six corner cases: 5,508 committed
edges across the seam, 1,036 committed edges in the closed layer of a
session-basis final window, 21 windows lost to a full cluster table, 9 new
sessions with another distance while windows of the last one were queued,
and 52 erasure words with a whole row flagged.

Holes and what would close them:

* ``cg_reset``: a reset was seen only in the idle and load phases. A test
  that asserts reset in each of label, grow, fusion, BFS, reverse and tail,
  waiting for the phase with the phase probe (``BSQ_ENGINE_PHASE``), would
  cover the other six bins.
* ``cg_corner`` table full: the full answer of the cluster table never comes
  at the top, because the label stage stops at ``cluster_cap`` labels and
  loses the window with reason 2 before it asks for one more. The burst that
  fills the table is seen as the 21 windows lost with reason 2, and the full
  answer itself is checked by the ``uf_table`` and ``uf_formal_props`` unit
  tests.
* Growth engine, 4 lines and 12 branches: an early load aborted while the
  label stage holds labels (``StAbort`` and ``StAbortWait``, lines 748 to
  753), a stop in ``StStep`` (line 729), a step without frontier entries
  (line 731), a loss in the fusion phase (lines 704 and 739), a sync
  request that waits for the table in ``StSync`` (line 722), a finished
  window that waits for the peeler in ``StDone`` (line 746) and the load's
  plane write flag (line 807). An ``early_load_*`` case whose early layers
  hold defects when the load is dropped would reach most of them.
* Ingress, 6 branches: a refused session start whose packet is also the
  last one (line 309), the arms of the session state machine in which a
  packet is not the readout or neither the readout nor a start (lines 333,
  352 and 359), and a step that finds the step port busy (lines 445 and
  458). ``malformed`` and ``refused`` cases with these packet kinds in each
  session state, and packets back to back while a step waits, would cover
  them.
* Single branches: the erasure ring's corner value taken from a pending
  corner write (line 475), the fusion stage waiting on a merge ready
  (``bsq_growth_fuse`` line 221), a full growth list buffer (line 175) and an
  evaluation step of its head (line 299), the unpacker consuming one word
  after a last word (line 148), the peeler waiting in ``StEnd`` for the end
  marker to be taken (line 212) and the walk's bypass from the high entry
  (line 242). These are timing cases that the random tests reach only by
  chance, and were not reached here.

``dv/coverage/exclusions.tsv`` gives the reason of every exclusion, and each
row carries the text of the first and the last line of its range as well as
the line numbers. ``make coverage`` stops before it builds its model when a
row no longer reads as written, and it prints where the text now stands, so
an edit that moves the code fails the run instead of excluding other code.
``make coverage-exclusions`` runs that check alone in about a second. To move
a row after an edit, set its line numbers to the ones printed and run the
check again. The exclusions are
property declarations, which are not statements, bodies of functions that
Verilator inlines into continuous logic without counting them (their callers
are covered), a constant table built at elaboration, default arms of state
cases that only an encoding outside the state enum could reach, arms of
assertion code that are taken only on a fault, and arms of build parameters
that the default build never takes (``Interleave``, ``SharedTag`` and the
build without the predecoder).

Netlist test
------------

``make netlist`` runs one top-level test on the netlist of the flow's
synthesis in Icarus Verilog, with every flop and every SRAM word starting
at X. It synthesizes the default build into ``$(B)/netlist/synth`` with the
flow call of ``make synth``, runs the ``netlist`` line of the test list on
the RTL model with ``+TRACE=file`` and replays that trace on the netlist
with ``dv/gate/tb_gate.sv``. The verdict goes to ``$(B)/netlist/result.txt``
as ``PASS`` or as a ``FAIL`` line with its reason, and the target fails
unless it says ``PASS``. A missing tool or file, a failed trace run, a
compile error, a replay of more than 900 s (``NETLIST_TIMEOUT``) and a log
without a verdict all fail.

The ``netlist`` test is short, because Icarus runs the netlist at about 50
cycles a second. It reads the reset values, makes a refused write and a read
of an unmapped address, raises and clears the malformed fault with its
interrupt, and decodes one session at d = 3 and one at d = 5 (p = 3 %,
rounds 150 cycles apart, the sink not ready in 20 % of the cycles). Then it
reads STATUS, WINDOWS, LOST, DEFECTS and PAIRS against the model. That
makes 4,100 cycles with 25 ingress beats, 47 APB accesses and 7 records.

The trace holds the stimulus as the testbench samples it on each rising
edge. That is the reset, every ingress beat with the cycles in which it was
offered and taken, every APB access with its setup and completion cycles,
and the sink's TREADY. With it go the outcome that the test expects of each
APB access and each record as the reference model builds it, so no expected
value comes from the design. The replay drives the same beats, accesses and
TREADY in the same cycles and checks the following.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Rule
   * - records
     - as many as the model expects, each with the model's header, status
       and frame words. The edge entries must be the model's as a set,
       because their order is free. The late bit is computed from the
       model's ready cycle, the bound and the cycle in which this run first
       offers the status beat.
   * - APB
     - PSLVERR as the test expects, the read data equal where the test
       gives a value and free of X otherwise
   * - handshakes
     - every ingress beat taken and every APB access completed in the cycle
       of the RTL run
   * - reset
     - at least one control output unknown before ``rst_n`` first falls,
       which shows that the flops start at X. While ``rst_n`` is low (two
       cycles, as in the RTL run), ``s_axis_tready``, ``m_axis_tvalid``,
       ``pready`` and ``irq`` at 0, as the interface specification requires.
       From the cycle in which ``rst_n`` rises to the end of the run,
       ``s_axis_tready``, ``m_axis_tvalid``, ``m_axis_tlast``, ``pready``,
       ``pslverr`` and ``irq`` at 0 or 1 in every cycle.

Inputs change 1 ns after the falling clock edge and outputs are sampled 1 ns
before the rising edge, so no check races the zero-delay netlist. The ASAP7
RVT cell models are read in place from
``$FLOW_HOME/platforms/asap7/verilog/stdcell``. Their flops are UDPs that
start at X, and the script fails if the cells, the netlist or the macro
models hold an ``initial`` block. Icarus ignores the specify blocks and makes
the delayed clock and data nets of ``$setuphold`` plain copies of the pins,
so no define or option is needed. ``dv/gate/tb_cells.sv`` checks this at
zero delay for the two flop types of the netlist (``DFFHQx4`` and
``DFFASRHQNx1``). They must start at X, reset and set at once without a
clock, take their input on the rising edge only and shift through chains of
flops on one clock without skipping a stage. A flop model that updates its
output before its neighbors have sampled it fails this check. A netlist with
any other sequential cell fails until the check covers that cell too. The
flow's ``dff.v`` is not read, because it would replace the UDP flops with
behavioural ones, and ``empty.v`` is not needed, because the netlist has no
tap or filler cells.

The SRAM macros are modelled in ``dv/gate`` with the pins of their Liberty
and LEF files. Their contents start at X.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Macro
     - Behaviour
   * - ``fakeram_256x64``, ``fakeram_64x20``, ``fakeram7_64x21``
     - the word read appears after the rising edge and holds through idle
       cycles. The output turns X in a write cycle, because the Liberty gives
       no read data there.
   * - ``fakeregfile_64x64``, ``fakeregfile_128x64``
     - masked write, read as above. A read of the word written in the same
       cycle returns X in the written bits and the stored value in the
       others, as the RAM wrapper's simulation model does. The Liberty
       promises nothing for such a read, and the plane relies on the
       unwritten bits (README, Known issues). The log names the first such
       read of each macro.

In both kinds an unknown enable makes the read data unknown and, where it
may write, the addressed word too. A write to an unknown address makes the
whole array unknown.

``make netlist`` took 5 min 24 s with the default RTL model already built,
of which about 4 min were synthesis, 9 s the netlist compile and 73 s the
replay. A rebuild of the RTL model adds about 2.5 min with two jobs.
The test passes on commits 71e35ac and b3cf091, both times run
by ``make pnr``.

Two registers have a reset only for this test. The window store's output
word and the predecoder's probe index are never used before their first
write, so the RTL runs the same with or without it, but in the netlist
their unknown start got past the valids that mask them. The store's word
reached the defect extractor's item valid when the first window loaded, and
the probe index reached the predecoder's entry through the table reads it
selects. With the whole word X on a same-cycle read of a register file, the
test fails at cycle 3,629, where the vertex plane reads a word of banks 0
and 4 in the cycle it writes it.

The test also fails on deliberate test bugs, each applied to a scratch copy
of the netlist and never to the product.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Deliberate test bug
     - Result
   * - the ``OA31x2`` gate that drives ``prdata`` bit 0 replaced by an
       ``AO31x2``
     - APB read mismatch at cycle 79
   * - reset pin of the vertex plane's ``init_done`` flop tied high
     - ``s_axis_tready`` unknown at cycle 5, three cycles after the release
   * - reset pin of the frame accumulator's ``head_q[2]`` flop tied high
     - not caught, because the flop takes a known value at the first clock
       edge in reset
   * - one ``XOR2x2`` of the frame accumulator replaced by an ``XNOR2x2``
     - status mismatch (late bit) in all 7 records
   * - input of the frame accumulator's ``frame_q[34]`` flop tied to 0
     - frame word mismatch in record 6

These runs were made before the two resets above. The first three had the
flops and SRAM words at X and the whole word X on a same-cycle read, and
their faults show before the first window loads. The last two had the
flops without reset and the SRAM words at random values and register files
that keep the unwritten bits, where the unchanged netlist passed.

Running
-------

``make test`` builds one model for every unit testbench and one top-level
model for every build, then runs every unit testbench once and every line
of ``dv/tests/tests.list``. The 20,000-round lines carry ``+LONG`` and
are reported as skipped. ``make test LONG=1`` runs them too, with a time-out
of 7,200 s a test instead of 300 s. The run ends with the count of passed,
failed and skipped checks, and each skip is printed by name.

A test named in ``dv/tests/known_failures.list`` still runs, and it must
fail in exactly the way its entry says. An entry is the result name and the
reason on one line, followed by the indented lines that the failing run
prints. Every line of the log that reports an error, a failed verdict or a
simulator message (it contains ``ERROR``, ``FAIL``, ``WATCHDOG``, ``%Error``,
``%Fatal``, ``%Warning`` or ``Assertion failed``) must match one pinned line
of its own, and every pinned line must be printed. The other pinned lines,
for example the error counts of the top-level testbench and the figures that
the reason quotes, must appear anywhere in the log. The cycle stamp and the
line number of a simulator message are left out of the comparison, and a
pinned line that ends in ``...`` matches any line that starts with its text.
For example, ``pair_count_lost`` is pinned as follows::

    top_pair_count_lost # a window lost with 257 isolated pairs, ...
        TB ERROR PAIRS 256 after 257 pairs, the model counts 257
        pair_count_lost: 257 pairs placed, window 0 lost, PAIRS 256, model 257
        errors: testbench 1, sink 0, APB 0, protocol 0, scoreboard 0
        TEST FAILED
        %Fatal: tb_top.sv: Assertion failed in tb_top.end_test: pair_count_lost failed
        %Error: dv/tb/tb_top.sv: Verilog $stop

When the run matches its entry, it is reported as known with its reason and
counted apart from the passed and failed checks, so it does not fail CI. A
scoreboard or assertion error that is not pinned, a pinned line that is
missing, a crash, a wall-clock time-out, a failed model build and a pass
all count as failures. A pass stays a failure until the entry is removed.
``scripts/known_failures.py pins LOG`` prints the alarm lines of a failing
log as a draft of a new entry, which must then be read against the reason.
The test-list check of ``make test`` also fails when an entry cannot be
read, pins no line or names a test that does not exist. The README gives
the reason of each listed test.

A test passes when its simulation exits with status 0, prints
``TEST PASSED`` and prints no ``TEST FAILED``. A model that fails to build,
a crash, a wall-clock time-out, a missing test list and a line of it that
cannot be read all count as failures. Every unit and top-level test runs with
``+verilator+rand+reset+2``.

One test is run by naming its result file, for example
``make build/test/results/top_smoke.result`` or
``make build/test/results/unit_engine.result``. The log is written next to
it. ``B=`` moves the whole build folder. For a run by hand, the plusargs
``+TEST``, ``+SEED``, ``+WATCHDOG``, ``+WINDOW_LOG`` and ``+PACKET_LOG`` are
described in ``dv/tb/README.md``.

``make lint``, ``make elab`` and ``make mutants`` are the other checks of
CI. Every row of the mutant table ``dv/mutants/mutants.tsv`` is a
deliberate test bug, which ``scripts/mutants.sh`` applies to a copy of the
RTL, never to the product. A row runs when its active column is yes, which
is set once the unit's own test passes. A row waived as equivalent carries
its reason in the table, and a row marked known is a survivor listed in the
README, which still runs and must still survive. A row is killed only when
its test fails in simulation, by a check, an assertion or the cycle
watchdog. A mutant model that does not build or a wall-clock time-out fails
the row instead. The proofs of the
cluster table (``formal/bsq_uf_table.sby``) run with ``make formal`` (that
is, ``formal/run.sh``), which fails unless every task reports PASS. CI does
not run them, nor ``make coverage``.

What is not checked
-------------------

* Verilator simulates two states, so no RTL check looks for X or Z on the
  outputs. Random initial state stands in for it, and only the netlist test
  starts from X.
* The non-session basis is compared with the true error only in strict
  tests, because its open top lets a correct decoder leave a residual
  syndrome near the end of a session.
* Unit testbenches run in the default build with one seed, except those
  named ``*_no_predecode``, which run the build without the predecoder. The
  builds without erasure support or statistics counters are exercised only
  by their ``build_*`` and ``registers_*`` tests.
* The proofs of the cluster table add no result to CI. Their answer checks
  against the reference union-find are bounded to 12 steps, and the proofs
  cover four labels in one register file word.
* Timing before placement and the ASAP7 cell count come from ``make synth``
  and timing after routing from ``make pnr``. Neither is part of CI. Before
  placement the whole block is timed, with the input and output delays,
  driving cell and load of the SDC on its ports, and ``make synth`` prints
  the worst path of every port. ``make pnr`` lays the block out unit by
  unit, so after routing every unit is timed against the same SDC on its
  own ports, and a path between two units is timed after routing only in
  its two halves, each within 70 % of the period. The whole path is timed
  before placement only. The path from the synchronized reset to
  ``pready`` is timed in the layout of the register unit, from its reset
  port to its ``pready`` port.
* At p = 1 % the unflagged errors give few logical failures at d = 9 and
  almost none at d = 17, so the erasure gain tests at those distances can
  end undecided, which fails them. ``erasure_gain_d5_short`` and the two
  tests at higher p, which fail unless the unflagged errors give at least
  20 failures, are the decisive comparisons in ``make test``.
* The operating envelope is checked on the sessions the tests draw. A
  session after one outside the envelope counts as outside until a drain.
* ``overload_no_stall`` checks the ring-guard fault only. No fault bit is
  checked for a window lost with reason 6.
* The cycles by phase are a report and need the phase probe. Their one
  check is that the engine leaves the idle phase in some window.
  Without ``BSQ_ENGINE_PHASE`` the latency split and the load kinds of
  ``early_cold`` are not available, and the tests say so in their logs.
