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
the current one. The closed top layer of a session comes from the readout,
which takes no erasure slot. Its round event carries the slot of its begin,
which the next session's first round will reuse, so the store skips the scan
of that layer and sends it with a clear erased bitmap.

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
stored to the store. The queue has three entries per basis. At most two good
windows wait per basis, and a new good window beyond two marks the oldest
good one lost with reason 6. The third entry holds that window, or a window
that was already lost when it was made, until its record can be sent. Inside
the operating envelope at most one window of a basis waits, so two entries
would do there, and the third lets the eviction work without holding rounds.
When all three entries of a basis are taken, ``round_ready`` stays low.

An entry holds the window's first round and layer, first event and erasure
slots (counted back from the ready round), layer count, final and observable
flags, ready time and session values, 96 bits in all. Windows of a basis leave
the queue in index order, so an entry keeps only a flag for the first window
of a session and the index is counted at the head. Each entry is a register
of its own rather than an array, because synthesis maps an array that is read
by index as a memory and rounds its depth up to a power of two.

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
``abandon`` once, in the cycle after its begin, unless the window's record
retires in the cycle of that begin. The frame accumulator then closes the
record as lost with reason 5 if its header has not left yet, and raises the
ring-guard fault (see Frame accumulator below).

We let the engine finish an abandoned window instead of stopping it. The
growth engine and the peeler have no abort outside the load, and a window is
abandoned only outside the operating envelope, where the few hundred cycles
of engine time it keeps do not matter. Nothing of its result leaves the
block. The record source drops its items, sends no frame words and gives no
carry to the store, and the window retires as lost, so the next window of
that basis starts with an open bottom.

At a session end the early window is usually the next regular window of one
basis, which the last syndrome round turns into a final window of another
shape. That load is dropped, and both final windows are loaded in full after
a sweep. The engine units take the shape of a window only at its start, so
the controller cannot turn the early window into the final one.

At dispatch the controller completes the descriptor of the granted head
with the commit length, the open ends and the observable-invalid flag. A
window of a basis is dispatched only after the previous window of that basis
has retired, so its carry is always in place. One descriptor register, on
one port (``desc``), serves the start, record and lost handshakes. Nothing
is dispatched while the engine holds a window, so the register stays
unchanged from ``start`` until that window retires, and the frame
accumulator reads it there instead of keeping a copy.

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

Cluster table
~~~~~~~~~~~~~

The cluster table (``bsq_uf_table``) is a union-find over the labels of one
window. Each label has a parent pointer, and each root has its attributes
(13-bit size, parity, boundary, commit). A root points at itself. The table
keeps them in three places:

==================  ======================================  ==================================
Store               Organization (default build)            Implementation
==================  ======================================  ==================================
root flags          256 bits, one per label                 flops (``bsq_uf_root_flags``)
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

The register files have no write mask, so every write replaces a whole word
and is a read-modify-write of four labels. We hold the words read in stage 0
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
harness is described in ``formal/README.md``.

``make synth UNIT=bsq_uf_table`` reports 7,868 cells for the table against
its budget of 3,000, so the table misses its budget. The root flags alone take
2,205 of them (256 flops, the write decoder and two 256-to-1 read
multiplexers), and the held words and the five stages of operation state most
of the rest. The same run reports 437.6 ps of setup slack at the slow corner
before placement.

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
H1-H4  waiting for the root, which the table answers five cycles later
E      judged against its root, one action a cycle
W      plane write of the changed columns
=====  ==================================================================

An entry does not carry its words. It keeps only what it can change or must
read: the state column of its own word (its g), the label columns of the
neighbors' row in each of its four words (one column with 8-bit labels, two
with 9-bit labels), the g and erasure flag of each neighbor, and its own
label for the lookup. These are the only columns it writes, and the write in
stage W has a column enable per column, so the rest of the word is never
touched. Stage E raises g, absorbs an untouched neighbor (label, table update
of size and commit, push), appends a fusion entry for another label or a
boundary, and pushes the entry back unless every edge is complete, exactly as
in the grow-phase rule of the specification. The entry leaves E in the cycle
of its last action, and all of its changes are merged into its held columns
there and go out together.

Forwarding makes the pipeline give the results of one entry at a time. When
an entry leaves E, its columns go to every younger entry in C to H4 whose
words they meet, and the new g of its vertex goes to every younger entry
that has it as a neighbor. An entry in B was read too early to see the write
of the read cycle (a register file returns garbage in the column being
written), the write after it and the entry leaving E at that moment, so
those three are laid over its read data, oldest first. The words of one
entry lie in four different banks, so a leaving entry meets at most one word
of a younger entry. The hazard cases are:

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

Roots come back in order, five or more cycles after the lookup (more when the
table goes round a longer parent chain). Each answer carries the tag of its
entry and lands on that entry wherever it is, and E waits for it when it
comes late. The erasure answers land the same way, two cycles after the
query. No union happens in the grow phase, so the lookups see the forest as
it was at the start of the step. The table takes an attribute update from E
together with the lookup from C in one cycle.

An entry costs one cycle, including an entry that is dropped or pushed back.
More cycles come only from: an entry with more than one action (one cycle an
action, and one more when its last action is an absorb and it is also pushed
back, because the frontier takes one push a cycle), an entry with more than
one erasure query (one cycle a further query), a cluster-table go-round (the
first lookup of a label whose parent is not a root, about five cycles), and
the pipeline fill and drain of about twelve cycles at every step.

Fusion phase and step boundary
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fusion list is held in flops (``fusion_depth`` entries, 64 in every
build). The depth counts every append, but an entry equal to one of the last
four stored entries is not stored again, because its union would find both
labels already joined and only cost the table a go-round. The entries are
issued in order at one union a cycle while the table is ready, and a
boundary entry as an attribute update. A union whose second
label is a cluster that is still exactly its pair also reads the
neighborhood of the pair vertex named in the entry, finds its partner (the
one neighbor under the pair's label) and pushes both vertices, the earlier
first. That costs two cycles more than a plain union. After load, one find is
issued, and its answer, which comes after every earlier operation, makes the
table's active count exact. After a fusion phase the next grow phase starts
at once instead: the first root answer of the step comes after every union,
so the active count is exact in that cycle. If no cluster is active the step
is dropped there (no entry can have written the plane yet, because the roots
it would need are all inactive) and growth ends, otherwise the step is
counted. Growth also ends when the frontier list is empty. A push past the frontier capacity or an append past the fusion
depth ends the window with reason 3, an allocation past the cluster capacity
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
grow phases, all entries, dropped last step incl.   2.33 cycles an entry
push-back window (mostly no action)                 1.21 cycles an entry
same, without 16 cycles of fill a step              0.99 cycles an entry
growth after load, mean of 20 windows               277 cycles
growth after load, worst of 20 windows              507 cycles
==================================================  ====================

The worst window (four steps, 226 entries, 64 fusion entries) spends 118 of
its 507 cycles in the fusion phases, where a union whose label lost an
earlier union of the phase costs the table a go-round, about 70 in the fill
and drain of the grow pipeline at five grow phases, and about 80 in the
extra cycles of entries with more than one action. The per-phase counts come
from the engine's own cycle report (``+bsq_engine_cycles``).

``make synth UNIT=bsq_growth_engine`` gives 97,950 ASAP7 cells for the
engine with its frontier list, fusion list and hold stages, against a budget
of 9,500, and a worst setup slack of -935 ps at the slow corner before
placement with 7,063 failing endpoints. The worst paths run from the root
answer through the evaluate stage and the pipeline advance to the plane read
address of stage A, because the whole pipeline stalls together. About half
of the pipeline's cells are in the forwarding of held columns into every hold
stage and in the bank crossbars of the plane reads and writes. Both misses
are open.

Peeler
~~~~~~

The peeler has three parts. A scan (``bsq_peeler_scan``) reads the commit
layers of the plane one word a cycle in (t, y, x) order and finds the start
vertex of every committed cluster. A walker (``bsq_peeler_walk``) searches one
cluster breadth first and, at the same time, peels the cluster before it in
reverse visit order. The visit order lives in the frontier RAM
(``bsq_peeler_order``). Edges leave in record order through a four-entry
queue, and the window ends with a done item that also starts the clear sweep.

The scan reads ahead of the walker. It takes the bank of its next word
whenever its two-word buffer has room and the evaluated step is not about to
write that word, and the walker holds back a step that needs the same bank.
The scan's read therefore depends on flops only. Every lane with a live label
(below the reserved codes) is looked up on the peel find port, unless its
label has been seen before. A flag per label remembers the labels and roots
whose answer has come back, and the first answer of a root queues that vertex
as the cluster's start, with the root, parity and size. Duplicate finds for a
label still in flight cost a find and are dropped by the flags. A single
vertex with no defect is not queued, because it has nothing to peel. The start
queue holds eight entries, and the scan keeps no more finds in flight than the
queue has room for, so an answer never finds the queue full. Every vertex of
the commit layers belongs to a committed cluster, so layers at and above C are
not scanned.

Every walker step takes three stages:

=============  ===========================================================
Stage          Work
=============  ===========================================================
issue          pick the step, build the neighborhood (banks, addresses,
               slots) and read up to four banks
capture        hold the read words, taking the evaluated step's copy of
               any word it may write instead of the RAM data
evaluate       decide, mark, append to the visit order, emit and write back
=============  ===========================================================

Steps are issued in this order of priority: a search step of the current
cluster, the boundary edge of the cluster in reverse, a reverse step, the
next start. A short cluster (one odd vertex, or an even cluster of two, which
covers the untouched pair) is evaluated in one step that emits its boundary
or pair edge directly, and it is issued only after every edge ahead of it.
The search of a cluster may run while the cluster before it is peeled, and
the next search starts once the reverse pass has taken over the previous one.

A search step adds a neighbor when its label is live, the edge is complete
and the label belongs to the cluster. The last test is needed because a
complete edge can join two clusters next to an untouched pair, whose growth
counts are set at load and never act on an edge. Labels equal to the root
pass at once, and other labels are looked up in a 16-entry label-to-root
cache that the scan's answers also fill. An added neighbor gets the mark of
its parent slot in the label field and goes onto the visit order, at most
four a step. A step with more children is committed in part and issued
again. A reverse step reads its own mark and pending bit, emits the edge to
its parent when pending and toggles the parent's pending bit. The boundary
vertex takes one extra toggle, and its edge goes out in a step of its own
ahead of the reverse pass.

A step that cannot finish goes back, and every younger step with it: when
the erasure ring must be asked about an edge between two flagged vertices
(up to six queries, one a cycle, answered two cycles later), when a label is
missing from the cache (one find), when it has more than four children, or
when the visit order has no room because the reverse pass still holds its
entries. The erasure answers and cache entries are kept, so the step
succeeds when it comes back. Both lookups sit in ``bsq_peeler_lookup``.

A step writes only words it read, and the capture stage takes the newest copy,
so the hold buffer is the capture register of six words. The issue stage marks
the banks a step may write before the read: every neighbor word of a search or
reverse step, and the own word of a start. The RAM returns no usable data for
a word read in the cycle it is written, so a step that would read a word the
evaluated step may write waits a cycle, and the scan makes the same check. The
capture stage takes the evaluated step's copy of every word that step may
write, changed or not. An unchanged copy equals what the plane holds, and the
select comes from flops, so the plane data passes one multiplexer on its way
to the capture register. Marking whole neighbor words costs some waits that a
check of the read labels would avoid, but that check would put logic after the
RAM.

The visit order fills a tail word in flops that is written to the frontier
RAM when full. The search head and the reverse pass read from the tail word,
the word written last or a word they fetched, two cycles after asking. The
list is circular over the frontier capacity, and a search whose appends
would overwrite entries the reverse pass has not read waits for that pass to
end. The growth engine has already lost any window with a cluster larger
than the capacity.

The peel unit test (``dv/unit/peel``, built from the engine testbench without
the engine harness) runs the peeler on planes preloaded from the model's
state after growth, with a cluster table stand-in that answers after five
cycles and five more per hop at the budget point. It checks every edge of
every window in order against the model. Its budget point line gives the
peel cycles of 20 windows at d = 17, C = B = 17, p = 0.5 %, with 10 % random
backpressure on the edge output:

==================================  ============  ============
Peel cycles (``make test``)         Worst         Mean
==================================  ============  ============
unit_peel, seed 1                   519           337
latency budget                      400
==================================  ============  ============

The worst window misses the budget. Most of the time goes to the scan, which
reads one word and hands over one lane a cycle, to steps that wait for a word
the step ahead may write, and to finds of labels that miss the cache.

Synthesis of the peeler as the top (``make synth UNIT=bsq_peeler``), at the
slow corner before placement, gives these cells:

==============================  ==========
Part                            Cells
==============================  ==========
walker, own logic               18,246
lookups                         3,224
visit order                     2,153
scan                            6,563
peeler                          31,349
cell budget                     5,000
==============================  ==========

The worst setup slack at 600 MHz is -1,119 ps on the ports and -637 ps inside
the peeler. Plane read data meets timing with at least 582 ps to spare. Every
failing internal path starts in the evaluate stage and runs through the lane
picks, the cache compare and the choice of children to the visit-order tail
word, the plane write data, the forwarded capture word or the next step's
registers, so the evaluate stage still has to be split. The walker also still
holds six whole plane words and writes them back whole.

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
A pulse that comes after the header has left but before the end item cannot
turn the record into a two-beat lost record. That record goes out as decoded,
with its frame and carry, and only the ring-guard fault is raised. Its later
erasure reads may have seen a later round's flags, so this is a known gap. It
needs a decode that is still peeling 42 rounds after its window's first
round, which happens only far outside the operating envelope.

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
one-port wrapper maps 256 x 64 onto ``fakeram_256x64``, and the 1R1W wrapper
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
     - 2 copies of 64 x 64
     - 8
     - 2 x ``fakeregfile_64x64``
   * - cluster parents
     - cluster table
     - 2 copies of 64 x 32
     - 8
     - 2 x ``fakeregfile_64x64``

The macros add up to 25, or 124 kbit against the limit of 128 kbit. Without
the erasure ring this macro list is the one ``make synth`` reports for the
default build. The erasure ring has not been through a full-design
``make synth`` run yet. The
parent banks are 2,048 bits a copy, under the wrapper's threshold, so they
stay in flops together with their read multiplexers.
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
