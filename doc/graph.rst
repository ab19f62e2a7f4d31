==========
sar_graph
==========

sar_graph holds the state of the 8,762 edges of the open window and answers incident-edge queries
and single-edge accesses. Incident edges are derived from the vertex coordinates by the package
functions, so no neighbor list is stored. The edge states sit in four single-port SRAM banks
behind the RAM wrapper, with one valid bit per word in flops.

Bank mapping
============

The checks of one round are grouped into seven columns. Column x holds check (i, x) of every even
row and check (i, x - 1) of every odd row, so columns 1 to 5 hold 14 checks and columns 0 and 6
hold seven. One SRAM word holds all edges kept by one column of one round, 54 edge states of
8 bits (432 bits). An edge is kept at one place:

================== ============================== =============================
edge               column                         row and kind
================== ============================== =============================
spacelike, qubit   (c + r mod 2) / 2              row r, kind F if r + c is
(r, c)                                            even, else G
timelike, check    s + i mod 2                    row i, kind H
(i, s)
diagonal, check    s + i mod 2                    row i, kind I
(i, s)
================== ============================== =============================

The position in the word is 4 row + kind (F = 0, G = 1, H = 2, I = 3) for rows 0 to 12, and
50 + kind for the H and I edges of row 13. The 13 boundary qubits that no check of their own row
owns ((r, 0) for odd r and (r, 12) for even r) fall on the F or G place of a check that does not
exist in a column of seven, so no place is shared.

The word of round t and column x is placed in bank {t mod 2, x mod 2} at address
{t / 2, x / 2}. Every bank has 52 words, of which 39 are used in the banks of odd columns.

The incident edges of vertex (t, i, s) with x = s + i mod 2 lie in at most four words: column x
and column x + 1 (even i) or x - 1 (odd i) of round t, and columns x and x + 1 of round t - 1.
These four words fall into four different banks. A query therefore reads all its edge states in
one cycle, and an expand writes them back in one more cycle. Narrower words, one per check, would
need five or six words for a vertex, at least two in one bank, and an expand would then occupy
that bank for four cycles.

Ports
=====

========== ============================================ ================================
port       served                                       requester in the bank scheduler
========== ============================================ ================================
grow_vtx   phase SEED and GROW                          vertex
peel_vtx   phase PEEL                                   vertex
grow_edge  phase SEED and GROW, ports 0 to 3            lanes 0 to 3
========== ============================================ ================================

A request is taken when req_valid and req_ready are both high. req_ready is low outside the phases
above and in the cycles of abort and clear. Responses come back on the port of the request, in
request order, at a fixed latency from the bank read.

In each response slot of a vertex query, other holds the endpoint that is not the queried vertex.
When that endpoint is the boundary vertex, other_boundary is set and other reads round 26, row 0,
slot 0, whose dense index is the boundary vertex 2,184. Slots of edges that do not exist in the
window read as all zero.

Pipeline
========

======= =================================================================================
stage   work
======= =================================================================================
request the request is registered
edges   incident_edge, incident_valid, bank, address and word position for the nine slots
place   class, endpoints and boundary flag of each slot, the banks needed and their addresses
issue   the bank scheduler grants the banks and registers each bank's port
read    the SRAM and the valid bit are read from the registered port, the places to change are
        decoded
data    the word is masked by its valid bit, the states are extracted, the new word formed
write   the new word is written back if any state changed, and the response is driven
======= =================================================================================

An edge-port request is registered with its place already computed, so it reaches the issue stage
two cycles after it is taken, through a skid register that keeps the scheduler's grant out of
req_ready. A vertex query reaches it four cycles after it is taken. The response follows three
cycles after the issue in both cases.

The scheduler serves the vertex requester and the four lanes in rotating order, with one fixed
priority chain per head position selected by a one-hot head. Each bank takes at most one read per
cycle. An access that may write (an expand, EDGE_WRITE or EDGE_UNFREEZE) reserves its bank for the
cycle after its data stage, so the scheduler never sees the live write-back. A reserved cycle in
which no write happens costs that bank one slot. The requester at the head
of the order keeps its banks reserved while it waits, so a vertex query that needs four banks is
not starved by lane traffic.

Read-modify-write
=================

Every access reads the whole word. An expand, EDGE_WRITE and EDGE_UNFREEZE change it and write it
back two cycles after the read. A second read of the same word in the cycle between would see the
old contents, so the data stage takes the word being written instead. Because each bank serves one
access per cycle, two accesses to one word never overlap their read and write.

======================= ========================================================================
operation               effect on the state, response
======================= ========================================================================
expand, fresh edge      stored set, remaining set to the class weight of the active table,
                        frozen cleared; the response shows the state before
expand, stored edge     frozen cleared; the response shows the state before
EDGE_READ               none; the state
EDGE_WRITE              the state is replaced by req_wdata; the state before
EDGE_UNFREEZE           frozen cleared; the state before
======================= ========================================================================

A word whose valid bit is clear reads as all zero, which is every edge fresh. The first write of a
word sets its valid bit. clear resets all 208 valid bits in one cycle.

Weights
=======

The active weight table resets to WeightsReset. At csr.apply with csr.weights_pending set it loads
csr.shadow_weights. It drives csr.active_weights and is read in the data stage of each expand.

Abort and clear
===============

abort and clear empty every pipeline stage and cancel the pending write-backs at the next clock
edge. A write-back already on the SRAM port in the abort cycle lands in that cycle, so no write
issued before the abort lands after the following clear. graph_idle is high when no request,
read, write-back or response is in flight, which is one cycle after an abort.

Rates
=====

========================================== =================
traffic                                    rate
========================================== =================
vertex queries without expand              one per cycle
vertex expands on neighboring vertices     one per two cycles
edge-port accesses to different banks      four per cycle
========================================== =================
