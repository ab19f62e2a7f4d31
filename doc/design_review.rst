=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the requirements and
the plan, and a second time later (findings 17 to 22). Finding 23 was found after release, in a
window that no test held until then. Each finding was worked through as a
concrete case, and the design was changed to remove it. The last column names the test or run
that covers it. Top tests are cases of the top-level test list, names that start with tb are unit benches with the
case named in their log, and make targets are runs outside the test list.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - With weights 4 (spacelike) and 6 (timelike, diagonal), an edge from an even pair to an
       unclustered vertex is frozen in step 1. In step 2 that vertex joins a lone defect's active
       cluster, but the frozen list is not walked, so the edge never grows.
     - high
     - A vertex that joins an active cluster is expanded, and its frozen edges become candidates
       again with their kept weight. The frozen and dormant lists are walked again after a union
       that makes an inactive cluster of two or more vertices active.
     - tb_grow and tb_core window *frozen edge revived*
   * - 2
     - Two lanes unite on one root in the same cycle. Both retry, collide again with the same
       timing, and livelock until the budget runs out.
     - high
     - The lowest lane proceeds and the others wait one cycle, using the forwarded record. Unite
       completion has a bound.
     - tb_uf *livelock*, formal sar_uf progress
   * - 3
     - A compression write is still queued when growth ends. The peeler writes a vertex's visited
       state, and the late whole-record write restores the old copy.
     - high
     - A phase starts only when no find, compression write or edge-state write is in flight.
       Abort drops all in-flight work.
     - tb_uf *compression queued at the end of growth*, bank checker (no compression write
       outside growth)
   * - 4
     - The latency estimate used the mean window. The 99.9th-percentile window at 0.1% needs 2,900
       to 4,400 cycles against 2,300.
     - high
     - Four search contexts, incident edge states in two cycles, rounds seeded while they arrive.
     - make top-perf, 99.9th-percentile latency at 0.1% (1,158 cycles)
   * - 5
     - A correction made of one spacelike boundary edge flipped nothing and missed the observable.
     - medium
     - Every edge that carries a data qubit flips it, boundary edges included. The harness
       recomputes the flip mask from the correction edges.
     - top test boundary_qubit, and the recompute check of the correction monitor on every record
   * - 6
     - Bucket lists walked one hop at a time by four lanes on one list cost about 1,600 cycles in
       the 0.1% tail.
     - high
     - Lane-owned banks and sub-lists, two alternating per lane, a dormant list, and an
       active-cluster count that ends growth at once.
     - make top-perf, latency at 0.1% and 2,000 windows at 0.3%
   * - 7
     - In step 1 every defect's edges unite into one root, and retries space the unites four to
       five cycles apart.
     - high
     - Forwarding of in-flight union records, one unite per cycle per root. A grown boundary edge
       sets the boundary flag instead of uniting.
     - tb_uf *four lanes into one root* (one unite per cycle), make top-perf latency
   * - 8
     - Packed coordinate addresses need 1,024 words per bank.
     - medium
     - Tables use the dense index, four banks of 547.
     - make synth, macro report
   * - 9
     - At 1% the first expansion needs more than 1,024 store entries, so most windows fail.
     - medium
     - Stated as expected. Such windows fail and the failed fraction is reported.
     - make top-perf, failed fraction at 1% (0.74), top test perf_noise
   * - 10
     - A final-round flag on round 13n + 25 did not make window n final, and a sequence error
       left a carry waiting for the next run.
     - high
     - A window is final when the flag arrives at or before round 13n + 25. Window 0 of a run
       starts with zero carry.
     - top tests final_flag, final_long and seq_error_phases
   * - 11
     - A window of 513 defects never finished extraction, so its slot was never released and
       tready stayed low.
     - high
     - Every window releases its oldest slot when it ends, and a final window releases all of its
       slots.
     - top test defect_store_overflow, followed by normal windows
   * - 12
     - A sequence error while window n - 1 decoded left two slots held for good, with no queue
       entry for the failed record.
     - high
     - The run is closed through a closing window with a reserved record slot, which releases
       every slot of the run.
     - top test seq_error_phases (every phase, then a new run with the master stalled),
       tb_stream *sequence errors*
   * - 13
     - A window overflowed the store during its early rounds and sent its record at once. The
       final-round flag then arrived inside it, so no record carried tlast.
     - high
     - A window that fails before it is ready keeps its slots and record reservation until its
       last round or the final flag is taken.
     - top test overflow_before_ready, tb_stream *defect overflow*
   * - 14
     - A source restart at index 0 was dropped as a sequence error, and resync dropped the whole
       new run.
     - high
     - Index 0 always starts a new run, after the old run is closed.
     - top test run_restart
   * - 15
     - A budget of 2 cannot be met, because an abort must drain.
     - medium
     - The budget has a minimum of 32 cycles, the abort latency, and smaller writes are clamped.
     - top test budget_writes, tb_csr budget clamping, formal sar_seq prove
   * - 16
     - With the master stalled, four windows wait for their records, and latency measured from
       opening hid the wait.
     - medium
     - Latency counts from the last round's acceptance to the record's acceptance, with a queue of
       timestamps.
     - top tests timestamp_queue and output_stall, latency checked against the histogram
   * - 17
     - In peeling, one context's find queues a compression write of a vertex that another context
       then marks visited. The late write erases the mark or a parity toggle.
     - high
     - Path compression is off during peeling, so the peeler's finds only read.
     - tb_uf *compression queued at the end of growth*, bank checker (no compression write in
       PEEL)
   * - 18
     - A sequence error while a window is open but not ready hangs the decoder, because that
       window waits for a round that never comes and the closing window cannot open.
     - high
     - The open unready window, healthy or failed, becomes the closing window and ends at once.
     - tb_stream *sequence errors* (26 open windows closed), top test seq_error_phases
   * - 19
     - A sequence error discards the carry that an already ready window still needs, so it
       decodes without its artificial defects and sends a wrong correction unflagged.
     - high
     - Only the carry that would go to the closing window is discarded.
     - top test carry_on_error
   * - 20
     - A unite keeps a stale root after the forwarding entry for it has left, links its other root
       under the stale one and splits a cluster.
     - high
     - Every commit is broadcast to the unfinished unites, which follow a root that was linked.
     - tb_uf *stale root*, formal sar_uf partition
   * - 21
     - After index 0xFFFFFFFF a run either continues at index 0 or restarts, depending on which
       rule is read.
     - medium
     - Index 0 directly after 0xFFFFFFFF continues the run.
     - tb_stream *index wrap* (expected index preloaded near the wrap), model self-test
   * - 22
     - Five one-round runs can wait for records with the master stalled, one more than the
       timestamp queue held.
     - medium
     - The timestamp queue is six deep (three slots, two queued records and one beat waiting for
       a slot), and an assertion checks that it never overflows.
     - top test timestamp_queue, sequencer checker, formal sar_seq prove
   * - 23
     - Each growth lane allocates only from its own quarter of the boundary-edge store, and edges
       are grown and dropped wherever they lie, so the lanes' occupancies drift apart. A window of
       41 defects with weights 0xB00A00E2, whose store bound is 1,013, fails with cause edge store
       while 16 entries are free in the other lanes.
     - high
     - Each lane counts its unclaimed entries, and the spread passes over a lane without one, so
       an edge finds no entry only when none of the 1,024 is free. The specification gives the
       store bound below which no window fails on the store, and the scoreboard refuses such a
       failure.
     - top test edge_store_lanes, tb_grow and tb_core windows *store bound* and *near full*, lane
       checker (claims counted, no lane allocation fails)
