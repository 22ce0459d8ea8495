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

1. The window store reads the window's words from its RAM one 64-bit word at
   a time as their rounds are stored (event words, with the carry of the
   previous window XORed into layer 0, and the data rows of the round's
   erasure bitmap).
2. The defect extractor (``bsq_defect_extractor``) turns those words into
   load items in (t, y, x) order: every defect and every vertex that touches
   an erased edge, with the erased slots of each.
3. The growth engine (``bsq_growth_engine``) writes each item's defect and
   erasure bits into the vertex plane (``bsq_vertex_plane``) and keeps it as
   a candidate. Two layers behind the load, its label stage hands each
   candidate to the predecoder (``bsq_predecoder``), which reads the plane
   through the neighborhood port, and gives it a pair code or a label in the
   cluster table (``bsq_uf_table``). The engine then grows the clusters over
   the frontier list until none is active.
4. The peeler (``bsq_peeler``) walks the label table in label order, searches
   and peels every committed cluster from its first label's vertex, emits the
   unclaimed pairs from the pair list, and sends the committed edges.
5. The frame accumulator (``bsq_frame_acc``) sends the record on
   ``m_axis``, flips the frame, the logical parity and the carry bits, sends
   the carry to the store as three words, and reports the retire of the
   window to the controller and the registers.

The vertex plane has one neighborhood read port and one field write port,
which the top gives to one client at a time: the predecoder reads during
load, the growth engine writes during load and reads and writes during
growth, and the peeler reads and writes during the peel. The top merges the
requests by valid and sends each answer back only to the client that asked,
by a three-cycle record of who asked. The testbench reads the engine's phase
(``engine_phase`` in ``bsq_decoder``, the growth engine's and the peeler's
phases ORed) to count cycles by phase.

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
the c nibbles above it. The shift is at most 30 nibbles, so it takes its
16-nibble step first and each later stage keeps only the nibbles that the
smaller steps can still reach.

The buffer holds ten beats in two banks of five, so each head is one small
multiplexer. ``s_axis_tready`` comes from a registered room flag and stays
low until the clear sweep after reset has ended. The flag counts the beats
that the decompressor pops in the same cycle, so a freed place takes a beat
in the next cycle.

The sequencer passes on one word a cycle, because the word port and the
erasure port each take one word a cycle and share one data register. A word
costs 8 to 68 bits, so at one beat a cycle the buffer is fullest when the
short codes of a round come first and its long codes after them. For
example, a d = 17 round with erasure whose first seven words are empty (8
bits each) and whose other eight use count 0 (68 bits each) is 600 bits, or
ten beats, long. Its first word is decoded two cycles after its first beat is
taken, because the begin step takes the cycle in between. The eighth word,
the first long one, frees the first beat nine cycles after it arrived, and by
then all ten beats are in.

Any other legal round fills the buffer less. After w words the pointer has
passed at least 2w nibbles, and beats arrive one a cycle only until the
packet ends. For a given number of words retired the buffer is therefore
fullest when those words are as short as possible and the rest use count 0.
Below d = 17 each basis also has zero-fill words, which take a cycle each
without a code, and the test shapes include them. Ten beats hold every such
shape at every distance (``unit_ingress``). Run on a copy of the buffer with
eight beats and the same room flag, the test sees TREADY low for up to two
cycles at d = 13, 15 and 17. With the earlier room flag, which ignored the
pops of the same cycle, eight beats gave up to nine.

Taking two short words a cycle out of the decompressor would not help. The
ports still take one word a cycle, so the extra words would wait in registers
of their own, and at the peak those hold as many bits as the beats they free.

The ingress relies on the store and the controller taking its words and round
events at once. The store drops its word ready for one cycle for each seam
carry word, three a retired window. Each such cycle holds the decompressor and
adds a beat to the backlog. The worst shapes fill all ten beats, so a window
that retires while such a round arrives can still drop TREADY. The depth does
not cover that case.

The kind bits and session values of a packet are latched with its first
beat, and its arrival time with its TLAST beat, each in one register. The
arrival register is held from the TLAST beat until the packet's end is
decoded, and the buffer takes no beat meanwhile. A packet's first beat
therefore never overwrites the values of a packet that the sequencer has not
started, and the buffer never holds two TLAST beats, so one beat position
replaces a TLAST bit per beat. The next packet waits only when rounds come
faster than one a period, because a round's end is decoded within a few tens
of cycles of its TLAST beat.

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
that word's share of the stabilizer values with a few XORs. The running raw
frame of the session basis (``raw_q``, 144 flops) takes the XOR of every
event word of that basis and of every readout share, and after the last
readout word it is the closed final layer. Its input is zero in every cycle
without a taken event or readout step, so the frame has no enable, and a
session start clears it. The raw observable of the session basis is folded
in the same way.

Round numbers count every stored round, the readout included, and carry on
across sessions. Every stored round writes all three words of each basis,
with zero beyond ceil((d+1)/8), and its arrival time is the cycle counter at
its TLAST handshake.

The raw frame stays in flops rather than in the event ring. Its update is a
read-modify-write of one word per event step, and through the ring's one
port that conflicts with the way the store holds a pending word. We
therefore keep it in flops, which the design rules allow for the running
stabilizer values of the session basis.
The store's word port has a ready, which drops for the cycle of each seam
carry word, and the ingress holds its word meanwhile.

=============================  ==========  ==========  ==========
``bsq_ingress``                Cells       Flops       Slack (ps)
=============================  ==========  ==========  ==========
before the area rework         8,418       993         279
eight beats                    7,487       916         163
ten beats (present design)     8,021       1,047       67
budget                         3,500       450
=============================  ==========  ==========  ==========

The figures are from ``make synth UNIT=bsq_ingress``. The two extra beats
cost 131 flops and about 530 cells, and the worst path is still the one from
the buffer's read address through a head and the decompressor's shift into the
raw frame. The unit is further over its budget than before. Of its cells the
buffer now takes 3,830, the decompressor 1,276 and the readout unit 408
(3,368, 1,204 and 408 with eight beats). The beat buffer alone is now 640
flops, and the raw frame 144, so the flop budget cannot be met with the beats
in flops. The buffer would need a register-file macro with the two head beats
in flops, and the SRAM is at its limit. We also tried one read address per bank, which takes the wrap
adder off the head path. It gained 19 ps of slack for about 220 more cells,
so we kept the shared address.

``unit_ingress`` sends rounds at one beat a cycle and one round a period,
which it checks as 600 cycles from first beat to first beat. At every odd d
from 3 to 17, with and without erasure, it sends every number of leading
short codes followed by count 0, with 0 to 15 extra nibbles spread over the
short codes (every fifth extra count below d = 15), and readouts of each such
shape. It then sends 40 sessions of random rounds whose counts favor 15 and
0. After the clear sweep no beat may wait with TVALID high and TREADY low,
and every word is checked against the testbench's own decoder. With eight
beats and the earlier room flag this part fails at d = 13.

Window store and erasure ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event words live in one single-port RAM of 256 words of 64 bits. Words 0
to 233 hold the rings (2 x 39 x 3, by basis, slot and word), and words 234 to
239 hold the seam carry of each basis. Carry writes win the port, ingress
writes come next, and a load read takes a cycle that neither uses. The
ingress word port has a ready for that reason: it drops for the cycle of each
carry word, so a retired window costs the ingress three cycles at most. We
kept that drop in this revision. The carry port has no ready, so taking
both words in one cycle needs a holding register of a whole word (67 flops
with its basis, index and valid), and the store is already above its flop
budget.

A load hands the extractor the words of its window one at a time, with valid
and ready (``store_word_t``), through a 64-bit output register. For each
layer the store sends event words 0 to ceil((d+1)/8) - 1, masked as they
enter the register to the frame rows up to d and the columns below
(d-1)/2. The register lets the extractor judge the next word (empty or not,
and whether it ends the layer) while it still scans the word before, and
that is what lets it drop empty words alongside its items. A RAM word that
finds the register full waits in the RAM output, which holds until the
store's next read, so the store reads one word a cycle as long as the
extractor takes one a cycle. A layer is read only once the controller
reports its round stored (``stored_round``), so an early-loaded window
simply waits between layers.

When the layer's round has erasure words, each event word k is followed by
one row word for every frame row y from 8k to 8k+7, up to d. A row word
carries data row y of the round in bits 0 to 16 and data row y-1 in bits 32
to 48, both in the frame of the window's basis (bit c is frame qubit
(r, c)), so the extractor needs no row of its own. Each data row takes two
reads of the erasure ring, and the row word is built in the output register
by moving the previous row up and writing the new one below it. Row 0 gets
an empty row above it, and frame row d gets an empty row below it without a
read. The first row word after event word k (k from 1) reads data row 8k-1
again into the low bits first, without sending it, because event word k has
passed through the register since. At d = 17 an erasure layer thus takes 3
event words, 17 data rows of two reads each, two repeated rows of two reads
and one empty row, 42 steps of at least a cycle each.

Whether a round has erasure words is a flag bit per slot in the erasure
ring. The store reads the flag of the next layer while it still sends the
current one, so a layer without erasure costs exactly its event words.
Layer 0 reads its flag in the start cycle. For the closed top layer of a
session the flag is taken as clear without a read, because the readout
carries no erasure. The edge word of the round (row 16 and column 16) is
read together with event word 0.

The carry words of a basis are written to its three spare words as the
frame accumulator sends them, and a flag per basis marks them as set. A
window that does not have an open bottom and is not the first of its basis
gets them XORed into layer 0. The store reads carry word k just ahead of
event word k, keeps it in the output register without sending it, and XORs
the event word into it as that word enters. The extractor therefore never
sees a carry word, and the ``carry`` bit of ``store_word_t`` stays 0. The
flag is cleared when a load of that basis completes rather than when layer
0 leaves, because a dropped early load must apply the carry again.

The store, the erasure ring and the extractor read the window's geometry
(basis, distance, layers, first round and slots) from the descriptor port
all through the load and the queries that follow it, because the window
controller holds its descriptor register from ``start`` until the window
retires. ``load_done`` is raised one cycle after the last read of the
window, and ``load_abort`` returns the store to idle and empties the output
register. ``erased`` reports whether any data row read since the last start
had an erased qubit.

Erasure ring layout
^^^^^^^^^^^^^^^^^^^

The erasure ring (``bsq_erasure_ring``) keeps the 289-bit data-qubit bitmap
of the last 42 rounds that carried a slot in three ``fakeregfile_64x64``
macros (12 kbit), one per bank, each with its own read and write address.
Rows and columns 0 to 15 of a slot form four tiles of 8 x 8 qubits, one word
each, in which qubit (8i + r, 8j + c) of tile (i, j) is bit 8r + c. A right
tile (j = 1) keeps its quarters (two rows each) swapped in pairs, so row r
sits at bit 8(r xor 2) + c. Slots 2p and 2p+1 form pair p with nine words:
the even slot's tiles are words 0 to 3 (word 2i + j), the odd slot's words 4
to 7, and word 8 is the edge word, whose low half belongs to the even slot
and high half to the odd one. A half holds row 16 (columns 0 to 15) in bits
0 to 15 and column 16 (rows 0 to 15) in bits 16 to 31. Word w of pair p sits
in bank w mod 3 at line 3p + w/3. Line 63 of bank 0 holds the flags of all
slots and line 63 of bank 1 their corners (row 16, column 16), one bit a
slot. For example, qubit (5, 11) of slot 7 lies in tile (0, 1) of the odd
slot, which is word 5 of pair 3, so it sits in bank 2 at line 10, bit 59.

Every write uses one data bus shared by the three banks, and each bank has
its own line and a mask of whole quarters. Ingress word k (k below 8)
carries rows 2k and 2k+1 and fills quarter k mod 4 of the left and the right
tile of tile row k/4, which sit in two different banks. The bus carries the
left half word in the quarters of k's parity and the right one in the
others, which is why the right tiles keep their quarters swapped. Column 16
of the first 16 rows is shifted into a 16-bit register as the words arrive
and goes into the edge half with row 16 (word 8). A round without erasure
words, the readout included, clears its four tiles in the two cycles after
its begin. The begin itself writes the slot's flag.

The edge word is shared by two slots, and a register-file read of a word in
the cycle it is written is undefined. We therefore never write it in halves.
The even slot's half waits in the tail register, and the odd slot writes the
whole word with the tail, once in the third cycle after its begin (the first
after an erasure begin) and again with its row 16. A read of the even half
takes the tail while it is pending and in every cycle that writes the edge
word. A corner write waits in a one-entry register for a cycle in which no
other write uses the bus and no query reads the corner line, and a read of
that slot's corner takes the register meanwhile.

Queries and layer reads
^^^^^^^^^^^^^^^^^^^^^^^

A point query (round, basis, frame row and column) is answered two cycles
later. Stage 0 maps the round to a slot from the first round and first
erasure slot on the descriptor port, and the qubit to its word and bit.
Stage 1 reads the word. In stage 2 the answer is a bank select and a bit
select after the register-file outputs, or the tail or corner register.
Another read of a word being written only happens to a window the ring
guard has abandoned, and such a query is answered 0 so that the answer is
at least defined.

The store's layer reads (flag, edge word and tiles) wait for a cycle without
a query and without a write to their bank, so every read lands through the
same bank select and bit select. A data row reads the left (X) or upper (Z)
tile first and keeps its eight bits, then reads the other tile and adds the
bit of the edge word, which the store read with event word 0. Row 16 reads
the corner line instead of tiles. Data rows are masked to columns below d,
because tiles keep stale rows of a longer distance. The second read of a
row is made only when the store's output register will be free as it
lands, because the ring's output is not held once a query reads the bank
again.

Results
^^^^^^^

The erasure ring testbench (``dv/unit/erasure_ring``) writes 3,000 rounds of
random and whole-row flags at distances 3 to 17, with readouts and slot
clears in between, and drives random values on the word port in every cycle
without a valid word. It reads about 840 rounds as the store does (flag,
edge word and every data row of a random basis, about 7,900 rows) and
compares them with the geometry of the reference model, and checks about
26,000 queries against the flags written, with queries in half of the
cycles so that they meet the writes of the edge word. The extractor
testbench below runs store and extractor together.

The figures are from ``make synth UNIT=bsq_window_store NUM_CORES=2``. The
slack is at the slow corner before placement, with 30 % of the period taken
outside the unit on every port.

=================================  ==========  ==========  ==========
``bsq_window_store``               Cells       Flops       Slack (ps)
=================================  ==========  ==========  ==========
before this revision               3,772       247         278.7
of which erasure ring              2,612
output register (now)              4,067       269         189.1
of which erasure ring              2,697
budget                             2,200       250
=================================  ==========  ==========  ==========

The store misses both budgets, and it is larger than before. The output
register adds 64 flops and its capture path (carry XOR, mask, row move),
and in exchange the extractor gives up its data rows, its carry XOR, its
mask and its copy of the geometry (see below). Store and extractor
together now take 5,397 cells and 381 flops, against 5,549 and 416 before.
The ring's code is unchanged, but it now maps the round of a query from the
descriptor port rather than from the store's flops. In the unit synthesis a
port arrives 30 % into the cycle, so the same logic is mapped for speed
with about 85 more cells (2,697 against 2,612 with the earlier ring code in
the same store). We tried a rewrite of the ring's row extraction (byte and
column selects) and one shared decoder for the flag and corner masks. Each
mapped to about 55 cells more than the present code, so neither was kept.
Reaching the budget needs a different storage arrangement for the ring,
which this revision does not attempt.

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

Queue. Each basis has a queue of three entries, with the head always in
entry 0, so its ready time drives ``cand_time`` straight from the flops.
An entry holds only the ready time and the lost state (22 bits). Only the
newest entry of a basis can be its final window, so one flag per basis
marks it. The first round, index and slots of the head come from the
cursor of its basis, which is the window that is dispatched next. The
cursor holds the first round, the index (15 bits, as in the record header),
the event and erasure slots and a flag for the first window of the basis.
It steps by the commit length at each dispatch and restarts with each
session. Two good windows of a basis may wait. The second is needed at a
session end, where a regular window that became ready two rounds before the
last can still wait when the final window of its basis becomes ready.
Inside the operating envelope no basis has more than those two windows
waiting.

A round event that makes a third good window of a basis is still taken in
its cycle. The oldest good window of that basis is marked lost with reason
6 and raises the ring-guard fault, and the new window goes into the third
entry. We drop the oldest window because it is the one that is already
late and the next to meet the ring guard, while the newer windows can
still make their bound. The lost window keeps its entry and ready time
until the lost path sends its record, and the next window of the basis
then decodes with a time boundary below, as after every lost window. Each
record needs its own ready time for the late bit, so the queue cannot
shrink lost windows to a count. A round event waits (``round_ready`` low)
only when its basis already has three windows waiting, which takes a lost
window whose record the busy engine or record sink holds back while two
more windows of its basis become ready. The ready term is decided from the
event flags, the session basis and registered state, because the ingress
holds the event in flops.

For example, at d = 5 with C = B = 2 and the engine held, X makes windows
at rounds 3, 5 and 7. The event of round 7 is taken at once, the X window
of round 3 goes out lost with reason 6 once the engine lets the lost path
run, and the X window of round 5 decodes with an open bottom.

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
window (the cursor's slot for the head, a commit length on for each entry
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
queues (three entries and a final flag per basis)          140
cursors (first flag, first round, index, two slots)        88
descriptor register                                        99
handshake and dispatch flags                               18
total                                                      461
=========================================================  =======

Results. The unit test (``dv/unit/window_ctrl``) runs the controller and the
scheduler against the window rules with a behavioral load model that reads
a layer only once its round is reported stored. It covers short and
one-round sessions, the session end at d = 17 with C = B = 17 for every
residue of the session length modulo 17 (34 to 50 rounds at one round per
600 cycles, where every session-basis final must be loaded early, and 51 to
67 rounds with a slow engine), tainted rounds, engine losses, the ring guard
on waiting and loading windows including the second waiting window of a
basis, abandon, windows lost to the queue, round events held by three
waiting windows, sessions that start while the previous one's windows
wait, resets and random sessions. A window lost to the queue must have had
the next two windows of its basis made while it waited, and a started
window must never have had two good windows behind it. One directed case
holds the engine at d = 5 with C = B = 2 until round 7 is taken. It checks
that no round event up to then waits, that window 0 of each basis goes out
with reason 6, that window 1 starts with an open bottom and that windows 2
to 7 are decoded. A copy of the controller that marks the second entry
instead of the head fails the test in its first sessions, on the check of
started windows. The store is not part of the test,
because its load interface changes in this revision, so the test does not
check layer data, carry or erasure bitmaps. Assertions in the controller
check the slot-based guard against the round difference and each taint flag
against the age of the last tainted round whenever a window is made.

Each unit was synthesized as the top with ``make synth UNIT=...``. The
first three rows were run on a copy of the tree whose file list held only
the package, the RAM wrappers and the two units, because the store and the
engine units did not build against the package of that time. The rows with
reason 6 and the scheduler's row were run in this tree (the scheduler's
figure is the same in both), and the whole-block row comes from ``make
synth``.

==========================================  ========  ========  ==========
``make synth UNIT=``                        Cells     Flops     Slack (ps)
==========================================  ========  ========  ==========
``bsq_window_ctrl``, before the rebuild     7,379     1,091     176
``bsq_window_ctrl``, after the rebuild      4,311     441       142
``bsq_window_ctrl``, after the area pass    3,776     417       201
``bsq_window_ctrl``, with reason 6          4,336     464       76
``bsq_basis_sched``, unchanged              80        2         845
both, after the area pass                   3,856     419
both, with reason 6                         4,416     466
both, in the whole block, with reason 6     4,463     466
budget for both                             3,000     400
==========================================  ========  ========  ==========

The flops are counted from the flop cells of the synthesis report. It has
464 for the controller against the 461 of the register table, because three
flops of the netlist carry no register name and we have not traced them.
The slack is at the slow corner before placement, with 30 % of the period
taken outside the unit on every port. The worst path of the controller runs
from the commit length of a round event through the layer of a new session
to the cursor slots. The path from the round event to ``round_ready``,
which gets only the 40 % of the period left between the two ports, is no
longer among the ten worst endpoints of the report.

The controller misses both budgets, by about 1,420 cells and 66 flops.
The third queue entry of each basis, which keeps a window lost to the
queue until its record leaves, costs 46 flops and about 560 cells, of
which the ready times and their shift multiplexers are most. Most of the
other cells are the arithmetic on the round event (window lengths,
countdowns, the slots of a new session) and the descriptor with its
dispatch multiplexers. Most of the flops are the descriptor register (99),
whose fields the interface specification gives every unit, the two cursors
(88) and the queues (140). The descriptor's session values (23 bits)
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

The predecoder (``bsq_predecoder``) is a client of the vertex plane's
neighborhood port. The growth engine hands it every load item of a layer
once the layer two above has been written to the plane (or the window's
last item has), in (t, y, x) order, and takes back one ``pd_item_t`` per
item in the same order. An item that is not a defect, or is erased, goes
straight through as ``PairNone``. For a defect that is not erased we read
its neighborhood and look at the defect bits of its Vertex slots. Boundary
slots play no part. When exactly one of them is a defect and that neighbor
is not erased, we read the neighbor's neighborhood too. The two are a pair
when the neighbor, in turn, has exactly one defect among its Vertex slots,
which then must be the first vertex. The answer names the partner's slot,
and the item is ``PairFirst`` when the partner comes later in (t, y, x)
order (slots 2, 3 and 5) and ``PairSecond`` otherwise (slots 0, 1 and 4).
A candidate therefore costs one port read when its own neighborhood rules
the pair out, and two reads otherwise. The test reads only defect and
erased bits, which the growth engine's label writes during the same load
leave alone, so the answers do not depend on the timing of those writes.

Items wait in a ring of five entries. An entry holds the item (22 bits)
and nothing else. A judged item is always a defect with no erased slot, so
its four erased-slot bits are free while it waits, and they hold its state
and, once the first answer has named one, the partner's slot:

===========  ======================================
Code         State
===========  ======================================
0110         waiting for its first read
0111         first read out
0sss         partner read out, partner in slot sss
1sss         answered as a pair with slot sss
1110         answered, no pair
===========  ======================================

Slot codes 6 and 7 name no slot, so the three states without a partner use
them. The output rebuilds the item's flags, which are known for a judged
item. Every cycle the port takes one read. A first answer that asks for a
partner read sends that read in the cycle it arrives, with the partner's
vertex worked out from the vertex and slot in the answer. Otherwise the
lowest entry waiting for its first read goes, and when none waits, the
first read of the item taken in that cycle. The partner read is chosen in
the last multiplexer before the port, so the answer does not pass through
the choice of the other reads.

The tag of a read is {epoch, entry}. An entry has at most one read out, so
its state tells whether an answer is its first or its partner answer, and
the tag needs no partner bit. That leaves three bits for the entry within
the four-bit port tag. The oldest entry leaves as soon as it is answered,
in the very cycle its last read returns. ``flush_i`` empties the ring and
flips the epoch, so that reads still in the port are dropped when they
return. The entries carry no reset, except their defect bits, which are
kept apart and cleared at reset and at a flush. Only a judged entry can ask
for a read, so a stale or power-up code never sends one.

As an example, take the items (3, 4, 2) and (4, 4, 2), two defects joined
by a time edge and with no other defect around them. The first read of
(3, 4, 2) leaves in the cycle the item is taken, returns three cycles later
and shows one defect neighbor, in slot 5. The partner read of (4, 4, 2)
leaves in that same cycle and shows one defect neighbor, in slot 4. So
(3, 4, 2) is answered ``PairFirst`` with partner slot 5, six cycles after
it was taken. Its partner is judged on its own with two reads of its own
and answered ``PairSecond`` with slot 4.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Dir
     - Use
   * - ``geom_valid_i``, ``geom_i``
     - in
     - window geometry (``vp_geom_t``), the basis is used
   * - ``flush_i``
     - in
     - drop every item and read in flight
   * - ``in_valid_i``, ``in_ready_o``, ``in_item_i``
     - in
     - load items (``load_item_t``)
   * - ``out_valid_o``, ``out_ready_i``, ``out_item_o``
     - out
     - answers (``pd_item_t``), one per item, in item order
   * - ``nbr_valid_o``, ``nbr_req_o``
     - out
     - neighborhood reads, at most one a cycle
   * - ``nbr_valid_i``, ``nbr_rsp_i``
     - in
     - neighborhood answers, three cycles after the read
   * - ``idle_o``
     - out
     - queue empty

``in_ready_o`` is the ring's room flag, a register. ``nbr_valid_o`` and ``nbr_req_o``
depend on ``in_valid_i`` and ``in_item_i`` in the same cycle, so the growth
engine must drive the items from flops. They also depend on ``nbr_rsp_i``
when a partner read leaves, and ``out_valid_o`` and ``out_item_o`` depend
on ``nbr_rsp_i`` in the cycle an answer arrives. The plane registers a
request before it uses it, so the path from answer to request ends there.

The ring and the port bound the rate. A candidate stays about four cycles
and a vertex with a partner to read about seven, and answers leave in
order, so an item with a partner read holds up the items behind it. Where
candidates are dense, an item costs up to two reads, and the port's one
read a cycle limits the rate to about 0.5. The unit test loads 20 windows
at d = 17 ahead of the predecoder and counts the cycles from the first item
to the last answer, with no backpressure (``make test``,
``unit_predecoder``):

=============================================  =====  ======  =====  ============
Predecoder                                     Items  Cycles  Reads  Items/cycle
=============================================  =====  ======  =====  ============
four entries with a state register, before     5,976  7,524   3,588  0.79
five entries, state in the erased-slot bits    5,976  7,097   3,588  0.84
=============================================  =====  ======  =====  ============

A probe in a copy of the testbench counted where the cycles go. In the
first row every lost cycle had an item offered and the queue full (1,466
cycles). A five-entry version that sent waiting first reads oldest first
took 7,087 cycles, and 1,010 full cycles remained. The state code saves the
three state flops of each entry, which pays for the fifth entry within the
flop budget. An eight-entry version, which would not fit the budget, still
took 6,711 cycles (0.89 items a cycle), because dense runs of candidates
ask for more than one read a cycle. Letting a full ring take an item in the
cycle its head leaves gave 6,901 cycles (0.87 items a cycle), but then
``in_ready_o`` follows ``out_ready_i``, which joins the label stage's answer
to its candidate read. That path became the worst of the whole block in
``make synth`` (+61.8 ps against +72.0 ps without it), so we keep the room
flag a register. One item a cycle needs
fewer reads as well as a deeper ring. The later vertex of a pair still
reads its own neighborhood and its partner's, because the earlier vertex's
answer is not kept, and keeping it would make the read count depend on
timing.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``make synth UNIT=bsq_predecoder``
     - Cells
     - Flops
     - Slack (ps)
   * - layer-based predecoder, before
     - 6,289
     - 907
     - 331.6
   * - partner read from the entry's state, before
     - 1,071
     - 109
     - 125.5
   * - four entries, before this revision
     - 987
     - 109
     - 229.1
   * - five entries, state in the erased-slot bits
     - 1,137
     - 119
     - 161.3
   * - budget
     - 1,200
     - 120
     - 0

The figures were taken before placement on the unit alone, with its ports
at 30 % of the period each. The last two rows come from ``make synth
UNIT=bsq_predecoder`` in this tree. With the partner read chosen first, as
before, the five-entry ring gave 1,271 cells and -16.4 ps, because the
entry's state then lay between the answer and the request. A version that
kept the defect bits in the entries and masked first reads to the entries
between head and tail took 1,192 cells, and 1,227 in the whole block. In
the whole block (``make synth``) the predecoder now counts 1,154 cells and
119 flops. The worst path runs from the answer's slots to ``nbr_req_o``.

Defect extractor
~~~~~~~~~~~~~~~~

The extractor takes the words of a window from the store and sends one load
item (``load_item_t``) for every vertex inside the d corner that is a defect
or touches an erased edge, in (t, y, x) order. It keeps one word, never a
layer, and it reads the next word ahead in the store's output register.

An event word of a layer without erasure goes into the word register. Every
cycle the first set bit is found, first the row that has one and then the
column in it, and sent as an item straight from the register, and the bit
is cleared once the engine takes it. Meanwhile the extractor looks at the
word in the store's output register. An empty word is dropped at once, and
a word with a set bit goes into the word register in the cycle its last bit
is taken, so a run of words costs one cycle an item as long as each word
leaves time to drop the empty words behind it.

The last item of a layer must carry ``layer_end``, so an item only goes out
once it is known to be the last or not. It is not the last when the word
register has another bit, or when the word ahead belongs to the same layer
and is not empty. It is the last when its word is the last of the layer,
when the words ahead have already passed the end of the layer, or when the
word ahead is the layer's last word and empty. Otherwise the item waits a
cycle while the empty word ahead is dropped. The look-ahead can run one
layer ahead of the items, but it stops at the last word of a layer that has
had no item so far, because that layer still owes its bare marker, which
goes out at its last vertex (t, d, (d-3)/2) with no flags.

For example, take a layer at d = 17 whose word 0 has two defects and whose
words 1 and 2 are empty. The word register takes word 0 while word 1 shows
in the output register. In the first cycle the first defect goes out and
word 1 is dropped. In the second cycle word 2 shows, empty and the last of
its layer, so the second defect goes out with ``layer_end`` and word 2 is
dropped with it. Word 0 of the next layer shows in the third cycle.

In a layer with erasure the event word stays in the register while the row
words arrive, one per frame row y. For each x, slots 0 to 3 have the data
qubits at columns j-1 and j (j = 2x + 2 - rho) of data rows y-1 and y, which
gives ``erased_slots``, and the vertex is a candidate when it is a defect or
one of them is erased. Every frame row takes at least a cycle. Here the last
item of the layer is only known once row d has been seen, so each item
waits in the pending register until the next candidate is found or row d is
done, and a layer without candidates ends with a bare marker. The pending
item also tells where the search in its row goes on. An early-load abort
drops the word, the row and the pending item.

The extractor also raises the DEFECTS counter event. An aborted early load
is loaded again later, so the count of a load must not be sent until the
load has completed. A 13-bit counter counts the defects the engine takes
until it takes the window's last item, and then counts down by one event a
cycle. The unit reports busy until the count is sent.

Results
^^^^^^^

The extractor testbench (``dv/unit/extractor``) runs the window store and the
extractor together. It writes rounds as the ingress does (event words of both
bases and, in some sessions, erasure words) at distances 3 to 17, loads about
1,500 windows of 1 to 35 layers, cold and early, aborts about 140 early
loads and loads them again, sends carry words and closes some tops, and
compares every item with the load items of the reference model. The engine
side stalls at random and erasure queries run in half of the cycles. After
each load it counts the DEFECTS events and compares them with the defects
among the model's items, and an aborted load must raise none. The last 40
windows are cold loads of 34 layers at d = 17 without erasure, with the
engine never stalling. Their rounds come from phenomenological noise in the
testbench (every data qubit and every measurement flips with p), 20 windows
at p = 0.5 % and 20 at p = 1 %. The cycles run from ``start`` to the last
item (``make JOBS=2 build/test/results/unit_extractor.result``, test log).

=======================================  ==========  =============  ==========
Cold load at d = 17, 34 layers           Items       Cycles, mean   Cycles, max
=======================================  ==========  =============  ==========
p = 0.5 %, before this revision          143         191            216
p = 0.5 %, now                           139         172            200
p = 1 %, before this revision            256         280            314
p = 1 %, now                             274         286            325
=======================================  ==========  =============  ==========

The target for a cold load is 150 cycles at d = 17, and the load still
misses it. The items alone need one cycle each. The rest is five or six
cycles from ``start`` to the first item, an idle cycle whenever a word runs
out of items while the word ahead is still empty, and an idle cycle for a
word that arrives after the word register has run dry, which is the larger
part. A variant that sent the first item of the word ahead straight from
the output register, without that idle cycle, gave 169 cycles for 144 items
at p = 0.5 %, but its path from the store's register through the search to
``word_ready`` failed timing by 259 ps in the unit synthesis, so it was not
kept. The p = 1 % windows hold more items than 150, so no design at one
item a cycle meets the target there. The item counts before and now differ
because the testbench's random stream follows the design's timing.

=================================  ==========  ==========  ==========
``bsq_defect_extractor``           Cells       Flops       Slack (ps)
=================================  ==========  ==========  ==========
before this revision               1,777       169         325.4
now                                1,330       112         85.2
budget                             1,200       120
=================================  ==========  ==========  ==========

The figures are from ``make synth UNIT=bsq_defect_extractor NUM_CORES=2``.
The extractor now meets its flop budget. Most of its flops are the word
register (64), the pending item (14) and the defect counter (13). It still
misses its cell budget. The worst path runs from the distance on the
descriptor port through the erasure candidates to ``word_ready``.

Vertex plane and list RAM
~~~~~~~~~~~~~~~~~~~~~~~~~

The vertex plane (``bsq_vertex_plane``) holds the fields of every vertex of
the window: an 8-bit label (9 bits in the build without the predecoder), g
(2 bits), the defect bit and the erased flag, 12 bits in all. Six banks of
64 words are indexed by (t mod 3, row-pair parity), and a word holds the
row pair p = y / 2 of one layer, 16 vertices, with vertex (y, x) in lane
8 * y[0] + x at bits 12 * lane up. Lane bits are {label, g, defect,
erased}, label at the top. Even banks hold five row pairs a layer quotient
(word q * 5 + p / 2) and odd ones four (word q * 4 + p / 2), for q = t / 3
up to 11, so 36 layers fit and the odd banks keep words 48 to 63 spare. The
quotient and residue of t come from a 64-entry constant table. Each bank is
one ``bsq_ram_1r1w`` of 64 x 192 bits (three ``fakeregfile_64x64``).

The six neighbors of vertex (t, y, x) lie in four words in four different
banks: its own word, the word of the other row pair that holds its far row
(p + 1 for odd y, p - 1 for even y), and its own row pair one layer below
and above. The space neighbors sit in the far row at columns x - 1 and x
when (y + basis) is odd and at x and x + 1 when it is even. A neighborhood
read therefore reads at most four banks in one cycle, and a write touches
at most the same four.

Neighborhood port
^^^^^^^^^^^^^^^^^

A client presents ``nbr_valid_i`` and ``nbr_req_i`` (vertex and tag) in
cycle c, and ``nbr_valid_o`` and ``nbr_rsp_o`` carry the answer in cycle
c + 3. The port takes a read every cycle and never stalls.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Work
   * - c
     - request into flops
   * - c + 1
     - banks and addresses of the four words from the registered request,
       bank reads, slot kinds and one-hot lane and residue selects into
       flops
   * - c + 2
     - lane picks by and-or, correction of the seven fields (center and six
       slots) with the writes that had not reached the banks at the read,
       answer into flops
   * - c + 3
     - answer on ``nbr_rsp_o``

The center row's lane is picked once for each residue, by one select over
the 32 lanes of the residue's two banks (parity, half, column), and the
center, below and above fields then take the lane of their residue. The far
rows lie in the other half of their words, so for each parity the half row
of the center's residue is picked first and then its two lanes. The bank
data thus pass one stage of and-or logic before the answer flops. A
geometry presented in cycle c + 1 is stored only at the end of that cycle,
so the request is still placed with the old one.

Slot kinds follow the specification's geometry: a space slot is Absent past
row 0 or row d, Boundary at a row end (``left`` set for slots 0 and 2), and
a time slot is Boundary below layer 0 of an open-bottom window and above the
last layer of an open-top one, Absent otherwise. The fields of a slot that
is not a Vertex are undefined.

Writes
^^^^^^

A write (``vp_wr_t``) sets the enabled fields of its vertex and the label of
every enabled neighbor slot that is a Vertex, all from one value. There is
no read before the write. The value goes into every lane of the banks
written, and the register file's bit mask picks the lanes and fields, so a
write is a single cycle of each bank it touches. A write is registered when
it is presented and reaches its banks in the next cycle, because its value
fans out to every lane of six banks, and from the input port that path
missed timing by 222 ps.

An answer reflects every write presented up to the cycle before it, so the
answer to a request presented in cycle c reflects the writes up to c + 2.
The bank read takes place in cycle c + 1 and sees the writes presented up
to c - 1. The pipeline keeps the last two writes (37 bits each) and takes
the one presented in the current cycle as well, and in cycle c + 2 it
corrects the seven fields with the writes of cycles c to c + 2. A write
hits a field when the distance between the two vertices, in layers, rows
and corner columns (2x + 2 - ((y + basis) mod 2)), equals the difference of
the field's offset and the write target's offset, because both vertices
lie in the window. For every field group (label, g, defect, erased) the
newest write that hits it wins. The write of cycle c reaches its bank in
cycle c + 1, the cycle of the read. A 1R1W register file then returns the
stored value in every bit the write mask leaves alone and undefined data
in the bits it sets, and the correction replaces exactly those bits. A
client still forwards its own results that it has not yet presented as
writes.

The plane depends on that behavior of the register file, and the flop model
in ``bsq_ram_1r1w`` keeps it: such a read returns X in the written bits only.
The plane and predecoder unit tests run on that model.

Label table and pair list
^^^^^^^^^^^^^^^^^^^^^^^^^

The label table and the pair list sit in words 48 to 63 of the three odd
banks. Entry number e is the label index, or 256 plus the pair index.
Entries with e[8:7] < 3 go to bank residue e[8:7], word 48 + e[6:3] and
label slot e[2:0]: the low byte of the entry in the label field of lane
e[2:0] and the high byte in lane e[2:0] + 8. Entries with e[8:7] = 3 go to
residue e[6], word 48 + e[5:2] and nibble slot e[1:0]: the entry's four
nibbles in the {g, defect, erased} bits of lanes 4 * e[1:0] to
4 * e[1:0] + 3. This keeps 512 entries in 576 slots with no divide, and an
aux write uses the same lane and field masks as a plane write.

``aux_ready_o`` is low during a sweep and while a write waits. A write is
taken into a one-entry buffer and reaches its bank in the cycle it is taken
when the plane does not write that bank, or later. A sweep drops a waiting
write, since it clears the table the write belongs to. A read is taken only
when no write waits and no neighborhood request was presented in the cycle
before, because that request holds the bank read port, and its entry leaves
on ``aux_rsp_o`` two cycles later. The growth engine writes the table during
load, and the peeler reads it during peel, between its neighborhood reads.

List RAM and sweep
^^^^^^^^^^^^^^^^^^

The list RAM is two banks of 64 x 64 bits (128 x 64 without the
predecoder), one ``bsq_ram_1r1w`` each with raw ports and the bit mask. The
growth engine uses them as its frontier list and the peeler as its search
list.

The sweep writes every word of all six banks to untouched (all-ones label,
g 0, no defect, not erased), including the spare words, in 64 cycles. It
runs after reset and on ``sweep_start_i``, and ``sweep_busy_o`` is high
meanwhile. ``init_done_o`` rises at the end of the first sweep and stays.
No read or write may be presented during a sweep.

.. list-table::
   :header-rows: 1
   :widths: 30 8 62

   * - Port
     - Dir
     - Use
   * - ``geom_valid_i``, ``geom_i``
     - in
     - window geometry (``vp_geom_t``), latched at window start with no
       read or write in that cycle
   * - ``nbr_valid_i``, ``nbr_req_i``
     - in
     - neighborhood read (``vp_nbr_req_t``), one a cycle
   * - ``nbr_valid_o``, ``nbr_rsp_o``
     - out
     - answer (``vp_nbr_rsp_t``), three cycles after the request
   * - ``wr_valid_i``, ``wr_i``
     - in
     - field write (``vp_wr_t``), one a cycle
   * - ``aux_valid_i``, ``aux_ready_o``, ``aux_req_i``
     - in
     - label table and pair list access (``vp_aux_req_t``)
   * - ``aux_rsp_valid_o``, ``aux_rsp_o``
     - out
     - read entry, two cycles after it is taken
   * - ``list_rd_en_i``, ``list_rd_addr_i``, ``list_rd_data_o``
     - in, out
     - list bank reads, data in the next cycle
   * - ``list_wr_en_i``, ``list_wr_addr_i``, ``list_wr_data_i``,
       ``list_wr_mask_i``
     - in
     - list bank writes by bit mask
   * - ``sweep_start_i``, ``sweep_busy_o``, ``init_done_o``
     - in, out
     - clear sweep

``aux_ready_o`` depends on ``aux_req_i`` in the same cycle and on the
neighborhood request of the cycle before.

Area and timing
^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - ``make synth UNIT=bsq_vertex_plane``
     - Cells
     - Flops
     - Slack (ps)
   * - two-client plane with whole-word ports, before
     - 6,404
     - 8
     - 823.2
   * - field writes and one neighborhood port, before
     - 8,333
     - 516
     - 152.6
   * - bank read a cycle after the request, two registered writes
     - 7,685
     - 382
     - 160.0
   * - word addresses from the center's word
     - 7,296
     - 382
     - 160.0
   * - this plane (center row picked per residue)
     - 7,159
     - 389
     - 134.3
   * - budget
     - 5,500
     - 650
     - 0

The plane misses its cell budget by 1,659 cells. Of the 7,159, the read
pipeline takes 3,864 (212 flops), the write and aux masks, the bank ports
and the write record 2,649 (177 flops), and the two blocks that place a
vertex in the banks 322 and 324. In the read pipeline the lane picks take
about 2,800 and-or terms (1,152 for the center row, 1,536 for the far rows
and about 100 for the role selects), and the correction with three writes
takes most of the remainder. Reading the banks a cycle after the request
removed the field flops and one of the three registered writes, and
working out the word addresses below and above from the center's word (one
stride of four or five words when the residue wraps) took about 100 cells
from each placing block.

Three other changes were measured and left out, because they cost cells in
this flow: picking the center's column in both halves of every bank with a
separate pick for the other far column (4,425 cells in the read pipeline
against 4,130), building each bank's write lanes from three enabled lane
sets instead of the four words (2,755 to 2,816 in the top), and six-bit
differences in the correction (7,296 to 7,401 in all). The figures were
taken before placement on the unit alone, with its ports at 30 % of the
period each, on a copy of the tree whose file list holds only the package,
the RAM wrappers, the plane and the predecoder, because the full file list
did not elaborate.

Cluster table
~~~~~~~~~~~~~

The cluster table (``bsq_uf_table``) is a union-find over the labels of one
window. Each label has a parent pointer, and each root has its attributes
(13-bit size, parity, boundary, commit). A root points at itself. The table
keeps them in three places:

==================  ======================================  ==================================
Store               Organization (default build)            Implementation
==================  ======================================  ==================================
lost flags          248 bits, one per usable label          flops (``bsq_uf_root_flags``)
parents             4 labels a word, 64 x 32 bits           2 copies, ``fakeregfile_64x64``
attributes          4 labels a word, 64 x 64 bits           2 copies, ``fakeregfile_64x64``
==================  ======================================  ==================================

A lost flag is set when its label loses a union, and ``clear`` clears every
flag for the next window, so a label is a root when its flag is clear.

Label L sits in word L mod 64, slot L / 64 (word L mod 128 with 9-bit
labels), so labels 0 to 63 lie in 64 different words. Neighbouring clusters
get nearby labels, because labels are given in load order, and the
operations of one stretch of the fusion list then hardly ever share a word.

Every operation has two lanes. Lane a reads parent and attribute copy 0 and
lane b copy 1, and every write goes to both copies, so the two copies always
hold the same words. A merge puts one operand on each lane, a find uses one
or both, an update uses lane b and can share the cycle with a find on lane a.

Every operation goes through the same four stages:

=======  ================================================================
Stage    Work
=======  ================================================================
0        issue, read the parent word of each lane's label
1        pick the parent P out of the word, read the attribute word of P
2        pick the attributes of P, read the lost flag of P, decide whether
         each lane is finished
3        execute in order: answer, union, update, allocation, compression
=======  ================================================================

A lane is finished when its parent P is a root. The root is P, and its
attributes are the ones read. A label that is itself a root gives P = label.
If P is not a root, the operation goes round again with P as the new label.
It issues again in stage 0 in the same cycle, so a go-round costs 3 cycles.
The two operations behind it in stages 1 and 2 are then turned into ghosts.
A ghost does nothing and issues again unchanged from stage 3, right behind
the operation that went round, so answers still come back in acceptance
order. The table takes no new request in the cycle of a go-round or while a
ghost is in stage 2 or 3. Stage 2 makes the decision and keeps it in flops,
so both the go-round in stage 3 and the ready of the cycle before it come
from flops.

Writes set one label of a word through the register files' bit mask: the
data is the value repeated in the four slots, and the mask picks the slot.
Stage 3 puts its writes into flops, and the register files take them from
there a cycle later, so the mask pins are driven by flops (the masks fan out
to 32 pins of two macros, and a gate driving them from the union decision
missed the clock by 200 ps before placement). We keep each write for one
more cycle after that, as the old write. A read then needs these corrections:

* A parent read meets the old write when both are in the same word in the
  same cycle. The register file returns an undefined word then. If the write
  is to the lane's own label, the lane takes the written value. Otherwise
  the lane carries its own label on as its parent and goes round to read it
  again.
* A parent read does not see the write made in the cycle after it. The lane
  takes that value when the write is to its own label. Parent writes made
  later need no correction, because a label that lost a union is caught by
  its lost flag or moves to the survivor (below), and a compression only
  points a label at one of its ancestors.
* Attribute reads in stage 1 are corrected in the same two ways, and stage 3
  takes the attributes written in the cycle before it, so every operation
  executes with the effect of every operation ahead of it.

For example, the merges (0, 1), (2, 3) and (0, 2) on three successive cycles
read different words, and the third takes the attributes of root 0 and root
2 from the writes of the first two (the first in stage 2, the second in
stage 3). Labels 0, 64 and 128 share word 0. A merge (0, 64) writes the
parent of 64 in its stage 3, and the register file takes it four cycles after
the merge was accepted. A find of 64 issued in that cycle takes its new parent
from the write, and a find of 128 issued then goes round once.

A merge of two roots writes the parent of the loser and the attributes of
the winner. Union is by size, the smaller root label winning a tie, with
parity XOR, boundary and commit OR and the sizes added. The loser's lost flag
is set from its parent write while that write waits in its flops, so stage 2
sees the flag from the second cycle after the union. For the two cycles
before that, stage 2 compares P with the union itself. A lane whose P lost
the union executing in stage 3 in the same cycle moves on to the winner, and
stage 3 then takes the merged attributes from the attribute write as usual.
A lane whose P lost the union of the cycle before moves on to the label of
the attribute write in flight, which is that union's winner, and takes the
write's value, which is the merged attributes. Such a lane is finished, so a
merge whose operand lost one of the two unions right ahead of it runs at one
a cycle. For example, the merges (4, 5), (6, 7) and (5, 7) on successive
cycles, with clusters of one label each, make 5 and 7 the losers, because the
smaller label wins a tie. The third merge is in stage 2 when the second
executes, so it moves from 5 to 4 as the loser of the union of the cycle
before, and from 7 to 6 as the loser of the union in stage 3, and unites 4
and 6 without going round.

The lost flags cover the usable labels only (248 in the default build). A
lookup decodes its label as two halves of four bits and ORs the flags whose
two decode lines are both high, and a write uses the same decode. That is
smaller in ASAP7 than a 248-to-1 multiplexer per lookup and a full write
decoder.

We looked at keeping the root flag in the spare upper 32 bits of the parent
words, or marking a root by a parent that points at itself, so that the
flops would go. Neither keeps up with one union a cycle. The flag of P is
needed in the same pass as the parent read of the lane's label, and the two
parent copies already serve the two lanes' parent reads in every cycle, so a
read of the word of P would need two more read ports. Keeping the mark in the
attribute slot of P instead (a size of zero for a label that lost) needs two
attribute writes in every union, the winner's attributes and the loser's
mark, to two different words, while each copy has one write port. A trial
that held the loser marks in a list of four and wrote them when the
attribute port was free failed the full-rate lists of the unit testbench,
because back-to-back unions leave the port no free cycle, so the list filled
and the merges had to wait. The flags therefore stay in flops.

An allocation writes the self pointer and the attributes in stage 3, and its
lost flag is already clear. A request that names a label still being
allocated ahead of it would read the parent before the self pointer is
written, so stage 1 compares each label with the allocations in stages 2 and
3 and takes such a label as its own parent. A merge right behind the
allocations of its two labels therefore runs at full rate.

Path compression: every lane carries its original label. When an operation
finishes after a go-round, stage 3 points the original label of lane a (or
of lane b, when lane a did not go round) straight at the root. A merge of
two labels of the same cluster compresses in the same way. A union needs the
parent port for the loser, and a find whose two lanes both went round can
write only one of them, so the compression left over is held in one register
and written in the next cycle in which the parent port is free. A newer
left-over replaces a held one that has not been written yet. The held root
may lose a union while it waits, which does no harm, because any ancestor of
a label is a valid parent for it.

The ports keep their list and request and response types. All readies are
one flop-driven signal, independent of every valid, so the engine must offer
one kind of request a cycle (alloc, merge, find, update or peel find), or an
update together with a find on lane 0 alone. The table asserts this. The
request label goes to the register file address and into flops and meets
no comparator in the cycle it arrives. Answer fields are loaded in every
cycle and hold their value only in the cycle of their valid, which is how
the growth engine and the peeler read them.

====================  =========================================================
Port                  Timing
====================  =========================================================
all readies           low in the cycle of a go-round and while a ghost is in
                      stage 2 or 3
answers               4 cycles after acceptance, plus 3 a go-round, in order,
                      with no ready
merge                 one a cycle when both labels are roots, fresh labels or
                      losers of the two unions right ahead, and no read meets
                      a write to another label of its word
find, peel find       one a cycle when each label is a root or points at one,
                      with the same condition on words
update                applied to the label's root, before a find of the same
                      cycle, one a cycle beside the finds, size added 0 to 3
active count          number of odd roots off the boundary, updated by the
                      execute stage, in step with the answers
oversize              set when a root grows past the frontier capacity
clear                 one cycle with the table idle and no request
====================  =========================================================

A read that meets a write to another label of its word costs one go-round.
The word condition holds whenever the labels of the operations in flight
differ from each other's by less than 64 (128 with 9-bit labels), so that
stretches of the fusion list and of the grow phase run at one a cycle. In
the grow phase there are no unions, and the first find of each label that
walks compresses it. In the fusion phase a label that itself lost a union
reads its new parent, the winner, and needs no go-round. A label whose parent
lost a union three or more cycles earlier finds the parent's lost flag and
goes round once, and the compression of that operation keeps the next
operations on the same label from going round again. The capacity is 248 labels in the default build, because
the top eight label codes are reserved for the untouched mark and the peel
marks. An allocation past it answers with the full flag and writes nothing.

The unit testbench (``dv/unit/uf_table``) checks every answer and the active
count against a behavioural union-find. It runs back-to-back merges of roots
in different words and of neighbouring roots whose survivors merge again at
once, merges of the losers of the two unions right ahead (the example
above), merges right behind allocations, a grow phase of finds and absorbs,
and merges that pair up all 248 labels at capacity, each list checked to be taken
one request a cycle with every merge answering exactly 4 cycles after
acceptance. It also walks chains of three to five hops and checks that the
second find of a label takes 4 cycles, runs updates and finds right behind the
merges that move their roots, runs operations on labels 64 apart that share
words, clears between windows, and allocates one past the capacity. Random
windows run on wide and hot label sets and on labels that share words, with
sizes added 0 to 3. The register file model returns X for a word read in the
cycle it is written, so a missing go-round shows up as a wrong answer. The
testbench also counts the pipeline cases it reached (forwards, collisions,
fresh labels, moves to a survivor, compressions and held compressions) and
fails when one of them stays below its floor. The same testbench runs with
9-bit labels and 496 clusters as ``dv/unit/uf_table_wide``. The formal
harness and its properties are described in *Cluster table proofs*.

The testbench prints the go-rounds of its random windows. The seed is fixed,
so the request streams of two versions agree until their timing first
differs. These are the counts of
``make build/test/results/unit_uf_table.result``:

==========================================  ==========  =========  ======================  ===================
Table                                       Operations  Go-rounds  Finds and updates       Merges
==========================================  ==========  =========  ======================  ===================
root flags set by stage 3                   64,257      1,005      672 of 44,273 (1.5 %)   333 of 12,819 (2.6 %)
lost flags, moves, compressing merges       64,928      769        531 of 44,649 (1.2 %)   238 of 12,943 (1.8 %)
and held compressions                       65,151      623        432 of 44,798 (1.0 %)   191 of 12,960 (1.5 %)
==========================================  ==========  =========  ======================  ===================

The wide build (``make build/test/results/unit_uf_table_wide.result``) went
from 870 go-rounds in 67,245 operations to 510 in 68,094. Allocations never
go round and are counted in the operations only.

The growth engine feels this in its fusion phase. Summed over the cases of
``make build/test/results/unit_growth.result``, which prints the cycles and
entries of every phase, the fusion phase took 7,986 cycles for 3,135 entries
with the table before this change and 4,747 cycles for the same entries
after it. The sums include the fill and drain of each case, so they are not
the sustained rate.

Synthesis of the table as the top (``make synth UNIT=bsq_uf_table``), at the
slow corner before placement with 30 % of the period outside the unit on
every port, gives these figures:

==============================================  =======  =======  ============
``make synth UNIT=bsq_uf_table``                Cells    Flops    Slack (ps)
==============================================  =======  =======  ============
five-stage table, whole-word writes             6,499    1,132    616.4
four-stage table, root flags set by stage 3     4,548    690      472.0
lost flags, moves, compressing merges           4,431    677      711.9
and held compressions                           4,624    694      785.6
and answer fields without load enable           4,369    694      792.8
budget                                          3,000    450
==============================================  =======  =======  ============

The table misses its cell and flop budgets. The lost flags alone take 1,630
cells (248 flops, the write decode and two lookups of 248 flags), and the
rest of the table holds 446 flops: 54-bit operations in three stages, both
lanes' parents and attributes, the write and old-write registers, the held
compression and the answers. Setting the flags from the loser write in
flight, a cycle after the union, took the union decision off the flag
inputs, which had been the worst path. The worst path now runs from the
attribute write label through the stage 3 correction into the parent write
registers. The four-stage row was measured again in this revision's flow
before the change (the earlier measurement gave 4,693 cells and 466.4 ps).
The last row is the committed table. The same logic before a rename of the
held-compression signals gave 4,366 cells and 770.1 ps, which shows how far
these figures move between runs of equal logic.

Growth engine
~~~~~~~~~~~~~

The growth engine (``bsq_growth_engine``) loads a window into the vertex
plane, labels its vertices two layers behind the load, grows the clusters in
steps until no cluster is active, and hands the result to the peeler. It
holds no plane word anywhere. Every plane access goes through the plane's
neighborhood port and field writes, so the engine keeps only entries of a
vertex index and a label, and the fields of the one neighborhood it is
evaluating. The work is split over five submodules:

=========================  =====================================================
Module                     Work
=========================  =====================================================
``bsq_growth_engine``      load register, phase control, port sharing, result
``bsq_growth_label``       predecoder hand-off, pair codes, labels, row buffer
``bsq_growth_list``        packed list on one or two banks, used twice
``bsq_growth_grow``        grow phase, one frontier entry a cycle
``bsq_growth_fuse``        fusion phase, one fusion-list entry a cycle
``bsq_growth_pkg``         vertex index arithmetic and list sizes
=========================  =====================================================

A vertex index is {t * 18 + y, x}, 13 bits, so every neighbor is a constant
offset away (8 rows up or down plus the row parity's column step, or 144 for
the layers below and above). The layer comes back from the row with a
multiply by 911 and a shift by 14, which is exact for every row of a window.
A list entry is a label and an index, 21 bits with 8-bit labels, so a 64-bit
word holds three of them, and 22 bits (two a word) without the predecoder.

Load and labels
^^^^^^^^^^^^^^^

The load register takes one ``load_item_t`` a cycle. A vertex that is a
defect or touches an erased edge is written to the plane (defect and erased
bits) and appended as a candidate to the fusion list, which is idle during
load. Bare markers only count layers. The label stage has the write port
first, so a load write waits a cycle when both fall together.

The label stage reads the candidates back in order and hands a candidate of
layer t to the predecoder once layer t + 2 has ended or the window's last
item has been written. The answers come back in order, and each one is
decided in the cycle it arrives. A pair vertex gets the pair code of its
partner's slot and g = ceil(w/2) in one write, and the first vertex of a pair
goes on the pair list through the aux port. Any other vertex takes the label
of its erased up-neighbor (slot 0 first) or a new label. The new label is
counted by the engine and allocated in the cluster table, and its first
vertex goes into the label table. An inherited label is an update of size 1,
parity and commit, followed by a union when both up-neighbors are erased and
carry different labels. An erased boundary edge in slots 0 to 3 sets the
boundary flag. The labelled vertex is then pushed onto the frontier list.

The decision is registered into an act stage, which sends the plane write
and the frontier push in its first cycle and the table request and the aux
write as soon as their ports take them. The next answer is decided in the
cycle the act stage finishes, so with ready ports we label one vertex a
cycle. A vertex stays a second cycle only when it needs a union, because the
table takes one request a cycle, or when a port is busy.

The labels of erased vertices of the row above are kept in a row buffer of
eight labels, because the predecoder owns the plane's read side during load.
A vertex's own label waits as the pending label and goes into the buffer when
the next vertex is decided. With odd row parity the next vertex of the same
row still needs the old entry at the column just decided, which is why the
write waits. The first vertex of a new row reads the pending label through a
bypass, so the buffer then holds the whole row above. As an example, with
row parity 1 the erased vertices (t 3, y 6, x 2) and (t 3, y 6, x 3) both read
column 2 of row 5, and the label of x 2 reaches column 2 only when x 3 is
decided.

An early-load abort clears the stage. An aux write the plane has not taken
yet is kept in the act registers until it goes, and no vertex is decided
meanwhile. The stale entry is harmless, because the next window writes every
label it uses before the peel.

``dv/unit/growth_load`` runs the windows of ``dv/unit/growth`` with a
predecoder stand-in that can answer every cycle. With ready ports it fails a
window in which answers wait more cycles than the label stage's unions plus
the cycles in which the cluster table takes no request.
It also prints the load items, candidates and label stalls of each window.
The figures below are the load and label cycles of the window at d = 17 and
p = 1 % with ready ports (``random d=17 k=0``), from
``make build/test/results/unit_growth.result`` and
``make build/test/results/unit_growth_load.result``:

===============================================  ======  =====
Run                                              Before  After
===============================================  ======  =====
``unit_growth`` (an answer every other cycle)    396     277
``unit_growth_load`` (an answer every cycle)     275     248
===============================================  ======  =====

The before figure of ``unit_growth_load`` comes from a copy of the design
with the earlier label stage, which this test fails in 35 windows (the d = 17
window above has 122 label stalls).

The cold-load budget is 150 cycles, and it is missed. The labels are no
longer the limit. That window has 122 candidates and no answer waited in it,
but every candidate needs a load write and a label write, and both go
through the plane's one write port, so load and labels cannot take fewer
than 244 cycles.

Packed lists
^^^^^^^^^^^^

``bsq_growth_list`` keeps a circular list of packed entries. A push group has
up to seven inputs (an entry's own pushback and six absorbed neighbors, of
which at most six are valid). Each valid input has a place in the group,
given by the client or counted by the list, and goes to slot
offset + place, where the offset is the tail lane plus the number of
buffered entries. Slots 0 to 2 are the lanes of the tail word and slots 3 to
5 those of the next word, which lies in the other bank, so a group is
written in one cycle as at most two masked words. Because no input is placed
ahead of an earlier one, input i can only reach slots 0 to i + 2, and we
build only those selections. Places past the last slot go to a buffer of two
entries. The buffer is only ever non-empty when the tail is at lane 0, so a
group of six always fits with three entries a word. A group joins the buffer
only while every entry already in it fits the current cycle, so the buffer
never holds entries of two groups. It keeps their vertex indices and one
label.

The reader delivers one entry a cycle from its head to a limit set at the
start of a phase, and reads the next word in the cycle it delivers the last
lane of the current one. A register file holds its output until the next
read, so no word is copied into flops. For each bank the reader keeps the
address of its last read and which lanes of that output are still good. A
lane stops being good when it is written, because the output still shows
the old value. A read that meets a write to the same word goes ahead,
because the register file returns garbage only in the written lanes, and
those lanes are marked as not good. The word is read again only if the
reader comes to one of them. In the frontier list this happens in the word
where the previous step's entries end, and the reader never needs those
lanes there. The reader can be rewound to the oldest entry not yet
evaluated. The fusion list is built with ``Live`` set, so its limit is
always the tail. The candidates are then read while the load writes them,
and in the fusion phase the tail stands still, because the list takes no
appends then.

==============  ============================  ===================================
Instance        Storage                       Use
==============  ============================  ===================================
``u_frontier``  the plane's two list banks    frontier list, 384 entries
                                              (1,024 without the predecoder)
``u_fusion``    ``fakeregfile_64x64``         candidates during load, fusion list
==============  ============================  ===================================

The frontier capacity is the smaller of ``frontier_depth`` and what the
banks hold, which is ``frontier_depth`` in both builds (64 words a bank at
three entries a word, 256 words a bank at two without the predecoder). The
list positions carry one word bit more than the banks need, so a list that
holds all 384 entries at the start of a step is not taken for an empty one,
and the same goes for a fusion list of 192 appends. The bit also keeps the
count right for 382 or 383 entries, when the tail has come round to the word
of the oldest entry at a lower lane. A
grow entry is lost (reason 3) when the entries not yet taken plus the pushes
so far would pass it, counted as the model counts them, one entry at a time.
Appends past ``fusion_depth`` lose the window the same way. A window whose
oldest candidate waits for layers that cannot be loaded because the
candidates fill the fusion list (more than 189 in hand) is lost with reason 3
too.

``make synth UNIT=bsq_growth_engine`` gives the figures below for the two
lists and the label stage, read from the hierarchy of the synthesis report,
before and after this pass. Most of a list's cells select the write data,
six lanes of 21 bits from up to seven inputs, and buffer the 64-bit masks of
the register-file ports.

==================  ============  ============  ===========  ===========
Module              Cells before  Flops before  Cells after  Flops after
==================  ============  ============  ===========  ===========
frontier list       3,165         118           1,883        116
fusion list         1,882         107           1,186        94
label stage         1,707         206           1,407        140
all three           6,754         431           4,476        350
==================  ============  ============  ===========  ===========

Grow phase
^^^^^^^^^^

An entry taken from the frontier list issues its find at once and goes into
one of five entry slots, which hold its vertex until it is evaluated. One
converter turns list indices into vertices for both phases, and one turns
the responses' vertices back into indices. Its
neighborhood read leaves from the slot at least a cycle after the find, so
that the table's answer (4 cycles) and the plane's response (3 cycles) arrive
together when no go-round intervenes. The answers are written into the slots
in order as they come:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
R      list word read, lane picked into the reader's output
F0     find of the entry's label on lane 0, vertex from the index into a slot
F1     neighborhood read of the oldest slot not yet read
E      fields arrive, root from the slot or from the answer of this cycle:
       forwarding, weights, completion, absorbs, appends
W      one plane write (absorbed labels by slot mask, the center's g), pushes,
       size updates, appends
=====  ===========================================================================

The plane corrects a response for every write presented up to the cycle
before it, so the only write an entry at E has not seen is the one of the
entry at W. E therefore forwards that entry's results by the offset between
the two centers: a slot of E whose vertex is W's center takes W's new g, and
a slot whose vertex W has just absorbed takes W's root as its label. The
offsets are compared as constants for each pair of slots and row parities,
so no neighbor index is formed for the comparison. Together with the plane's
correction, every entry is evaluated with the effect of every earlier entry,
as one at a time. As an example, the entries (t 2, y 4, x 0) and
(t 2, y 4, x 1) evaluated in consecutive cycles both touch (t 2, y 5, x 0)
when the row parity is 0: if the first absorbs it, the second sees the
first's root on that slot and appends a fusion entry instead of a second
absorb.

An entry that cannot be finished at E is turned back, and the slots are read
again from it onwards in the next cycle. The entry keeps its answer and no
find is repeated, so a turn-back costs 4 cycles and the frontier list is
never rewound. An entry is turned back when its root has not come (the table
went round), when the write stage is still busy, or when it has space edges
between two erased-flag vertices or from an erased-flag vertex to the
boundary. In the last case the engine issues one erasure query a cycle, and
the entry's read waits while more than one query is left, so that it comes
back after the last answer (two cycles after its query). Finds of new entries
go on while an entry is turned back, up to the five slots.

The write stage counts the places of its pushes from its absorb mask and
hands the list one label and the vertex indices, without gating them, since
the valids say which ones count. It sends the first appends of its mask, as
many as a list word holds (three a cycle), and keeps the rest for the next
cycle. It puts an entry's size update into a queue of four slots, one
slot an entry. A slot holds up to 7 and goes to the table in steps of at most
3, one a cycle, and an entry whose root is that of the last slot adds to it
while the sum fits. The write stage is busy only while the queue is full or
an entry has more appends than one list word holds. Even
clusters are pushed back without a write and boundary clusters are dropped.
No unit reads a size during the grow phase, so the queue may still drain
while the fusion phase starts, and the fusion phase sends nothing to the
table until it is empty.

Fusion phase
^^^^^^^^^^^^

A fusion entry is the entry's root and the index of the vertex whose edge was
completed, or an all-ones index for a boundary edge. The fusion phase reads
the vertex's label through the neighborhood port. A pair code claims the
pair: the pair vertex and its partner take the root's label in one write
(center and partner slot), the root grows by two, commit is set if either
lies in a committed layer, and both go on the next step's list, the earlier
first. A label is united with the root, and a boundary entry sets the
boundary flag. The table request leaves from the issue stage U, and a
claim's write and pushes leave with it, so the label read of an entry is
corrected only for a claim that is still waiting in U. The plane corrects
every later response for the write.

U offers its request only in a cycle in which the table's ready is high, and
holds it while the ready is low (a go-round or its ghosts). Every entry that
reaches E meanwhile is turned back, whether it needs a request or not. It
goes round the four read stages once more with a new read (of the vertex in
its own response), and every entry behind it in the stages follows once,
which keeps the order. The decision looks only at U and the table's ready,
so the fusion list's ready does not wait for any compare of the response. A
go-round thus costs the table's 3 cycles and a turn-back of 4.

Every merge and boundary flag is sent as it was appended. A merge of two
labels of one cluster, which the two sides of a completed edge often both
append, is answered by the table like a find, and a repeated boundary flag
changes nothing.

Steps and the result
^^^^^^^^^^^^^^^^^^^^

After the labels and after every fusion phase the engine issues a find with
a tag of its own. Its answer comes after every earlier request, so the
table's active count is exact then and the table is quiet. The step state
issues this find and starts the frontier list in the same cycle, and the
grow phase starts behind it without waiting for the answer. The grow
phase's answers come after the sync answer, so no entry is evaluated before
the count is known. When the count is zero the grow phase is stopped and
drained (its entries are all inactive and write nothing) and the window
ends, as it does when the frontier list is empty. A grow phase ends in the
cycle its last write stage leaves, and a fusion phase in the cycle its last
entry other than a claim leaves U. The result goes to the peeler as a
``grown_t`` with the label and pair counts and the lost reason:

====================================================  ======
Condition                                             Reason
====================================================  ======
a label past ``cluster_cap``                          2
a pair past ``pair_cap``                              3
a frontier push or a fusion append past its capacity  3
candidates that fill the fusion list during load      3
the table's oversize flag at the end of growth        3
an abandoned window (ring guard)                      5
====================================================  ======

``phase_o`` reports Load while items arrive, Label after the last item until
the labels are done, then Grow and Fusion by phase. The top ORs it with the
peeler's phase into ``engine_phase``. An early-load abort (``load_abort_i``)
clears the label stage in its own cycle, dropping the vertex in hand and
the count of candidates at the predecoder, because the predecoder is flushed
in the same cycle and the window is loaded again from its start. A table
request that the label stage offered and the table had not yet taken is kept
in the engine and offered unchanged until the table takes it, because a
request is never withdrawn. The engine then sweeps the plane. Requests the
table has taken answer within a few cycles, well inside the sweep.

A window that the window controller abandons (ring guard) is stopped in
whichever phase it is in. The record source holds ``engine_abandoned`` high
from the abandon until the next window's load is done, so the engine
(``abandoned_i``) acts on its rise only, while it works on a window after
its start. From then on:

* In Load and Label, the remaining load items are taken and dropped, no
  candidate goes to the predecoder, and the answers it still owes are taken
  and discarded. The vertex in the act stage finishes its table requests.
* In Grow, no entry is taken from the list or evaluated, the finds in flight
  are answered and dropped, the write stage and the erasure queries are
  dropped, and the size-update queue keeps only the update the table is
  being offered until it is taken.
* In Fusion, every entry in the stages and in U is dropped. U offers a
  request only in a cycle in which the table takes it, so nothing is
  withdrawn.

The engine then issues its sync find, so the table is quiet, and hands the
peeler a ``grown_t`` with reason 5, which ends the window at once. The
engine goes idle when the peeler takes it, and the sweep follows the
peeler's end as usual. In ``dv/unit/growth`` the result comes 7 to 12 cycles
after the abandon, counted from the predecoder's last owed answer in Label.

The pair event is raised once for each pair of a window, one a cycle from
the end of its labels, while growth goes on, so that the pairs of an aborted
early load are not counted twice. The defect event is left to the defect
extractor, which keeps the count of an aborted load out of it the same way.
The growth-step event is raised once a step's grow phase has started and its
sync answer has shown an active cluster, so a grow phase that is stopped is
not counted.

Connection
^^^^^^^^^^

The engine's plane ports carry the plane's own names and types
(``geom_valid_o``/``geom_o`` at window start, ``nbr_*``, ``wr_*``, ``aux_*``,
``list_*`` for both banks, ``sweep_start_o``/``sweep_busy_i``) and are merged
with the predecoder's and the peeler's by valid. A neighborhood response must
reach only the client that asked for it three cycles earlier, because the
predecoder takes any response whose epoch bit matches its own. The
predecoder ports are ``pd_in_*`` (candidates) and ``pd_out_*`` (answers). The
cluster-table ports are those of ``bsq_uf_table`` (finds on lane 0 only).
``abandoned_i`` takes the record source's ``engine_abandoned``. The
grow phase reads a vertex a cycle after its find, which meets the table's
answer latency of 4 cycles with the plane's 3. A later answer waits in its
slot and costs a turn-back.

Verification
^^^^^^^^^^^^

``dv/unit/growth`` runs the engine with the cluster table, a behavioural
plane and list banks, and a predecoder stand-in that answers from the
model's pairs, against the model's state after growth: the lost reason, the
label and pair counts, the label table and pair list, every vertex's label
code, g, defect and erased bits, the cluster of every labelled vertex and
each cluster's size, parity, boundary and commit flag, the step count and
the number of pair events.
It runs directed windows (runs of adjacent entries, entries sharing an
untouched neighbor, seeds at distance one in time, two clusters reaching one
pair in one step and in two steps, an erased middle edge at d = 5 and 7, six
absorbs an entry, a merge chain, space chains of three to six seeds), first
with ready ports and then with random gaps, 48 random windows at d = 3 to 17
with and without erasures and with weights 1 to 3, a window past the cluster
capacity, two windows found by the model to fill the frontier list, two
windows whose third step starts with 384 and 383 entries (pairs of defects
three layers apart, whose shells fill the list), four
early loads aborted while a vertex is being labelled, three more aborted
while a table request waits to be taken, and six windows abandoned in
Label, Grow and Fusion, with ready and with busy ports. Every aborted load
is loaded again and checked, and every abandoned window must end with
reason 5 within 32 cycles of the abandon (in Label, of the last answer the
predecoder owed, because the stand-in keeps any number of them) and is
followed by another window that is checked. The abandoned level stays high
into the next window, as the record source keeps it. For the waiting
requests the testbench stalls the table's readies and valids at random
between the engine and the table, and throughout the run it fails any
allocation, update, merge or lane 0 find that is withdrawn or changed
before it is taken. Whenever ``start_i`` is low the testbench drives another
window's descriptor (other basis, distance, weights, layers and first round)
on ``start_desc_i``, so a descriptor taken outside the start cycle gives wrong
results. The predecoder stand-in also checks that no candidate is handed over
before its layer plus two has been loaded. In simulation the grow phase checks
that every answer carries the label of the oldest find in flight and that
every response at E is the vertex of the oldest slot. At the end the test
prints the grow and fusion cycles an entry of the random windows with ready
ports that are not lost, fill included, and the turn-backs by cause. ``dv/unit/growth_no_predecode`` runs the same
in the build without the predecoder, and ``dv/unit/growth_bound`` fails a
window whose grow and fusion phases take more than one cycle an entry plus 24
cycles a step.

``dv/unit/engine`` runs the engine with the plane, the predecoder, the
cluster table and the peeler and compares the peeler's edges with the
model's record edges as a set, because the order of a record's edges is
free. Its random windows take weights of 2 or 3. It uses ``bsq_ram_1r1w``, which keeps the unwritten
bits of a word read in the cycle it is written, because the plane relies on
that behavior. It runs chain clusters of two to six defects
in time and in space, a pair reached by two clusters, the erased middle edge,
and 32 random windows. It also checks every neighborhood response against the writes
presented before it, and sends each response only to the client that asked
for it, as the top must.

Results
^^^^^^^

The tests were run with ``make build/test/results/unit_<name>.result``.

==============================  =========================================================
Test                            Result
==============================  =========================================================
``unit_growth``                 every window matches the model, the seven aborted
                                loads and the windows after the six abandoned ones
                                included, and no table request is withdrawn
``unit_growth_no_predecode``    every window matches the model, with the full frontier
                                list at 1,024 entries
``unit_growth_bound``           7 windows take more than one cycle an entry plus 24
                                cycles a step (the worst 751 cycles against 693)
``unit_growth``, seed 3         the "dense window" (p = 12 %), which the model loses
                                with reason 2 at label 249 and the engine with reason 3,
                                because its candidates fill the fusion list first
``unit_engine``                 the 13 directed windows and the 32 random ones match the
                                model's edges
==============================  =========================================================

``unit_growth`` prints the cycles an entry of its random windows that have
ready ports and are not lost, fill included. The figures before the second pass
come from the same count added to the testbench of that revision. The
middle column is the grow and fusion rework alone, and the last one adds the
list, label and cluster-table reworks of the same pass:

=========================  ===========  ===========  ===========
Figure                     Before       Grow, fuse   All
=========================  ===========  ===========  ===========
grow cycles an entry       1.56         1.36         1.34
fusion cycles an entry     2.52         1.55         1.41
=========================  ===========  ===========  ===========

The area pass that followed kept these figures with the same model and
windows (1.34 and 1.42). With the present model, whose windows differ, it
gives 1.33 and 1.41.

The grow phase still turns back an entry (4 cycles) for a late root, an
erasure lookup or a busy write stage. The fusion phase still waits 3 cycles
for each go-round of the table, which now happens mostly on labels two
unions or more from their root. The windows that miss the bound of
``unit_growth_bound`` are those with 2 % erased qubits, where an entry next
to an erased edge costs 4 to 7 cycles for its lookups, and those with
p = 3 %, where both causes add up. Six absorbs still need two size updates.
Labels are given one vertex a cycle (see Load and labels), so load and labels
are limited by the plane's one write port.

``make synth UNIT=bsq_growth_engine NUM_CORES=1`` gives these figures,
against a budget of 6,500 cells and 700 flops. The first column is the build
before the grow and fusion rework, the second the build after it and after
the list and label rework, and the third the present build:

==============================  ==========  ==========  ==========
Figure                          Rework      Then        Now
==============================  ==========  ==========  ==========
cells                           13,012      13,716      11,025
flops                           1,015       1,251       991
worst setup slack               53.2 ps     11.6 ps     101.6 ps
failing endpoints               0           0           0
SRAM                            4 kbit      4 kbit      4 kbit
==============================  ==========  ==========  ==========

=================================  ==============  ==============
Module (cells / flops)             Then            Now
=================================  ==============  ==============
engine (load, control, ports)      2,067 / 201     2,450 / 225
grow phase                         4,140 / 369     3,513 / 297
fusion phase                       3,033 / 331     762 / 119
frontier list                      1,869 / 116     1,874 / 116
fusion list                        1,124 / 94      937 / 94
label stage                        1,483 / 140     1,489 / 140
=================================  ==============  ==============

The fusion phase gave back its waiting list and its record of recent
requests, and its claims write from U. It now turns an entry back whenever U
waits, which costs little, because U waits only for a go-round. The grow
phase keeps five entry slots and hands its pushes and appends over as
indices with one label, without gating, checks the frontier capacity
against the engine's list occupancy instead of counts of its own, and the
two phases share one index converter each way. Many of the cells that went were buffers that split a
net driving several output ports and AND gates that cleared entries whose
valids were low. The engine's own share grew by the converters, the held
request and the abort. Both budgets are still missed. What remains is
mostly the grow phase's evaluate and write stages, the lists' lane packing
with its 7-input push group, the descriptor the engine keeps for the peeler
(126 flops) and the label stage. The ports are timed against the 30 % of the
period that the SDC leaves to the logic outside the unit, and every path
meets 600 MHz at the slow corner before placement.

Peeler
~~~~~~

The peeler turns the grown window into its committed edges. A label walk
(``bsq_peeler_scan``) finds the committed clusters in label order, a search
(``bsq_peeler_walk``) builds the spanning tree of one cluster in the search
list by breadth-first search through the plane's neighbourhood port, and a
reverse pass (``bsq_peeler_order``) peels that tree from the list while the
next cluster is searched. After the last cluster the top (``bsq_peeler``)
reads the pair list and emits every unclaimed committed pair, and the window
ends with a done item. The peeler holds no plane word. It writes only visit
marks, by field write, and its reverse pass reads the search list only.

Label walk
^^^^^^^^^^

The walk asks the cluster table's peel find port for the root of every label,
0 to ``labels`` - 1, and keeps up to four finds in flight, as many as the
start queue has free entries. An answer whose root is committed queues the
label with the cluster's parity. Two kinds of label are dropped at once: a
cluster of one vertex with even parity, which holds no defect, and a root
equal to one of the last two roots queued (four without the predecoder),
because the labels of one cluster often follow each other. The head of the
queue is read from the label table, and its first vertex waits in a start
register for the search, so the label table read of the next cluster is done
while the current one is searched.

The peeler keeps no started flag per label. A cluster has started exactly
when its search has visited the first vertex of the label at hand. Every
vertex of a cluster is reachable from any of its vertices through complete
edges inside the cluster (growth joins vertices only across complete edges),
so a finished search has marked all of them, and the searches run one at a
time in label order. The search therefore reads the start vertex as usual
and drops the label when it already holds the visit mark. A dropped label
costs the search about eight cycles (label table read, request and answer),
and the filter of the last two roots keeps most repeats away from it.

Search
^^^^^^

Each list entry goes to the neighbourhood port as one request, one a cycle.
The start vertex comes from the start register, an entry the appender writes
in the same cycle comes straight from the appender, and any other entry is
read from the search list a cycle before. The answer is judged in the cycle it
arrives. A slot is followed when its neighbour holds a live label (below the
reserved codes), the edge is complete and both ends are in the cluster, and
the visit marks of all followed slots, plus the start vertex's own mark, go
out as one field write in that same cycle. The next answer then already shows
them, so the search forwards nothing.

An edge is complete when the two g values reach its weight. A space edge
between two vertices with the erased flag, or from a flagged vertex to a
boundary, that is not complete by g is looked up in the erasure ring, because
its weight may be 0. A complete edge to a live label is followed without
asking the cluster table, except in the case that the next section derives.

Membership of a neighbour
^^^^^^^^^^^^^^^^^^^^^^^^^

The search would need a find for every complete edge if such an edge could
join two clusters anywhere. We rely instead on the growth rules of
*Boneset-QEC decoding algorithm* (sections Load and Growth), which allow it
only next to a predecoded pair. Take a complete edge between two labelled
vertices u and n at the end of growth.

1. An erased edge was joined at load. The lower vertex takes the label of
   the upper one through its erased up-left or up-right edge, or unites the
   two clusters, and a pair vertex never touches an erased edge.
2. Any other edge is complete by the sum of its two g values. A g value
   rises only in a grow step of its own vertex, except that both vertices of
   a pair start at ceil(w / 2), where w is the weight of the pair's edge. When
   a grow step of u or n brings the sum up to the weight, that step acts on
   the edge, and so does the first grow step (from g = 0) of either end when
   the edge is already complete. Acting absorbs the other end, claims its
   pair or puts the two labels on the fusion list, so both ends are in one
   cluster after that step's fusion phase, and clusters never split.
3. An edge between two clusters was therefore already complete at load,
   since a grow step that completed it would have acted on it. One end p is
   then a pair vertex whose load g reaches the edge's weight. The other end
   q never grew, because its first grow step would have acted on the edge,
   so g(q) = 0. A pair vertex has no defect neighbour but its partner, and
   the two are claimed together, so q is no defect. Either q was absorbed,
   across a space edge or a time edge, by a cluster that then stopped
   growing, or q was loaded for an erased edge of its own in a cluster that
   never grew.

The search thus asks for a membership find only when one end of a complete
edge has g = 0, the other end is a defect without the erased flag (every pair
vertex is one), and the edge weight is at most the largest g a pair gets at
load (ceil(max(ws, wt) / 2)). This test is wider than the argument needs,
which costs at most a few extra finds. Such an edge gets two finds on the peel
find port, for the cluster's first label and for the neighbour's label, and
is followed when the roots agree. With the default weights (2 and 2) no edge
qualifies. As an example, take ws = 2 and wt = 3. A time pair gets g = 2, so a
space neighbour absorbed with g = 0 by a cluster that then stopped growing is
complete to the pair although it belongs to another cluster.

The argument has not been checked by a formal tool. The unit test checks it
against the model on every window it runs, and it puts such edges in each of
the three cases of step 3 (see Verification below).

An entry that needs a lookup, or whose children find the appender still busy,
is sent back: its answer and every younger one in flight are dropped (the
request tag carries an epoch bit), the lookups are made, and the requests
start again at that entry. The lookup answers are kept for that entry, so the
second judgement succeeds. The first complete boundary edge met in search
order, in slot order within a vertex, is kept with its list index when the
cluster is odd. A boundary slot still waiting for an erasure answer holds the
entry back as long as no boundary edge has been found.

The appender writes the children in slot order, two entries a list word, by
bit mask. Entry 0 (the start vertex) is never written, because the search
takes the start vertex from its register and the reverse pass stops at entry
1. The search of a cluster ends when every written entry has been judged and
no child is left to write. A list entry is 32 bits:

============  ==========  ========================================================
Bits          Field       Content
============  ==========  ========================================================
13:0          vertex      ``vtx_t`` of the entry
22:14         parent      list index of the parent (0 for the start)
25:23         direction   slot from the entry back to its parent
26            defect      defect bit of the vertex
27            parity      parity of the children, written by the reverse pass
31:28                     not written
============  ==========  ========================================================

A list bank holds 128 entries (256 without the predecoder), half the
``bfs_depth`` of the build. The clusters use the two banks in turn, so the
search writes one bank while the reverse pass reads the other. Entry i of a
cluster that starts in bank b lies in bank b XOR i[7] (i[8] without the
predecoder), so a cluster larger than one bank runs on into the other. The
reverse pass holds its bank, or both banks for such a large cluster, until it
ends, and the appender waits for a held bank.

Reverse pass
^^^^^^^^^^^^

The reverse pass takes a cluster when its search has ended and the previous
cluster's reverse pass is done. An odd cluster's boundary edge is queued in
that cycle, and the boundary vertex's parity is flipped by its list index
during the pass, which flips the path to the start as the parities go up the
tree. The pass then reads entries n - 1 down to 1, one a cycle. The parity of
an entry is its defect bit, its parity bit, the parities forwarded to it and
the boundary flip. An odd entry emits the edge to its parent.

The children of a vertex are contiguous in the list, so they form a run of
entries with the same parent. One accumulator folds the parities of the run,
and when the run closes (at the first entry with another parent) its parity
goes to the parent once. Where the parent is depends on how far it lies
below the entry just read:

==================  ==============================================================
Parent              Delivery
==================  ==============================================================
the entry itself    folded into its own parity in the same cycle
1 to 3 entries on   forwarded in a three-bit shift register that moves with the
                    reads, because its read is out or would meet the write
further             written into the parent's parity bit by bit mask
==================  ==============================================================

In a chain every parent is the entry right below its only child, which is the
case the forwarding exists for. The reads go out only while the edge queue
has room for every entry in flight, so the pass never stalls between read and
emit.

Unclaimed pairs and edges
^^^^^^^^^^^^^^^^^^^^^^^^^

Once every cluster is peeled, the pair list is read in order. A pair whose
first vertex lies at or above the commit region cannot emit and is dropped at
once. For the others the first vertex is read through the neighbourhood port,
and a vertex that still holds a pair code emits the pair edge (slot 2, 3 or 5
from its code). A read is offered only with a queue entry kept for it.

Edges wait in a four-entry queue as vertex, slot and boundary bit, and only
committed ones are queued. A time edge down from layer t is queued as the edge
up from layer t - 1, so every queued edge belongs to the layer of its vertex,
and the done item is queued as slot 7 with vertex 0. The edge of the queue head (``edge_t``) is formed
at the output: the frame qubit of a space edge, the lower layer of a time
edge, the left-boundary bit and the carry bit of a time edge from layer C - 1
to layer C. The done item follows the last edge and starts the plane sweep. A
lost window (``grown_t.lost`` set) is answered by the done item alone, with
its reason. A window the ring guard abandons runs on to its done item as
usual, and its result is dropped by the frame accumulator. The checks that
assume intact erasure rows are then switched off (``abandoned_i``).

=============  ==============================================================
``phase_o``    While
=============  ==============================================================
Idle           no window
Bfs            a cluster is searched, or the label walk looks for the next
Reverse        only a reverse pass runs
Tail           the pairs are read, and the done item waits
=============  ==============================================================

Ports
^^^^^

====================  ==========================================  ===============================
Group                 Signals                                     Use
====================  ==========================================  ===============================
growth engine         ``grown_valid_i``, ``grown_ready_o``,       one window, taken in Idle
                      ``grown_i``
neighbourhood         ``nbr_valid_o``, ``nbr_req_o``,             answer 3 cycles after the
                      ``nbr_valid_i``, ``nbr_rsp_i``              request; tag bit 0 is the search
                                                                  epoch, tag bits 1:0 the pair code
                                                                  while pairs are read
field write           ``wr_valid_o``, ``wr_o``                    visit marks only
label table, pairs    ``aux_valid_o``, ``aux_ready_i``,           reads only, held until taken,
                      ``aux_req_o``, ``aux_rsp_valid_i``,         answer 2 cycles after
                      ``aux_rsp_i``
search list           ``list_rd_*``, ``list_wr_*`` per bank       read data the next cycle
cluster table         ``uf_find_*``                               tag 0 label walk, tag 1
                                                                  membership finds
erasure ring          ``ers_q_valid_o``, ``ers_q_o``,             answer 2 cycles after the query
                      ``ers_a_i``
frame accumulator     ``edge_valid_o``, ``edge_ready_i``,         edges, then the done item
                      ``edge_o``
control               ``active_o``, ``abandoned_i``, ``done_o``,  ``done_o`` starts the sweep
                      ``idle_o``, ``phase_o``
====================  ==========================================  ===============================

Timing
^^^^^^

Every list read address and enable and every port request comes from flops,
with two exceptions. A pair list entry goes to the neighbourhood port in the
cycle the plane's aux answer register delivers it, through a layer compare.
The visit-mark write (``wr_valid_o`` and the slot enables of ``wr_o``) is
decided from ``nbr_rsp_i`` in the cycle it arrives, because the next answer
must see the marks. With 30 % of the period taken outside the
unit on each side, that path is the worst of the unit, with 109.7 ps of
slack.

Verification
^^^^^^^^^^^^

The unit test (``dv/unit/peel``) sets up the state after growth from the
reference model (plane fields, label table, pair list, and a cluster table
that answers finds from the model's table five cycles after acceptance, or
ten for a tenth of them) and compares every edge of every window with the
model's record edges in order, with the carry and left-boundary bits and the
lost reason of the done item. A behavioural plane plays the plane. It checks
that every peeler write sets the visit mark on a live label and nothing else,
and the test checks that every vertex the search takes belongs to the
searched cluster. The windows are: chains of two to six defects through
slots 1, 3 and 5 (space-like and time-like) at d = 7, 9 and 11, chains of
erased edges of two to six edges, single defects next to every boundary,
windows of isolated pairs with and without a nearby cluster, windows with a
complete edge between two clusters next to a claimed pair (found by search
over random windows with mixed weights), 220 random windows at d = 3 to 17
with and without erasures and with weights 1 to 3, dense windows at d = 17
whose clusters span both banks, and random windows with slow cluster-table,
label-table and edge handshakes. The test fails unless every way of
delivering a run parity (fold, forward one, two and three ahead, write) was
taken, a membership find was made, an unclaimed pair was emitted, a cluster
spanned both banks and the search overlapped the reverse pass.

Before every window the test looks through the model's state after growth
for complete edges between labelled vertices of two clusters, and it fails
on any that lies outside the three cases of the membership argument above.
After the other windows it runs four windows for each case (the end with g =
0 absorbed across a space edge, absorbed across a time edge, or loaded for an
erased edge), picked from small dense windows with weights 1 to 3 and, for
the third case, 4 % erased qubits, where the edge touches a committed
cluster. It fails unless every case ran its four windows and made at least
one membership find.

``dv/unit/peel_no_predecode`` runs the same test in the build without the
predecoder, which replaces the former test of that build. Its check of label
writes that straddle plane columns is gone with the word hold it was written
for. ``dv/unit/peel_plane`` runs the test on the plane RTL instead of the
behavioural plane, loading it through its write and aux ports and comparing
every answer with the behavioural plane. It passes on the plane of this
round.

Results
^^^^^^^

==================================================  =========  ======  ==========
``make synth UNIT=bsq_peeler``                      Cells      Flops   Slack (ps)
==================================================  =========  ======  ==========
first peeler (scan, walker, word hold)              40,455     4,981   144.6
peeler at the start of the second area pass         4,747      547     80.5
this peeler                                         4,304      526     109.7
budget                                              4,500      550
==================================================  =========  ======  ==========

=========================================  ============  ============  =========  =========
Part                                       Cells before  Flops before  Cells now  Flops now
=========================================  ============  ============  =========  =========
top (edge queue and output, pairs, ports)  1,528         167           1,423      159
label walk                                 557           100           523        98
search                                     1,617         131           1,390      120
lookups                                    386           70            381        70
reverse pass                               659           79            587        79
=========================================  ============  ============  =========  =========

The peeler meets its cell and flop budgets. The second pass changed no rate
and no port. Most of the 443 cells came from five changes:

- The search counts its list by the entries written alone, and the appender
  tells its last word from the children left rather than from their number,
  which removed a counter and two population counts.
- The start entry is no longer written, which removed a multiplexer in front
  of both halves of the list word.
- The read and process stages of the reverse pass and the search's request
  register load in every cycle, so they need no hold multiplexer.
- The label walk, the lookups and the search hand the top only the fields
  that vary (a label, a vertex and an epoch bit), and the top forms the find,
  aux and neighbourhood requests once.
- The done item leaves the queue with vertex 0, so only its kind, carry and
  layer need clearing, and a time edge is queued in its own layer, so the
  output needs no layer correction.

Of the top's cells, 182 are still buffers that copy the list write mask and
data onto the ports of both banks.

A started flag per label, as first built, cost 248 flops and about 1,000
cells (``make synth UNIT=bsq_peeler`` gave 6,553 cells and 801 flops with
the flags). The visit-mark check above replaced them, and the peel cycles at
the budget point stayed about the same (378 worst and 267 mean with the
flags).

The budget point of the unit test runs 20 windows at d = 17, C = B = 17, with
independent errors of 0.5 % on every edge (38 to 64 pairs and 12 to 64
labels a window), a tenth of the edge output cycles refused and a tenth of
the finds taking a second round. The second pass left its cycle counts
unchanged:

=====================================  ========  ======
Peel cycles (``make test``)            Worst     Mean
=====================================  ========  ======
unit_peel, budget point, seed 1        382       263
latency budget                         400
=====================================  ========  ======

About a third of the cycles go to the pairs, because a pair read keeps a
queue entry for the five cycles from its offer to its answer and the queue has
four. The build without the predecoder has no pairs but about twice the
clusters, and its budget point measures 851 cycles worst and 598 mean
(``unit_peel_no_predecode``).

Frame accumulator
~~~~~~~~~~~~~~~~~

The frame accumulator flips the frame (17 x 17 flops), the 144-bit seam carry
and the logical parity as the engine's committed edges arrive, and sends the
record through a two-entry output queue. An edge selects its frame bit by the
AND of a row line and a column line, and its carry bit the same way (18 rows
of 8), so no bit has its own comparator.

The queue holds only the kind of each waiting beat: header, edge beat, frame
word or status. The header, the frame words and the status beat are built at
the output from state that does not change until the window retires, which is
the descriptor, the frame, the edge count and the record flags. Only the edge
entries are kept, in two pair slots of 28 bits each (an entry without its
valid bit and its three zero bits). The first entry of a pair waits in the
first slot, and the second one completes the edge beat at the head of the
queue. The edge handshake sees ``m_axis_tready``, so a slot whose beat leaves
in a cycle takes a new entry in that same cycle, and the two slots still take
one edge a cycle. The header and the edge beats wait for a head that is empty
or leaving. The tail takes only frame words and the status beat, so these go
out one a cycle (9 frame words and the status in 10 cycles at d = 17 when the
sink is always ready).

The two slots also hold a few fields while they carry no edge:

========  ==============================  ======================================
Slot      Holds                           While
========  ==============================  ======================================
first     first entry of a pair           the record's edges arrive
first     retire latency and late flag    from the TLAST handshake to the retire
second    header type (bit 27)            the header is at the head
second    second entry of a pair          an edge beat is at the head
second    status length and late bit      the status beat is at the head
========  ==============================  ======================================

The length in the status beat is computed from the edge count e when the
status reaches the head. A record that is not lost has the header, the
status, ceil(e/2) edge beats and (d + 1)/2 frame words. A lost record has the
header, the status and floor(e/2) edge beats, because a record cut short
drops its half-full last beat. The last edge beat of an odd count is completed
by the end item, whose edge fields are zero, so it fills the empty second
entry. The frame words are counted once per record, and the word at the head
is found from that count and the kind of beat in the tail. A lost-path record
clears the frame and the parity as it starts, so an empty final window sends
zero frame words. Lost reasons are below eight and are kept in three bits.

The descriptor of the engine window is read from the controller's register,
which holds from ``start`` to the retire. The unit itself can send a
lost-path record before the engine's first item, and once the engine header
is queued the lost path waits for that record to retire. In the block both
descriptor inputs come from the same register, and the controller dispatches
nothing while the engine holds a window, so the two never overlap. A new
record starts only after the status beat of the previous one has been taken
and its window has retired, and the sequence number advances at the retire.

The status late bit is judged when the status beat enters the head, one cycle
before it is first offered, from the latency it will have then. The retire,
LAT_MAX, LAT_LAST, LATE_COUNT and the late fault use the latency at the TLAST
handshake. Both are taken from the cycle counter as its value less the
window's ready time. The retire follows one cycle after that handshake with
the basis, index, lost and late flags and the latency.

The seam carry goes to the window store as three ``carry_word_t`` words
(basis, index, 64 data bits), one a cycle with ``carry_valid`` in index
order, in the three cycles after the engine's end item is taken. A one-hot
shift register selects the word. The edges
are all in by then, and the record is at least three beats from its end, so
the words always arrive before the retire. Word k holds carry bits 64k to
64k + 63 (frame row 8k to 8k + 7), and word 2 holds bits 128 to 143 with zeros
above them. A lost window, a final window and a lost-path record give no
words. For example, an engine window of the X basis at d = 5 whose only seam
edge flips the carry bit of row 3, column 1 sends words 0, 1 and 2 with data
0x0200_0000 (bit 25), 0 and 0.

====================  ======================================================
Port                  Use
====================  ======================================================
``carry_valid_o``     one carry word this cycle, three a window in a row
``carry_o``           ``carry_word_t``: basis, index 0 to 2, 64 data bits
====================  ======================================================

Abandoned windows. The controller's ``abandon`` pulse closes the engine
window as lost with reason 5, whatever the engine reports at its end, as long
as the window's header has not been queued. The record then goes out as a
normal window-lost record (header of type 1 and a status beat, length 2) when
the engine's first item comes, and every item up to the end item is taken and
dropped. The frame accumulator raises the ring-guard fault, gives no carry
and retires the window as lost.

The engine reads the erasure ring until the peeler's end item, so a pulse in
the cycle that takes the end item, or later, is ignored and raises no fault.
A pulse that comes after the header has been queued but before the end item
cuts the record short. The waiting first entry and every later item up to the
end item are dropped, no frame word follows, and the status beat carries the
lost bit, reason 5, zero edges and the length of what was sent. The header
keeps type 0, which the interface specification allows for this case only.

For example, at d = 17 with C = B = 17 and rounds every 24 cycles, the first
window of the other basis (layers 1 to 26) is ready at round 26 and its
erasure slot is needed again at round 43, 17 rounds or 408 cycles later. A
decode that is still growing then gives a two-beat lost record.

Synthesis of the unit as the top, read with only its own files as for the
cluster table, at the slow corner before placement, gives these figures:

=========================================  =======  =======  ============
``make synth UNIT=bsq_frame_acc``          Cells    Flops    Slack (ps)
=========================================  =======  =======  ============
144-bit carry port, latency in flops       4,284    704      378.5
carry words, latency from the counter      4,189    687      386.5
tail of the queue by index                 4,004    627      324.3
beat kinds in the queue, length computed   3,934    595      101.7
two pair slots freed by the sink's ready   3,782    567      110.0
status length and late bit in a slot       3,775    552      257.6
header type in a slot, 3-bit reasons       3,845    550      293.0
one-hot carry word select                  3,725    550      257.4
and-or next values of the pair slots       3,690    550      228.6
and-or output beat and frame word          3,568    550      257.5
budget                                     3,300    550
=========================================  =======  =======  ============

The output beat, the frame word, the carry word and the next values of the
pair slots are written as and-or terms of one-hot selects, which the
synthesis maps to fewer cells than the same choices written as case
statements or indexed reads.

The unit meets its flop budget and misses its cell budget by 268 cells. The
frame and carry bits are 433 flops, and each has a NAND of its row and column
lines, an XNOR for the flip and an AND for the clear, so they take about
1,730 cells before any line driver. Some variants were synthesized the same
way and came out larger, so they were not kept: ripple adders and counters
for the latency, the late test, the edge count and the sequence number (11
cells more than without them), and, on the last design, the descriptor
multiplexer as and-or terms (3,606 cells), the clear folded into the flip as
a mask (3,716) and one row and one column decoder shared by the frame and
the carry (3,651). A change that only gave the first slot's retire value a
net of its own measured 3,685 cells, so differences of about 120 cells
between variants lie within the spread of the synthesis. The worst path runs
from the descriptor input to the status bits of ``m_axis_tdata``. In the block that input comes from the
controller's register, so the path is shorter there than in the unit run.

Registers
~~~~~~~~~

The register block decodes every access combinationally in the access phase,
so an access completes in its first cycle once the synchronized reset is
released. PREADY is low before that. A write that fails its checks (range,
read-only, unmapped address, partial strobe) gets PSLVERR and changes
nothing.

Each counter steps through a ripple chain of toggle enables, where bit i
toggles when the event is present and bits 0 to i - 1 are all ones. The chain
of 32 gates fits the clock period and is smaller than the adder the synthesis
builds for an increment. A counter wraps, and the carry out of its top bit
sets a sticky full flag that reads as all ones, so the counter saturates
without a 32-bit all-ones test. For example, LATE_COUNT at 0xFFFF_FFFE reads
0xFFFF_FFFF after the next late record and keeps that value until CLEAR. In
simulation, assertions compare every counter with a saturating adder.

Synthesis of the block as the top, read with only its own files as for the
cluster table, at the slow corner before placement, gives these figures:

=============================================  =======  =======  ============
``make synth UNIT=bsq_regs``                   Cells    Flops    Slack (ps)
=============================================  =======  =======  ============
16-bit halves with registered all-ones flags   2,482    392      239.8
ripple chains with a sticky full flag          2,265    383      229.8
budget                                         2,300    400
=============================================  =======  =======  ============

The block meets both budgets. The nine 32-bit counters take 297 of the
flops. Other variants were synthesized the same way and came out larger:
LATE_COUNT, WINDOWS and LOST taking turns on one incrementer (2,678 cells),
the read multiplexer decoded in two stages by address bit 6 (2,593), ripple
chains with a 32-bit all-ones test (2,605), CLEAR registered for one cycle
with the split counters (2,565) and with the ripple chains (2,384), and the
counter read as and-or terms with the final counters (2,280). Earlier,
all-ones flags taken from the counter halves (2,555 cells, 374 flops), PRDATA
not forced to zero outside reads (2,527) and plain 32-bit counters (2,545,
374 flops) were also larger. The worst path runs from PADDR to PRDATA.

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
     - 256 x 64, one port
     - 16
     - 1 x ``fakeram_256x64``
   * - erasure ring
     - window store
     - 3 banks of 64 x 64, 42 slots of 289 bits
     - 12
     - 3 x ``fakeregfile_64x64``
   * - vertex banks, label table and pair list
     - vertex plane
     - 6 banks of 64 x 192, the label table and pair list in the spare
       words of the odd banks
     - 72
     - 18 x ``fakeregfile_64x64``
   * - frontier and search list
     - vertex plane
     - 2 banks of 64 x 64, 1R1W with bit mask
     - 8
     - 2 x ``fakeregfile_64x64``
   * - cluster parents and attributes
     - cluster table
     - 2 copies of each
     - 16
     - 4 x ``fakeregfile_64x64``
   * - fusion list
     - growth engine
     - 64 x 64, packed entries
     - 4
     - 1 x ``fakeregfile_64x64``

The macros add up to 29, or 131,072 bits (128 kbit), which is the limit
(``make synth``). The build without the predecoder has list banks of 256
words and 9-bit labels, so it needs more SRAM. The area limits apply to the
default build only.

Other state sits in flop arrays. The largest are the ingress beat buffer
(10 x 64 bits), the running raw frame (144 bits), the frame accumulator's
frame and carry bits, and the cluster table's lost flags (one a label).
