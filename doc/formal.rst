===================
Formal verification
===================

SymbiYosys checks the root table (sar_uf) and the window sequencer (sar_seq) at small sizes
against free stimulus that obeys the interface contracts. Each unit has a harness that
instantiates it, drives its inputs from free choices and holds the properties as immediate
assertions, because the proofs read SystemVerilog through read_slang and take no implications or
sequences. The same properties run as concurrent assertions in the simulator. A proof either
closes (proved) or holds to a stated depth from reset (bounded).

``make formal`` runs every task below with a time-out of 300 s each, then runs the root-table
checker on the unit testbench. A bounded task passes as bounded to its depth, and a task that
fails, times out or ends undecided fails the target.

Root table
==========

Size
----

The harness sar_uf_formal instantiates sar_uf with 8 vertices (the boundary vertex is index 8),
2 lanes, 2 banks of 4 records each, 1 context per lane, a 4-entry forwarding buffer whose
write-backs become urgent below 2 free entries, and the 2-entry compression queue of every
bank. Each lane uses 2 tags. The records keep their full widths.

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

Abstract partition
------------------

The checker sar_uf_props keeps every record of the abstract partition, with each vertex's parent
pointing straight at its root, and tracks the open requests by lane and tag. It is updated at
every response as the interface defines the operation. Finds are taken before the commit
answered in the same cycle, because a find answers from the table before that commit. A union
picks its winner by size and then by the lower vertex, and relabels every vertex of the loser.
An abort suspends the comparison until the clear, which returns every record to a singleton.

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

Tasks
-----

=========== ============== ============== ======= ========= ===========================
task        phases         initial values depth   run time  assertions
=========== ============== ============== ======= ========= ===========================
partition   GROW only      zero           14      124 s     f_root, f_merge, f_flags,
                                                            f_self
lifecycle   every phase,   zero           14      120 s     f_root, f_merge, f_flags,
            aborts                                          f_self
progress    GROW only      free           27      35 s      f_response_open,
                                                            f_unite_bound
control     every phase,   free           28      66 s      f_response_open,
            aborts                                          f_unite_bound, f_abort_idle,
                                                            f_no_response_after_abort
cover       GROW only      zero           20      10 s      c_cluster_of_three,
                                                            c_two_hops
=========== ============== ============== ======= ========= ===========================

Every task is bounded (abc bmc3, or smtbmc with yices for the covers). Run times are wall-clock,
measured with four tasks running at once on the development machine, where ``make -j4 formal``
takes about 2 minutes. The data tasks start every flop without reset at zero
(setundef -zero -init), because with free initial data the solver does not reach depth 14
within the time-out. Note that this hides a use of uninitialized data from those tasks. The
progress and control tasks keep free initial values.

The cover task shows that by step 11 a union has built a cluster of three vertices and a
response reports a root that is not the parent in self_a, so the data tasks check merged clusters
and roots that moved while a find or union was in flight. Within its depth the lifecycle task
reaches seeds and finds in SEED, aborts and the clear that follows.

Unite latency grows with the depth explored. At this size a bound of 14 cycles fails at step 23,
when a unite whose two finds share one bank waits behind urgent write-backs and a second hop.
That unite needs three reads of bank 1 (vertices 3 and 7, then 5 as the second hop) between
write-backs, and answers after 17 cycles. The bound of 18 holds to depth 27, which covers every
unite taken in the first 7 cycles of growth.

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

The task prove closes all four with abc pdr in 28 s. The task cover (smtbmc with yices,
depth 40) reaches a full timestamp queue, a window that ends within 8 cycles of its budget, and
a failed ready window that ends 32 or more cycles after its budget start.

Checkers in the simulator
=========================

Every proof property also has a concurrent assertion that the simulator runs.

========================== =============================================================
proof assertion            concurrent assertion
========================== =============================================================
f_root                     a_root in sar_uf_props
f_merge                    a_merge in sar_uf_props
f_flags                    a_flags in sar_uf_props
f_self                     a_self in sar_uf_props
f_response_open            a_response_open in sar_uf_chk
f_unite_bound              a_unite_bound in sar_uf_chk, 256 cycles at full size
f_abort_idle               a_abort_idle in sar_uf_chk
f_no_response_after_abort  a_no_response_after_abort in sar_uf_chk
f_window_within_budget     a_window_within_budget in sar_seq_chk
f_stamp_no_overflow        a_stamp_no_overflow in sar_seq_chk
f_stamp_no_underflow       a_stamp_no_underflow in sar_seq_chk
f_record_reserved          a_no_overflow in sar_commit_chk
========================== =============================================================

sar_uf_props is bound to sar_uf by formal/uf/sar_uf_props_bind.sv, and formal/uf/props.f lists
both files for any testbench that holds sar_uf. ``make formal`` runs the unit testbench tb_uf
with it. In simulation the checker tracks all 2,185 records and all 64 tags.

What the proofs leave out
=========================

* The data tasks reach about one completed operation per lane in growth. Deeper concurrency,
  longer paths and compression writes after several unions are covered by the simulator only.
* PEEL-phase operations (UF_CLAIM, UF_PEEL and peel-side finds) are allowed by the harness but
  not reached within the lifecycle depth.
* The root table is checked with 1 context per lane and a 4-entry buffer, not with the 4
  contexts, 4 lanes, 4 banks and 12 entries of the design.
* The unite bound is bounded at 18 cycles for this size, and is not a bound for the full size.
* The sequencer proof takes the engine units' contract as given. Whether sar_grow, sar_peel,
  sar_graph and sar_uf meet the 16-cycle idle rule is checked by their own assertions in
  simulation, and by f_abort_idle for sar_uf.
