=========================
Sarissa-RFS design review
=========================

The architecture of the sequencer was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and recomputed its latency
budgets against a pipeline of input register, table read, two multiply stages, sum and compare,
and result write, which they found reachable with little margin. Each finding below was worked
through as a concrete case, and the design was changed to remove it. Rows 6 and on were found
later, while the RTL was brought to the clock and to the top-level tests. The last column names
the test or run that covers each row. Top tests are cases of ``dv/tests/cases/rfs_top.list``,
tb_rfs_lattice is the lattice bench, and make targets are runs outside that list.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - failing case
     - severity
     - fix
     - covering test or run
   * - 1
     - A measurement wait with asap ends in cycle 1,000 and sets the cursor to 1,000 plus the
       lead. The taken branch adds two bubbles, so the EVENT with delay 0 is enqueued in cycle
       1,003 and is late, and even the fall-through path is one cycle late. Every asap feedback
       event would halt the core.
     - high
     - asap applies at the next EVENT or ROUND. Its time is the later of its own time and its
       enqueue cycle plus the lead, so the bubbles never make it late.
     - top tests *active_reset* (taken and fall-through paths, with the feedback latency
       measured), *branches*, *event_lead*
   * - 2
     - Both decoders have one fixed lattice. A Z-type round formed from data with the X-type
       incidence gives parities that anticommute with the X-type checks, so about half of the
       final bits are noise, and a Z-type record's flip lands on the wrong frame qubit, which
       inverts the logical outcome.
     - high
     - The Z-type checks are the decoder's lattice turned by 90 degrees, through one package
       function used in rounds from data, in the frame and in its read-back. Every X-type
       check commutes with every Z-type check.
     - tb_rfs_lattice (commutation of all 7,056 pairs, the turn, the logical operators); top
       tests *rounds* (round from data in both bases), *records* and *branches* (Z-type records
       through the turn); ``make rfs-system-test`` (logical outcome in both bases with two
       decoders)
   * - 3
     - A final window at round 52 with a slow window before it holds the decoder's tready low
       for up to 7,000 cycles. The rounds of the next run fill a queue of four and rounds 5 to
       10 are dropped, so the decoder sees a sequence error and drops the run.
     - high
     - Each type queues 16 rounds, enough for a decoder stall of a whole budget (13 rounds at
       one round per 575 cycles).
     - top test *decoder_stall* (tready low for 7,475 cycles after a final round, no overrun)
   * - 4
     - After a dropped round the decoder drops the rest of its run, so rounds covered never again
       equal rounds sent and every later frame wait times out, clean runs included. A decoder
       reset alone has the same effect.
     - high
     - An overrun sets frame-invalid, and the rounds of its run from the dropped one on do not
       count as sent. FRAME CLEAR and the APB clear set covered equal to sent.
     - top tests *decoder_stall* (a longer stall with an overrun, then a clean run with a frame
       wait after FRAME_CLEAR), *records* (a decoder reset alone, then the APB clear)
   * - 5
     - HALT at timer 70,000 leaves an event for 70,400 queued. An armed trig_in restarts the core
       at 70,010 and zeroes the timer, so the old event leaves 4,474 cycles late, and a new event
       for time 100 waits behind it.
     - high
     - HALT leaves the core draining until every queue is empty. A start while running or
       draining ends with pslverr, and an armed trig_in is ignored until the core is stopped.
     - top test *halt_drain* (start over APB and by trig_in during a drain)
   * - 6
     - The registered event, round-valid and interrupt outputs hold their last value in the
       first cycle of a reset, before its edge, so a port could show an event while rst_n is
       low.
     - medium
     - The top forces these outputs low while rst_n is low.
     - top tests *reset_mid_run*, *reset_in_flight*
   * - 7
     - A STOP written over APB reached the issue decision and the flush of 128 queue entries in
       the cycle of the write, a path from the APB inputs that missed the clock in synthesis.
     - medium
     - A stop acts in the cycle after its write. The specification gives that cycle as the halt
       cycle.
     - top test *stop_mid_run*; ``make synth``
   * - 8
     - The increments of CNT_ROUNDS_X and CNT_ROUNDS_Z came from m_syn_x_tready in the same
       cycle, through the shift of the round queue, and missed the clock in synthesis.
     - medium
     - Every counter increment is registered once, so a counter sees its event one cycle later,
       as the specification states.
     - every top test through the register reads; ``make synth``
