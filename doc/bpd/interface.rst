=====================
Sarissa-BPD interface
=====================

The top level, sar_bpd, has one clock, one synchronous active-low reset, an AXI4-Stream slave for
rounds, an AXI4-Stream master for records, an APB4 slave for registers and an interrupt. Every
port is registered or sampled on the rising edge of clk. Decoding and timing rules are in the
Sarissa-BPD specification.

Parameter
=========

========= ======= ===========================================================================
name      default meaning
========= ======= ===========================================================================
CheckType 0       check type decoded: 0 for X-type checks (H_X), 1 for Z-type checks (H_Z)
========= ======= ===========================================================================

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
irq              out       1      interrupt, active high
================ ========= ====== ============================================================

Round beat
==========

One beat carries one round, in the format of the sibling decoder with 72 check bits.

========= ================================================================================
bits      field
========= ================================================================================
71:0      measurement bits, bit c for the check at position c
83:72     reserved, ignored
84        final-round flag
95:85     reserved, ignored
127:96    round index
========= ================================================================================

The slave can take a beat in every cycle, back to back. s_axis_tready is low only while rst_n is
low, while the ring holds 36 rounds, or while 4 or more declared windows wait to start.

Record
======

One record leaves per window, and one closing record per run broken by a sequence error.

========= ================= ==========================================================
bits      field             meaning
========= ================= ==========================================================
143:0     flip mask         bit q flips data qubit q (left qubits 0 to 71, right 72 to 143)
155:144   observables       bit 144 + j is the parity of the flip mask and mask j
187:156   first round       round index of window round 0
192:188   rounds            rounds committed: 12, or R for a final window, or the rounds
                            a closing record reports
193       failed            the window failed or the record closes a run
194       final             the window is the final window of its run
195       last              equal to m_axis_tlast
197:196   cause             0 converged, 1 legs, 2 budget, 3 sequence
201:198   leg               leg of the converging iteration
207:202   iteration         iteration within that leg
255:208   reserved          zero
========= ================= ==========================================================

m_axis_tlast is set on the record of a final window, failed or not, and on a closing record. A
failed record has zero flip mask, observables, leg and iteration. The master holds a record stable
until it is taken, and records leave in window order.

APB
===

The slave implements APB4 with no wait states. pready is high in every access phase, except while
rst_n is low. paddr[1:0] and pprot are ignored. A write updates the bytes whose pstrb bit is set.
An access to an unmapped address, or a write to a read-only register, completes with pslverr high
and changes nothing. A read of an unmapped address returns zero. prdata holds the register's value
at the start of the access phase, before any update in that cycle. A write completes in the cycle
of its access phase, and the register shows the new value from the next cycle.

Registers
=========

======== ================ ====== ============ ==================================================
offset   name             access reset        fields
======== ================ ====== ============ ==================================================
0x000    ID               RO     0x53425044   block identifier
0x004    CTRL             RW     0x00000001   [0] ENABLE, [1] CLEAR (write 1, reads 0),
                                              [11:8] LAT_SHIFT, [15:12] ITER_SHIFT
0x008    STATUS           RO     0x00000001   live state, see below
0x00C    BUDGET           RW     0x00001900   [15:0] cycle budget, minimum 16
0x010    PRIOR            RW     0x00000C0C   [5:0] data prior, [13:8] measurement prior, signed
0x014    ALPHA            RW     0x00000006   [3:0] normalization factor in eighths
0x018    STRENGTH0        RW     0x00000000   [4:0] leg-0 memory strength, signed eighths
0x01C    ITER             RW     0x00080810   [5:0] T0, [13:8] T, [19:16] LEGS, each minimum 1
0x020    STRENGTH_TABLE0  RW     0x00031E05   entry 4w + b of word w in bits [8b+4:8b], signed
0x024    STRENGTH_TABLE1  RW     0x01021F04
0x028    STRENGTH_TABLE2  RW     0x01041E05
0x02C    STRENGTH_TABLE3  RW     0x00021F03
0x030    CNT_WINDOWS      RO     0            window records taken
0x034    CNT_CONVERGED    RO     0            converged records taken
0x038    CNT_FAILED       RO     0            failed window records taken (legs or budget)
0x03C    CNT_BUDGET       RO     0            records with cause budget taken
0x040    CNT_SEQ_ERR      RO     0            sequence errors
0x044    CNT_BEATS        RO     0            beats taken
0x048    LAT_LAST         RO     0            latency of the last window record taken
0x04C    LAT_MAX          RO     0            largest latency since clear
0x050    IRQ_STATUS       W1C    0            [0] RECORD, [1] FAILED, [2] BUDGET, [3] SEQ
0x054    IRQ_ENABLE       RW     0            [3:0] enables of the IRQ_STATUS bits
0x080    HIST_ITER0..15   RO     0            iteration histogram, 0x080 + 4b for bin b
0x0C0    HIST_LAT0..15    RO     0            latency histogram, 0x0C0 + 4b for bin b
0x100    OBS_MASK         RW     0            mask j word w at 0x100 + 0x20j + 4w, j from 0 to
                                              11, w from 0 to 4; word w holds mask bits
                                              32w + 31 to 32w, word 4 bits 143:128 in [15:0]
======== ================ ====== ============ ==================================================

Every other offset up to 0xFFF is unmapped. In word 4 of a mask, bits [31:16] read zero and
ignore writes. Register fields not listed read zero and ignore writes.

STATUS fields: [0] RESYNC (ingest drops beats), [1] RUN (a run is open), [2] BUSY (from the cycle
after a window's start to its end cycle, never for a closing record), [3] RECORD (a record waits for
the master), [4] PENDING (a decoding parameter was written since the last start), [13:8] ROUNDS
(rounds held in the ring, 0 to 36), [18:16] QUEUED (declared windows waiting to start, 0 to 5).

Decoding parameters
-------------------

BUDGET, PRIOR, ALPHA, STRENGTH0, ITER, the strength table and the observable masks are shadow
registers. A read returns the value last written. A window takes all of them at its start, and a
write completed in the start cycle waits for the next start. A write that stores a value below
a field's minimum (BUDGET below 16, T0, T or LEGS of 0) stores the minimum. The value is checked
after the byte strobes are applied. A write with no strobe set changes nothing and does not set
STATUS.PENDING. Any other write to these registers sets it, also one whose strobes select only
bytes without a field.

Counters and histograms
-----------------------

Every counter and histogram bin is 32 bits wide and saturates at 0xFFFFFFFF. An event of cycle x
updates its counters at the end of cycle x + 1, so they show it from cycle x + 2. The events are:

================ =====================================================================
counter          event
================ =====================================================================
CNT_WINDOWS      a record that is not a closing record is taken
CNT_CONVERGED    a record with failed clear is taken
CNT_FAILED       a failed record with cause legs or budget is taken
CNT_BUDGET       a record with cause budget is taken
CNT_SEQ_ERR      a sequence error (a beat is taken that breaks a run, or a beat other than
                 index 0 is taken between runs)
CNT_BEATS        a beat is taken
================ =====================================================================

The shifts are those of CTRL in the update cycle. When a converged record is taken, bin min((n + 1) >> ITER_SHIFT, 15) of HIST_ITER increments,
where n is the global iteration that converged (T0 + (leg - 1)T + iteration for leg >= 1). When a
window record (not a closing record, failed or not) is taken, bin min(latency >> LAT_SHIFT, 15) of HIST_LAT
increments, LAT_LAST takes the latency and LAT_MAX the larger of itself and the latency. The
latency is counted modulo 2^32.

Writing 1 to CTRL.CLEAR in cycle w zeroes every counter, histogram bin, LAT_LAST and LAT_MAX at
the end of cycle w. An update at the end of cycle w is lost.

Interrupt
---------

An IRQ_STATUS bit is set by the events of the counters, at the end of cycle x + 1 like them: RECORD by any record
taken, FAILED by a failed window record taken, BUDGET by a record with cause budget taken, SEQ by a
sequence error. Writing 1 to a bit clears it; a set and a clear at the end of the same cycle leave
it set. irq is high in every cycle in which IRQ_STATUS and IRQ_ENABLE share a set bit.

Where requests meet
===================

=========================================================== ====================================
case                                                        outcome
=========================================================== ====================================
write to a decoding parameter in a window's start cycle     the window takes the old value
CLEAR in the cycle of a counter update                      the counter reads zero, the update is
                                                            lost
IRQ_STATUS clear and set in the same cycle                  the bit stays set
increment of a saturated counter                            it stays at 0xFFFFFFFF
read of a counter in the cycle it updates                   returns the value before the update
beat in the first cycle after reset                         taken; a run starts if its index is 0,
                                                            otherwise it is dropped as resync beat
APB access in the first cycle after reset                   completes normally
=========================================================== ====================================
