Boneset-QEC design
==================

Boneset-QEC is built as a front end that stores syndrome rounds as they
arrive and a decode engine that takes one window at a time out of that store
and turns it into a record. Everything runs on one clock. The ports, packets
and registers are specified in *Boneset-QEC interface specification* and the
content of a record in *Boneset-QEC decoding algorithm*. This page describes
the block as it is built in ``rtl/``.

Data path
---------

A packet enters the ingress (``bsq_ingress``), which buffers its beats,
expands the nibble code into 64-bit words and checks the packet against the
session state. Every stored round is written into the window store
(``bsq_window_store``) as three event words per basis, in the slot that its
round number gives in a ring of 39 slots per basis. Erasure words go to the
store as they are decoded, one 64-bit word of two data rows a cycle. Once the
round is written, the ingress sends a round event to the window controller.

The window controller (``bsq_window_ctrl``) steps the window schedule of each
basis on every round event and queues each window that becomes ready as a
descriptor (``win_desc_t``). The basis scheduler (``bsq_basis_sched``) grants
the engine to the basis whose head window became ready first. The controller
then starts that window on the engine, or hands its descriptor to the frame
accumulator on the lost path when the window is lost or is an empty final
window.

A started window passes through the engine in this order:

1. The window store reads the window's layers from its RAM as their rounds
   are stored, XORs the carry of the previous window into layer 0 and sends
   each layer with the bitmap of stabilizers that touch an erased edge,
   built from the erasure ring.
2. The predecoder (``bsq_predecoder``) marks isolated pairs on the later
   vertex of each pair.
3. The defect extractor (``bsq_defect_extractor``) turns each layer into
   load items in (t, y, x) order.
4. The growth engine (``bsq_growth_engine``) loads the items into the vertex
   plane (``bsq_vertex_plane``) and the cluster table (``bsq_uf_table``),
   then grows the clusters over the frontier list until none is active.
5. The peeler (``bsq_peeler``) scans the plane for the start vertex of every
   committed cluster, searches and peels it, and sends the committed edges.
6. The frame accumulator (``bsq_frame_acc``) sends the record on
   ``m_axis``, flips the frame, the logical parity and the carry bits, and
   reports the retire of the window to the controller and the registers.

Only one window is in the engine at a time. A window is started only when
the engine is idle, which means the previous record has left, the vertex
plane has finished its clear sweep and every engine unit reports idle. Load,
growth, peel, sweep and record output of successive windows therefore never
overlap. While the engine is idle and no window waits, the controller starts
the window that will be ready first before it is ready (early load), so that
only its last layer is left to load when its last round arrives.

As an example, take d = 17 with C = B = 17. A regular window then holds 34
layers of 144 frame bits, and each basis makes one window every 17 rounds, or
every 10,200 cycles at one round per 600 cycles. The engine thus has to
finish two windows in that time on average, and each of them within the
1,200-cycle latency bound of its last round.

The register block (``bsq_regs``) sits on APB4. The ingress latches the
session registers (``sess_cfg_t``) when it takes the first beat of a
session-start packet, and the latched values travel with every round event and
window descriptor, so a register write never reaches a session in flight.
Every unit reports faults and counter events on one ``event_t`` bus, which
the top ORs together for the register block.

Units
-----

Ingress
~~~~~~~

The decompressor (``bsq_ingress_unpack``) decodes one word a cycle at its
nibble pointer, and its window is the two oldest beats of the elastic buffer
(``bsq_ingress_buffer``), so no beat is copied. One shift by 15 - i + c
nibbles (pointer i, count c) brings the word to the bottom, and a mask clears
the c nibbles above it. A word costs 8 to 68 bits, so a round arriving at one
beat a cycle gets ahead of the decompressor by only a few beats, most when
its words are about half a beat long. We therefore keep the buffer short:
eight beats in two banks of four flops each with TLAST, plus two packet
entries with TUSER, the session values and the arrival time.
``s_axis_tready`` comes from a registered room flag and stays low until the
clear sweep after reset has ended. With six beats the ingress unit testbench
sees TREADY drop for a d = 17 round of random words, and with eight it sees
none. The ingress relies on the store and the controller taking its words and
round events at once, because a held port backs up the short buffer within a
few cycles.

The sequencer checks the packet kind and length against the session state and
takes each packet in steps: begin, event word, erasure word, readout word,
final word and end. A step is taken in a cycle in which the port it drives is
free (a begin and an end also wait for the previous round event to be taken),
and then drives that port at once. The session values, the round number, both
slots and the packet flags therefore change only at a begin, after the last
round event has gone, and the begin, word and round ports read them in place
rather than from copies. Erasure words leave as ``ers_word_t`` with the
round's erasure-ring slot and the word index, cut to the d by d grid, and
have no ready. The ingress keeps the erasure-slot counter, which steps on
every round, the readout included, and wraps at 42, as the event slot wraps
at 39. The readout's slot is marked empty in the erasure ring by its begin.
The round's begin and round event carry that slot and the packet's erasure
bit. In a build without erasure the words are parsed and dropped, and the
erasure bit reads 0.

The readout words are never stored. Word k holds data rows 2k and 2k+1,
which touch only frame rows 2k to 2k+2 of the X frame and frame columns k-1
and k of the Z frame, so the readout unit (``bsq_ingress_readout``) works out
that word's share of the stabilizer values with a few XORs. The output stage
XORs the share into the running raw frame (``raw_q``, 144 flops), which after
the last readout word is the closed final layer. The raw observable of the
session basis is folded in the same way.

Round numbers count every stored round, the readout included, and carry on
across sessions. Every stored round writes all three words of each basis,
with zero beyond ceil((d+1)/8), and its arrival time is the cycle counter at
its TLAST handshake.

Window store and erasure ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event words live in one single-port RAM of 256 words of 64 bits. Words 0
to 233 hold the rings (2 x 39 x 3, by basis, slot and word), and words 234 to
239 hold the carry of each basis. Ingress writes always win the port, carry
writes come next, and a load read waits for a free cycle. A load streams the
layers of its window in ring order. A layer is filled only once the
controller reports its round as stored (``stored_round``), so an
early-loaded window simply waits between layers. The layer register is
filled in place: the event words land in it one to three a layer while the
erasure ring scans the layer's slot into its bitmap register, and the next
layer starts only after the predecoder has taken the current one. A layer
therefore takes eight cycles when no ingress write or erasure query gets in
the way, so a session-basis final window of 35 layers is read in about 280
cycles.

The carry of a basis (144 bits) is XORed into layer 0 of its next window
unless that window has an open bottom or is the first of its basis. A carry
arrives when a window retires, so the store is idle then. We stage it in the
layer register and write it to the three carry words of its basis in the next
free port cycles, and a load that starts meanwhile waits for these writes
before it fills a layer. Layer 0 reads the three carry words ahead of its own
words, which adds three cycles to its fill. A flag per basis marks the carry
words as set. It is cleared when the load completes rather than when layer 0
leaves, because a dropped early load must apply the carry again.
``load_done`` is raised one cycle after the last layer is filled, and
``load_abort`` returns the store to idle and drops the layer register.

The closed top layer of a session comes from the readout. A readout packet
carries no erasure bits (one with the erasure bit is malformed), so that
layer has no erased edge. The readout takes an erasure slot like any other
round, and its begin clears that slot because no erasure word follows. The
store runs the scan of that layer blank all the same, so the layer's bitmap
is zero whatever the slot holds by the time the window loads.

Erasure ring layout
^^^^^^^^^^^^^^^^^^^

The erasure ring (``bsq_erasure_ring``) keeps the 289-bit data-qubit bitmap
of the last 42 rounds that carried a slot in three ``fakeregfile_64x64``
macros (12 kbit), one per bank, each with its own read and write address.
Slots 2j and 2j+1 form pair j, whose 576 bits fill nine words: word w of the
pair sits in bank w mod 3 at line 3j + w/3, and the odd slot starts 288 bits
into the pair. Inside a slot, columns 0 to 15 of data row r take bits 16r to
16r+15, and column 16 of rows 0 to 15 takes bits 272 to 287. The one bit
left, row 16 column 16, is kept in a flop per slot. For example, qubit (5, 3)
of slot 7 is bit 83 of the slot and bit 371 of pair 3, which is bit 51 of
word 5, so it sits in bank 2 at line 10.

Ingress word k carries rows 2k and 2k+1 and fills exactly half a word:
half k mod 2 of word k/2 for an even slot, half (k+1) mod 2 of word 4 +
(k+1)/2 for an odd one. So every word is written in one cycle to one bank,
with a mask of one half and the same 32 bits on both halves of the data.
Column 16 of the first 16 rows is shifted into a 16-bit register as the
words arrive and goes out with row 16 in the last half word. The mask halves
of each bank come straight from flops, decoded from the arriving word a cycle
ahead, because a gate that drove the mask pins of all three macros missed
600 MHz by 1.8 ns before placement. A round without erasure words, the
readout included, clears its slot in the two cycles after its begin, using
all three banks, so a slot always reads as the round's flags. The writes
need no mask for the distance, because the ingress zeroes the columns past d
and a scan masks the rows past d.

Word 4 of a pair is shared: its low half is the even slot's last half word
and its high half the odd slot's first. A register-file read of a word in the
cycle it is written is undefined, and a query from the engine can read the
even slot in the same cycle as the ingress writes the odd one. We therefore
never write word 4 in halves. The even slot's last half word is kept in the
tail register, and word 4 is written whole, tail included, with the odd
slot's first word or clear. Until then, queries and scans of the even slot
take those bits from the tail register, also in the cycle of the write. The
ingress writes are never held, so nothing needs buffering. The only other
read that can meet a write is a query of a window that the ring guard has
already abandoned. Its answer is then the bit being written, or 0 outside
the write mask, so that it is at least defined.

Queries and layer scans
^^^^^^^^^^^^^^^^^^^^^^^

A point query (round, basis, frame row and column) is answered two cycles
later. Stage 0 maps the round to a slot from the first round and first
erasure slot of the window the store last started, and turns the qubit into
its slot bit. Stage 1 adds 288 for an odd slot and reads the word in its
bank. In stage 2 the answer is one word and bit select after the register
file output (or the corner flop, or the tail register), so it is not a flop.

A layer scan builds the 144-bit erased bitmap of either basis in three steps.
Step p reads slot bits 96p to 96p+95, which are data rows 6p to 6p+5, or in
step 2 rows 12 to 16 and column 16. These 96 bits always lie in one line of
banks 0 and 1 or in the high half of bank 1 and bank 2, so a step is one read
of two banks and a 2:1 select. Pair i of a step joins data rows 6p+i-1 and
6p+i (the last row of the step before is kept), and a stabilizer is flagged
when either column it touches is erased in either row. The X bitmap takes
frame row 6p+i from pair i, and the Z bitmap (the transpose) takes frame
column x of the rows of one parity from pair 2x+2-p. Each pair sum serves
only one of the two bases, so it is masked once for that basis: X rows past d
and Z pairs at or past d are cleared, because the rows there may hold a
longer distance's stale flags, and so are stabilizer columns x >= (d-1)/2.
Column 16 arrives in step 2 and completes X column 7 of the even rows and Z
rows 16 and 17 at d = 17. A step waits while the query or a write holds one
of its banks, so a scan takes four cycles when nothing is in its way.

Results
^^^^^^^

The unit testbench (``dv/unit/erasure_ring``) writes 3,000 rounds of random
and whole-row flags at distances 3 to 17, with readouts and slot clears in
between, and checks about 3,000 scans (blank and aborted ones among them)
against the stabilizer geometry of the reference model and about 38,000
queries against the flags written, with queries in most cycles so that they
meet the writes of word 4.

====================================  ==========  ==========
``make synth UNIT=bsq_window_store``  Cells       Slack (ps)
====================================  ==========  ==========
window store and erasure ring         5,489       606
of which erasure ring                 3,417
cell budget                           1,500
====================================  ==========  ==========

The slack is at the slow corner before placement, with 30 % of the period
taken outside the unit on every port. The store misses its cell budget by
far. The largest parts left are the layer register with its carry staging
(about 600 cells), the erased bitmap with its touch sums and masks, and the
query's word select.

Window controller
~~~~~~~~~~~~~~~~~

The controller keeps a free-running 20-bit cycle counter (``now``) for the
whole block. It takes each round event in one cycle, steps the window
schedule of both bases, queues every window that becomes ready and reports
the round as stored to the store (``stored_round``), so a layer is never
loaded before the controller knows which windows end on it. A grant of the
basis scheduler then turns the queue head into a descriptor and starts it
on the engine, or sends it on the lost path when it is lost or empty.

Window schedule. Each basis has a countdown of the rounds to the end of its
next regular window. A session start sets it to C + B - 1 for the session
basis and to ceil(C/2) + B for the other basis, whose first window starts
one round later. Every later round event counts it down, and the round on
which it reaches zero makes a regular window and reloads it with C - 1. The
last syndrome round makes the final window of the other basis, and the
readout makes the final window of the session basis. A final window holds
L - v layers, where L is the length the next regular window would have had
and v the countdown on the closing round. When a regular window of the
session basis would end on the last syndrome round, the countdown steps to
-1 instead, so the final window holds C + B + 1 layers. For example, at
d = 17 with C = B = 17 and X as the session basis, X makes windows at
rounds 33, 50, 67 and so on, and Z at rounds 26, 43, 60 and so on.
A session of 51 syndrome rounds has its last syndrome round at round 50,
so the X window of round 50 is folded into the X final, which covers layers
17 to 51 (35 layers), and the Z final covers layers 27 to 50.

A window is made lost (reason 1) when one of its rounds was tainted. Each
basis keeps a flag for a tainted round among the stored layers of its next
window. After a regular window the flag starts again with the last B
layers, which are already stored, and the number of rounds since the last
tainted round tells whether one of them was tainted. The session-basis
final is lost when any round of the session was tainted or the readout
reports the session tainted.

Queue. Each basis has a queue of two entries, with the head always in
entry 0, so its ready time drives ``cand_time`` straight from the flops.
An entry holds only the ready time and the lost state (22 bits). Only the
newest entry of a basis can be its final window, so one flag per basis
marks it. The first round, index and slots of the head come from the
cursor of its basis, which is the window that is dispatched next. The
cursor holds the first round, the index (15 bits, as in the record header),
the event and erasure slots and a flag for the first window of the basis.
It steps by the commit length at each dispatch and restarts with each
session. A second entry is needed at a
session end, where a regular window that became ready two rounds before the
last can still wait when the final window of its basis becomes ready.
Inside the operating envelope no basis has more than those two windows
waiting, so a round event that would make a third window of a basis waits
(``round_ready`` low) until the queue head leaves. The ready term is
decided from the event flags, the session basis and registered state,
because the ingress holds the event in flops.

Session boundary. The next session's round 0 arrives one round after the
readout, when the session-basis final often still waits for the engine. We
take the new session at once but mark it pending, because the queued
windows still need the old session values and cursors. The first round
event of the new session that finds the queues empty loads its session
values, which every round event carries, and restarts the cursors. The
event's layer, and from it the session's first round and slots, follows
from the session-basis countdown, since no window of the new session has
been made yet. Both cursors restart at the session's first round, and the
other basis adds the one round by which it starts later as the carry into
the cursor adder until its first window has gone. A round event that would
make a window while the old session's windows wait, or a further session
start, waits. The first window of a session ends ceil(C/2) + B rounds after
its start at the earliest (26 at d = 17), so inside the envelope nothing
waits there.

Dispatch. At a grant the controller fills its descriptor register from the
head entry, the cursor and the session values: layers (C + B, ceil(C/2) + B
for the first window of the other basis, or the final's layers), open
bottom and observable-invalid flag. A window of a basis is dispatched only
after the previous window of that basis has retired, so its carry is always
in place. The register is the ``desc`` port and serves the start, record
and lost handshakes. Nothing is dispatched while the engine holds a window,
so it stays unchanged from ``start`` until that window retires, and the
frame accumulator reads it there instead of keeping a copy.

The register holds 99 of the 126 descriptor bits. The other fields follow
from it with a few gates: the commit length (all layers of a final, the
layers less B otherwise), the open top and session-final flags, the top bit
of the index, and the first layer, which is the first round less the
session's first round. We keep the session's first round in its own
register and set it at each dispatch while the session basis has not yet
dispatched, when its cursor still holds that round. A new session can be
loaded while the last window of the previous one is still out, and the
register keeps its value until then. The cursor and first-layer sums are
written as ripple chains, because the synthesis maps a plain adder for
speed at about twice the cells and these sums have slack to spare.

Early load. When the engine is idle, no window is queued and the basis has
no record outstanding, the controller starts the window that will be ready
first (the smaller countdown, X on a tie) with the shape that the cursor
predicts. The store, extractor and engine then load it layer by layer as
its rounds arrive. When the window becomes ready with the predicted shape,
the controller notes its ready time and the load finishes with the last
layer. When another window becomes ready first, the window turns out to be
a final window or a new session starts, the controller pulses
``load_abort``. Every load unit drops the window, the engine sweeps the
plane, and the window is started again later from its queue entry, so the
result is the same. The record source takes the descriptor with
``record_start`` one cycle after ``load_done``, because only then are the
ready time and the raw observable known. Latency is still measured from the
window's last round.

At session start the first Z window (layers 1 to 26 in the example above)
is ready at round 26 and the first X window at round 33, so the Z window is
started early and loads one layer a round from round 1 on. When round 26
arrives only layer 26 is left to read.

Session end. The last syndrome round makes the final window of the other
basis, which is started cold. Any early load of a regular window is dropped
on that round, because the engine units take the shape of a window only at
its start. From then on only the session basis is open and its final window
is known exactly, with every layer stored except the closed one. So when
the engine becomes idle before the readout, the controller starts the
session-basis final early, and at the readout only the closed layer and its
predecode remain. If the readout marks the session tainted, that load is
dropped and the window goes out lost. With the lines of the latency budget,
the other final leaves 770 cycles after the last syndrome round. The
session-basis final then leaves 660 cycles after the readout when the other
final was done before the readout and it could be loaded early, and 940
cycles after the readout when it starts cold behind the other final.

A regular window that becomes ready on the last syndrome round is folded
into its basis's final window (C + B + 1 layers at most). Folding a window
that becomes ready one round earlier as well would leave at most two
windows from round R - 2 on, but the last-round bit arrives only with the
next round, and we found no causal rule for it that keeps every latency
bound and that the reference model can follow exactly. Such a window is
decoded as a regular window. The two rules we weighed fail as follows:

* Deciding one round later delays every regular window by a round (600
  cycles), and an early-loaded window then needs 660 + 600 = 1,260 cycles
  against its bound of 1,200.
* Decoding the window and withdrawing it at the last syndrome round is not
  possible, because edges leave as the peel emits them. Holding the peel
  until the next round arrives would need a hold between growth and peel
  and an abort after growth in the engine units, would tie every window's
  latency to the arrival of the next round, and would make the windows
  depend on cycle timing, which the model does not see.

So a session can decode three windows from round R - 2 on: the regular
window ready at R - 2, the other basis's final at R - 1 and the
session-basis final at R. With the budget figures the regular window leaves
at R - 1 + 60, the other final at R - 1 + 830 and the session-basis final
at R + 1,000, which are within the session-end limits of 1,200 from the
last syndrome round and 1,200 from the readout, with less margin than two
windows would leave.

Ring guard. The ingress is never held, ``begin_ready`` is tied high. Every
begin compares its event slot with the first slot of each good waiting
window (the cursor's slot for the head, a commit length on for the entry
behind it), and a hit marks that window lost with reason 5. The erasure
ring is deeper, so a waiting window always loses its first event slot
first. A round 39 or more after the first round of the window being loaded
aborts the load, and the window goes out on the lost path with reason 5,
unless its load completes in that cycle. An early window that is not yet
ready spans at most 35 rounds and never meets this case. After the load
only the erasure rows matter. A round 42 or more after the first round of
the window in the engine raises ``abandon`` once, in the cycle after its
begin, unless the window's record retires in the cycle of that begin or
the window has no erased qubit. The store tells the latter (``erased``,
set by any loaded layer with an erased stabilizer), because the engine
queries the erasure ring only for flagged vertices. The frame accumulator
then closes the record as lost with reason 5, or cuts it short with a lost
status if its header has already left, and raises the ring-guard fault
(see Frame accumulator below).

The guard on the window in the engine compares slots rather than round
numbers. Each begin moves both rings on by one slot, and a window is less
than a ring behind the newest round when it is started or becomes ready, so
the first begin 39 rounds on is the one whose event slot equals the
window's first event slot, and the first begin 42 rounds on is the one
whose erasure slot equals its first erasure slot. The erasure case keeps a
flag once that begin has passed, so a window that is still loading then,
or has no erased qubit yet, is abandoned at a later begin exactly as the
rule says. Assertions compare both tests with the round difference in
simulation.

We let the engine finish an abandoned window instead of stopping it. The
growth engine and the peeler have no abort outside the load, and a window is
abandoned only outside the operating envelope, where the few hundred cycles
of engine time it keeps do not matter. The peel of such a window can read a
later round's flags, so the peeler's assertions that hold only for intact
erasure rows are switched off for it (``abandoned`` from the frame
accumulator). Nothing of its result leaves the block. The record source
drops its items, sends no frame words and gives no carry to the store, and
the window retires as lost, so the next window of that basis starts with an
open bottom.

Registers. The controller holds these flops:

=========================================================  =======
State                                                      Flops
=========================================================  =======
cycle counter                                              20
stored round and its valid flag                            17
session values and first round, pending flag, observable   41
taint age and taint flags                                  8
countdowns, open and first-window flags, final sizes       30
queues (two entries and a final flag per basis)            94
cursors (first flag, first round, index, two slots)        88
descriptor register                                        99
handshake and dispatch flags                               18
total                                                      415
=========================================================  =======

Results. The unit test (``dv/unit/window_ctrl``) runs the controller and the
scheduler against the window rules with a behavioral load model that reads
a layer only once its round is reported stored. It covers short and
one-round sessions, the session end at d = 17 with C = B = 17 for every
residue of the session length modulo 17 (34 to 50 rounds at one round per
600 cycles, where every session-basis final must be loaded early, and 51 to
67 rounds with a slow engine), tainted rounds, engine losses, the ring guard
on waiting and loading windows including the second waiting window of a
basis, abandon, full queues, sessions that start while the previous one's
windows wait, resets and random sessions. The store is not part of the test,
because its load interface changes in this revision, so the test does not
check layer data, carry or erasure bitmaps. Assertions in the controller
check the slot-based guard against the round difference and each taint flag
against the age of the last tainted round whenever a window is made.

Each unit was synthesized as the top with ``make synth UNIT=...``, run on
a copy of the tree whose file list holds only the package, the RAM wrappers
and the two units, because the store and the engine units do not build
against the present package:

==========================================  ========  ========  ==========
``make synth UNIT=``                        Cells     Flops     Slack (ps)
==========================================  ========  ========  ==========
``bsq_window_ctrl``, before the rebuild     7,379     1,091     176
``bsq_window_ctrl``, after the rebuild      4,311     441       142
``bsq_window_ctrl``, after the area pass    3,776     417       201
``bsq_basis_sched``, unchanged              80        2         845
both, after the area pass                   3,856     419
budget for both                             3,000     400
==========================================  ========  ========  ==========

The flops are counted from the flop cells of the synthesis report. It has
417 for the controller against the 415 of the register table, because two
flops of the netlist carry no register name and we have not traced them.
The slack is at the slow corner before placement, with 30 % of the period
taken outside the unit on every port. The worst path of the controller runs
from the commit length of a round event through the layer of a new session
to the cursor slots. The path from the round event to ``round_ready``,
which gets only the 40 % of the period left between the two ports, is no
longer among the ten worst endpoints of the report.

The controller still misses both budgets, by about 860 cells and 19
flops. Most of the cells are the arithmetic on the round event (window
lengths, countdowns, the slots of a new session) and the descriptor with
its dispatch multiplexers. Most of the flops are the descriptor register
(99), whose fields the interface specification gives every unit, the two
cursors (88) and the queues (94). The descriptor's session values (23 bits)
are held only because the frame accumulator reads them until the window
retires. If every unit took them at ``start``, the register would keep just
the session-basis flag and the commit length of them, 16 flops fewer, which
would change the interface.

Basis scheduler
~~~~~~~~~~~~~~~

The scheduler compares the ready times of the two queue heads by the sign of
their 20-bit difference, which stays right across the counter wrap, and takes
the earlier one, X on a tie. The grant is a registered one-cycle pulse, given
only while the engine is idle and never in two consecutive cycles. An
assertion checks that a waiting window is passed only by a window that was
ready before it. The scheduler is unchanged in this revision.

Predecoder
~~~~~~~~~~

A lone defect is a defect that touches no erased edge and has exactly one
defect among its six neighbors in the window. Boundaries do not count. Two
adjacent lone defects form an isolated pair. The later one gets the
direction of its partner (``PairUpLeft``, ``PairUpRight`` or ``PairBelow``)
and the earlier one the ``pair_first`` mark. Since a lone defect has only one
defect neighbor, a lone neighbor is always its partner.

The predecoder judges layer B, which is held in flops with its events cut to
the d corner and its erased bits, from layer A below it and the input layer
above it, which is held until B moves on. It sends layer A, not B. When B
has been judged it moves to A, and A's lone marks move to a fourth register
(Z) that only keeps lone marks. A's pair directions then come from the lone
marks of Z and A, both flops, and its ``pair_first`` marks from its own lone
marks and those of B. A layer therefore leaves once the layer two above it
has arrived, or at once when it is the window's last layer. The unit passes
one layer a cycle when the extractor is ready. An early-load abort
(``load_abort_i``) empties the registers, as a start does. It exists only in
builds with the predecoder. Without it the top wires the store's layers
straight to the extractor with no pair marks.

The lone test and the marks are repeated for each of the 144 vertices, so both
are kept small:

* The diagonal neighbors of (x, y) in rows y - 1 and y + 1 are in columns
  x - rho and x + 1 - rho, where rho = (y + basis) mod 2. Each row of a plane
  is skewed once, one column up when its own rho is 0, and then every vertex
  finds its two neighbors of the next row in columns x and x + 1 of the skewed
  row. That costs nine multiplexers a row instead of four a vertex.
* The neighbors form three groups of two (row above, row below, the two time
  neighbors). A defect is lone when exactly one group holds exactly one
  defect and the other two hold none. The none and one terms of a column pair
  of a skewed row serve the vertices in the rows above and below it.
* A plane whose layer is not valid holds zeros, so no consumer gates it with
  a valid bit. A reset, a start, an abort and the step that empties a
  register clear it.

Defect extractor
~~~~~~~~~~~~~~~~

The extractor emits one load item a cycle for every vertex inside the d
corner that is a defect or touches an erased edge, lowest row first and lowest
column first within a row. It keeps no copy of the layer, only a cursor: the
row and column of the last item sent. Every cycle the priority encoders take
the first item past the cursor straight from the input layer, which is held
until its last item has gone, and read the defect, erasure and pair flags
(direction and ``pair_first``) of that item from the same layer. The layer
is released by a flop in the cycle after its last item, so the encoders do
not reach the layer handshake. A layer of n items therefore takes n + 1
cycles, and a layer without items two. The last layer of a window ends with
a bare end marker (t = L-1, y = d, x = (d-3)/2, no flags) when it runs out of
items before one at that vertex, which is the last of the corner. Items leave
through a two-entry queue whose room is a register, so the growth engine's
ready does not reach the layer handshake. An early-load abort clears the
cursor and the queue.

The extractor also raises the DEFECTS and PAIRS counter events. An aborted
early load is loaded again later, so the counts of a load must not be sent
until the load has completed. One 13-bit counter for each counts the items
the engine takes until it takes the last item of the window, and then counts
down by one event a cycle. The unit reports busy until both are sent.

Vertex plane and frontier RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vertex plane stores the state of every vertex of the window in six
banks of 64 words. Bank and address come from the layer as a quotient and
residue by 3, so no divide is needed. The bank is (t mod 3, row-pair parity)
and each word holds one row pair of one layer, 16 vertices (lane {y[0], x}).
The six neighbors of a vertex then lie in four words in four different banks
(own row pair, other row pair, layer below, layer above), which the growth
engine reads in one cycle. An untouched vertex has the all-ones label, a
reserved code.

The fields of a word are grouped by 64-bit macro column, so that a write can
leave the other columns alone. The labels of the 16 lanes fill the low
columns (lane l at bits l * label_w, padded to whole columns), and the last
column holds {erased, pending, g} in four bits a lane. That makes two label
columns and a 192-bit word with 8-bit labels, and three label columns and a
256-bit word with 9-bit labels. A g update rewrites the state column only,
and an absorb the one or two label columns of its lane. The write port has a
per-column enable (``a_wr_col_i``, ``b_wr_col_i``), and the clear sweep
writes every column. Every column of a bank is its own register file, so a
read in the cycle of a write returns garbage only in the columns written. ``bsq_pkg`` holds the helpers that every client uses:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Helper
     - Use
   * - ``vp_get``, ``vp_set``
     - one lane as ``vp_vertex_t``
   * - ``vp_set_label``, ``vp_set_state``
     - label, or {g, pending, erased}, of one lane
   * - ``vp_unpack``, ``vp_pack``
     - all 16 lanes
   * - ``vp_label_col_en``, ``vp_state_col_en``
     - column enables of a lane's label, of the state column
   * - ``vp_label_cols``, ``vp_cols``
     - column counts from the label width
   * - ``vp_clear_word``
     - the word of 16 untouched vertices

The frontier RAM holds four 16-bit list entries ({t, y, x}) in each 64-bit
word, 512 entries in the default build. The growth engine uses it for the
frontier list and the peeler for its visit order. The two clients take turns
on every port through ``owner_i`` (high while the peeler is active), and each
does its own read-modify-write and forwarding, because a read of a word
written in the same cycle returns X.

``make synth UNIT=bsq_vertex_plane`` reports 6,404 cells for the plane
against its budget of 2,000, and 823.2 ps of setup slack at the slow corner
before placement. The plane holds no state but the sweep counter, so the
cells are its port selects:

==============================================  ===========
Part                                            Cells
==============================================  ===========
buffers on the second copy of the read data     1,216
write select of 1,152 data bits, three sources  about 4,200
addresses, enables, frontier select, fanout     about 1,000
==============================================  ===========

The read data of a bank goes to both clients (``a_rd_data_o`` and
``b_rd_data_o``), and the netlist needs a cell between two ports that carry
one net, so synthesis puts a BUFx2 on every bit of one copy. The write data
of every bank picks client a, client b or the clear word of the sweep. That
is one and-or gate a bit at best, but the flow's ABC speed script maps it to
three cells a bit in the state column and four in the label columns, whether
it is written as a multiplexer chain or as an and-or of one-hot selects. The
same unit synthesized with the ABC area script (``ABC_AREA=1 make synth
UNIT=bsq_vertex_plane``) gives 4,426 cells. We found no change behind the
present ports that brings the plane near its budget. One read data port
shared by both clients would remove the buffers, and a clear written by the
growth engine through its own port would leave two sources a bit.

Cluster table
~~~~~~~~~~~~~

The cluster table (``bsq_uf_table``) is a union-find over the labels of one
window. Each label has a parent pointer, and each root has its attributes
(13-bit size, parity, boundary, commit). A root points at itself. The table
keeps them in three places:

==================  ======================================  ==================================
Store               Organization (default build)            Implementation
==================  ======================================  ==================================
root flags          248 bits, one per usable label          flops (``bsq_uf_root_flags``)
parents             4 labels a word, 64 x 32 bits           2 copies, ``fakeregfile_64x64``
attributes          4 labels a word, 64 x 64 bits           2 copies, ``fakeregfile_64x64``
==================  ======================================  ==================================

Every operation has two lanes. Lane a reads parent and attribute copy 0 and
lane b copy 1, and every write goes to both copies, so the two copies always
hold the same words. A merge puts one operand on each lane, a find uses one
or both, an update uses lane b and can share the cycle with a find on lane a.

Every operation goes through the same five stages:

=======  ================================================================
Stage    Work
=======  ================================================================
0        issue, read the parent word of each lane's label
1        pick the parent P out of the word
2        read the root flag of P and the attribute word of P
3        take the attribute word
4        execute in order: answer, union, update, allocation, compression
=======  ================================================================

An operation is finished in stage 4 when the parent P of each lane is a root
(its flag is set). The root is P, and its attributes are the ones read. A
label that is itself a root gives P = label. If P is not a root, the
operation goes round again with P as the new label (a go-round, 5 cycles).
The operations behind it in the pipeline are then turned into ghosts. A
ghost does nothing and goes round unchanged, so it issues again right behind
the operation that went round, and answers still come back in acceptance
order. While a go-round or a ghost is on its way back to stage 0, the table
takes no new request.

Every write replaces a whole word and is a read-modify-write of four labels.
A masked write of one label would not do, because a read that meets it in
the same cycle returns garbage for the whole word, and the reader's label
would then have to come from somewhere else. We hold the words read in stage 0
(parents) and stage 2 (attributes) until stage 4, and each held word takes
any write to its own address on the way (the write of stage 4 in the same
cycle included). A read that meets a write to its word in the same cycle
takes the written word instead of the register-file output. The word that
stage 4 modifies is therefore always the current one, even when the
operations right ahead wrote other labels of it. As an example, take the
merges (0, 1), (2, 3) and (0, 2) on three successive cycles. All three read
parent word 0 and attribute word 0 before any of them writes. The second
holds word 0 with label 1 already pointing at 0, and the third holds it with
both the first and the second union applied.

A merge of two roots writes the parent of the loser (the held parent word of
its lane) and the attributes of the winner, and clears the loser's root flag.
Union is by size, the smaller root label winning a tie, with parity XOR,
boundary and commit OR and the sizes added. The loser must be the label of
its lane, because that is the parent word held. When the loser was reached
through a parent, the merge goes round once and then finds it as its label.
Root flags are read in stage 2, so a union executed in the two cycles before
an operation's stage 4 is not yet seen in its flags. Stage 4 therefore keeps
the losers of the last two unions and sends an operation round whose root is
one of them.

The root flags cover the usable labels only (248 in the default build). A
lookup decodes its label as two halves of four bits and ORs the flags whose
two decode lines are both high, and a write uses the same decode. That is
smaller in ASAP7 than a 248-to-1 multiplexer per lookup and a full write
decoder.

An allocation writes the self pointer, the attributes and the root flag in
stage 4. A request that names a label still being allocated ahead of it would
read the parent before the self pointer is written, so stage 0 compares each
label with the allocations in stages 1 to 3 and takes such a label as its own
root. A merge right behind the allocations of its two labels therefore runs
at full rate.

Path compression is done by a spare lane. When a one-lane operation (a find
on one lane, a peel find, an update on its own) goes round, its other lane
carries the original label and reads that label's parent word on the next
pass. When the walk ends, stage 4 points the original label straight at the
root. Merges, two-lane finds and a find beside an update leave their chains
as they are, and a later find compresses them.

The ports keep their list and request and response types. All readies are
one flop-driven signal, independent of every valid, so the engine must offer
one kind of request a cycle (alloc, merge, find, update or peel find), or an
update together with a find on lane 0 alone. The table asserts this.

====================  =========================================================
Port                  Timing
====================  =========================================================
all readies           low only while a go-round or ghost returns to stage 0
answers               5 cycles after acceptance, plus 5 a go-round, in order,
                      with no ready
merge                 one a cycle when both labels are roots or fresh labels
find, peel find       one a cycle when each label is a root or points at one
update                applied to the label's root, before a find of the same
                      cycle, one a cycle beside the finds
active count          number of odd roots off the boundary, updated by the
                      execute stage, in step with the answers
oversize              set when a root grows past the frontier capacity
clear                 one cycle with the table idle and no request
====================  =========================================================

In the grow phase there are no unions, and the first find of each label
compresses it, so the finds and absorbs of a step run at one a cycle. In the
fusion phase a merge whose operand lost the union right before it costs one
go-round. The capacity is 248 labels in the default build, because the top
eight label codes are reserved for the untouched mark and the peel marks. An
allocation past it answers with the full flag and writes nothing.

The unit testbench (``dv/unit/uf_table``) checks every answer and the active
count against a behavioural union-find. It runs back-to-back merges of roots
in disjoint words and in shared words, merges right behind allocations, a
grow phase of finds and absorbs, and merges that pair up all 248 labels at
capacity, each list checked to be taken one request a cycle with every merge
answering exactly 5 cycles after acceptance. It also walks chains of three to
five hops and checks that the second find of a label takes 5 cycles, runs
updates and finds right behind the merges that move their roots, clears
between windows, and allocates one past the capacity. The same testbench runs
with 9-bit labels and 496 clusters as ``dv/unit/uf_table_wide``. The formal
harness and its properties are described in *Cluster table proofs*.

``make synth UNIT=bsq_uf_table`` reports 6,438 cells for the table against
its budget of 3,000, so the table still misses its budget, and 558.8 ps of
setup slack at the slow corner before placement. The worst path runs from the
stage 4 parents through the union decision into the root flag write.

==============================================================  =======
Part                                                            Cells
==============================================================  =======
root flags: 248 flops, write decode, two lookups, buffers       1,925
stage, held-word and answer flops of the table                  884
held-word bypass, snoop and write-back, stage 4, buffers        3,629
==============================================================  =======

By our count of multiplexer bits, most of that logic keeps the held words
current. Each lane holds a 32-bit parent word through three stages and a
64-bit attribute word through one, takes the write of every cycle on the way,
and stage 4 puts one label back into one of them.

Growth engine
~~~~~~~~~~~~~

The growth engine (``bsq_growth_engine``) loads a window into the vertex
plane and the cluster table, grows its clusters in steps until no cluster is
active, and hands the result to the peeler. The grow phase of every step runs
in a pipeline (``bsq_growth_pipe``), and the engine itself does the load, the
fusion phase and the control.

Load takes one item a cycle. The item's own plane word and one other (the
word below for a pair across layers, the other row pair's word otherwise)
are read in the cycle it is accepted, and in the next cycle the vertex is
written with a new
label (the engine counts labels up from 0 instead of waiting for the
allocation answer), so a defect or an erased vertex costs one cycle when the
table is ready. The later vertex of an isolated pair joins its partner's
cluster and both get g = ceil(w/2). Neither vertex of a pair is pushed onto
the frontier list: the earlier one carries ``pair_first`` and the later one
its partner direction in ``pair``. An erased vertex then queries the erasure
store for each candidate space edge (the answer comes two cycles later) and
unites each erased edge with the earlier vertex it reaches, or marks the
cluster as touching a boundary, which takes a few cycles an erased vertex.
With early load the items arrive spread over many rounds and the engine
simply waits for them. A ``load_abort_i`` pulse during load drops the window.
The engine then waits for every accepted table operation to answer (one find
whose answer comes last), clears the table and sweeps the plane, and reports
idle once the sweep is done.

Grow pipeline
^^^^^^^^^^^^^

A step starts with the number of entries in the frontier list
(``bsq_growth_frontier``), and the engine pops exactly that many into the
pipeline, one a cycle. Entries pushed during the phase stay in the list for
the next step. The pipeline stages are:

=====  ==================================================================
Stage  Work
=====  ==================================================================
A      neighbor slots and the four words (``bsq_growth_neighbors``), read
B      read data, fields extracted, newer writes forwarded
C      erasure queries, root lookup sent with the entry's tag
H1-H5  waiting for the root, which the table answers five cycles later
E      judged against its root, one action a cycle
W      plane write of the changed columns
=====  ==================================================================

An entry does not carry its words. The hold stages keep only what an entry
can change or must read at E: the state column of its own word (its g), the
label columns of the neighbors' row in each of its four words (one column
with 8-bit labels, two with 9-bit labels), the g of each neighbor, the slot
records and the root. The lookup label and the erasure queries are needed in
C alone and stay there. These columns are the only ones an entry writes, and
the write in stage W has a column enable per column, so the rest of the word
is never touched. Stage E raises g, absorbs an untouched neighbor (label,
table update of size and commit, push), appends a fusion entry for another
label or a boundary, and pushes the entry back unless every edge is
complete, exactly as in the grow-phase rule of the specification. The entry
leaves E in the cycle of its last action, and all of its changes are merged
into its held columns there and go out together.

Forwarding makes the pipeline give the results of one entry at a time. Stage
B takes the read data in two steps. A register file returns garbage in a
column written in the read cycle, so the write of that cycle is laid over the
read data first. The lookup label and the erasure flags come from this copy,
because they never change during growth. The write after the read cycle and
the entry leaving E at that moment are then forwarded into the held columns
and the neighbors' g, oldest first. When an entry leaves E, its columns go to
every younger entry in C to H5 whose words they meet, matched by bank,
address and column. The entry changes exactly one g (its own), so a
neighbor's g is forwarded by comparing the neighbor's word and lane with the
leaving entry's own word and lane, not by picking it out of the column. The
words of one entry lie in four different banks, so a leaving entry meets at
most one word of a younger entry. The hazard cases are:

* Two entries on one word, for example (t 5, y 8, x 2) and (t 5, y 8, x 3),
  both rewrite the state column. The younger one sees the older one's g in
  its own held copy and writes a column that holds both.
* An entry whose neighbor is an older entry of the same phase sees the
  raised g, so an edge between two growing vertices is completed exactly
  once.
* An entry that would absorb a vertex already taken by an older entry sees
  the older label instead and appends a fusion entry, which is what taking
  the entries in order gives.
* Two entries that absorb different lanes of one label column both keep the
  other's label, because the younger one holds the older one's column.
* An entry read in the cycle of a write to its own word gets its label and
  erasure flags from the write, not from the garbage the register file
  returns.

Roots come back in order, five or more cycles after the lookup (more when the
table goes round a longer parent chain). Each answer carries the tag of its
entry and lands on that entry wherever it is, normally in H5, so E judges
the entry from flops and the table's answer never runs into the evaluate
logic. E waits one cycle more when the answer comes late. The erasure
answers land the same way, two cycles after the query. No union happens in the grow phase, so the lookups see the forest as
it was at the start of the step. The table takes an attribute update from E
together with the lookup from C in one cycle.

An entry costs one cycle, including an entry that is dropped or pushed back.
More cycles come only from: an entry with more than one action (one cycle an
action, and one more when its last action is an absorb and it is also pushed
back, because the frontier takes one push a cycle), an entry with more than
one erasure query (one cycle a further query), a cluster-table go-round (the
first lookup of a label whose parent is not a root, about five cycles), and
the pipeline fill and drain at every step, about one cycle a stage.

Fusion phase and step boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fusion list sits in a one-port RAM behind ``bsq_ram_1p``, one entry a
word. The grow phase only writes it and the fusion phase only reads it, so
the one port is enough. Appends are stored one cycle after E makes them, and
the grow phase ends only when the last one is stored. The depth counts every
append, but an entry equal to one of the last four stored entries is not
stored again, because its union would find both labels already joined and
only cost the table a go-round. The fusion phase reads the list ahead into a
two-entry queue of flops, so a union a cycle is issued from flops, and a
boundary entry goes out as an attribute update.

An entry is a label and a code, with no separate kind field:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Entry
     - Code
   * - two labels
     - top code bits all ones, second label in the low bits
   * - boundary
     - as two labels, with the first label repeated
   * - intact pair
     - vertex code {t * 18 + y, x} of the pair vertex, at most 5,039
   * - width
     - 21 bits and 192 entries with 8-bit labels (three
       ``fakeram7_64x21``), 18 bits and 320 entries without the
       predecoder, where no pair entry exists (five ``fakeram_64x20``)

The grow phase never appends two equal labels, so a repeated label can mark
a boundary. The first entry of a step that reaches a pair still intact names
the pair vertex instead of the pair's label, and the pair is marked as no
longer intact as that entry is stored. Later entries of the step on the same
pair hold its label as usual, and by the time they are applied the pair has
been taken in. For a pair entry the fusion phase reads the neighborhood of
the vertex, takes the pair's label from the vertex and its partner from the
one neighbor under that label, issues the union and pushes both vertices,
the earlier first. That takes five cycles instead of one. The layer comes
back from t * 18 + y by a multiply with 911 and a shift by 14, which is exact
for every window layer.

After load, one find is issued, and its answer, which comes after every earlier operation, makes the
table's active count exact. After a fusion phase the next grow phase starts
at once instead: the first root answer of the step comes after every union,
so the active count is exact in that cycle. If no cluster is active the step
is dropped there (no entry can have written the plane yet, because the roots
it would need are all inactive) and growth ends, otherwise the step is
counted. Growth also ends when the frontier list is empty. A push past the
frontier capacity or an append past the fusion depth ends the window with reason 3, an allocation past the cluster capacity
with reason 2, and the table's oversize flag at the end of growth with
reason 3. The result goes to the peeler as a ``grown_t``.

Measured cycles
^^^^^^^^^^^^^^^

The growth testbench (``dv/unit/growth``, run by ``make test``) checks every
cluster's membership, parity, boundary flag, commit flag and size, every
vertex's label, g, pending bit and erasure flag, and the lost outcome against
the reference model. It also bounds the grow-phase cycles of every window
from the model's counts (entries, absorbs, fusion entries, erasure queries,
go-rounds and steps) and prints the figures below for 20 windows at d = 17,
C = B = 17, p = 0.5 % with the load items offered every cycle.

==================================================  ====================
Figure                                              Value
==================================================  ====================
load                                                1.00 cycles an item
grow phases, all entries, dropped last step incl.   2.41 cycles an entry
push-back window (mostly no action)                 1.22 cycles an entry
same, without 16 cycles of fill a step              1.00 cycles an entry
growth after load, mean of 20 windows               273 cycles
growth after load, worst of 20 windows              444 cycles
==================================================  ====================

The worst window (four steps, 200 entries, 66 absorbs, 39 fusion entries)
spends 363 of its 444 cycles in five grow phases (208 entries, the last step
dropped), 72 in the fusion phases and 7 at the step boundaries. The
per-phase counts come from the engine's own cycle report
(``+bsq_engine_cycles``). The extra hold stage H5 costs one cycle of fill a
step, and a pair entry of the fusion list takes five cycles instead of the
four it took when the entry held the pair's label. Without these two costs
the same 20 windows take 268 cycles on average and 437 at worst.

``make synth UNIT=bsq_growth_engine`` gives the figures below for the engine
with its frontier list, fusion list and hold stages, against a budget of
9,500 cells. The fusion list adds three ``fakeram7_64x21`` (3.9 kbit).

=====================================  ============
Module                                 Cells
=====================================  ============
engine (load, fusion phase, control)   30,558
grow pipeline                          52,748
frontier list                          1,521
neighbor slots, three instances        1,788
fusion list RAM wrapper                46
total                                  86,658
=====================================  ============

No path from one flop to another fails at 600 MHz at the slow corner before
placement. The 867 failing endpoints are output ports, timed against the
30 % of the period that the SDC leaves to the logic outside the unit: the
plane write data (768, at most -200 ps), the plane read address from the
load item (-273 ps), and the table and erasure requests of stage E. The
budget is missed by a factor of nine. The pipeline has 4,327 flops, most of
them the held label and state columns of the entries from B to W, and its
logic is mostly the forwarding into them and the bank crossbars of the plane
reads and writes. The engine's own cells were not broken down further. Its
load datapath works on whole 192-bit words.

Peeler
~~~~~~

The peeler has four parts. A scan (``bsq_peeler_scan``) reads the commit
layers of the plane one word a cycle in (t, y, x) order and finds the start
vertex of every committed cluster. A walker (``bsq_peeler_walk``) searches one
cluster breadth first and, at the same time, peels the cluster before it in
reverse visit order. The walker's plane words travel from read to write in a
hold (``bsq_peeler_hold``), and the visit order lives in the frontier RAM
(``bsq_peeler_order``). Edges leave in record order through a four-entry
queue, and the window ends with a done item that also starts the clear sweep.

The scan reads ahead of the walker. It takes the bank of its next word
whenever its two-word buffer has room and the write stage may not write that
word, so its read depends on flops only. The walker's step then waits for the
bank. Every lane with a live label (below the reserved codes) is looked up on
the peel find port, unless its label has been seen before. When a lane is
picked, every lane of the two buffered words with the same label is dropped
with it, so a word costs a cycle per label rather than per labelled vertex.
A flag per label remembers the labels and roots whose answer has come back,
and the first answer of a root queues that vertex as the cluster's start,
with the root, parity and size. Duplicate finds for a label still in flight
cost a find and are dropped by the flags. A single vertex with no defect is
not queued, because it has nothing to peel. The start queue holds eight
entries, and the scan keeps no more finds in flight than the queue has room
for, so an answer never finds the queue full. Every vertex of the commit
layers belongs to a committed cluster, so layers at and above C are not
scanned.

Every walker step takes five stages:

=============  ===========================================================
Stage          Work
=============  ===========================================================
select         pick the step and build its neighborhood (banks, addresses,
               slots) into the issue register
issue          read up to four banks, with enables and addresses from the
               issue register
capture        take the read words, with the write stage's copy of any word
               it may write, and pick the own lane and the six neighbor lanes
evaluate       decide children, marks, appends, lookups and the edge from the
               picked lanes
write          merge the marks and the pending flip into the held words,
               write them back and send the edge
=============  ===========================================================

Steps are selected in this order of priority: a search step of the current
cluster, the boundary edge of the cluster in reverse, a reverse step, the
next start. A short cluster (one odd vertex, or an even cluster of two, which
covers the untouched pair) is evaluated in one step that emits its boundary
or pair edge directly, and it is selected only after every edge ahead of it.
The search of a cluster may run while the cluster before it is peeled. The
next start may be selected in the cycle the finished search hands over to the
reverse pass, because a search sends no edges.

A search step adds a neighbor when its label is live, the edge is complete
and the label belongs to the cluster. The last test is needed because a
complete edge can join two clusters next to an untouched pair, whose growth
counts are set at load and never act on an edge. Labels equal to the root
pass at once, and other labels are looked up in a 16-entry label-to-root
cache that the scan's answers also fill. The root of the step is registered
in the capture stage, so the cache compare starts from flops. An added
neighbor gets the mark of its parent slot in the label field and goes onto
the visit order, at most four a step. A step with more children is committed
in part and selected again. A reverse step reads its own mark and pending
bit, emits the edge to its parent when pending and toggles the parent's
pending bit. The boundary vertex takes one extra toggle, and its edge goes
out in a step of its own ahead of the reverse pass.

A step that cannot finish goes back, and every younger step with it: when
the erasure ring must be asked about an edge between two flagged vertices
(up to six queries, one a cycle, answered two cycles later), when a label is
missing from the cache (one find), when it has more than four children, or
when the visit order has no room because the reverse pass still holds its
entries. The erasure answers and cache entries are kept, so the step
succeeds when it comes back. Both lookups sit in ``bsq_peeler_lookup``.

Every RAM port of the peeler is driven from registers. The plane read
address and enable come from the issue register, through the bank
multiplexer that gives the scan priority, and the read goes out whether or
not the step moves on, since an unused read does no harm. The plane write
data is the write-stage words with the step's marks and flip merged in, and
the merge decodes them from registers as well. The
visit order is written to the frontier RAM a cycle after its tail word
fills, and until then every lookup of that word hits the copy of the word
written last. The evaluate stage appends to the tail word in flops whether
or not the step commits, because the entries land beyond the tail. Only the
tail and the flush wait for the commit.

A step writes only words it read, and the plane has no write mask, so every
held copy of a word has to be current in every column. The select stage
marks the banks a step may write: every neighbor word of a search or reverse
step, and the own word of a start. Three rules then keep the copies current:

- A step waits in the issue stage while the write stage writes a word it
  would read, because the RAM returns nothing usable for it. The check uses
  the write enables decoded from the write stage, so a step that writes
  nothing costs no wait.
- The capture stage takes the write stage's merged copy of every word that
  step may write, changed or not. An unchanged copy equals what the plane
  holds. The selects come from flops, so the plane data passes only this
  multiplexer and the lane multiplexers before the capture register.
- The evaluate stage sees the step ahead, which is in the write stage by
  then, through a bypass: a neighbor that step marked is no longer live, and
  a pending bit of the own vertex that it flipped is flipped. Where the
  neighbors of the two steps meet is compared in the capture stage, so the
  bypass costs a few gates. When the step moves on, its held words take the
  merged copy of the step ahead in the same way.

With 9-bit labels (the build without the predecoder) the 144 label bits of
a row pair fill three columns. The labels of lanes 7 and 14 span two
columns, and the middle column holds lanes of both rows. A column write
carries every lane in it, so a held copy that missed a mark of the other row
would undo that mark. The rules above keep every copy current in all
columns, so this cannot happen, and a unit test checks it on every plane
write (below).

The visit order fills a tail word in flops that is written to the frontier
RAM when full. The search head and the reverse pass read from the tail word,
the word written last or a word they fetched, two cycles after asking. The
list is circular over the frontier capacity, and a search whose appends
would overwrite entries the reverse pass has not read waits for that pass to
end. The growth engine has already lost any window with a cluster larger
than the capacity.

Two unit tests run the peeler on planes preloaded from the model's state
after growth, with a cluster table stand-in, and check every edge of every
window in order against the model. Both also check every plane write of the
peel against a shadow copy of the plane: a write may change a label only
from a live value to a mark, change no growth count or erasure flag, and
flip at most one pending bit. The peel unit test (``dv/unit/peel``, built
from the engine testbench without the engine harness) covers the default
build. Its budget point gives the peel cycles of 20 windows at d = 17,
C = B = 17, p = 0.5 %, with 10 % random backpressure on the edge output and
a stand-in that answers after five cycles and five more per hop. The second
test (``dv/unit/peel_no_predecode``) runs windows of the build without the
predecoder at d = 17, with clusters along the last column and random
windows up to p = 2 %. It fails unless some straddling label was written
within four cycles of a write of the other row in a column they share.

==================================  ============  ============
Peel cycles (``make test``)         Worst         Mean
==================================  ============  ============
unit_peel, seed 1                   460           314
latency budget                      400
==================================  ============  ============

The worst window still misses the budget. In it (460 cycles, 190 steps) the
walker waits 15 cycles for a start and 49 for lookups, while the scan
spends 205 cycles without a read, so the walker sets the pace. Its steps are spaced by the latency of each search
level (a child is selected the cycle after its parent commits, and evaluated
three cycles later) and by steps that go back for a lookup.

Synthesis of the peeler as the top (``make synth UNIT=bsq_peeler``), at the
slow corner before placement, gives these cells:

==============================  ==========
Part                            Cells
==============================  ==========
peeler top (edge queue)         1,163
walker, own logic               7,888
word hold                       18,470
lookups                         3,213
visit order                     2,193
scan                            7,539
peeler                          40,466
cell budget                     5,000
==============================  ==========

The worst setup slack at 600 MHz is 161.9 ps, with no failing endpoint. The
worst paths run from the reverse-pass pointer through the visit-order lookup
and the neighborhood build into the issue register. The peeler is eight
times its cell budget. Most of it is the word hold: six whole plane words in
each of the evaluate and write stages, the forwarding multiplexers in front
of them and the lane picks. A step writes either label columns (search) or
the state column (reverse), so a hold of one kind per bank would need a
third fewer registers in the default build. That is not built yet.

Frame accumulator
~~~~~~~~~~~~~~~~~

The frame accumulator builds each record beat by beat into a two-entry output
queue. Its room is a register, so ``m_axis_tready`` only pops the queue and
never reaches the edge or lost handshakes. The header goes out with the first
item of the window, then edge entries two to a beat when the session's edge
list is on, then ceil(d/2) frame words and the status beat. The frame (17 x 17
flops), the 144-bit carry and the logical parity are flipped as edges arrive.
The descriptor of the engine window is read from the controller's register,
which holds from ``start`` to the retire. The unit itself can send a
lost-path record before the engine's first item, and once the engine header
is out the lost path waits for that record to retire. In the block both
descriptor inputs come from the same register, and the controller dispatches
nothing while the engine holds a window, so the two never overlap. A new
record starts only after the status beat of the previous one has been taken
and its window has retired. The status late bit is judged when the status beat
is first offered, while the retire, LAT_MAX, LAT_LAST, LATE_COUNT and the late
fault use the latency at the TLAST handshake. The retire follows one cycle
after that handshake with the basis, index, lost and late flags and the
latency, and the carry bits go to the store with it or before it.

Abandoned windows. The controller's ``abandon`` pulse closes the engine
window as lost with reason 5, whatever the engine reports at its end, as long
as the window's header has not left. The record then goes out as a normal
window-lost record (header of type 1 and a status beat, length 2) when the
engine's first item comes, and every item up to the end item is taken and
dropped. The frame accumulator raises the ring-guard fault, gives no carry
and retires the window as lost.

The engine reads the erasure ring until the peeler's end item, so a pulse in
the cycle that takes the end item, or later, is ignored and raises no fault.
A pulse that comes after the header has left but before the end item cuts the
record short. The held edge entry and every later item up to the end item are
dropped, no frame word follows, and the status beat carries the lost bit,
reason 5, zero edges and the length of what was sent. The header keeps type 0,
which the interface specification allows for this case only.

For example, at d = 17 with C = B = 17 and rounds every 24 cycles, the first
window of the other basis (layers 1 to 26) is ready at round 26 and its
erasure slot is needed again at round 43, 17 rounds or 408 cycles later. A
decode that is still growing then gives a two-beat lost record.

Registers
~~~~~~~~~

The register block decodes every access combinationally in the access phase,
so an access completes in its first cycle once the synchronized reset is
released. PREADY is low before that. A write that fails its checks (range,
read-only, unmapped address, partial strobe) gets PSLVERR and changes
nothing. Each counter is split into two 16-bit halves with registered
all-ones flags, so that no 32-bit carry chain is needed, and saturates.

Build options
-------------

Three defines in the build file lists set ``CfgDefault`` in ``bsq_pkg``.
Every build has its own file list, ``rtl/bsq_<build>.f``, and each is linted,
elaborated and simulated by the make targets.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Build
     - Define
     - What changes
   * - ``default``
     - none
     - predecoder, erasure ring and statistics counters present. 8-bit
       labels, 248 clusters, 512 frontier entries.
   * - ``no_predecode``
     - ``BSQ_NO_PREDECODE``
     - no predecoder, no pair marks. 9-bit labels, 496 clusters, 1,024
       frontier entries. Vertex words grow to 208 bits, parent words to 72
       bits (64 words) and attribute words to four entries (120 bits).
   * - ``no_erasure``
     - ``BSQ_NO_ERASURE``
     - no erasure ring. Erasure words of a syndrome
       packet are still parsed and then ignored, so no edge is erased.
   * - ``no_stats``
     - ``BSQ_NO_STATS``
     - counters 0x040 to 0x05C are left out and their addresses are
       unmapped. LATE_COUNT stays.

Reset and the clear sweep
-------------------------

``rst_n`` resets the control state of every unit asynchronously, and
``bsq_reset_sync`` releases the internal reset two cycles after ``rst_n``
rises. No logic relies on initial values. Data registers that are always
written before use and the RAM contents are not reset. Instead, the vertex
plane writes every word of its
six banks back to untouched in a sweep of 64 cycles, one address a cycle in
all banks at once. The first sweep starts with the reset release and raises
``init_done``. The ingress keeps ``s_axis_tready`` low and the controller
grants nothing until then. The same sweep runs after every window, started
by the peeler's ``done``, and the engine counts as busy until it ends, so a
window waiting behind it starts up to 64 cycles later. The growth engine
clears the cluster table at the start of each window. The event ring and the
frontier RAM are not cleared, because a slot is written by its round before
a load reads it and a list entry is pushed before it is read.

Memories and budget
-------------------

RAMs are reached only through ``bsq_ram_1p`` and ``bsq_ram_1r1w``, which
have a one-cycle read latency. With ``BSQ_ASAP7_MACROS`` defined the
one-port wrapper maps 256 x 64 onto ``fakeram_256x64`` and other shapes above
4,096 bits, or smaller ones when the client sets ``Macro``, onto banks of 64
words tiled from ``fakeram_64x20``, or from ``fakeram7_64x21`` where that
takes fewer tiles. The 1R1W wrapper
maps any shape above 4,096 bits onto 64-bit wide tiles of
``fakeregfile_64x64`` (up to 64 words) or ``fakeregfile_128x64`` (up to 128
words). Smaller shapes stay in flops unless the client sets ``Macro``. The
default build uses these memories:

.. list-table::
   :header-rows: 1
   :widths: 18 16 30 12 24

   * - Memory
     - Unit
     - Organization
     - kbit
     - ASAP7 mapping
   * - event ring
     - window store
     - 256 x 64, one port (240 words used)
     - 16
     - 1 x ``fakeram_256x64``
   * - erasure ring
     - window store
     - 3 banks of 64 x 64, 42 slots of 289 bits
     - 12
     - 3 x ``fakeregfile_64x64``
   * - vertex banks
     - vertex plane
     - 6 banks of 64 x 192
     - 72
     - 18 x ``fakeregfile_64x64``
   * - frontier list
     - vertex plane
     - 128 x 64 (512 entries)
     - 8
     - 1 x ``fakeregfile_128x64``
   * - cluster attributes
     - cluster table
     - 2 copies of 64 x 64
     - 8
     - 2 x ``fakeregfile_64x64``
   * - cluster parents
     - cluster table
     - 2 copies of 64 x 32
     - 8
     - 2 x ``fakeregfile_64x64``
   * - fusion list
     - growth engine
     - 192 x 21, one port
     - 3.9
     - 3 x ``fakeram7_64x21``

The macros add up to 28, or 131,008 bits (127.9 kbit) against the limit of
128 kbit. The build without the predecoder keeps a 320 x 18 fusion list in
five ``fakeram_64x20`` instead, because that build is not held to the area
limits. Without
the erasure ring this macro list is the one ``make synth`` reports for the
default build. The erasure ring has not been through a full-design
``make synth`` run yet.
The macros add up to 24, or 112 kbit against the limit of 128 kbit. The
cluster table's banks are under the wrapper's 4,096-bit threshold, so the
table asks the wrapper for macros explicitly (parameter ``Macro``), because
as flops they would cost more cells than the rest of the table.

Other state sits in flop arrays. The largest are the ingress beat buffer
(8 x 65 bits) and packet table (2 entries), the window queues (2 x 3 entries
of 96 bits), the
predecoder's two layer registers, the store's output layer, and the frame
accumulator's frame and carry.

The ``no_predecode`` build does not fit the budget. Its vertex banks take 24
``fakeregfile_64x64`` (96 kbit), and the parents and the attributes two
``fakeregfile_128x64`` each. Its frontier RAM is 256 x 64, a
shape the 1R1W wrapper has no macro for, so with ``BSQ_ASAP7_MACROS`` that
build does not elaborate. Counted as two ``fakeregfile_128x64``, the
frontier would bring the build to 160 kbit. ``make synth`` covers only the
default build, and the other builds are simulated with flop models only.
