Boneset-QEC interface specification
===================================

Boneset-QEC decodes one rotated surface-code patch of odd distance d from 3
to 17. Syndrome rounds arrive compressed on an AXI4-Stream sink, one packet a
round. The block decodes the X and Z detector graphs in overlapping windows
and sends one record per window on an AXI4-Stream source. Configuration,
faults and counters are on an APB4 slave. This page specifies everything that
is visible at the ports. The decoding rules that fix the content of a record
are in the companion document, *Boneset-QEC decoding algorithm*.

Ports
-----

Everything runs on one clock. ``rst_n`` is asserted asynchronously and is
released inside the block through a two-flop synchronizer.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - clock, 600 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - active-low asynchronous reset
   * - ``s_axis_tvalid``
     - in
     - 1
     - syndrome stream, AXI4-Stream
   * - ``s_axis_tready``
     - out
     - 1
     -
   * - ``s_axis_tdata``
     - in
     - 64
     - nibble stream, most significant nibble first
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a packet
   * - ``s_axis_tuser``
     - in
     - 4
     - packet kind bits, read on the first beat only
   * - ``m_axis_tvalid``
     - out
     - 1
     - record stream, AXI4-Stream
   * - ``m_axis_tready``
     - in
     - 1
     -
   * - ``m_axis_tdata``
     - out
     - 64
     - record beat
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a record (the status word)
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4
   * - ``paddr``
     - in
     - 12
     - byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     -
   * - ``pstrb``
     - in
     - 4
     - must be all ones on a write
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     -
   * - ``pready``
     - out
     - 1
     -
   * - ``pslverr``
     - out
     - 1
     - bad address, read-only register, illegal value or partial strobe
   * - ``irq``
     - out
     - 1
     - level, high while any enabled fault bit is set

Both streams follow AXI4-Stream. A transfer happens on a rising clock edge
with TVALID and TREADY both high. TKEEP, TSTRB, TID and TDEST are absent.

The block is timed at 600 MHz (a period of 1,666.7 ps) with the port budgets
below, and the logic around it must stay inside them. Times are counted from
the rising edge of ``clk`` at the block's pin, and no clock uncertainty is
set aside.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Budget
     - Inputs
     - Outputs
   * - setup
     - valid at most 500 ps (30 % of the period) after the edge
     - valid at most 1,167 ps after the edge, which leaves 500 ps (30 % of
       the period) outside the block
   * - hold
     - changing no earlier than 50 ps after the edge
     - changing no earlier than 50 ps after the edge, for receiving flops
       with 50 ps of hold
   * - drive and load
     - driven by a ``BUFx2_ASAP7_75t_R`` cell
     - a 4 fF load

``rst_n`` is not timed, because it is asserted asynchronously and reaches
only the reset synchronizer.

Lattice and indexing
--------------------

Data qubits sit on a d by d grid and are named (r, c) with row r and column
c, both from 0 to d-1. Stabilizers sit on the corners between them. The
corner (i, j), with i and j from 0 to d, touches the data qubits (i-1, j-1),
(i-1, j), (i, j-1) and (i, j) that exist. The X stabilizers are the corners
with i + j even and 1 <= j <= d-1. The Z stabilizers are the corners with
i + j odd and 1 <= i <= d-1.

Each basis is decoded in its own frame, in which it looks the same. A frame
has d+1 rows y (0 to d) of (d-1)/2 stabilizers x (0 to (d-3)/2). For the X
basis the frame is the physical layout: frame corner (i, j) is physical
corner (i, j) and frame qubit (r, c) is physical qubit (r, c). For the Z basis
the frame is the transpose: frame corner (i, j) is physical corner (j, i) and
frame qubit (r, c) is physical qubit (c, r). In its frame a stabilizer of
basis b (0 for X, 1 for Z) at row y and column x sits at corner (y, j) with

   j = 2x + 2 - ρ, where ρ = (y + b) mod 2.

A frame of one basis round is 144 bits, 18 rows with a stride of 8: the
stabilizer (x, y) is bit 8y + x. Bits outside the d+1 by (d-1)/2 corner
carry no stabilizer and are ignored on input.

The detector graph of a basis has these edges, each named by what it stands
for:

* a space edge for each data qubit, joining the two frame stabilizers of
  that basis that touch it. A data qubit that touches only one of them gives
  a boundary edge of that stabilizer. Boundary edges lie at the row ends: the
  left boundary at frame column c = 0 of the data grid, the right boundary at
  c = d-1.
* a time edge for each stabilizer measurement, joining a stabilizer in one
  layer to the same stabilizer in the next.

The logical operator that a decoder must protect is read on the left
boundary. For basis b, the logical observable is the parity of the data
qubits in frame column c = 0 (physical column 0 for X, physical row 0 for Z),
so a correction flips it when it contains an odd number of left-boundary
edges.

Data-qubit bit maps (erasure bits, readout bits and frame update words) use
a stride of 32 with physical coordinates: qubit (r, c) is bit 32r + c of a bit
string carried in ceil(d/2) 64-bit words, so word k holds rows 2k and 2k+1.
Bits for c >= d or r >= d are zero on output and ignored on input.

Ingress packets
---------------

Every packet is one round. Its first beat carries the kind in TUSER.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - TUSER bit
     - Name
     - Meaning when set
   * - 0
     - readout
     - final data readout packet (clear: syndrome round)
   * - 1
     - session start
     - first syndrome round of a session
   * - 2
     - last round
     - last syndrome round of the session
   * - 3
     - erasure
     - the syndrome packet carries erasure words

The payload is a stream of nibbles. Within a beat the most significant nibble
(TDATA[63:60]) comes first. Each 64-bit word of the packet is coded as a count
nibble c (0 to 15) followed by 16 - c nibbles, which are the low 64 - 4c bits
of the word, most significant first. The top 4c bits of the word are zero. A
word of zero therefore costs two nibbles (c = 15 and one zero nibble). A
sender may use a smaller c than the leading zeros allow. Codes run across beat
boundaries freely. After the last word of the packet the rest of its last beat
is padding, which is ignored. The packet must end (TLAST) on the beat that
holds the last nibble of its last word.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Packet
     - Words, in order
   * - syndrome
     - ceil((d+1)/8) words of X events, ceil((d+1)/8) words of Z events, then,
       with the erasure bit, ceil(d/2) words of erasure flags
   * - readout
     - ceil(d/2) words of data-qubit values of the session basis

Event word k of a basis holds frame rows 8k to 8k+7, stabilizer (x, y) at bit
8(y - 8k) + x. A syndrome word is the XOR of the measured stabilizer values
with those of the previous round, so a set bit is a detection event. The
previous round of the first round of a session is taken as all zero. The
block forces the events of the first round to zero for the non-session
basis, whose first values are random. Erasure and readout words are sent as
they are (their prediction is zero). An erasure bit marks a data qubit whose
error in this round is known to be heralded. It applies to that qubit's edge
in both graphs for that round.

With the largest patch, a syndrome packet has 3 + 3 + 9 words and at most 255
nibbles, or 16 beats. A readout packet at d = 17 has 9 words.

Sessions
--------

A session runs from a syndrome packet with the session-start bit to the
readout packet that follows its last round. The session basis and the other
session values are read from the registers when the session-start packet is
accepted: the value of each register at the end of the previous cycle counts.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Packet arrives
     - Outcome
   * - session start, no session open
     - opens a session (also legal with the last-round bit, a one-round session)
   * - syndrome round inside the session
     - stored
   * - syndrome round with last round
     - stored, the session waits for its readout
   * - readout after the last round
     - stored as the closed final layer, the session ends
   * - anything else
     - malformed (below)

The session values are latched in the cycle that accepts the first beat of
the session-start packet. The session values must be legal together: C + B at most 34. A session whose
latched values are not is refused. The refused fault is set and every packet
up to and including its readout is dropped without a record.

A packet is malformed when it is too short (TLAST before its last word), too
long (no TLAST on the beat of its last word), or out of sequence (the table
above), or when a readout packet has the erasure bit. A malformed packet sets
the malformed fault. A too-short or too-long syndrome packet inside a session
still counts as a round: the block stores an all-zero round in its place and
marks it tainted, so the layer count stays right. An out-of-sequence packet
is dropped whole. Either kind taints the open session. Every window that
contains a tainted round, and the final window of the session basis, whose
closed layer depends on all rounds, is emitted as window-lost with reason
malformed. A malformed packet outside any session is dropped and only sets
the fault. A session-start packet of the wrong length still opens its
session, with an all-zero tainted round 0, because its TUSER bits were read.
A readout packet that is malformed while the session waits for its readout
still ends the session, which is then tainted. TUSER bits 1 and 2 are ignored
on a readout packet.

A refused session keeps the normal packet sequence. Its rounds, its last
round and its readout are dropped, and the session ends at its readout.
Inside a refused session only the packet sequence and the erasure bit of the
readout are checked, and either sets the malformed fault. Packet lengths are
not checked there.

After the clear sweep the ingress keeps ``s_axis_tready`` high for packets
that arrive at one beat a cycle, one round every round period (600 cycles at
600 MHz), whatever the counts of their words. Its buffer holds a few beats,
not a whole packet, so rounds that arrive faster than one a period (back to
back, for example) may see ``s_axis_tready`` low, as AXI4-Stream allows. The
only other stall of a legal round stream is a round event that waits for a
queue entry (see Faults and lost windows). Both occur only outside the
operating envelope (*Boneset-QEC decoding algorithm*, Operating envelope).
Stall cycles are counted in STALLS.

Windows
-------

Each basis is decoded in windows of layers. For the session basis layer 0 is
the first round and layer R is the closed final layer made from the readout
of a session of R rounds. For the other basis the first layer is 1. The
commit length C and buffer length B are registers. The exact window schedule,
which layers each window commits, and the edges it owns are given in the
decoding algorithm document. Every session gives at least one record per
basis. Windows of one basis leave in order. Records of the two bases may
interleave, and they leave in the order the engine finishes them.

Records
-------

A record is a header beat, zero or more edge beats, zero or more frame beats
and a status beat, which carries TLAST.

Header beat:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 63:62
     - type
     - 0 window, 1 window-lost
   * - 61
     - basis
     - 0 X, 1 Z
   * - 60
     - final
     - the last window of this basis in its session
   * - 59
     - session basis
     - the window is of the session basis
   * - 58:53
     - layers
     - number of layers in the window (0 for an empty final window)
   * - 52:47
     - commit
     - number of committed layers
   * - 46:32
     - window index
     - per basis, from 0 at session start, 15 bits
   * - 31:16
     - first layer
     - session layer number of the window's first layer
   * - 15:0
     - sequence
     - record count since reset, from 0, wrapping

Edge beats, only in a window record of a session whose edge-list bit was set:
three entries a beat, the first in bits 20:0, the second in bits 41:21 and
the third in bits 62:42. Bit 63 is zero. An entry with its valid bit clear is
empty and only fills the rest of the last edge beat, so a record with n edges
has ceil(n/3) edge beats.

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 20
     - valid
     - the entry holds an edge
   * - 19:18
     - kind
     - 0 space, 1 time, 2 time boundary below, 3 time boundary above
   * - 17:12
     - layer
     - window layer of the edge, 0 to 34, counted from the header's first
       layer (a time edge names its lower layer, a time boundary edge the
       layer of its vertex)
   * - 11:7
     - row
     - space: frame data row r. Time kinds: stabilizer row y
   * - 6:2
     - col
     - space: frame data column c. Time kinds: stabilizer column x
   * - 1:0
     - zero
     -

The correction of the window is the XOR of its listed edges. The set of
edges is fixed by the decoding algorithm, but their order inside the record
is free: the block interleaves the searches of several clusters and sends
the unclaimed pairs while the peel runs. A checker compares the record's
edges as a set. No edge is listed twice in one record.

Frame beats, only in a window record: ceil(d/2) words of the data-qubit bit
map (physical coordinates, stride 32). A set bit means the window's committed
correction flips that data qubit: a Z flip for the X basis, an X flip for the
Z basis.

Status beat:

.. list-table::
   :header-rows: 1
   :widths: 15 20 65

   * - Bits
     - Field
     - Meaning
   * - 63:48
     - length
     - beats in this record, header and status included
   * - 47:32
     - edges
     - number of valid edge entries
   * - 31:12
     - zero
     -
   * - 11
     - late
     - the record left after the latency bound
   * - 10
     - observable valid
     - session-basis final window: the corrected observable below is valid
   * - 9
     - observable
     - session-basis final window: raw observable XOR the logical parity of
       every committed window of the session basis in the session. Its value
       is free when bit 10 is clear
   * - 8
     - logical parity
     - parity of committed left-boundary edges in this window
   * - 7:4
     - reason
     - 0 none, 1 malformed, 2 cluster table full, 3 frontier full, 4
       reserved, 5 ring guard, 6 queue
   * - 3:1
     - zero
     -
   * - 0
     - lost
     - the window is lost, no correction of it is given

An empty final window (a basis with no layers left) gives a window record
whose first layer is the basis' next commit start, with zero layers, zero
commit, no edges, the zero frame words and status OK. The edge count is zero
when the edge list is off. The observable bits are zero in every record but
the session-basis final one. A lost record has zero logical parity and edge
count.

A window-lost record is a header with type 1, no edge or frame beats, and a
status beat with the lost bit set, so it has a length of 2. A lost window
never gives a frame.

The ring guard can abandon a window in the engine after its header has left,
because the peel of a slow window still reads the erasure ring. The header
cannot be taken back, so that record is cut short: it keeps type 0, no further
edge entry and no frame word follow, and a status beat with the lost bit and
reason 5 ends it. Its length counts the beats sent, and the edge entries it
carries give no correction. The search ring of a large cluster (reason 3, see
the decoding algorithm, Capacities) can also fill after edges of the window
have left, and that record is cut short the same way with reason 3. A sink
therefore treats a record as lost when its status has the lost bit, whatever
the header type. The observable-valid bit is clear in the session-basis
final record when that window or any earlier session-basis window of the
session was lost, or the session was tainted, because the logical parity of
the lost correction is unknown.

The length lets a sink detect a record cut short by a reset. A reset ends a
record in flight without TLAST, and the next record after reset has sequence
number 0. A sink that counts beats up to each TLAST and finds more beats than
the status word's length keeps the last length beats as the new record and
discards the rest as truncated.

Latency of a window is counted from the cycle in which the TLAST beat of its
last packet is accepted (the round holding its last layer, the last syndrome
round for the non-session final window, the readout for the session-basis
final window) to the cycle in which its record's TLAST beat is
accepted. A record that leaves later than the latency bound register is still
sent, and the late fault and counter are raised. The latency registers and
the late counter use the latency at acceptance. The late bit of the status
beat must stay stable while the beat waits for TREADY, so it tells whether
the bound had passed when the status beat was first offered. Under
backpressure a record can therefore be counted late with its late bit
clear.

Faults and lost windows
-----------------------

The ring guard judges a round when the round begins. A round begins two
cycles after the cycle that accepts the first beat of its packet, or later
while the round event of the previous packet waits for a queue entry (see
the table below). For example, a first beat accepted in cycle 100 begins its
round in cycle 102. A dropped packet begins no round.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Condition
     - Outcome
   * - malformed packet
     - malformed fault, as under Sessions
   * - session with C + B over 34
     - refused fault, session dropped
   * - more than the configured clusters in a window (248 in the default build)
     - cluster fault, the window is lost with reason 2
   * - frontier list, fusion list, search ring or pair list full (384
       frontier entries, 192 fusion entries a step, 256 vertices found and
       not yet expanded in the search of a cluster larger than 256, and 256
       pairs in the default build)
     - frontier fault, the window is lost with reason 3
   * - a round begins whose event slot (39 rounds a basis) holds a round of a
       window that waits or is being loaded, or whose erasure slot (42
       rounds) holds a round of the window being decoded
     - ring-guard fault, that window is lost with reason 5 and the round is
       stored
   * - a round event that would make a third good waiting window of a
       basis
     - ring-guard fault, the oldest good waiting window of that basis is lost
       with reason 6 and the round event is taken
   * - a round event that would make a window of a basis whose four queue
       entries are all taken by waiting windows, lost ones included
     - the round event waits until the oldest of them leaves the queue, and
       ``s_axis_tready`` can drop meanwhile. No other round event waits, and
       this happens only outside the operating envelope.
   * - record later than the latency bound
     - late fault, record still sent

After a lost window, the next window of the same basis is decoded with a time
boundary below its first layer instead of the carry it would have got, so a
lost window never leaves a wrong correction behind it.

Registers
---------

All registers are 32 bits wide at word addresses. Unlisted bits read as zero
and are ignored on write. A write to a read-only register, to an unmapped
address, with an illegal value or with a partial strobe completes with
PSLVERR and changes nothing. A read of an unmapped address completes with
PSLVERR and returns zero.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 12 56

   * - Addr
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x42535101
     - block identifier and version
   * - 0x004
     - CTRL
     - RW
     - 0x1
     - [0] EDGE_LIST: records carry the edge list. [1] CLEAR: write 1 to clear
       the latency registers and counters, reads 0
   * - 0x008
     - DISTANCE
     - RW
     - 17
     - [4:0] d, odd, 3 to 17
   * - 0x00C
     - BASIS
     - RW
     - 0
     - [0] session basis, 0 X, 1 Z
   * - 0x010
     - COMMIT
     - RW
     - 17
     - [5:0] commit length C, 1 to 32
   * - 0x014
     - BUFFER
     - RW
     - 17
     - [5:0] buffer length B, 1 to 32
   * - 0x018
     - WEIGHT
     - RW
     - 0x202
     - [1:0] space edge weight, [9:8] time edge weight, each 2 or 3
   * - 0x01C
     - LAT_BOUND
     - RW
     - 1200
     - [15:0] latency bound in cycles, 1 to 65535
   * - 0x020
     - FAULT
     - RW1C
     - 0
     - sticky: [0] malformed, [1] refused, [2] clusters, [3] frontier,
       [4] reserved (never set), [5] ring guard, [6] late
   * - 0x024
     - IRQ_EN
     - RW
     - 0
     - [6:0] enables of the FAULT bits onto ``irq``
   * - 0x028
     - STATUS
     - RO
     - 0
     - [0] session open, 0 during a refused session. [1] engine busy: the
       engine works on a window, in the cycles that BUSY counts
   * - 0x02C
     - LAT_MAX
     - RO
     - 0
     - [15:0] largest window latency, saturating
   * - 0x030
     - LAT_LAST
     - RO
     - 0
     - [15:0] latency of the last record, saturating
   * - 0x034
     - LATE_COUNT
     - RO
     - 0
     - records sent late
   * - 0x040
     - WINDOWS
     - RO
     - 0
     - records sent
   * - 0x044
     - LOST
     - RO
     - 0
     - records sent with the lost bit, cut-short records included
   * - 0x048
     - DEFECTS
     - RO
     - 0
     - defects loaded
   * - 0x04C
     - PAIRS
     - RO
     - 0
     - isolated pairs found by the predecoder
   * - 0x050
     - GROWTH_STEPS
     - RO
     - 0
     - growth steps
   * - 0x054
     - BUSY
     - RO
     - 0
     - cycles in which the engine works on a window: load after the window
       is ready, predecode, labels, growth, peel and record. A lost window
       counts until the engine has finished with it, which can be after its
       record has left. Cycles in which an early-loaded window waits for its
       last round do not count, and neither does the clear sweep, which runs
       alongside the next window
   * - 0x058
     - STALLS
     - RO
     - 0
     - cycles with ``s_axis_tvalid`` high and ``s_axis_tready`` low after the
       clear sweep
   * - 0x05C
     - CYCLES
     - RO
     - 0
     - cycles since reset or the last CLEAR

The counters from 0x040 to 0x05C exist only in builds with statistics. In a
build without them these addresses are unmapped, and CLEAR still clears
LAT_MAX, LAT_LAST and LATE_COUNT. Counters saturate at
0xFFFFFFFF. In the same cycle, a fault event wins over a W1C write of its bit,
and a counter event is lost if CLEAR is written in that cycle. A read in the
cycle of an event of that counter may or may not include the event.

What a lost window or a dropped early load adds to DEFECTS, PAIRS and
GROWTH_STEPS is free, from zero up to the full count of that window.
DEFECTS counts the defects of a window one a cycle once the window's items
have been read from the store, and PAIRS counts its pairs one a cycle once
its labels are done. A CLEAR written while a window is being counted this
way clears what was counted before it, and the rest of that window counts.

DISTANCE, BASIS, COMMIT, BUFFER, WEIGHT and CTRL.EDGE_LIST are session
registers. A write changes the register at once, but a session uses the
values latched at its start. A write during a session therefore applies to
the next session, and windows of a session still queued keep their own
values. LAT_BOUND applies at once to records not yet finished.

The FAULT bits are set by the events of the table above. Writing 1 clears a
bit. ``irq`` is the OR of FAULT AND IRQ_EN.

Reset
-----

While ``rst_n`` is low every port is idle: ``s_axis_tready``,
``m_axis_tvalid``, ``pready`` and ``irq`` are low. Two cycles after ``rst_n``
rises the internal reset is released. From then on the APB slave completes
every access in its first access cycle. The decoder then clears its vertex
plane, which takes 64 cycles, and raises ``s_axis_tready`` when that sweep
ends. Registers return to their reset values. The record sequence number
restarts at 0. A record in flight is cut off. Rounds, windows and sessions in
flight are dropped, and the first packet after reset must open a new
session.

Reset is the only clock-domain-wide event. There is no separate reset for the
register block.

Meeting requests
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests that meet
     - Outcome
   * - an APB write of a session register and a session-start packet in one
       cycle
     - the session latches the old value
   * - a fault event and a W1C write of the same bit in one cycle
     - the bit stays set
   * - windows of X and Z ready at once
     - the one whose last round came first is decoded first, X first on a tie
   * - a round arriving while the window holding its slot waits
     - the waiting window is lost (ring guard), the round is stored
   * - a round arriving while the window holding its slot is being loaded
     - the load is dropped and that window is lost (ring guard), the round is
       stored
   * - a round arriving while the window holding its erasure slot is being
       decoded, and that window has an erased qubit
     - that window is lost (ring guard), the round is stored; a record whose
       header has left is cut short with a lost status. A window without an
       erased qubit reads no erasure row after its load and is decoded on
   * - a window becoming ready while another window, not yet ready, is being
       loaded ahead of time
     - the early load is dropped and loaded again later, the records do not
       change
   * - CLEAR and a counter event in one cycle
     - the counter reads zero afterwards
   * - CLEAR and the acceptance of a record's TLAST beat in one cycle
     - LAT_MAX and LAT_LAST may or may not hold that record's latency
