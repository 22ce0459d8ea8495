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
5. The peeler (``bsq_peeler``) searches every committed cluster from its
   seed and peels it, sending the committed edges.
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

The decompressor (``bsq_ingress_unpack``) keeps a window of two beats and
decodes one word a cycle at its nibble pointer. A word costs 8 to 68 bits, so
a round arriving at one beat a cycle gets ahead of the decompressor by only a
few beats, most when its words are about half a beat long. We therefore keep
the elastic buffer (``bsq_ingress_buffer``) short: eight beats in two banks of
four flops each with TLAST, plus two packet entries with TUSER, the session
values and the arrival time. ``s_axis_tready`` comes from a registered room
flag and stays low until the clear sweep after reset has ended. With four
beats the ingress unit testbench sees TREADY drop for a d = 17 round of
worst-case words, and with eight it sees none. The ingress relies on the
store and the controller taking its words and round events at once, because a
held port backs up the short buffer within a few cycles.

The sequencer checks the packet kind and length against the session state and
produces a token stream (begin, event word, erasure word, readout word, end)
through a two-entry queue. The output stage replays the tokens in order on
the begin, word, erasure and round ports of the store and the controller.
Erasure words leave as ``ers_word_t`` with the round's erasure-ring slot and
the word index, cut to the d by d grid, and have no ready. The ingress keeps
the erasure-slot counter, which steps on every syndrome round and wraps at 42.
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
writes come next, and a load read waits for a free cycle. A load streams the layers of its
window in ring order. A layer is filled only once the controller reports its
round as stored (``stored_round``), so an early-loaded window simply waits
between layers. The layer register is filled in place: the event words land
in it one to three a layer, and the erased bitmap stays in the erasure ring's
scan register, so the next layer starts only after the predecoder has taken
the current one.

The carry of a basis (144 bits) is XORed into layer 0 of its next window
unless that window has an open bottom or is the first of its basis. A carry
arrives when a window retires, so the store is idle then. We stage it in the
layer register and write it to the three carry words of its basis in the next
free port cycles, and a load that starts meanwhile waits for these writes
before it fills a layer. Layer 0 reads the three carry words ahead of its own
words, which adds three cycles to its fill. A flag per basis marks the carry
words as set. It is cleared when the load completes rather than when layer 0
leaves, because a dropped early load must apply the carry again.
``load_done`` is raised one
cycle after the last layer is filled, and ``load_abort`` returns the store to
idle and drops the layer register.

The erasure ring (``bsq_erasure_ring``) keeps the 289-bit data-qubit bitmap of
every round (17 rows of 17 bits, row r at bit 17r) packed without gaps in one
register file of 64 lines of 192 bits. The line is three ``fakeregfile_64x64``
macros side by side, 12 kbit in all, and slot s starts at bit 289s, so the 42
slots take 12,138 of the 12,288 bits. A constant table gives the line, column
and bit offset where each slot starts, and the ring keeps word positions as
(line, column) pairs, so nothing is divided. For example, slot 3 starts at
bit 867, which is bit 35 of word 13 (line 4, column 1), and its data row 2
starts at bit 5 of word 14. A slot is marked present at its round's begin
when the packet carries erasure words, and a slot that is not present reads
as zero.

The register files have no bit mask, so the packer merges the ingress words
(word k holds rows 2k and 2k+1 and lands 34k bits into its slot) into a held
64-bit word and writes a word once it moves on. A word that a chunk runs out
of goes to a second register and is written in the next free cycle. Writes go
through a registered write stage whose column enable picks one macro, kept in
two flops per column so no single driver loads all 64 mask pins. The last
word of a round holds only row 16, and its empty upper half is dropped so the
held word never runs into the next slot. The first word of a round is shared
with the tail of the previous slot, and the held word still holds that tail
when the round follows on. Otherwise the tail holds rows beyond the distance,
which nobody reads. The write stage waits while a query reads a line of the
same slot, because the model returns X for a read and a write of one line in
a cycle.

A point query (round, basis, frame row and column) is answered two cycles
later. Stage 0 maps the round to a slot from the first round and first erasure
slot of the window the store last started and turns the qubit into the bit
offset 17r + c. Stage 1 adds the slot start and reads the line. In stage 2 the
answer is one column select and one bit select after the register-file
output, so it is not a flop. A layer scan builds a layer's erased bitmap from
a window of two ring words, one data row a step, fetching the next word one
step before it is needed. The growth engine queries while it loads, and a
query takes the read port from the scan, which fetches in the next free
cycle. Step r joins data rows r-1 and r and marks a column
j when columns j-1 or j are erased in either row. The X scan writes frame row
r from it, and the Z scan writes frame column (r-1)/2 of the rows of the other
parity, because Z is the transpose. A layer takes d + 1 steps plus the fetch
stalls, about 25 cycles at d = 17, and a slot that is not present takes none.

Window controller
~~~~~~~~~~~~~~~~~

The controller keeps a free-running 20-bit cycle counter (``now``) for the
whole block. It captures each round event, steps the window schedule of both
bases, queues a descriptor for every window that becomes ready, already
marked lost when it holds a tainted round, and then reports the round as
stored to the store. The queue has four entries per basis. At most two good
windows wait per basis, which covers the operating envelope, and a new good
window beyond two marks the oldest good one lost with reason 6. The other
entries only hold lost windows until their records can be sent. When all four
entries of a basis are taken, ``round_ready`` stays low. An entry holds the
window's first round and layer, first event slot, layer count, final and
observable flags, ready time and session values. Windows of a basis leave the
queue in index order, so an entry keeps only a flag for the first window of
a session and the index is counted at the head. Each entry also holds the first erasure slot, counted back from the ready
round like the first event slot.

Early load. When the engine is idle, no window is queued and the basis has no
record outstanding, so its carry is in the store, the controller starts the
next window of the basis whose next regular window would be ready first, X on
a tie. Its descriptor is predicted from the schedule: first round and layer,
both slots (counted back from the newest round, one wrap at most), C + B
layers (ceil(C/2) + B for the first window of the other basis) and the open
bottom. The store, predecoder, extractor and engine then load it layer by
layer as its rounds arrive. When the window becomes ready with the predicted
shape, the controller notes its ready time and the load finishes with the
last layer. When another window becomes ready first, the window turns out to
be a final window, or a new session starts, the controller pulses
``load_abort``. Every load unit drops the window, the engine sweeps the
plane, and the window is started again later from its queue entry, so the
result is the same. The record source takes the descriptor with
``record_start`` one cycle after ``load_done``, because only then are the
shape and the ready time known. Latency is still measured from the window's
last round.

As an example, take d = 17 with C = B = 17 and X as the session basis. At
session start the first Z window (layers 1 to 26) is ready at round 26 and the
first X window (layers 0 to 33) at round 33, so the Z window is started early
and loads one layer a round from round 1 on. When round 26 arrives only layer
26 is left to read.

Ring guard. The ingress is never held, ``begin_ready`` is tied high. Every
begin compares its event slot with the first slot of each waiting window, and
a hit marks that window lost with reason 5. The erasure ring is deeper, so a
waiting window always loses its first event slot first. A round 39 or more
after the first round of the window being loaded aborts the load, and the
window goes out on the lost path with reason 5, unless its load completes in
that cycle. An early window that is not yet ready spans at most 35 rounds and
never meets this case. After the load only the erasure rows matter. A round
42 or more after the first round of the window in the engine raises
``abandon`` once, in the cycle after its begin, and the record source must
then close that record as lost with reason 5.

At dispatch the controller completes the descriptor of the granted head
with the commit length, the open ends and the observable-invalid flag. A
window of a basis is dispatched only after the previous window of that basis
has retired, so its carry is always in place. One descriptor register serves
the start, record and lost outputs.

Basis scheduler
~~~~~~~~~~~~~~~

The scheduler compares the ready times of the two queue heads by the sign of
their 20-bit difference, which stays right across the counter wrap, and takes
the earlier one, X on a tie. The grant is a registered one-cycle pulse, given
only while the engine is idle and never in two consecutive cycles. An
assertion checks that a waiting window is passed only by a window that was
ready before it.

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

Defect extractor
~~~~~~~~~~~~~~~~

The extractor emits one load item a cycle for every vertex inside the d
corner that is a defect or touches an erased edge, lowest row first and lowest
column first within a row. In the cycle after a layer is offered it copies the
layer's item bits into a pending mask, and each item clears its bit, so the
row and column priority encoders start from flops. The defect, erasure and
pair flags (direction and ``pair_first``) of an item are read from the input
layer, which is held until its last item has gone. A layer of n items
therefore takes n + 1 cycles, and a
layer without items two. The last layer of a window ends with a bare end
marker (t = L-1, y = d, x = (d-3)/2, no flags) when its mask runs out before
an item at that vertex, which is the last of the corner. Items leave through
a two-entry queue whose room is a register, so the growth engine's ready does
not reach the layer handshake. An early-load abort clears the mask and the
queue. The extractor also raises the DEFECTS and PAIRS counter events.

Vertex plane and frontier RAM
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The vertex plane stores the state of every vertex of the window in six
banks of 64 words. Bank and address come from the layer as a quotient and
residue by 3, so no divide is needed. The bank is (t mod 3, row-pair parity)
and each word holds one row pair of one layer, 16 vertices of 12 bits in the
default build (label, growth count g, pending bit, erasure flag). The six
neighbors of a vertex then lie in four words in four different banks (own
row pair, other row pair, layer below, layer above), which the growth engine
reads in one cycle. An untouched vertex has the all-ones label, a reserved
code.

The frontier RAM holds four 16-bit list entries ({t, y, x}) in each 64-bit
word, 512 entries in the default build. The growth engine uses it for the
frontier list and the peeler for its visit order. The two clients take turns
on every port through ``owner_i`` (high while the peeler is active), and each
does its own read-modify-write and forwarding, because a read of a word
written in the same cycle returns X.

Cluster table
~~~~~~~~~~~~~

The cluster table is a union-find over the labels of one window. Parent
pointers and root attributes (size, parity, boundary, commit, seed) sit in
separate banks, each in two lockstep copies, so that the two operands of a
merge read in the same cycle. The parent bank holds eight 8-bit labels a
word and the attribute bank two 30-bit entries a word. Requests (alloc,
merge, attribute update, two finds and the peel find) are accepted in that
priority, one a cycle, with two finds counting as one, and finish in an
execute stage a cycle later. An operand that is not a root yet sends its
operation back with its parent (a hop), and the operation behind it is
replayed. A find answers two cycles after acceptance for a root, plus one
cycle a hop. Union is by size, the smaller root label winning a tie. The
table keeps a count of active roots (odd parity, no boundary) for the end of
growth, and an oversize flag, set when a root grows larger than the frontier
capacity. The capacity is 248 labels in the default build, because the top
eight label codes are reserved for the untouched mark and the peel marks.

Growth engine
~~~~~~~~~~~~~

The growth engine loads the window first. For each load item it reads the
plane words, allocates a label (the engine predicts labels, which count up
from 0), writes the vertex and pushes it onto the frontier list. The later
vertex of an isolated pair joins its partner's cluster and both get
g = ceil(w/2). Erased edges of a loaded vertex are found by a point query to
the erasure list and united at once.

Growth then runs in steps over the frontier list (``bsq_growth_frontier``),
a circular list whose tail word is kept in a register and written through on
every push. The engine works on one vertex at a time from its four plane
words. A look-ahead unit (``bsq_growth_ahead``) takes up to six entries ahead
of the current one, reads their plane words and looks their labels up on the
table's second find port, so the root is often known when the engine takes
the entry. A union or a boundary mark can change any root, so the look-ahead
answers are then marked stale and asked again. Slot geometry comes from
``bsq_growth_neighbors``.

A vertex with nothing to do takes three cycles, or two when its label was the
last one found. An absorb or a boundary mark adds one cycle, a union three,
and a missed look-ahead two. The growth testbench (``dv/unit/growth``, run by
``make test``) prints the load and growth cycles of 20 windows at d = 17,
C = B = 17, p = 0.5 %. Over those windows the load takes about 1.5 cycles an
item and growth about 3 cycles a frontier visit, and the testbench fails
above three. The engine takes one
frontier entry at a time. A wider engine with two entries in flight is not
built.

Growth ends at the first step boundary with no active cluster. A push past
the frontier capacity ends it with reason 3, and an allocation past the
cluster capacity with reason 2. When the table's oversize flag is set at the
end of growth, the window is lost with reason 3, because the peel keeps its
visit order in the frontier RAM. The result goes to the peeler as a
``grown_t`` with the number of labels and the lost reason.

Peeler
~~~~~~

A label scan (``bsq_peeler_scan``) finds every label on the peel find port
in order and queues the committed roots, up to eight at once. For each root
the peeler searches breadth first from the seed, one vertex a cycle, marking
visits and parent slots in the label field of the plane and writing the
visit order into the frontier RAM. It then walks that order backwards and
peels every pending vertex onto its parent. A cluster of one vertex, or an
even cluster of two, takes a short path. Erased slots are resolved by a point
query to the erasure list. Edges leave through a four-entry queue, and only
committed edges are sent. The peeler asserts ``done`` at the end of the
window, which starts the clear sweep. It keeps its own list-overflow check,
which loses the window with reason 3. The engine testbench
(``dv/unit/engine``, run by ``make test``) prints the worst peel of 20 windows
at d = 17, C = B = 17, p = 0.5 % on its budget point line.

Frame accumulator
~~~~~~~~~~~~~~~~~

The frame accumulator builds each record beat by beat into a two-entry output
queue. Its room is a register, so ``m_axis_tready`` only pops the queue and
never reaches the edge or lost handshakes. The header goes out with the first
item of the window, then edge entries two to a beat when the session's edge
list is on, then ceil(d/2) frame words and the status beat. The frame (17 x 17
flops), the 144-bit carry and the logical parity are flipped as edges arrive.
A lost-path record can go out before the engine's first edge item. Once the
engine header is out, the lost path waits for that record to retire. A new
record starts only after the status beat of the previous one has been taken
and its window has retired. The status late bit is judged when the status beat
is first offered, while the retire, LAT_MAX, LAT_LAST, LATE_COUNT and the late
fault use the latency at the TLAST handshake. The retire follows one cycle
after that handshake with the basis, index, lost and late flags and the
latency, and the carry bits go to the store with it or before it.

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
one-port wrapper maps 256 x 64 onto ``fakeram_256x64``, and the 1R1W wrapper
maps any shape above 4,096 bits onto 64-bit wide tiles of
``fakeregfile_64x64`` (up to 64 words) or ``fakeregfile_128x64`` (up to 128
words). Smaller shapes stay in flops. The default build uses these memories:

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
     - 64 x 192, 42 slots of 289 bits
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
     - 2 copies of 128 x 60
     - 16
     - 2 x ``fakeregfile_128x64``
   * - cluster parents
     - cluster table
     - 2 copies of 32 x 64
     - 0
     - 4,096 flops

The macros add up to 25, or 124 kbit against the limit of 128 kbit. Without
the erasure ring this macro list is the one ``make synth`` reports for the
default build. The erasure ring has not been through a full-design
``make synth`` run yet. The
parent banks are 2,048 bits a copy, under the wrapper's threshold, so they
stay in flops together with their read multiplexers.

Other state sits in flop arrays. The largest are the ingress beat buffer
(8 x 65 bits) and packet table (2 entries), the window queues (2 x 4 entries
of about 90 bits), the
predecoder's two layer registers, the store's output layer, and the frame
accumulator's frame and carry.

The ``no_predecode`` build does not fit the budget. Its vertex banks take 24
``fakeregfile_64x64`` (96 kbit), the parents four more of them and the
attributes four ``fakeregfile_128x64``. Its frontier RAM is 256 x 64, a
shape the 1R1W wrapper has no macro for, so with ``BSQ_ASAP7_MACROS`` that
build does not elaborate. Counted as two ``fakeregfile_128x64``, the
frontier would bring the build to 176 kbit. ``make synth`` covers only the
default build, and the other builds are simulated with flop models only.
