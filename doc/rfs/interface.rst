=====================
Sarissa-RFS interface
=====================

The top level, sar_rfs, has one clock, one synchronous active-low reset, an AXI4-Stream slave for
IQ results, two AXI4-Stream masters of round beats and two AXI4-Stream slaves of records for the
two Sarissa-UFD decoders of the patch, 16 event ports, a trigger input, an interrupt and an APB4
slave. Every port is registered or sampled on the rising edge of clk, except the three tready
outputs, which equal rst_n, and pready, pslverr and prdata, which answer the access of the same
cycle. Behaviour and timing are in the Sarissa-RFS specification.

Ports
=====

================ ========= ====== ============================================================
port             direction width  function
================ ========= ====== ============================================================
clk              in        1      clock, 575 MHz target
rst_n            in        1      synchronous reset, active low
s_iq_tvalid      in        1      IQ beat valid
s_iq_tready      out       1      IQ beat ready, equal to rst_n
s_iq_tdata       in        64     IQ beat
m_syn_x_tvalid   out       1      X-type round beat valid
m_syn_x_tready   in        1      X-type round beat ready
m_syn_x_tdata    out       128    X-type round beat
m_syn_z_tvalid   out       1      Z-type round beat valid
m_syn_z_tready   in        1      Z-type round beat ready
m_syn_z_tdata    out       128    Z-type round beat
s_rec_x_tvalid   in        1      X-type decoder record valid
s_rec_x_tready   out       1      X-type record ready, equal to rst_n
s_rec_x_tdata    in        256    X-type decoder record
s_rec_x_tlast    in        1      last record of a decoder run, not used
s_rec_z_tvalid   in        1      Z-type decoder record valid
s_rec_z_tready   out       1      Z-type record ready, equal to rst_n
s_rec_z_tdata    in        256    Z-type decoder record
s_rec_z_tlast    in        1      last record of a decoder run, not used
ev_valid         out       16     event valid, bit p for port p
ev_mask          out       512    channel masks, bits 32p + 31 to 32p for port p
ev_code          out       128    codewords, bits 8p + 7 to 8p for port p
trig_in          in        1      external trigger, sampled
irq              out       1      interrupt, active high
psel             in        1      APB select
penable          in        1      APB enable
pwrite           in        1      APB write
paddr            in        16     APB byte address
pwdata           in        32     APB write data
pstrb            in        4      APB byte strobes
pprot            in        3      APB protection, ignored
prdata           out       32     APB read data
pready           out       1      APB ready
pslverr          out       1      APB error
================ ========= ====== ============================================================

IQ beat
=======

======== =====================================================
bits     field
======== =====================================================
15:0     qubit number, 0 to 336; a larger number is dropped
31:16    reserved, ignored
47:32    I, signed
63:48    Q, signed
======== =====================================================

Event ports
===========

Port p drives ev_valid[p], its 32-bit channel mask and its 8-bit codeword in the cycle of each of
its events, at most one event per cycle. Mask and codeword are zero while ev_valid[p] is low. The
ports have no backpressure.

Round beat
==========

m_syn_x and m_syn_z carry the round beat of the decoder's interface. The master holds a beat stable
until it is taken.

========= ================================================================================
bits      field
========= ================================================================================
83:0      measurement bits, bit c for check c of the type
84        final-round flag
95:85     zero
127:96    round index within the run
========= ================================================================================

Record
======

s_rec_x and s_rec_z take the decoder's 256-bit record. The sequencer reads these fields and
ignores the rest, including s_rec_x_tlast and s_rec_z_tlast.

========= ========================= =====================================================
bits      field                     use
========= ========================= =====================================================
168:0     flip mask                 bit 13r + c is decoder data qubit (r, c)
170       failed                    sets frame-invalid
216:212   rounds                    added to the type's rounds covered
========= ========================= =====================================================

Instructions
============

An instruction is 64 bits. Bits 63:60 hold the opcode and bits 15:0 the delay of every
instruction except WAIT, whose delay is bits 31:0. Bits not listed are ignored.

====== ============ ==========================================================================
code   instruction  fields
====== ============ ==========================================================================
1      EVENT        59:56 port, 55:48 codeword, 47:16 channel mask
2      WAIT         31:0 delay
3      ROUND        59 X type, 58 Z type, 57 final, 56 from data
4      BRANCH       59:57 condition, 56 invert, 55 asap, 54:53 frame, 40:32 operand,
                    27:16 target
5      SET          58:56 register, 31:16 value
6      LOOP         58:56 register, 27:16 target
7      SYNC         59 source (0 trig_in, 1 frame), 55 asap
8      FRAME CLEAR  none
9      HALT         none
====== ============ ==========================================================================

BRANCH conditions are 0 QUBIT (operand is the qubit number), 1 GROUP (operand bits 1:0 are the
group), 2 REGISTER (operand bits 2:0 are the register), 3 TRIGGER and 4 ALWAYS. The frame field of a
GROUP condition is 0 for none, 1 for the X frame and 2 for the Z frame, and is ignored for other
conditions.

An instruction is illegal, and halts the core with cause illegal, when its opcode is 0 or 10 to 15,
when it is a ROUND with neither type set, or a BRANCH with condition 5 to 7, a GROUP condition with
frame 3, or a QUBIT condition with an operand of 337 or more.

APB
===

The slave implements APB4. pready is low while rst_n is low. A register access completes in its
first access cycle. A read of a mapped program or table window address completes in its second
access cycle (pready low in the first), also when it ends with pslverr. paddr[1:0] and pprot are ignored. A register write updates the bytes
whose pstrb bit is set. A write to a window must have all four strobes set. An access completes
with pslverr high and changes nothing when it addresses no register, writes a read-only register,
writes a window with a strobe clear, reaches the program or group window while the core is not
STOPPED, or reaches the table window while CTRL.READOUT_EN is set. A read with pslverr returns zero.
prdata holds the value at the start of the access.

Registers
=========

======= ================ ====== ============ ==============================================
offset  name             access reset        fields
======= ================ ====== ============ ==============================================
0x0000  ID               RO     0x52465331   block identifier
0x0004  CTRL             RW     0x00000000   see below
0x0008  STATUS           RO     0x00000000   see below
0x000C  ENTRY            RW     0x00000000   [11:0] start address of the program
0x0010  TIMEOUT          RW     0x00000000   [31:0] wait timeout in cycles, 0 for none
0x0014  IRQ_ENABLE       RW     0x00000000   [7:0] enables of the IRQ_STATUS bits
0x0018  IRQ_STATUS       RW1C   0x00000000   [7:0] sticky status, write 1 to clear
0x001C  HALT_TIME_LO     RO     0x00000000   timer at the last halt, bits 31:0
0x0020  HALT_TIME_HI     RO     0x00000000   [15:0] timer at the last halt, bits 47:32
0x0024  SENT_X           RO     0x00000000   X-type rounds sent, modulo 2^32
0x0028  COVERED_X        RO     0x00000000   X-type rounds covered, modulo 2^32
0x002C  SENT_Z           RO     0x00000000   Z-type rounds sent, modulo 2^32
0x0030  COVERED_Z        RO     0x00000000   Z-type rounds covered, modulo 2^32
0x0040  CNT_EVENTS       RO     0            events released on the ports
0x0044  CNT_LATE         RO     0            late EVENTs and ROUNDs
0x0048  CNT_IQ           RO     0            IQ beats discriminated
0x004C  CNT_IQ_DROP      RO     0            IQ beats dropped
0x0050  CNT_DUPLICATE    RO     0            results that overwrote a received one
0x0054  CNT_MISSING      RO     0            checks and data qubits missing at a close
0x0058  CNT_ROUNDS_X     RO     0            X-type round beats taken
0x005C  CNT_ROUNDS_Z     RO     0            Z-type round beats taken
0x0060  CNT_OVERRUN      RO     0            rounds dropped on a full queue
0x0064  CNT_RECORDS_X    RO     0            X-type records taken
0x0068  CNT_RECORDS_Z    RO     0            Z-type records taken
0x006C  CNT_FAILED       RO     0            failed records of both types
0x0080  FRAME_X0 to 5    RO     0            X frame, 0x0080 + 4k for bits 32k + 31 to 32k
0x00A0  FRAME_Z0 to 5    RO     0            Z frame, 0x00A0 + 4k for bits 32k + 31 to 32k
0x0100  GROUP            RW     0            group g word k at 0x0100 + 0x40g + 4k, k 0 to 10
0x1000  TABLE            RW     none         qubit q at 0x1000 + 8q: [15:0] wI, [31:16] wQ;
                                             at 0x1004 + 8q: threshold
0x8000  PROGRAM          RW     none         address a at 0x8000 + 8a: bits 31:0; at
                                             0x8004 + 8a: bits 63:32
======= ================ ====== ============ ==============================================

The frames are in patch numbering. Frame bit 168 is bit 8 of word 5, and the bits above read zero.
Group word 10 holds bits 320 to 336 in bits 16:0; the bits above read zero and are not written.
Table addresses of qubits 337 and above are unmapped.

CTRL fields: [0] START, [1] STOP, [2] ARM, [3] READOUT_EN, [4] CLEAR_ERRORS, [5] FRAME_CLEAR,
[6] COUNTER_CLEAR. START, STOP, CLEAR_ERRORS, FRAME_CLEAR and COUNTER_CLEAR act when written with 1
and read 0. ARM and READOUT_EN are stored. CLEAR_ERRORS sets the halt cause to none and clears
every IRQ_STATUS bit. COUNTER_CLEAR zeroes every counter. A write with START set completes with
pslverr and changes nothing unless the core is STOPPED, and so does a write with both START and
STOP set. STOP acts in the cycle after its write, and only when the core is then RUNNING or DRAINING.

STATUS fields: [1:0] STATE (0 STOPPED, 1 RUNNING, 2 DRAINING), [6:4] CAUSE (the halt cause of the
last halt, 0 none), [8] FRAME_CURRENT, [9] FRAME_INVALID, [28:16] PC. PC is the program counter
of the last halt while the core is STOPPED, and is not specified while it runs.

IRQ_STATUS bits: [0] DONE (stopped after HALT), [1] ERROR (error halt), [2] OVERRUN, [3] INVALID
(frame-invalid was set), [4] DROP (IQ beat dropped), [5] MISSING (a round closed with missing
checks or data), [6] DUPLICATE, [7] FAILED (failed record).

C register header
-----------------

The offsets, fields and instruction encoding are in ``sw/sar_rfs_regs.h``.

Where requests meet
===================

=========================================================== ==================================
case                                                        outcome
=========================================================== ==================================
APB access to the program window while the core fetches     pslverr, nothing written or read,
                                                            because the window is open only
                                                            while the core is STOPPED
start written in the cycle the drain ends                   the state in the write's cycle
                                                            decides: DRAINING gives pslverr
armed trig_in while RUNNING or DRAINING                     ignored; a trig_in still high when
                                                            the core is STOPPED starts it
APB start and trig_in start in one cycle                    one start
trig_in start in the first access cycle of a program-window the access completes normally and the
access                                                      first instruction issues in cycle
                                                            s + 3
STOP written in cycle c                                     an instruction can still issue in
                                                            c; the stop acts in c + 1, where it
                                                            wins over an issue, and that
                                                            instruction is the PC of the halt
STOP written in the last DRAINING cycle, or in the cycle    no effect; the halt or the end of
of an error halt                                            the drain stands
halt in the cycle CLEAR_ERRORS is written                   the halt's cause is kept
STOP written while STOPPED                                  no effect, no error
result and consume of one qubit in one cycle                fresh with the new bit; the consume
                                                            read the old bit
completion and deadline of a round in one cycle             one close, a completion, nothing
                                                            missing
result for a check in the cycle its round closes            it belongs to the closing round
                                                            when visible in that cycle, to the
                                                            next one when visible a cycle later
round closing into a full queue while a beat is taken       dropped; the count of the close
                                                            cycle decides
record and FRAME CLEAR (or CTRL.FRAME_CLEAR) in one cycle   the clear first, then the record
overrun and FRAME CLEAR in one cycle                        the clear first, then the overrun
                                                            sets frame-invalid again
FRAME CLEAR instruction and CTRL.FRAME_CLEAR in one cycle   one clear
IRQ_STATUS bit set and written 1 in one cycle               it stays set
IRQ_STATUS bit set in the cycle CLEAR_ERRORS is written     it stays set
counter event in the cycle before COUNTER_CLEAR is written  the counter reads zero, the
                                                            increment is lost
increment of a saturated counter                            it stays at 0xFFFFFFFF
read of a counter in the cycle it increments                the value before the increment
two events of one port with one time                        the second is late
timeout and frame-invalid in one cycle of a wait            halt with cause timeout
IQ beat while CTRL.READOUT_EN is written                    the enable of the beat's cycle
                                                            decides
IQ beat, record or APB access in the first cycle after      taken and handled normally
reset
=========================================================== ==================================
