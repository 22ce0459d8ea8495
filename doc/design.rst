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
which the plane port (``bsq_plane_port``) gives to one client at a time: the
predecoder reads during load (without it the growth engine does), the growth
engine writes during load and reads and writes during growth, and the peeler
reads and writes during the peel. The plane port merges the requests by valid
and sends each answer back only to the client that asked, by a three-cycle
record of who asked. It also holds the few gates between the other units,
so the top (``bsq_decoder``) contains only instances and wiring. The testbench reads the engine's phase
(``engine_phase`` in ``bsq_decoder``, the growth engine's and the peeler's
phases ORed) to count cycles by phase.

Only one window is in the engine at a time. A window is started only when
the engine is idle, which means the previous record has left and every
engine unit reports idle. Load, growth, peel and record output of successive
windows therefore never overlap. The clear sweep of the vertex plane after a
window does overlap with the next one, whose load takes a layer only once
the sweep has cleared it. While the engine is idle and no window waits, the
controller starts the window that will be ready first before it is ready
(early load), so that only its last layer is left to load when its last
round arrives.

As an example, take d = 17 with C = B = 17. A regular window then holds 34
layers of 144 frame bits, and each basis makes one window every 17 rounds, or
every 10,200 cycles at one round per 600 cycles. The engine thus has to
finish two windows in that time on average. At error rates of 0.5 % and with
a sink that is not ready in 10 % of the cycles, each of them must also leave
within the 1,200-cycle latency bound of its last round.

The register block (``bsq_regs``) sits on APB4. The ingress latches the
session registers (``sess_cfg_t``) when it takes the first beat of a
session-start packet, and the latched values travel with every round event and
window descriptor, so a register write never reaches a session in flight.
Every unit reports faults and counter events on one ``event_t`` bus, and
the plane port ORs these together for the register block.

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

The depth follows from the decompressor's rate. It retires one word a cycle
and a word costs 8 to 68 bits, so at one beat a cycle the buffer is fullest
when a round's short codes come first and its long codes after them, and ten
beats are what the worst such round at d = 17 needs. For example, a d = 17
round with erasure whose first seven words are empty (8 bits each) and whose
other eight use count 0 (68 bits each) is 600 bits, or ten beats, long. Its
first word is decoded two cycles after its first beat is taken, because the
begin step takes the cycle in between. The eighth word, the first long one,
frees the first beat nine cycles after it arrived, and by then all ten beats
are in.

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

A decompressor that retired two words a cycle would halve the buffer only if
its words could leave two a cycle. They cannot, because the event words go
through the store's one-port RAM at one write a cycle and the erasure words
of a round fill the tiles of the erasure ring one word a cycle. Words that
wait for a port need registers of their own, and a decoded short word in a
64-bit register frees only a few bits of a beat, so the buffer would not
shrink. The second decoder would also cost about as much as the present one
(1,276 cells), chained behind it on a path that already has the least slack
in the unit. We therefore build the one-word decompressor with ten beats.
Halving the buffer would save at most about 1,200 of its 3,848 cells and 320
of its flops (eight beats measured 3,368 cells), but it needs a second write
port on both rings, which the RAM allocation does not give.

The ingress relies on the store and the controller taking its words and round
events at once. The store keeps its word ready high: ingress writes win the
event RAM's port, and the seam carry words of a retiring window wait in the
store for the cycles the ingress leaves free (see the store below). A carry
burst therefore never holds the decompressor, and the ten beats cover every
legal round whenever a window retires. ``unit_ingress_store`` checks this
with the ingress and the store together.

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
The store's word port keeps its ready. The ready stays high in the block
and drops only in a case that a testbench of the store alone can make (see
the store below), and the ingress holds its word while it is low.

=============================  ==========  ==========  ==========
``bsq_ingress``                Cells       Flops       Slack (ps)
=============================  ==========  ==========  ==========
before the area rework         8,418       993         279
eight beats                    7,487       916         163
ten beats (present design)     8,039       1,050       58
budget                         3,500       450
=============================  ==========  ==========  ==========

The figures are from ``make synth UNIT=bsq_ingress NUM_CORES=1``. The two
extra beats cost 131 flops and about 530 cells, and the worst path is still
the one from the buffer's read address through a head and the decompressor's
shift into the raw frame. Of the unit's cells the buffer takes 3,848, the
decompressor 1,276, the readout unit 408 and the sequencer with the raw frame
and the output registers 2,507 (3,368, 1,204 and 408 with eight beats). The
beat buffer alone is 640 flops and the raw frame 144, so neither budget can
be met with the beats in flops. The buffer would need a register-file macro
with the two head beats in flops, and the SRAM is at its limit. We also tried
one read address per bank, which takes the wrap adder off the head path. It
gained 19 ps of slack for about 220 more cells, so we kept the shared
address.

``unit_ingress`` sends rounds at one beat a cycle and one round a period,
which it checks as 600 cycles from first beat to first beat. At every odd d
from 3 to 17, with and without erasure, it sends every number of leading
short codes followed by count 0, with 0 to 15 extra nibbles spread over the
short codes (every fifth extra count below d = 15), and readouts of each such
shape. It then sends 40 sessions of random rounds whose counts favor 15 and
0. After the clear sweep no beat may wait with TVALID high and TREADY low,
and every word is checked against the testbench's own decoder. With eight
beats and the earlier room flag this part fails at d = 13.

``unit_ingress_store`` runs the ingress and the window store together at
d = 17 with X as the session basis. It sends erasure rounds whose first 1 to
14 words use short codes and the rest count 0, with 0, 1, 2, 3, 7, 11 or 15
extra nibbles spread over the short codes, one round a period at one beat a
cycle, and a readout after every 30 rounds. Each packet meets a burst of
three carry words, as the frame accumulator sends them, starting at one
offset from four cycles before its first beat to 36 cycles after it, and
every shape meets every offset (98 shapes, 4,153 packets). Eight sessions of
random counts, with and without erasure, and random offsets follow. TREADY
must never be low while a beat waits, the event words of every syndrome
round are read back from the RAM at its round event and compared with the
words sent, and every carry burst must be in the RAM 16 cycles after its last
word. Readout packets are not compared in the RAM, because their words are
the closed final layer, which ``unit_ingress`` checks at the port. Run with
the earlier store, which dropped the word ready for each carry word, the
test sees TREADY low at packet 1,194.

Window store and erasure ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The event words live in one single-port RAM of 256 words of 64 bits. Words 0
to 233 hold the rings (2 x 39 x 3, by basis, slot and word), and words 234 to
239 hold the seam carry of each basis. Ingress writes win the port, a
waiting carry word takes a cycle without one, and a load read takes a cycle
that neither uses. The ingress word port therefore never waits, and its
ready stays high.

The carry port has no ready, and the frame accumulator sends the three carry
words of a window on consecutive cycles, so each word waits in a register of
its own until the port is free. Word 0 waits in the store's output register,
which is empty because no load runs while a record leaves, word 1 in a
64-bit register and word 2, which holds only the frame's last 16 bits, in a
16-bit register. A legal round writes its six event words in a row and then
leaves the port free for many cycles, so a burst is in the RAM within nine
cycles of its first word (a malformed packet can add a run of six zero words
after one free cycle). Load steps wait while word 0 is in the output
register, and a load's carry read waits until all three are written. A burst
that came while an earlier one still waited would write the waiting word of
the same index in that cycle and drop the ingress ready for it. The frame
accumulator never does that, because it sends a burst only once per decoded
window, and only a testbench that drives the store directly can.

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

The figures are from ``make synth UNIT=bsq_window_store`` (``NUM_CORES=2``
for the first two rows and ``NUM_CORES=1`` for the others). The
slack is at the slow corner before placement, with 30 % of the period taken
outside the unit on every port.

=================================  ==========  ==========  ==========
``bsq_window_store``               Cells       Flops       Slack (ps)
=================================  ==========  ==========  ==========
before the output register         3,772       247         278.7
of which erasure ring              2,612
output register                    4,067       269         189.1
of which erasure ring              2,697
carry registers                    4,475       355         180.6
of which erasure ring              2,715
write lines per pair (present)     4,285       355         297.8
of which erasure ring              2,543
budget                             2,200       250
=================================  ==========  ==========  ==========

The store misses both budgets. The output register added 64 flops and its
capture path (carry XOR, mask, row move), and in exchange the extractor gave
up its data rows, its carry XOR, its mask and its copy of the geometry (see
below). Store and extractor together then took 5,397 cells and 381 flops,
against 5,549 and 416 before. The carry registers add 86 flops and about
400 cells, which is the price of a word ready that never drops. Keeping word
0 in the output register saved 64 of them.

To see where the ring's cells go we synthesized copies of the ring alone
(``make synth UNIT=bsq_erasure_ring NUM_CORES=1``), before the change below,
with one path tied off at a time.

==============================================  ==========  ==========
``bsq_erasure_ring``                            Cells       Flops
==============================================  ==========  ==========
whole ring                                      2,712       151
without point queries                           2,515       139
without the store's layer reads                 1,982       100
without both                                    1,779       82
without both, the flag and the corner writes    1,501       74
==============================================  ==========  ==========

The write side (tile quarters on a shared bus, the edge word with its tail
register, slot clears and the column register) thus takes about 1,500 cells,
more than half of the ring, and the layer reads about 730. Much of the write
side is the 64-bit bus and the 192 mask bits that fan out to the three
macros. Every write of a cycle lies in one pair, so the ring now works out
that pair's first line once, and each bank adds its offset (0, 1 or 2) or
takes line 63. The store then measured 4,285 cells and 297.8 ps of slack
against 4,475 and 180.6. An earlier run with the same ring code, before the
store's RAM port lines were rewritten without a change of logic, gave 4,331
and 208.2, so about 50 cells and 90 ps of the gain are the spread between
synthesis runs. Sharing one read line among the banks, which is possible
because a layer read never meets a query, saved another 200 cells in the
ring alone but mapped to 37 more inside the store, so it was not kept. We
tried a rewrite of the ring's row extraction (byte and column selects) and
one shared decoder for the flag and corner masks. Each mapped to about 55
cells more than the present code, so neither was kept. Reaching the budget
needs a different storage arrangement for the ring, which this revision does
not attempt.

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

Queue. Each basis has a queue of four entries, with the head always in
entry 0, so its ready time drives ``cand_time`` straight from the flops.
An entry holds the ready time, the lost state, the tag of its session, a
flag for the first window of its basis in that session, a final flag with
the final's layers, and its first event slot (39 bits). The event slot is
taken from a small cursor per basis that stands on the next window to be
made. It loads from the round event at a session start and steps by the
commit length whenever a window is made. The first round, index and
erasure slot of the head come from the dispatch cursor of its basis, which
stands on the window that is dispatched next. That cursor holds the first
round, the index (15 bits, as in the record header), the erasure slot and
a flag for the first window of the basis. It steps by the commit length at
each dispatch. For the first window of a basis in a session the dispatch
takes a fresh cursor from the session's values instead, so windows of
several sessions can follow each other in one queue. Two good windows of a
basis may wait. The second is needed at a
session end, where a regular window that became ready two rounds before the
last can still wait when the final window of its basis becomes ready.
Inside the operating envelope no basis has more than those two windows
waiting.

A round event that makes a third good window of a basis is still taken in
its cycle. The oldest good window of that basis is marked lost with reason 6
and raises the ring-guard fault, and the new window takes the next free
entry. We drop the oldest window because it is the one that is already late
and the next to meet the ring guard, while the newer windows can still make
their bound. The lost window keeps its entry and ready time until the lost
path sends its record, and the next window of the basis then decodes with a
time boundary below, as after every lost window. Each record needs its own
ready time for the late bit, so the queue cannot shrink lost windows to a
count. The fourth entry is there for a lost window whose record the busy
engine or record sink holds back: two good windows can wait behind it and a
third still finds an entry, so that event is taken too. A round event waits
(``round_ready`` low) only when the four queue entries of the basis it would
make a window for are all taken, which takes two lost windows held back
while two more of the basis wait. The windows may belong to different
sessions. For example, with the engine held from the last syndrome round of
a long session through three one-round sessions, each queue holds windows of
all four sessions, the two oldest of them lost to the queue, and the next
window of that basis would wait. The ready term is decided from the event
flags, the session basis and registered state, because the ingress holds the
event in flops.

For example, at d = 5 with C = B = 2 and the engine held, X makes windows
at rounds 3, 5 and 7. The event of round 7 is taken at once, the X window
of round 3 goes out lost with reason 6 once the engine lets the lost path
run, and the X window of round 5 decodes with an open bottom. When the
window of round 3 is already lost (a tainted round 1, say), the windows of
rounds 3, 5 and 7 all wait at round 7, the event of round 9 is still taken,
and the window of round 5 goes out with reason 6.

Session boundary. The next session's round 0 arrives one round after the
readout, when the finals of the session often still wait for the engine.
We take the new session at once. Its start writes the next slot of a
session table with the session values, which every round event carries,
the session's first round, the first erasure slot of each basis and, at
its readout, the raw observable. Every window made from then on is tagged
with that slot, so a queued window finds its own session's values however
many sessions have started since. The table has five slots. Every session
older than the newest one that still has a window queued has one in the
queue of the basis with the oldest waiting window, so at most four such
sessions and the newest one are live, and an assertion checks that a
session start never reuses a slot that a queued window still names. The
window that is out carries its session values and first round in the
descriptor register. A fresh cursor starts at the session's first round,
and the other basis adds the one round by which it starts later as the
carry into the cursor adder until its first window has gone.

For example, a session of 57 rounds at d = 17 can be followed, one round
period after its readout, by a one-round session at d = 15 and then by a
session at d = 13. If the engine still holds the two finals of the first
session when the third one starts, the queues hold windows of the first two
sessions and the table holds the values of all three, and every round
event is still taken in its cycle.

Dispatch. At a grant the controller fills its descriptor register from the
head entry, the cursor and the values of the head's session: layers (C + B,
ceil(C/2) + B for the first window of the other basis, or the final's
layers), open bottom and observable-invalid flag. A window of a basis is
dispatched only after the previous window of that basis has retired, so its
carry is always in place. The register is the ``desc`` port and serves the
start, record and lost handshakes. Nothing is dispatched while the engine
holds a window, so it stays unchanged from ``start`` until that window
retires, and the frame accumulator reads it there instead of keeping a copy.

The register holds 99 of the 126 descriptor bits and the session's first
round. The other fields follow from it with a few gates: the commit length
(all layers of a final, the layers less B otherwise), the open top and
session-final flags, the top bit of the index, and the first layer, which
is the first round less the session's first round. The cursor
and first-layer sums are written as ripple chains, because the
synthesis maps a plain adder for speed at about twice the cells and these
sums have slack to spare.

Early load. When the engine is idle, no window is queued and the basis has
no record outstanding, the controller starts the window that will be ready
first (the smaller countdown, X on a tie) with the shape that the cursor
predicts. That window always belongs to the newest session. The start
writes its cursor back, so that a fresh cursor is in place when the window
steps it. The store, extractor and engine then load it layer by layer as
its rounds arrive. When the window becomes ready with the predicted shape,
the controller notes its ready time and the load finishes with the last
layer. When the last syndrome round cuts it short, it becomes the final
window of its basis (see Session end below). When another window becomes
ready first, a new session starts or the window's own final is lost, the
controller pulses ``load_abort``. Every load unit drops the window, the
engine sweeps the plane, and the window is started again later from its
queue entry, so the result is the same. The record source takes the
descriptor with ``record_start`` one cycle after ``load_done``, because only
then are the ready time and the raw observable known. Latency is still measured from the
window's last round.

At session start the first Z window (layers 1 to 26 in the example above)
is ready at round 26 and the first X window at round 33, so the Z window is
started early and loads one layer a round from round 1 on. When round 26
arrives only layer 26 is left to read.

Session end. The last syndrome round makes the final window of the other
basis. That final starts where the basis' next regular window would have
started and ends on the last syndrome round, so it never has more layers.
When the engine holds an early load of that regular window, we keep the
load and turn it into the final. In the cycle of the round event the
controller takes the window as ready, as for a predicted one, and writes
the final flag and the final's layers into the descriptor register. The
layers are the predicted count less what the countdown still had, which
comes from flops. One cycle later it pulses ``reshape``. The growth engine
copies the descriptor again, the vertex plane takes the new last layer and
the extractor works out again whether its current layer is the last. The
store reads the descriptor in every cycle anyway. The new last layer is the
round just reported stored, so no unit has loaded it yet. Labels made before
the reshape carry the commit flag of the regular shape (0 from layer C on),
so the peel keeps every cluster of a final window whatever its flag. A final
that is lost to a tainted round still drops the load, and so does the round
for an early load of the session basis, whose final comes only with the
readout. Without an early load the other final is started cold. For
example, in a session of 55 rounds with the numbers above, the Z window of
layers 27 to 60 is loaded early once the X window of round 50 has left.
Round 54, the last syndrome round, turns it into the Z final of layers 27
to 54 (28 layers), of which only layer 54 is left to load.

From then on only the session basis is open and its final window is known
exactly, with every layer stored except the closed one. So when
the engine becomes idle before the readout, the controller starts the
session-basis final early, and at the readout only the closed layer and its
predecode remain. If the readout marks the session tainted, that load is
dropped and the window goes out lost. With the lines of the latency budget,
the other final leaves 770 cycles after the last syndrome round. The
session-basis final then leaves 660 cycles after the readout when the other
final was done before the readout and it could be loaded early, and 940
cycles after the readout when it starts cold behind the other final. In
``make build/test/results/top_session_end_d17.result`` the 20 non-session
finals that keep their early load (sessions of 35 to 44 rounds) leave 267 to
647 cycles after the last syndrome round, with 15 to 21 cycles of load. The
other 18 start after a dropped load of the session basis, load in about 90
to 135 cycles and leave 375 to 619 cycles after it.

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
begin compares its event slot with the first slot that each good waiting
window keeps in its entry, and a hit marks that window lost with reason 5.
The erasure ring is deeper, so a waiting window always loses its first event
slot first. A round 39 or more after the first round of the window being
loaded aborts the load, and the window goes out on the lost path with reason
5, unless its load completes in that cycle. An early window that is not yet
ready spans at most 35 rounds and never meets this case. After the load only
the erasure rows matter. A round 42 or more after the first round of the
window in the engine raises ``abandon`` once, in the cycle after its begin,
unless the window's record retires in the cycle of that begin or the window
has no erased qubit. The store tells the latter (``erased``, set by any
loaded layer with an erased stabilizer), because the engine queries the
erasure ring only for flagged vertices. The frame accumulator then closes
the record as lost with reason 5, or cuts it short with a lost status if its
header has already left, and raises the ring-guard fault (see Frame
accumulator below).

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

The guard reaches the window in the engine in every phase. From ``start`` to
``load_done`` it is the load abort above. From there to the end of the
record it is ``abandon``, which the frame accumulator turns into its
``abandoned`` level, and the growth engine and the peeler stop on that level
in whichever phase they are (predecode, labels, growth, fusion, search,
reverse pass, record). Nothing of the window's result leaves the block. The
record source drops its items, sends no frame words and gives no carry to
the store, and the window retires as lost, so the next window of that basis
starts with an open bottom. The window was dispatched before, so the guard
watches only the windows after it, and its retire frees the basis for the
next dispatch. The engine sweeps the plane, and the next window is
dispatched once the engine reports idle, while that sweep still runs. An abandon that
comes after the record source has taken the engine's end item is ignored
there, because the engine has read everything it needs by then.

Busy count. The controller drives the ``engine_busy`` field of the
statistics event, which the BUSY counter counts, and no other unit sets
that field. A window counts from its start when
it is ready then, and an early window from the cycle after the round event
that makes it ready, until its record retires or the ring guard drops its
load. A flag set at that point keeps the field high until every engine unit
reports idle. The clear sweep runs under the next window and does not
count. The cycles in which an early window waits for its last round do not
count either. The same signal drives the busy bit of STATUS.

Registers. The controller holds these flops:

=========================================================  =======
State                                                      Flops
=========================================================  =======
cycle counter                                              20
stored round and its valid flag                            17
session table (five slots of 52 bits) and its pointer      263
taint age and taint flags                                  8
countdowns, open and first-window flags, next event slots  30
queues (four entries of 39 bits and their valid flags)     320
cursors (first flag, first round, index, erasure slot)     76
descriptor register with the session's first round         115
handshake, dispatch, reshape and busy flags                21
total                                                      870
=========================================================  =======

Results. The unit test (``dv/unit/window_ctrl``) runs the controller and the
scheduler against the window rules with a behavioral load model that reads
a layer only once its round is reported stored. Its engine model stays busy
for 1 to 80 cycles after each decode while the record tail leaves, and either
can end first. It covers short and one-round sessions, the session end at
d = 17 with C = B = 17 for every residue of the session length modulo 17 (34
to 50 rounds at one round per 600 cycles, where every session-basis final
must be loaded early, and 51 to 67 rounds with a slow engine), early
windows of the other basis that become its final, tainted rounds, engine
losses, the ring guard on waiting and loading windows
including the second waiting window of a basis, abandon, windows lost to
the queue, round events held by four waiting windows, sessions that start
while the previous one's windows wait, resets and random sessions. Each
expected window, its shape, first round, slots, ready time, lost reason,
open bottom and observable flags come from the testbench's own model of the
window rules. A window lost to the queue must have had the next two windows
of its basis made while it waited, and a started window must never have had
two good windows behind it.

The testbench expects ``reshape`` in the cycle after the last syndrome round
exactly when an early regular window of the other basis is in the engine
and that basis' final is neither lost nor empty. The descriptor must then
show the final's shape, and a dropped load in that case is an error. Two
two-round sessions at d = 5 with C = 4 and B = 2 turn the early first window
of the other basis (four layers) into a final of one layer. Other sessions
reach a final that keeps all the predicted layers, a session of 15 rounds
with a slow load meets the ring guard after the reshape, and a tainted last
syndrome round must still drop the load. The run fails unless each of these
is reached (``make build/test/results/unit_window_ctrl.result`` counts 43
reshapes, 2 of one layer, 3 of all layers, 1 ring-guard abort after a
reshape and 3 loads dropped at a lost final).

Two directed cases hold the engine at d = 5 with C = B = 2. In the first the
engine is released once round 7 is taken. The test checks that no round
event up to then waits, that window 0 of each basis goes out with reason 6,
that window 1 starts with an open bottom and that windows 2 to 7 are
decoded. In the second, round 1 is tainted, so window 0 of each basis is
lost when it is made, and the engine is released once round 9 is taken. At
round 9 each basis has three windows waiting, one of them lost. The event
must be taken at once, window 1 must go out with reason 6, window 2 must
start with an open bottom and windows 3 to 7 must be decoded.

Two directed runs send back-to-back sessions at one round a period (a round
every 600 cycles, C = B = d). In the first, one- and two-round sessions sit
between long ones (d = 17 with 57 rounds, then d = 15 with one round, d = 13
with 45 rounds and with 2 rounds, and so on), and the engine is held from
the last syndrome round of each long session until the short session behind
it has sent its readout. No round event may wait, no window may be lost to
the ring guard or the queue, and at least four sessions must start while
windows of an earlier one wait. In the second run the engine is held from
the end of a long session through three one-round sessions. Each queue then
holds windows of four sessions, at least four windows go out lost to the
queue, and no round event may wait. The long session there has 47 rounds, so
that the early load at its end is the X window, which is dropped, and the Z
final waits in its queue. A final window lost to the queue must have had two
windows of later sessions made behind it.

The busy signal is compared with the testbench's own account of the rule in
every cycle. A window counts from its start when its ready round has been
taken, or else from the cycle after that round, unless the load is dropped
then, until its retire or a ring-guard abort, and then while the engine is
not idle. The run counts 257,890 cycles of work, 38,079 cycles after a
retire or abort in which the engine model is not yet idle, and 764,525
cycles in which an early window waits, and it fails unless the last two are
reached. The abandon after load is reached while the engine decodes (20
times) and in the record tail (5 times), and both are required. During the load the guard drops the load instead (14
times). The store is not part of the test, so it does not check
layer data, carry or erasure bitmaps. Assertions in the controller check
the slot-based guard against the round difference, each taint flag against
the age of the last tainted round whenever a window is made, that a session
start never takes a table slot that a queued window still names, that a
window which is not the first of its basis in a session finds a stepped
cursor, and that no more than two good windows of a basis wait.

Each unit was synthesized as the top with ``make synth UNIT=...``. The
first three rows were run on a copy of the tree whose file list held only
the package, the RAM wrappers and the two units, because the store and the
engine units did not build against the package of that time. The other
rows were run in this tree, and the whole-block row comes from ``make
synth``. The scheduler was not synthesized again, so the last two rows for
both add its earlier figures to the controller's.

==========================================  ========  ========  ==========
``make synth UNIT=``                        Cells     Flops     Slack (ps)
==========================================  ========  ========  ==========
``bsq_window_ctrl``, before the rebuild     7,379     1,091     176
``bsq_window_ctrl``, after the rebuild      4,311     441       142
``bsq_window_ctrl``, after the area pass    3,776     417       201
``bsq_window_ctrl``, with reason 6          4,336     464       76
``bsq_window_ctrl``, pending sessions       4,935     517       146
``bsq_window_ctrl``, session table          6,094     870       240
``bsq_window_ctrl``, reshape                6,204     871       224
``bsq_basis_sched``, unchanged              80        2         845
both, with reason 6                         4,416     466
both, in the whole block, with reason 6     4,463     466
both, pending sessions                      5,015     519
both, session table                         6,174     872
both, reshape                               6,284     873
budget for both                             3,000     400
==========================================  ========  ========  ==========

The flops are counted from the flop cells of the synthesis report, which
has one more for the controller than the register table. The slack is at
the slow corner before placement, with 30 % of the period taken outside
the unit on every port. The worst paths of the controller run from the
grant through a head's session tag and the session table into the dispatch
cursors (224 ps) and from the round event to ``round_ready`` (236 ps). The
reshape of an early window takes the final's layers from the descriptor
register and the countdown, so only its enable waits for the round event. A queued window is pushed on the ready term's decision,
which does not wait for the window lengths of the round event, and the
cursor of an early window steps in the cycle after it becomes ready for the
same reason. The event slot of the next window to be made steps from flops
and the session values of the event, with the ready decision only as its
enable. Because each entry keeps its own first slot, the ring guard of the
queue no longer chains slot adders from the cursor, which is where the
slack of the pending-session version ran out.

The controller and scheduler miss both budgets, by about 3,284 cells and
473 flops. The session table and the tagged entries cost 1,159 cells and
353 flops against the pending-session version. The fourth queue entry of each basis costs 46 flops and, from the runs before
and after it, which also differ in smaller changes, about 400 cells. A
version that dropped the session values from the descriptor register (23
flops) and loaded a new session only once no window was out measured 4,719
cells and 493 flops, but it holds the round events of a new session while
the last window of the previous one decodes. Outside the operating envelope
that stalled the ingress (``overload_no_stall``, 594 stall cycles), so the
register keeps its copy.
A version whose cursor stood on the window that is out until it retired,
so that the register did not copy its index, first round and slots (37
flops fewer), measured 5,128 cells and 449 flops with the ring guard of
the queue 317 ps over the period, because the guard then needs one more
slot adder in series. Most of the other cells are the arithmetic on the
round event (window lengths, countdowns, the next event slots), the
queue entries and their shift multiplexers, the select of the session
table, and the descriptor with its dispatch multiplexers. Most of the flops are now the queues (320), the
session table (263), the descriptor register (115) and the two cursors
(76).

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
straight through as ``PairNone``. We call the others seeds, and every seed's
neighborhood is read once. The test reads only the defect and erased bits,
which the label writes of the same load leave alone, so the answers do not
depend on the timing of those writes.

A seed whose read shows exactly one seed among its Vertex slots is linked to
it when that neighbor is not erased and, with unequal space and time
weights, the edge between them is of the lighter kind. Boundary slots play
no part. A pair is decided from the read of its later seed:

* A seed linked to an earlier neighbor is a pair with it when that neighbor
  is still queued and linked or paired to the seed. Otherwise it is alone,
  because the earlier neighbor has already been answered without it.
* A seed linked to a later neighbor that is already queued waits for that
  neighbor's own read, and the rule above decides both.
* A seed linked to a later neighbor that has not arrived reads that
  neighbor ahead. The neighbor's answer is kept in a table of two entries
  until it arrives, and it then takes the kept answer without a read.

A later neighbor that is already in the table has two seed neighbors, so a
seed linked to it is alone. The answer names the partner's slot, and the
item is ``PairFirst`` when the partner comes later in (t, y, x) order
(slots 2, 3 and 5) and ``PairSecond`` otherwise.

First reads leave in item order, so the own answer of a later seed always
comes after that of an earlier one. The linked entry is probed in the cycle
after its answer, from flops: the probe works out the neighbor's vertex,
looks for it in the queue and in the table, and sends the read ahead in
that cycle. The port takes the read ahead first, then the oldest seed
waiting for its first read, and then the first read of an arriving item. A
seed waiting for a queued later neighbor follows that neighbor's answer
when it reaches the head of the queue.

When the table is full, the read ahead still goes out but its answer is not
kept. The neighbor then reads its own neighborhood when it arrives, and for
the rest of the window a seed whose earlier neighbor has left the queue
reads that neighbor again, as the earlier design did. This costs reads but
never changes an answer, and the flag is cleared at the next window.

Items wait in a queue of eight entries. An entry holds the item (22 bits)
and nothing else. A judged item is always a defect with no erased slot, so
its four erased-slot bits are free while it waits, and they hold its state
and, once its read has named one, its neighbor's slot:

===========  ==============================================
Code         State
===========  ==============================================
0110         waiting for its first read
0111         first read out
0sss         linked to the neighbor in slot sss
1sss         answered as a pair with slot sss
1110         answered, no pair
1111         read ahead, waiting for its kept answer
===========  ==============================================

A table entry holds the vertex (14 bits) and one of the codes 1sss, 1110 or
1111. The tag of a read is {epoch, entry}. An entry has at most one read
out, so its state tells an answer to its own read from an answer to a read
ahead, and a flag per entry marks a read ahead in flight. ``flush_i``
empties the queue and the table and flips the epoch, so that reads still in
the port are dropped when they return.

As an example, take the seeds (3, 4, 2) and (4, 4, 2), joined by a time
edge at equal weights, with four other seeds between them in item order.
The read of (3, 4, 2) shows one seed neighbor, in slot 5. The probe a cycle
later finds (4, 4, 2) neither queued nor kept, reads it ahead and takes a
table entry. That read shows one seed neighbor, in slot 4, so (3, 4, 2) is
answered ``PairFirst`` with slot 5 and the table holds ``PairSecond`` with
slot 4. When (4, 4, 2) arrives it takes that answer, and the port is read
twice for the pair.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Port
     - Dir
     - Use
   * - ``geom_valid_i``, ``geom_i``
     - in
     - window geometry (``vp_geom_t``), the basis and the two weights are
       used
   * - ``flush_i``
     - in
     - drop every item, kept answer and read in flight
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

``in_ready_o`` is the queue's room flag, a register. ``nbr_valid_o`` and
``nbr_req_o`` depend on ``in_valid_i`` and ``in_item_i`` in the same cycle,
so the growth engine must drive the items from flops. They no longer depend
on ``nbr_rsp_i``, because the read ahead leaves from the probe, and an
arriving item reads at once only while the table is empty and no probe
runs. ``out_valid_o`` and ``out_item_o`` come from the entries, so the head
leaves a cycle after the answer that decides it.

The unit test loads 20 windows at d = 17 ahead of the predecoder and counts
the cycles from the first item to the last answer, with no backpressure
(``make build/test/results/unit_predecoder.result``). It also checks every
window's reads against one a seed, and it prints the windows in which the
table ran full, whose extra reads it allows:

=============================================  =====  ======  =====  ============
Predecoder                                     Items  Cycles  Reads  Items/cycle
=============================================  =====  ======  =====  ============
five entries, two reads for a linked seed      5,976  7,097   3,588  0.84
one read a seed, eight entries                 5,976  6,310   2,776  0.95
=============================================  =====  ======  =====  ============

These windows hold 2,756 seeds.

The test's random windows reach 8 % defects, far denser than p = 1 %, and
in those the table ran full in 6 of 300 windows. Each answer is checked
against the reference model's pairs, at weights (2, 2), (3, 2) and (2, 3),
and the test counts the pairs across the heavier edge that are left
unpaired.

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
   * - five entries, two reads for a linked seed, before
     - 1,137
     - 119
     - 161.3
   * - one read a seed, read ahead from the answer
     - 4,415
     - 236
     - -58.4
   * - one read a seed, probe and answers from flops (this design)
     - 3,572
     - 250
     - 32.9
   * - budget
     - 1,200
     - 120
     - 0

The figures were taken before placement on the unit alone, with its ports
at 30 % of the period each. The predecoder misses its cell budget by a
factor of three and its flop budget by a factor of two. Most of the cells
are the vertex compares: the probe and the head compare a vertex with every
queued entry, and the arriving item, the probe, the answer and the head
each compare one with the table. The flops are the eight entries (176), the
two table entries (38), the probe's vertex and the per-entry read-ahead
flags. In the first version the read ahead left in the cycle of the answer,
and the answer's neighbor vertex and its compares lay between the port's
answer and the next request. The worst path now runs from ``in_item_i`` to
``nbr_req_o``.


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

The flag for the window's last layer is worked out whenever the extractor
moves on to the next layer, and again on ``reshape``, because the window may
have become a final with fewer layers. The controller reshapes only before
the new last layer reaches the extractor, and an assertion checks this.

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

The figures are from ``make synth UNIT=bsq_defect_extractor NUM_CORES=2``,
and the run with ``NUM_CORES=1`` in this tree gives the same 1,330 cells and
112 flops. A variant that hid a stale word register behind a valid flag
instead of clearing its 64 bits at a start, an abort and the end of an
erasure layer measured 1,334 cells with 17.7 ps of slack, so it was not
kept. The extractor now meets its flop budget. Most of its flops are the word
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

A second channel (``load_wr_valid_i``, ``load_wr_i``) carries the load's
writes. It sets only the defect and erased fields of its center, so it
touches one bank, and it is registered and placed like the first channel
with its own placing block. Each bank is its own register file with its own
write port, so the two writes land in the same cycle when they fall in
different banks. The client keeps them apart: the label stage holds a label
write for a cycle when the load writes the same bank (the same layer
residue and row-pair parity), and an assertion checks that the two never
meet. An aux write waits while either channel writes its bank.

An answer reflects every write of the first channel presented up to the
cycle before it, so the answer to a request presented in cycle c reflects
those writes up to c + 2. The bank read takes place in cycle c + 1 and sees
the writes presented up to c - 1. The pipeline keeps the last two writes of
the first channel (37 bits each) and takes the one presented in the current
cycle as well, and in cycle c + 2 it corrects the seven fields with the
writes of cycles c to c + 2.

Writes of the second channel are not corrected, so a request presented in
cycle c sees them only when they were presented up to cycle c - 1, and the
fields they set are undefined in an answer to a request of the cycle they
are presented. The load has one reader, the predecoder, and the growth
engine hands it a layer only once the load has written the two layers
above it (or the whole window), one cycle or more after the last of those
writes, so the predecoder never reads a vertex the load has written since.
Correcting these writes as well took three more writes in the correction
and 1,390 cells in ``make synth UNIT=bsq_vertex_plane``. A write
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

The plane still depends on that behavior of the register file, for both
channels, and the flop model in ``bsq_ram_1r1w`` keeps it: such a read
returns X in the written bits only. The plane and predecoder unit tests run
on that model, and the plane test counts the reads whose center word is
written in the cycle its banks are read. Neither the Liberty nor the LEF of
the register file states what such a read returns, so this is an open
issue. Keeping the read and the write a cycle apart needs the write to wait
at its bank, and the write after it then also waits, so a bank needs a queue
of writes and the correction one more age per queue entry. Treating the
whole word as unknown is not enough on its own, because the record holds
only the written fields, not the rest of the word.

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

``aux_ready_o`` is low while a write waits. A write is taken into a
one-entry buffer and reaches its bank in the cycle it is taken when the
plane does not write that bank, or later. The sweep leaves the table alone,
so the table can be written while the sweep runs. A read is taken only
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

The sweep writes the vertex words of all six banks to untouched (all-ones
label, g 0, no defect, not erased). It runs after reset and on
``sweep_start_i``, one address a cycle in each bank, and ``sweep_busy_o`` is
high until every bank has passed word 63. The spare words of the odd banks
are skipped, because the label stage writes every label table entry and
pair list entry of a window before the peeler reads it. ``init_done_o``
rises at the end of the first sweep and stays. A start during a sweep
begins it again from word 0.

The next window may read and write the plane while the sweep runs, as long
as every word it touches has been swept in its bank. Each bank keeps its own
sweep address, and a window write to a bank (either channel or the aux port)
takes the bank's write port for that cycle while the sweep of that bank
waits. The other banks go on, so a write is never held and the sweep of an
undisturbed bank still takes 64 cycles. The plane reports on
``clear_layers_o`` how many layers are clear in every bank. Layers 3q to
3q + 2 sit in even-bank words 5q to 5q + 4 and odd-bank words 4q to 4q + 3,
so they count as clear once the slowest bank has passed word 5q + 4, and
the count is a cycle late. After a sweep it reads 36.

The plane port holds a load item until its layer is below ``clear_layers_o``. That
is enough for every client, because the predecoder and the label stage only
touch layers the load has passed (up to one layer above the center), and
growth and peel start after the load is done. Assertions check in each bank
that no read, write or load write reaches a word the sweep has not passed,
and that the sweep never takes a bank a window write uses. The plane's unit
test runs its traffic under sweeps as well, and fails unless each count
below reaches 500. ``make build/test/results/unit_plane.result`` gives 3,761
reads and 2,719 cycles with writes under a sweep, and 1,136 cycles in which
the sweep of a bank waits for a window write.

In ``make build/test/results/top_latency_short.result`` 3 of the 222
windows load cold, in 174 cycles on average (11 windows and 174 cycles in
``top_latency_short_no_predecode``). A cold load that began only after the
sweep took 129 cycles on average in that test, against 132 under the sweep,
so the load seldom catches up with the sweep. A single sweep address for all
six banks, held for a cycle by every window write, gave 191 cycles, because
the load's own writes stretched the sweep. These three means were measured
together on an earlier tree, which had more cold windows.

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
   * - ``reshape_i``
     - in
     - an early window became a final, take the last layer from ``geom_i``
       again
   * - ``nbr_valid_i``, ``nbr_req_i``
     - in
     - neighborhood read (``vp_nbr_req_t``), one a cycle
   * - ``nbr_valid_o``, ``nbr_rsp_o``
     - out
     - answer (``vp_nbr_rsp_t``), three cycles after the request
   * - ``wr_valid_i``, ``wr_i``
     - in
     - field write (``vp_wr_t``), one a cycle
   * - ``load_wr_valid_i``, ``load_wr_i``
     - in
     - defect and erased write of one vertex (``vp_wr_t``), one a cycle, on
       a bank the first channel does not write in that cycle, seen by
       requests of the next cycle on and not corrected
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
   * - ``clear_layers_o``
     - out
     - layers the sweep has cleared in every bank, 0 to 36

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
   * - center row picked per residue, before
     - 7,159
     - 389
     - 134.3
   * - second write channel, corrected like the first
     - 9,089
     - 427
     - 245.5
   * - second write channel, not corrected
     - 7,788
     - 408
     - 204.7
   * - sweep address per bank, under the next window (this plane)
     - 8,060
     - 456
     - 159.8
   * - budget
     - 5,500
     - 650
     - 0

The plane misses its cell budget by 2,560 cells. The second channel adds its
placing block (335 cells), its write stage and the bank data and masks.
Corrected like the first channel, its three writes made the correction of
the read pipeline 1,270 cells larger, because each is checked against all
seven fields although it sets two bits of one of them.

The sweep under the next window takes 272 cells and 48 flops: the six sweep
addresses with their carry bit, the low-water mark and the clear-layer
count. A single front address with each bank at most one word behind it
saves 36 flops but comes to 8,320 cells, and with it the mean cold load of
``top_latency_short_no_predecode`` was 147 cycles, against 130 with an
address per bank on the same tree. The bank write data picks the cleared
value last, after the three window writes, because picking it first put the
bank decode of the first channel on the data path (122.3 ps). These figures
and the row of this plane come from the full file list, on which the
uncorrected second channel gives 7,788 cells, 408 flops and 204.3 ps.

Before the second channel, of the 7,159 cells the read pipeline took 3,864
(212 flops), the write and aux masks, the bank ports and the write record
2,649 (177 flops), and the two blocks that place a vertex in the banks 322
and 324. In the read pipeline the lane picks take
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

Plane port
~~~~~~~~~~

The plane port (``bsq_plane_port``) sits between the engine units and the
vertex plane, and it also takes the gates that join the other units. Its only
state is the record of who asked for a neighborhood read, three stages of
three client bits. Every other output is a merge or a multiplexer of its
inputs, so it adds no cycle to any path.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Signals
     - From
     - Rule
   * - neighborhood reads
     - predecoder, growth engine, peeler
     - requests ORed by valid, the answer's valid to the client whose bit
       leaves the record with it
   * - field writes, aux requests
     - growth engine, peeler
     - ORed by valid
   * - list banks, erasure queries
     - growth engine, peeler
     - the peeler's while ``peel_active`` is high, else the growth engine's
   * - load items
     - defect extractor
     - passed to the growth engine once the item's layer is below
       ``clear_layers_o``
   * - sweep start
     - peeler, growth engine
     - ``done`` ORed with the growth engine's sweep request
   * - round begin
     - ingress, window controller
     - the begin handshake to the window store
   * - engine idle
     - window store, engine units, frame accumulator, vertex plane
     - AND of the idle flags and ``init_done``
   * - events
     - ingress, window controller, defect extractor, growth engine, frame
       accumulator
     - OR of the ``event_t`` buses to the registers

The merges rely on the clients never asking in the same cycle, which
assertions at the end of the module check for each port, together with the
peeler being active only while the growth engine is idle.

``make synth UNIT=bsq_plane_port`` gives 855 cells, 9 flops and a slack of
487.3 ps at the slow corner before placement. The worst path runs from
``peel_active_i`` to the list addresses, port to port, so in the block the
timing is set by the paths in the peeler and the plane. The module has no
row in the budget, so ``make synth`` counts it to the top level.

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
plane, labels its vertices behind the load, grows the clusters in steps until
no cluster is active, and hands the result to the peeler. It
holds no plane word anywhere. Every plane access goes through the plane's
neighborhood port and field writes, so the engine keeps only entries of a
vertex index and a label, and the fields of the one neighborhood it is
evaluating. The work is split over five submodules:

=========================  =====================================================
Module                     Work
=========================  =====================================================
``bsq_growth_engine``      load register, phase control, port sharing, result
``bsq_growth_label``       predecoder hand-off, pair codes, labels, row buffer,
                           growth at load without the predecoder
``bsq_growth_list``        packed list on one or two banks, used twice
``bsq_growth_grow``        grow phase, two entries a cycle, one read a cycle
``bsq_growth_fuse``        fusion phase, one fusion-list entry a cycle
``bsq_growth_pkg``         vertex index arithmetic and list sizes
=========================  =====================================================

A vertex index is {t * 18 + y, x}, 13 bits, so every neighbor is a constant
offset away (8 rows up or down plus the row parity's column step, or 144 for
the layers below and above). The layer comes back from the row as half the
row times 57 (64 - 8 + 1, two adds) shifted down by 9, which is exact for
every 10-bit row. As an example, row 615 gives 307 * 57 = 17,499, and
17,499 / 512 rounds down to layer 34, so y is 615 - 612 = 3.
A list entry is a label and an index, 21 bits with 8-bit labels, so a 64-bit
word holds three of them, and 22 bits (two a word) without the predecoder.

Load and labels
^^^^^^^^^^^^^^^

The load register takes one ``load_item_t`` a cycle. A vertex that is a
defect or touches an erased edge is written to the plane (defect and erased
bits) and kept as a candidate in the candidate store described below. Bare
markers only count layers. Load writes go through the plane's
second write channel and label writes through the first, so both are
written in one cycle unless they fall in the same bank. Then the label
write waits a cycle, and the load goes on.

The label stage takes the candidates back in order and hands a candidate of
layer t to the predecoder once layer t + 2 has ended or the window's last
item has been written. The answers come back in order, and each one is
decided in the cycle it arrives. Without the predecoder nothing waits for
later layers, because rule 2 of Load looks only at the row above, so a
candidate is decided as soon as the store hands it out, which is once a later
row has opened or its layer has ended. A pair vertex gets the pair code of its
partner's slot and g = ceil(w/2) in one write, and the first vertex of a pair
goes on the pair list through the aux port. Any other vertex takes the label
of its erased up-neighbor (slot 0 first) or a new label. The new label is
counted by the engine and allocated in the cluster table, and its first
vertex goes into the label table. An inherited label is an update of size 1,
parity and commit, followed by a union when both up-neighbors are erased and
carry different labels. An erased boundary edge in slots 0 to 3 sets the
boundary flag. The labelled vertex is then pushed onto the frontier list.

The decision is registered into an act stage, which sends the frontier push
in its first cycle, the plane write in its first cycle unless the load
writes the same bank (layer residue, from a constant table, and row-pair
parity), and the table request and the aux write as soon as their ports
take them. The next answer is decided in the cycle the act stage finishes,
so with ready ports we label one vertex a cycle. A vertex stays a second
cycle only when it needs a union, because the table takes one request a
cycle, when its plane write waits, or when a port is busy.

Without the predecoder the labels follow the load in the same layer, and two
things would hold them up. The plane holds an aux write while its bank is
written, and the label table of labels 0 to 127 lies in one bank, so the
label stage puts its label-table writes into a queue of eight and goes on.
Growth does not read the table, so the labels are done when the last vertex
is, and the queue drains during growth. The result goes to the peeler,
which reads the table, only once the queue is empty. The label write and the
load write also meet on a bank far more often than two layers apart, so the
load write waits a cycle instead, because the load runs ahead of the labels.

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

The candidate store uses the fusion list's register file, which is idle
during load. It keeps one 64-bit word for every row (t, y) that has a
candidate: the layer and row in the low 11 bits and, for each of the eight
columns, a field of the defect bit and the four erased slots. The first
candidate of a row writes the whole word, so no stale lane survives, and
later candidates of the row write only their own lane through the mask. A
word is read once a later row has been opened, or once its own layer may be
labelled, because no later item can fall in that row then. The reader keeps
the word in flops and hands out its candidates lowest column first from a
register, one a cycle, and the next word is read while the last candidate
of the current one goes out.

The store never holds the load back for a layer. A candidate of layer t
waits only until layer t + 2 has ended, so while the oldest candidate
waits, the store holds rows of three layers at most, which is 54 words at
d = 17. The load waits for a free word only when 63 of the 64 words are in
use (255 of 256 without the predecoder), and the oldest row can be labelled
by then. The remaining limits of load are therefore the documented ones,
labels, pairs and frontier entries. An assertion (``a_store_no_wait``)
checks that the load never waits for room while the label stage waits for a
layer. For example, 95 erased data qubits, each on its own, in the first
three rounds of a d = 17 window give 190 candidates in 54 rows, and the
window decodes. The same 189 qubits a round at seven columns give 378
candidates in the same 54 rows.

A candidate that the predecoder has been offered but not yet taken stays
offered when the window is abandoned, because the predecoder's input must
not be withdrawn. Its answer is then taken and discarded with the others.

An early-load abort clears the stage. An aux write the plane has not taken
yet is kept in the act registers until it goes, and no vertex is decided
meanwhile. The stale entry is harmless, because the next window writes every
label it uses before the peel.

``dv/unit/growth_load`` runs the windows of ``dv/unit/growth`` with the
predecoder and the vertex plane of the design in place of the stand-ins of
``dv/unit/growth``. The plane takes every write and serves the predecoder,
and the stand-in plane still serves the growth phases. With ready ports the
test fails a window in which answers wait more cycles than the label
stage's unions, the cycles in which the cluster table takes no request and
the cycles in which a label write waits. It prints the load items,
candidates, label stalls, waiting label writes and port reads of each
window.

It ends with 20 cold loads of whole windows at d = 17, p = 0.5 % (34
layers, C = 17, phenomenological noise, no erasure), with items offered one
a cycle, and prints the cycles from ``start`` to the last label of each
(``make build/test/results/unit_growth_load.result``):

=================================================  =====  ============  ===========
Cold load at d = 17, p = 0.5 %, 20 windows         Items  Cycles, mean  Cycles, max
=================================================  =====  ============  ===========
two write channels, two reads for a linked seed    143.1  289.0         337
one read a seed, five entries                      143.1  247.9         296
one read a seed, eight entries (this design)       143.1  211.7         256
=================================================  =====  ============  ===========

With two reads for a linked seed, the first window took 244 port reads for
137 seeds. With one read a seed and eight entries, the 20 windows took
2,898 reads for 2,827 seeds, because a few windows ran the read-ahead table
full and read some seeds twice. The eight-entry figures before the answers
were taken from flops were 202.1 and 238 cycles. The earlier figure of this test, with the
predecoder stand-in and one write port, was 248 cycles for the d = 17,
p = 1 % window ``random d=17 k=0``. With the present model's windows (140.3
items a window) the test gives a mean of 206.9 cycles and a worst of 255,
both with the candidate store and with the fusion list it replaced.

The growth testbenches also load windows of erased data qubits, each on its
own, in a d = 17 window of 34 layers (C = 17, closed bottom, weights of 2,
no defect). Every qubit gives two candidates and one label, so these windows
push the label, frontier and store limits without any growth. They run with
ready and with busy ports, and each is compared with the model:

.. list-table::
   :header-rows: 1
   :widths: 56 16 28

   * - Erased qubits
     - Candidates
     - Model and engine
   * - 94, 95, 96 and 108 at columns 2, 6, 10 and 14, rounds 0 to 2
     - 188 to 216
     - decoded, no growth
   * - 150 and 192 at the same columns, rounds 0 to 5
     - 300 and 384
     - decoded
   * - 193 at the same columns
     - 386
     - lost, reason 3
   * - 189 at columns 2 to 14 (even), rounds 0 to 2
     - 378
     - decoded
   * - the same with columns 0 and 16, every vertex of layers 0 to 2
     - 432
     - lost, reason 3
   * - 126 at columns 2 to 14, rounds 0 and 1, with columns 0 and 16 in
       rounds 0 to 6
     - 378
     - lost, reason 2

Without the predecoder the larger capacities decode every one of them
(``unit_growth_no_predecode``).

The load takes one item a cycle, one more than the items. The rest is the
tail after the last item: the candidates of the last two layers, which wait
for the window's last item (13 cycles a window with a candidate waiting for
its layers), and the queue of the predecoder, which is full in 39 cycles a
window, because a seed linked to a later neighbor holds up the items behind
it for six to eight cycles.

The cold-load budget is 150 cycles, and it is missed. The load alone takes
one cycle an item, and these windows hold 119 to 169 items, so no load at
one item a cycle meets 150 cycles for the worst of them. The figures above
leave out the defect extractor, which offers the items (see Defect
extractor).

Growth at load
^^^^^^^^^^^^^^

Without the predecoder the neighborhood port is idle during load, and the
label stage uses it to take the first grow step of most vertices while the
window loads (see *Boneset-QEC decoding algorithm*, Growth, Step 1 at load).
A judged vertex grows at load when it is a defect with no erased slot and
both weights are 2 or more. Its label write then also sets g = 1, so the
write costs nothing extra. Once the vertex has finished in the act stage,
its table allocation has been taken, and its vertex goes into a read queue
of eight. The queue reads one center a cycle, in order. The answer's slots
0, 1 and 4 name the earlier neighbors, and each one that shows g = 1 across
an edge of weight 2 gives a union of the two labels. Slots 2, 3 and 5 are
never used for a union, because the plane corrects an answer for writes made
after the read, so a later vertex can already show its g there. Their
defect and erased fields can also be stale, because the load's writes are
not corrected, and nothing reads them.

The unions of one vertex form a group of up to three, kept in slot order in
a queue of four groups, and the head group sends one union a cycle on the
table's merge port. The label stage's own request goes first, unless a union
is already on offer, because an offered request is never withdrawn. A read
goes out only while the groups and the reads in flight are fewer than four,
so every answer finds room, and a vertex is decided only while the read
queue has room for it. The unions leave in vertex order and slot order,
which is the order of the fusion list of step 1, so in a window without a
deferred vertex the table gives the model's roots.

A read also takes the plane word of the layer above. While the sweep still
runs, the head of the read queue waits until the load has ended that layer,
whose items the load took only once the sweep had cleared it. After the
sweep, reads go out at once.

Whether a vertex stays on the frontier list is decided when it is judged,
without the read. It can have every edge complete only in row d of a closed
top layer, and then only when both up slots are vertices that grew at load
with ws = 2, and the slot below is absent or such a vertex with wt = 2. The
label stage keeps three rows of flags for this, each with its layer: row d-1
of the newest layer seen and row d of the two newest. A flag pair says
whether the vertex grew at load or was labelled otherwise (deferred). Such a
vertex is not pushed, and ``drop_o`` tells the engine, which counts it
against the frontier list as if it had been pushed. A row-d vertex of a
closed top layer with a deferred earlier neighbor is deferred itself,
because step 1 would take it after that neighbor grows. An assertion
compares the decision with the read of the vertex.

When the labels are done, the engine looks at two flags of the label stage.
If any vertex grew at load, step 1 is counted at once (the growth-step
event). If in addition no vertex was deferred, the engine goes straight to
the sync find of step 2. Otherwise step 1's grow phase runs with the
first-step flag. In that phase an entry whose g is already 1 is pushed back unchanged,
and a deferred entry takes the g of its slots 2, 3 and 5 as 0 for its own
push-back, while it still acts on those edges. The grow phase's fusion
count starts from the unions found at load, and the capacity rule of step 1
is that of the decoding algorithm (Step 1 at load). The dropped
vertices stay in the frontier count through step 1. A window with a single
deferred vertex thus gains only its step-1 fusion entries, because its
grow phase still reads every entry of an odd cluster, the singletons grown
at load included, only to push them back.

In the default build the predecoder owns the port, and every one of these
signals is a constant, in the label stage and again in the engine, because
the units are synthesized apart. A yosys equivalence run (``equiv_simple``
and ``equiv_induct`` over two cycles, flattened) proves the default build's
growth engine equal to the one without growth at load in all its 8,826
cells. ``make synth UNIT=bsq_growth_engine`` and ``make synth
UNIT=bsq_growth_engine BUILD=no_predecode`` (``NUM_CORES=1``) give these
figures, with the slack at the slow corner before placement:

==============================  ======================  ======================
Figure                          Default                 No predecoder
==============================  ======================  ======================
engine cells                    15,309                  21,541
engine flops                    1,461                   2,368
label stage cells               1,495                   4,541
label stage flops               143                     688
worst setup slack               69.6 ps                 55.1 ps
==============================  ======================  ======================

Without the predecoder the read queue (112 flops), the group queue (156),
the row flags (69) and the counts take 368 of the label stage's flops, and
most of its cells are the queues' selects.

Packed lists
^^^^^^^^^^^^

``bsq_growth_list`` keeps a circular list of packed entries. A push group has
up to seven inputs (an entry's own pushback and six absorbed neighbors, of
which at most six are valid), and without the predecoder two more for
skipped entries (see Grow phase). Each valid input has a place in the group,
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
never holds entries of two groups. The fusion list keeps one label for a
group and its buffer. The frontier list takes a label with every input,
because the grow phase pushes back two skipped entries of different clusters
in one group, so its buffer keeps whole entries.

The reader delivers entries from its head to a limit set at the start of a
phase. The fusion list's reader delivers one entry a cycle and reads the next
word in the cycle it delivers the last lane of the current one. The frontier
list's reader keeps two output registers and fills them lane by lane, two
entries a cycle, and reads the next word as soon as the head's word is in
hand, so that the two entries of a cycle can lie in two words. The grow phase
says which of the two it took, and an entry left in the second register
moves to the first. The engine also runs the reader in the start cycle
of a phase, with the new limit, so the first word is read then and the first
entry is delivered in the phase's first cycle. A register file holds its output until the next
read, so no word is copied into flops. For each bank the reader keeps the
address of its last read and which lanes of that output are still good. A
lane stops being good when it is written, because the output still shows
the old value. A read that meets a write to the same word goes ahead,
because the register file returns garbage only in the written lanes, and
those lanes are marked as not good. The word is read again only if the
reader comes to one of them. In the frontier list this happens in the word
where the previous step's entries end, and the reader never needs those
lanes there. The reader can be rewound to the oldest entry not yet
evaluated, counted up to three a cycle (one entry evaluated and two
skipped). The fusion list is built with ``Live`` set, so its limit is
always the tail. In the fusion phase the tail stands still, because the list
takes no appends then.

==============  ============================  ===================================
Instance        Storage                       Use
==============  ============================  ===================================
``u_frontier``  the plane's two list banks    frontier list, 384 entries
                                              (1,024 without the predecoder)
``u_fusion``    ``fakeregfile_64x64``         fusion list, candidate store during load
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
Appends past ``fusion_depth`` lose the window the same way.

A lone defect at the end of an error chain of weight (d-1)/2 grows as a
ball until it touches the side boundary the chain starts from. Its lists
stay far below their capacities. ``unit_growth_lone`` and
``unit_growth_lone_no_predecode`` grow such a defect for every d from 3 to
17, every WEIGHT with space and time weights of 2 or 3, both bases, every
frame row, both sides and layers 0 and d-1 of a first session-basis window
(C = B = d), 2,560 windows for each build. Each window is compared with the
model in full after growth, with the model's search ring made deep enough
that only growth decides, and the engine must not lose any of them. The
worst windows at d = 17 are the same in both
builds (``make build/test/results/unit_growth_lone.result``):

=====  =====  =======  ===============  ================  ============
ws     wt     Cluster  Frontier, model  Frontier, engine  Fusion list
=====  =====  =======  ===============  ================  ============
2      2      824      249              249               16
2      3      506      221              221               16
3      2      1,104    354              353               16
3      3      824      249              249               16
=====  =====  =======  ===============  ================  ============

The engine's frontier figure is its own count, in which an entry leaves
when it is evaluated. The peak fusion list of a step is 16 at d = 17 and
d - 1 below it. The label stage gives one label, and the counts of the
grow phase (11 bits) and the cluster sizes (13 bits) hold every window
vertex. The clusters pass ``bfs_depth`` from d = 11 (ws = 3, wt = 2) in the
default build and from d = 15 without the predecoder, which is the search
list's limit and not one of the growth engine.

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

The grow phase takes up to two entries a cycle off the frontier list and
issues a find for each, the older one on the table's lane a and the other on
lane b. An entry waits in one of eight find slots (twelve without the
predecoder) until its answer is in, and
the entries leave the find slots in list order, up to two a cycle, as soon as
their answers are known. An answer is used in the cycle it arrives. What
happens next depends on the entry's cluster:

* An entry of an active cluster, or of a boundary cluster, moves to one of
  four read slots and is read from the plane. At most one entry a cycle is
  read, so the neighborhood port still sees one center a cycle.
* An entry of an even cluster is skipped. It goes to a skip stage of two
  entries with its root and its vertex index, and the stage pushes it back to
  the frontier list in the next cycle in which the write stage pushes nothing.
  Without the predecoder the two also join a write-stage group of up to four
  pushes while the frontier list's buffer is empty, as inputs 7 and 8 placed
  after the group. The buffer then never holds more than four entries when a
  group arrives, as before.

An even cluster keeps all of its entries on the list from step to step, and
from the third step of a window at d = 17 they are most of the list.
Skipped entries go through at up to two a cycle, and the plane never sees
them. The stages are:

=====  ===========================================================================
Stage  Work
=====  ===========================================================================
R      list words read, up to two entries into the reader's output registers
F      up to two entries taken, a find for each, vertices into find slots
D      answers in, up to two entries dispatched in order: at most one read,
       the others skipped
E      fields arrive, root from the read slot: forwarding, weights, completion,
       absorbs, appends
W      one plane write (absorbed labels by slot mask, the center's g), pushes,
       size updates, appends
=====  ===========================================================================

An entry is read only once its answer is in, so the first entry of a step
reaches E 7 cycles after its find. A find slot is taken from the find to
the cycle after the dispatch, 5 cycles, so two entries a cycle would need ten
slots. Eight slots keep 1.6 entries a cycle going, which only a long run of
skipped entries notices, and their pointers count modulo a power of two.
Without the predecoder most entries of a late step are skipped, so that
build has twelve slots, which keep two a cycle going. Four
read slots cover the 4 cycles from a read to E at one a cycle. The dispatch
decision takes the table's answer straight from its output flops, and the
read it gives goes to ``nbr_valid_o`` in the same cycle, so the read enable
is formed from the candidates directly rather than from the dispatch
decision.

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

An entry that cannot be finished at E is turned back. It stays in its read
slot, and the read slots are read again from it onwards before any new entry
is dispatched to a read, so a turn-back costs 4 cycles and no find is
repeated. An entry is turned back when the write stage is still busy, or
when it has space edges between two erased-flag vertices or from an
erased-flag vertex to the boundary. In the last case the engine issues one
erasure query a cycle, and reads and dispatch wait while more than one query
is left, so that the entry comes back after the last answer (two cycles after
its query). Finds of new entries go on while an entry is turned back, up to
the eight find slots.

Skipping changes only the order of the frontier list, and cluster membership
and every g after a step do not depend on that order (see *Boneset-QEC
decoding algorithm*, Growth, Order within a step). We still have to keep the
following intact:

* Reads and forwarding. The entries that are read are read in list order, one
  a cycle, exactly as before, and a skipped entry writes nothing. The plane's
  correction and the forwarding between E and W therefore see the same
  sequence of reads and writes as if every entry had been read.
* Turn-backs. A turned-back entry and those behind it are read again from
  their read slots. A skipped entry never enters a read slot, so it is never
  read or pushed twice.
* Abandon. An abandon drops the skip stage with the write stage, and the find
  slots are emptied as their answers come.
* Frontier capacity. A skipped entry leaves the count of entries not yet
  taken in the same cycle in which its pushback enters it, so the count seen
  by every later check is the model's count, which takes and pushes back an
  entry one at a time. A boundary entry only leaves the count. Skipping it
  would lower the count ahead of active entries that come before it in the
  list and could hide a loss the model sees, so a boundary entry is read and
  dropped at E in list order. It costs one cycle, once, because it is not
  pushed back.
* Size updates. The table takes an update only beside a lane a find, so while
  a second entry is ready the size-update queue holds back until it has two
  updates, and an update once offered stays offered until the table takes
  it.

The skip stage's two entries go in as the first two inputs of the push group
(inputs 7 and 8 without the predecoder), each with its own label, so the
frontier list keeps a label for each entry (see Packed lists). The frontier reader hands out up to two entries a cycle
and is told how many were taken.

The write stage counts the places of its pushes from its absorb mask and
hands the list one label and the vertex indices, without gating them, since
the valids say which ones count. Its appends go through an append queue of
two entries, each with the root, the center and the slot mask. The head of
the queue sends its first appends, as many as a list word holds (three a
cycle, two without the predecoder), and an empty queue passes the write
stage's mask straight on and keeps only what is left over. The appends of
one entry therefore stay together and in slot order, and no entry's appends
overtake those of an earlier one. The capacity check counts an entry's
appends when it enters the write stage, as the model counts them. The write
stage puts an entry's size update into a queue of four slots (eight without
the predecoder), one
slot an entry. A slot holds up to 7 and goes to the table in steps of at most
3, one a cycle, and an entry whose root is that of the last slot adds to it
while the sum fits. An update takes the table's second find lane, so while a
second entry waits to be found the queue holds its updates back until it
has two of them (six without the predecoder, where runs of skipped entries
need both lanes). The write stage is busy only while the size queue is
full or the append queue has no room. Boundary clusters are dropped at E.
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
claim's write leaves with it, so the label read of an entry is corrected
only for a claim that is still waiting in U. The plane corrects every later
response for the write. The claim's two pushes leave a cycle later from
registers, so the table's ready does not run on into the frontier list's
write mask. The capacity check of a claim counts the two pushes of the
claim before it, which are not in the engine's count yet, and a phase that
ends with a claim stays one cycle longer for its pushes.

Without the predecoder there is no pair, so no label changes after growth
has read it. The grow phase then appends the label it read on the slot
(with the forwarding of the write stage) in place of the vertex index, and
the fusion phase sends each entry from the list straight to U, with no plane
read. U waiting for the table holds the list, and nothing is turned back.
The write stage and the append queue keep the six labels of their entry for
this.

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
entry other than a claim leaves U, or the cycle after a claim leaves it. The result goes to the peeler as a
``grown_t`` with the label and pair counts and the lost reason:

====================================================  ======
Condition                                             Reason
====================================================  ======
a label past ``cluster_cap``                          2
a pair past ``pair_cap``                              3
a frontier push or a fusion append past its capacity  3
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
request is never withdrawn. The engine then starts the plane sweep and
sends a sync find, and goes idle when the find is answered, because the
answer comes after every request the table has taken. It does not wait for
the sweep.

A window that the window controller abandons (ring guard) is stopped in
whichever phase it is in. The record source holds ``engine_abandoned`` high
from the abandon until the next window's load is done, so the engine
(``abandoned_i``) acts on its rise only, while it works on a window after
its start. From then on:

* In Load and Label, the remaining load items are taken and dropped, no
  candidate goes to the predecoder, and the answers it still owes are taken
  and discarded. The vertex in the act stage finishes its table requests.
* In Grow, no entry is taken from the list or evaluated, the finds in flight
  are answered and dropped, the write stage, the skip stage and the erasure
  queries are dropped, and the size-update queue keeps only the update the table is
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
not counted. Step 1 taken at load is counted when the labels are done (see
Growth at load).

Connection
^^^^^^^^^^

The engine's plane ports carry the plane's own names and types
(``geom_valid_o``/``geom_o`` at window start, ``nbr_*``, ``wr_*``, ``aux_*``,
``list_*`` for both banks, ``sweep_start_o``/``sweep_busy_i``) and are merged
with the predecoder's and the peeler's by valid. A neighborhood response must
reach only the client that asked for it three cycles earlier, because the
predecoder takes any response whose epoch bit matches its own. The
predecoder ports are ``pd_in_*`` (candidates) and ``pd_out_*`` (answers). The
cluster-table ports are those of ``bsq_uf_table`` (finds on both lanes in
the grow phase, the sync find on lane 0).
``abandoned_i`` takes the record source's ``engine_abandoned``.
``reshape_i`` takes the window controller's pulse for an early window that
has become a final, and the engine copies the descriptor again on it, so the
labels made from then on, growth, fusion and the peeler use the final's
commit layers. The grow phase reads a vertex only once its find has been
answered, so a go-round of the table delays the read and costs no turn-back.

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
that every answer carries the label of the oldest find in flight, that every
response at E is the vertex of the oldest read slot, and that the skip stage
never pushes beside the write stage.

After the rate windows, so that the random windows stay the same, the test
runs windows in which the grow phase skips entries. Two d = 17 windows of 12
layers hold sixteen time runs of four seeds, which merge into even clusters
in the first step (some of them at the side boundaries), and one seed that
grows for ten steps and takes several runs in, which makes them odd and
growing again. The first runs with ready ports, the second with busy ports
and table stalls. Six random windows at d = 17, p = 0.5 %, found by the model
to take four steps or more, follow, the last two with erased qubits
(p_e = 0.5 %) and four with busy ports, two of them also with table stalls.
Two more windows are abandoned in a grow phase in the cycle in which the
first entry is skipped. Each window must skip entries, and the run must skip
an entry from every lane of a list word. At the end the test prints the grow
and fusion cycles an entry of the random windows with ready ports that are
not lost, fill included, the skipped entries and the turn-backs by cause. ``dv/unit/growth_no_predecode`` runs the same
in the build without the predecoder, and ``dv/unit/growth_bound`` fails a
window whose grow and fusion phases take more than one cycle an entry plus 24
cycles a step.

Windows for growth at load follow the directed ones, with ready and with
busy ports: two defects across a diagonal edge of weight 2, three defects
in row d and row d-1 of one layer with a closed and with an open top (the
closed top drops the row-d defect), the same in the upper of two closed
layers with a fourth defect below (three fusion entries in step 1), the
first of these with frame qubit (3, 1) erased, so that the row-d defect is
deferred, and every stabilizer of d = 17 a defect in three and in four
closed layers. The model loses the three-layer window to the fusion list
in step 1 (reason 3) and the four-layer window to the labels (reason 2),
and the test checks that it does, so the block must find the fusion
overflow at load and still give reason 2 to the label overflow that comes
later in the same load.

``dv/unit/engine`` runs the engine with the plane, the predecoder, the
cluster table and the peeler and compares the peeler's edges with the
model's record edges as a set, because the order of a record's edges is
free. Its random windows take weights of 2 or 3. It uses ``bsq_ram_1r1w``, which keeps the unwritten
bits of a word read in the cycle it is written, because the plane relies on
that behavior. It runs chain clusters of two to six defects
in time and in space, a pair reached by two clusters, the erased middle edge,
and 32 random windows. It also checks every neighborhood response against the writes
presented before it, and sends each response only to the client that asked
for it, as the plane port must. The defect and erased fields of a vertex that the
load wrote in the cycle of the request or later are left out of that check,
because the plane does not correct them. Only the reads of growth at load
meet such fields, and they do not use them. Each window starts as soon as the engine is idle,
so its load runs under the sweep of the window before. The test fails unless
half the windows start during a sweep, a load item is held for the sweep and
a sweep is started again before it ends. ``make
build/test/results/unit_engine.result`` gives 33 of 45 windows started
during a sweep, 187 cycles with an item held and 3 restarted sweeps.

Results
^^^^^^^

The tests were run with ``make build/test/results/unit_<name>.result``.

==================================  =========================================================
Test                                Result
==================================  =========================================================
``unit_growth``                     every window matches the model, the seven aborted
                                    loads, the windows after the eight abandoned ones and
                                    the skip windows included, and no table request is
                                    withdrawn
``unit_growth_no_predecode``        every window matches the model, with the full frontier
                                    list at 1,024 entries and the windows for growth at
                                    load
``unit_growth_bound``               every window with ready ports takes at most one cycle
                                    an entry plus 24 cycles a step
``unit_growth``, seed 3             the "dense window" (p = 12 %), which the model and
                                    the engine both lose with reason 2 at label 249
``unit_growth_load``                the erased-qubit windows below match the model, with
                                    the predecoder and the plane of the design
``unit_growth_lone``                the 2,560 lone-defect windows match the model, and the
                                    engine loses none of them
``unit_growth_lone_no_predecode``   the same without the predecoder
``unit_engine``                     the 13 directed windows and the 32 random ones match the
                                    model's edges
==================================  =========================================================

The testbenches grow 20 whole windows at d = 17, p = 0.5 % (34 layers,
C = 17, no erasure, ready ports) and random windows, and print the cycles an
entry of the windows that have ready ports and are not lost, fill included.
The random windows have 2,619 grow entries (7,382 without the predecoder)
and the d = 17 windows 1,551 (5,514). The figures of the present tree are
given below, in cycles for entries, and for the four-step windows in grow
cycles of the whole window (the first two with ready ports, the others with
busy ports). They come from ``make build/test/results/unit_growth.result``
and ``make build/test/results/unit_growth_no_predecode.result``:

=======================================  ==============  ================
Figure                                   Default         No predecoder
=======================================  ==============  ================
d = 17 windows, grow                     1.35 (2,101)    0.36 (1,968)
d = 17 windows, fusion                   1.37 (1,099)    0.22 (390)
random windows, grow                     1.13 (2,950)    0.70 (5,131)
random windows, fusion                   1.37 (1,133)    0.82 (1,674)
four-step windows, ready ports                           272, 360
four-step windows, busy ports                            392, 291,
                                                         551, 715
=======================================  ==============  ================

The entries are still the model's, so without the predecoder step 1 counts
its entries although the engine took them at load (see Growth at load).
Before that change the same column read 0.90 (4,937), 1.09 (1,889), 0.89
(6,546) and 1.18 (2,419), and the four-step windows took 383 and 534 grow
cycles with ready ports and 544, 441, 584 and 803 with busy ports.

The phase probe (testbench built with ``+define+BSQ_ENGINE_PHASE``, see
*Top-level testbench*) gives these means a window without the predecoder in
the lines ``latency_short_no_predecode`` (222 windows, ``make test``) and
``latency_no_predecode`` (2,213 windows, ``make test LONG=1``), run on the
probe build with the same plusargs:

=====================================  ==============  ==============
Cycles a window                        latency_short   latency
=====================================  ==============  ==============
load                                   26.0            25.1
label                                  13.8            13.0
grow                                   109.1           108.7
fusion                                 20.3            19.7
latency, mean                          367.2           367.0
latency, worst                         741             1,137
records later than 1,200 cycles        0               0
=====================================  ==============  ==============

The label phase ends about six cycles after the last item, because the
reads and unions of the last vertices follow it. The worst record of the
long run is a session-basis final that waits 263 cycles for the engine and
loads cold, and the heaviest regular window (seven growth steps) leaves 969
cycles after its last round.

The figures of the design choices below were measured with the same
testbenches on the tree that made each choice, whose windows and model
differ a little from the present ones.

* Grow and fusion rework. The random windows took 1.56 grow and 2.52 fusion
  cycles an entry without it, 1.36 and 1.55 with the grow and fusion rework
  alone, and 1.34 and 1.41 with the list, label and cluster-table reworks of
  the same pass. The area pass that followed kept these figures.
* Append queue. Without the predecoder an entry has up to six appends and a
  list word holds two, so without the queue an entry with three or more
  turns back the entry behind it (4 cycles). Without the queue the d = 17
  windows took 1.43 fusion cycles an entry, against 1.37 with it, and 1.19
  against 1.16 without the predecoder. The random windows without the
  predecoder took 1.23 grow cycles an entry, against 1.17. In the d = 17
  windows without the predecoder the rest of the cost is the start of each
  phase. Of their 642 grow cycles above one an entry, 480 came before the
  first entry of a phase is evaluated (the step's sync find, the list read,
  the find and the plane read, 6 cycles after the phase starts in that
  build), 120 between entries and 42 after the last. At the top the queue
  took 10 cycles off the worst window of ``top_latency_short`` and 3 off that
  of ``top_build_no_predecode``.
* Skipping, with ten find slots. One entry read a cycle gave 1.31 grow
  cycles an entry in the random windows and 1.40 in the d = 17 windows,
  against 1.08 and 1.33 with skipping. Without the predecoder the same
  windows took 1.16 and 1.12, against 0.96 and 0.92, and all windows took
  50,088 grow and fusion cycles, against 42,799 (25,254 against 23,242 with
  the predecoder). The fusion figures hardly changed. The d = 17 windows
  take two steps each, and in the first step every entry is active, so they
  gain least. Without the predecoder they skip 2,546 of their 5,514
  entries. With skipping a step spent 17.6 cycles on average before its
  first entry is evaluated, against 12.0 without, because an entry is read
  only after its answer and the count runs up to the first entry read, past
  the entries skipped before it. The windows of four steps or more gain
  most. The random four-step windows of ``unit_growth_no_predecode`` took
  0.85 and 0.79 cycles a grow entry with ready ports (404 cycles for 475
  entries, 552 for 701) and up to 1.03 with busy ports, and the ten-step
  window of even runs took 796 cycles for 918 entries. The default build
  has eight find slots (see the area trim below).

At the top, ``make build/test/results/top_latency_short_no_predecode.result``
(d = 17, C = B = 17, WEIGHT 0x202, p = 0.5 %, 10 % output backpressure, 222
records) gave these figures on the tree that added skipping, without it and
with it at ten and at eight find slots. The grow and fusion cycles are the
sums of the test's phase table:

========================================  ==================  ==================  ==================
Figure                                    No skipping         Ten find slots      Eight find slots
========================================  ==================  ==================  ==================
worst window                              2,464 cycles        2,269 cycles        2,316 cycles
records later than 1,200 cycles           51                  38                  41
grow cycles, all windows                  69,674              56,120              59,009
fusion cycles, all windows                21,552              21,557              21,557
grow cycles, two-step window, mean        287                 236                 247
grow cycles, four-step window, mean       602 (387 to 748)    429 (290 to 536)    469 (316 to 582)
========================================  ==================  ==================  ==================

With ten find slots window 169 (four steps, 693 visits) spent 527 cycles in
grow phases instead of 748 and left 1,502 cycles after its last round
instead of 1,724. With eight it spent 581. That tree still missed the
latency target. Its worst window (174, two steps) waited 669 cycles for the
engine (703 with eight find slots) and spent 880 in the search, and the worst
window of ``top_build_no_predecode`` was 1,271 cycles with ten find slots and
1,281 with eight. The four-step windows still exceed the growth budget of 300
cycles a window (see the figures of the present tree below).

The build without the predecoder has four features of its own in the
phases: twelve find slots, skipped entries that join a write-stage group, a
size-update queue of eight, and a fusion phase without plane reads (see Grow
phase and Fusion phase). Its labels also follow the load (see Load and
labels). In a late step of a heavy window most entries are skipped and a few
are read. With eight find slots and a skip stage that waits for a cycle
without a write, only 1.6 entries a cycle are found, so such a step takes
about one cycle for each read entry plus one for every two skipped ones. As
an example, the third step of the second four-step window of
``unit_growth_no_predecode`` reads 79 entries and skips 144. It took 173
cycles with the default build's phases and takes 149 with these features.

``make build/test/results/top_latency_short_no_predecode.result`` gives these
figures, from the sums and columns of its phase table (probe build, cycles,
mean and range of a window):

========================================  ==================
Figure                                    No predecoder
========================================  ==================
worst window                              741 cycles
records later than 1,200 cycles           0
label phase, all windows                  3,073
grow cycles, all windows                  24,224
grow cycles, two-step window (203)        93 (52 to 120)
grow cycles, four-step window (19)        278 (188 to 351)
fusion cycles, all windows                4,508
fusion cycles, window, mean and worst     20.3, 56
========================================  ==================

In ``make build/test/results/top_session_end_d17_no_predecode.result`` the
worst record leaves after 706 cycles, and in ``make
build/test/results/top_latency_session_no_predecode.result`` after 646
cycles. The label table of labels 0 to 127 shares a plane bank with the load and label
writes of every third layer's odd row pairs, so in those rows the queue
fills and the labels wait for it. In the d = 17 windows of
``unit_growth_no_predecode`` a step spends 17.6 cycles on average before its
first entry is evaluated (703 cycles in 40 steps). The grow phase that only
finds that no cluster is active costs about 10 cycles at the end of every
window.

The grow phase turns back an entry (4 cycles) for an erasure lookup or a
busy write stage, and an entry next to an erased edge costs 4 to 7 cycles
for its lookups. The fusion phase waits 3 cycles for each go-round of the
table, which happens mostly on labels two unions or more from their root.
Six absorbs need two size updates.
Labels are given one vertex a cycle, and load and label writes take the
plane's two write channels (see Load and labels).

``make synth UNIT=bsq_growth_engine NUM_CORES=1`` gives these figures,
against a budget of 6,500 cells and 700 flops. The first column is the build
before the grow and fusion rework, the second the build after it and after
the list and label rework, and the third the build after the area pass that
followed:

==============================  ==========  ==========  ==========
Figure                          Rework      Then        Area pass
==============================  ==========  ==========  ==========
cells                           13,012      13,716      11,025
flops                           1,015       1,251       991
worst setup slack               53.2 ps     11.6 ps     101.6 ps
failing endpoints               0           0           0
SRAM                            4 kbit      4 kbit      4 kbit
==============================  ==========  ==========  ==========

=================================  ==============  ==============
Module (cells / flops)             Then            Area pass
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
phase hands its pushes and appends over as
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

The present constraints put a driving cell and an external delay on every
port of the unit, which the figures above predate. With them the same
target gives:

==============================================  ======  =====  ===========  ========
Build                                           Cells   Flops  Worst slack  Failing
==============================================  ======  =====  ===========  ========
before the candidate store                      11,093  1,001  17.2 ps      0
candidate store                                 11,700  1,108  -66.1 ps     63
append queue, early readers, registered claims  12,525  1,214  1.4 ps       0
the same, measured again before skipping        12,590  1,214  -13.8 ps     1
skipping grow phase, ten find slots             16,491  1,512  69.1 ps      0
skipping grow phase, eight find slots           15,424  1,461  104.5 ps     0
==============================================  ======  =====  ===========  ========

The 63 failing endpoints of the middle build are the path from the table's
update ready through the fusion phase's claim pushes to the frontier list's
write mask (``list_wr_en_o``, ``list_wr_mask_o``) and one write-stage
register. The logic on that path did not change, and synthesis mapped it
about 80 ps slower. Registering the claim pushes takes it off the path. The
last three rows are from ``make synth UNIT=bsq_growth_engine B=build_syn``. In
the build before skipping the worst path ran from the plane's response
through the index converter to the write stage's append mask. The skipping
grow phase takes the center's index from its read slot and the push count
from a flop, and its worst path now runs from the table's answer valid
through the dispatch to ``nbr_valid_o``. Skipping cost 3,901 cells and 298
flops with ten find slots and costs 2,834 cells and 247 flops with eight
and the converter of two adds:

=================================  ================  ================  ================
Module (cells / flops)             Before skipping   Ten find slots    Eight find slots
=================================  ================  ================  ================
engine (load, control, ports)      3,254 / 339       3,617 / 339       3,111 / 339
grow phase                         3,986 / 368       6,857 / 636       6,075 / 585
frontier list                      1,895 / 116       2,555 / 146       2,637 / 146
fusion list                        917 / 94          943 / 94          1,000 / 94
label stage                        1,547 / 143       1,528 / 143       1,610 / 143
fusion phase                       991 / 154         991 / 154         991 / 154
=================================  ================  ================  ================

The grow phase holds eight find slots and four read slots of a vertex, a root
and two flags each, the skip stage, and the selection of two candidates from
the find slots or the table's two answers. The frontier list keeps a second
output register and a label with every push input, and the engine has a
second index converter for the second entry of a cycle. Modules whose code
did not change moved by up to about 140 cells from one run to the next (the
fusion list between 913 and 1,038, the label stage between 1,528 and 1,610,
the frontier list between 2,499 and 2,637), so smaller differences between
two runs mean little.

To win back some of that area we measured the candidates below. Cells,
flops and the worst slack come from ``make synth UNIT=bsq_growth_engine
B=build_syn``. The grow cycles an entry come from
``make build/test/results/unit_growth.result`` (random windows with ready
ports, and the d = 17 windows) and from
``make build/test/results/unit_growth_no_predecode.result`` (the same
windows without the predecoder). "Flat" marks a build whose read enable is
formed from the candidates (see Grow phase). The cycles of the rows left
blank were not measured. A flat build runs cycle for cycle like the same
build without it.

====================================  ======  =====  ========  ======  ======  =======  =======
Candidate                             Cells   Flops  Slack ps  Random  d = 17  Random,  d = 17,
                                                                               no pd.   no pd.
====================================  ======  =====  ========  ======  ======  =======  =======
ten find slots                        16,491  1,512  69.1      1.08    1.33    0.96     0.92
eight find slots                      15,663  1,461  -13.9     1.13    1.35    1.00     0.96
eight, flat                           15,657  1,461  58.8
eight, flat, one-add list step        15,658  1,461  79.9      1.13    1.35    1.00     0.96
the same, two-add converter           15,424  1,461  104.5     1.13    1.35    1.00     0.96
six, flat                             15,506  1,413  41.3      1.22    1.42    1.09     1.05
ten, counted find slots               16,558  1,521  67.8
eight, counted find slots             16,016  1,470  -10.5
ten, flat, one label a push group     16,316  1,496  62.6      1.15    1.35    1.03     1.00
eight, flat, one label a push group   15,555  1,445  61.3      1.18    1.36    1.04     1.01
ten, flat, converter shared in a row  16,277  1,512  83.8      1.21    1.43    1.06     1.08
====================================  ======  =====  ========  ======  ======  =======  =======

The default build is the fifth row. Its columns without the predecoder were
measured before that build gained the features of its own described above.
Eight find slots save 833 cells and 51 flops for 4 to 5 % more grow cycles an entry (1.5 % in the d = 17 windows
with the predecoder). That is far more than two slots of 24 flops each
suggest, and we did not trace where the rest of it goes. Counting the slots
in use instead of comparing wrapping pointers added cells at both sizes, so
it was dropped. Six slots cost up to 14 % in cycles. The flat read enable
made no difference in area and brought the path from the table's answer to
``nbr_valid_o`` back within the clock. The list now steps its eval position
by up to three entries with one add instead of three chained steps, which
moved its area by less than the spread above. The index converter forms the
layer with two adds instead of a multiply by 911 (see the start of this
section), which takes about 500 cells off the engine's two converters. Both
forms give the same vertex for each index.

The other candidates cost too many cycles:

* One label a push group. The skip stage pushes two entries together only
  when they have the same root, so the frontier list can keep one label for
  each group again, as the fusion list does. It saves 175 cells and 16 flops
  at ten slots but costs 2 to 9 % in cycles, because two skipped entries of
  different roots now take two cycles.
* One converter for both entries. The second entry of a cycle is taken only
  when it lies in the row of the first and borrows its layer and row. This
  saves the engine's second converter (about 400 cells at the top, with the
  multiply by 911 of that time) and costs 8 to 17 % in cycles.

The candidate rows with a label or converter change also took the read flag
straight from the answer's parity and boundary bits. With eight slots and
the flat read enable that variant gave 15,930 cells and 15.7 ps, so it was
not kept. Two candidates were judged without building them. Find slots
holding a list index would save one bit a slot and the skip stage's two
index formations, but the plane is read by vertex, so the converter would
move to the dispatch, on the path to ``nbr_req_o``, or cost a cycle and a
fifth read slot. A skip stage of one entry would halve the rate of a run of
skipped entries, which is where skipping gains.

The features of the build without the predecoder are built only in that
build. ``make synth UNIT=bsq_growth_engine`` gives 15,383 cells, 1,461 flops
and 88.0 ps of slack for the default build, with the flops of every module as
in the eight-slot column of the module table above. The same target with
``BUILD=no_predecode`` gives the figures below. Both runs were made before the
label-table queue could drain during growth, which adds no flop. Counted from
the RTL, the features add about 540 flops (four find slots, four size-update
slots, the labels of the write stage and the append queue, and the
label-table queue), and the fusion phase loses its read stages.

=================================  ================  ================
Module (cells / flops)             Default           No predecoder
=================================  ================  ================
engine (load, control, ports)      3,100 / 339       3,151 / 343
grow phase                         6,340 / 585       8,460 / 898
frontier list                      2,581 / 146       3,849 / 290
fusion list                        973 / 94          845 / 100
label stage                        1,525 / 143       2,324 / 320
fusion phase                       864 / 154         210 / 35
all, with worst slack              15,383 / 1,461,   18,928 / 1,988,
                                   88.0 ps           75.6 ps
=================================  ================  ================

Peeler
~~~~~~

The peeler turns the grown window into its committed edges. A label walk
(``bsq_peeler_scan``) finds the committed clusters in label order, the search
(``bsq_peeler_walk``) builds the spanning trees of several clusters at once
in the search list by breadth-first search through the plane's neighbourhood
port, and a reverse pass (``bsq_peeler_order``) peels one batch of clusters
from one list bank while the next batch is searched in the other. An even
cluster of two vertices is finished by its start's answer alone. The
unclaimed pairs are read from the pair list from the start of the peel, in
the cycles the search leaves the port free, and the window ends with a done
item. A cluster larger than the search list is searched alone with its tree
kept in the plane (see Clusters larger than the list below). The peeler holds
no plane word. It writes visit marks, and the fields of a tree, by field
write.

Label walk
^^^^^^^^^^

The walk asks the cluster table's peel find port for the root of every label,
0 to ``labels`` - 1, up to 32 labels ahead of the oldest label it has not
retired (8 in the default build). Answers are written into a table of as
many entries by label (label mod 32, or mod 8) and retired strictly in label order, so a label whose find goes round in the
table can never be overtaken by a later label of its cluster. The cluster
table answers in acceptance order anyway, and the unit test also runs a
stand-in that lets a slow answer be passed. With a find latency of about five
cycles, four finds ahead let the walk retire only about 0.8 labels a cycle,
and 16 keep it from waiting for a find almost entirely. Without the
predecoder the walk can retire two labels a cycle (below), and 32 finds
ahead let it catch up after longer waits. The default build has about a
third as many labels, because the predecoder takes the isolated pairs, and
8 finds are enough there.

A label is kept when its cluster is committed or the window is a final, is
not a cluster of one vertex with even parity (no defect) and is not the
second label of a cluster of two vertices. The last test is exact. A
cluster of two vertices with two labels was united from two clusters of one
vertex each, and the union rule keeps the smaller label as the root on equal
size. So a label of a two-vertex cluster whose root is another label comes
after the root in label order, and the root's own label has already handed
the cluster over. An assertion checks the rule on every find answer. The
final flag matters for an early window that became a final, whose labels
made before that carry the commit flag of the regular shape.

A read pointer runs between the oldest label and the finds. It passes over a
label that is not kept and reads the first vertex of a kept one from the
label table, up to two reads ahead (in flight or held), or four without the
predecoder. The vertices come
back in label order into a queue of as many entries. The read of the next kept label
is offered in the cycle after a read is taken or a label is passed over, so
the pointer moves faster than the labels retire and the oldest label
usually finds its vertex waiting. The oldest label then hands its cluster to
the search with its start vertex, its parity, its size class (below),
whether it has more than ``bfs_depth`` vertices and whether it is an even
cluster of two vertices. A kept label whose root is in the search's root
table is dropped, and its vertex with it, once its read is no longer owed.

Without the predecoder about three labels in four are passed over, and a
walk that moves one label a cycle falls behind its reads. That build
therefore walks faster in two ways:

- The read pointer passes every answered label that is not kept in one
  cycle and stops at the next kept or unanswered label. When a read is taken,
  the offer moves on to the next kept label in that cycle.
- A label that is not kept retires together with the oldest label, so two
  labels can retire in a cycle. The walk then catches up with the finds after
  it has waited for a read or a root slot. The read pointer is carried along
  when both retired labels pass it.

For example, with the labels 40 (kept), 41 and 42 (not kept) and 43 (kept)
answered and the pointer at 41, the pointer moves to 43 and offers its read
in the next cycle, while 40 retires as soon as its vertex is back and 41
retires with it.

The plane gives an aux read the bank read port only in a cycle after one
without a neighbourhood request. The search issues no request while the
oldest label's read waits for such a cycle, so a start is never held back by a
busy port for more than a few cycles. Reads further ahead wait for the gaps
the search leaves. A read stays offered until it is taken, also when the
window is abandoned.

Root table and batches
^^^^^^^^^^^^^^^^^^^^^^

The search has four root slots without the predecoder and two in the
default build. A slot holds the cluster's root, its parity,
whether it is an even cluster of two vertices, whether its boundary edge has
been found, and a data field that holds the start vertex from the hand-over
until the start is judged and then the number of the cluster's list entries
not yet judged. The slot is freed when that count reaches zero.
Because a label of a cluster whose search is in flight finds its root in the
table, no cluster is started twice. A label of a cluster that has finished
reaches the search and is dropped there, because its first vertex already
holds the visit mark (every vertex of a cluster is reachable from any other
through complete edges inside the cluster, so a finished search has marked all
of them). No flag per label is kept.

Clusters share one search list per batch. In the default build a cluster of
at most 16 vertices joins the current batch while the entries written so far
plus 16 for each cluster in flight and for the new one fit one bank (128
entries). A larger cluster waits for an empty batch and runs alone in it, and
its list may run on into the other bank (entry i of a batch that starts in
bank b lies in bank b XOR i[7], or i[8] without the predecoder).

Without the predecoder a cluster writes at most its size less one entries,
so it reserves its size rounded up to 16 entries. A slot counts down the
entries its cluster may still write, and gives the rest back when it is
freed. A cluster joins the batch while the entries written plus those still
reserved plus its own reservation fit one bank (256 entries), and only a
cluster of more than 256 vertices runs alone. A batch of 32 or more entries
is also closed while the reverse pass is idle, so that its reverse pass
overlaps the next batch's search and the window's last batch stays short.

A cluster that does not fit closes the batch. Once every slot of
a closed batch has finished and its boundary marks are written, the batch goes
to the reverse pass as soon as the pass has finished the batch before, and the
next batch takes the other bank. A cluster of more than ``bfs_depth``
vertices also waits for the reverse pass to finish, because its search may
use both banks, and for the side queue to empty. The side queue does not
drain during the first search of a tree, and an odd tree needs an entry for
its boundary edge, so a tree handed over behind two waiting edges would send
its boundary vertex back for ever.

Search
^^^^^^

The port takes one request a cycle. List entries go first, in list order,
and starts fill the cycles in which no list entry is ready. A list entry is
read from the list a cycle before its request, and an entry the appender
writes in that cycle comes straight from the appender. A breadth-first level
of a chain thus takes five cycles: the answer is judged, the appender writes
the child and hands it to the request register, and the plane answers three
cycles after the request. Without the predecoder the judge loads the first
child of an answer into the request register itself, when no older entry
waits for the port and the appender is free, and a level takes four cycles.
The appender still writes the child's entry in the next cycle, or in the one
after a boundary mark, so the list is complete before the child's answer is
judged. The request tag holds
the slot and an epoch bit, so the answer names its cluster. An answer is a
start when its slot has not started yet.

An answer is judged in the cycle it arrives. A slot is followed when its
neighbour holds a live label (below the reserved codes), the edge is complete
and both ends are in the cluster. The visit marks of all followed slots, plus
the start vertex's own mark, go out as one field write in that same cycle, so
the next answer already shows them and the search forwards nothing. The
children of one answer are appended together, two entries a list word by bit
mask, and the next answer with children waits for the appender. Without the
predecoder the children of one more answer wait in a second register, so an
answer with children is sent back only when both are taken. In
``unit_peel_no_predecode`` 2,754 answers are sent back with it and 6,704
without, and the peel of a lone defect's cluster of 824 vertices at d = 17
takes 2,295 cycles with it and 3,016 without. The children
of one vertex are therefore contiguous in the list, and each cluster's entries
are in its own breadth-first order, however the clusters interleave.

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
is followed when the roots agree. With the weights the WEIGHT register allows
(2 or 3, and pairs only across the lighter edge) a pair's load g is below every
weight, so no edge qualifies. The unit test still runs windows with a weight of
1, where the case occurs: with ws = 1 a space pair gets g = 1, so a space
neighbour absorbed with g = 0 by a cluster that then stopped growing is
complete to the pair although it belongs to another cluster.

The argument has not been checked by a formal tool. The unit test checks it
against the model on every window it runs, and it puts such edges in each of
the three cases of step 3 (see Verification below).

An answer that needs a lookup, whose children find the appender still busy,
or whose boundary or two-vertex edge finds the side queue full, is sent back: it and every younger answer in flight are dropped by the
epoch bit, the lookups are made, and the requests start again with the
answer sent back, ahead of any other start or list entry. The lookup answers
are kept for it, so the second judgement succeeds.

Clusters of two vertices
^^^^^^^^^^^^^^^^^^^^^^^^

Without the predecoder every adjacent defect pair takes two labels, grows,
merges into a cluster of two vertices and is searched, and such clusters are
most of the searched ones at the budget point. Their search is short. The
start's answer follows exactly one slot, to the partner, and the partner's
own answer would find nothing new, because its only neighbour in the cluster
is the start. The judge therefore ends an even committed two-vertex cluster
at its start. It writes the visit marks of both vertices in that cycle, as it
does for any start, writes no list entry and frees the slot. When the start
is a defect, it queues the edge through the followed slot.

This is the edge set of the specification. The tree has two vertices, the
start and the partner as its child, and no boundary edge is chosen because
the cluster is even. The partner emits the edge to its parent exactly when
its pending bit is set, which is its defect bit. Even parity with two
vertices means both are defects or neither is, so the start's defect bit
decides. A start whose edge needs a lookup (an erased edge, weight 0) is
sent back and judged again as before. An odd two-vertex cluster, such as a
defect with a vertex it absorbed at a boundary, takes the list as before,
because its boundary edge and the path to it go through the reverse pass.
Only committed edges are queued, so a time edge from layer C - 1 to layer C
is queued with its carry, and a space edge above the commit region is not.

Boundary edges and two-vertex edges wait in one two-entry side queue, and an
answer that would add to a full queue is sent back. The unit test counts the
clusters finished this way and fails if there are none.

A start is never written to the list. Its children carry the parent index
511 (all ones), which no entry can have as a real parent, and the reverse pass
lets the parity of their run go. In an odd cluster the first complete
boundary edge met in search order, in slot order within a vertex, is the
cluster's boundary edge. It goes to the edge queue at once, and when its
vertex is a list entry the entry's mark bit is set by a mask write in the next
cycle, ahead of the appender. The reverse pass then flips that entry's parity,
which flips the path to the start as the parities go up the tree. A list entry
is 32 bits:

============  ==========  ========================================================
Bits          Field       Content
============  ==========  ========================================================
13:0          vertex      ``vtx_t`` of the entry
22:14         parent      list index of the parent, or 511 for a child of a start
25:23         direction   slot from the entry back to its parent
26            defect      defect bit of the vertex
27            parity      parity of the children, written by the reverse pass
28            mark        set on the boundary vertex of an odd cluster
29            cluster     root slot of the entry's cluster
31:30                     not written
============  ==========  ========================================================

Reverse pass
^^^^^^^^^^^^

The reverse pass reads the entries of a batch from the last down to entry 0,
one a cycle. The parity of an entry is its defect bit, its parity bit, its
mark bit and the parities forwarded to it. An odd entry emits the edge to its
parent. The children of a vertex form a run of entries with the same parent.
One accumulator folds the parities of the run, and when the run closes (at the
first entry with another parent) its parity goes to the parent once:

==================  ==============================================================
Parent              Delivery
==================  ==============================================================
a start             dropped, because a start is not in the list
the entry itself    folded into its own parity in the same cycle
1 to 3 entries on   forwarded in a three-bit shift register that moves with the
                    reads, because its read is out or would meet the write
further             written into the parent's parity bit by bit mask
==================  ==============================================================

With interleaved searches a chain's parent lies a few entries below its child
rather than right below it, which the forwarding by index covers. The reads go
out only while the edge queue has room for every entry in flight, so the pass
never stalls between read and emit.

Clusters larger than the list
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A lone defect far from the side boundaries grows as a ball in space and time
until it meets one, so one defect can leave a cluster of several hundred
vertices, far more than the list holds. We do not need its whole search list,
only its tree and the order of its search. A cluster whose size at the end of
growth is above ``bfs_depth`` (256, or 512 without the predecoder) runs alone
as a tree search, which is the search above with three changes.

1. The list is a ring over both banks, addressed like the list of a large
   cluster by the entry index modulo ``bfs_depth``, and it holds only the
   entries not yet judged, because a judged entry is never read again. The
   children of an entry may overwrite the entries judged up to and including
   it. An append that would overwrite one not yet judged loses the window
   with reason 3.
2. The field write of an expanded vertex also writes its own fields. Its
   label takes the tree mark, its erased and g fields take its code (the slot
   back to its parent plus one, or 7 at the start), and its defect field takes
   its edge bit. The search never reads those fields of a visited vertex
   again, since it only looks at the fields of neighbours with a live label.
   The tree mark is the untouched code, which is no live label.
3. The edge bit starts as the vertex's pending bit, that is its defect bit
   XOR the boundary toggle of an odd cluster. Each pending vertex below the
   start then starts a path walk (``bsq_peeler_climb``) at its parent. The
   walk reads one vertex at a time through the neighbourhood port (tag bit 2
   set), flips its edge bit with a field write and moves to its parent, until
   it reads the code 7 of the start. One walk runs at a time. The search
   issues no request while it runs, and an answer that arrives meanwhile is
   sent back, so the pending test stays off the accept path. The parent's
   code is read 3 cycles after the request and the walk needs about 4 cycles
   a vertex.

The direction of a list entry travels with its request in a three-stage
delay line, so the judge knows the code of the answer it expands. Once the
last entry is judged and the last walk has ended, the tree is searched again
from its start. This emit pass takes a neighbour as a child when it holds the
tree mark and its code points back through the slot, with no completeness
test and no lookup, and it writes nothing. Code 0 never occurs in a tree and
an untouched vertex holds g 0 and no erased flag, so no vertex outside the
tree is taken for a child. The emit pass visits the tree in the order of the
first search, so its ring fill is the same. A vertex whose edge bit is set
emits the edge through its code. The edge is registered and goes to the edge
queue in the next cycle, after a pair's answer of that cycle. Its answer is
sent back while the last edge still waits or the queue lacks room for the
edge and a pair read of the same cycle.

The edge bit of a vertex ends as the XOR of the walks through it, which is the
parity of the pending vertices in its subtree. A vertex emits its parent edge
exactly when that parity is odd, so the tree search gives the same edges as
the reverse pass would for the same tree. The pending vertices need no storage,
which leaves the ring as the only limit:

=============================  ==============  ==================  ===================
Limit                          Default build   Without predecoder  Lone defect, d = 17
=============================  ==============  ==================  ===================
ring of entries not judged     256             512                 249
pending vertices, path walks   no limit        no limit            1 walk
=============================  ==============  ==================  ===================

The last column is the largest ring fill of the lone-defect windows of
``unit_peel`` at d = 17 (space and time weights of 2 and 3, the defect in the
middle layer at the position with the largest cluster, and the largest
cluster of all in layer 12). The default build's ring is nearly full there. For example, the first X window of a
d = 13 session (commit and buffer of 13, weights of 2) with one event in round
6 at (y7, x3) grows a cluster of 370 vertices. Its tree search fills the ring
to 139 entries, the defect is the start, the boundary vertex starts the one
path walk, and the emit pass sends the six edges of the model's record.

A window lost to the ring stops like an abandoned one and ends with the done
item, with reason 3, once the edges already queued have drained. No pair read
starts during the first search of a tree and its boundary edge waits for the
emit pass, so when the tree is the first source of edges in its window the
lost record holds no edge. When an earlier cluster of the window has already
sent edges, the frame accumulator cuts the record short with reason 3, as it
does after an abandon, and sends no frame word and no carry. It raises the
frontier fault for every done item that carries reason 3, so the peeler needs
no fault event of its own.

Unclaimed pairs and edges
^^^^^^^^^^^^^^^^^^^^^^^^^

The pair list is read from the first cycle of the peel, one pair at a time. A
pair list read is offered after a cycle without a port request, when the label
walk neither offers nor wants a label table read, so the plane
mostly takes it at once, and it stays offered until it is taken. A pair whose
first vertex lies at or above the commit region is dropped at once. For the
others the first vertex is read through the neighbourhood port in a cycle the
search leaves free, in the cycle its answer arrives when it can, and a vertex that still holds a pair code emits the pair
edge (slot 2, 3 or 5 from its code). A port read goes out only with an edge
queue entry kept for it, and the reverse pass issues no read in the next
cycle, so the pair's answer never meets a reverse-pass edge.

Edges wait in a four-entry queue as vertex, slot and boundary bit, one a
cycle, and only committed ones are queued. The reverse pass goes first, then
a pair's answer, then the head of the side queue (a boundary edge or the edge
of a two-vertex cluster) when an entry is left after every reservation, then
the done item. Pair edges therefore interleave with the
edges of the searches. A time edge down from layer t is queued as the edge up
from layer t - 1, so every queued edge belongs to the layer of its vertex,
and the done item is queued as slot 7 with vertex 0. The edge of the queue
head (``edge_t``) is formed at the output: the frame qubit of a space edge,
the lower layer of a time edge, the left-boundary bit and the carry bit of a
time edge from layer C - 1 to layer C. The done item follows the last edge and
starts the plane sweep. A lost window (``grown_t.lost`` set) is answered by the
done item alone, with its reason.

Abandoned windows
^^^^^^^^^^^^^^^^^

The frame accumulator raises ``abandoned_i`` when the ring guard abandons the
window, and holds it until the next record starts. The peeler registers it
and stops in every phase. The label walk issues no new find, the search no
request and no mark, the reverse pass no read, and no pair read goes out. The
peeler then waits for the answers it is owed: every find it has handed to the
cluster table, a membership lookup that has started (its second find is
offered once the first is taken, and an offered find stays offered until
taken), and the label table and pair list reads it has offered. After four
cycles, enough for the neighbourhood answers
in flight, it queues the done item, with the lost status of its window, and
returns to idle, so the sweep follows. The edges already queued drain first,
and the frame accumulator drops them. A window whose abandon is already
raised when it arrives is answered by the done item alone. A path walk stops
after the answer it waits for, without its write. In ``unit_peel`` every
abandoned window was idle at most 15 cycles after the abandon.

=============  ==============================================================
``phase_o``    While
=============  ==============================================================
Idle           no window
Bfs            the label walk or a search runs, or a tree is searched, walked
               or emitted
Reverse        only a reverse pass runs
Tail           only pairs run, the peel stops after an abandon, or the done
               item waits
=============  ==============================================================

Ports
^^^^^

====================  ==========================================  ===============================
Group                 Signals                                     Use
====================  ==========================================  ===============================
growth engine         ``grown_valid_i``, ``grown_ready_o``,       one window, taken in Idle
                      ``grown_i``
neighbourhood         ``nbr_valid_o``, ``nbr_req_o``,             answer 3 cycles after the
                      ``nbr_valid_i``, ``nbr_rsp_i``              request; a search has tag bit 3
                                                                  clear, its slot in bits 2:1 and
                                                                  its epoch in bit 0, a pair read
                                                                  has bit 3 set, its code in bits
                                                                  2:1 and bit 0 clear, and a path
                                                                  walk has all ones
field write           ``wr_valid_o``, ``wr_o``                    visit marks, and the label,
                                                                  erased, g and defect fields of a
                                                                  tree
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
with these exceptions. A pair list answer goes to the neighbourhood port in
the cycle the plane's aux answer register delivers it, through a layer
compare. The visit-mark write (``wr_valid_o`` and the slot
enables of ``wr_o``) is decided from ``nbr_rsp_i`` in the cycle it arrives,
because the next answer must see the marks. The search's requests yield to
the oldest label's table read while it waits for ``aux_ready_i``, so that
input reaches the list read enables. A label table answer can hand its
cluster over, and goes into the root table, in the cycle it arrives. The aux
request itself comes from flops, so no valid depends on ``aux_ready_i``,
because the plane's aux ready depends on the request. The label walk counts
the read pointer's lead over the oldest label, and the yield to a waiting
pair list read uses the walk's registered want, so no label compare or root
table match reaches the list read enables. With 30 % of the period taken
outside the unit on each side, the worst path runs from ``nbr_rsp_i``
through the judge to ``wr_valid_o``, with 4.8 ps of slack, and the next from
``aux_ready_i`` through the yield to a list read address, with 142.6 ps
(``make synth UNIT=bsq_peeler``). The edge of a tree's emit pass is registered
before the edge queue, and the write of a path walk selects ``wr_o`` from
its tag compare, so neither waits for the judge.

Without the predecoder the judge also loads the request register of a first
child and the second appender register, and the read pointer's leap runs
from the answer table through a priority search of 32 labels into the
pointer and the offer register. All of these end in flops, and every path
into the label walk's flops keeps more than 380 ps. Two paths to outputs
are built differently in that build:

- The judge looks up whether an edge is complete by g in a table of every
  pair of g values, built from the window's weights, instead of adding and
  comparing. The row of the center's g is picked once for all six slots.
- The field write and the first child's request are decided from the
  answer's admission (every term of accept except the appender's room),
  with the room folded in afterwards, so they do not wait behind the
  fanout of accept.
- The appender's tests for two and three children left are formed from
  every pair and triple of its mask rather than from its slot chain, and the
  overflow test of a tree search selects between two sums formed from flops.

Each form is equivalent to the one the default build uses. Before placement
the worst path is the judge's path to ``wr_valid_o`` with 81.2 ps of slack,
and the appender's path to ``list_wr_mask_o`` keeps 162.7 ps (``make synth
BUILD=no_predecode UNIT=bsq_peeler``). The slack of the judge's path moved
between -154 and 142 ps across earlier builds that changed only the loads of
the judge's outputs, so the path needs the same care in layout as in the
default build.

Verification
^^^^^^^^^^^^

The unit test (``dv/unit/peel``) sets up the state after growth from the
reference model (plane fields, label table, pair list, and a cluster table
that answers finds from the model's table five cycles after acceptance, or
ten for a tenth of them) and compares the edge set of every window with the
model's record edges, with the carry and left-boundary bits of each edge and
the lost reason of the done item. A behavioural plane plays the plane, and it
refuses an aux read in the cycle after a neighbourhood request, as the plane
does. It checks that every peeler write sets the visit mark or the tree mark
on a live label, and that only a vertex with the tree mark has its other
fields written. The test checks that every untouched vertex holds g 0 and no
erased flag, which the emit pass of a tree relies on, and that every vertex a
search takes
belongs to the searched cluster. The windows are the ones of the previous
peeler (chains of two to six defects through slots 1, 3 and 5 at d = 7, 9 and
11, chains of erased edges, single defects next to every boundary, isolated
pairs, complete edges between two clusters next to a claimed pair, 220 random
windows at d = 3 to 17 with and without erasures and mixed weights, dense
windows whose clusters span both banks, slow handshakes, and the windows of
the three cases of the membership argument) and these directed windows:

- two clusters of two defects each, which must be in flight together;
- a cluster of two labels whose first label's find takes a second pass and
  is passed by the second label's answer, where the two starts give different
  edges;
- a second label of a cluster that must be dropped by the root table;
- two windows of chain clusters of two to six vertices, time-like and
  space-like, from chains of defects and chains of erased edges, which must
  be searched together in one batch;
- an odd cluster that reaches the left boundary through a list entry, in one
  batch with two other clusters, which must set a boundary mark;
- 24 small clusters that must run over at least two batches;
- a defect pair through each of the six slots, time pairs from layer C - 1
  to C (with the carry) and from C to C + 1 (not committed) with a space pair
  in layer C, two defect pairs joined by an erased edge (each needs a lookup),
  an erased edge without a defect, and an odd cluster of a defect and a
  vertex it absorbed at an erased boundary edge. Without the predecoder every
  even pair must be finished at its start, with the predecoder (which takes
  the isolated pairs) only the two joined by an erased edge, and the odd
  cluster must take the list with its boundary mark. The starts of all the
  unit test's two-vertex clusters follow only slots 2, 3 and 5, because the
  smaller label belongs to the vertex loaded first;
- a window of two-vertex clusters joined by erased edges, abandoned at the
  answer of a two-vertex start, and budget-point windows abandoned in the
  label walk, in a search, in the reverse pass and while pairs are read (the
  last only with the predecoder),
  and lone-defect trees abandoned while a path walk runs and in their emit
  pass, each followed by a random window checked against the model;
- lone defects whose clusters outgrow the list: the first X window of a
  d = 13 session with one event in round 6 at (y7, x3), the largest
  lone-defect cluster at d = 17 (1,104 vertices, layer 12 at (y8, x3) with
  weights of 3 and 2), the middle-layer defect with the largest cluster at
  d = 13 and 17 for each pair of space and time weights of 2 and 3, and six
  d = 17 windows that add two to four defects inside the ball and small
  clusters and pairs in later layers;
- the middle-layer lone defect at d = 17 with weights of 2 (824 vertices)
  behind six two-vertex clusters joined by erased edges in layers 0 and 1,
  with the edge output refused from the window's start until the tree is
  offered after the last of them has finished. The side queue must hold two
  edges at that point, and the window must end with the model's edges.

For the lone-defect windows the model is given a search list deeper than
any cluster, so that its search ring never decides. Every such window whose cluster is larger than ``bfs_depth``
must be searched in the plane, and at least four must be.

The test fails unless every way of delivering a run parity (fold, forward one,
two and three ahead, write) was taken, a membership find was made, an
unclaimed pair was emitted, a cluster spanned both banks, the search overlapped
the reverse pass, the search dropped a start at a visited vertex and a
two-vertex cluster was finished at its start. An
abandoned window fails unless the peeler is idle within 40 cycles of the
abandon, with its done item, no find and no aux answer still owed, and no visit
mark after the stop. The argument case windows are unchanged.

``dv/unit/peel_no_predecode`` runs the same test in the build without the
predecoder. There it also fails unless a first child was requested from the
judge, the children of an answer waited behind the appender, a batch was
closed early, two labels retired in one cycle, the read pointer passed two
or more labels in one cycle and a cluster of more than 16 vertices joined a
batch with another cluster in flight. Note that ``peel_small_list`` and
``peel_plane`` run the default build only. ``dv/unit/peel_small_list`` runs it with a list of 128 entries
and a model list deeper than any cluster, so the clusters of 129 to 256
vertices in the random windows are searched as trees as well. Its expected
result comes from the model's state after growth. When a tree search of the
window would fill the ring past 128 entries, counting the vertices found and
not yet expanded in the model's search order, the done item must carry
reason 3 and the edges are not compared. The test fails unless some window
was lost this way. ``dv/unit/peel_plane`` runs it on the plane RTL instead of the
behavioural plane, loading it through its write and aux ports and comparing
every answer with the behavioural plane.

``dv/unit/peel_bound`` checks the peel bound. It runs the 20 budget-point
windows, the directed windows above and 20 random windows at d = 9 to 17 with
0.5 % defects and erasures, with the cluster table and the label table always
ready, and prints for every window its peel cycles beside the model's
searched vertices (``work.bfs_vertices``) and committed labels (labels whose
root is committed). It fails on a window whose label walk, searches and last
reverse pass take more cycles than one a searched vertex plus one a committed
label plus 48. The constant covers the start of the walk (a find of 5 cycles,
the label table read and the first start's port read, about 13 cycles), the
breadth-first levels of the last cluster at 6 cycles each (about 24 for the
small clusters of the budget point) and the end (count, hand-over and the
reverse pass pipeline, about 6).

Results
^^^^^^^

==================================================  =========  ======  ==========
``make synth UNIT=bsq_peeler``                      Cells      Flops   Slack (ps)
==================================================  =========  ======  ==========
first peeler (scan, walker, word hold)              40,455     4,981   144.6
one search at a time                                4,304      526     109.7
searches in flight, first build                     5,825      674     103.4
searches in flight, two root slots                  5,024      579     83.4
tree search and path walk                           6,019      674     18.2
two-vertex clusters and reads ahead (this peeler)   6,883      793     4.8
this peeler without the predecoder                  13,181     1,510   81.2
budget                                              4,500      550
==================================================  =========  ======  ==========

=========================================  ==================  =================
Part (cells / flops)                       One search          Searches in flight
=========================================  ==================  =================
top (edge queue and output, pairs, ports)  1,423 / 159         1,571 / 184
label walk                                 523 / 98            553 / 78
search with the root table                 1,390 / 120         1,931 / 173
lookups                                    381 / 70            381 / 70
reverse pass                               587 / 79            588 / 74
=========================================  ==================  =================

This peeler misses its cell budget by 2,383 cells and its flop budget by 243
flops. The row without the predecoder is ``make synth BUILD=no_predecode
UNIT=bsq_peeler``, where no budget applies. The part figures above are of the builds before the tree search. The
tree search and the path walk added 995 cells and 95 flops. We measured the
sizes of this peeler one at a time against a build with four label table
reads ahead, with the mean peel cycles of the no-predecode budget point:

=================================================  ===============  ===========
Change from four reads ahead (8,375 / 1,002)       Cells / flops    Mean cycles
=================================================  ===============  ===========
none                                               0 / 0            259
2 reads ahead                                      -175 / -31       265
8 finds ahead instead of 16                        -729 / -114      283
2 root slots instead of 4                          -484 / -63       298
2 reads, 8 finds and 2 slots                       -1,485 / -208    320
=================================================  ===============  ===========

This peeler is the build with two reads ahead, without the root table's
start-known flags and with a side queue whose free entry loads every cycle.
The rest of the last row, about 830 cells and 115 flops, is the two-vertex
path, the read pointer with its queue and the side queue. The build without
the predecoder keeps four slots, 32 finds and four reads ahead, because its
windows hold about three times as many labels (see Label walk). The
default build takes 8 finds and two slots, which its windows of about 40
labels hardly notice: ``top_latency_short`` gives a worst window of 980
cycles and a mean bfs phase of 114 cycles with them, against 1,002 and 102
with 16 finds and four slots (1,041 and 123 before this peeler). The slack of the
judge's path to ``wr_valid_o`` moved between -37 and 87 ps across these
builds, with no change to the judge itself.

=====================================================  ===============  ===============
Peel cycles at the budget point (worst / mean)         Previous peeler  This peeler
=====================================================  ===============  ===============
``unit_peel``                                          445 / 298        367 / 282
``unit_peel_no_predecode``                             648 / 563        242 / 201
``unit_peel_bound``, to the end of the searches        364 / 171        323 / 157
latency budget                                         300              300
=====================================================  ===============  ===============

The budget point is 20 windows at d = 17, C = B = 17, 0.5 % independent
errors, a tenth of the edge output refused and a tenth of the finds slow, with
the plane's rule that an aux read waits for a cycle without a neighbourhood
request. The previous peeler's figures were measured with the same targets on
the revision before the two-vertex path. Without the predecoder a budget
window holds about 140 labels and 35 committed clusters, most of them of two
vertices, and 928 clusters of the unit test's windows ended at their start.
The label walk sets the pace there. Its finds go out one a cycle, and every
committed cluster needs a label table read, which takes the plane's bank port
from the search for a cycle. With the predecoder the pairs set it.
They read the port one pair at a time, in the cycles the search leaves free,
so the pairs and the end take 80 to 220 cycles of a budget window.

The figures below are from ``top_latency_short`` and
``top_latency_short_no_predecode`` (``make build/test/results/<test>.result``),
222 windows each, on the tree that made this choice, before growth at load. The phase columns are the cycles of each window in the
bfs and reverse phases of the engine.

=================================================  ===============  ===============
Latency test                                       Previous peeler  This peeler
=================================================  ===============  ===============
no predecoder, worst latency                       2,464            1,103
no predecoder, late records                        51               0
no predecoder, bfs phase mean / largest            442 / 881        163 / 326
no predecoder, reverse phase mean / largest        55 / 124         18 / 44
default build, worst latency                       1,041            858
default build, bfs, reverse and tail phase means   123, 36, 139     114, 36, 125
latency target                                     1,200            1,200
=================================================  ===============  ===============

In a window of the budget point the bfs phase is now
mostly the label walk: about 130 labels, each found one a cycle, and the
waits for the label table reads that share the plane's port with the search.

``unit_peel_bound`` still fails: 39 of its 57 windows exceed the bound, and
the 24 small clusters take 628 cycles against a bound of 408. These clusters
have about 13 vertices each, and in the default build each breadth-first
level costs five cycles, or six when the child is read from the list, which
two slots do not cover. The random windows with clusters of more than 256
vertices are searched as trees, at about 3 cycles a vertex. The test runs
the default build only.

A tree search takes about 3 cycles a vertex for its two searches and walks.
The windows of ``unit_peel`` below are the largest of its lone-defect cases.
``top_latency_short`` has no cluster larger than the list.

=================================================  ========  =========  ===========
Tree search (``unit_peel``, default build)         Vertices  Ring fill  Peel cycles
=================================================  ========  =========  ===========
d = 13, round 6 at (y7, x3), weights of 2          370       139        1,522
d = 17, middle layer, weights of 2                 824       249        3,020
d = 17, layer 12 at (y8, x3), weights of 3 and 2   1,104     249        3,586
=================================================  ========  =========  ===========

Frame accumulator
~~~~~~~~~~~~~~~~~

The frame accumulator flips the frame (17 x 17 flops), the 144-bit seam carry
and the logical parity as the engine's committed edges arrive, and sends the
record. An edge selects its frame bit by the AND of a row line and a column
line, and its carry bit the same way (18 rows of 8), so no bit has its own
comparator. Edges are packed three to an edge beat in the order they arrive,
so the record leaves while the peel runs and only the frame words and the
status beat follow the end item.

The header, frame and status beats are built at the output from state that
holds until the retire: the descriptor, the frame, the counts and a few
flags. The only buffer is four entry slots. Three of them form the edge beat
at the output and fill in order, and the spare takes the next edge while a
full beat waits for the sink. A slot keeps an entry in 17 bits: the window
layer (6), the row (5), a time flag and five column bits. A time edge's
column is below 8, so its kind takes the two column bits that a space edge
needs and a time edge does not. The output turns a slot back into the 21-bit
entry of the interface specification. The peeler sends session layers, and
the slot takes the layer less the window's first layer, which is 0 to 34.

A full beat goes to the output in the cycle that fills it, and a partial
beat only after the end item, padded with empty entries whose bits are all
zero. The edge ready comes from flops and the session values only, never
from ``m_axis_tready``. It is low in these cases:

* the three slots hold a full beat and the spare holds an edge,
* the three slots are full and the header is still at the output, because
  the spare then holds the header's type,
* from the end item to the retire, and while no engine window has started.

With a sink that is always ready the unit therefore takes one edge a cycle,
and under backpressure it holds the peeler only while a full beat and the
spare both wait for the sink. After the last edge the record needs the end item, the partial beat if any,
(d + 1)/2 frame words and the status beat. The unit testbench measures this
tail on every full-rate record and fails it above the 20 cycles that the
latency budget allows, and its longest tail was 12 cycles
(``make build/test/results/unit_frame_acc.result``).

The edge count is kept as full beats (11 bits) and the rest (0 to 2). The rest
is also the fill of the slots below a full beat, and with the spare it is 1
while the spare holds an edge. A window has at most 35 layers of 144
vertices and commits at most one edge a vertex, so 5,040 edges and 1,680 beats
bound the counts. When the record leaves its edge beats, the status fields
are taken into the slots, which are free from then on:

========  =================================  ==========================================
Slot      Holds                              While
========  =================================  ==========================================
1 to 3    edge entries                       the record's edges arrive
spare     the next edge                      a full beat waits at the output
spare     header type (bit 0)                the header is at the output
2         status length and late bit         from the last edge beat to the status beat
3         edge count, 3 x beats + rest       from the last edge beat to the status beat
3         retire latency and late flag       from the TLAST handshake to the retire
========  =================================  ==========================================

A record that is not lost has the header, the status, ceil(e/3) edge beats
and (d + 1)/2 frame words. A lost record has the header, the status and its
full edge beats only. The beat count then counts the frame words, so the word
at the output is a one-hot decode of it. A lost-path record clears the frame
and the parity as it starts, so an empty final window sends zero frame words.
Lost reasons are below eight and are kept in three bits, and a record is lost
when its reason is not zero. The reason is taken from the first item, from an
abandon, or from a done item with reason 3 that follows edges, which the peel
sends when the search ring of a large cluster fills. The last two cut the
record short.

The engine window and the lost path share the controller's descriptor
register, which holds from ``start`` or ``lost_valid`` to the retire. The
controller offers a lost record only while the engine holds no window, and
an assertion checks that. A new record starts only after the status beat of
the previous one has been taken and its window has retired, and the sequence
number advances at the retire.

The status late bit is judged when the status beat enters the output, one
cycle before it is first offered, from the latency it will have then. The
retire, LAT_MAX, LAT_LAST, LATE_COUNT and the late fault use the latency at
the TLAST handshake. Both are taken from the cycle counter as its value less
the window's ready time. The retire follows one cycle after that handshake
with the basis, index, lost and late flags and the latency.

The seam carry goes to the window store as three ``carry_word_t`` words
(basis, index, 64 data bits), one a cycle with ``carry_valid`` in index
order, in the three cycles after the engine's end item is taken. A one-hot
shift register selects the word. The edges are all in by then, and the
record is at least three beats from its end, so the words always arrive
before the retire. Word k holds carry bits 64k to 64k + 63 (frame row 8k to
8k + 7), and word 2 holds bits 128 to 143 with zeros above them. A lost
window, a final window and a lost-path record give no words. No edge comes
twice in a window, so each carry bit is set at most once, and we set it
rather than toggle it, which saves a gate a bit. An assertion checks that no
carry edge meets a set bit. For example, an engine window of the X basis at
d = 5 whose only seam edge flips the carry bit of row 3, column 1 sends words
0, 1 and 2 with data 0x0200_0000 (bit 25), 0 and 0.

====================  ======================================================
Port                  Use
====================  ======================================================
``desc_i``            descriptor of the engine window or the lost record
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
cuts the record short. Every full edge beat of the edges taken up to the
pulse is still sent, including one that waits behind the header, because it
may already be on the bus. The partial beat, the spare and every later item
up to the end item are dropped, no frame word follows, and the status beat
carries the lost bit, reason 5, zero edges and the length of what was sent.
The header keeps type 0, which the interface specification allows for this
case only. The engine stops within a few cycles of ``abandoned_o`` and may
send its end item in the very next cycle, which closes the record at once.

For example, at d = 17 with C = B = 17 and rounds every 24 cycles, the first
window of the other basis (layers 1 to 26) is ready at round 26 and its
erasure slot is needed again at round 43, 17 rounds or 408 cycles later. A
decode that is still growing then gives a two-beat lost record.

Synthesis of the unit as the top, read with only its own files as for the
cluster table, at the slow corner before placement, gives these figures:

=============================================  =======  =======  ============
``make synth UNIT=bsq_frame_acc``              Cells    Flops    Slack (ps)
=============================================  =======  =======  ============
two entries a beat in two pair slots           3,568    550      257.5
three slots and a spare, frame shifted out     3,927    552      226.7
frame cleared at the start, carry set once     3,546    548      293.6
one descriptor input                           3,424    548      361.5
selects folded into the output and-or          3,362    548      313.3
budget                                         3,300    550
=============================================  =======  =======  ============

The first row is the previous record format, two entries a beat, which held
the edges of a pair in two 28-bit slots and took its edge ready from
``m_axis_tready``. Shifting the frame and carry out word by word removes the
frame word multiplexer and the clear, but every bit then needs a
multiplexer, which the synthesis maps to two cells, so it measured 381 cells
more than the cleared frame. Masking the frame of a lost-path record at the
output instead of clearing it measured 3,468 cells. Every output bit is one
and-or of its sources, each gated by a select that already holds the kind of
beat, the lane's valid bit or the frame word, because the synthesis keeps the
structure of the expressions. On top of that, the edge count gated at the
output and the layer difference taken in six bits measured 3,414 cells, and
with them the late tests taken from one 21-bit subtraction 3,491, so neither
was kept. Differences of about 120 cells between variants lie within the
spread of the synthesis.

The unit meets its flop budget and misses its cell budget by 62 cells. The
frame bits take about 1,160 cells (a flop, a NAND of the row and column lines,
an XNOR for the flip and an AND for the clear) and the carry bits about 430.
The worst path runs from the descriptor input to the status bits of
``m_axis_tdata``. In the block that input comes from the controller's
register, so the path is shorter there than in the unit run.

Registers
~~~~~~~~~

The register block decodes every access combinationally in the access phase,
so an access completes in its first cycle once the synchronized reset is
released. PREADY is low before that. A write that fails its checks (range,
read-only, unmapped address, partial strobe) gets PSLVERR and changes
nothing. A weight is 2 or 3, so WEIGHT keeps only the low bit of each field,
reads bit 1 of each field as one and refuses a write in which either field
has bit 1 clear.

Each counter steps through a ripple chain of toggle enables, where bit i
toggles when the event is present and bits 0 to i - 1 are all ones. The chain
of 32 gates fits the clock period and is smaller than the adder the synthesis
builds for an increment. A counter wraps, and the carry out of its top bit
sets a sticky full flag that reads as all ones, so the counter saturates
without a 32-bit all-ones test. For example, LATE_COUNT at 0xFFFF_FFFE reads
0xFFFF_FFFF after the next late record and keeps that value until CLEAR. The
read selects the counter's raw value and ORs in the full flag of the
selected counter once, so no counter has 32 gates of its own for the flag.
In simulation, assertions compare every counter with a saturating adder.

A counter event is lost when CLEAR is written in the cycle it happens. Some
events reach the block a cycle after they happen: WINDOWS, LOST and
LATE_COUNT come from the record source's retire state, which follows the
cycle in which the status beat is accepted, GROWTH_STEPS leaves the growth
engine from flops, and STALLS comes from the ingress's registered stall
flag. So the block keeps the CLEAR for one more cycle (``clear_q``) and
drops those events, and the update of LAT_MAX and LAT_LAST, in the cycle
after the write. For example, when the sink accepts the status beat of a
record at the same clock edge at which a CLEAR write completes, WINDOWS
reads zero afterwards, and it reads one when the write completes an edge
earlier. DEFECTS and PAIRS are counted out one event a cycle after their
load or label phase, and BUSY is the controller's own level, so their
events count in the cycle they arrive. A CLEAR during a count-out of
DEFECTS or PAIRS therefore leaves the rest of that count to be counted
after it.

The unit test (``dv/unit/regs``) places the event of each counter from
three cycles before to three cycles after the access cycle of a CLEAR
write, with one more event well before and one well after, and checks the
count against the rule above with the arrival delay of each event source.
It also checks that a record retired in the cycle after the write leaves
LAT_MAX and LAT_LAST at zero.

Synthesis of the block as the top, read with only its own files as for the
cluster table, at the slow corner before placement, gives these figures:

=============================================  =======  =======  ============
``make synth UNIT=bsq_regs``                   Cells    Flops    Slack (ps)
=============================================  =======  =======  ============
16-bit halves with registered all-ones flags   2,482    392      239.8
ripple chains with a sticky full flag          2,265    383      229.8
weights of 2 or 3 in one bit each              2,282    381      250.6
full flag ORed in after the counter select     2,115    381      175.9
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
       labels, 248 clusters, 384 frontier entries.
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
plane writes the vertex words of its six banks back to untouched in a sweep
of 64 cycles, one address a cycle in every bank. The first sweep starts with
the reset release and raises ``init_done``. The ingress keeps
``s_axis_tready`` low and the controller grants nothing until then.

The same sweep runs after every window, started by the peeler's ``done`` or
by the growth engine after an early-load abort. The engine does not wait for
it. The next window starts as soon as the engine units are idle, and its
load takes each layer only once the sweep has cleared it (see the vertex
plane). A window write delays the sweep of its bank by a cycle, so a sweep
under load lasts a little longer than 64 cycles. After an abort the growth
engine sends a sync find and goes idle once it is answered, so the cluster
table is quiet before the next window clears it.

The growth engine clears the cluster table at the start of each window. The
event ring, the frontier RAM, the label table and the pair list are not
cleared, because a slot is written by its round before a load reads it and
a list or table entry is written before it is read.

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
