=========================
Sarissa-BPD specification
=========================

Sarissa-BPD decodes one check type of the [[144,12,12]] bivariate bicycle code with normalized
min-sum belief propagation on sliding windows of 24 rounds that commit 12. It takes one round of
72 check measurements per AXI4-Stream beat and sends one 256-bit record per window with the
144-bit data-qubit flip mask of the committed rounds and 12 observable parities. The block has one
clock (575 MHz, 575 cycles per round) and one synchronous active-low reset. Its registers sit on
an APB4 slave in the same clock domain.

This document fixes every rule that decides the content and the cycle of a record. Ports, record
bits and registers are in the Sarissa-BPD interface document.

Code
====

Torus
-----

Data qubits and checks sit on a torus of 12 x 6 positions. Position (i, j), with i from 0 to 11 and
j from 0 to 5, has index p = 6i + j. Each position holds a left qubit L(i, j) (data qubit 6i + j),
a right qubit R(i, j) (data qubit 72 + 6i + j), one X-type check and one Z-type check, each with
check index p. The shifts are x: (i, j) -> (i + 1 mod 12, j) and y: (i, j) -> (i, j + 1 mod 6).

Check matrices
--------------

A = x^3 + y + y^2 and B = y^3 + x + x^2, where the monomial x^a y^b maps check (i, j) to the qubit
at (i + a, j + b). H_X = [A | B] and H_Z = [B^T | A^T]. A check has six edges, numbered as in the
table. The offset is added to the check's position to give the qubit's position, modulo 12 and 6.

==== ======== ======================= =======================
edge qubit    X-type check offset     Z-type check offset
==== ======== ======================= =======================
0    left     (3, 0)                  (0, -3)
1    left     (0, 1)                  (-1, 0)
2    left     (0, 2)                  (-2, 0)
3    right    (0, 3)                  (-3, 0)
4    right    (1, 0)                  (0, -1)
5    right    (2, 0)                  (0, -2)
==== ======== ======================= =======================

Every check has weight 6, every data qubit lies on 3 checks of each type (one through each edge of
its side), each matrix has rank 66 over GF(2), and H_X H_Z^T = 0 because A and B commute, so the
code has k = 144 - 132 = 12 logical qubits. The check type is the parameter CheckType of sar_bpd.
The rest of this document describes one check type and writes H for its matrix.

Windows and the decoding graph
==============================

Detection events
----------------

A run is a sequence of rounds with round indices 0, 1, 2 and so on. The measurement bits m[r] of
round r give the detection events d[r] = m[r] xor m[r - 1], with m[-1] = 0.

Windows
-------

Window k of a run covers rounds 12k to 12k + 23, its window rounds 0 to 23. Window rounds 0 to 11
are committed. The final-round flag on round f makes window n the final window of the run, where
n is the largest window number with 12n <= f and, for n >= 1, 12n + 12 <= f. So f from 0 to 23
makes window 0 final, and f from 12n + 12 to 12n + 23 makes window n final. A final window holds
R = f - 12n + 1 rounds (1 to 24 for window 0, 13 to 24 otherwise), and all of its rounds are
committed (C = R). Every other window holds R = 24 rounds and commits C = 12.

Graph
-----

A window of R rounds has a detector D(c, t) for every check c and window round t from 0 to R - 1.
Its detection bit is d[12k + t], with carry[c] xored into window round 0. Its variables are:

* data errors E(q, t) for every data qubit q and window round t, each on the three detectors
  D(c, t) with H[c][q] = 1;
* measurement errors M(c, t) for every check c and window round t, on D(c, t) and D(c, t + 1). In
  a window that is not final, M(c, R - 1) lies on D(c, R - 1) alone. A final window has no
  M(c, R - 1), because the last round of a run is formed from data-qubit readout.

In D(c, t) the edges 0 to 5 are those of the check, edge 6 is M(c, t - 1) (absent for t = 0) and
edge 7 is M(c, t) (absent in the last round of a final window). A full window that is not final
has 1,728 detectors, 5,184 variables and 13,752 edges.

Carry
-----

Window 0 of a run starts with a zero carry. When a window that is not final converges, its carry
is the decision of M(c, 11) for every check c, and it is xored into window round 0 of the next
window. A failed window, a final window and a closing record hand on a zero carry.

Belief propagation
==================

Every value below is a two's complement integer. sat6 clamps to -31 to +31 and sat10 to -511 to
+511. The sign bit of a message is 1 when the message is negative, so a message of zero has sign 0.

Iterations
----------

The decoder runs iterations n = 0, 1, 2 and so on, each in a flooding schedule: every message of
iteration n is computed from the variable-to-check messages of iteration n - 1 only, so the order
of work inside an iteration does not change any value.

Check to variable
-----------------

In iteration 0 of a window every check-to-variable message is zero. In iteration n >= 1 the
message from detector D to the variable on its edge e is formed from the variable-to-check messages
u of iteration n - 1 on the edges of D that exist:

* magnitude: m = the smallest |u| over the other edges of D, then (alpha x m + 4) >> 3, limited to
  31. alpha is the normalization factor in eighths (4 bits, default 6);
* sign: the detection bit of D xor the sign bits of u on the other edges of D.

The magnitude does not depend on which edge holds the smallest |u| when two edges share it.

Variable
--------

The prior P of a variable is the data prior for E and the measurement prior for M (6-bit signed
registers, default 12 each). Its effective prior in iteration n is

* P when n = 0;
* sat10(P + ((g x (Q - P) + 4) >>> 3)) when n >= 1, with Q the variable's marginal of iteration
  n - 1 and g its memory strength (5-bit signed, in eighths). >>> is an arithmetic right shift.

The marginal of iteration n is sat10(effective prior + sum of its check-to-variable messages). The
message to the detector on each of its edges is sat6(marginal - message received on that edge).
The hard decision is 1 when the marginal is negative.

Memory strengths
----------------

In leg 0 every variable uses the strength STRENGTH0 (default 0). In leg l >= 1 variable v takes
entry h of the 16-entry strength table, with

  h = (5p + 3s + 7t + 11l) mod 16

where p is its position (the qubit's position for E, the check's for M), s its class (0 for a left
qubit, 1 for a right qubit, 2 for a measurement), and t its window round.

Legs
----

Leg 0 runs iterations 0 to T0 - 1 and leg l >= 1 runs the T iterations that follow, up to leg
LEGS - 1 (registers, defaults T0 = 16, T = 8, LEGS = 8, so 72 iterations). Messages and marginals
carry from one leg into the next, only the strengths change. Iteration n is reported as its leg and
its iteration within the leg, counted from 0.

Convergence
-----------

Iteration n converges when its hard decisions reproduce every detection bit of the window: for
every detector, the xor of the decisions of its variables equals its detection bit. The first
iteration that converges ends the window with its decisions. A window whose last iteration does
not converge has failed (cause legs). An empty window converges in iteration 0 whenever both priors
are zero or more.

Commit
======

Record of a window
------------------

Bit q of the flip mask is the xor of the decisions of E(q, t) for t from 0 to C - 1. Observable j
is the parity of the flip mask and observable mask j (12 masks of 144 bits). The record carries the
window's first round 12k, its rounds C, final, failed, cause, the converged leg and iteration, and
last, which is set on the record of a final window. A failed window sends a zero flip mask and zero
observables, leg and iteration, and hands on no carry. The run goes on with the next window.

Sequence errors
---------------

Ingest expects round index 0 at the start of a run and the previous index plus one after it,
modulo 2^32, so index 0 directly after index 0xFFFFFFFF continues the run. Any other index in an open run is a sequence error. It is counted, and the run is
closed. Let L be the last round accepted in the run. The windows of the run whose last round has
been accepted finish normally. The rounds that none of them commits, from 12N + 12 to L where N is
the last such window (from 0 to L when there is none), are reported in one closing record: failed
set, cause sequence, final clear, last set, zero flip mask, observables, leg and iteration.

A beat with round index 0 always starts a new run, and when it breaks an open run that run is
closed first. Any other breaking beat is dropped, and ingest resyncs. A resyncing ingest accepts
and drops beats until a beat with the final-round flag has passed (it is dropped too), or until a
beat with round index 0, which starts a run even when it carries the final-round flag. The
final-round flag of the breaking beat does not end the resync it starts, between runs as well. Between runs (after the
round with the final-round flag), a beat with index 0 starts a run and any other beat is a sequence
error that is dropped and starts a resync. No closing record is sent then, because no run is open.

Reset
-----

Reset empties the ring, the window queue and the record register, sets every register to its reset
value and leaves ingest resyncing. While rst_n is low, s_axis_tready, m_axis_tvalid, pready and irq
are low. In the first cycle after rst_n rises, s_axis_tready and pready are high and a transfer can
complete.

Timing
======

Cycle numbers name the cycle in which a signal is seen high. A beat is taken in cycle a when
s_axis_tvalid and s_axis_tready are both high in cycle a, and likewise for a record in cycle h.

Ring and window queue
---------------------

Ingest keeps the rounds it stores in a ring of 36 rounds. Beats that are dropped are not stored. The
beat that completes a window (round 12k + 23, or the round with the final-round flag) declares it
in cycle a + 1, and a sequence error that closes a run declares its closing record in cycle a + 1.
A declared window waits in a queue until it starts. s_axis_tready is low in cycle c exactly
when rst_n is low, the ring holds 36 rounds, or the queue holds 4 or more declared windows that
have not started. The queue holds 5, because a beat with index 0 and the final-round flag that
breaks a run declares a closing record and a final window of one round in the same cycle, the
closing record first. A window of C committed rounds frees C rounds in cycle e + 2, a final window frees its R
rounds, and a closing record frees the rounds it reports. A window starting in cycle s leaves the
queue in cycle s + 1.

Start
-----

A declared window, or a closing record, starts in the first cycle s in which all of these hold:

* it is the oldest declared window that has not started, and s >= a + 1;
* CTRL.ENABLE is set;
* s >= e' + 8, where e' is the end cycle of the previous window of any run;
* s >= h' + 1, where h' is the cycle in which the previous record was taken.

A closing record is a window in each of these rules: it takes a place in the queue, it is the
previous window of the next one, and it frees its rounds in cycle e + 2. At start the window takes
every decoding parameter from its shadow register (priors, alpha,
STRENGTH0, the strength table, T0, T, LEGS, BUDGET and the observable masks). A write completed in
cycle s is not taken, it waits for the next start.

Passes
------

Iteration n of a window of R rounds runs as pass n. Its pass period is P = 3 max(R, 6) cycles, so a
full window issues a pass every 72 cycles. The decision on iteration n falls in cycle

  d(n) = s + nP + 3R + 8.

End
---

A window ends in the cycle e of the first of these events:

* d(n) for the first converging iteration n (converged);
* d(N) for its last iteration N = T0 + (LEGS - 1)T - 1 when it does not converge (failed, legs);
* s + BUDGET (failed, budget).

A decision in the cycle s + BUDGET is taken, so the budget fails a window only when that window has
no decision by then. A closing record ends in its start cycle (e = s). The record is valid from
cycle e + 2 and stays valid and stable until it is taken.

Latency
-------

The latency of a window is h - a, where a is the cycle in which the beat that completed the window
was taken and h the cycle in which its record was taken. A closing record has no latency.

Where requests meet
===================

======================================================== ===========================================
case                                                     outcome
======================================================== ===========================================
register write in the start cycle s                      the window takes the old value; the new value
                                                         waits for the next start
two writes to one register before a start                the last one is taken
convergence in the cycle the budget is reached           converged
last iteration without convergence in the budget cycle   failed with cause legs
beat that completes a window while the queue holds 3     taken; s_axis_tready is then low until a
                                                         window starts
window end and the record register still full            cannot happen, a window starts only once the
                                                         previous record has been taken
beat in the first cycle after reset                      taken; it starts a run when its index is 0
                                                         and is dropped as a resync beat otherwise
APB access in the first cycle after reset                completes normally
counter increment in the cycle CLEAR is written          the counter reads zero, the increment is lost
read of a counter in the cycle it increments             returns the value before the increment
======================================================== ===========================================
