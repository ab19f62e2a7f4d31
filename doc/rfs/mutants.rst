==============================
Sarissa-RFS mutation testing
==============================

The sequencer's tests are graded by 30 deliberate one-line faults in the RTL of its seven units
(sar_rfs_disc, sar_rfs_result, sar_rfs_round, sar_rfs_frame, sar_rfs_core, sar_rfs_event and
sar_rfs_csr). They are deliberate test bugs: each is applied to a copy of the tree and never to the
product, and a design is never made weaker so that a fault gets caught. The scripts, the operators
and the rules are those of the decoder, described in the Sarissa-UFD mutation testing document,
with the sequencer's own table and test.

Drawing
-------

``make mutants-draw-rfs`` runs the draw script for the block sar_rfs. Its candidate lines are those
of ``rtl/rfs/sar_rfs_<unit>.sv`` and ``rtl/rfs/sar_rfs_<unit>_*.sv`` as committed in ``HEAD``,
without packages, interfaces and checkers. The shuffle is seeded from its own string, so the
draw is independent of the decoder's. Rows are numbered ``r01`` onwards in
``dv/mutants/rfs_table.tsv``, and the same rules hold: the table is committed before any run, a row
leaves it only when it does not build or its line is gone, and later draws only add rows.

The first draw was taken from commit ``24dae19`` and holds 15 control and 15 datapath rows. Rows
r11 and r31 replaced an enumerated assignment with ``'0``, which the simulator refuses to compile,
so each left the table and one more control row was drawn in its place (r31, then r32).

Running
-------

Every row runs the make target ``rfs-mutant-test``, which builds the top-level harness once on the
simulator in the copy and runs the top-level list with two jobs. A case fails on a pin that differs
from the model, a failed assertion of a bound checker, a failed check of its own or its cycle
watchdog, and any of these is a kill. A case that the harness ends on wall-clock time, or a build
that fails, is no kill. No case starts after the first failure (the option ``--stop`` of the case
runner), because one failure decides the row, so a case ended on wall-clock time also ends the list
and leaves the row unkilled. ``make mutants-rfs`` runs the rows of the units in
``RFS_MUTANT_UNITS``, several copies at once.

Results
-------

==============  =======  ========  =======================
Unit            Control  Datapath  outcome
==============  =======  ========  =======================
sar_rfs_core    6        3         8 killed, 1 proved equal
sar_rfs_csr     7        4         10 killed, 1 proved equal
sar_rfs_disc    0        2         1 killed, 1 proved equal
sar_rfs_round   2        3         5 killed
sar_rfs_frame   0        2         2 killed
sar_rfs_result  0        1         1 killed
sar_rfs_event   0        0         none drawn
==============  =======  ========  =======================

The live rows, the two retired ones aside, are 15 control and 15 datapath rows. 27 are killed by
``make mutants-rfs``, and three survivors are proved equal to the product from reset by SymbiYosys
miters (``make mutants-proofs-rfs``, outside CI, under a minute in all):

* r02 changes the signal that sinks the unread beat bits for lint, which drives nothing;
* r03 widens a select of the padded counter array, whose entries 12 to 15 the read decode never
  picks;
* r18 changes the reset value of the same-time flags of the ports, which the start that leaves the
  stopped state clears before any instruction can read them.

Two rows needed more than the first tests. r17 (COUNTER_CLEAR never acts) survived the first run
and is killed by the top test counter_clear. r23 breaks the register that holds the upper part of
the timer distance minus one, which shows at the pins only after the cursor falls more than 2^32
cycles behind the timer, out of reach of simulation. It is killed by the core checker's invariant
that the two registered neighbours of the upper part stay one above and one below it. No row is
waived.
