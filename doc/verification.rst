========================
Sarissa-UFD verification
========================

The top level, sar_ufd, is verified by a C++ testbench that drives its three ports. A stream
source sends rounds, a sink takes records with programmable stalls, and an APB master reads and
writes the registers. Every record is checked against the reference model, and the registers are
checked against the counts that the testbench keeps. The top-level tests, with their seeds and
parameters, are listed in ``dv/tests/cases/top.list``, and the performance runs in
``dv/tests/cases/perf.list``. Among the tests, edge_store_lanes sends two runs whose first windows
have store bounds of 1,013 and 1,053, on either side of the 1,024 entries of the boundary-edge
store.

The testbench is built on the simulator and on Verilator from the same sources and options. The
performance runs use the same two builds, and the coverage run uses a third build of the same
sources. Every build contains the cover module sar_cover, the correction monitor sar_corr_mon and
the unit checkers below, which ``rtl/sar_ufd_chk.f`` gathers from the file lists of the units. A
failed assertion of a checker stops the test in its cycle, and the test fails.

========================= ================================================================
file list                 checkers
========================= ================================================================
rtl/sar_stream_chk.f      sar_ingest_chk, sar_ingest_extract_chk, sar_seq_chk, sar_csr_chk,
                          sar_csr_counter_chk
rtl/sar_graph_chk.f       sar_graph_chk
rtl/sar_grow_chk.f        sar_grow_chk, sar_grow_lane_chk, sar_grow_walk_chk
rtl/sar_uf_chk.f          sar_uf_chk, sar_uf_bank_chk, sar_uf_buffer_chk
rtl/sar_peel_chk.f        sar_peel_chk, sar_peel_ctx_chk, sar_peel_query_chk, sar_commit_chk
========================= ================================================================

The unit testbenches bind the same checkers to their units.

Coverage
========

``make coverage`` builds sar_ufd, the checkers and the testbench with Verilator line and user
coverage, runs the top-level list and merges the data of every test. Verilator instruments the
checkers as well, so every file in ``rtl/bind`` (the checkers and their bind files) is left out of
the line and branch counts by its path. The counts hold the design, the RAM wrapper with the
macros' simulation model, and the correction monitor sar_corr_mon (19 lines, 16 branches). Line
and branch coverage must each reach 90%, and every cover point must be hit at least once. A
coverage file that cannot be read, a count with no line of the design, or a cover point missing
from the data fails the check.

Cover points
============

The cover points are SystemVerilog cover properties of the module sar_cover, which is bound into
sar_ufd. They read only the ports and the interface instances ctrl, win, csr and carry, so no
point depends on the inside of a unit. Every point is sampled on the rising edge of clk and is
disabled while rst_n is low, except the two reset points. A record counts when the master
transfers it.

The timestamp queue is held inside sar_seq, so sar_cover follows its depth from the pushes
(win.last_round_seen) and the pops (csr.lat_valid). Cause defect store has no point, because a
window of more than 512 defects fills the boundary-edge store first and reports cause edge store.

=========================== ===================================================== ==========
point                       shows                                                 hits
=========================== ===================================================== ==========
cp_phase_seed               phase SEED entered                                    3,520
cp_phase_grow               phase GROW entered                                    3,247
cp_phase_peel               phase PEEL entered                                    3,070
cp_phase_commit             phase COMMIT entered                                  3,504
cp_phase_wait               phase WAIT entered                                    35
cp_phase_clear              phase CLEAR entered                                   3,437
cp_abort_seed               abort in phase SEED                                   203
cp_abort_grow               abort in phase GROW                                   169
cp_abort_peel               abort in phase PEEL                                   17
cp_fail_budget              failed record with cause budget                       144
cp_fail_edge                failed record with cause edge store                   220
cp_fail_peel                failed record with cause peel stack                   2
cp_fail_sequence            closing record with cause sequence                    88
cp_final_first_1            final window 0 of 1 round                             34
cp_final_first_26           final window 0 of 26 rounds                           2
cp_final_later_14           final window after window 0, 14 rounds                7
cp_final_later_26           final window after window 0, 26 rounds                57
cp_closing_opened           closing window opened as such                         67
cp_closing_converted        open unready window turned into the closing window    22
                            (win.seq_close)
cp_carry_sent               carry mask with at least one bit set                  612
cp_beat_held                beat offered while s_axis_tready is low               3,105,278
cp_master_stalled_full      record waiting on the master with two records queued  579,398
cp_beats_back_to_back       beats taken in two consecutive cycles                 39,786
cp_apb_error                APB access completed with pslverr                     16
cp_write_weights            write to WEIGHTS with a byte strobe set               55
cp_write_budget             write to BUDGET with a byte strobe set                58
cp_apply_weights            opening that applies a pending weight table           27
cp_stamps_full              six entries in the timestamp queue                    5,026
cp_latency_over_target      record taken with a latency above 2,300 cycles        709
cp_reset_record_waiting     rst_n falls while a record waits on the master        3
cp_beat_after_reset         beat taken in the first cycle after reset             46
=========================== ===================================================== ==========

The final-window points count healthy records only. A window is taken as window 0 when its first
round index is 0.

Results
=======

========================== ======================== ========
measure                    result                   target
========================== ======================== ========
lines                      2,571 of 2,607 (98.6%)   90%
branches                   1,383 of 1,401 (98.7%)   90%
cover points               31 of 31 hit             all
========================== ======================== ========

These figures come from ``make top-coverage`` with three jobs on the RTL of commit 73fc65c, on
eight cores that other simulations shared, in 17 minutes.

Growth testbench
================

``make unit-grow`` runs the testbench tb_grow, which drives sar_grow alone. Behavioural stand-ins
serve the root table and the edge state with random stalls and latencies, and a reference of the
specification's growth rule runs every window. A window that grows to the end must match the
reference in every grown edge and in the partition. ``make unit-core`` runs the same windows with
sar_graph and sar_uf in place of the stand-ins.

A window that raises fail_edge must have a store bound above 1,024 entries, as the specification's
Which failures a model can predict defines it, and a window that the same section requires to fail
must raise it. Two directed windows of 26 rounds with an open top hold the store near full, one
with 41 defects and the weight table 0xB00A00E2 (store bound 1,013) and one with 34 defects and
0x52ED9321 (store bound 1,053). Six more windows are drawn on a seed of their own, so that every
run holds the same ones. Three have flat weights and three random weights, and each has a store
bound from 960 to 1,024.

Root-table testbench
====================

``make unit-uf`` runs the testbench tb_uf, which drives sar_uf alone through its two lane
interfaces and its window control and checks every response against a model of the root table.
Besides random rounds and the directed hazards of the design review, three cases aim at the
forwarding of in-flight unions. A ladder of staggered unites runs each unite through the loser or
the winner of the one before and peels the latest losers as soon as the phase allows. A turnover
case unites many distinct roots and comes back to roots whose buffer entries have been given up.
A hot-set case of 48 windows sends requests from every lane in every cycle on four to eight
vertices, ends each window normally or by an abort in SEED, GROW or PEEL, and reads every vertex
back as a singleton after the clear.

The testbench counts at the ports how often each hazard is met and prints the counts at the end.
With seed 1, in 13,820 cycles, a commit follows on the winner of the union just before in 931
cycles and through its loser in 139, a loser is peeled while its record is in the buffer in 123,
a commit finds its root's entry given up lately in 527, and an abort comes with commits open in 37.
Two hazards are never met: every buffer entry dirty (at most 9 of 12, since write-backs become
urgent below 6 clean entries) and a clear with dirty entries (uf_idle is low while an entry is
dirty).

Eight faults were planted by hand in copies of the commit stage, the slots and the buffer, as
deliberate test bugs outside the mutant table, and each copy ran ``make unit-uf`` and the top-level
list. Six were caught by both, by the buffer checker's a_hit_a_exact, a_hit_b_exact,
a_first_placed or a_second_placed, by the model, or by the cycle watchdog. Two passed. Loading the
commit's choice register in every cycle changes only values that no port reads while the commit is
idle, and a miter of the two commit stages from reset proved them equal at the ports. Ignoring the
loser part of root a's entry in the buffer's decision whether a record is new matters only when a
peel update commits in the cycle after a union that linked its vertex, and the clients never send
a unite in PEEL. A copy of tb_uf that sends such unites on the peel lanes caught it with
a_one_entry_a_vertex, and this case is not in the testbench because it lies outside the contract.

Gate-level simulation
=====================

Two release checks simulate the synthesized netlist of sar_ufd, in which the eight units are kept
as modules with their RTL ports. They run outside CI, after ``make synth``, on
``build/synth/sar_ufd/units/sar_ufd.v``, and a missing netlist fails them. Both use the kit's
regular-threshold cell models without timing and the macros' simulation models.

``make gate-sim`` runs the testbench ``dv/gate/tb_gate.sv`` in four states, so that every
register of the netlist starts unknown. It holds rst_n low for 8 cycles and, from the first cycle
after reset, fails on any unknown value of s_axis_tready, m_axis_tvalid, m_axis_tlast, pready or
pslverr. It then reads the ID register, sends four runs of 40 rounds with the final flag on round
39, and compares the 12 records with values worked out by hand from the specification.

``make gate-test`` builds the C++ testbench of the top level on the netlist and runs the cases of
``dv/tests/cases/gate.list``. This build has two states only. Every register, cell output and
unknown macro read starts at a value drawn from the seed of the case, and the macros' contents are
filled at random (``+sar_ram_random``). The scoreboard checks every record against the reference
model, and the registers are read back at the end of the traffic. The netlist has no interface
instances, so the module sar_corr_mon_gate fills instances of corr, carry and ctrl from the ports
of sar_peel, sar_commit and sar_seq and passes them to sar_corr_mon. The incidence, recompute and
carry checks then run on every window, as they do on the RTL. Neither the checkers nor the cover
module is bound.

========== ==== ========================================================================
case       seed parameters
========== ==== ========================================================================
random     501  p=0.003, 12 windows, source gaps 0.1, sink ready 0.5, sink stalls of
                1,000 cycles at 0.0002 a cycle, random macro contents
========== ==== ========================================================================

The results below were measured on the netlist that ``make synth`` writes for this release. A
build with a planted fault, in which the monitor missed every
correction edge whose lowest edge-reference bit was set, failed the incidence, recompute and carry
checks in its first window.

========================== ========= ===================================================
check                      wall time result
========================== ========= ===================================================
gate-sim                   9 s       passes, every control output known from the first
                                     cycle after reset, the 12 records match
gate-test, build           33 s      four jobs, about 1.7 GB at its peak
gate-test, random 501      202 s     passes, 20,470 cycles, 169 beats, 12 records,
                                     12 windows checked, 371 correction edges
========================== ========= ===================================================

The netlist runs at about 110 cycles a second on a shared machine, so every window of this case
takes about 15 seconds.
