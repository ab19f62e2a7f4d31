=============================
Sarissa-UFD microarchitecture
=============================

The design is split into eight units that meet through SystemVerilog interfaces. The package
sar_pkg holds the widths, record layouts, states and the lattice arithmetic (vertex index, edge
class, data qubit, endpoints and incident edges), so every unit derives the graph from the same
functions and no unit keeps a neighbor list.

.. code-block:: text

    s_axis --> sar_ingest --defects--> sar_grow <------> sar_uf <-----+
                  ^   |  window          |    ^                         |
            carry |   v                  v    |                         |
                  | sar_seq --ctrl--> sar_graph <------ sar_peel -------+
                  |   |                                  |  seeds from the defect store
                  +-- sar_commit <--- correction edges --+
                      |
    m_axis <----------+               APB <--> sar_csr

Units
=====

========== ========================================================================================
unit       job
========== ========================================================================================
sar_ingest AXI4-Stream slave, run and sequence state, three half-window slots, detection events,
           defect extraction into the defect store, carry, tready
sar_seq    window open, ready and end, phases, budget and abort, timestamp queue and latency
sar_graph  edge state in four banks with per-word valid bits, incident-edge queries, active
           weight table
sar_grow   seeding, bucket-queue growth on four lanes, boundary-edge store, active-cluster count
sar_uf     root table in four banks with per-word valid bits, pipelined find with compression,
           union by size, hazard forwarding, peel record access
sar_peel   four search contexts, stacks, peeling, correction edges
sar_commit flip mask, observable, carry, two-record output queue, AXI4-Stream master
sar_csr    APB4 slave, shadow registers, counters, histogram
========== ========================================================================================

Window control (sar_ctrl_if)
============================

sar_seq drives the phase and one-cycle pulses. A pulse is high for exactly one cycle.

========== ==============================================================================
phase      meaning
========== ==============================================================================
IDLE       no window is open
SEED       the window is open, its rounds are extracted and seeded as they arrive
GROW       growth steps run
PEEL       clusters are searched and peeled
COMMIT     the record is built and queued
WAIT       the window failed before it was ready and waits for its last round
CLEAR      valid bits, stores and pointers are cleared
========== ==============================================================================

The normal sequence is open, SEED until the window is ready and ingest reports extract_done,
seed_idle, uf_idle and graph_idle, then grow_start. After grow_done, sar_seq waits for grow_idle,
uf_idle and graph_idle, pulses peel_start, and after peel_done and peel_idle it pulses commit_req
with the record fields. After commit_done it pulses clear (phase CLEAR for one cycle) and ends the
window with win_end.

A failure pulse (fail_defect from ingest, fail_edge from grow, fail_peel from peel) or budget expiry
makes sar_seq pulse abort. Every unit then drops its in-flight work and drives its idle output high
within 16 cycles, so that no write lands after the following clear. sar_seq pulses clear, and
either issues commit_req with rec_failed at once (the window was ready) or moves to WAIT until the
window's last round has been accepted. The whole abort, from the abort pulse to commit_done, takes
at most 32 cycles (the specification's abort latency) when the window is ready.

top_open and last_round come from ingest. They read 1 and 25 until the final-round flag of the
open window is accepted, then 0 and K - 1. Ingest updates them before it streams any defect of
round K - 1. Every unit that derives incident edges passes them to the package functions.

Window bookkeeping (sar_win_if)
===============================

=============== ======= ==================================================================
signal          from    meaning
=============== ======= ==================================================================
open_req        ingest  a window can open: its first round is taken, or a closing window is
                        pending
open_closing    ingest  the window waiting to open is a closing window
first_round     ingest  first round index of the waiting or open window
last_round_seen ingest  pulse one cycle after the port took the last round of any window
win_ready       ingest  the open window's last round has been taken, or it is a closing window
win_final       ingest  the open window is final
win_rounds      ingest  rounds the open window's record reports, valid with win_ready
seq_close       ingest  pulse: a sequence error turned the open, unready window into the
                        closing window; sar_seq aborts it and ends it with cause sequence
win_end         seq     pulse: the open window has ended, its record is queued
=============== ======= ==================================================================

A window opens when open_req is high, no window is open and the output queue has a free entry
(queue_count below 2). The same cycle is ctrl.open and csr.apply.

Growth lanes
============

Each of the four growth lanes keeps its lists in a bank of its own, a quarter of the
boundary-edge store, so that the lanes walk their lists side by side. Entries enter a lane only
through its insert queue: a pending vertex reuses the entry of the grown edge that clustered it,
and a grown edge with both ends unclustered, which would need a second entry, cannot occur because
every stored edge has a clustered end. Each lane counts its unclaimed entries, the free entries
that no edge in its insert queue has claimed, and asserts room while that count is above zero. An
edge claims its entry in the cycle the lane takes it, and a freed entry counts from the second
cycle after its retire, which keeps the retire decision off the count.

sar_grow_spread deals the edges of each expansion response to the lanes in turn and passes over a
lane without room, so that a lane takes an edge only with an entry for it and the lanes share the
whole store. While every lane has room, the counts of edges dealt to the lanes since the last clear
differ by at most one. When an edge waits and no lane has room, every one of the 1,024 entries
holds an edge or a vertex or is claimed by a queued edge. The spread then raises its overflow and
sar_grow fails the window with cause edge store. A lane's own allocation failure stays wired to the
same cause as a guard, and its checker asserts that it never happens.

Seeding and the defect store (sar_defect_if, sar_seedrd_if)
===========================================================

Ingest streams the open window's defects in ascending vertex order, a valid and ready stream of
coordinates, and writes each into the defect store. sar_grow seeds each defect: sar_uf UF_SEED
on the vertex, then an expanding incident-edge query, whose fresh edges enter the bucket lists.
After extraction, sar_peel reads the store through sar_seedrd_if: count holds the number of
defects, and rdata follows req and index by one cycle.

Root table (sar_uf_if)
======================

sar_uf serves grow_lanes in SEED and GROW and peel_lanes in PEEL. Each lane is a request stream
(req_valid, req_ready) and a response stream with a tag, which is never back-pressured and can
return out of order, so a tag is not reused on its lane while its request is open. Vertices are
dense indices, and BoundaryVertex is only ever the b operand of
UF_UNITE.

========= ==========================================================================================
op        effect and response
========= ==========================================================================================
UF_FIND   root_a, root_rec_a and self_a (a's own record). Compression writes follow outside PEEL.
UF_UNITE  unites the clusters of a and b, or sets the boundary flag of a's root when b is the
          boundary vertex, and marks both endpoints clustered. root_rec_a and root_rec_b are the
          root records exactly as merged, new_root and new_rec the result, same is set when a and
          b were already in one cluster, newly_a and newly_b when that endpoint was not clustered.
UF_SEED   a is an unclustered single vertex; sets parity 1, clustered and defect; root_rec_a is
          the record before
UF_CLAIM  finds a's root and sets its claim bit; was_claimed tells whether it was already set
UF_PEEL   updates a's own reached and residual bits as req_peel says; self_a is the record before
========= ==========================================================================================

A find takes one hop per pass through its bank. Once it reaches the root it rewrites the parent
of its starting vertex to that root with a low-priority write, which only ever touches a non-root
record. Union by size keeps every path at most 11 hops long, so the starting vertex is the only
one rewritten. Compression writes are hints: a write still queued when growth ends is dropped,
and uf_idle stays low until it is gone.

Every operation is atomic with respect to every other operation on the same records. uf_idle is
high when no request, hop, compression write or union is in flight. clear makes every record read
as a fresh singleton (parent itself, size 1, every flag 0) in one cycle.

Edge state (sar_vtx_if, sar_edge_if)
====================================

An incident-edge query returns the up to nine incident edges of a check vertex in one response
beat, in the specification's incident-edge order, each with its edge reference, other endpoint,
class and state. With req_expand set, sar_graph atomically turns every fresh edge (stored clear)
into a stored edge whose remaining weight is its class weight from the active table, and clears
frozen on every frozen edge; the response shows the states before that update, so exactly one
requester sees an edge as fresh or frozen. For an edge that was fresh, the remaining field of the
response carries the class weight it was stored with, because sar_grow keeps no weight table. Responses on one port come back in request order.

The edge port reads (EDGE_READ), writes a whole state (EDGE_WRITE), or clears frozen atomically and
returns the state before (EDGE_UNFREEZE). Every request gets one response, writes included, and
the response always carries the state before the request. An incident-edge response marks an edge
to the boundary with other_boundary and gives the coordinate (26, 0, 0) as its other endpoint,
whose dense index is the boundary vertex.

Correction edges and carry (sar_corr_if, sar_carry_if)
======================================================

sar_peel emits correction edges, at most one per cycle, and sar_commit xors each into its flip
mask, observable and carry. An edge may be emitted more than once. sar_commit sends the carry mask
with carry.valid when it queues the record of a window that neither failed nor is final. Ingest
applies it to local round 0 of the run's next window, unless that window is a closing window.

Registers (sar_csr_if)
======================

At csr.apply, sar_graph copies the shadow weights to its active table if weights_pending is set,
sar_seq copies the shadow budget if budget_pending is set, and sar_csr clears both pending bits
(unless a write lands in the same cycle) and increments the generation if weights_pending was set.
When the master takes a record, sar_commit pulses rec_taken with the record's failed flag, cause
and timed bit (every record but a closing one is timed). sar_seq reports lat_valid and lat_value
to sar_csr in the cycle of the handshake, read from the oldest timestamp, and pops that timestamp
one cycle later from a register. sar_csr registers the address decode of an APB transfer in its
setup phase and serves the access phase from it, with no wait state.
