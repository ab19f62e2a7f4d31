========================
Sarissa-BPD verification
========================

The top level, sar_bpd, is verified by a C++ testbench that drives every input port and checks
every output port against the reference model bpd::Model in every cycle. The model is written
from the Sarissa-BPD specification and predicts each record with the cycle in which it must become
valid, s_axis_tready in every cycle and every register read. The testbench is built on the
simulator and on Verilator from the same sources and options, once for each check type
(CheckType 0 and 1), so four binaries run the same cases. Every build contains the unit checkers
of the design and the cover module sar_bpd_cover, which is bound to the ports of sar_bpd. The
top-level cases, with their seeds and parameters, are listed in ``dv/tests/cases/bpd_top.list``,
and the long streams in ``dv/tests/cases/bpd_perf.list``.

Testbench
=========

Drivers
-------

Each case owns one bench, which holds the design, the model and the drivers below. A cycle sets
the inputs from the drivers, evaluates the design with clk low, compares the outputs with the
model, reports the transfers of the cycle to the model and then clocks the design.

=============== ==============================================================================
driver          behaviour
=============== ==============================================================================
APB master      one access at a time, a setup cycle and then access cycles until pready, at or
                after the cycle the case asks for, with pprot set to the low bits of the cycle
                number. A case can let the setup phase fall while rst_n is low, so that the
                access phase is the first cycle after reset.
beat source     rounds in order, each offered from its own cycle on and held until taken.
                Before a beat is offered, a gap of 1 to gap_longest cycles (default 4) is
                inserted with chance gaps (default 0.1). The reserved bits 83:72 and 95:85
                carry random values.
record sink     m_axis_tready high with chance ready (default 0.8), low for a stall of up to
                stall_longest cycles (default 300) that starts with chance stall (default
                0.002) in a cycle, held low while or until the case asks, and random while
                rst_n is low
=============== ==============================================================================

Rounds are built as detection events and turned into measurement bits (m[r] = m[r - 1] xor
d[r]). A data error E(q, t) flips the detection events of the three checks of qubit q in round t,
taken from the edge table of the specification, and a measurement error M(c, t) flips those of
check c in rounds t and t + 1.
The random cases draw their errors with the sampler of the model, which flips every data qubit
and every measurement of a round with chance p.

Comparison with the model
-------------------------

In every cycle with rst_n high the bench checks, in this order:

* that a record shown in the previous cycle without m_axis_tready is still valid and unchanged,
  whatever the model says;
* s_axis_tready against Model::tready for the cycle;
* m_axis_tvalid, which must be high exactly from the valid cycle of the record given by
  Model::next_record until the record is taken, with m_axis_tdata bit for bit and m_axis_tlast;
* irq against the model, which is read in the four cycles after each transfer and while an
  interrupt is enabled (irq cannot move otherwise, and the model's counter state costs more to
  read the longer a stream runs without a write);
* in an access phase, pready high, and when the access completes pslverr and, for a read,
  prdata against Model::apb_read.

pslverr of a write is compared with the testbench's own register map, which must agree with the
model's. STATUS bits RESYNC, RUN, BUSY and PENDING are compared only where the model marks them
exact, three cycles or more after their last change. While rst_n is low, s_axis_tready,
m_axis_tvalid, pready and irq must be low, except in the first power-up cycle, which holds the
random start state. The first mismatch ends the case with its cycle, the pin, the expected and the
seen value, and for a record both records field by field.

Every transfer is then reported to the model with its cycle: an APB write, a beat taken, a record
taken, in that order, and Model::reset in every cycle with rst_n low. A report the model cannot
accept, such as a record taken when none is due, ends the case.

Independent checks
------------------

The checks below use the model's decisions and start cycles, but work out everything else from
the transfers the testbench saw, so a fault shared by the model and the design can still show.

* Field rules of every record: a failed record has a zero flip mask, observables, leg and
  iteration and a cause other than 0, a converged record has cause 0, last is set on a final
  window and on a closing record only, and a closing record is failed and not final.
* Window position: the testbench sorts the beats it sent into runs by the rules of ingest (index
  0 starts a run, the next index continues it, the final-round flag ends it, any other beat
  breaks it, and resync drops beats up to a final-round flag or index 0). Each record must name
  the next window of the oldest open run, its first round 12k, and 12 rounds, or R rounds ending
  at the last round of a final run. A closing record must report the rounds 12N + 12 to L. The
  beat that completed the window must be the one the model names.
* Detectors: the testbench forms d[12k + t] of the window from the rounds it sent and xors the
  carry into window round 0. The carry is the decision M(c, 11) of the previous converged window
  of the run that is not final, and zero after a failed window, a final window and a closing
  record.
* Start: the start cycle the model gives must be the first cycle from max(a + 1, e' + 8,
  h' + 1) on in which CTRL.ENABLE is set, with a the cycle of the completing beat and e' and h'
  the end and take cycles of the record before it.
* Timing: with the model's start cycle s and the decoding parameters written before s, taken
  from the bench's own log of writes, the record must be valid in cycle s + nP + 3R + 10 when it
  converged in iteration n (n from leg, iteration, T0 and T), s + NP + 3R + 10 for cause legs,
  s + BUDGET + 2 for cause budget and s + 2 for a closing record, with P = 3 max(R, 6).
* Decisions of a converged window: passed through the graph of the code (bpd_check::
  window_events, written apart from the model), they must reproduce the detectors exactly. The
  flip mask must be the xor of the data decisions of the committed rounds, and the observables
  the parities of the flip mask with the observable masks. The converging decision must fall
  within BUDGET.
* Failed windows: the window is decoded again with the same parameters. For cause budget its
  converging or last decision must fall after s + BUDGET, and for cause legs it must not
  converge and its last decision must fall within the budget.
* Counters: at the end of every case and at the quiet points the cases choose, every register is
  read (and compared with the model), and CNT_WINDOWS, CNT_CONVERGED, CNT_FAILED, CNT_BUDGET,
  CNT_SEQ_ERR, CNT_BEATS, LAT_LAST, LAT_MAX and every histogram bin must equal the values the
  testbench counts from the records, beats and sequence errors since the last reset or CLEAR,
  with the shifts of CTRL in the cycle after the event.

Random start state
------------------

Every register and RAM bit starts at a random value. The builds use ``--x-assign unique
--x-initial unique``, and each case passes ``+sar_ram_random``, ``+verilator+rand+reset+2`` and a
Verilator seed of 1 plus the low 27 bits of its own seed. Reset is held for 6 cycles at power-up
(parameter reset_cycles). The parameter random_init=0 starts every bit at zero instead.

Watchdog
--------

A case fails when it passes 2,000,000 cycles (parameter max_cycles), when any wait of the bench
passes its own bound of cycles, when the design stops on a failed assertion, and when its process
has not ended after 600 seconds of wall time (parameter timeout). Each case runs in a process of
its own, and ``--jobs`` cases run at a time.

Test plan
=========

Every case checks itself: besides the comparison and the independent checks, each one asserts
the outcome it was written for, such as the number of records, the cause of a window or the
cycle of a transfer.

================== ===== ==================== ===============================================
case               seed  parameters           covers
================== ===== ==================== ===============================================
registers          1                          reset value of every register, pslverr on
                                              writes to read-only registers and on accesses
                                              to unmapped offsets (reads return zero),
                                              paddr[1:0] ignored, byte strobes (none, one
                                              byte, a byte without the field), minimums of
                                              BUDGET, T0, T and LEGS after the strobes,
                                              fields that are not listed, W1C and IRQ_ENABLE
                                              with every interrupt cause, a counter read in
                                              its update cycle, a W1C and a CLEAR in the
                                              cycle of a counter update
counters           2                          CNT_*, LAT_* and both histograms under
                                              LAT_SHIFT and ITER_SHIFT of 0, 4 and 1, 9 and
                                              3, 15 and 15, with CLEAR between the runs
single_errors      3     kind=data            one data error of each qubit in a round 12j
                                              (window rounds 0 and 12) and in a round
                                              12j + 11 (window rounds 11 and 23), four on
                                              disjoint checks in a round, two in the last
                                              round of the final window; every window must
                                              converge and the committed flips of all
                                              windows must equal the injected errors
single_errors      4     kind=meas            the same for one measurement error of each check
final_lengths      5                          runs whose final round is 0 to 35: final
                                              windows of every length from 1 to 24, a run of
                                              one round, empty windows, single errors in and
                                              before the last round
iterations         6                          T0 = 3, T = 3, LEGS = 4: an empty window in
                                              iteration 0, convergence later in leg 0, in leg
                                              1, in the last leg and in the first iteration
                                              of a later leg, and failure with cause legs,
                                              each pattern found with the model's decoder
random             101   p=0.001 runs=6       random runs of up to 240 rounds, some broken by
                         rounds=240           the next run (closing records), random gaps and
                                              backpressure
random             102   p=0.003 runs=6       slower record sink
                         rounds=200 ready=0.5
                         stall=0.005
random             103   p=0.01 runs=6        denser errors, more gaps
                         rounds=160 gaps=0.4
                         ready=0.7
queue_behind       7                          a final window queued behind a window that
                                              converges in iteration 17 or later, and behind
                                              the same window ended by a BUDGET of 300
pass_period        8                          back-to-back windows, each record 88 + 72n
                                              cycles after the one before
start_write        9                          an observable mask write and a BUDGET write
                                              completing in the cycle before, in and after
                                              the start cycle of a window, and two writes
                                              before a start
enable             17                         ENABLE clear with four windows queued and
                                              s_axis_tready low, then five (three windows, a
                                              closing record and a window of one round
                                              declared by index 0 with the final-round flag),
                                              the starts on ENABLE, and a started window that
                                              ends with ENABLE clear
budget             10                         BUDGET between the decisions of passes 3 and 4
                                              for a window with a carry: failed record, zero
                                              carry into the final window after it, then the
                                              same run converging with its carry
sequence           11                         a skipped index after window 0, index 0
                                              breaking a run, a breaking beat with the
                                              final-round flag, a beat other than index 0
                                              between runs, index 0 with the final-round flag
                                              breaking a run, a break right after window 1,
                                              the closing records and resync in each case
resync             12                         beats of a run dropped after reset up to its
                                              final-round flag, a resync started between runs
rewrite            13                         every decoding parameter, the strength table and
                                              observable masks rewritten at random while
                                              rounds stream
ring_full          14                         m_axis_tready held low for 8,000 cycles: the ring
                                              fills, s_axis_tready falls, no beat or record is
                                              lost
reset_mid_stream   15    reset_low=3          reset with a window decoding, a beat of index 30
                         state=busy           and an APB read in the first cycle after reset,
                                              the rest of the run dropped, then a new run
reset_mid_stream   16    reset_low=1          reset with a record waiting and a window queued,
                         state=record         a beat of index 0 in the first cycle after reset
                         first_index=0        starting a run
long_count         18                         70,000 beats dropped while resyncing, which take
                                              CNT_BEATS past 2^16, then a run
end_to_start       51                         a final window of 4 rounds that converges in
                                              iteration 0 with the ring full, and full windows
                                              under a BUDGET of 16, each followed by a window
                                              that starts exactly 8 cycles after its end
================== ===== ==================== ===============================================

The long cases of ``dv/tests/cases/bpd_perf.list`` each send one run of 24,012 rounds (2,000
windows) at one round every 575 cycles, with the record sink always ready.

====== ===== ===================================== ==========================================
case   seed  parameters                            covers
====== ===== ===================================== ==========================================
stream 301   p=0.001 latency_limit=2300            no lost round, no budget failure, failed
                                                   fraction, 99.9th percentile latency, pass
                                                   period
stream 302   p=0.003                               the same without a latency limit
stream 303   p=0.01 budget_free=0                  every window matches the model or is
                                                   failed, failed fraction
====== ===== ===================================== ==========================================

Targets
=======

A target is printed as a line ``target NAME: measured M, limit L``, and a missed target fails its
case. A figure that the specification gives no limit for is printed as ``target NAME: measured M,
no limit given, reported``.

======================== ================================================== ====== ============
target                   measured as                                        limit  measured
======================== ================================================== ====== ============
pass_period_full_window  (v(k) - v(k - 1) - 88) / n for windows k queued    72     72, 72
                         behind the one before, with v the valid cycle
                         (pass_period)
p0.1%_lost_rounds        beats not taken before the next one is due         0      0, 0
p0.1%_budget_failures    records with cause budget                          0      0, 0
p0.1%_latency_p99.9      99.9th percentile of h - a over the window         2,300  443, 371
                         records
p0.1%_pass_period        (v - a - 83) / n for full windows that start in    72     72, 72
                         the cycle after their last beat
p0.1%_failed_fraction    failed records over all records                    none   0, 0
p0.3%_lost_rounds        as at 0.1%                                         0      0, 0
p0.3%_budget_failures    as at 0.1%                                         0      0, 0
p0.3%_latency_p99.9      as at 0.1%                                         none   2,891, 3,251
p0.3%_pass_period        as at 0.1%                                         72     72, 72
p0.3%_failed_fraction    as at 0.1%                                         none   0, 0
p1%_lost_rounds          as at 0.1%                                         0      0, 0
p1%_latency_p99.9        as at 0.1%                                         none   5,195, 5,195
p1%_pass_period          as at 0.1%                                         72     72, 72
p1%_failed_fraction      as at 0.1%                                         none   0.004, 0.0135
======================== ================================================== ====== ============

The measured values are those of ``make -j2 BPD_SIM=verilator BPD_JOBS=3 bpd-top-perf`` on the RTL
of commit c1123b1, for check types 0 and 1 in that order. Each stream is 13.8 million cycles long,
and the six streams of both types ran side by side in 25 minutes on a shared machine, builds
excluded.

Running
=======

==================================== =======================================================
command                              runs
==================================== =======================================================
make bpd-top-build                   the four binaries
make bpd-top-test                    the top-level list on both check types, simulator builds
make BPD_SIM=verilator bpd-top-test  the same on the Verilator builds
make bpd-top-perf                    the long streams (not part of CI)
make bpd-coverage                    the top-level list on a Verilator build of each check type
                                     with line and user coverage, and their merge
make bpd-top-dry                     the list with a second copy of the model in place of the
                                     design, C++ only
==================================== =======================================================

Every case passes on both builds and both check types. With two jobs the list of one check type
(about 380,000 cycles) takes about 12 seconds on the Verilator build and 80 seconds on the simulator
build, builds excluded. A Verilator build takes 3 to 7 minutes with two jobs, a simulator build
under a minute.

BPD_TYPES selects the check types (default ``0 1``), BPD_ONLY a regular expression of case
names, BPD_ARGS words added to every case (``KEY=VALUE`` or a plusarg) and BPD_JOBS the cases
run at once. One case runs as ``sim --test NAME --seed N KEY=VALUE ...``, and ``trace=1`` prints
the pins of every cycle. Every target prints ``[pass]`` or ``[FAIL]`` lines for each check
type.

Coverage
========

``make bpd-coverage`` measures both check types. For each type, the target bpd-coverage-0 or
bpd-coverage-1 builds sar_bpd with the checkers, the cover module and the testbench with
Verilator line and user coverage in ``build/bpd_harness/coverage/type_0`` or ``type_1``, runs
every case of the top-level list and merges the data that each case process writes. The two
targets share no files and run in parallel under ``make -j``. bpd-coverage then merges the data
of both types in ``build/bpd_harness/coverage/merged``. The folders follow BPD_BUILD, and
BPD_COVERAGE_TYPES selects the types (default ``0 1``).

Lines and branches are counted in the block's own RTL only, the files rtl/bpd/sar_bpd*.sv without
the checkers, their bind files and the RAM wrapper. Lines and branches must each reach 90%, and
every cover point must be hit at least once. The cover points are split off before the line
report, and each report prints ``cover points: N of M hit`` with the points not hit.

Each check type must meet the targets on its own, because the two types are built and delivered
as separate designs (sar_bpd_x and sar_bpd_z), and a merge could hide a line or a cover point that
only the cases of one type reach. The merge is held to the same targets and reported as well,
which it passes whenever both types pass. Verilator names sar_bpd_check apart in each build
(sar_bpd_check__C0 and sar_bpd_check__C1) because its parameters depend on the check type, so the
merge drops that suffix and a line of both types is counted once. Every check prints one
``[pass]`` or ``[FAIL]`` line, ``bpd coverage, check type N`` for each type and ``bpd coverage,
check types 0 1 merged`` for the merge, and a failed build prints ``[FAIL] bpd coverage build,
check type N``.

============== ================== ================== ================== ======
measure        check type 0       check type 1       merged             target
============== ================== ================== ================== ======
lines          951 of 951 (100%)  951 of 951 (100%)  951 of 951 (100%)  90%
branches       457 of 457 (100%)  457 of 457 (100%)  457 of 457 (100%)  90%
cover points   53 of 53 hit       53 of 53 hit       53 of 53 hit       all
============== ================== ================== ================== ======

The figures are those of ``make ci`` in ``.ci/run`` on the RTL of commit c1123b1, in which the 22
cases of the list passed on both types. An earlier run of ``make -j2 BPD_JOBS=2 bpd-coverage``
took 32 minutes on three cores shared with other jobs. The two
builds ran side by side and took 30 and 31 minutes, and the list took 44 seconds on check type 1
and 36 seconds on check type 0. Two behaviours of the specification that no case reaches are
the saturation of a counter at 0xFFFFFFFF, which needs 2^32 events, and a run that continues from
index 0xFFFFFFFF to 0, which needs 2^32 rounds.

Cover points
------------

The cover points are cover properties of the module sar_bpd_cover, bound into sar_bpd. They read
the top-level ports only. Facts that the ports do not show (a full ring, a full queue, a nonzero
carry, a parameter write in the start cycle of a window or next to it) are raised by the
testbench, which knows them from the model, and handed to the cover module through the DPI
function sar_bpd_cover_flags, sampled on every rising edge. Every point is disabled while rst_n
is low, except the three reset points.

======================== ===================================================================
point                    shows
======================== ===================================================================
cp_leg_first             a record converged in leg 0
cp_leg_second            a record converged in leg 1
cp_leg_last              a record converged in the last leg, LEGS as last written and above 2
cp_iteration_first       a record converged in iteration 0 of leg 0
cp_iteration_later       a record converged in an iteration other than the first of its leg
cp_iteration_leg_start   a record converged in the first iteration of a later leg
cp_final_rounds_1 to 24  a final window of 1 to 24 rounds (24 points)
cp_cause_legs            a failed record with cause legs
cp_cause_budget          a failed record with cause budget
cp_cause_sequence        a closing record
cp_final_failed          a failed final window
cp_carry_nonzero         a converged window hands on a nonzero carry
cp_beat_back_to_back     beats taken in two consecutive cycles
cp_beat_final_flag       a beat with the final-round flag taken
cp_beat_wait             a beat waits on s_axis_tready
cp_record_wait           a record waits on m_axis_tready
cp_ring_full             the ring holds 36 rounds
cp_queue_full            4 or more declared windows wait to start
cp_queue_five            5 declared windows wait to start
cp_record_last           a record with m_axis_tlast taken
cp_write_in_start        a write completes in the start cycle of a window
cp_write_before_start    a write completes in the cycle before a start
cp_write_after_start     a write completes in the cycle after a start
cp_apb_error             an access completes with pslverr
cp_counter_clear         CTRL.CLEAR is written
cp_irq_clear             IRQ_STATUS is written with a bit set
cp_irq_rise              irq rises
cp_reset_record_waiting  rst_n falls while a record is valid
cp_beat_after_reset      a beat is taken in the first cycle after reset
cp_apb_after_reset       an access phase in the first cycle after reset
======================== ===================================================================

The power-up values of the cover module's own registers are random, so cp_reset_record_waiting
looks at the cycle before a reset only after the first clock edge.

What is not checked
===================

* Counter saturation at 0xFFFFFFFF, which needs 2^32 events, and latencies past 2^32 cycles.
* The exact cycles of STATUS.RESYNC, RUN, BUSY and PENDING within three cycles of a change.
* The decoder's values inside a window (messages, marginals). Only the decisions of the
  converging iteration are checked through the graph, and failed windows through the model's
  decoder.
* Histogram bins when CTRL is written within a cycle of a record being taken, where the bench
  takes the shifts of the cycle after the event.
* Timing and synthesis. The top-level testbench runs on the RTL, and six of its cases also run on
  the synthesized and the routed netlist of each check type (``gate-test-sar_bpd_x`` and
  ``gate-test-sar_bpd_z``), without the checkers and the cover module.
* The long streams run in bpd-top-perf only, which is not part of bpd-top-test or the coverage.
