=========================
Sarissa-RFS formal proofs
=========================

SymbiYosys checks three units of Sarissa-RFS against free stimulus that obeys the contract of the
units around them: the event queues (sar_rfs_event), round assembly with its round queues
(sar_rfs_round) and the core with its cursor distance (sar_rfs_core). Every unit keeps the sizes of
the package: 16 ports of 8 entries, 16-bit event times and deadlines, a horizon of 16,384 cycles, 4
pending ROUNDs and 16 closed rounds per type, 84 checks per type and 169 data qubits. No RTL
parameter was added for the proofs.

Each unit has a harness in ``formal/rfs`` that instantiates it, drives its inputs from free
choices and holds the properties as immediate assertions, because read_slang takes no
implications or sequences. A proved task closes by k-induction (smtbmc) or by property-directed
reachability (abc pdr). Where k-induction is used, the harness also asserts invariants that tie
its ghost state to the state of the unit, so that the induction closes. These invariants are
proved with the properties or in a task of their own. Each property also runs as a concurrent assertion in the
simulator (see Checkers in the simulator).

``make formal-rfs`` runs every task listed in ``formal/rfs/rfs_formal.mk`` with the time-out given
for it under Tasks. The reset is held in the first cycle only.

Event queues
============

Contract
--------

The harness sar_rfs_event_formal drives the queue side of the evq interface as the core does.

============== ===============================================================================
input          contract
============== ===============================================================================
push, port     a push only when full[port] is low and flush is low, and only to ports below
               PUSH_PORTS
event_time     at least Lead (4) and at most Horizon (16,384) cycles after the timer, and
               strictly later than the last time pushed to the same port while that port still
               has an event that has not left, by at most Horizon
timer          counts by one in every cycle in which an event is pushed or has not left, and is
               free in every other cycle, which covers a stopped core and a new start
flush          free
mask, code     free
============== ===============================================================================

Properties
----------

An event leaves when ev_valid of its port is high. The harness counts, for every port, the
events pushed that have not left, and follows a freely chosen watched event. For the watched
event it keeps the port, time, mask and code, and counts the events of the same port ahead of it.
Because the choice is free, the proof holds for every event pushed. A second watched event, chosen
while the first is watched, is used only by the cover task, which shows two events of one port
leaving in turn.

========================== ===================================================================
assertion                  what it states
========================== ===================================================================
f_leaves_at_time_first     the watched event leaves in the cycle whose timer value is its time,
                           as the first of the events of its port that have not left
f_leaves_as_pushed_first   when the watched event leaves, the port shows its own mask and code
                           and the timer equals its time
f_no_stray                 no port shows an event when every event pushed to it has left, so
                           no event leaves twice and none appears unpushed
f_flush_discards           no event leaves in the cycle after a flush
f_full                     full[p] is high exactly when port p holds 8 events that have not
                           left and are not on the port
f_empty                    empty is high exactly when no port holds such an event
f_events_counted           the event count of the counters equals the number of ports with
                           ev_valid high
f_idle_zero                mask and code are zero on every port whose ev_valid is low
========================== ===================================================================

Together, f_leaves_at_time_first, f_leaves_as_pushed_first and f_no_stray state that every event
pushed leaves exactly once, at its time, with its own mask and code, and in push order. A flush
clears the counts and the watched event, so an event that has not left by the flush cycle never
leaves, and one on its port in the flush cycle has already left. This is the flush rule of the
Halts section of the Sarissa-RFS specification.

Invariants
----------

The induction needs invariants that tie the ghost counts to the queue. They refer to the entry
arrays, the pointers and the push stage of sar_rfs_event, which holds a pushed event for one
cycle before it is written to its port.

================ =============================================================================
invariant        what it states
================ =============================================================================
f_queued         the events of a port that have not left are those held, the one in the push
                 stage and the one on the port
f_pointers       tail minus head equals the count, and a port holds at most 8 events with the
                 staged one
f_order          the held events of a port lie 1 to Horizon cycles ahead of the timer, in
                 strictly increasing time from the head
f_stage_lead     a staged event lies at least Lead - 1 cycles ahead
f_last           the last time pushed to a port is the time of its newest held event
f_last_shown     with nothing held, the last time pushed is the timer of the event on the port
f_unused         the ports that are never pushed hold nothing
f_first_place    the watched event is behind fewer events than its port has not yet released
f_first_entry    the entry or stage at the watched event's place holds its time, mask and code
================ =============================================================================

The ordering invariants are proved in the task prove_order. The task prove_watched takes them as
assumptions, because with them as obligations its induction did not finish within 10 minutes.
This is sound because prove_order assumes nothing from prove_watched.

Round assembly
==============

Contract
--------

The harness sar_rfs_round_formal drives the result and pend interfaces and both round masters.

============== ===============================================================================
input          contract
============== ===============================================================================
result         free, with a qubit number below 337
push, types    a push only with at least one type and room in every selected type, never with
               start or flush, and only between a start and the next flush
deadline       at least Lead and at most Horizon cycles after the timer, and not earlier than
               the last deadline pushed to the same type while that type has a ROUND pending,
               as the time cursor never decreases
start          only while no ROUND is pending, and never with a flush
timer          counts by one in every cycle in which a ROUND is pushed or pending, and is free
               otherwise
flush, tready  free
============== ===============================================================================

Properties
----------

The harness watches one qubit, chosen freely at reset among all 337, and remembers the bit of
its last result that has not yet landed. For a check it compares the next round of its type that
closes from checks, and for a data qubit the next round that closes from data in either type. It
also follows one freely chosen ROUND through the pending list of each type it selects.

===================== ========================================================================
assertion             what it states
===================== ========================================================================
f_result_lands        at the first close after a result, the round holds the watched qubit as
                      received and with the result's bit
f_lands_once          at every later close without a new result, the qubit is not received
f_previous_kept       a check not received takes the bit of the previous round of the run
f_duplicate_counted   a second result before the close is counted as a duplicate
f_closes_by_deadline  the watched ROUND closes in every type it selects no later than the cycle
                      whose timer value is its deadline plus 3 (PendingDepth - 1)
f_no_stray_close      no type closes with no ROUND pending
f_room, f_idle        room and idle follow the pending ROUNDs exactly
===================== ========================================================================

A round from data leaves the received mask of its type as it is, so a check result waits for the
next round from checks. A start clears the open rounds, and a result of the start cycle lands in
the new one. The bound of 3 cycles is reached: the cover c_closes_at_bound shows a ROUND that
closes 3 cycles past its deadline behind three ROUNDs of the same deadline.

The invariants f_queued, f_list, f_last, f_watched_place, f_open_round and f_previous state that
the pending list of each type holds the pending ROUNDs in deadline order, with entry i at most
3 - i cycles past its deadline, and that the open round holds the watched result.

Round queues
============

Contract
--------

The harness sar_rfs_round_queue_formal drives every input of sar_rfs_round from free choices,
tready of both masters included, and holds no contract apart from the reset. The queues see the
unit only through its closes, and their properties hold for any sequence of closes. The round
that a close writes is the unit's own: the round signal of the type, the final flag of the head
and the index register. Its bits are the subject of Round assembly.

Properties
----------

For each type the harness counts the rounds held, which are the rounds closed into the queue and
not yet taken. It keeps the index of the run, which a start clears, a final round clears at its
close, and every other close advances, a dropped round included. A close while 16 rounds are held
is a drop. At a close that is not a drop, a free choice can watch the round. The harness then
keeps its beat (index, final flag and bits) and the number of rounds held ahead of it, which is
the number held at the close less a beat taken in the same cycle. Every beat taken lowers that
number by one, and the beat taken while it is zero is the watched round leaving.

=================== ==========================================================================
assertion           what it states
=================== ==========================================================================
f_drop_full         a closing round is dropped, and flagged as an overrun, exactly when 16
                    rounds are held in its close cycle, also when a beat is taken in that cycle
f_valid_held        tvalid is high exactly when a round is held
f_watched_head      from the cycle after its close, whenever no round is ahead of it, the
                    watched round is on the master with its index, final flag and bits and
                    with the reserved bits zero, and it stays there until it is taken
=================== ==========================================================================

Because the choice is free, every round closed into a queue is watched in some trace. A round
with h rounds ahead of it leaves with beat h + 1 taken after its close, so it leaves exactly once,
and a round closed later stands behind it and leaves later. With f_drop_full and f_valid_held this
states that every closed round that is not dropped leaves its master exactly once, in close order,
with its index, and that no beat appears without a round.

The invariants f_held (the count of the queue equals the rounds held, at most 16), f_index (the
index register equals the index of the run) and f_watched_place (fewer rounds are ahead of the
watched round than are held, and the queue entry at its place holds its beat) close the induction.

``make formal-sar_rfs_round_queue_prove`` proves the properties and invariants at the package
size, two queues of 16 rounds of 117 bits, by k-induction of depth 2 with bitwuzla.
``make formal-sar_rfs_round_queue_cover`` reaches a full queue (c_full), a drop in a cycle in
which a beat is taken (c_drop_at_take) and a watched round that leaves after the queue filled
behind it (c_leaves_after_full), for both types.

Core
====

Contract
--------

The harness sar_rfs_core_formal drives every input of sar_rfs_core from free choices: start,
stop, arm, entry, TIMEOUT and clear_errors of the registers, trig_in, full and empty of the event
queues, room and idle of the pending lists, ready and value of the condition, and current and
invalid of the frame. The program window requests only while the core is STOPPED.

The program memory is not modelled. The proofs read an empty model of the RAM macro of the
program, so the read data of every fetch is free and every instruction stream, legal or not, is
checked, and no program has to be written through the window before a start.

Properties
----------

A wait is the head instruction while the core is RUNNING, the head is a BRANCH with a QUBIT or
GROUP condition or a SYNC, and it is neither illegal nor past the end of the program. The
harness counts the cycles of the wait before the current one.

================== ===========================================================================
assertion          what it states
================== ===========================================================================
f_wait_bound       with TIMEOUT = N not zero, a wait in its cycle E + N halts with cause
                   timeout, unless a stop acts in that cycle, so a wait ends within N cycles
f_timeout_due      a timeout halt comes only in cycle E + N or later of a wait
f_head_at_earliest the head is valid in its earliest issue cycle E while the core is RUNNING:
                   the cycle after an issue, the third after a taken BRANCH or LOOP, and the
                   second after a start, or the third when the start meets a window access
f_one_effect       at most one of an event push, a ROUND push, a consume and a FRAME CLEAR
                   in a cycle
f_effect_issued    each of those comes only with an issue
f_issue_running    an issue only while the core is RUNNING and no stop acts
f_stopped_quiet    no issue, effect or halt while the core is STOPPED
f_wait_count       the cycle count of the harness equals the count of the core during a wait
================== ===========================================================================

The issue signal is one bit, so at most one instruction issues in a cycle. f_head_at_earliest
makes the cycles counted by f_wait_bound start at E as the specification defines it.

Cursor distance
===============

Contract
--------

The harness sar_rfs_core_cursor_formal drives sar_rfs_core as the core harness does, with every
input free, the program window open only while the core is STOPPED and the program words free.

Properties
----------

The harness keeps the cursor and the timer as 49-bit numbers. A start sets both to 0, and the
timer counts in every cycle in which the core is not STOPPED. An issue adds the delay of the
instruction to the cursor, bits 31:0 of the word for a WAIT and bits 15:0 otherwise, or sets the
cursor to the timer plus Lead when an asap EVENT or ROUND is adjusted. With 49 bits, cursor minus
timer stays exact where the 48-bit timer wraps. The split registers read as one number are the
upper part, the lower part and the low part side by side, plus the carry times 2^16.

================ =============================================================================
assertion        what it states
================ =============================================================================
f_distance       the split registers read as one number equal cursor minus timer in 49 bits
f_cursor_low     the cursor register holds bits 15:0 of the cursor
f_timer_low      the timer register holds bits 47:0 of the timer
f_compare_exact  while the head is valid, early is high exactly when cursor plus the 16-bit
                 delay is less than timer plus Lead, and beyond exactly when it is more than
                 Horizon ahead of the timer, unless cursor minus timer lies within 2^16 of its
                 wrap at 2^48 or -2^48
================ =============================================================================

Early and beyond are the only readings of the distance in the issue decision. Beyond is the horizon
stall, early without the asap flag is the late rule, and early with it adjusts the time of an EVENT
or ROUND to the timer plus Lead. With f_distance and f_compare_exact the cursor follows the Time
cursor and delay section of the Sarissa-RFS specification, max(cursor + delay, timer(c) + Lead)
included.

The invariants f_carry (the carry is never -2), f_neighbours (the two neighbours of the upper part
are the upper part plus and minus one) and f_decoded (every instruction held by the fetch queue
equals the decode of its own word) close the induction. The exclusion at the wrap is needed,
because an induction without it fails there. The wrap needs about 2^48 cycles of cursor time, for
example 2^16 WAITs of the longest delay, and the specification does not model it.

``make formal-sar_rfs_core_cursor_prove`` proves the properties and invariants by k-induction of
depth 2 with bitwuzla. ``make formal-sar_rfs_core_cursor_cover`` reaches a carry of +1 and of -1
from the low part into the high part (c_carry_up, c_carry_down), the upper part taking either
neighbour (c_upper_up, c_upper_down), a WAIT whose upper delay carries into the upper part in
its issue cycle (c_wide_delay), and a short compare of a valid head while a carry is still
pending (c_near_carry).

Tasks
=====

The event tasks push to ports 0 and 1 only (PUSH_PORTS = 2), except prove_ports_all, which
pushes to all 16. Every other size is the package size.

=================== ============= ================ ===== ============ ==========================
task                pushes to     engine           depth result       checks
=================== ============= ================ ===== ============ ==========================
sar_rfs_event       16 ports      smtbmc bitwuzla  2     proved       f_no_stray,
prove_ports_all                                                       f_flush_discards, f_full,
                                                                      f_empty, f_events_counted,
                                                                      f_idle_zero, f_queued,
                                                                      f_pointers, f_unused
sar_rfs_event       ports 0, 1    abc bmc3         7     bounded      f_queued, f_pointers,
bmc_order                                                             f_order, f_stage_lead,
                                                                      f_last, f_last_shown,
                                                                      f_unused, f_no_stray,
                                                                      f_flush_discards
sar_rfs_event       ports 0, 1    smtbmc bitwuzla  2     proved under f_leaves_at_time_first,
prove_watched                                            the ordering f_leaves_as_pushed_first,
                                                         invariants   f_first_place,
                                                                      f_first_entry
sar_rfs_event       ports 0, 1    smtbmc bitwuzla  2     proved, not  as bmc_order
prove_order                                              in the list
sar_rfs_event       ports 0, 1    smtbmc yices     24    covered      c_both_watched (5),
cover                                                                 c_flush_after_shown (5),
                                                                      c_port_full (17)
sar_rfs_round       full          smtbmc bitwuzla  3     proved       all of Round assembly
prove
sar_rfs_round       full          smtbmc yices     20    covered      c_check_lands (6),
cover                                                                 c_data_lands (6),
                                                                      c_closes_at_bound (12)
sar_rfs_round_queue full          smtbmc bitwuzla  2     proved       all of Round queues
prove
sar_rfs_round_queue full          smtbmc yices     20    covered      c_full (18),
cover                                                                 c_drop_at_take (18),
                                                                      c_leaves_after_full (18)
sar_rfs_core        full          abc pdr                proved       all of Core
prove
sar_rfs_core        full          smtbmc yices     16    covered      c_wait_ends (5),
cover                                                                 c_timeout (6)
sar_rfs_core_cursor full          smtbmc bitwuzla  2     proved       all of Cursor distance
prove
sar_rfs_core_cursor full          smtbmc yices     8     covered      c_carry_down (3),
cover                                                                 c_upper_down (3),
                                                                      c_near_carry (3),
                                                                      c_carry_up (4),
                                                                      c_upper_up (4),
                                                                      c_wide_delay (4)
=================== ============= ================ ===== ============ ==========================

A cover step counts from reset, which is step 0. The induction depth of a proved smtbmc task is
the number of steps in its induction. Run times are wall-clock. They were measured in ``make ci``
held to two cores (taskset) of the 8-core development machine, with the tasks run two at a time,
one core each, while other work loaded the other six cores to a load average of about 10. The
time-out of each task is three times its run time, rounded up to whole minutes.

================================ ======== ========
task                             run time time-out
================================ ======== ========
sar_rfs_event prove_ports_all    54 s     180 s
sar_rfs_event bmc_order          121 s    420 s
sar_rfs_event prove_watched      31 s     120 s
sar_rfs_event cover              46 s     180 s
sar_rfs_round prove              27 s     120 s
sar_rfs_round cover              21 s     120 s
sar_rfs_core prove               29 s     120 s
sar_rfs_core cover               4 s      60 s
sar_rfs_round_queue prove        15 s     60 s
sar_rfs_round_queue cover        19 s     60 s
sar_rfs_core_cursor prove        36 s     120 s
sar_rfs_core_cursor cover        4 s      60 s
================================ ======== ========

The ordering invariants close by k-induction of depth 2 with bitwuzla (prove_order), but only in
703 s, so ``make formal-rfs`` runs them as the bounded task bmc_order. With prove_order run by
hand, prove_watched holds without conditions. Yices, boolector and abc pdr did not close
prove_order within 10 minutes. The same invariants run in the simulator as a_horizon,
a_strictly_increasing and a_pointers of sar_rfs_event_chk.

Checkers in the simulator
=========================

Every proof property has a concurrent assertion. The ones that the bound checkers of rtl/rfs/bind
do not hold are in the checker modules sar_rfs_event_props, sar_rfs_round_props,
sar_rfs_round_queue_props, sar_rfs_core_props and sar_rfs_core_cursor_props, which
``formal/rfs/sar_rfs_props_bind.sv`` binds to their units. ``formal/rfs/props.f`` lists them for
any testbench that holds sar_rfs. The event and round checkers keep every pushed event and every
pending deadline, not only watched ones, and compare every closed round with every result
received. The queue checker keeps every held round with its index and compares the oldest with
the master in every cycle in which tvalid is high. ``make formal-sva-rfs`` runs the checkers on
the top-level list.

========================== ===================================================================
proof property             concurrent assertion
========================== ===================================================================
f_leaves_at_time           a_leaves_at_time in sar_rfs_event_props
f_leaves_as_pushed         a_leaves_as_pushed in sar_rfs_event_props
f_no_stray                 a_no_stray in sar_rfs_event_props
f_flush_discards           a_flush_discards in sar_rfs_event_props
f_full                     a_full_exact in sar_rfs_event_props
f_empty                    a_empty_exact in sar_rfs_event_props
f_events_counted           a_events_counted in sar_rfs_event_chk
f_idle_zero                a_zero_when_idle in sar_rfs_event_chk
f_result_lands             a_result_lands and a_data_lands in sar_rfs_round_props
f_lands_once               a_result_lands and a_data_lands (the received mask equals the
                           results since the last clear)
f_previous_kept            a_index_step in sar_rfs_round_chk
f_duplicate_counted        none; a_duplicate_result in sar_rfs_round_chk checks only that a
                           duplicate comes with a result
f_closes_by_deadline       a_closes_by_deadline in sar_rfs_round_props
f_no_stray_close           a_no_stray_close in sar_rfs_round_props
f_room                     a_room_exact in sar_rfs_round_props
f_idle                     a_idle_exact in sar_rfs_round_props
f_wait_bound               a_wait_ends in sar_rfs_core_props
f_timeout_due              a_timeout_due in sar_rfs_core_props
f_head_at_earliest         a_straight_line, a_taken_target and a_first_issue in
                           sar_rfs_core_chk
f_one_effect               a_one_effect in sar_rfs_core_chk
f_effect_issued            a_effect_issued in sar_rfs_core_props
f_issue_running            a_issue_running in sar_rfs_core_chk
f_stopped_quiet            a_stopped_quiet in sar_rfs_core_props
f_drop_full                a_queue_drop in sar_rfs_round_queue_props
f_valid_held               a_queue_valid in sar_rfs_round_queue_props
f_watched_head             a_queue_beat in sar_rfs_round_queue_props
f_distance                 a_distance_exact in sar_rfs_core_cursor_props
f_cursor_low, f_timer_low  a_cursor_low in sar_rfs_core_cursor_props
f_compare_exact            a_compare_exact in sar_rfs_core_cursor_props
========================== ===================================================================

What the proofs leave out
=========================

* The ordering invariants of the event queues (f_order, f_stage_lead, f_last, f_last_shown)
  are proved only by prove_order, which takes 703 s and is left out of ``make formal-rfs``. There
  they are bounded to depth 7, and the timing and order of the events that leave are proved
  under them. The accounting of the ports (no event lost, duplicated or invented, full, empty,
  the flush) is proved without them at all 16 ports.
* The watched event is followed on ports 0 and 1. The ports are copies of one generate block and
  share only the push stage and the timer, which both ports exercise.
* The round proof does not check the parity of a round from data, only that the data mask and
  bits it reads hold the watched result. The parity and the turn of the Z-type round are checked
  by the simulator against the model.
* The round queue proof takes the round, the final flag and the index that a close writes from
  the unit. Their bits are proved by the round proof only for the watched qubit. The sent flag
  of the frame (counted) and the uncounted flag are outside both proofs.
* The core proof treats the event queues, the pending lists, the condition and the frame as
  free, so it proves the wait bound and the issue rules for any behaviour of those units. The
  cursor distance proof checks the distance, the cursor, the timer and the two time compares of
  the head, but not the stall and late rules that combine the compares with full, room and the
  EVENT flag of each port. The compares are exact only while cursor minus timer lies more than
  2^16 away from its wrap at 2^48.
* The harnesses read internal signals of the units for the invariants and the round closes. A
  renamed signal breaks the build of the proof, not its meaning.
