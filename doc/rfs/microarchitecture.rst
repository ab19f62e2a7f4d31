==================================
Sarissa-RFS microarchitecture
==================================

The sequencer has seven units joined by SystemVerilog interfaces. The top, sar_rfs, holds no
logic of its own apart from the three tready outputs, which equal rst_n, and the gates that hold
the registered outputs low while rst_n is low.

.. code-block:: text

   s_iq --> sar_rfs_disc --result--> sar_rfs_result <--cond-- sar_rfs_core --events--> sar_rfs_event --> ev_*
                  |                       ^                   |   ^    |
                  +--result--> sar_rfs_round <----pending------+   |    +--program window--+
                                  |     |                         |                       |
                    m_syn_x <-----+     +--sent--> sar_rfs_frame --frame--+   APB <--> sar_rfs_csr
                    m_syn_z <-----+                 ^                        (counters, windows)
                                       s_rec_x, s_rec_z

=============== ======================================== =========================================
interface       from, to                                 carries
=============== ======================================== =========================================
sar_rfs_res_if  disc to result and round                 one result a cycle, visible a cycle later
sar_rfs_evq_if  core to event                            the EVENT of the issue cycle, flush,
                                                         timer, full and empty
sar_rfs_pend_if core to round                            the ROUND of the issue cycle, start,
                                                         flush, timer, room and idle
sar_rfs_cond_if core to result                           the condition waiting at issue, its
                                                         readiness and value, consume, start
sar_rfs_frm_if  frame to core, result and CSR            frames, current, invalid, counts, clears
sar_rfs_sent_if round to frame                           rounds counted as sent, overruns
sar_rfs_ctl_if  CSR to core                              start, stop, arm, entry, timeout, status
sar_rfs_win_if  CSR to core                              the program window
sar_rfs_tab_if  CSR to disc                              the table window and the readout enable
sar_rfs_grp_if  CSR to result                            the group window
sar_rfs_cnt_if  every unit to the CSR                    counter increments and status events
=============== ======================================== =========================================

Discriminator
=============

The discriminator is a five-stage pipeline that takes one beat every cycle. The weights (wQ above
wI) and the thresholds sit in two 337 x 32 single-port RAMs behind the RAM wrapper. Both are
addressed straight from the beat's qubit field in the cycle the beat is taken. This is safe
because the table window is open only while readout is disabled, and a beat reads the table only
while readout is enabled. The stages register the beat and the counter flags (t + 1), the RAM
data (t + 2), the two products in carry-save form (t + 3), the sum of both products less the
threshold in carry-save form (t + 4) and the result bit (t + 5), which the result store and round
assembly take at that edge.

Each product is formed as 17 rows of 34 bits, one for every bit of the sample, the row of the
sign bit inverted with a constant 1 added. Explicit 3:2 compressors reduce the rows to a sum and a
carry vector in six levels. The product stage compresses the four vectors with the inverted
threshold and a 1 into one pair, and the result stage holds the only carry-propagate adder, whose
sign gives the bit. Every value is exact in 34 bits. Synthesis had built the earlier byte-split
products with ripple adders that missed the clock, and the explicit rows leave it no adder to
build there.

Result store
============

The result store keeps a bit and a fresh flag per qubit and the four 337-bit group masks, all in
flops. Every group has two registered flags, all-fresh and the parity of its bits, computed from
the next-state values, so that they are exact in the cycle they are read. The all-fresh flag is
reduced three times per group (no clear, consume clear, start clear), and the late consume and
start of the core only pick one, which keeps the issue decision out of the 337-input trees. The
frame parity of every group is computed from the frame registers alone. A QUBIT condition is then
a 337:1 select of the fresh flags and bits, and a GROUP condition a 4:1 select of the registered
flags xored with a select of the frame parity.

A group write is registered and lands one cycle after its APB access, which keeps the APB inputs
out of the group flag trees. The window is written only while the core is stopped, so no
condition can see the extra cycle.

Round assembly
==============

Each check type holds its open round in flops: an 84-bit received mask with its bits, the
previous round of the run, the round index and the uncounted flag. The two types share a 169-bit
data mask with its bits. Each mask is paired with a count of the entries not yet received, so
completion is a compare of a registered count with zero, and the number of missing checks at a
close is read from a register. A round from data takes, for each check, the parity of its data
qubits, with the support from ``check_data`` at elaboration, so every check has a fixed XOR tree
of two to four inputs.

Each type has a pending list of four ROUNDs, the oldest in place 0. The oldest closes when its
type is complete or when bit 15 of the timer minus its deadline is zero. A close writes the round
in the same cycle into the queue of 16 rounds of 117 bits, kept in flops and shifting down when a
beat is taken. Entry 0 drives the master's tdata, and tvalid has a flop of its own, so a round
closed into an empty queue is valid in the next cycle. The queue is not behind the RAM wrapper,
because the wrapper's read latency would cost that cycle, and at 1,872 bits per type it lies below
the size at which the wrapper picks a macro.

Frame
=====

The frame unit applies a record at the end of its cycle. The flip mask of an X-type record is
xored into the Z frame, and that of a Z-type record into the X frame through a fixed rewiring
given by ``turn_qubit``. The rounds sent and covered of each type are 32-bit counts. A count keeps
its upper 27 bits and those bits plus one in registers, so that a step (the rounds of a record
straight from the port, a counted round, or the sum of both at a clear) runs only through a
6-bit adder whose carry picks one of the two. frame-current is a register of the compare of the
counts.

Core
====

The program memory is two 4,096 x 32 single-port RAMs, for bits 31:0 and 63:32, read together by
the fetch. While the core is stopped the program window has the port. A fetch address register
requests one instruction per cycle. The read data passes a decode function into a three-entry
shifting queue whose entry 0 is the issue register. The fetch requests only while the entries and
the read in flight are fewer than three, counted from registers, so the late issue decision never
reaches the RAM pins. With that depth, straight-line code issues one instruction per cycle both
after a start and after a stall. A taken BRANCH or LOOP empties the queue, drops the read in
flight and loads the fetch register with the target, which then issues three cycles after the
jump. The address after 4,095 enters the queue as a marker that halts with cause address when it
reaches issue.

The 48-bit timer and the cursor are never compared directly. The core keeps their difference,
cursor minus timer, as a 16-bit low part, a 33-bit high part and a carry of -1, 0 or +1 that
reaches the high part one cycle later. When the high part with its carry is 0 or -1, the low part
read as a signed value is the exact distance. Otherwise the cursor is at least 2^16 ahead of the
timer, beyond the horizon for any 16-bit delay, or at least 2^16 behind, early for any 16-bit
delay, so every compare is exact. Lead minus delay and Horizon minus delay are formed at decode,
and each timing test at issue is one 18-bit compare. The high part takes its carry and the upper
delay of a WAIT in its lower 16 bits, and the carry out of those picks the upper part or one of
its two neighbours, which are kept in registers. The cursor itself is kept as its low 16 bits,
the width of event times and deadlines. One flag per port records an EVENT at the current cursor
and is cleared when the cursor moves.

A stop written over APB is registered and acts in the following cycle, so that the APB inputs do
not reach the issue decision and the flush of every queue in the same cycle.

Event queues
============

Each of the 16 ports has a circular queue of eight entries in flops, each a 16-bit time, a
32-bit mask and an 8-bit codeword, with a head and a tail pointer and a fill count. The EVENT of
the issue cycle waits one cycle in a stage register before it is written to its port, because
the issue decision comes late and the queue writes fan out to every entry. full and empty count
the staged entry, so they hold from the cycle after the issue as the specification states. The
head moves to the port's output register at the end of the cycle in which its time equals the
timer plus one, so the registered ev_valid, ev_mask and ev_code show it in exactly the cycle of
its time. An entry lies at least Lead cycles ahead when it is pushed, so it is always written
before it can be released. A flush clears the pointers, the counts and the stage, and blocks the
output load at the same edge.

Registers
=========

The APB slave decodes the address in the setup phase and registers the result, and the access
phase adds only the checks that depend on the state (the core's state and READOUT_EN). A read of
the program or table window sends the RAM request in the first access cycle and returns its data
in the second. The twelve counters are 32 bits and saturating. Their increments are registered
once on the way in, because several come late in their cycle, one of them straight from
m_syn_x_tready through the round queue. A step then passes an adder one bit wider than itself
whose carry selects an upper part incremented from the register alone. IRQ_STATUS is set from
the events of the current cycle, and irq is a register.

Synthesis
=========

``make synth`` synthesizes sar_rfs flat at the slow corner with the program memory and the
discriminator table on macros. The results are in the README.
