=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and
the plan, and a second time later. Each finding below was worked through as a concrete case, and
the design was changed to remove it. The last column names the test or run that covers it. A
finding whose test does not exist yet says so.

=== =========================================================== ======== ================================================ ==========================
#   failing case                                                severity fix                                              covering test or run
=== =========================================================== ======== ================================================ ==========================
1   With weights 4 (spacelike) and 6 (timelike, diagonal), an   high     A vertex that joins an active cluster is         TBD
    edge from an even pair to an unclustered vertex is frozen            expanded, and its frozen edges become
    in step 1. In step 2 that vertex joins a lone defect's              candidates again with their kept weight. The
    active cluster, but the frozen list is not walked, so the           frozen and dormant lists are walked again after
    edge never grows.                                                   a union that makes an inactive cluster of two
                                                                        or more vertices active.
2   Two lanes unite on one root in the same cycle. Both retry,  high     The lowest lane proceeds and the others wait     TBD
    collide again with the same timing, and livelock until the           one cycle, using the forwarded record. Unite
    budget runs out.                                                     completion has a bound.
3   A compression write is still queued when growth ends. The   high     A phase starts only when no find, compression    TBD
    peeler writes a vertex's visited state, and the late                 write or edge-state write is in flight. Abort
    whole-record write restores the old copy.                            drops all in-flight work.
4   The latency estimate used the mean window. The              high     Four search contexts, incident edge states in    TBD
    99.9th-percentile window at 0.1% needs 2,900 to 4,400                two cycles, rounds seeded while they arrive.
    cycles against 2,300.
5   A correction made of one spacelike boundary edge flipped    medium   Every edge that carries a data qubit flips it,   TBD
    nothing and missed the observable.                                   boundary edges included. The harness recomputes
                                                                         the flip mask from the correction edges.
6   Bucket lists walked one hop at a time by four lanes on one  high     Lane-owned banks and sub-lists, two alternating  TBD
    list cost about 1,600 cycles in the 0.1% tail.                       per lane, a dormant list, and an active-cluster
                                                                         count that ends growth at once.
7   In step 1 every defect's edges unite into one root and      high     Forwarding of in-flight union records, one       TBD
    retries space them four to five cycles apart.                        unite per cycle per root. A grown boundary edge
                                                                         sets the boundary flag instead of uniting.
8   Packed coordinate addresses need 1,024 words per bank.      medium   Tables use the dense index, four banks of 547.   TBD
9   At 1% the first expansion needs more than 1,024 store      medium   Stated as expected. Such windows fail and the    TBD
    entries, so most windows fail.                                       failed fraction is reported.
10  A final-round flag on round 13n + 25 did not make window n  high     A window is final when the flag arrives at or    TBD
    final, and a sequence error left a carry waiting for the             before round 13n + 25. Window 0 of a run starts
    next run.                                                            with zero carry.
11  A window of 513 defects never finished extraction, so its   high     Every window releases its oldest slot when it    TBD
    slot was never released and tready stayed low.                       ends, and a final window releases all of its
                                                                         slots.
12  A sequence error while window n - 1 decoded left two slots  high     The run is closed through a closing window with  TBD
    held for good, with no queue entry for the failed record.            a reserved record slot, which releases every
                                                                         slot of the run.
13  A window overflowed the store during its early rounds and   high     A window that fails before it is ready keeps     TBD
    sent its record at once. The final-round flag then arrived           its slots and record reservation until its last
    inside it, so no record carried tlast.                               round or the final flag is taken.
14  A source restart at index 0 was dropped as a sequence       high     Index 0 always starts a new run, after the old   TBD
    error, and resync dropped the whole new run.                         run is closed.
15  A budget of 2 cannot be met because an abort must drain.    medium   The budget has a minimum of 32 cycles, the       TBD
                                                                         abort latency, and smaller writes are clamped.
16  With the master stalled, four windows wait for their        medium   Latency counts from the last round's acceptance  TBD
    records, and latency measured from opening hid the wait.             to the record's acceptance, with a queue of
                                                                         timestamps.
17  In peeling, a find of one context queues a compression      high     Path compression is off during peeling, so the   TBD
    write of a vertex that another context then marks visited.           peeler's finds only read.
    The late write erases the visited mark or a parity toggle.
18  A sequence error while a window is open but not ready hangs high     The open unready window, healthy or failed,      TBD
    the decoder, because that window waits for a round that              becomes the closing window and ends at once.
    never comes and the closing window cannot open.
19  A sequence error discards the carry that an already ready   high     Only the carry that would go to the closing      TBD
    window still needs, so it decodes without its artificial             window is discarded.
    defects and sends a wrong correction unflagged.
20  A unite keeps a stale root after the forwarding entry for   high     A union is compared with the roots held by      TBD
    it has left, links its other root under the stale one and            every unfinished unite, which update on a
    splits a cluster.                                                    match.
21  After index 0xFFFFFFFF a run either continues at index 0 or medium   Index 0 directly after 0xFFFFFFFF continues the  TBD
    restarts, depending on which rule is read.                           run.
22  Five one-round runs can wait for records with the master    medium   The timestamp queue is six deep (three slots,    TBD
    stalled, one more than the timestamp queue held.                     two queued records and one beat waiting for a
                                                                         slot), and an assertion checks that it never
                                                                         overflows.
=== =========================================================== ======== ================================================ ==========================
