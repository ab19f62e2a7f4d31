=========================
Sarissa-BPD formal proofs
=========================

SymbiYosys checks three units of Sarissa-BPD against free stimulus that obeys the contract of the
units around them: ingest with its ring and window queue (sar_bpd_ingest), the sequencer with its
budget and start rules (sar_bpd_seq) and one detector accumulator of the check unit
(sar_bpd_check_node). Every unit keeps the sizes of the package: a ring of 36 rounds of 72
detection bits, a window queue of 4 with one spare entry, windows of 24 rounds that commit 12,
32-bit round indices and stamps, a 16-bit budget, 6-bit T0 and T, a 4-bit LEGS, and detectors of
8 edges with 5-bit magnitudes. No RTL parameter was added for the proofs.

Each unit has a harness in ``formal/bpd`` that instantiates it, drives its inputs from free
choices and holds the properties as immediate assertions, because read_slang takes no
implications or sequences. Every proved task closes by k-induction with bitwuzla. The harnesses
also assert invariants that tie their ghost state to the state of the unit, so that the induction
closes. Each property also runs as a concurrent assertion in the simulator (see Checkers in the
simulator).

``make formal-bpd`` runs every task listed in ``formal/bpd/bpd_formal.mk`` with the time-out given
for it under Tasks, and the checkers in the simulator. The reset is held in the first cycle only.

Ring and window queue
=====================

Contract
--------

The harness sar_bpd_ingest_formal drives the stream slave, and the win, det and free interfaces as
the sequencer, the check unit and the commit unit do.

============== ===============================================================================
input          contract
============== ===============================================================================
s_axis_tvalid, free in every cycle, so a beat can also be withdrawn or changed before it is
s_axis_tdata   taken
win.start      only while the head is valid and no window is in progress, a window being in
               progress from its start until its rounds are freed
free.valid     once for each window in progress, one or more cycles after its start
free.count     the rounds the window commits: 12, R for a final window, and the rounds that a
               closing record reports
free.carry     free
det.req,       free, but never in a start cycle
det.round
============== ===============================================================================

The commit unit frees the rounds one cycle after the end cycle, and the next window starts 8 or
more cycles after it, so the contract covers the block. The check unit makes its first request of
a window four cycles after the start and its last one before the next start, and
sar_bpd_ingest_chk asserts that no request comes in a start cycle.

Model
-----

The harness keeps the runs as the Sequence errors and Windows sections of the Sarissa-BPD
specification define them: whether a run is open, the expected index, the position in the
current window, its first round and the measurement bits of the previous beat. A taken beat is
stored when its index is 0 or the expected index of an open run, and its detection bits are its
measurement bits, xored with those of the previous beat when it continues a run. From the same
rules the harness declares windows, final windows of one round and closing records, and keeps
the declared windows that have not started in its own queue, a closing record ahead of the final
window that the same beat declares. The ring is kept as the number of rounds held and the ring
entry of the oldest. Each declared window holds the place of its window round 0 as an offset
from the oldest round held.

One stored round is watched, chosen freely. The harness keeps its index, its detection bits and
the number of rounds held ahead of it. A free of n rounds releases the watched round when fewer
than n rounds are ahead of it, and otherwise lowers that number by n. Because the choice is free,
the proof holds for every round stored.

Properties
----------

=================== ==========================================================================
assertion           what it states
=================== ==========================================================================
f_stored            a round is stored exactly when the specification stores the beat
f_held              STATUS.ROUNDS equals the rounds stored less the rounds freed, at most 36
f_queued            STATUS.QUEUED equals the windows declared less the windows started, at
                    most 5, so the queue never overflows
f_ready             s_axis_tready is low exactly when 36 rounds are held or 4 or more windows
                    are queued
f_win_valid         the head is valid exactly when a declared window has not started
f_window_head       the head is the oldest declared window that has not started, with its
                    flags, first round, rounds and stamp, and with the ring entry of the oldest
                    round held (after the committed rounds of a window in progress) as its base
f_free_held         a free never releases more rounds than are held
f_det_watched       a request for the window round of the watched round, in the window in
                    progress, returns the detection bits of the watched round two cycles
                    later, xored with the carry in window round 0
f_window_round      while the watched round lies in the window that a request reads, its round
                    index is the first round of that window plus its window round
f_freed_in_window   the free that releases the watched round is that of a window which holds it
=================== ==========================================================================

A started window begins at the oldest round held, so the number of rounds ahead of the watched
round is its window round. With f_window_round, f_det_watched states that the watched round is
returned at its window round in every window that holds it, until the window that commits it
frees it. With f_held and f_freed_in_window it is freed exactly once, by that window. f_ready and
f_queued are the Ring and window queue rule of the specification.

Invariants
----------

================= ============================================================================
invariant         what it states
================= ============================================================================
f_run_state       the unit has a run open exactly when the specification does
f_run             the expected index, the first round, the position, the base entry and the
                  previous measurement of the unit equal those of the run
f_run_shape       the position lies from 1 to 23, the expected index is the first round plus
                  the position, and the open run ends at the newest round held
f_tail            with no window queued, the rounds after those committed by the window in
                  progress belong to the open run, or none are held
f_queue_chain     each queued window begins where the one before it (or the window in
                  progress) ends its commit, is a legal shape and lies within the rounds held,
                  and the last ends where the open run begins
f_write           the write entry is the oldest entry plus the rounds held
f_now             the stamp counter counts the cycles from reset
f_carry           the carry register holds the last carry freed
f_current         the window in progress is a legal shape at offset 0 within the rounds held
f_queue_entry     each queue entry of the unit equals the declared window at its place
f_started         while a window is in progress the unit reads from the oldest entry with the
                  carry taken at its start
f_watched_held    fewer rounds are ahead of the watched round than are held
f_watched_entry   the ring entry of the watched round holds its detection bits
f_det_pending     in the cycle after a request for the watched round, the unit reads with its
                  registered pick the row and carry that f_det_watched expects
f_run_round,      a queued window, the open run and the window in progress that hold the
f_queue_round,    watched round hold it at the place its index gives
f_current_round
================= ============================================================================

The one task that proves all of these by k-induction of depth 2 took 236 s. The proof is
therefore split into five tasks, and each task takes as assumptions only the assertions proved
by the tasks before it, never its own or those of a later task, so the split is sound.

============= ================================================================================
task          proves, taking as assumptions those of the tasks above
============= ================================================================================
prove_count   f_stored, f_held, f_queued, f_ready, f_win_valid, f_free_held, f_run_state,
              f_run, f_run_shape, f_tail, f_write, f_now, f_carry, f_current, f_queue_chain,
              f_watched_held
prove_queue   f_queue_entry, f_window_head, f_started
prove_read    f_watched_entry, f_det_pending, f_det_watched
prove_round   f_run_round, f_queue_round
prove_window  f_window_round, f_current_round, f_freed_in_window (it also takes prove_round)
============= ================================================================================

prove_read and prove_round take prove_count and prove_queue only, and neither takes the other.

The task cover reaches a read of the watched round in a window that holds it after window round
0 (c_watched_read), a read of window round 0 with a carry that is not zero (c_carry_read) and a
queue of 5 (c_queue_full). The task cover_full reaches a full ring (c_ring_full) and a watched
round that is freed after the ring filled (c_freed_after_full). It is built with GUIDED = 1, which
makes every beat continue one run without the final-round flag and starts no window before the
ring is full, because without it the solver spent minutes ruling out every shorter trace.

Sequencer
=========

Contract
--------

The harness sar_bpd_seq_formal drives the win, pass, end and cfg interfaces.

============== ===============================================================================
input          contract
============== ===============================================================================
win            the head stays valid and unchanged until it starts. It holds 1 to 24 rounds,
               24 unless it is final or a closing record, and is never both, as
               f_queue_chain proves of ingest
pass           done, converged and parity free in every cycle
record_full    the record register of the commit unit, full from the second cycle after an
               end until a free choice takes the record
T0, T, LEGS,   change only in the cycle after a start and in the first cycle after reset, with
BUDGET         BUDGET 16 or more and T0, T and LEGS 1 or more
ENABLE         free
============== ===============================================================================

A free pass interface covers every pass result of the check unit, at its contract cycle or not,
so the proof holds whatever the datapath decides.

Properties
----------

The harness counts the age of a window from its start cycle s, as 0 in that cycle, and the
cycles since the previous end, of a window or a closing record.

================= ============================================================================
assertion         what it states
================= ============================================================================
f_budget_bound    a window in progress is at most BUDGET cycles old
f_budget_end      a window of age BUDGET ends in that cycle, so every window ends by s + BUDGET
f_slot_window     a valid slot comes only from cycle s + 1 to the cycle before the end e
f_start_allowed   a start comes only with the head valid, CTRL.ENABLE set, the record register
                  empty, no window in progress and 8 or more cycles after the previous end
f_start_prompt    a window starts in every cycle in which all of these hold
f_closing_ends    a closing record ends in its start cycle with cause sequence and its own
                  descriptor
f_end_window      an end comes only for a window in progress or a closing record at its start
f_busy            STATUS.BUSY is high exactly while a window is in progress
================= ============================================================================

The invariants f_budget_count (the budget counter of the unit is the age plus one), f_drain (the
drain counter is 8 less the cycles since the end), f_issue, f_slot_issue and f_end_busy (an issue
and a pending end only while a window is in progress) close the induction.

The task cover reaches a closing record (c_closing_end, 1), a start exactly 8 cycles after an end
(c_start_after_drain, 9), a converged end (c_converged_end, 12), a legs end (c_legs_end, 12)
and a budget end (c_budget_end, 17).

Check node
==========

Contract
--------

The harness sar_bpd_check_node_formal drives every input of one sar_bpd_check_node, with an
update in any cycle, so back-to-back updates are covered. A port without a message carries the
magnitude 31, sign 0 and decision 0, the ports of one update that carry a message name different
edges, and no edge takes a second message before the row opens again. These are the rules by
which sar_bpd_check feeds the node. The node has no reset, so the first update opens the row.

Properties
----------

The harness follows the row from its opening. It starts from two magnitudes of 31 and puts in
the magnitude of each port with a message, one port at a time, keeping the smallest and the
second smallest. It keeps the xor of the detection bit and every sign, the xor of the detection
bit and every decision, and the magnitude and sign of every edge received.

================ =============================================================================
assertion        what it states
================ =============================================================================
f_order          min1 is never above min2
f_min1, f_min2   min1 and min2 are the smallest and the second smallest magnitude received
                 since the row opened, counted with the two magnitudes of 31 it opens with
f_sign_product   the sign product is the detection bit xored with every sign received
f_parity         the parity is the detection bit xored with every decision received
f_min_edge       when min1 is below min2, min_edge is an edge that received min1
f_signs          the signs hold the sign of every edge received and zero for the others
================ =============================================================================

With f_min_edge, a message formed from the state carries min2 to the edge that holds the smallest
magnitude and min1 to every other edge, as the Check to variable section of the specification
requires. When min1 equals min2, every edge gets the same magnitude. The task cover reaches a tie
below 31 (c_tie, 1) and a row that received all 8 edges with min1 below min2 (c_full_row, 3).

Tasks
=====

=================== ================ ===== ======= ==========================================
task                engine           depth result  checks
=================== ================ ===== ======= ==========================================
sar_bpd_ingest      smtbmc bitwuzla  1     proved  prove_count of Ring and window queue
prove_count
sar_bpd_ingest      smtbmc bitwuzla  1     proved  prove_queue of Ring and window queue
prove_queue
sar_bpd_ingest      smtbmc bitwuzla  1     proved  prove_read of Ring and window queue
prove_read
sar_bpd_ingest      smtbmc bitwuzla  1     proved  prove_round of Ring and window queue
prove_round
sar_bpd_ingest      smtbmc bitwuzla  1     proved  prove_window of Ring and window queue
prove_window
sar_bpd_ingest      smtbmc yices     12    covered c_watched_read (3), c_carry_read (4),
cover                                              c_queue_full (6)
sar_bpd_ingest      smtbmc yices     40    covered c_ring_full (37), c_freed_after_full (38)
cover_full
sar_bpd_seq prove   smtbmc bitwuzla  2     proved  all of Sequencer
sar_bpd_seq cover   smtbmc yices     30    covered as listed in Sequencer
sar_bpd_check_node  smtbmc bitwuzla  2     proved  all of Check node
prove
sar_bpd_check_node  smtbmc yices     8     covered c_tie (1), c_full_row (3)
cover
=================== ================ ===== ======= ==========================================

A cover step counts from reset, which is step 0. The depth of a proved task is the number of
steps in its induction. The ingest cover tasks are run with the assertions removed, which the
proved tasks hold. Run times are wall-clock. They were measured on two cores (taskset) of the
8-core development machine, with the tasks run two at a time, one core each, at a load average of
about 2. The time-out of each task is three times its run time, rounded up to whole minutes.

============================== ======== ========
task                           run time time-out
============================== ======== ========
sar_bpd_ingest prove_count     37 s     120 s
sar_bpd_ingest prove_queue     15 s     60 s
sar_bpd_ingest prove_read      20 s     60 s
sar_bpd_ingest prove_round     53 s     180 s
sar_bpd_ingest prove_window    5 s      60 s
sar_bpd_ingest cover           4 s      60 s
sar_bpd_ingest cover_full      14 s     60 s
sar_bpd_seq prove              1 s      60 s
sar_bpd_seq cover              3 s      60 s
sar_bpd_check_node prove       2 s      60 s
sar_bpd_check_node cover       1 s      60 s
============================== ======== ========

Checkers in the simulator
=========================

Every proof property has a concurrent assertion. The ones that the bound checkers of rtl/bpd/bind
do not hold are in the checker modules sar_bpd_ingest_props and sar_bpd_check_node_props, which
``formal/bpd/sar_bpd_props_bind.sv`` binds to their units. ``formal/bpd/props.f`` lists them for
any testbench that holds sar_bpd. The ingest checker keeps every round held with its index and
detection bits, every declared window and the window in progress, so it checks every detection
request and every start, not only those of a watched round. The node checker is bound to every
accumulator of both banks. ``make formal-sva-bpd`` runs the checkers on the top-level list for
both check types.

=================== ==========================================================================
proof property      concurrent assertion
=================== ==========================================================================
f_stored, f_held    a_rounds_model in sar_bpd_ingest_props, as a round stored against the
                    specification, or not stored, changes the count
f_queued            a_queued_model in sar_bpd_ingest_props
f_ready             a_ready_model in sar_bpd_ingest_props
f_win_valid,        a_window_head in sar_bpd_ingest_props
f_window_head
f_free_held,        a_free_window in sar_bpd_ingest_props (a free comes in a window in
f_freed_in_window   progress, with the rounds that window commits, at most those held)
f_det_watched       a_det_bits in sar_bpd_ingest_props, for every round of the window
f_window_round      a_window_rounds in sar_bpd_ingest_props, for every round of a starting
                    window
f_budget_bound      a_budget_bound in sar_bpd_seq_chk
f_budget_end        a_budget_end in sar_bpd_seq_chk
f_slot_window       a_slot_cycle in sar_bpd_seq_chk, which also fixes the cycle of every slot
f_start_allowed     a_start_allowed in sar_bpd_seq_chk
f_start_prompt      a_start_prompt in sar_bpd_seq_chk
f_closing_ends      a_closing_ends_at_start in sar_bpd_seq_chk
f_end_window        a_end_while_busy in sar_bpd_seq_chk
f_busy              a_busy in sar_bpd_seq_chk
f_order             a_node_order in sar_bpd_check_node_props
f_min1, f_min2      a_node_minima in sar_bpd_check_node_props
f_sign_product,     a_node_signs in sar_bpd_check_node_props
f_signs
f_parity            a_node_parity in sar_bpd_check_node_props
f_min_edge          a_node_min_edge in sar_bpd_check_node_props
=================== ==========================================================================

The node checker also asserts the contract of the node proof on the feed of sar_bpd_check
(a_node_ports).

What the proofs leave out
=========================

* The ingest proof checks whether a run is open, not whether ingest resyncs or waits between
  runs, and it does not check the sequence-error events and counters. Those are checked by the
  simulator against the model and by sar_bpd_ingest_chk.
* The carry that the commit unit hands on and the rounds it frees are free choices under the
  contract. The commit unit's own rules for them are checked by sar_bpd_commit_chk and the
  model.
* The sequencer proof treats the pass results as free, so it proves the budget bound, the start
  rules and the slot window for any datapath. The slot positions, the iteration and leg counts
  and the decision cycle are checked by sar_bpd_seq_chk in the simulator.
* The node proof covers one accumulator. The normalization by alpha, the message formed from the
  stored state and the row store of sar_bpd_check are outside it.
* The ingest proof assumes that no detection request comes in a start cycle. That follows from
  the sequencer proof (no slot is issued from the end cycle on, and the next start comes 8 or more
  cycles after the end) and from the check unit's delay of three cycles from issue to request,
  which no proof covers. sar_bpd_ingest_chk asserts it in simulation (a_det_start).
* The harnesses read internal signals of the units for the invariants. A renamed signal breaks
  the build of the proof, not its meaning.
