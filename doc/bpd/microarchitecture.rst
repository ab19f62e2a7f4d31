=================================
Sarissa-BPD microarchitecture
=================================

The datapath has 72 lanes, one per torus position. A pass visits the window round by round, and
each round takes three slots: the left data variables E(L, t), the right data variables E(R, t) and
the measurement variables M(., t). In a slot every lane handles one variable. The six data-edge
classes are fixed permutations of the 72 positions, given by the package functions
qubit_of_check and check_of_qubit, so they cost wiring only.

Units
=====

============== ==========================================================================
unit           job
============== ==========================================================================
sar_bpd_ingest AXI4-Stream slave, run and sequence checks, detection events, ring of 36
               rounds, window queue of 5, detection rows of the started window with the carry
sar_bpd_seq    window start, pass and slot issue, iteration and leg counters, decisions,
               budget, drain
sar_bpd_check  check store, check-to-variable messages, min-sum accumulation, detector parity
sar_bpd_var    72 variable lanes, effective prior with memory, marginal store, hard decisions
               of both iteration parities
sar_bpd_commit record, observables, carry and freed rounds, AXI4-Stream master
sar_bpd_csr    APB4 registers, shadow and active parameters, counters, histograms, interrupt
============== ==========================================================================

Pipeline
========

Slots
-----

The sequencer issues slot (t, s) of pass n of a window started in cycle w in cycle
w + 1 + nP + 3t + s, with P = 3 max(R, 6) and s the class (0 left, 1 right, 2 measurement). Cycles
of a pass beyond its 3R slots carry no valid slot. Because every gap is a whole number of rounds,
the class of a valid slot always equals its cycle's phase modulo 3 counted from the start. The
sequencer issues pass n + 1 while the result of pass n is pending, and it issues nothing from the
end cycle of the window on. Slots already issued run to completion and are ignored.

The slot carries its window round, class, iteration parity and leg, and flags for iteration 0 of
the window (check messages are zero), the first and last slot of a pass, the top round R - 1, a
final window, a committed round (t < C) and the carry round (t = 11 in a window that is not final).

Stage timing
------------

============================= ===================================================================
cycle after issue             event
============================= ===================================================================
2 (LatC2v)                    check-to-variable messages of the slot on the c2v interface
5 (LatV2c)                    variable-to-check messages and decisions on the v2c interface
6 (LatRowDone)                after slot (t, 2): the new state of row t is complete
7 (LatPassResult)             after the last slot of a pass: pass result on the pass interface
8 (LatDecision)               after the last slot of a pass: the sequencer's decision (end cycle)
============================= ===================================================================

The record is valid two cycles after the end cycle, and the commit unit frees the ring and hands
the carry to ingest one cycle after the end cycle, so that ingest shows them from the second. The
next window can start 8 cycles after the end cycle, when no slot of the ended window is left in
the pipeline.

Detection rows
--------------

The check unit requests the detection bits of a window round two cycles before the row opens, in
the third cycle after the issue of the slot that opens it. In the request cycle ingest picks the
ring entry, as the base of the started window turned by the round, into a one-hot register. In the
next cycle it reads the ring through that pick and registers the row with the carry applied to
round 0. The pick and the 36-entry row read therefore sit in cycles of their own, and neither sees
the start of the sequencer. The first request of a window comes four cycles after its start, and
the last request of a window comes two cycles after its end at the latest, six or more cycles
before the next start. A request in a start cycle would read the base of the window before, and
the checkers assert that none is made.

Check store
-----------

Each detector keeps a compressed state: the smallest and second-smallest magnitudes of its
incoming messages, the edge of the smallest, the xor of its detection bit and every incoming sign,
and the eight incoming signs. The magnitudes are stored already normalized with the active alpha.
The store holds one row of 72 states per window round in three single-port RAMs behind the RAM
wrapper, one for each group of 24 positions. Each has its own copy of the address and control
registers, which are set one cycle ahead from the known slot order, so that no register drives the
macros of the whole row. In the left slot of round t the unit reads row t, in the
right slot row t + 1, and in the measurement slot it writes row t - 2, whose new state was
completed in the cycle before. Row t of the next pass is read after its write because the pass
period is at least 18 cycles.

Accumulation
------------

Detector D(., t) takes its messages from M(., t - 1), E(L, t), E(R, t) and M(., t), in four
consecutive slots. Two accumulator rows, for rounds t and t + 1, sit in flops and take one update
in every cycle. A row opens with its detection bit and magnitudes of 31 at its first contribution
and is written to the store after its last. Its detector parity, initialized with the detection
bit, takes the decisions in the same slots, and the pass result is the or of the parities of all
rows of the pass.

Variable store
--------------

The variable store keeps the marginal of every variable for the memory term. It has three banks,
one per class, of 24 rows of 72 marginals. Each bank is two single-port RAMs behind the RAM
wrapper, for 36 lanes each, with their own address registers set one cycle ahead. Iteration 0 does
not read the store. A slot
reads its row from the bank of its class in its issue cycle, and the lanes write the new marginal
back into the same bank four cycles later. The read of that cycle belongs to the class s + 1 modulo
3, so a read and a write never meet in one bank.

Decisions
---------

The lanes xor the decisions of E(., t) for t < C into a flip mask and keep the decisions of
M(., 11) as the carry, one copy for each iteration parity. A pass clears its copy with its first
slot. When iteration n converges, pass n + 1 is running into the other copy, so the commit unit
reads the copy of parity n.
