========================
Sarissa-RFS verification
========================

The top level, sar_rfs, is verified by a C++ testbench that drives every input port and compares
every output port with the reference model rfs::Model in every cycle. The model predicts the
outputs from the same inputs, as the Sarissa-RFS specification fixes them to the clock cycle. The
testbench is built twice, on the simulator and on Verilator, from the same sources and options.
Both builds contain the unit checkers and the cover module sar_rfs_cover, which are bound into
the design. The top-level cases, with their seeds and parameters, are listed in
``dv/tests/cases/rfs_top.list``, and one long case is listed in ``dv/tests/cases/rfs_perf.list``.

Testbench
=========

Drivers
-------

Each case owns one bench, which holds the design, the model and the drivers below. A cycle sets
the inputs from the drivers, evaluates the design and the model with clk low, compares the
outputs, lets the drivers observe the transfers and then clocks both.

=============== ==============================================================================
driver          behaviour
=============== ==============================================================================
APB master      one access at a time, a setup cycle and then access cycles until pready, at or
                after the cycle the case asks for, with pprot set to the low bits of the cycle
                number, which the design ignores
IQ source       beats in order, each offered from its own cycle on, so beats queued for
                consecutive cycles are taken back to back
record sources  one for each type, records in order, each from its own cycle on, with the flip
                mask, failed flag, rounds and tlast packed as the interface description gives
round sinks     one for each type, tready high by chance, held low until a cycle or while the
                case asks, or low for random stalls of a given longest length, and random while
                rst_n is low
trig_in         high in the windows of cycles the case sets
=============== ==============================================================================

A case writes the program, the table and the groups over APB, as software would, and the start
is a write of CTRL with START set. The bench then knows the start cycle s and turns program
times into cycles (time T is on the ports in cycle s + 1 + T).

Comparison
----------

In every cycle the bench compares the outputs in the order s_iq_tready, s_rec_x_tready,
s_rec_z_tready, m_syn_x_tvalid and m_syn_z_tvalid with their data, ev_valid with the mask and
codeword of every port, and irq. The first mismatch ends the case with the cycle, the pin, the
expected and the seen value. Round data is compared while both design and model show a valid
beat. pready is compared while rst_n is low and in every access cycle, pslverr in the cycle an
access completes, and prdata in the cycle a read completes, on the bits that the model marks as
defined (STATUS.PC is not defined while the core runs). In the first power-up cycle only the
three tready outputs are compared.

Two rules are checked whatever the model says. A round beat must stay valid and unchanged until
tready, and after the power-up reset no ev_valid, m_syn tvalid, pready or irq may be high while
rst_n is low. A failed assertion of a unit checker stops the case in its cycle. The cases also
read back registers, counters, events and round beats and check them against values worked out
from the specification, so that a fault shared by the model and the design can still show.

Random start state
------------------

Every register starts at a random value and every RAM word at random contents. The builds use
``--x-assign unique --x-initial unique``, and each case passes ``+sar_ram_random``,
``+verilator+rand+reset+2`` and a Verilator seed of 1 plus the low 27 bits of its own seed, so the
start state is different in every case and repeats with the seed. Reset is held for 6 cycles at
power-up, and reset must bring every output and the control state to its specified value from
there. The parameter random_init=0 turns this off.

Watchdog
--------

A case ends with a failure when it passes 2,000,000 cycles (parameter max_cycles), when any wait
of the bench for an event of the design passes its own bound of cycles, and when its process has
not ended after 600 seconds of wall time (parameter timeout). Each case runs in a process of its
own, and ``--jobs`` cases run at a time.

Test plan
=========

==================== ===== ================== ==================================================
case                 seed  parameters         covers
==================== ===== ================== ==================================================
straight_events      1                        three passes of EVENTs over the 16 ports with
                                              random masks and codewords, then two events at
                                              full mask, every event in its cycle, HALT time and
                                              PC, CNT_EVENTS, IRQ_STATUS.DONE
loops                2                        nested SET and LOOP, a LOOP that falls through at
                                              0, REGISTER conditions on 0 and 0xFFFF
branches             3                        every condition taken and not taken: TRIGGER,
                                              ALWAYS, REGISTER, QUBIT (qubit 336 included),
                                              GROUP (empty, inverted, a group read again after a
                                              consume) and GROUP with the X and Z frames set by
                                              records
event_lead           4                        events at the lead of 4, a late EVENT inside it, a
                                              late EVENT after a measurement wait with the flush
                                              of the later event, two events of one port and
                                              time, a late ROUND, CNT_LATE, IRQ_STATUS.ERROR
stalls               5                        the horizon stall, a full port, a full pending
                                              list with five X rounds and their indexes and close
                                              cycles, wait timeouts on a qubit and on trig_in
illegal              6                        every illegal form at random addresses, the address
                                              halt past 4,095, a taken branch at address 4,095
halt_drain           7                        the drain, a start and a program write refused
                                              while draining, armed trig_in ignored while
                                              draining, starts by APB and by trig_in, an APB
                                              start and a trig_in start in one cycle
stop_mid_run         8                        every APB refusal while running, STOP with the
                                              flush and HALT_TIME, no DONE or ERROR after a stop,
                                              STOP while stopped, stop while draining
reset_mid_run        9                        reset while running with events held (3 cycles
                                              low), then an IQ beat, a failed record and an APB
                                              read in the first cycle after reset, and the kept
                                              program run again
reset_mid_run        10    reset_low=1        the same with a reset of 1 cycle
discrimination       11                       16 table entries at the extremes of the weights,
                                              samples and threshold, random entries, qubit
                                              numbers 337 and above dropped, reserved bits,
                                              table writes refused, the enable of a beat's cycle
active_reset         12                       asap feedback on a qubit, taken and fall-through,
                                              a result and a consume of one qubit in one cycle,
                                              a measurement wait that times out
rounds               13                       rounds of both types complete, a duplicate, checks
                                              missing at the deadline, the last check visible in
                                              the deadline cycle, a final round from data of both
                                              types, the index after a final round
decoder_stall        14                       a stall of 7,475 cycles without overrun, a stall of
                                              19 rounds with overrun and frame-invalid, then
                                              FRAME_CLEAR and a frame SYNC ended by records
records              15                       the frame from records of both types through the
                                              turn, a frame SYNC and a GROUP with the Z frame,
                                              FRAME CLEAR, failed and closing records, the frame
                                              halt, rounds without records and the APB clear,
                                              a stale record
frame_clear_record   17                       CTRL.FRAME_CLEAR and FRAME CLEAR each with a
                                              record in the clear cycle, after 255 rounds so
                                              that the clear carries into the upper count, and
                                              an overrun in the cycle of an APB clear
long_timeout         18                       a wait timeout of 65,537 cycles, one past 16 bits
counter_clear        19                       COUNTER_CLEAR after an event and in its cycle, a
                                              counter read in the cycle it increments,
                                              IRQ_STATUS.DROP set and written 1 in one cycle
reset_in_flight      16    runs=4             resets of 1 to 4 cycles during runs with beats,
                                              rounds from data, records and slow round sinks,
                                              then a full run to HALT
random               101                      generated programs and traffic (Random case)
random               102   iq=0.2 ready=0.5   denser beats, slower sinks
                           stall=0.002
random               103   length=400         long programs, sparse beats, sinks always ready
                           iq=0.02 ready=1.0
                           stall=0
random               104   runs=6 length=100  more and shorter runs
                           span=8000
                           ready=0.7
random               105   iq=0.5 ready=0.3   dense beats on slow sinks
                           stall=0.005
round_program        201   rounds=50          the standard round program
==================== ===== ================== ==================================================

Random case
-----------

A random case plays runs (default 4) of programs from the program generator of the model,
length instructions long (default 200). 80% of the table entries are weights 1 and 0 with
threshold 0, and the rest are random. For each run the generator draws an event weight of 10 to
60 and a longest delay of 2 to 40, and turns on frame conditions with chance 0.5, a late event
with chance 0.2 and an illegal instruction with chance 0.1. TIMEOUT is 4,000 or 0, and ARM is set
with chance 0.2. For span cycles (default 20,000) an IQ beat is offered in a cycle with chance iq
(default 0.05). Half of the beats are for qubits that the program reads, and 2% of the others
carry a number of 337 or above. A record of 0 to 3 rounds of a random type comes every 200 to
2,199 cycles, failed or last with chance 0.05 each, and trig_in pulses of 1 to 20 cycles come
when the program reads trig_in. The round sinks are ready with chance ready (default 0.9), and a
stall of up to 2,000 cycles starts with chance stall (default 0.001) in a cycle. While the run
goes on, the APB master reads counters, STATUS and frame words and writes program and table
words, which must be refused while the core runs. A run still going at the end of the span is
stopped, and the registers are read back at the end of every run.

Standard round program
----------------------

The program runs one syndrome-extraction round of the patch in a loop of 575 cycles, one round
per microsecond at 575 MHz.

======== =====================================================================================
time     instruction
======== =====================================================================================
         SET r0 to the number of rounds, WAIT 100
0        layer 0, one EVENT on each of the 16 ports, mask 1 << p, codeword 0x10 + p
40       layers 1 to 4, 40 cycles apart, mask 3 << ((2p + layer) mod 31), codeword
         0x10 (layer + 1) + p
200      layer 5, the readout layer, mask 0x80000000 + p, codeword 0x60 + p
490      ROUND of both types (delay 290 after the readout layer)
575      WAIT 85, then LOOP r0 to layer 0
======== =====================================================================================

Port 0 carries the delay of each layer and the other ports have delay 0, so the 16 events of a
layer leave in one cycle. Round k starts at time 100 + 575k. The readout latency of the stimulus
is 100 cycles (parameter readout_latency). From the cycle of the readout layer plus 100, one IQ
beat a cycle arrives for the 84 X-type checks (qubits 169 to 252) and then the 84 Z-type checks
(253 to 336). The beats are drawn by the IQ sampler with means of I = -6,000 and Q = 2,000 for
state 0, I = 6,000 and Q = -2,000 for state 1, and a sigma of 1,500, each check excited with
chance 0.3. The table entries come from the same sampler. Every round therefore completes before
its deadline. The case checks that every event is in its programmed cycle, that every round beat
of both types has its index, that CNT_MISSING is 0, and the targets below.

Targets
=======

A target is measured by the case named in the table and printed as a line ``target NAME:
measured M, limit L``. A missed target fails its case. Latencies are in cycles.

=========================== ===================================================== ===== =========
target                      measured as                                           limit measured
=========================== ===================================================== ===== =========
feedback_taken              IQ beat of the result to the event of the taken path  16    13
                            of an asap QUBIT branch (active_reset)
feedback_fall_through       the same for the path not taken (active_reset)        16    11
round_latency_x             last X-type check beat of a complete round to the     8     7
                            first cycle of its round beat (rounds,
                            round_program)
round_latency_z             the same for the Z type                               8     7
round_latency_data          last data beat to a Z-type round from data (rounds)   16    7
frame_feed_forward          last record to the event after a frame SYNC (records) 12    7
frame_feed_forward_sync     last record to the event after a frame SYNC that      12    7
                            waited through a decoder stall (decoder_stall)
event_late_count            CNT_LATE after the standard round program             0     0
iq_tready_low_outside_reset cycles with s_iq_tready low while rst_n is high       0     0
                            (round_program)
=========================== ===================================================== ===== =========

``make rfs-top-test`` runs the list on the simulator build and ``make RFS_SIM=verilator
rfs-top-test`` on the Verilator build. Every case passes on both. With eight jobs the list takes
19 seconds on the simulator build and 3 seconds on the Verilator build, without the builds. The
longest case is long_timeout. ``make RFS_SIM=verilator rfs-top-perf`` runs round_program with
10,000 rounds (seed 301, 5,751,178 cycles, 960,000 events, 20,000 round beats) in 59 seconds,
build step included, and meets the same round-program targets, with latencies of 7 cycles for
both types.

Coverage
========

``make rfs-coverage`` builds sar_rfs, the checkers, the cover module and the testbench with
Verilator line and user coverage in ``build/rfs_harness/coverage``, runs every case of the
top-level list and merges the data that each case process writes. Lines and branches are counted
in the block's own RTL only, the files rtl/rfs/sar_rfs*.sv without the checkers, their bind
files and the RAM wrapper. Lines and branches must each reach 90%, and every cover point must be
hit at least once. The cover points sit in the same data as the lines, so they are split off
before the line report. The run prints ``cover points: N of M hit`` and lists the points not hit.

========================== ======================== ========
measure                    result                   target
========================== ======================== ========
lines                      664 of 679 (97.8%)       90%
branches                   264 of 272 (97.1%)       90%
cover points               50 of 50 hit             all
========================== ======================== ========

The run took 77 to 98 seconds on eight cores shared with other jobs, most of it the build.

Lines not hit
-------------

======================= ====== ================================================================
file                    lines  reason
======================= ====== ================================================================
sar_rfs_pkg.sv          211 to check_col, plaquette_data and check_data are evaluated when the
                        247    design is elaborated, to build constant check masks, and never
                               run in simulation (14 lines, 6 branches)
sar_rfs_csr_counter.sv  36, 37 saturation of a counter at 0xFFFFFFFF, which needs 2^32 - 1
                               counts. Even CNT_MISSING, which gains at most 338 in a cycle,
                               needs more than 12 million cycles of empty rounds from data, far
                               beyond the time of the list. Counters are read-only, so no case
                               can preset one.
sar_rfs_core.sv         416    the wait counter stopping at all ones. A wait timeout must count
                        (else) through the 32 bits of TIMEOUT, so the stop needs a wait of about
                               2^32 cycles, about 12 hours of the Verilator build. The case
                               long_timeout shows that the count goes past 16 bits.
======================= ====== ================================================================

Cover points
------------

The cover points are SystemVerilog cover properties of the module sar_rfs_cover, which is bound
into sar_rfs. They read only the top-level ports and the interface instances result, events,
pending, cond, frame, sent, ctl, table_win and counters, so no point depends on the inside of a
unit. Every point is sampled on the rising edge of clk and is disabled while rst_n is low, except
the four reset points. A halt point counts the cycle in which the core leaves RUNNING with that
cause. The hits are those of the run above.

=============================== =========================================================== =======
point                           shows                                                       hits
=============================== =========================================================== =======
cp_halt_halt                    HALT leaves RUNNING                                         36
cp_halt_late                    a late EVENT or ROUND halts the core                        7
cp_halt_timeout                 a wait times out                                            13
cp_halt_frame                   a frame wait halts on frame-invalid                         4
cp_halt_illegal                 an illegal instruction halts the core                       14
cp_halt_address                 straight-line code runs past address 4,095                  1
cp_halt_stop                    STOP halts a running core                                   2
cp_drain_long                   DRAINING for more than one cycle                            39,192
cp_stop_draining                STOP ends a drain                                           2
cp_start_apb                    a start by a CTRL write                                     80
cp_start_trig                   a start by trig_in alone                                    1
cp_start_apb_and_trig           a CTRL start and an armed trig_in start in one cycle        1
cp_start_refused                a CTRL write with START gets pslverr while not STOPPED      3
cp_trig_ignored                 armed trig_in while RUNNING or DRAINING                     287
cp_event_every_port             events seen on all 16 ports since reset                     9
cp_event_all_ports_at_once      all 16 ports valid in one cycle                             300
cp_port_full                    a port holds PortDepth events                               38,254
cp_flush_events_held            a flush while events are held                               11
cp_result_at_consume            a result for the qubit that a QUBIT wait consumes           1
                                in the same cycle
cp_group_frame_x                a GROUP condition with the X frame consumed                 1
cp_group_frame_z                a GROUP condition with the Z frame consumed                 2
cp_iq_back_to_back              IQ beats taken in two consecutive cycles                    16,345
cp_iq_drop_disabled             a beat dropped with readout disabled                        6
cp_iq_drop_number               a beat dropped for a qubit number of 337 or more            210
cp_duplicate                    a result overwrites a received one                          13,427
cp_pending_full                 the pending list of a type is full                          59,510
cp_round_complete               a round closes with nothing missing                         106
cp_round_missing                a round closes at its deadline with checks or data missing  552
cp_round_from_data              a ROUND from data enters the pending list                   89
cp_round_final                  a final round beat is taken                                 43
cp_overrun                      a round is dropped on a full queue                          4
cp_round_held_long              a round beat waits on tready for 16 cycles                  40,944
cp_round_queues_busy            beats of both types wait on tready at once                  22,203
cp_record_failed                a failed record is taken                                    18
cp_frame_clear_core             FRAME CLEAR issues                                          33
cp_frame_clear_apb              CTRL.FRAME_CLEAR is written                                 13
cp_record_at_clear              a record is taken in the cycle of a frame clear             2
cp_overrun_at_clear             an overrun in the cycle of a frame clear                    1
cp_frame_current_rise           the frame becomes current                                   69
cp_counter_clear                COUNTER_CLEAR is written                                    2
cp_counter_clear_after_event    COUNTER_CLEAR written in the cycle after an event           1
cp_drop_set_and_cleared         IRQ_STATUS.DROP written 1 in the cycle it is set            1
cp_window_read_wait             a window read completes after its wait state                6
cp_program_window_error         a program window access gets pslverr                        145
cp_table_window_error           a table window access gets pslverr                          131
cp_group_window_error           a group window access gets pslverr                          1
cp_reset_running                rst_n falls while the core is RUNNING                       4
cp_iq_after_reset               an IQ beat taken in the first cycle after reset             2
cp_record_after_reset           a record taken in the first cycle after reset               2
cp_apb_after_reset              an APB setup in the first cycle after reset                 27
=============================== =========================================================== =======

The power-up values of the cover module's own registers are random, so the reset point
cp_reset_running looks at the cycle before a reset only after the first clock edge.

What is not checked
===================

The testbench checks the ports against the model, so a behaviour that the model shares with the
design by mistake shows only where a case checks a value worked out by hand. The following are
not checked by the top-level cases.

* Counter saturation at 0xFFFFFFFF and the stop of the wait counter, for the reasons given under
  Lines not hit.
* prdata bits that the model leaves undefined, which is STATUS.PC while the core runs.
* Timing, synthesis and the netlist. The testbench runs on the RTL only.
* Overruns are reached only with the round sinks held or stalled, and a round closing into a full
  queue in the cycle a beat is taken has no cover point.
* Long runs are checked by rfs-top-perf only, which is not part of rfs-top-test or the coverage.
