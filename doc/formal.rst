===================
Formal verification
===================

SymbiYosys checks the root table (sar_uf) and the window sequencer (sar_seq) at small sizes
against free stimulus that obeys the interface contracts. Each unit has a harness that
instantiates it, drives its inputs from free choices and holds the properties as immediate
assertions, because the proofs read SystemVerilog through read_slang and take no implications or
sequences. The same properties run as concurrent assertions in the simulator. A proof either
closes (proved) or holds to a stated depth from reset (bounded).

``make formal`` runs every task below with the time-out listed for it, then runs the root-table
checker on the unit testbench. A bounded task passes as bounded to its depth, a cover task as
covered when it reaches every cover it holds, and a task that fails, times out or ends undecided
fails the target.

Root table
==========

Size
----

The harness sar_uf_formal instantiates sar_uf with 8 vertices (the boundary vertex is index 8),
2 lanes, 2 banks of 4 records each, a 4-entry forwarding buffer whose write-backs become urgent
below 2 free entries, and the 2-entry compression queue of every bank. Each lane has 1 context
and uses 2 tags, except in the task cover_stale, whose lanes have 2 contexts each. The records
keep their full widths.

Client contract
---------------

A request is held unchanged until it is taken, and only an abort withdraws it. Its tag is not
open on its lane, and its vertices lie below 8. The grow lanes request only in SEED and GROW, the
peel lanes only in PEEL. SEED allows UF_SEED and UF_FIND, GROW allows UF_UNITE and UF_FIND, and
PEEL allows UF_FIND, UF_CLAIM and UF_PEEL. Each vertex is seeded at most once per window. The
b operand of a unite is a vertex or the boundary vertex, and operands an operation does not use
are zero.

The harness drives the phase as sar_seq does, with free timing. A phase advances only when no
lane holds a request, no request is open and uf_idle is high. An abort may come in any cycle of
SEED, GROW or PEEL. The phase is then held until uf_idle, and a one-cycle clear follows. A
normal window ends with COMMIT and a one-cycle clear.

Guidance
--------

The harness parameter GUIDE narrows the stimulus to one path through the window, so that a deep
search stays short. It only removes stimulus that the contract allows, so a cover reached under
it is reached under the contract too, and an assertion checked under it holds only for the
narrowed stimulus. Every path requests nothing in SEED and only unites in GROW.

===== ==========================================================================================
GUIDE path
===== ==========================================================================================
0     none, the full contract (every task but cover_peel and cover_abort)
1     to the peel phase (cover_peel): no aborts, unites on lane 0 alone, and in PEEL claims and
      peel updates on lane 0 and finds on lane 1
2     to an abort in growth (cover_abort): growth is left only by an abort, and aborts come only
      in GROW
3     only the common rules, used in the tries at 2 contexts per lane (see Depth)
===== ==========================================================================================

Abstract partition
------------------

The checker sar_uf_props keeps every record of the abstract partition, with each vertex's parent
pointing straight at its root, and tracks the open requests by lane and tag. It is updated at
every response as the interface defines the operation. Finds are taken before the commit
answered in the same cycle, because a find answers from the table before that commit. A union
picks its winner by size and then by the lower vertex, and relabels every vertex of the loser.
An abort suspends the comparison until the clear, which returns every record to a singleton.
Claims and peel updates are compared like every other operation, so peel-phase operations are
part of the partition checks wherever a task reaches PEEL.

Properties
----------

========================== ==================================================================
assertion                  what it states
========================== ==================================================================
f_root                     every root_a and root_b is the abstract root of its operand, its
                           record equals the abstract root record in every field, and same is
                           set exactly when both operands share a root
f_merge                    new_root and new_rec of a union are the winner and the record with
                           the sizes of exactly the two roots added, parities xored, boundary
                           flags ored and clustered set, and a seed, claim, boundary unite or
                           peel update changes exactly its own fields
f_flags                    newly_a, newly_b and was_claimed match the abstract records
f_self                     a find's self_a points into its vertex's cluster, and a peel
                           update's self_a holds the vertex's own flags
f_response_open            every response answers an open request of its lane, tag and side,
                           so no response is duplicated or stray
f_unite_bound              every taken unite responds within 18 cycles
f_abort_idle               uf_idle is high within 16 cycles of an abort
f_no_response_after_abort  no response in the cycle after an abort
========================== ==================================================================

Hazard covers
-------------

Each hazard that the partition depends on has a cover, so that a passing cover task shows the
hazard is reachable at the proof's size and at which step. The step is the first one at which
the cover holds (the steps count from reset, which is step 0). sar_uf_props watches the slots,
the commit and the buffer of sar_uf through extra inputs, and the harness holds
c_queued_at_growth_end, because only it sees the compression queues of the banks. A slot's root
counts as a forwarding hit when the slot becomes done without a bank result in the cycle before.

============================ ================================================== =========== ====
cover                        hazard                                             task        step
============================ ================================================== =========== ====
c_stale_root (a)             a unite of two roots holds root r while another    cover_stale 14
                             unite links r under s, follows r to s, and commits
                             after the forwarding entry of r has left the
                             buffer (the stale-root case of the design review)
c_stale_follow               the first half of (a): the unfinished unite of two cover       10
                             roots follows its root into the winner of a union
                             broadcast in this cycle
c_forward_both (b)           two different roots of one unite are both          cover       13
                             forwarding hits, and the unite is ready to commit
c_forward_both_commit (b)    a unite commits with a buffer entry for each of    cover       14
                             its two roots
c_same_root_one_cycle (c)    unites of both lanes, each a union of two roots or cover       12
                             a boundary unite, are ready in one cycle and share
                             a root
c_queued_at_growth_end (d)   growth ends by an abort while a compression write  cover_abort 18
                             is queued
c_claim_during_find (e)      a claim is answered while a find on the claimed    cover_peel  12
                             cluster is open, and the find answers later
c_claim_during_path_find (e) as (e), with the find starting below the root      cover_peel  19
c_peel_update                a peel update is answered                          cover_peel  12
c_cluster_of_three           a union answers with a cluster of three vertices   cover       11
c_two_hops                   a response reports a root that is not a's parent   cover       11
============================ ================================================== =========== ====

The stale-root case needs the forwarding entry of r to leave the buffer while the unite that
holds r waits. The buffer gives up a clean entry only to a new record, round robin, so after the
commit that links r at least two more commits must place new records. With one context per lane
one lane holds the waiting unite and the other runs those three unites one after another, each
at least 7 cycles from request to the next request when its roots come from the banks, so the
waiting unite would stay open for 20 cycles or more, beyond the unite bound of 18. A search at
one context per lane found no such trace up to step 19. cover_stale therefore gives each lane 2
contexts. In one trace that reaches it, lane 1's unite of vertices 6 and 2 holds root 6 when lane 0 links 6 under
1 at step 9, lane 0 and lane 1 then commit unites of 2 and 7 and of 3 and 2, the second placing
vertex 3 in the entry of 6, and the unite of 6 and 2 commits at step 14 with root 1 in place
of 6.

Growth ends without an abort only when uf_idle is high, which needs every compression queue
empty, so under the contract (d) is reached through an abort.

Tasks
-----

=============== ============ ======= ===== ======== ======== ======== ===============================
task            phases       initial depth engine   run time time-out checks
                             values
=============== ============ ======= ===== ======== ======== ======== ===============================
partition_root  GROW only    zero    16    smtbmc   171 s    540 s    f_root
                                           bitwuzla
partition_merge GROW only    zero    16    smtbmc   178 s    540 s    f_merge, f_flags, f_self
                                           bitwuzla
lifecycle_root  every phase, zero    16    smtbmc   161 s    540 s    f_root
                aborts                     bitwuzla
lifecycle_merge every phase, zero    16    smtbmc   170 s    540 s    f_merge, f_flags, f_self
                aborts                     bitwuzla
progress        GROW only    free    27    abc bmc3 52 s     180 s    f_response_open, f_unite_bound
control         every phase, free    28    abc bmc3 82 s     300 s    f_response_open, f_unite_bound,
                aborts                                                f_abort_idle,
                                                                      f_no_response_after_abort
cover           GROW only    zero    15    smtbmc   33 s     120 s    c_stale_follow, c_forward_both,
                                           yices                      c_forward_both_commit,
                                                                      c_same_root_one_cycle,
                                                                      c_cluster_of_three, c_two_hops
cover_stale     GROW only,   zero    15    smtbmc   42 s     180 s    c_stale_root
                2 contexts                 yices
                per lane
cover_peel      every phase, zero    20    smtbmc   124 s    420 s    c_claim_during_find,
                GUIDE 1                    yices                      c_claim_during_path_find,
                                                                      c_peel_update
cover_abort     SEED, GROW,  zero    19    smtbmc   112 s    360 s    c_queued_at_growth_end
                aborts,                    yices
                GUIDE 2
=============== ============ ======= ===== ======== ======== ======== ===============================

Run times are wall-clock, the longer of two runs of each task. The tasks were run two at a time,
each held to one core (taskset) of the 8-core development machine, while other work kept the load
average between 8 and 24. The time-out of each task is three times its run time, rounded up to whole
minutes, which leaves room for a task that shares its core. The time that make prints after each
task is the process time from the status file of SymbiYosys, and it falls below the wall time when
the core is shared (131 s against 161 s for lifecycle_root). The data tasks start every flop without
reset at zero (setundef -zero -init), because with free initial data the solver reaches far less
depth within the time-out, and the cover tasks do the same. Note that this hides a use of
uninitialized data from those tasks. The progress and control tasks keep free initial values. Each
data task checks part of the four data assertions, because one task with all four reaches depth 16
only in about 340 s.

Unite latency grows with the depth explored. At this size a bound of 14 cycles fails at step 23,
when a unite whose two finds share one bank waits behind urgent write-backs and a second hop.
That unite needs three reads of bank 1 (vertices 3 and 7, then 5 as the second hop) between
write-backs, and answers after 17 cycles. The bound of 18 holds to depth 27, which covers every
unite taken in the first 7 cycles of growth.

Depth
-----

A hazard reached at step N can turn into a wrong response as late as the unite bound after it,
so a bounded check that is meant to cover a hazard needs a depth of N plus 18 (a depth counts
steps 0 to depth - 1). For the covers above that is 14 + 18 = 32 for the partition tasks (the
stale-root case at 2 contexts per lane, and c_forward_both_commit at 1 context) and 19 + 18 = 37
for the lifecycle tasks (c_claim_during_path_find). Neither is reached, and no data task closes
by induction. This is a known issue.

The depth of 16 checks every response up to step 15. A unite that is ready at step N commits at
N + 1 and answers at N + 2, so within the depth:

* c_cluster_of_three and c_two_hops (11) are responses and are checked, and the unite that
  follows a linked root in c_stale_follow (10) answers at 12 at the earliest, so the partition
  tasks check merged clusters, roots that moved while a find or union was in flight, and the
  broadcast that moves a held root to the winner;
* the two unites of c_same_root_one_cycle (12) answer at 14 and 15 at the earliest, and the
  unites of c_forward_both (ready at 13) and c_forward_both_commit (commit at 14) at 15, so
  the shortest traces of these hazards are checked up to their responses, though none with the
  full unite bound after it;
* the stale-root case is not reached by the partition tasks, which have 1 context per lane;
* in the lifecycle tasks the first claim and the first peel update (both answered at 12) are
  checked, and the find that races the claim answers at 13 at the earliest; the compression
  write queued at an abort (18) and the claim racing a find below the root (19) lie beyond the
  depth.

Two attempts at the required depths, each with a budget of 900 s and 6 or 7 tasks running at
once on the 8 cores, checked all four data assertions in one task:

1. abc bmc3, the full contract at 8 vertices, partition to depth 32 and lifecycle to depth 37:
   partition completed depth 15 (its last step at 658 s) and lifecycle depth 15 (at 448 s).
2. smtbmc with bitwuzla, the same tasks: partition completed depth 16 (at 339 s) and lifecycle
   depth 17 (at 813 s).

Each further step costs about two to three times the one before in every engine, so the required
depths are out of reach by many orders of magnitude. Other tries, all on one partition task with the
four assertions: 4 vertices (abc bmc3, depth 14 in 192 s, no faster than 8 vertices), smtbmc with
yices (depth 12 in 103 s), btor btormc (depth 13 in about 3 minutes), sequential sweeping in abc
before bmc3 (2,299 flops and 72,742 AND nodes down to 1,533 and 17,714, with the same growth per
step), and abc pdr (no inductive invariant after 20 minutes, at frame 13). Splitting the assertions
over two tasks gains one step within the time-out, which the tasks above use. At 2 contexts per
lane, where the stale-root case lives, such a task reaches depth 12 in about 100 s (abc bmc3), and
even with unites alone (GUIDE 3, smtbmc with bitwuzla) it reached depth 14 in 169 s and had not
finished step 14 after 9 minutes, short of the depth 16 that checks the response of the stale-root
unite.

A proof by induction would need invariants that tie every buffer entry, bank word, pending
write-back, compression-queue entry, slot, commit register and response register to the abstract
partition. They are not written, so no data task is proved.

Sequencer
=========

Size
----

The harness sar_seq_formal instantiates sar_seq with a 6-bit budget, a reset budget of 48, the
abort latency of 32 cycles, 4-bit latency ages and the 6-entry timestamp queue.

Environment contract
--------------------

===================== ==========================================================================
input                 contract
===================== ==========================================================================
budget                shadow_budget is free in every cycle between 32 and 63, budget_pending free
idle, done, fail      free, except that every idle input is high in some cycle within 16 cycles
                      after an abort
commit_done           exactly once, 1 to 4 cycles after commit_req
output queue          2 entries, one record pushed at commit_done with rec_timed, records taken
                      in any cycle
last rounds           the port takes a last round only while fewer than 4 windows have their
                      last round taken and have not ended, and last_round_seen follows one
                      cycle later
win_ready             high for a closing window, and for any other window once a last round is
                      taken, because the open window is the oldest
seq_close             only for an open window that is not ready and not ending
open_req, closing     free
===================== ==========================================================================

Properties
----------

======================= ===============================================================
assertion               what it states
======================= ===============================================================
f_window_within_budget  every window ends (win_end) no later than its budget after its
                        budget start, the later of ready and opening
f_stamp_no_overflow     no push into a full timestamp queue
f_stamp_no_underflow    no timed record is taken without a timestamp
f_record_reserved       no record enters a full output queue
======================= ===============================================================

The task prove closes all four with abc pdr in 61 s (time-out 240 s). The task cover (smtbmc with
yices, depth 40, 6 s, time-out 60 s) reaches a full timestamp queue, a window that ends within 8
cycles of its budget, and a failed ready window that ends 32 or more cycles after its budget start.

Checkers in the simulator
=========================

Every proof property also has a concurrent assertion or cover that the simulator runs.

========================== ==================================================================
proof property             concurrent assertion or cover
========================== ==================================================================
f_root                     a_root in sar_uf_props
f_merge                    a_merge in sar_uf_props
f_flags                    a_flags in sar_uf_props
f_self                     a_self in sar_uf_props
f_response_open            a_response_open in sar_uf_chk
f_unite_bound              a_unite_bound in sar_uf_chk, 256 cycles at full size
f_abort_idle               a_abort_idle in sar_uf_chk
f_no_response_after_abort  a_no_response_after_abort in sar_uf_chk
c_stale_follow             c_stale_follow in sar_uf_props
c_stale_root               c_stale_root in sar_uf_props
c_forward_both             c_forward_both in sar_uf_props
c_forward_both_commit      c_forward_both_commit in sar_uf_props
c_same_root_one_cycle      c_same_root_one_cycle in sar_uf_props
c_claim_during_find        c_claim_during_find in sar_uf_props
c_claim_during_path_find   c_claim_during_path_find in sar_uf_props
c_peel_update              c_peel_update in sar_uf_props
c_queued_at_growth_end     c_queued_at_growth_end in sar_uf_bank_chk: an abort while
                           compression is enabled and the bank's queue holds a write (the
                           bank does not see the phase, so an abort in SEED counts too)
f_window_within_budget     a_window_within_budget in sar_seq_chk
f_stamp_no_overflow        a_stamp_no_overflow in sar_seq_chk
f_stamp_no_underflow       a_stamp_no_underflow in sar_seq_chk
f_record_reserved          a_no_overflow in sar_commit_chk
========================== ==================================================================

sar_uf_props is bound to sar_uf by formal/uf/sar_uf_props_bind.sv, and formal/uf/props.f lists
both files for any testbench that holds sar_uf. ``make formal`` runs the unit testbench tb_uf
with it. In simulation the checker tracks all 2,185 records and all 64 tags, and at the end of
the run prints how many cycles met each hazard cover. With seed 1 tb_uf meets every one of them:
the stale-root case in 4 cycles (its follow in 425), both roots forwarded in 264 and both entries
hit at commit in 217, a shared root in one cycle in 1,887, a claim racing a find in 773 (719 of
them with the find below the root) and a peel update in 1,383. tb_uf itself counts a compression
write queued at the end of growth in 147 cycles.

What the proofs leave out
=========================

* The data tasks of the root table are bounded at depth 16, not at the depth of the deepest
  hazard cover plus the unite bound (32 for the partition tasks, 37 for the lifecycle tasks), and
  none is proved by induction; see Depth under Root table. This is a known issue.
* The stale-root case (a unite that holds a root after another unite links it, committing once
  the root's forwarding entry has left the buffer) needs 2 contexts per lane and is reached only
  by cover_stale. No data task runs at 2 contexts per lane, so the broadcast that fixes it is
  checked against the partition only in its first half (c_stale_follow), and in simulation.
* Peel-phase operations join the checks in the lifecycle tasks: the first claim and peel update
  are answered at step 12 and checked. A claim that races a find below the root (step 19) and
  any longer peel phase are covered by the simulator only.
* A compression write queued at an abort in growth is first reached at step 18, beyond the
  lifecycle depth, so the flush that drops it is checked in simulation only.
* The covers of cover_peel and cover_abort are reached under guidance (GUIDE 1 and 2), which
  only narrows the stimulus. Searches under the full contract (smtbmc in cover mode, and abc
  bmc3 on the covers turned into assertions) first reached c_claim_during_find,
  c_queued_at_growth_end and c_claim_during_path_find at the same steps, 12, 18 and 19.
* The root table is checked with 1 context per lane (2 in cover_stale) and a 4-entry buffer,
  not with the 4 contexts, 4 lanes, 4 banks and 12 entries of the design.
* The unite bound is bounded at 18 cycles for this size, and is not a bound for the full size.
* The sequencer proof takes the engine units' contract as given. Whether sar_grow, sar_peel,
  sar_graph and sar_uf meet the 16-cycle idle rule is checked by their own assertions in
  simulation, and by f_abort_idle for sar_uf.
