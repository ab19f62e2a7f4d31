=========================
Sarissa-RFS specification
=========================

Sarissa-RFS is the readout and feedback sequencer of one logical qubit, a distance-13 rotated
surface-code patch of 337 physical qubits. It plays a stored program that places pulse events on
16 output ports at exact clock cycles, turns integrated readout results (I and Q) into
measurement bits, packs the check results of each round into the round beats of two Sarissa-UFD
decoders, one for each check type, keeps the Pauli frame from the decoders' records, and branches
on measurements and on the frame. With the decoder ports idle (round masters always ready, no
records) every other function works.

The block has one clock, 575 MHz at the slow corner of ASAP7, and one synchronous active-low reset
rst_n. Registers, the program and the tables sit on an APB4 slave in the same domain. Ports,
formats, the instruction encoding and the registers are in the Sarissa-RFS interface description.
This document fixes the behaviour to the clock cycle, so that a transaction-level model predicts
every event, round beat, halt and counter of the design from the program and the arrival cycles
of IQ beats, records, APB accesses and trig_in.

Cycles are counted on the rising edges of clk. "Cycle c" is the clock period that ends with edge
c. An input sampled at that edge belongs to cycle c, and a register written at that edge shows its
new value from cycle c + 1 on.

Constants
=========

=========================== ======== ===========================================================
name                        value    meaning
=========================== ======== ===========================================================
Qubits                      337      data qubits 0 to 168, X-type checks 169 to 252, Z-type
                                     checks 253 to 336
Ports                       16       event output ports
PortDepth                   8        events held by one port
ProgramDepth                4,096    instructions of 64 bits
Registers                   8        counter registers of 16 bits
Lead                        4        enqueue lead in cycles
Horizon                     16,384   cycles an event or deadline may lie ahead of the timer
ResultLatency (L)           6        cycles from an IQ beat to its visible result
FrameLatency                2        cycles from a record to the frame-current flag it sets
PendingDepth                4        ROUNDs pending for each check type
RoundQueueDepth             16       closed rounds held for each decoder
Groups                      4        parity groups of 337 bits
=========================== ======== ===========================================================

Patch
=====

Data qubit (r, c), with row r and column c from 0 to 12, is qubit 13r + c. Plaquette (i, j), with
i and j from 0 to 13, covers the data qubits (i-1, j-1), (i-1, j), (i, j-1) and (i, j) that exist.

X-type checks
-------------

The X-type checks sit exactly where the decoder places its checks, and the X-type decoder reads
them without any change. Check index c = 6i + s (row i from 0 to 13, slot s from 0 to 5) sits on
plaquette (i, j) with j = 2s + 1 + (i mod 2). Rows 1 to 12 hold checks of weight four and rows 0
and 13 checks of weight two. X-type check c is qubit 169 + c and bit c of an X-type round.

Z-type checks and the turn
--------------------------

The Z-type decoder is the same design with the same lattice, so its lattice is turned by 90
degrees onto the patch. The turn maps decoder data qubit (r, c) to patch qubit (c, 12 - r), that is
patch qubit 13c + 12 - r, and decoder plaquette (i, j) to patch plaquette (j, 13 - i). Its inverse
maps patch qubit (r, c) to decoder qubit (12 - c, r). Z-type check index c = 6i + s is the
decoder's check (i, s), placed on patch plaquette (j, 13 - i) with j = 2s + 1 + (i mod 2). The
Z-type checks therefore sit on the plaquettes with i + j even, with their weight-two checks on
columns 0 and 13 of plaquettes. Z-type check c is qubit 253 + c and bit c of a Z-type round.

Every X-type check shares either no data qubit or exactly two with every Z-type check, so every
X-type check commutes with every Z-type check. The package self-check of the lattice bench
(``make unit-rfs_lattice``) counts the shared qubits of all 7,056 pairs.

The turn is applied wherever a Z-type decoder qubit meets a patch qubit: when a Z-type round is
formed from data results, when a Z-type record is applied to the X frame, and in the frame
read-back, which is in patch numbering.

Logical operators
-----------------

The logical X operator is X on the 13 data qubits of column 0 (qubits 13r). It commutes with every
Z-type check and is the X-type decoder's observable. The logical Z operator is Z on the 13 data
qubits of row 0 (qubits 0 to 12). It commutes with every X-type check and is the Z-type decoder's
observable (decoder column 0 turned). A measurement in the Z basis gives the logical outcome as the
parity of row 0 of the data results xored with the parity of the X frame over row 0, and in the X
basis as the parity of column 0 of the data results xored with the parity of the Z frame over
column 0. Both are group conditions with a frame (see Conditions).

Core
====

States
------

The core is STOPPED, RUNNING or DRAINING. Reset leaves it STOPPED. A start takes it from STOPPED to
RUNNING. HALT takes it to DRAINING, and it becomes STOPPED once nothing of the run is left in the
event queues and the ROUND pending lists. An error halt and a stop over APB take it straight to
STOPPED.

Start
-----

A start request in cycle s is either a write to CTRL with START set, or trig_in high in cycle s - 1
while CTRL.ARM is set in cycle s. It starts the core only when the core is STOPPED in cycle s. The
core is RUNNING from cycle s + 1, in which the timer is 0. The timer counts one per cycle while the
core is RUNNING or DRAINING and holds its value while the core is STOPPED.

A start sets, at the end of cycle s:

* the program counter to ENTRY, the time cursor to 0, the asap flag clear;
* the halt cause to none and HALT_TIME unchanged;
* every fresh flag of the result store clear, except that of a result visible in cycle s + 1;
* a new run of rounds for both types: the open rounds, their received masks, the data mask, the
  previous rounds, the round indexes and the uncounted flags of both types are cleared, and a
  result visible in cycle s + 1 lands in the new open round.

The counter registers, the frames, the round counts of the frame and the queue of closed rounds
keep their values. The first instruction can issue in cycle s + 2, at timer 1, except after a
start by trig_in in the cycle of a program-window write or of the first access cycle of a
program-window read, which holds the program memory for that cycle, so the first instruction can
issue in cycle s + 3.

Issue
-----

Instructions issue in program order, at most one per cycle. The earliest issue cycle E of an
instruction is the cycle after the previous instruction issued, or the third cycle after it when the
previous instruction was a taken BRANCH or a taken LOOP (two bubbles). The first instruction of a
run has E = s + 2, or s + 3 in the case above. An instruction issues in the first cycle c >= E in
which none of its stall or wait rules holds, and it takes effect at the end of cycle c. A halting
instruction halts in that cycle instead. The table gives the rules that can hold an instruction
back.

================ =========================================================================
instruction      it stalls or waits in cycle c while
================ =========================================================================
EVENT            its port holds PortDepth events in cycle c, or its time lies more than
                 Horizon cycles after timer(c)
ROUND            a selected type has PendingDepth ROUNDs pending in cycle c, or its deadline
                 lies more than Horizon cycles after timer(c)
BRANCH           its condition waits for data (see Conditions)
SYNC             trig_in was low in cycle c - 1 (source trig_in), or the frame is not current
                 in cycle c (source frame)
other            never
================ =========================================================================

A port holds an event from the cycle after the EVENT issues to the cycle before the event is on the
port. A ROUND is pending for its types from the cycle after it issues to the cycle in which it
closes, both included.

Time cursor and delay
---------------------

Every instruction has a delay field. When it issues, its time is cursor + delay, computed in 48
bits, and it acts at that time. The cursor then takes that time. Only WAIT has a 32-bit delay. The
cursor therefore never decreases, and the times of the events of one port never decrease.

The asap flag is set by a BRANCH or SYNC with asap set when it issues, and cleared by the next
EVENT or ROUND. While it is set, an EVENT or ROUND that issues in cycle c takes the time
max(cursor + delay, timer(c) + Lead), and the cursor takes that time. An asap BRANCH followed by a
taken jump therefore never makes the event late, whichever path it takes.

EVENT
-----

An EVENT that issues in cycle c with time T is late when T < timer(c) + Lead, or when an earlier
EVENT of the same run and port had the time T. A late EVENT halts the core with cause late. An EVENT
that is on time drives ev_valid, ev_mask and ev_code of its port in the one cycle whose timer value
is T, and ev_mask and ev_code are zero whenever ev_valid is low. The time compares are exact,
because the horizon rule keeps every held event within Horizon cycles of the timer.

ROUND
-----

A ROUND selects one or both check types and carries the final and from-data flags. Its deadline is
its time T. It is late, and halts the core with cause late, when T < timer(c) + Lead. Otherwise it
is appended to the pending list of each selected type. Round assembly is described in Rounds.

BRANCH and LOOP
---------------

A BRANCH is taken when its condition value xor its invert flag is 1. A taken BRANCH continues at its
target, a branch not taken at the next address. LOOP subtracts 1 from its counter register modulo
2^16 and is taken, to its target, when the new value is not 0. SET loads a counter register. A SET
and a following LOOP or register condition see each other's effect, because each takes effect at
the end of its issue cycle.

SYNC, FRAME CLEAR, WAIT and HALT
--------------------------------

SYNC waits for trig_in high in the cycle before (source trig_in) or for the frame (source frame,
which is a frame condition). FRAME CLEAR clears the frame at the end of its issue cycle (see
Frame). WAIT only moves the cursor. HALT halts the core with cause halt.

Conditions
----------

=========== ================================== =============================================
kind        waits in cycle c until             value
=========== ================================== =============================================
QUBIT q     fresh(q) in cycle c                bit(q)
GROUP g     fresh in cycle c for every qubit   parity of bit over group g, xor the parity of
            of group g; with a frame, also     the selected frame over bits 0 to 168 of
            the frame current and valid        group g
REGISTER r  never                              register r equal to 0
TRIGGER     never                              trig_in in cycle c - 1
ALWAYS      never                              1
=========== ================================== =============================================

The bit and fresh flag of each qubit are described in Results. A QUBIT or GROUP condition that
issues consumes what it read: it clears the fresh flag of its qubit, or of every qubit of the group,
at the end of its issue cycle, unless a new result for that qubit arrives at the same edge (see
Results).

A frame condition (a GROUP with a frame, or SYNC on the frame) halts the core with cause frame in a
cycle of its wait in which frame-invalid is set. An empty group without a frame is ready at once
with value 0.

Wait timeout
------------

A BRANCH with a QUBIT or GROUP condition and a SYNC wait. The cycles of a wait are E, E + 1 and so
on. With TIMEOUT = N not zero, a wait that has not ended by cycle E + N - 1 halts the core with
cause timeout in cycle E + N, so a wait ends within N cycles. TIMEOUT is read in every cycle of the
wait. In a cycle of a wait, a timeout comes before a frame halt, and a frame halt before the end of
the wait.

Halts
-----

=========== ======= =============================================================================
cause       code    halting cycle h
=========== ======= =============================================================================
halt        1       the issue cycle of HALT
late        2       the cycle in which a late EVENT or ROUND would have issued
timeout     3       cycle E + TIMEOUT of a wait
frame       4       the cycle of a frame wait in which frame-invalid is set
illegal     5       cycle E of an illegal instruction
address     6       cycle E of the instruction after address 4,095 in straight-line code
stop        7       the cycle after the APB write of CTRL with STOP set, when the core is
                    then RUNNING or DRAINING
=========== ======= =============================================================================

At a halt in cycle h the status takes the cause, the program counter and HALT_TIME = timer(h). The
program counter is that of the halting instruction, 4,096 for cause address, and for cause stop
the address of the next instruction to issue (the HALT for a stop while draining). Illegal
instructions are listed with the encoding in the interface description.

After HALT the core is DRAINING from cycle h + 1 and STOPPED from the first cycle d > h such that in
cycle d - 1 no port holds an event and no ROUND is pending. The last event of the run is on its port
in cycle d - 1 or earlier, and d = h + 1 when nothing is left in cycle h. Every other halt leaves
the core STOPPED from h + 1 and flushes: an event whose time is at most timer(h) leaves its port
normally, every later event is discarded, and every pending ROUND is discarded at the end of cycle h
(a ROUND that closes in cycle h still closes). IRQ_STATUS.DONE is set by an event in cycle d, and
IRQ_STATUS.ERROR by an event in cycle h of causes 2 to 6. A stop sets neither.

Results
=======

Discrimination
--------------

s_iq_tready equals rst_n. A beat taken in cycle t is dropped, and counted in CNT_IQ_DROP, when
CTRL.READOUT_EN is clear in cycle t or its qubit number is 337 or more. Every other beat is counted
in CNT_IQ. For qubit q with table entries wI, wQ (signed 16 bits) and th (signed 32 bits) it
gives bit 1 exactly when wI x I + wQ x Q >= th, computed without overflow.

The result is visible in cycle t + L (L = 6) to the conditions and to round assembly: from that
cycle on, bit(q) holds it and fresh(q) is set. The table can be written only while readout is
disabled, so no beat reads an entry that is being written.

Result store
------------

Each qubit has a bit and a fresh flag. A result visible in cycle v writes the bit and sets the flag
at the end of cycle v - 1. A consume in cycle c clears the flag at the end of cycle c. When a result
becomes visible in cycle c + 1 (arrives at the edge that ends cycle c) for a qubit consumed in
cycle c, the qubit is fresh with the new bit from cycle c + 1, and the consume read the old bit.

Groups
------

Each of the four groups is a 337-bit mask, written over APB while the core is STOPPED. Bits 0 to
168 select data qubits and also the frame bits of a group condition with a frame.

Rounds
======

Each check type has an open round made of an 84-bit received mask and 84 bits. The data qubits
share one data mask of 169 bits with their bits. A result visible in cycle v for X-type check c,
Z-type check c or data qubit d sets that bit of the received mask (or the data mask) and writes the
bit from cycle v on. When the bit was already set, the result overwrites it and is counted in
CNT_DUPLICATE. A mask cleared at the end of cycle v - 1 counts as empty for this rule.

Closing
-------

The oldest pending ROUND of a type closes in cycle x when x is at least one cycle after its issue
and it is the oldest pending ROUND of the type in cycle x, and either:

* completion: the received mask of the type holds all 84 checks in cycle x (all 169 data qubits
  of the data mask for a ROUND with from-data), or
* deadline: timer(x) is at least its deadline.

When both hold, the close is a completion. A close in cycle x frees the pending entry, and the next
ROUND of the type can close from cycle x + 1.

A check round takes bit c of the received bits where the check was received, and bit c of the
previous round of the run otherwise (0 in the first round of a run). The checks not received are
counted in CNT_MISSING, which is only possible at a deadline. The received mask and bits are cleared
at the end of cycle x.

A round from data takes, for each check, the parity of the bits of its data qubits in the data mask,
a data qubit not received counting as 0. The X-type round uses the checks' own data qubits and the
Z-type round the turned ones. The data qubits not received are counted in CNT_MISSING. The data
mask is cleared at the end of cycle x, and both types use the same data when both close from data
in one cycle. A round from data leaves the type's received mask as it is.

The closed round becomes the previous round of the run. A round with the final flag ends the run:
the next round of the type has index 0 and a previous round of zeros.

Round index and queue
---------------------

Each type counts its rounds from 0 in a run. Every closed round takes the next index, including a
dropped one. A closed round enters the type's queue of RoundQueueDepth rounds unless the queue
holds RoundQueueDepth rounds in cycle x. Then it is dropped, counted in CNT_OVERRUN, sets
frame-invalid and the type's uncounted flag (see Frame). A queue holds a round from cycle x + 1 to
the cycle in which the decoder takes it. m_syn_x and m_syn_z present the oldest held round from
the cycle after it closed or after the round before it was taken, and hold it stable until taken.
CNT_ROUNDS_X and CNT_ROUNDS_Z count the beats taken.

A round that closes in cycle x is therefore valid on its master from cycle x + 1 when its queue is
empty. The last result of a complete round, taken as an IQ beat in cycle t, makes the round valid
in cycle t + L + 1.

Frame
=====

s_rec_x_tready and s_rec_z_tready equal rst_n. A record taken in cycle r is applied at the end of
cycle r:

* the flip mask of an X-type record is xored into the Z frame, bit 13r + c into patch qubit
  13r + c;
* the flip mask of a Z-type record is xored into the X frame through the turn, bit 13r + c into
  patch qubit 13c + 12 - r;
* its rounds field is added to the type's rounds covered;
* a failed record (which includes a decoder's closing record) sets frame-invalid.

A round counts as sent when it closes into its queue while its type's uncounted flag is clear. A
dropped round sets the uncounted flag at the end of its close cycle. The flag is cleared at the end
of the cycle in which a final round of the type closes, and by a start, so a dropped final round
leaves it clear. The rounds of a run from a dropped one to its end never count, because the decoder
drops them while it resyncs.

The frame is current in cycle c when, in cycle c - 1, rounds covered equal rounds sent for both
types. It is not current in the first cycle after reset. Frame contents, rounds covered and
frame-invalid are seen from the cycle after the record; frame-current, from the record in cycle r,
in cycle r + FrameLatency.

FRAME CLEAR (issued in cycle e) and CTRL.FRAME_CLEAR (written in cycle e) zero both frames, clear
frame-invalid and set the rounds covered of each type equal to its rounds sent at the end of cycle
e. Rounds sent then includes a round that counts in cycle e. A record or an overrun of cycle e is
applied after the clear. A record taken after a clear for rounds sent before it makes covered
exceed sent, and the frame is then not current until the next clear.

Counters and interrupt
======================

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. An event in cycle c adds to its counter
at the end of cycle c + 1, so a read in cycle c + 2 sees it. The increments are registered once on
their way to the counters, because several of them are decided late in their cycle. The table
gives the cycle of each event, for an IQ beat taken in cycle t, a round closed in cycle x and a
record taken in cycle r. The IRQ_STATUS bits are set by the events of the same rows.

=================== ===================================================== ===================
counter             adds                                                  in cycle
=================== ===================================================== ===================
CNT_EVENTS          the number of ports with ev_valid high                that cycle
CNT_LATE            1 for a late EVENT or ROUND                           h
CNT_IQ              1 for a beat that is discriminated                    t + 1
CNT_IQ_DROP         1 for a dropped beat (IRQ_STATUS.DROP)                t + 1
CNT_DUPLICATE       1 for a result that overwrites (IRQ_STATUS.DUPLICATE) t + L - 1
CNT_MISSING         checks or data qubits missing, summed over both       x
                    types (IRQ_STATUS.MISSING when not 0)
CNT_ROUNDS_X, _Z    1 for a round beat taken                              that cycle
CNT_OVERRUN         1 for each type whose round is dropped                x
                    (IRQ_STATUS.OVERRUN, IRQ_STATUS.INVALID)
CNT_RECORDS_X, _Z   1 for a record taken                                  r
CNT_FAILED          1 for each failed record (IRQ_STATUS.FAILED,          r
                    IRQ_STATUS.INVALID)
=================== ===================================================== ===================

An IRQ_STATUS bit set by an event in cycle c reads 1 from cycle c + 1. irq is high in cycle c + 1
when IRQ_STATUS and IRQ_ENABLE share a set bit in cycle c.

Reset
=====

While rst_n is low every unit is held in reset: s_iq_tready, s_rec_x_tready, s_rec_z_tready,
m_syn_x_tvalid, m_syn_z_tvalid, every ev_valid, pready and irq are low, the core is STOPPED, every
queue and pending list is empty, the result store, masks, frames, counts, counters and registers
take their reset values. The program memory and the discriminator table keep their contents and
are not initialized. In the first cycle with rst_n high every port accepts transfers.
