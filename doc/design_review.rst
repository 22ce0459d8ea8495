Boneset-QEC design review
=========================

The plan was reviewed before design work by reviewers who had not written
it and who had only the requirements and the plan. They worked concrete cases
through it (operations that meet on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second review of the
plan added rows S1 to S6, and the review of the engine revision (two-phase
growth, register-file cluster table, scan-started peel, erasure ring, early
load) added rows D1 to D5. The area revision (field writes by mask, one
neighborhood port on the plane, the predecoder on the plane, unlabeled pairs,
label-order peel starts, no layer frames between units) added rows A1 to
A11. The latency revision (searches of several clusters in flight, records
with packed edges in a free order, two plane writes a cycle, an abort in
every engine phase, a busy count of real work, weights of 2 or 3, and the
area target taken after layout) added rows L1 to L7. The review of the
tree search for large clusters, the session table of the window controller
and the candidate store of the load added rows V1 to V3. The review of the
faster peel of small clusters and of the grow phase that skips the entries of
even clusters added rows W1 to W4. The review of the session-end and
engine changes for the build without the predecoder (an early load kept as
its basis' final, labels without the two-layer trail, faster grow, fusion and
search phases, and the next window started under the clear sweep) added rows
P1 to P11 before the work and rows Q1 to Q4 on the design as built. The
review of growth at load in the build without the predecoder added rows G1
to G12 before the work and rows H1 to H10 on the design as built. The
layout and netlist checks of the release added rows N1 to N5. Every row below gives the failing case, its
severity, the change made, and the test or run that covers it. Test names are
those of ``dv/tests/tests.list`` and the unit testbenches under ``dv/unit``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 9 30 21

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Both final windows of a session became ready on the readout. The
       second one decoded finished 1,800 to 2,300 cycles after its last
       round, and the non-session final could not meet 1,200 cycles.
     - serious
     - TUSER marks the last syndrome round, so the non-session final is
       ready one round before the readout. The scheduler takes the earliest
       deadline first.
     - ``unit_window_ctrl`` (finals on the last round and the readout, earliest-ready order), ``end_on_boundary``. The bound itself is measured by ``latency_short`` and ``latency``, which fail (known issue).
   * - R2
     - A 1,200-cycle abort lost 8 to 10% of windows at d = 17 and p = 1%,
       so the throughput run passed only by dropping windows.
     - serious
     - The latency bound is measured and counted, never enforced. Only the
       ring guard abandons a window, and only one that has not been loaded.
     - ``unit_window_ctrl`` (ring guard). ``throughput_short`` and ``throughput`` print the lost, late and busy figures and fail on a ring-guard loss (known issue).
   * - R3
     - Without the predecoder, about 268 defects a window at d = 17 and
       p = 1% met 248 labels, and most windows overflowed.
     - serious
     - Label width, cluster capacity and frontier depth come from the build
       configuration (9-bit labels, 496 clusters and 1,024 entries without
       the predecoder).
     - ``build_no_predecode`` runs random traffic on that build, and ``no_predecode_d17`` requires no window lost to the cluster table or frontier at d = 17 and p = 1% (see the known issues for its status).
   * - R4
     - Two 1R1W banks holding whole cluster entries could not serve the two
       root reads and two writes of a merge when both roots shared a bank.
     - serious
     - Parents and root attributes sit in separate banks, each in two
       lockstep copies.
     - ``unit_uf_table`` (back-to-back merges on roots of one word, one merge a cycle asserted).
   * - R5
     - A whole-row erasure needed 17 list entries per round per basis, and
       the list could not be searched without a loop.
     - serious
     - Only data-qubit erasures are taken, one bitmap serving both graphs.
       Each round's bitmap is written into an erasure ring of register files
       deeper than the event ring and read by direct index (round slot, data
       row), so there is no search and no capacity short of the ring.
     - ``erasure_row``, ``erasure_ring_row``, ``erasure_flag_all``, ``unit_window_ctrl`` (rows read back by slot and row).
   * - R6
     - After a malformed packet two windows could never load, their rounds
       were never freed and TREADY stayed low for good.
     - serious
     - Rounds are freed when their window is loaded or lost, so the ring
       always moves on.
     - ``malformed`` (malformed packets, then 200 good rounds with no stall).
   * - R7
     - C = B = 20 was accepted, and the first window needed 40 rounds in a
       39-round ring. An even or out-of-range d broke the geometry.
     - serious
     - Illegal d, C, B and weights get PSLVERR. A session whose C + B is over
       34 is refused.
     - ``registers`` (illegal values), ``refused``.
   * - R8
     - At d = 3, two erased data qubits with errors made an isolated-looking
       pair, which the predecoder removed, and the window failed.
     - serious
     - A pair whose vertex touches an erased edge is never marked.
     - ``unit_predecoder`` (pairs that an erased edge keeps apart, against the model), ``erasure_row``.
   * - R9
     - A record with only a summed frame hid predecoded measurement errors
       and double flips, so the first invariant could not be checked at the
       port.
     - serious
     - Records carry the committed edge list, time edges included.
     - Every top-level test. The scoreboard and the testbench check the first invariant on every record.
   * - R10
     - The latency budget fitted the typical window, while about one window
       in ten carries 15% more faults than the mean.
     - serious
     - The budget is for the worst window. The model reports each window's
       work beside the RTL's cycles.
     - ``latency_short`` and ``latency`` print each window's latency beside the model's work for it, and the worst window.
   * - R11
     - A reset in mid-record left the sink without TLAST, and it merged the
       partial record with the next.
     - minor
     - Records carry their length and a sequence number that restarts at
       zero after reset.
     - ``reset`` (a record cut short at the sink).
   * - R12
     - APB was said to be served in the first cycle after reset while the
       synchronized reset was still held.
     - minor
     - PREADY stays low until the synchronized reset is released.
     - ``reset`` (an access on each port in the first cycle after reset).
   * - R13
     - A dropped round left the running raw values wrong, and the closed
       final layer was decoded as if it were good.
     - minor
     - A malformed packet taints its session, and the session-basis final
       window is lost.
     - ``malformed``, ``malformed_start``.
   * - R14
     - A one-round session left the non-session basis with no layers and no
       defined record.
     - minor
     - A basis with no layers left sends an empty final record.
     - ``one_round``.
   * - R15
     - Early load could pick the session-basis window at session start
       although the non-session window is ready first.
     - minor
     - Early load takes the window that will be ready first, and drops it
       when the other basis becomes ready first.
     - ``early_load_start`` (record order and first latencies of each session), ``unit_window_ctrl`` (early-load basis choice).
   * - R16
     - The non-session basis has no layer 0, so its first commit was off by
       one.
     - minor
     - It starts at layer 1, and its first window commits ceil(C/2) layers.
     - ``first_windows``.
   * - R17
     - A 256-entry cluster table has only 248 labels once codes are
       reserved.
     - minor
     - The capacity is given as 248 in the specification.
     - ``cluster_full`` (248 clusters decode, 249 lose the window).
   * - S1
     - At d = 9, errors on edges 0-1, 2-3, 3-4 and 4-5 of one row gave
       defects at 1, 2 and 5. Removing the isolated pair 1-2 left 5 to match
       to the right boundary, a logical failure from an error of weight
       (d-1)/2.
     - serious
     - Isolated pairs are no longer removed. They are loaded as one even
       cluster with a complete joining edge, which later growth can join.
     - ``predecode_row``, ``unit_model`` (the d = 9 row case).
   * - S2
     - After a lost window the next window lacked the carry, met an
       unpartnered event from a measurement error and matched it to a side
       boundary, a wrong frame marked OK.
     - serious
     - The window after a lost window has a time boundary below its first
       layer.
     - ``lost_open_bottom``.
   * - S3
     - A lost session-basis window left its correction out of the logical
       parity, and the final record gave a wrong observable marked OK.
     - serious
     - The final record's observable-valid bit is cleared when any
       session-basis window of the session was lost.
     - ``lost_open_bottom`` (observable-valid cleared).
   * - S4
     - Commit slots were held until the record left, so the ring guard
       abandoned a decode 3,600 cycles after its window became ready.
     - serious
     - Slots are freed when the window's load completes. A window being
       decoded is never abandoned.
     - ``unit_window_ctrl`` (a window being loaded is waited for, not abandoned). ``throughput`` measures the effect (known issue).
   * - S5
     - A session of 34 rounds at d = 17 made three windows ready within one
       round of each other, and the later ones missed their bounds.
     - serious
     - The session-basis final window holds up to C + B + 1 layers, so a
       session never ends with three windows at once.
     - ``end_on_boundary`` (a session-basis final of C + B + 1 layers). Its latency is measured by ``latency`` (known issue).
   * - S6
     - With every data error flagged as erased at d = 17 and p = 1%, a window
       needs about 98 list entries against 64, so flagging loses windows.
     - serious
     - The erasure list is replaced by the erasure ring (row R5), which has
       no entry limit.
     - ``erasure_flag_all``. Flagging every error now runs into the 248-label
       cluster table instead, a known issue.
   * - D1
     - At d = 17 with C = B = 17, a session of 34 rounds made a regular
       session-basis window and the non-session final ready on the same
       packet, and the session-basis final one round later. The second
       decode finished about 1,675 cycles after its last round and the third
       about 2,290.
     - serious
     - A session-basis window that would complete on the last syndrome round
       is folded into the final window (up to C + B + 1 layers). The
       session-end budget covers every window ready from the last syndrome
       round on.
     - ``end_on_boundary`` (a folded session-basis final), ``session_end_d17`` (sessions of 2C, 3C and 4C rounds at d = 17). ``latency_short`` and ``latency`` run sessions of every length residue mod C and check both session-end bounds on each.
   * - D2
     - A round-0 measurement error of the non-session basis left one event in
       layer 1 whose tree ended in the time-boundary edge below it. That
       edge's lower layer lies outside the commit region, so the edge was
       dropped and the committed events were not matched.
     - serious
     - A time-boundary edge belongs to the layer of its one real vertex.
     - ``round_zero_meas`` (d = 5 and 17, both session bases, the first invariant and the exact edge), ``first_windows``.
   * - D3
     - A find after a union needs three dependent reads (parent, its parent,
       the root's attributes), which cannot run at one entry a cycle at
       600 MHz.
     - serious
     - A find reads the parent from one copy, then the lost flags (flops)
       and the attribute copy. Longer chains go round again and compress. A
       union uses one parent and one attribute copy per operand.
     - ``unit_uf_table`` (chains of three to five hops, back-to-back merges of roots at one merge a cycle, asserted), ``make synth UNIT=bsq_uf_table`` slack.
   * - D4
     - Consecutive frontier entries share a plane word. The second read it
       before the first wrote it, and with no write mask the first's growth
       count was lost.
     - serious
     - Each word to be written is held from its read to its write and
       forwarded to younger readers, and fields are grouped by macro column.
     - ``unit_growth`` (runs of entries on one word and on neighbouring words at weights 1 to 3). Its cell cost is over budget (known issue).
   * - D5
     - A typical cluster of a seed and six neighbors waited out the
       read-decide-mark latency at every BFS level, which took the peel from
       350 to about 550 cycles.
     - serious
     - The scan runs ahead and queues the next start, and a cluster's search
       overlaps the previous cluster's reverse pass.
     - ``unit_peel`` prints each window's peel cycles beside the model's cluster and search counts. The worst peel still misses its budget (known issue).
   * - A1
     - Adjacent entries u and v follow each other in the grow phase. v is
       evaluated before u's writes leave, so both absorb a shared untouched
       vertex and the u-v edge completes a step late.
     - serious
     - The plane corrects returned fields with the writes issued between a
       read and its delivery, and the growth engine forwards results that
       are evaluated but not yet written into its evaluate stage, so every
       entry is evaluated as if one at a time.
     - ``unit_plane`` (writes in each cycle between a read and its answer),
       ``unit_growth`` and ``unit_engine`` (runs of adjacent entries, a
       shared untouched neighbor, seeds at distance one, against the model).
   * - A2
     - Two odd clusters reach both vertices of one unclaimed pair in one
       grow phase. The claim overwrote the pair code while the pair's
       vertices had g = 0, so the pair edge never completed.
     - serious
     - An unclaimed pair is loaded with the g that growth gives an isolated
       pair when it joins (half its edge weight, rounded up), so its edge is
       complete from load. A claim changes labels only.
     - ``pair_claims`` (claims in the same step and in different steps,
       confirmed with the model, the first invariant on every record),
       ``unit_growth``, ``unit_engine``.
   * - A3
     - A chain cluster (two measurement errors on one stabilizer). The
       sibling-run parity was written when the next entry was read, but that
       entry was the parent itself, so the chain was peeled wrongly.
     - serious
     - The reverse pass forwards the run's parity by list index to a parent
       that is already read or in flight.
     - ``unit_peel`` and ``unit_engine`` (chains of two to six, time-like
       and space-like, against the model).
   * - A4
     - The predecoder judged layer t while load was still writing layer
       t+2, so a non-isolated pair was made and an early-loaded window could
       differ from a cold one.
     - serious
     - Label assignment, and the predecoder with it, trails the load and
       takes layer t only once layer t+2 has ended, or at the window's end.
     - ``early_cold`` (the same sessions early-loaded and cold give
       identical records, both checked against the model).
   * - A5
     - d = 7, a weight-3 error with its middle edge erased. Only seeds were
       pushed, so the erased vertex never grew and the cluster reached the
       wrong boundary.
     - serious
     - Every labeled vertex, erased ones included, is pushed onto the
       frontier list at load.
     - ``erased_middle`` (d = 5 and 7, space and mixed chains),
       ``unit_growth``.
   * - A6
     - At g = 2 each entry pushes up to six neighbors into a list written
       once a cycle, and the list ran short at d = 17 and p = 1%.
     - serious
     - Several entries a word written by mask, at most two list writes per
       entry. The capacity comes from the model's peak.
     - ``unit_growth`` (six absorbs per entry, a full frontier list),
       ``unit_model_capacity``. The list still runs short with erasures at
       the stated rate (``unit_model_capacity_erasure``, a known failure).
   * - A7
     - d = 17 with 4% of data qubits erased needs more than 248 labels.
     - serious
     - An erased vertex joins the cluster of its erased up-neighbor at load,
       the specification states the erasure rate the labels cover (0.5% of
       the data qubits a round at d = 17 and p = 1%), and an overflow is a
       window-lost record with its fault.
     - ``erasure_rate_d17``, ``erasure_overflow``, ``cluster_full``,
       ``unit_model_capacity_erasure``.
   * - A8
     - A regular window ready one round before the last syndrome round, then
       both finals, so the session-basis final left late.
     - serious
     - The non-session final runs first, and the session-basis final is
       loaded early while the engine waits for the readout. A window that
       becomes ready two rounds before the end is not folded, because the
       last-round bit arrives a round later (known issue).
     - ``session_end_d17`` (every residue of the session length), the
       session-end cases of ``unit_window_ctrl``.
   * - A9
     - The label table, pair list and fusion list did not fit the SRAM left.
     - serious
     - The label table and pair list use the spare words of the plane's odd
       banks.
     - ``make synth`` SRAM total, ``unit_plane`` (label table and pair list).
   * - A10
     - A record length in the header would hold every edge until the peel
       ends.
     - minor
     - The length and edge count are in the status word, and edges stream.
     - every record check of the scoreboard.
   * - A11
     - A session-basis window lost to the cluster table or the ring guard
       left the final record's corrected observable wrong.
     - minor
     - The observable-valid bit of the final record is cleared.
     - ``lost_observable``.
   * - L1
     - Labels 2 and 3 share root 7 through a chain 2, 3, 7 that the last
       fusion phase left uncompressed. The find of label 2 takes two passes
       and that of label 3 one, so label 3 answered first and started the
       search at its own first vertex, which changed the tree and the
       boundary vertex.
     - serious
     - The label walk keeps up to four finds out and retires their answers
       in label order before it decides a start.
     - ``unit_peel`` (a two-pass find ahead of a later label of the same
       cluster, edge set checked against the model).
   * - L2
     - Space weight 2, time weight 3. A predecoded time pair got g = 2 at
       both ends, which completes every space edge around it from one side
       at load, so a cluster that absorbed a space neighbor never claimed
       the pair and two clusters could share a complete edge.
     - serious
     - With unequal weights a pair is made only across an edge of the
       smaller weight.
     - ``unit_predecoder`` (weights 2 and 2, 2 and 3, 3 and 2),
       ``random_d5`` and ``random_d17`` (weights drawn from 2 and 3).
   * - L3
     - The unit budgets summed to 36,200 synthesized cells, which left about
       180 cells under the limit once layout added its share.
     - serious
     - Group budgets of 19,500 cells (engine) and 14,500 (front end and
       record path), 1,000 at the top and a reserve for layout. The first
       layout run measured what layout adds (about 4%).
     - ``make synth`` per unit, ``make pnr`` (cells after global routing).
       Both groups are over their budgets (known issue).
   * - L4
     - With interleaved searches a chain's parent sits about a port latency
       back, and its list read was issued before the sibling-run parity
       was written.
     - minor
     - The parity accumulator is forwarded by index to every list read
       issued within the write latency.
     - ``unit_peel`` (chain clusters of two to six vertices interleaved
       with other searches in one batch).
   * - L5
     - The predecoder read each seed's neighborhood and then its partner's,
       about 230 port reads for 130 candidates, so a cold load took about
       250 cycles.
     - minor
     - Each seed is read once. A later neighbor that can still pair is read
       ahead and its answer kept until its turn, so a pair is decided at its
       later seed.
     - ``unit_predecoder`` (port reads per seed), ``unit_growth_load``
       (cold-load cycles at d = 17, still over 150, known issue).
   * - L6
     - The last-round bit arrives with the last syndrome round, so a regular
       window ready one round earlier has already started and three windows
       run from that round.
     - minor
     - Only a regular window ready on the last syndrome round is folded into
       its final window, and the session-basis final is loaded early while
       the engine waits for the readout.
     - ``session_end_d17`` (every residue of the session length modulo C,
       both limits), ``unit_window_ctrl``.
   * - L7
     - The busy count left out the sweep after each window, and it counted
       the cycles in which an early-loaded window waits for its last round.
     - minor
     - BUSY counts from a window's start, or from its ready round when it was
       loaded early, to the end of the sweep after it.
     - ``unit_window_ctrl`` (busy rule every cycle), ``busy_early``,
       ``throughput_short`` (BUSY beside the model's work counts).
   * - V1
     - A cluster larger than the search list is searched as a tree with a
       ring of the vertices found and not yet expanded. With a 128-entry
       list at d = 13, an unclaimed pair in round 0 sends its edge and the
       header, and a lone defect in round 14 then fills the ring. The frame
       accumulator took a loss only from the first item, so the record went
       out as an ordinary window with the pair's qubit in its frame and no
       fault.
     - serious
     - A done item with reason 3 after edges cuts the record short as an
       abandon does (type 0, lost bit, reason 3, no frame word, no carry),
       the window retires as lost, and every done item with reason 3 raises
       FAULT.frontier.
     - ``unit_frame_acc`` (windows lost by the peel after 1 to 85 edges,
       frontier fault events counted), ``unit_peel_small_list``.
   * - V2
     - The cluster table still flagged a root that grew past the frontier
       capacity, and the growth engine lost the window on that flag, so the
       824-vertex cluster of a lone defect at d = 17 never reached the tree
       search.
     - moderate
     - The flag and the loss on it are removed. Only the search ring can
       lose a window for a large cluster.
     - ``lone_defect_d17``, ``lone_defect_d17_no_predecode``,
       ``lone_sweep_d17``, ``unit_growth_lone``.
   * - V3
     - The specification still lost every window whose cluster passed the
       search list, while the block decodes it, and the ring limit that now
       decides was stated nowhere, so a model could not predict a loss.
     - moderate
     - The decoding algorithm states the search ring in its Capacities table
       in the search order, and the reference model applies it.
     - ``unit_model`` (the d = 13 lone defect with rings of 128, 138, 139
       and 140 entries), ``unit_model_lone_defect`` (largest fill 249 at
       d = 17), ``lone_defect_d13``.
   * - W1
     - Two edges wait in the peel's two-entry side queue (edges of two-vertex
       clusters or boundary edges, held while the output is refused), and a
       cluster larger than the search list is then handed over. The side
       queue cannot drain during the tree's first search, so the answer of
       the tree's boundary vertex is sent back for ever and only the ring
       guard ends the window.
     - serious
     - A cluster larger than the search list is handed over only when the
       side queue is empty, and an assertion checks that a tree's boundary
       edge finds the queue empty.
     - ``unit_peel`` and ``unit_peel_no_predecode`` (a tree after a full
       side queue: six two-vertex clusters joined by erased edges, then the
       824-vertex lone defect at d = 17, with the output refused until the
       hand-over).
   * - W2
     - Without the predecoder the session-basis final waits for the other
       basis' final and then loads cold, so its latency holds most of both
       finals' engine time. With both changes the worst such final leaves
       1,400 cycles after its readout, and capping every grow and search
       phase at its budget of 300 cycles still leaves finals late, so the
       budgets do not cover the session end of that build.
     - serious
     - None in this revision. The miss is in the known issues with its
       figures.
     - ``latency_short_no_predecode``, ``session_end_d17_no_predecode``,
       ``latency_no_predecode`` (all known failures).
   * - W3
     - The grow phase pushes a skipped entry back as soon as the write stage
       leaves a cycle free, so it can land ahead of an older entry that is
       still being evaluated. The next step's list is then in another order
       than the model's, and a vertex whose edges are all complete can be
       pushed back in the block and dropped in the model, so its g rises once
       more in a later step.
     - moderate
     - Taken as the reordering that the decoding algorithm allows (Growth,
       Order within a step), which now states the differences it can show,
       including a window lost at a list capacity in one of the two only.
       Keeping the order would hold each skipped entry until every older
       evaluated entry has pushed.
     - No test compares the order of the lists. The growth unit tests
       compare every window with the model after growth and have shown no
       difference.
   * - W4
     - Both changes went into the default build, which carries the area
       target and already met the latency target, for a small gain there.
     - moderate
     - The peel's root slots and finds ahead depend on the build (two slots
       and 8 finds with the predecoder, four and 16 without). The grow phase
       keeps its skipping in both builds, at 2,834 cells over the grow phase
       that read every entry, and the area miss is in the known issues.
     - ``make synth`` (growth engine and peeler rows).
   * - P1
     - An early window of the other basis is kept as its final, but the last
       syndrome round is malformed, so the final must go out lost with
       reason 1 and would instead be decoded against an all-zero layer.
     - serious
     - Only a final made good and not empty takes over the early load. A
       lost or empty final drops the load as before.
     - ``final_kept_malformed`` and ``final_kept_malformed_no_predecode``,
       ``unit_window_ctrl``.
   * - P2
     - Read literally, the rule would also keep an early window of the
       session basis at the last syndrome round as that basis' final, which
       is ready only at the readout, so the other final would wait behind it.
     - moderate
     - The early window is kept only when the round makes its own basis'
       final, which at the last syndrome round is the other basis. An early
       window of the session basis is dropped there as before.
     - ``session_end_d17``, ``session_end_sweep``, ``final_kept_layers``
       (both builds).
   * - P3
     - In 7 of every 17 session lengths the session basis holds the early
       load at the last syndrome round. The other final then still loads
       cold, and the session-basis final waits behind it.
     - moderate
     - None. It causes most of the late session-basis finals that remain
       (known issues).
     - ``session_end_sweep``, ``final_kept_layers``, ``latency`` and
       ``latency_no_predecode``.
   * - P4
     - A window write under the sweep meets the sweep's write on the bank's
       one write port, so a defect or a stale label is lost.
     - serious
     - Each bank has its own sweep address, and a window write takes the
       bank's port while that bank's sweep waits a cycle.
     - ``unit_plane`` (load, label and aux writes during a sweep), assertion
       ``a_no_write_lost``.
   * - P5
     - Holding a neighborhood read until the sweep has passed its word
       breaks the port's fixed answer time, so an answer would go to the
       wrong client.
     - serious
     - Reads are never held. A load item waits until the sweep has cleared
       its layer, and the predecoder, labels and growth touch only layers
       the load has passed. Assertions check that no read or write reaches
       an unswept word.
     - ``unit_plane``, ``unit_engine``, assertions ``a_read_swept``,
       ``a_write_swept`` and ``a_load_swept`` in every top test.
   * - P6
     - An early load started under a sweep is aborted while that sweep runs.
       If the running sweep simply ends, the first words keep the aborted
       window's bits.
     - serious
     - A sweep start during a sweep starts every bank again at word 0.
     - ``unit_engine`` (restarted sweeps are counted and required).
   * - P7
     - The abort path relied on the sweep's length for the cluster table's
       requests in flight. A window started under the sweep could meet them.
     - moderate
     - After an abort the growth engine sends a sync find and goes idle
       only when it is answered.
     - ``unit_engine``, ``early_load_start``, ``pair_reset``.
   * - P8
     - The next window still starts only after the previous record has
       retired, so a window behind another gains about 45 cycles, not 64.
     - moderate
     - None. Starting a window of the other basis before the retire needs a
       second descriptor for the record path and was not built.
     - ``latency_short`` (wait column of cold windows).
   * - P9
     - The kept early load and the sweep under the next window go into the
       default build, which carries the area target.
     - moderate
     - Kept in both builds, because they remove default-build misses of the
       latency target at session end (``session_end_d17_seed1`` now passes,
       and ``latency`` has one late record of 2,213). They cost about
       110 cells in the window controller and 270 cells and 48 flops in the
       plane (``make synth UNIT=...``). The label, grow, fusion and search
       changes are built only without the predecoder.
     - ``make synth``.
   * - P10
     - With every planned gain, the worst measured session end of the build
       without the predecoder still misses its bound.
     - serious
     - None in this revision. The 20,000-round run now has 6 late records of
       2,213, the worst 1,498 cycles, and the miss is in the known issues.
     - ``latency_no_predecode`` (long run).
   * - P11
     - Regular windows of five to seven growth steps are loaded early and
       wait for nothing, so only the grow, fusion and search changes act on
       them.
     - serious
     - Those changes. One such window in the 20,000-round run still leaves
       1,216 cycles after its last round, and the miss is in the known
       issues.
     - ``latency_no_predecode`` (long run).
   * - Q1
     - The faster peel of the build without the predecoder put the first
       child's request load and a 32-label priority search on the judge's
       path, which failed the clock before placement (-9.2 ps).
     - moderate
     - The judge decides the field write and the first child's request
       without the appender's room term, looks edge completeness up in a
       table of both growth counts, and the appender's tests come straight
       from the child mask. The label walk's skip search was on no failing
       path. That build's peeler now meets with +81.2 ps.
     - ``make synth BUILD=no_predecode UNIT=bsq_peeler``, assertion
       ``a_emit_in_tree``.
   * - Q2
     - The design description gave two different current figures for one
       test, each measured on a partial tree.
     - moderate
     - Every figure in the changed sections was measured again on the
       merged tree and is given once.
     - The tests named beside each figure.
   * - Q3
     - BUSY was stated three ways. The interface specification no longer
       counts the sweep, while the design description and row L7 still did.
     - minor
     - The design description follows the interface specification. Row L7's
       sweep rule no longer holds, because the sweep runs under the next
       window.
     - ``busy_early``, ``throughput_short``, ``unit_window_ctrl``.
   * - Q4
     - A cell figure of the peeler was stale.
     - minor
     - Corrected.
     - ``make synth UNIT=bsq_peeler``.
   * - G1
     - The plan put the unions found at load on the fusion list, whose
       register file holds the load's waiting candidates and is cleared when
       step 1 starts, so any two adjacent defects lost their entry.
     - serious
     - The unions at load go to the cluster table's merge port and never
       touch the fusion list.
     - ``unit_growth_no_predecode`` (adjacent pair windows).
   * - G2
     - The port corrects an answer for writes made after the read, so a later
       neighbor can already show g = 1, and a diagonal pair loaded back to
       back would be united twice.
     - serious
     - Only slots 0, 1 and 4, the earlier neighbors, give a union.
     - ``unit_growth_no_predecode``.
   * - G3
     - A read also takes the word of the layer above, which the sweep may not
       have cleared yet during a load under the sweep.
     - serious
     - While the sweep runs, a read waits until the load has ended the layer
       above.
     - Assertion ``a_read_swept`` in every top test; see H1.
   * - G4
     - A vertex grown at load whose edges are all complete is not pushed back
       by the model, so an assertion that this cannot happen would fire (row
       d of a closed top layer).
     - moderate
     - The label stage judges that case from flags of rows d-1 and d, drops
       the vertex and counts it against the frontier list; a row-d vertex
       next to a deferred one is deferred.
     - ``unit_growth_no_predecode`` (directed window), assertion
       ``a_drop_as_read``.
   * - G5
     - With deferred vertices, taking the load-grown ones first changes a
       deferred vertex's push-back and so its g.
     - moderate
     - A deferred entry judges its push-back with later load-grown neighbors
       at g = 0, as in list order, and still appends their edges.
     - ``unit_growth_no_predecode`` (erasure windows, g compared).
   * - G6
     - A fusion-list overflow found at load would give reason 3 where the
       model gives reason 2 for a later label overflow.
     - moderate
     - The load count is latched and judged only when the labels are done; a
       label loss wins.
     - ``unit_growth_no_predecode`` (directed window).
   * - G7
     - Reads and unions in flight at an early-load abort, a ring-guard
       abandon or a lost label could outlive the window.
     - moderate
     - They count in the label stage's busy signal and are dropped on clear
       or discard; an offered union is held until taken.
     - ``early_load_*_no_predecode``, ``final_kept_*_no_predecode``.
   * - G8
     - A vertex can have three unions while the fusion list takes two a
       cycle.
     - minor
     - Does not arise: the unions leave one a cycle from a group queue.
     - ``unit_growth_no_predecode``.
   * - G9
     - Unions at load compete with the label stage's own table requests.
     - moderate
     - The label stage's request goes first unless a union is already on
       offer.
     - Assertion ``a_one_table_request``.
   * - G10
     - A window with any deferred vertex still reads every entry of step 1.
     - minor
     - None. Listed in the known issues.
     - Phase probe.
   * - G11
     - The decoding algorithm required the same g from a reordering block
       while the difference it allowed changes g.
     - minor
     - The paragraph Order within a step now states the exception.
     - None (text).
   * - G12
     - Skipping step 1 would skip its growth-step event, so GROWTH_STEPS
       would count one less than the model.
     - moderate
     - Step 1 is counted when the labels are done if any vertex grew at load.
     - ``unit_growth_no_predecode``.
   * - H1
     - No unit test showed that the reads must wait for the sweep: the growth
       testbench's plane clears at once and the engine testbench ran only
       with the predecoder.
     - moderate
     - ``unit_engine_no_predecode`` runs the engine with the real plane in
       this build. A copy without the wait still passed every test tried, so
       the wait is listed as checked by assertions only.
     - ``unit_engine_no_predecode``, ``a_read_swept``.
   * - H2
     - No test aborted an early load of this build with reads or unions in
       flight.
     - moderate
     - The early-load tests now also run without the predecoder.
     - ``early_load_end``, ``_reset``, ``_distance`` and ``_start`` with
       no_predecode lines.
   * - H3
     - The design description said the unions at load give the model's roots
       also in windows with deferred vertices.
     - minor
     - Qualified to windows without a deferred vertex.
     - None (text).
   * - H4
     - Vertices dropped at load stay in the frontier count until step 1 ends,
       where the model releases each one as it reaches it.
     - minor
     - None. Stated in the decoding algorithm and the known issues.
     - None; no test builds such a window.
   * - H5
     - The union queue's selects now lie on the cluster table's parent
       address path, which the engine's own synthesis does not include.
     - minor
     - Checked in the whole-build synthesis without the predecoder.
     - ``make synth BUILD=no_predecode``.
   * - H6
     - The README and the design description gave different figures for the
       same runs.
     - minor
     - The figures were taken again with the make targets and given once.
     - The tests named beside each figure.
   * - H7
     - The default build's growth engine was argued unchanged by reading
       only.
     - minor
     - Every new signal is a constant in that build; flops are equal and the
       default figures of every test are unchanged. No equivalence proof was
       run.
     - ``make synth UNIT=bsq_growth_engine``.
   * - H8
     - ``a_step1_after_load`` cannot fail with the present state machine, and
       the step-1 rule for entries grown at load has no assertion of its own.
     - minor
     - None. The rule is checked through g and the lists in the growth unit
       test.
     - ``unit_growth_no_predecode``.
   * - H9
     - The engine testbench's relaxed answer check applied in the default
       build, where no reader needs it.
     - minor
     - It now applies only without the predecoder.
     - ``unit_engine``, ``unit_engine_no_predecode``.
   * - H10
     - The engine kept a lint sink for ``sweep_busy_i``, which now feeds the
       read wait.
     - minor
     - Removed.
     - ``make lint``.
   * - N1
     - The whole block, at about 64,000 cells, could not be placed and
       routed in the flow (detailed placement failed after global routing),
       and it is past the 40,000 cells within which it must be laid out
       whole.
     - serious
     - ``make pnr`` lays out every module that the top instantiates on its
       own, with one config and SDC. The plane port glue moved from the top
       into ``bsq_plane_port``, so the top holds no logic of its own.
     - ``make pnr``.
   * - N2
     - A unit laid out alone needs about 250 ps of hold delay on every flop
       fed from a port, and the flow stopped hold repair of the vertex plane
       at its cap of 20 % new buffers.
     - serious
     - Timing repair may place the library's hold buffers and as many
       buffers as the design has instances. The constraints are unchanged.
     - ``make pnr`` (``bsq_vertex_plane``).
   * - N3
     - The defect extractor's word ready came from the incoming word through
       the item handshake, and failed the port-to-port budget by 16 ps.
     - minor
     - The ready of each step is worked out from the registers and gated by
       the word, the row's candidates and ``item_ready_i`` last.
     - ``make pnr`` (``bsq_defect_extractor``), ``unit_extractor``.
   * - N4
     - Started from X, the netlist turned the record stream unknown when the
       first window loaded, because the window store's output word and the
       predecoder's probe index, both unreset and masked by valids in the
       RTL, got past those valids in the synthesized logic.
     - serious
     - Both registers have a reset.
     - ``make netlist``.
   * - N5
     - The predecoder read its queue entry for a request by an index that
       ``in_valid_i`` could switch to the tail, so the port-to-port path to
       ``nbr_req_o`` missed its budget by up to 11.3 ps.
     - minor
     - The entry is read by the scan's index, and ``in_valid_i`` picks
       between it and the input at the port.
     - ``make pnr`` (``bsq_predecoder``), ``unit_predecoder``.
