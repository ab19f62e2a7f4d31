=========================
Sarissa-BPD design review
=========================

The architecture of the decoder was reviewed before design work by a reviewer who had only the
requirements and the plan. The reviewer checked the code definition, the spacetime graph, the
commit and carry rule, the order independence of flooding min-sum and the flow of the ingest ring,
and found no fault in them. Two counts of the plan were corrected: a full window that is not final
has 13,752 edges, and a detector's accumulator is updated in up to four consecutive cycles. Each
finding below was worked through as a concrete case, and the design was changed to remove it. A later timing change, in which the check unit requests a detection row two cycles
ahead and ingest reads its ring through a registered pick, was reviewed the same way against the
RTL, working through the first and last requests of windows that end by decision, by the smallest
budget and as closing records, resets, the carry of round 0 and the record age, and found no
fault (row B5). The last column names the test or run that covers each row. Top tests are cases of
``dv/tests/cases/bpd_top.list`` and perf tests cases of ``dv/tests/cases/bpd_perf.list``.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - B1
     - Window 1 converges at iteration 8, which is known a few cycles into pass 9, and the final
       window 2 waits, so it starts at once. The messages, parities and the check-store write of
       pass 9 are still in the pipeline and land in rounds 0 and 1 of window 2, which can even mark
       window 2 converged with wrong decisions. A window ended by the budget leaves the same work.
     - high
     - The next window starts only 8 cycles after the end cycle, when no slot of the ended window
       is left in the pipeline. Iteration 0 uses zero check messages and never reads the check
       store, and every accumulator row opens with its detection bit at its first contribution.
     - top test *queue_behind* (a final window queued behind a window that converges late and
       behind one ended by the budget, against the model and the independent check)
   * - B2
     - The variable store is read and written in every cycle of back-to-back passes. A single-port
       macro serves one access, so a pass takes about 144 cycles and 80 iterations need 11,520
       cycles, over the budget and the latency target.
     - high
     - The variable store has three single-port banks, one per variable class. A slot reads the
       bank of its class and writes it back four cycles later, when the read goes to another bank.
     - top test *pass_period* (the exact record cycles give 72 cycles a pass); ``synth-sar_bpd_x``
       and ``synth-sar_bpd_z`` with the stores on macros
   * - B3
     - Only tables had shadow copies. Software writes T0 = 16 while a window is at iteration 20 of
       leg 0, so an equality test never ends the leg and the window runs into the budget, and a
       strength write in mid-pass splits one iteration between two strengths. Records no longer
       match the model.
     - high
     - Every decoding parameter has a shadow register, and a window takes all of them together at
       its start. A write completed in the start cycle waits for the next start.
     - top tests *start_write* (writes in the start cycle and the cycles around it) and *rewrite*
       (register and table rewrites while rounds stream)
   * - B4
     - Leg 0 of 32 iterations alone takes 2,304 cycles, so any window that needs a relay leg misses
       the 2,300-cycle latency target, and 80 iterations at 84 cycles run past the 6,400-cycle
       budget, so windows that do not converge at 0.3% end by the budget.
     - medium
     - Defaults T0 = 16, T = 8 and LEGS = 8 (72 iterations, the last decision 5,192 cycles after
       the start of a full window). A pass of a full window is issued every 72 cycles, and fill,
       drain and commit cost 11 cycles per window.
     - perf tests *stream* at 0.1% and 0.3% with the defaults (``bpd-top-perf``)
   * - B5
     - A detection request in the start cycle of a window picks its ring entry from the base of the
       window before, because the pick is registered from the base of the started window. The
       reviewed timing has the first request of a window four cycles after its start and the last
       one two cycles after its end at the latest, six or more cycles before the next start, so no
       such request is made.
     - none found
     - None needed. The checkers assert that no request comes in a start cycle, and the ingest
       proof takes it as its contract.
     - a_det_start of sar_bpd_ingest_chk and sar_bpd_ingest_props on the top-level list;
       ``formal-bpd`` (prove_read); top test *end_to_start* (a window that starts exactly 8 cycles
       after the end of a window that converges, and of one ended by a BUDGET of 16)
