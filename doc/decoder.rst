Boneset-QEC decoding algorithm
==============================

This document fixes what the decoder computes, exactly enough that an
independent model gives the same records. Frames, layers and packet formats
are defined in *Boneset-QEC interface specification*. We use its notation: a
basis b, distance d, frame rows y from 0 to d, columns x from 0 to (d-3)/2,
and ρ = (y + b) mod 2.

The rules marked as tie-break rules below decide between corrections of
equal merit. The block and the reference model follow them to the letter,
and a test compares their records exactly.

Detector graph of a window
--------------------------

A window is a run of L layers (window layers t = 0 to L-1). Its vertices are
the stabilizers (x, y, t). Each vertex has six slots, taken in this order,
which is a tie-break rule:

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Slot
     - Name
     - Other end
   * - 0
     - up-left
     - row y-1, corner column j-1
   * - 1
     - up-right
     - row y-1, corner column j+1
   * - 2
     - down-left
     - row y+1, corner column j-1
   * - 3
     - down-right
     - row y+1, corner column j+1
   * - 4
     - below
     - (x, y, t-1)
   * - 5
     - above
     - (x, y, t+1)

Here j = 2x + 2 - ρ. A space slot does not exist when its row is outside 0 to
d. Otherwise, a corner column of 0 is the left boundary and a corner column of
d is the right boundary. In stabilizer columns this reads:

* ρ = 0: the left slots go to column x, the right slots to x+1, or to the
  right boundary when x = (d-3)/2.
* ρ = 1: the left slots go to column x-1, or to the left boundary when
  x = 0, and the right slots go to column x.

The data qubit of a space slot, in frame coordinates, is (y-1, j-1) for
up-left, (y-1, j) for up-right, (y, j-1) for down-left and (y, j) for
down-right.

Slot 4 of layer 0 and slot 5 of layer L-1 are time boundaries when the window
has an open bottom or an open top, and do not exist otherwise. Every other
slot 4 or 5 joins two vertices of the window.

Weights are integers. A space edge and a space boundary edge weigh the space
weight ws. A time edge and a time boundary edge weigh the time weight wt.
Both come from the session's WEIGHT register (1 to 3). A space or space
boundary edge whose data qubit is erased in that layer's round weighs 0.

Windows
-------

For the session basis, session layer ℓ is round ℓ of the session (ℓ = 0 to
R-1) and layer R is the closed final layer. For the other basis the layers
are 1 to R-1. A window of basis b covers session layers [s, s + L) and
commits its first K layers.

Regular windows. The session basis has windows with s = 0, C, 2C, ... and the
other basis with s = 1, 1 + h, 1 + h + C, ..., where h = ceil(C/2). A
regular window covers K + B layers, with K = C, except K = h for the first
window of the other basis. It becomes ready when the round holding its last
layer arrives, unless that round has the last-round bit.

Final windows. When the last syndrome round arrives, the other basis gets a
final window from its next commit start s to R-1. When the readout arrives,
the session basis gets a final window from s to R, which holds at most
C + B + 1 layers. A final window commits all its layers (K = L). When s is
past R-1 the other basis has no layers left and its final window is empty:
its record has no layers, no edges, a zero frame and status OK.

Time boundaries. The first window of the other basis has an open bottom,
because its layer 1 compares with a random round 0. A window that follows a
lost window of its basis in the same session also has an open bottom, and
takes no carry. Every regular window has an open top, because its last
layer's partner is still to come, and so does the final window of the other
basis. The first session-basis window and the session-basis final window are
closed at the bottom and top respectively.

Edge ownership. A space edge belongs to its layer. A time edge belongs to its
lower layer. A time boundary edge belongs to the layer of its vertex. An edge
is committed when its layer is a committed layer (t < K).

Seam carry. A committed time edge from layer K-1 to layer K (only possible
when K < L) flips the carry bit (x, y) of that basis. When the next window of
the basis is loaded, its first layer is XORed with those carry bits, unless
that window has an open bottom. The committed detection events of a window
are its committed layers after this XOR. The record's edges then satisfy the
first invariant: the endpoints in committed layers of the listed edges,
counted modulo two, are exactly the committed detection events, and the
endpoints in layer K are exactly the carry bits passed on.

Early load. The block may load a window into the engine before it is ready,
layer by layer as its rounds arrive, and drop that load again when another
window becomes ready first. A dropped load leaves nothing behind, and the
carry is still applied when the window is loaded again, so whether a window
was loaded early never changes its record. Its latency is still counted from
its last round.

Erasure data. The erasure flags of a round are kept for 42 rounds. A window
whose first round is 42 or more rounds older than a round that begins while
it is still being decoded is lost with reason 5 (ring guard), so no window is
decoded with flags of a later round. There is no other limit on the number of
erased qubits, and reason 4 is not used.

Predecoder
----------

The predecoder, present in the default build, finds isolated pairs. Two
defects u and v of a window form an isolated pair when they are joined by a
space or time edge of the window, v is the only defect among the vertices
joined to u by an edge of the window, u is the only such defect for v, and
neither u nor v touches an erased edge. Boundary edges play no part.

An isolated pair is not removed. It is loaded as one cluster of even parity
whose joining edge is already complete, as growth would have made it. Growth
can still join other clusters to it, so an error of weight up to (d-1)/2
inside a window is always corrected. Its edge, when committed, comes out of
the peel like any other.

Load
----

The window's vertices that are defects or touch an erased edge are loaded in
(t, y, x) order, a tie-break rule. Clusters get labels 0, 1, 2, ... in load
order. A label is allocated as below.

1. A defect that is the later vertex of an isolated pair joins its partner's
   cluster. The cluster then has parity 0 and size 2, and both vertices get
   a growth count of ceil(w/2), where w is the weight of the pair's edge.
2. Any other defect gets a new cluster of size 1 and parity 1.
3. A vertex that is not a defect and touches an erased edge gets a new
   cluster of size 1 and parity 0.

A new cluster's seed is its first vertex. Every defect has its pending bit
set. Every loaded vertex is pushed onto the frontier list in load order.
Then, for a vertex that touches an erased edge, the slots up-left and up-right
are taken in that order: an erased edge to a vertex unites the two clusters,
and an erased edge to a boundary marks the cluster as touching a boundary.
Erased boundary edges in slots down-left and down-right also mark it. An
erased edge to a lower row is united when that row's vertex is loaded.

A cluster's commit flag is set when any of its vertices lies in a committed
layer. Its boundary flag is set when one of its boundary edges is complete.

Union. Two clusters unite by size: the root of the larger keeps its label as
the root. On equal size the smaller root label survives. This is a tie-break
rule. The survivor's size is the sum, its parity the XOR, its boundary and
commit flags the OR, and it keeps its own seed.

Growth
------

Every vertex has a growth count g from 0 to 3, which saturates at 3. The
support of an edge between two vertices is g(u) + g(v), and of a boundary
edge g(u). An edge is complete when its support reaches its weight, so an
erased edge is complete from the start. A cluster is active when its parity
is odd and it does not touch a boundary.

Growth runs in steps. A step is one pass over the frontier list as it stands
when the step starts, in list order. Entries pushed during a step are
processed in the next step. For each entry v, with r the current root of v's
cluster:

* If r is not active, v is pushed back to the end of the list unchanged.
* Otherwise g(v) goes up by one. Then the slots of v are taken in slot order.
  For each existing slot whose edge is now complete:

  - a boundary marks v's cluster as touching a boundary;
  - an untouched vertex n is absorbed: it takes v's current root as its
    label, the cluster grows by one, its commit flag takes n's layer into
    account, and n is pushed to the end of the list with g(n) = 0;
  - a vertex of another cluster is united with v's cluster;
  - a vertex of v's own cluster needs nothing.

  Activity is judged once, when the entry is taken, and the slots are all
  processed even if the cluster stops being active on the way. Afterwards v
  is pushed back unless every existing edge of v is complete.

Growth ends at the first step boundary at which no cluster is active. The list
counts the entries not yet taken plus those pushed, and a push that would
take it past the frontier capacity makes the window
lost (frontier full), and so does a label allocation beyond the cluster
capacity (cluster table full). The peel keeps a cluster's search list in the
frontier memory, so a window in which any cluster grows larger than the
frontier capacity is lost as well (frontier full). This is judged on cluster
sizes at the end of growth, whether or not the cluster is committed.

Peel
----

Peeling takes the roots in increasing label order, a tie-break rule. A label
is peeled when it is a root whose commit flag is set. Clusters with the
commit flag clear are left to the next window.

For each such cluster a breadth-first search starts at its seed. The seed is
visited first. The search takes visited vertices from a first-in first-out
list, and for each one it takes the slots in slot order. A neighbor is added
when it is a vertex of the same cluster, it has not been visited, and the
edge to it is complete. Its parent is the vertex it was reached from. This
order is a tie-break rule.

While the search takes a vertex from its list it also looks at its boundary
slots, in slot order. The first complete boundary edge found in the whole
search is the cluster's boundary edge, and its vertex is the boundary vertex.

When the cluster's parity is odd, its boundary vertex has its pending bit
toggled and its boundary edge is emitted. Then the visited vertices are taken
in reverse visit order. A vertex other than the seed whose pending bit is set
emits the edge to its parent and toggles the parent's pending bit. The seed
ends with its pending bit clear.

Only committed edges are emitted. A committed space edge flips its data qubit
in the frame. A committed left-boundary edge flips the window's logical
parity. A committed time edge from layer K-1 to layer K flips the carry bit
of its vertex.

Records
-------

A window record lists the committed edges, the frame built from them, the
window's logical parity and the status. A lost window gives a window-lost
record and no correction. The corrected logical observable in the
session-basis final record is the raw observable taken from the readout
(the parity of the readout bits on the logical operator) XOR the logical
parities of every session-basis window of the session.

The closed final layer is the XOR of the last raw round of the session basis
with the stabilizer values computed from the readout. A stabilizer value is
the parity of the readout bits of the data qubits it touches, so a weight-4
stabilizer takes four bits and a boundary stabilizer two.

Operating envelope
------------------

The engine must keep pace with the round stream for every session inside
the limits below. Inside them no window is lost to the ring guard (reason 5)
or the queue (reason 6). Windows lost to the cluster table or the frontier
are decided by the rules above and are not timing losses.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Setting
     - Envelope
   * - distance d
     - every odd d from 3 to 17
   * - commit length C
     - at least d
   * - buffer length B
     - at least d and at most C (C + B is at most 34 in every session)
   * - data and measurement error rates
     - at most 1 % each per round, phenomenological
   * - erasure flags
     - at most 2 % of the data qubits per round, enough to flag every data
       error at 1 %
   * - space and time weights
     - at most 2 (the reset value)
   * - round period
     - at least 600 cycles
   * - record sink
     - takes a beat in at least half of the cycles

The smallest windows allowed, C = B = d, are the hardest case at each
distance, because they give the most windows per round. Outside the
envelope windows can be lost to the ring guard or the queue, but the ingress
never stalls a legal stream and no wrong frame is sent. A session that
starts while windows of a session outside the envelope still wait counts as
outside too, until those windows have left.

The random top-level tests mark every session inside or outside these limits
and fail on a ring-guard or queue loss inside them (``make test``). They
print the losses outside them.
