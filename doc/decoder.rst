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
Both come from the session's WEIGHT register (2 or 3). A space or space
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
decoded with flags of a later round. The cycle in which a round begins is
given in *Boneset-QEC interface specification*, Faults and lost windows.
There is no other limit on the number of erased qubits, and reason 4 is not
used.

Predecoder
----------

The predecoder, present in the default build, finds isolated pairs. Two
defects u and v of a window form an isolated pair when they are joined by a
space or time edge of the window, v is the only defect among the vertices
joined to u by an edge of the window, u is the only such defect for v, and
neither u nor v touches an erased edge. Boundary edges play no part. When the
space and time weights differ, the edge joining u and v must be of the
smaller weight. A pair across the heavier edge would be loaded with a growth
count that completes the lighter edges around it from one side alone, and a
cluster that absorbs such a neighbor would never claim the pair.

An isolated pair is not removed, and it takes no label. Both of its vertices
are loaded with the growth count that growth would have given them when it
joined the two, so the pair's edge is complete from load on. The pair stays
out of the cluster table until a growing cluster reaches it and claims it
(see Growth), and a pair that nobody claims is emitted at the end of the peel
straight from the pair list. Growth therefore still treats the pair as part
of the graph, and errors of weight up to (d-1)/2 are corrected as they are
without the predecoder (see Weights and the second invariant, under
Growth).

Load
----

The window's vertices that are defects or touch an erased edge are loaded in
(t, y, x) order, a tie-break rule. Load writes the defect bit and the erasure
flag of each into the plane, and every defect has its pending bit set. Each
loaded vertex then takes either a pair code or a label, in the same order:

1. A vertex of an isolated pair takes no label. Its label field holds the
   pair code that names the slot of its partner, and its growth count is
   ceil(w/2), where w is the weight of the pair's edge. The pair goes on the
   pair list when its first vertex in (t, y, x) order is loaded.
2. A vertex whose up-left or up-right edge is erased takes the label of the
   vertex at the other end of that edge, which was loaded before it. The
   up-left edge is taken first. When both edges are erased and their ends lie
   in different clusters, the vertex first joins the up-left cluster, and then
   the two clusters are united by the union rule below.
3. Any other vertex gets a new label. Labels are numbered 0, 1, 2, ... in
   the order in which they are created, and a new cluster starts empty.

When a vertex joins a cluster by rule 2 or 3, the cluster's size grows by
one, its parity flips when the vertex is a defect, and its commit flag is set
when the vertex lies in a committed layer. An erased boundary edge in any of
the slots up-left, up-right, down-left and down-right marks the cluster as
touching a boundary. An erased edge to a lower row is taken up when the
vertex of that row is loaded, through its own up-left or up-right slot.

The label table keeps the first vertex of each label, the vertex that
created it. The peel starts its searches there.

For example, at d = 5 in the X basis, with frame qubit (1, 1) erased and a
defect at (y2, x0), the vertex (y1, x0) is loaded first and gets label 0 with
parity 0. Then (y2, x0) takes label 0 through its erased up-left edge, and
cluster 0 has size 2 and parity 1.

Every labelled vertex is pushed onto the frontier list in load order. Pair
vertices are not pushed: a pair is even and cannot grow, so its vertices stay
off the list until the pair is claimed.

A cluster's commit flag is set when any of its vertices lies in a committed
layer. Its boundary flag is set when one of its boundary edges is found
complete in growth, or at load by an erased boundary edge.

Union. Two clusters unite by size: the root of the larger keeps its label as
the root. On equal size the smaller root label survives. This is a tie-break
rule. The survivor's size is the sum, its parity the XOR, and its boundary
and commit flags the OR. The cluster table holds exactly these four
attributes for each root.

Growth
------

Every vertex has a growth count g from 0 to 3, which saturates at 3. The
support of an edge between two vertices is g(u) + g(v), and of a boundary
edge g(u). An edge is complete when its support reaches its weight, so an
erased edge is complete from the start. A cluster is active when its parity
is odd and it does not touch a boundary.

Growth runs in steps, and each step has a grow phase followed by a fusion
phase. The grow phase takes the frontier list as it stands at the start of
the step, entry by entry in list order. Entries pushed during the phase form
the next step's list. No union happens in the grow phase, and no label is
claimed and no parity or boundary flag changes, so every cluster is judged as
it was at the start of the step. For an entry v, with r the root of v's
cluster:

1. If r's cluster touches a boundary, the entry is dropped. Such a cluster
   never grows again.
2. Otherwise, if r's cluster is not active, v is pushed back unchanged.
3. Otherwise g(v) goes up by one. Then the existing slots of v are taken in
   slot order. An edge that is complete after the increment is acted on
   when the increment completed it (its support was below its weight before
   the increment) or when g(v) was 0 before the increment, which is v's first
   growth. Supports are read with the g values written by earlier entries of
   the same phase.

   * An untouched vertex n is absorbed at once. It takes r as its label, the
     cluster grows by one, its commit flag takes n's layer into account, and
     n is pushed onto the next step's list with g(n) = 0.
   * A vertex n that holds a pair code appends the claim (r, n) to the fusion
     list.
   * A vertex whose label differs from r, or a boundary, appends the pair
     (r, label of n) or (r, boundary) to the fusion list. A vertex of r's own
     cluster under an older label is appended as well, and its entry has no
     effect in the fusion phase.
   * A vertex labelled r needs nothing.

   Afterwards v is pushed back unless every existing edge of v is complete at
   that moment.

Note that an edge is normally acted on by the increment that completes it,
so an edge between two vertices that grow in the same phase is found once,
whichever is taken first. The first-growth clause covers edges that are
complete before either end grows. Apart from erased edges, which load has
already handled, these only occur next to an isolated pair, whose vertices
start with g = ceil(w/2) and so complete every other edge of theirs whose
weight is at most that value (every edge of weight 1, for example). A vertex
absorbed next to such a pair meets the edge at its first growth and claims
the pair. An edge between two vertices that both grow for the first time in
the same phase can be appended to the fusion list twice, and the second entry
has no effect. A pair vertex never grows from g = 0, so its own growth does
not act on an edge that was complete at load: such a boundary edge does not
mark its cluster, and such an untouched neighbor is absorbed only from
another side.

The fusion phase then applies the fusion list in order. For a pair of labels
both are resolved to their roots, and two different roots unite by the rule
above. For a boundary entry the root of the cluster is marked as touching a
boundary. For a claim (r, p), when p still holds its pair code, the pair is
claimed: p and its partner take the label of r's current root, the root's
size grows by two, its commit flag is set when either vertex lies in a
committed layer, and both vertices are pushed onto the next step's list, the
earlier in (t, y, x) order first. The parity does not change. When p was
claimed earlier in the same phase it holds a label by then, and the entry
unites r's cluster with p's as for a pair of labels.

For example, at d = 7 in the X basis with both weights 2, take the isolated
pair (y3, x1) and (y4, x1) and a defect at (y6, x1), in a single closed
layer. The defect grows in steps 1 and 2 and then absorbs its neighbors in
rows 5 and 7. In step 3 the two absorbed vertices of row 5 grow and complete
their edges to (y4, x1), which gives two claim entries. The first gives the
pair the cluster's label, and the second finds it labelled and has no
effect. The pair's vertices close the list of step 4.

Steps repeat until, at a step boundary, no cluster is active. When no
cluster is active after load, no step runs and GROWTH_STEPS counts none for
the window.

Order within a step. Cluster membership, the parity, boundary flag and size
of every cluster, and every g after a step do not depend on the order of the
frontier list. Which vertex absorbs a contested untouched vertex, which
cluster claims a contested pair and which label becomes a root do depend on
it, and so do the number of fusion-list entries and the next step's list. The
next list can differ only by vertices whose edges are all complete at the end
of the phase: such a vertex is pushed back when it is taken before the
neighbor that completes its last edge, and is dropped otherwise. When its
cluster grows in a later step its g rises once more and completes nothing.
An implementation that reorders entries inside a phase must give the same
membership, and the same g except at the vertices of this caveat. That is
the only difference it may show, apart from the order of the unions of
step 1 (see Step 1 at load). The
block evaluates the entries it reads in list order, but it pushes the entries
of even clusters back without reading them, out of order with the pushes of
the entries it evaluates. Its next list therefore has the same entries in
another order, and from the next step on its labels, fusion list and growth
counts can show the differences above. A window whose frontier or fusion list
ends within an entry of its capacity can then be lost by the block and not by
the model, or the reverse. No test has shown such a difference.

Step 1 at load. Without the predecoder the block takes most of step 1 while
it loads the window. A defect that touches no erased edge is a singleton
cluster of parity 1 at the start of step 1, so it grows to g = 1. With
weights of 2 or 3 that growth completes only the edges of weight 2 to
earlier vertices in (t, y, x) order that grew the same way. It absorbs
nothing and completes no boundary edge. The block therefore writes g = 1
with the vertex's label, unites it with those earlier neighbors in slot
order, and leaves it on the list unless every edge it has is complete. That
happens only in row d of a closed top layer. We call every other labelled
vertex deferred, and a vertex of that row next to a deferred one is deferred
as well. When a window has no deferred vertex its step 1 is then complete,
with the same unions in the same order and the same next list, and the
engine starts at step 2. Otherwise the grow phase of step 1 runs over the
whole list. An entry grown at load is pushed back unchanged, and a deferred
entry judges its push-back with the later neighbors grown at load still at g
= 0, as in list order, while it appends the fusion entries of those edges
itself. Membership, g, the entries of the next list and the number of fusion
entries of step 1 are then those of the model. The unions of step 1 are
applied in another order, so which label becomes a root can differ, and with
it the fusion entries of later steps (see Order within a step). The fusion-
list capacity of step 1 is judged on all its entries, those found at load
included. The model reaches step 1 only after the whole load, so a label
overflow anywhere in the load comes first, and a window whose unions at load
pass the capacity is lost with reason 3 only when its load ends without one. A vertex grown at load that step 1 drops
is never on the block's list, but it counts against the frontier list until
step 1 ends. All such vertices lie in the last row of the window, so the
count is the model's until step 1 reaches that row. A deferred vertex of
that row that absorbs a vertex after the first dropped one can be judged
against a count that is higher than the model's by the vertices dropped
before it, so a window whose frontier list is that close to its capacity
there can be lost by the block and not by the model.

Weights and the second invariant. With space and time weights of 2 or 3,
every error of weight up to (d-1)/2 inside a window is corrected, which is
the second invariant. With a weight of 1 a whole edge completes in one
increment, so two clusters that grow in the same step can both cross it, and
an error of weight (d-1)/2 can be matched to the wrong boundary. The WEIGHT
register therefore refuses any weight other than 2 or 3.

Capacities. The build fixes the sizes below (``cfg_t`` in the package,
default build and the build without the predecoder). A window that needs more
than any of them is lost with the reason given, at the point where the rules
above first pass a limit. When the load of one vertex passes two limits at
once (the labels and the frontier list or the pair list), either reason may
be given, with its fault.

.. list-table::
   :header-rows: 1
   :widths: 22 14 14 50

   * - Capacity
     - Default
     - Without predecoder
     - Limit and reason
   * - labels (``cluster_cap``)
     - 248
     - 496
     - one more label loses the window with reason 2 (cluster table full)
   * - pair list (``pair_cap``)
     - 256
     - 0
     - a window with more pairs is lost with reason 3
   * - frontier list (``frontier_depth``)
     - 384
     - 1,024
     - entries not yet taken plus those pushed, a push past it loses the
       window with reason 3
   * - fusion list (``fusion_depth``)
     - 192
     - 320
     - entries of one step, an append past it loses the window with reason 3
   * - search ring (``bfs_depth``)
     - 256
     - 512
     - a committed cluster larger than this at the end of growth is searched
       with a ring of this many entries. When a vertex of that cluster is
       expanded and its children are added, the window is lost with reason 3
       if the list then holds more vertices found and not yet expanded, the
       expanded vertex left out. A smaller cluster is never lost to the list

A cluster can hold any number of vertices. A lone defect grows as a ball
until it touches a side boundary, so the error chain of weight (d-1)/2 that
leaves one defect in the middle of the lattice gives the largest cluster of
any error the second invariant covers. With C = B = d its cluster reaches
824 vertices at d = 17 with both weights 2, and 1,104 with a space weight of
3 and a time weight of 2. It needs at most 354 frontier entries, 16
fusion entries in a step and 249 entries of the search ring, so every such
error is corrected in both builds (``model_lone_defect`` in ``make test``).

Peel
----

The peel starts clusters in label order, a tie-break rule. For label L = 0,
1, 2, ... with root R, the cluster of R starts when R is committed and has
not started yet, and its search begins at the first vertex of L, which the
label table gives. A cluster thus starts at the first vertex of its smallest
label, whichever label became its root. Clusters with the commit flag clear
are left to the next window. A cluster that holds no defect has no pending
vertex and emits nothing, so the block may skip it.

A cluster is searched breadth first from its start vertex, which is visited
first. The search takes visited vertices from a first-in first-out list, and
for each one it takes the slots in slot order. A neighbor is added when it
is a vertex of the same cluster, it has not been visited, and the edge to it
is complete. Its parent is the vertex it was reached from. This order is a
tie-break rule.

While the search takes a vertex from its list it also looks at its boundary
slots, in slot order. The first complete boundary edge found in the whole
search is the cluster's boundary edge, and its vertex is the boundary vertex.

When the cluster's parity is odd, its boundary vertex has its pending bit
toggled and its boundary edge is emitted. Then the visited vertices are taken
in reverse visit order. A vertex other than the start vertex whose pending
bit is set emits the edge to its parent and toggles the parent's pending bit.
The start vertex ends with its pending bit clear.

After every cluster, the pair list is walked in order. A pair whose vertices
still hold their pair codes was never claimed, and it emits its edge, when
that edge is committed, without a search. A search from its first vertex
would give the same edge.

Only committed edges are emitted. A committed space edge flips its data qubit
in the frame. A committed left-boundary edge flips the window's logical
parity. A committed time edge from layer K-1 to layer K flips the carry bit
of its vertex.

Edge order. The set of emitted edges follows from the rules above: the start
vertex of each cluster, the search order that builds its tree, and the
boundary vertex it chooses. The order of the edges inside a record is free.
The block interleaves the searches of several clusters and sends unclaimed
pairs as soon as growth ends, so a checker compares edge sets.

For example, at d = 5 in the X basis, two defects at (y2, x0) and (y2, x1) of
a single closed layer with both weights 2 get labels 0 and 1, and grow in two
steps into a cluster that also holds (y1, x0), (y1, x1), (y3, x0) and
(y3, x1). Its search starts at (y2, x0), the first vertex of label 0, and the
record holds the edge from (y2, x1) to (y1, x1) and the edge from (y1, x1)
to (y2, x0), in either order. An isolated pair elsewhere in the layer that no
cluster claims would add its own edge to the record.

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
or the queue (reason 6), and the ingress does not stall. Windows lost to the
cluster table or the frontier are decided by the rules above and are not
timing losses.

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
     - at most 0.5 % of the data qubits per round
   * - space and time weights
     - at most 2 (the reset value)
   * - round period
     - at least 600 cycles
   * - record sink
     - takes a beat in at least half of the cycles

The smallest windows allowed, C = B = d, are the hardest case at each
distance, because they give the most windows per round. Outside the
envelope windows can be lost to the ring guard or the queue, but no wrong
frame is sent. A legal stream is stalled only there, by a round event that
waits for a queue entry or by rounds that arrive faster than one a round
period (*Boneset-QEC interface specification*, Sessions and Faults and lost
windows). A session that starts while windows of a session outside the
envelope still wait counts as outside too, until those windows have left.

The latency bound (1,200 cycles, the reset value of LAT_BOUND) is promised
at the conditions of the latency target: d = 17, data and measurement error
rates of 0.5 % and a record sink that is not ready in 10 % of the cycles.
Elsewhere inside the envelope a record can leave later than the bound, and
it is then counted late with the late fault.

Inside the envelope every window must also fit the capacities given under
Growth, so no window is lost to the cluster table or the frontier either.
The erasure limit is set by the 248 labels of the default build. We measured
it with the reference model at d = 17, C = B = 17 and error rates of 1 %,
with each data qubit flagged at random in each round and an erased qubit
given a random error of each type. With 0.5 % of the data qubits flagged, 398
windows need at most 219 labels. At 0.75 % the first window needs more than
248 (1 of 198 windows), and at 1 % 24 of 198 do. The ``model_capacity_erasure``
unit test of ``make test`` runs this measurement with a fixed seed, prints
the figures and fails when a window inside the envelope exceeds any capacity
of the build. The ``model_capacity`` unit test does the same without erasure
flags at error rates of 1 % and 0.5 %.

.. list-table::
   :header-rows: 1
   :widths: 36 16 16 16 16

   * - Largest in 398 windows, d = 17
     - p = 0.5 %
     - p = 1 %
     - p = 1 %, 0.5 % flagged
     - Default build
   * - labels
     - 68
     - 161
     - 219
     - 248
   * - pairs
     - 76
     - 107
     - 103
     - 256
   * - frontier list entries
     - 134
     - 347
     - 450
     - 384
   * - fusion-list entries in one step
     - 49
     - 119
     - 123
     - 192
   * - largest cluster
     - 45
     - 131
     - 139
     - any

The frontier list of the default build is too small for the erasure limit:
with 0.5 % of the data qubits flagged, 7 of the 398 windows need more than
384 entries, and ``model_capacity_erasure`` fails on them.

The erasure rate that the default capacities do cover is 0.1 % of the data
qubits a round, at d = 17, C = B = 17 and error rates of 1 %. We ran the
reference model over 20,000 rounds (2,350 windows) on each of nine seeds at
that rate, and no window needed more than 384 frontier entries or 248 labels
(the largest were 384 and 218). At 0.125 % and at 0.15 % one seed of five
loses a window to the frontier list, and at 0.2 % the seed of the unit test
loses two. The frontier list, not the label count, sets this rate. The
``model_erasure_rate`` unit test of ``make test`` repeats the 20,000-round
run at 0.1 % with a fixed seed and fails when a window exceeds any capacity.
Above the covered rate windows are lost to the frontier list or the cluster
table, each as a window-lost record with its fault, and never with a wrong
frame (``erasure_above_d17``).

The random top-level tests mark every session inside or outside these limits
and fail on a ring-guard or queue loss inside them (``make test``). They
print the losses outside them.
