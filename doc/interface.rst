=====================
Sarissa-UFD interface
=====================

The top level, sar_ufd, has one clock, one synchronous active-low reset, an AXI4-Stream slave for
rounds, an AXI4-Stream master for records and an APB4 slave for registers. Every port is
registered or sampled on the rising edge of clk. Decoding rules are in the specification.

Ports
=====

================ ========= ====== ============================================================
port             direction width  function
================ ========= ====== ============================================================
clk              in        1      clock, 575 MHz target
rst_n            in        1      synchronous reset, active low
s_axis_tvalid    in        1      round beat valid
s_axis_tready    out       1      round beat ready
s_axis_tdata     in        128    round beat
m_axis_tvalid    out       1      record valid
m_axis_tready    in        1      record ready
m_axis_tdata     out       256    record
m_axis_tlast     out       1      last record of a run
psel             in        1      APB select
penable          in        1      APB enable
pwrite           in        1      APB write
paddr            in        12     APB byte address
pwdata           in        32     APB write data
pstrb            in        4      APB byte strobes
pprot            in        3      APB protection, ignored
prdata           out       32     APB read data
pready           out       1      APB ready
pslverr          out       1      APB error
================ ========= ====== ============================================================

Round beat
==========

One beat carries one round.

========= ================================================================================
bits      field
========= ================================================================================
83:0      measurement bits, bit c for the check with in-round index c = 6 x row + slot
84        final-round flag
95:85     reserved, ignored
127:96    round index
========= ================================================================================

The slave takes a beat in every cycle with s_axis_tvalid and s_axis_tready high. Beats can arrive
in back-to-back cycles. s_axis_tready is low while rst_n is low, and while a beat waits in ingest
for a slot that is still held by a window that has not ended. It is high at every other time, so
the source sees backpressure only when all three slots are busy. A round that starts a
half-window (round index a multiple of 13 within its run) needs a free slot. The beat that needs
it is taken, waits in ingest, and holds s_axis_tready low until its slot is free.

Record
======

One record leaves per window, and one closing record per run broken by a sequence error.

========= ========================= =====================================================
bits      field                     meaning
========= ========================= =====================================================
168:0     flip mask                 bit 13r + c flips data qubit (r, c)
169       observable                parity of flip mask bits 0, 13, 26, ..., 156
170       failed                    the window failed; flip mask and observable are zero
173:171   cause                     0 none, 1 budget, 2 defect store, 3 edge store,
                                    4 peel stack, 5 sequence, 6 and 7 unused
174       final                     the window is final (closed by the final-round flag)
175       last                      equal to m_axis_tlast
179:176   table generation          generation of the weight table the window used
211:180   first round               round index of the window's local round 0
216:212   rounds                    rounds committed: 13, or K for a final window, or the
                                    rounds a closing record covers
255:217   reserved                  zero
========= ========================= =====================================================

m_axis_tlast is set on the record of a final window and on a closing record. A failed final window
also sets it. The master holds a record stable until it is taken. Records leave in window order.
The output queue holds two records, and a window opens only with a reserved entry, so the queue
never overflows. A stalled master first holds back window openings and then, once all slots are
busy, s_axis_tready.

APB
===

The slave implements APB4 with no wait states. pready is high in every access phase, except while
rst_n is low. paddr[1:0] are ignored. pprot is ignored. A write updates the bytes whose pstrb bit
is set. An access to an unmapped address, or a write to a read-only register, completes with
pslverr high and changes nothing. A read of an unmapped address returns zero. prdata holds the
register's value at the start of the access phase, before any update in that cycle.

Registers
=========

======= =============== ====== ============ ==============================================
offset  name            access reset        fields
======= =============== ====== ============ ==============================================
0x000   ID              RO     0x53554644   block identifier
0x004   CTRL            RW     0x00000000   [0] CLEAR (write 1, reads 0), [11:8] HIST_SHIFT
0x008   STATUS          RO     see below    live state
0x00C   BUDGET          RW     0x00001B58   [15:0] shadow budget in cycles
0x010   WEIGHTS         RW     0x88888888   [4k+3:4k] shadow weight of class k
0x014   ACTIVE_WEIGHTS  RO     0x88888888   weight table in use
0x018   LAT_LAST        RO     0x00000000   [15:0] latency of the last timed record
0x01C   LAT_MAX         RO     0x00000000   [15:0] largest latency since clear
0x020   CNT_RECORDS     RO     0            records taken by the master
0x024   CNT_FAIL_BUDGET RO     0            failed records, cause budget
0x028   CNT_FAIL_DEFECT RO     0            failed records, cause defect store
0x02C   CNT_FAIL_EDGE   RO     0            failed records, cause edge store
0x030   CNT_FAIL_PEEL   RO     0            failed records, cause peel stack
0x034   CNT_FAIL_SEQ    RO     0            closing records, cause sequence
0x038   CNT_DROPPED     RO     0            beats taken and dropped
0x03C   CNT_SEQ_ERR     RO     0            sequence errors
0x040   HIST0 to HIST15 RO     0            latency histogram bins, 0x040 + 4b for bin b
======= =============== ====== ============ ==============================================

STATUS fields: [0] RESYNC (ingest drops beats), [1] RUN (a run is open), [2] WINDOW (a window is
open), [3] READY (the open window is ready), [4] WEIGHTS_PENDING, [5] BUDGET_PENDING,
[11:8] GENERATION (table generation in use), [13:12] SLOTS (slots held, 0 to 3), [17:16] QUEUED
(records in the output queue, 0 to 2). Other bits read zero. The reset value is 0x00000001.
While a beat waits in ingest for a slot, RESYNC and RUN do not show it yet, and a run that it
broke reads as closed.

Counters and histogram
----------------------

Every counter is 32 bits wide and saturates at 0xFFFFFFFF. CNT_RECORDS counts every record taken
by the master. The failure counters count failed records by cause when the master takes them.
CNT_DROPPED counts beats taken and not stored: beats dropped while resyncing, the beat that
breaks a run when its index is not 0, and a beat with an index other than 0 between runs.
CNT_SEQ_ERR counts sequence errors: a beat whose index is neither 0 nor the expected one in an
open run, a beat with index 0 that breaks an open run, and a beat with an index other than 0
between runs. A record taken in cycle r shows in CNT_RECORDS and the failure counters from cycle
r + 1, and a beat taken in cycle a shows in CNT_DROPPED and CNT_SEQ_ERR from cycle a + 3.

Each record of a window (every record but a closing one) carries a latency sample. When the master
takes it, histogram bin min(latency >> HIST_SHIFT, 15) increments, LAT_LAST takes the latency and
LAT_MAX the larger of itself and the latency.

Writing 1 to CTRL.CLEAR zeroes every counter, the histogram, LAT_LAST and LAT_MAX in that cycle.

Budget and weights
------------------

A write to BUDGET or WEIGHTS updates the shadow register and marks it pending. The next window
opening copies every pending shadow register into the active one. A new weight table increments
the table generation. BUDGET writes below 32 store 32, because 32 cycles is the abort latency. The
value is checked after the byte strobes are applied. A write whose strobes select none of the
bytes that hold the register's field (bytes 0 and 1 of BUDGET) changes nothing and marks nothing
pending.

Where requests meet
===================

=========================================================== ==================================
case                                                        outcome
=========================================================== ==================================
write to WEIGHTS or BUDGET in the cycle a window opens      the opening copies the old shadow
                                                            value; the new value stays pending
                                                            for the next opening
two writes to WEIGHTS before an opening                     the last one takes effect, the
                                                            generation increments once
counter increment in the cycle CLEAR is written             the counter reads zero, the
                                                            increment is lost
increment of a saturated counter                            it stays at 0xFFFFFFFF
read of a counter in the cycle it increments                returns the value before the
                                                            increment
beat in the first cycle after reset                         taken (s_axis_tready is high); it
                                                            starts a run if its index is 0 and
                                                            is dropped as a resync beat
                                                            otherwise
APB access in the first cycle after reset                   completes normally
beat with index 0 that breaks a run                         taken; it waits in ingest until the
                                                            old run's slots are released
sequence error while a window is open and not ready         that window becomes the closing
                                                            window and ends at once
sequence error while windows are ready                      they finish normally; the last one
                                                            hands on no carry
=========================================================== ==================================
