===========================
Sarissa-UFD reference model
===========================

The reference model is a transaction-level C++ model of the decoder. It takes the beats that the
slave accepted and the weight tables written over APB, and it predicts every record the master
gives, bit for bit where the Sarissa-UFD specification fixes the content and within a stated set
of outcomes where it does not. It is written from the specification and the interface description
alone and shares no code with the design. Expected values in every testbench come from it.

The model is built from ``dv/model/sar_model.cc`` with the header ``dv/model/sar_model.h``. The
stimulus sampler lives in ``dv/sampler``.

Window decoder
==============

``decode_window`` decodes one window from its detection events, the carry it receives, the
final-window flag and the weight table. It follows the specification's Lattice, Growth, Peeling
and Commit sections step by step:

* The defects are the events with the carry xored into local round 0, in ascending vertex index.
* Growth runs the five-step rule with a remaining weight and the flags stored and grown per edge.
  Clusters are kept in a union-find, with unions in ascending edge address and the
  specification's root choice.
* Each cluster is searched from its lowest-index defect and peeled in reverse visit order. When
  the seed is left odd, the boundary link and the tree path from the link vertex to the seed are
  emitted.
* The flip mask, observable and carry are taken from the correction edges.

The result holds the defects, the grown edges, the correction edges (edges emitted an odd number
of times), the flip mask, the observable, the carry and the failure predictions below.

=================== ================================================================
result              meaning
=================== ================================================================
``defect_overflow`` more than 512 defects, where growth runs only for the store bound
``store_demand``    the largest edge-store count of any growth step, taken after step 2
``store_overflow``  ``store_demand`` above 1,024
``store_bound``     the largest store bound of any growth step, with the step where it
                    peaks (``bound_step``) and its parts there (``bound_edges``,
                    ``bound_vertices`` and ``bound_kept``)
``peel_overflow``   a cluster of more than 546 vertices
``peel_fault``      a seed left odd with no boundary link, never set after correct growth
=================== ================================================================

The edge-store count is the number of stored edges that are neither grown nor internal (both
endpoints in one cluster) plus the clustered vertices not yet expanded. Edges to the boundary
vertex are never internal, so they count for as long as they stay stored, whether or not their
cluster is active.

The store bound of a growth step is E + V + R, taken in every step whose step 2 runs. E is the
number of stored edges that are not grown after step 2, internal ones included. V is the number
of clustered vertices not expanded before step 2, which in the first step are the defects. R
counts the kept edges that the expansions of this step and of the steps before have found. An
edge is kept when it was stored before step 2 of the step, is not grown and was no candidate in
step 3 of the step before, so an internal edge is kept and an edge stored in the same step 2 is
not. A step's store bound is never below its edge-store count, so ``store_overflow`` implies a
store bound above 1,024.

``incidence_check`` xors a correction through the lattice incidence and compares the result with
the window's defects. It names the first vertex at which they differ, or an edge that does not
exist in the window. ``recompute`` gives the flip mask, observable and carry of any list of
correction edges, in which an edge may appear more than once.

Stream model
============

``StreamModel`` follows ingest beat by beat. It keeps the run state (resyncing, between runs or in
a run), the run position of the next round and the events of the half-windows that open windows
still need. A window is queued for checking when its last round arrives: local round 25 of a
window with an open top, or the round with the final-round flag. A sequence error queues the
closing record of the run, covering the rounds that no ready window commits.

Windows are decoded when their record is checked, not when they are queued, because the carry
into a window depends on whether the design failed the window before it. Records are checked in
order with ``check_record``, which returns an empty string when the record is accepted and a
description of the first difference otherwise.

Scoreboard rules
----------------

Every record must match the next expected one in first round, rounds, final, last and the
reserved bits, and ``m_axis_tlast`` must equal the last bit. A failed record carries no flips and
no observable, and its cause is 1 to 5. A closing record is failed with cause sequence.

================================= ===========================================================
model prediction                  records accepted
================================= ===========================================================
normal window                     the predicted flips and observable
defect store overflow             failed with cause defect store
edge-store count above 1,024      failed with cause edge store
peel stack overflow               failed with cause peel stack
store bound above 1,024           failed with cause edge store
any window                        failed with cause budget
================================= ===========================================================

A record is accepted when a row that fits its window allows it. Budget expiry depends on timing
only. A window whose store bound does not exceed 1,024 never fails with cause edge store, and
above that bound an edge-store failure depends on when the design frees entries. A defect-store
or peel-stack failure is accepted only where the model predicts it. A window that the design
failed hands on no carry, and the model continues from that outcome. Accepted failures are
counted per cause in ``summary``.

``check_record`` itself accepts an edge-store failure for any window. The top-level scoreboard
applies the store-bound row. It decodes the failed window with the weight table of its opening
and the carry that the window received, and it refuses the record with a message that names the
window, the cause and the store bound with its parts.

Weight tables
-------------

The testbench reports every WEIGHTS write with ``on_weights_written``, passing the shadow value
after the byte strobes, and every accepted beat with ``on_beat``, both in cycle order. A write and
a beat of the same cycle can be reported in either order. The model cannot see when a window
opens, so it cannot tell which pending table an opening copied. It keeps every table that can be
in force, each with the carry that its decodes produced, and narrows the set with these facts:

* A window opens after its first round has been accepted and, except for the first window of a
  run, after the window before it has ended, which is no earlier than that window's last round.
  Every table written before the beat ahead of the later of these rounds has been taken by the
  time the window opens.
* Two writes never share a cycle, so of the tables reported before a beat, all but the last were
  written in an earlier cycle.
* A new generation takes a table written after the one in force, never that table or an earlier
  one. An unchanged generation decodes with exactly the table in force.

A record is decoded with each table that remains and is accepted when one of them explains it, and
the tables that do not are dropped. Of several writes before an opening the last one is taken, and
the earlier ones remain candidates only while the opening can lie between them.

A generation that moves by more than one between two records is refused, as is a new generation
with no table written since the last one, and an unchanged generation for a window that cannot
have opened before a write that no opening has taken. A record that only a table outside the
candidates explains, such as a new generation decoded with the table in force before it, is
refused with a message that names the generation and that table. The model then continues with
every candidate table and the carry of the refused decode, so that later windows are judged from
the design's own carry.

Readings
--------

Where the specification leaves a choice open, the model takes the following readings.

* Windows are aligned by position within the run. After the round index wraps from 0xFFFFFFFF to
  0, half-windows still start every 13 rounds of the run, and the first-round field is the
  position modulo 2^32.
* A beat with round index 0 starts a run even when it also carries the final-round flag and
  ingest is resyncing.
* A breaking beat that is dropped starts a resync, and its own final-round flag does not end that
  resync.
* A beat other than index 0 between runs counts as dropped as well as a sequence error.

Not modelled
============

The model has no notion of time. It does not model tready, backpressure, latency, the budget,
the window opening time, the output queue, the counters other than sequence errors and dropped
beats, or the APB registers. It predicts failures only where the specification makes them exact
and accepts the timing-dependent ones as described above.

Sampler
=======

The sampler draws independent errors on the edges of a run's space-time graph, one probability
per edge class, from a xoshiro256** generator seeded through splitmix64, so that a seed gives the
same stimulus on every host. No timelike or diagonal edge leaves the last round of a run. It
returns the error edges (as run-level addresses 337r + k), the events and the beats with
M[r] = M[r-1] xor E[r]. Directed stimulus is built from events, from defect vertices or from error
edges. It can also draw the events of one window graph for decoding a window on its own.
