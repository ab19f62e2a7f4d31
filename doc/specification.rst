=========================
Sarissa-UFD specification
=========================

Sarissa-UFD decodes one check type of a distance-13 rotated surface code. Rounds of 84 check
measurements arrive one per beat on an AXI4-Stream slave. Each time 13 new rounds have arrived, a
window of the latest 26 rounds is decoded by weighted union-find growth followed by peeling, and
the correction for the oldest 13 rounds of that window leaves on an AXI4-Stream master as one
256-bit record. The block has one clock and one synchronous active-low reset. Weights, budget,
status and counters sit on an APB4 slave in the same clock domain.

This document fixes every rule that decides the content of a record. Ports, record bits and
registers are in the interface description. Every rule below is stated so that a
transaction-level model computes the same record bit for bit.

Lattice
=======

Data qubits
-----------

The 169 data qubits lie on 13 rows and 13 columns. Qubit (r, c) has the number 13r + c, which is
also its bit in the flip mask.

Checks
------

The 84 checks of one round lie on 14 rows of 6. Check (i, s) has row i (0 to 13) and slot s
(0 to 5), and its in-round index is c = 6i + s. It sits on the plaquette with row i and plaquette
column j = 2s + 1 + (i mod 2), so j is odd on even rows and even on odd rows. The check measures
the qubits of that plaquette that exist, among (i-1, j-1), (i-1, j), (i, j-1) and (i, j). Checks
in rows 1 to 12 have weight four. Checks in rows 0 and 13 have weight two.

Every data qubit (r, c) lies in at most two checks:

============== ================================ ================================
qubit          first check (exists if)          second check (exists if)
============== ================================ ================================
r + c odd      plaquette (r, c), c >= 1         plaquette (r + 1, c + 1), c <= 11
r + c even     plaquette (r, c + 1), c <= 11    plaquette (r + 1, c), c >= 1
============== ================================ ================================

The 26 qubits of columns 0 and 12 lie in one check only. They are the boundary qubits.

Observable
----------

The logical observable is the parity of the 13 qubits of column 0 (numbers 13r). It commutes with
every check. The record's observable bit is the parity of the flip mask over these 13 bits.

Hook partners
-------------

The measurement schedule visits the qubits of a check in the order (i-1, j-1), (i-1, j),
(i, j-1), (i, j). An error on a check's hook qubit during the schedule is seen by the check in one
round and by its hook partner in the next. The hook qubit of check (i, s) is (i, j-1) for rows 0
to 12 and (12, j-1) for row 13. The hook partner is the other check of the hook qubit:

=================== ===========================================
check (i, s)        hook partner
=================== ===========================================
i even, i <= 12     (i + 1, s - 1) if s >= 1, else none
i odd, i <= 11      (i + 1, s)
i = 13              (12, s)
=================== ===========================================

The seven checks (i, 0) with i even have no partner, because their hook qubit (i, 0) is a
boundary qubit. Check (12, s) is the partner of both (11, s) and (13, s).

Vertices
--------

A window has up to 26 rounds, local rounds t = 0 to 25. Check (i, s) of local round t is vertex
v = 84t + 6i + s (0 to 2,183). Vertex 2,184 is the boundary vertex.

Edges
-----

Every local round t owns 337 edges, numbered k = 0 to 336. The edge address is a = 337t + k
(0 to 8,761). All edges of round t have their lower endpoint in round t.

============ ============================= =========================================== ==========
k            edge                          endpoints                                   data qubit
============ ============================= =========================================== ==========
0 to 168     spacelike, qubit q = k        the checks of q in round t, or the one      q
                                           check and the boundary vertex
169 to 252   timelike, check c = k - 169   (t, c) and (t + 1, c)                       none
253 to 336   diagonal, check c = k - 253   (t, c) and (t + 1, partner of c), or        hook qubit
                                           (t, c) and the boundary vertex if c has     of c
                                           no partner
============ ============================= =========================================== ==========

Of the 337 edges of a round, 143 are spacelike between two checks, 26 are spacelike to the
boundary, 84 timelike, 77 diagonal between two checks and 7 diagonal to the boundary.

The top of a window is either open or closed. With an open top (every non-final window, which
always has 26 rounds), the timelike and diagonal edges of the last local round lead to the
boundary vertex in place of round 26. With a closed top (a final window of K rounds), the timelike
and diagonal edges of local round K - 1 do not exist. Edges of local rounds K and above do not
exist. A window has no edges below local round 0.

Edge classes
------------

Each edge has one of eight classes, and the weight table gives one 4-bit weight per class.

===== =================================================================
class edges
===== =================================================================
0     spacelike between two checks, qubit (r, c) with r + c odd
1     spacelike between two checks, qubit (r, c) with r + c even
2     spacelike to the boundary, qubit in column 0
3     spacelike to the boundary, qubit in column 12
4     timelike, including those that lead to an open top
5     diagonal from a check with a hook partner, including those that lead to an open top
6     diagonal from a check without a hook partner
7     no edge; the entry exists in the table and is not used
===== =================================================================

Incident-edge order
-------------------

The incident edges of a check vertex are taken in ascending edge address. For vertex (t, i, s)
with t >= 1 this is the timelike edge from round t - 1, the diagonal edges from round t - 1 whose
partner is this check (lower in-round index first), the spacelike edges of its qubits (i-1, j-1),
(i-1, j), (i, j-1), (i, j) that exist, the timelike edge to round t + 1 and its diagonal edge.
Edges that do not exist in the window are skipped. A vertex has at most nine incident edges.

Runs and windows
================

Events
------

A run is a sequence of rounds with round indices 0, 1, 2 and so on. The measurement bits M[r] of
round r give the detection events E[r] = M[r] xor M[r-1], with M[-1] = 0.

Windows
-------

Window n of a run covers rounds 13n to 13n + 25, its local rounds 0 to 25. Local rounds 0 to 12
are its commit region. The commit line lies between local rounds 12 and 13.

The final-round flag on round f makes window n the final window of the run, where n is the
largest window number with 13n <= f and, for n >= 1, 13n + 13 <= f. So f from 0 to 25 makes
window 0 final, and f from 13n + 13 to 13n + 25 makes window n final. A final window holds
K = f - 13n + 1 rounds (1 to 26 for window 0, 14 to 26 otherwise), its top is closed and all of
its rounds are committed. Every other window holds 26 rounds with an open top and commits 13.

Carry
-----

Correction edges that cross the commit line (timelike and diagonal edges of local round 12 whose
upper endpoint is a check of local round 13) toggle that check's bit in an 84-bit carry mask. The
carry of window n is xored into local round 0 of window n + 1 of the same run. Window 0 of a run
starts with a zero carry. A failed window and a final window hand on no carry, and a window that
receives no carry uses zeros. The defects of window n are therefore the events of its rounds, with
local round 0 xored with the carry it receives.

Growth
======

Clusters
--------

Growth works on a partition of the check vertices into clusters. Every cluster has a parity (its
defect count mod 2), a boundary flag and a size (its vertex count). A cluster is active when its
parity is odd and its boundary flag is clear. A vertex is clustered once a defect or a grown edge
has reached it. An unclustered vertex forms a cluster of one with parity 0. The boundary vertex
belongs to no cluster. Each edge holds a remaining weight and the flags stored and grown.

At the start every defect is clustered, alone in its cluster with parity 1, and no edge is stored.

Step
----

Growth runs in steps. A step runs as follows.

1. The active clusters are taken. If there are none, growth ends.
2. Every clustered vertex of an active cluster that has not been expanded is expanded. Each of its
   incident edges that is not yet stored becomes stored with a remaining weight equal to its
   class weight.
3. The candidates are the stored edges that are not grown and either lead from a vertex of an
   active cluster to the boundary vertex, or join two vertices of different clusters of which at
   least one is active. Activity and clusters are those at the start of the step. If there are
   no candidates, growth ends.
4. The lowest remaining weight m among the candidates is subtracted from every candidate, once.
5. Every candidate whose remaining weight is now zero is grown. A grown edge to the boundary sets
   its cluster's boundary flag. A grown edge between two checks unites their clusters (sizes
   add, parities xor, boundary flags or) and makes both endpoints clustered.

Unions in step 5 never change which edges grow in that step, so the grown edge set, the partition
and every cluster's parity and boundary flag depend only on the defects and the weights. A class
weight of 0 is allowed. Such an edge grows in the step in which it becomes a candidate.

When growth ends, every cluster has even parity or a set boundary flag. A stored edge that is not
a candidate keeps its remaining weight and can become a candidate again in a later step.

Root choice
-----------

The design keeps each cluster as a tree of parent pointers in the root table. When two clusters
are united, the root of the larger one becomes the root of the merged cluster, and on equal sizes
the root with the lower vertex index. The root identity is never visible at the ports.

Peeling
=======

Each cluster is searched once, from its seed, which is its lowest-index defect. Clusters are
independent and the correction is the xor of the edges that each cluster emits, so the order in
which clusters are searched does not matter.

Search
------

The search keeps the visit list L, which starts as the seed alone, and visits the entries of L in
order. Visiting vertex v takes its incident edges in the incident-edge order and, for each grown
edge e to vertex w:

* if w is the boundary vertex and the cluster has no boundary link yet, e becomes the boundary
  link and v the link vertex;
* if w is a check that has not been reached, w is reached, e becomes the tree edge of w, v
  becomes the tree parent of w, and w is appended to L.

The search ends when every entry of L has been visited. L then holds every vertex of the cluster.

Peel
----

Every vertex starts with a residual parity equal to its own defect bit. The entries of L are
taken in reverse order, down to the second entry. A vertex with odd residual parity emits its tree
edge, and the residual parity of its tree parent is toggled.

If the seed is then left odd, the boundary link is emitted and so is every tree edge on the path
from the link vertex up to the seed. A seed left odd in a cluster with no boundary link cannot
happen after correct growth, and the design's checker flags it.

The window's correction is the set of edges emitted an odd number of times.

Commit
======

Flips
-----

Every correction edge that carries a data qubit flips that qubit, spacelike and diagonal edges
alike, edges to the boundary included. A correction edge is committed when its local round (the
round of its lower endpoint) lies in the commit region, or in any round for a final window. The
flip mask is the xor of the flips of the committed edges, and the observable bit is the parity of
the flip mask's column-0 bits. Uncommitted correction edges change nothing, except through the
carry.

Carry
-----

For a window that is not final, every correction edge of local round 12 that is timelike or
diagonal between two checks toggles the carry bit of its upper endpoint (the in-round index of the
check in local round 13).

Window lifecycle
================

Slots
-----

Ingest keeps three slots of 13 rounds. Rounds 13h to 13h + 12 of a run form half-window h, and
window n uses half-windows n and n + 1. A round that starts a half-window needs a free slot. When a
window ends it releases its oldest slot, and a final window or a closing window releases every
slot that its run holds.

Opening
-------

A window opens when the previous window has ended, a record slot in the two-entry output queue is
reserved for it, and its first round has been accepted (a closing window needs no round). At
opening, a weight table or budget written since the last opening is copied from its shadow
register. The 4-bit table generation increments, modulo 16, whenever a new table takes effect,
and every record reports the generation that its window used. A register write in the cycle of an
opening takes effect at the next opening.

Seeding
-------

From opening on, each of the window's rounds is extracted as soon as it has been accepted, rounds
already held in the slots first. Extraction writes the round's defects into the 512-entry defect
store in ascending vertex index, with the carry xored into local round 0 first. Each defect is
seeded at once: its root-table record gets parity 1, it is marked clustered and it is expanded
(step 2 of the first growth step). Because the carry is applied before extraction, a check never
enters the defect store twice.

Ready, budget and latency
-------------------------

A window is ready when its last round has been accepted: local round 25 of a non-final window, or
the round with the final-round flag. Its budget starts at the later of ready and opening. Growth
starts once every defect has been seeded. A window ends when its record enters the output queue.

The budget register holds 16 bits with a reset value of 7,000 and a minimum of 32 cycles, which is
the abort latency. A write below 32 sets 32. When a window has run for its budget minus 32 cycles
since its budget start, it is aborted, and it ends no later than its budget after its budget start.

A window's latency is the number of cycles from the acceptance of its last round to the acceptance
of its record on the output, saturating at 65,535. It includes any wait for the previous window or
for the output. A beat is accepted when the port takes it, also when it then waits in ingest for a
slot. Last-round times wait in a six-entry queue: three windows can hold slots with their last
round accepted while two records wait in the output queue, and one more beat can wait for a slot.

Phases
------

After opening and seeding, a window grows, peels and commits. Each phase starts only once every
unit of the previous phase is idle, with no find, compression write, union or edge-state write in
flight. Path compression is off during peeling, so the peeler's finds only read the root table and
its own per-vertex state cannot be overwritten. At the end of every window the valid bits of the
edge state and the root table are cleared in one cycle, and the store, list and stack pointers are
reset.

Failures
========

Causes
------

A window fails when its budget runs out, when its defects exceed the 512-entry defect store, when
the 1,024-entry boundary-edge store has no free entry for an edge or a pending vertex, or when a
cluster has more than 546 vertices and so exceeds a peel stack. Every failure aborts the window.
Each unit drops its in-flight work, no write issued before the abort lands after the clear, the
window's state is cleared, and a failed record with no correction and the cause is queued. A
failed window hands on no carry. Decoding resumes at the next window.

The record reports the first cause detected. Causes detected in the same cycle are reported in the
order defect store, edge store, peel stack, budget.

A window that fails before it is ready (a store overflow while its early rounds are seeded) clears
its engine state at once and stops extracting, but keeps its slots and its record reservation
until its last round or the final-round flag is accepted. It ends only then, so its record holds
the real round count and final flag.

Which failures a model can predict
----------------------------------

The defect-store overflow depends only on the defects and is exact. Because every defect is
expanded as it is seeded, a window with more than 512 defects fills the boundary-edge store first,
so its record reports cause edge store under the first-detected rule. The peel-stack overflow
depends only on the partition and is exact for a window that has not failed otherwise.

The boundary-edge store holds one entry for each stored edge that is not grown, from the
expansion that stores it until a growth step drops it as internal, and one for each clustered
vertex that has not been expanded, from the union that clusters it until its expansion. An edge is
kept when it was stored before the step, is not grown and was not a candidate in the step before.
An expansion that finds a kept edge takes it up again in an entry of its own, and the entry that
held it stays in use, at the latest until the window ends. An entry that is let go can take a new
edge from the second cycle after. An edge-store failure is raised only when an edge needs an entry
and none of the 1,024 can take it.

A window for which, after step 2 of any growth step, the stored edges that are candidates or kept
with remaining weight between clusters, plus the clustered vertices not yet expanded, exceed 1,024
must fail with cause edge store, defect store or budget. The store bound of a window is the
largest, over its growth steps, of E + V + R. E counts the stored edges that are not grown after
step 2 of the step, internal ones included, V counts the clustered vertices not expanded before
step 2 of the step, and R counts the kept edges that the expansions of this step and of the steps
before have found. A window whose store bound does not exceed 1,024 never fails with cause edge
store. Between the two counts the outcome depends on when the design frees entries. Budget expiry
depends on timing only.

Sequence errors
---------------

Ingest expects round index 0 at the start of a run and the previous index plus one after it,
modulo 2^32, so index 0 directly after index 0xFFFFFFFF continues the run. Any other index in an
open run is a sequence error. It is counted, and the run is closed through a closing window.

Let L be the last round accepted in the run. The windows of the run whose last round has been
accepted (13n + 25 <= L) finish normally. The carry of each of them goes to the next of them, and
the last of them hands on no carry. The closing window reports the rounds that no such window
commits, from 13N + 13 to L where N is the last such window (from 0 to L when there is none), in
one failed record with cause sequence, the final flag clear and tlast set. The cause is sequence
also when the window that becomes the closing window had already failed. It releases every slot
of the run. A window that is open but not ready when the error arrives, healthy or already failed,
becomes the closing window: it is aborted and cleared, it uses its record reservation, and it ends
at once. Otherwise the closing window opens after the last ready window ends, like any window,
and its opening applies pending registers like any other.

A beat with round index 0 always starts a new run. When it breaks an open run, that run is closed
first and the beat waits in ingest, with tready low, until a slot is free. Any other breaking beat
is dropped, and ingest resyncs. A resyncing ingest accepts and drops beats until a beat with the
final-round flag has passed (it is dropped too), or until a beat with round index 0, which starts
a run even when it carries the final-round flag. The final-round flag of the breaking beat itself
does not end the resync that it starts. Between runs (after a final window's last round), a beat
with round index 0 starts a run and any other beat is a sequence error that is dropped and starts a
resync.

Reset
-----

Reset empties the slots, windows, stores and queues, sets every register to its reset value and
leaves ingest resyncing. While rst_n is low, s_axis_tready, m_axis_tvalid and pready are low. In
the first cycle after rst_n rises, s_axis_tready and pready are high and a transfer can complete.
