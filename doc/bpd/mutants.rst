==============================
Sarissa-BPD mutation testing
==============================

The decoder's tests are graded by 30 deliberate one-line faults in the RTL of its six units
(sar_bpd_ingest, sar_bpd_seq, sar_bpd_check, sar_bpd_var, sar_bpd_commit and sar_bpd_csr). They are
deliberate test bugs: each is applied to a copy of the tree and never to the product, and a design
is never made weaker so that a fault gets caught. The scripts, the operators and the rules are
those of the other blocks, described in the Sarissa-UFD mutation testing document, with the
decoder's own table and test.

Drawing
-------

``make mutants-draw-bpd`` runs the draw script for the block sar_bpd. Its candidate lines are those
of ``rtl/bpd/sar_bpd_<unit>.sv`` and ``rtl/bpd/sar_bpd_<unit>_*.sv`` as committed in ``HEAD``,
without packages, interfaces and checkers. The shuffle is seeded from its own string. Rows are
numbered ``b01`` onwards in ``dv/mutants/bpd_table.tsv``: the table is committed before any run, a
row leaves it only when it does not build or its line is gone, and later draws only add rows.

The first draw was taken from commit ``d878300`` and holds 15 control and 15 datapath rows. Row b24
assigned ``'0`` to an enumerated state, which the simulator refuses to compile, so it left the
table and one more control row was drawn in its place (b31).

Running
-------

Every row runs the make target ``bpd-mutant-test``, which builds the top-level harness of the
X-type decoder on the simulator in the copy and runs the top-level list with two jobs. A case fails
on a pin that differs from the model, a failed assertion of a bound checker, a failed check of its
own or its cycle watchdog, and any of these is a kill. A case that the harness ends on wall-clock
time, or a build that fails, is no kill. No case starts after the first failure (the option
``--stop`` of the case runner), because one failure decides the row, so a case ended on wall-clock
time also ends the list and leaves the row unkilled. ``make mutants-bpd`` runs the rows of the
units in ``BPD_MUTANT_UNITS``, several copies at once.

Results
-------

==============  =======  ========  ======================
Unit            Control  Datapath  outcome
==============  =======  ========  ======================
sar_bpd_csr     10       1         10 killed, 1 waived
sar_bpd_ingest  2        4         6 killed
sar_bpd_check   1        5         6 killed
sar_bpd_commit  1        2         3 killed
sar_bpd_seq     0        2         1 killed, 1 waived
sar_bpd_var     1        1         2 killed
==============  =======  ========  ======================

The live rows are 15 control and 15 datapath rows. 28 are killed by ``make mutants-bpd``. Two rows
needed more than the first tests: b04 (the upper half of the cycle count in the latency) and b17
(the carry of a counter's low half) show only past 2^16 cycles or events, and both are killed by the
top test long_count, which drops 70,000 beats while resyncing and then decodes a run. Two survivors
are waived, each with its reason in the table, and neither was proved equal with a miter:

* b19 sets the reset value of the sequencer's class register to ``'0`` instead of ClassLeft, which
  the package defines as ``2'd0``, so the text elaborates to the same constant;
* b27 sets the reset value of the active budget to zero. The active budget is read only from a
  window's start to its end, and every start loads it from the shadow register, so its reset value
  reaches no port.
