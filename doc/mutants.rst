Mutation testing
================

The unit benches are graded by 30 deliberate one-line faults in the RTL of the eight units
(``sar_ingest``, ``sar_seq``, ``sar_csr``, ``sar_graph``, ``sar_grow``, ``sar_uf``, ``sar_peel`` and
``sar_commit``). Half of the faults are placed in control logic and half in the datapath. Each fault
is applied to a copy of the tree and never to the product, and the unit's own bench must fail on
it. A design is never made weaker so that a fault gets caught.

Drawing lines
-------------

The candidate lines are read from the unit files as committed in ``HEAD``. These are
``rtl/sar_<unit>.sv`` and ``rtl/sar_<unit>_*.sv``, without packages, interfaces and the checkers in
``rtl/bind``. Comments, declarations, module headers, type definitions, loop headers, process
headers and assertions are left out, and so is every line that no operator changes.

A line is classed as control when it holds an ``if``, ``case`` or ``while`` condition or a case
item, or when the signal it assigns is named as a state, valid, ready, enable, phase or similar
handshake flag (``state_q``, ``out_valid_q``, ``query_hold_q``). Every other line is datapath.

The candidates are shuffled by ``shuf`` with a random source that is generated from a fixed string
by SHA-256 in counter mode, so the draw can be repeated exactly. The first 15 control lines and the
first 15 datapath lines in the shuffled order are taken. For each of them the operator list is
shuffled the same way, with the row's id in the string, and the first operator that changes the
line is applied. A change in white space alone does not count.

Operators
---------

The operators are regular-expression rewrites in ``dv/mutants/operators.txt``. Each rewrites the
first match in the code part of one line.

========================================  ===================================================================
Operator                                  Rewrite
========================================  ===================================================================
invert-if                                 ``if (c)`` becomes ``if (!(c))``
invert-ternary                            ``c ? a : b`` becomes ``!(c) ? a : b``
eq-to-ne, ne-to-eq                        ``==`` and ``!=`` are swapped
lt-to-le                                  ``<`` becomes ``<=``
le-to-lt-if, le-to-lt-assign              ``<=`` in an ``if`` or ``assign`` becomes ``<``
gt-to-ge, ge-to-gt                        ``>`` and ``>=`` are swapped
and-to-or, or-to-and                      ``&&`` and ``||`` are swapped
bitand-to-bitor, bitor-to-bitand          binary ``&`` and ``|`` are swapped
xor-to-or                                 binary ``^`` becomes ``|``
one-to-zero, zero-to-one                  ``1'b1`` and ``1'b0`` are swapped
fill-one-to-zero, fill-zero-to-one        ``'1`` and ``'0`` are swapped
drop-plus-one, drop-minus-one             ``+ 1`` or ``- 1`` is dropped outside a select
add-one                                   ``+ 1`` is added to a right-hand side that is a bare signal
plus-to-minus, minus-to-plus              binary ``+`` and ``-`` are swapped
rhs-to-reset                              the right-hand side becomes ``'0``, the usual reset value
drop-constant-assign                      a nonblocking assignment of a constant, such as a reset, is dropped
swap-ternary-arms                         ``c ? a : b`` becomes ``c ? b : a``
drop-not, drop-invert                     a ``!`` or ``~`` is dropped
index-zero-to-one, index-one-to-zero      the bit select ``[0]`` becomes ``[1]``, and the reverse
shift-left-to-right, shift-right-to-left  ``<<`` and ``>>`` are swapped
========================================  ===================================================================

Table
-----

The rows are kept in ``dv/mutants/table.tsv``, one a line with tab-separated columns. Lines that
start with ``#`` are comments, and each draw adds one that names the commit it was taken from. A tab
or backslash in a text column is written as ``\t`` or ``\\``.

=======  =====================================================================
Column   Content
=======  =====================================================================
id       ``m01`` onwards, never reused
unit     unit that owns the file
file     RTL file, from the top of the tree
line     line number in that file as drawn
class    ``control`` or ``datapath``
old      the line as drawn, without its indent
new      the faulty line
test     make target of the unit's bench that must catch the fault
status   outcome of the last run, blank before the first
waiver   reason why a survivor is accepted, blank otherwise
=======  =====================================================================

The table is committed before any of its rows is run. A row is removed only when it does not build
or its line is gone, and later draws only add rows. ``make mutants-draw`` refuses to change an
existing row. When rows have been removed, it draws new lines until each class again holds 15 live
rows. The lines already in the table are never drawn again.

Running
-------

``make mutants`` runs the rows of the units listed in ``MUTANT_UNITS`` in ``dv/mutants/mutants.mk``.
A unit is added to that list in the same change in which its own bench first passes, and its rows
join CI from then on. The mutants do not wait for the top-level tests.

Each bench is first run once on an unchanged copy, and the check fails if it does not pass there.
Then each row is applied to its own copy of the tracked files in ``build/mutants/<id>``. The line
must still read as drawn, and the row's test is run in the copy with a wall-clock limit of 600 s
(``MUTANT_LIMIT``). Rows that differ from the committed table in anything but the status and the
waiver are refused. The outcome is written to the status column.

=========  ===============================================================  =========
Status     Meaning                                                          Counts as
=========  ===============================================================  =========
killed     the bench failed on a check, an assertion or its cycle watchdog  kill
survived   the bench passed                                                 failure
no-build   the copy did not compile, and the row leaves the table           retired
line gone  no line reads as drawn, and the row leaves the table             retired
timeout    the wall-clock limit was reached                                 failure
error      the test failed, but no check, assertion or watchdog says why    failure
=========  ===============================================================  =========

A retired row keeps its status in the table as the record of why it left, and later runs skip
it. The check prints ``mutants: N killed, M survived`` and fails unless every other row is killed
or is a waived survivor. A survivor must be answered by a new test that kills it, or it must be proved
equivalent to the product by a formal equivalence check (eqy or mcy). At most two rows may carry a
waiver, and its reason cites that proof.

A harness that runs several cases stops a case that passes its wall-clock limit and says so with
``no result after N s``. Such a line counts as a timeout, and a case that failed on a check counts
as a kill even when another case timed out. An ``%Error`` in a simulator's build log is a build
error.

The scripts serve every block of the repository. ``--block`` names the block (``sar_ufd`` by
default), which selects its table, its RTL folder, its seed and the test of each unit. The
sequencer's rows are described in the Sarissa-RFS mutation testing document.

The rows can also be run by hand, by id::

   python3 dv/mutants/run.py m04 m17
   python3 dv/mutants/run.py --units 'sar_uf sar_grow' --jobs 4

Results
-------

The first draw was taken from commit ``d1fe6ef`` and holds 15 control and 15 datapath rows.

============  =======  ========  =====
Unit          Control  Datapath  Bench
============  =======  ========  =====
sar_ingest    1        4         ``unit-stream``
sar_seq       1        3         ``unit-stream``
sar_csr       1        2         ``unit-csr``
sar_graph     2        1         ``unit-graph``
sar_grow      6        2         ``unit-grow``
sar_uf        3        3         ``unit-uf``
sar_peel      1        0         ``unit-peel``
sar_commit    0        0         ``unit-peel``
============  =======  ========  =====

The outcome of each row is given by its status column.

A drawn line that edits above it have moved is found again by its text when exactly one line of
the file reads as drawn, so a row leaves the table only when its line has really changed.

A survivor that cannot be told apart from the product is proved equal to it. Reset-value mutants
differ only in states that reset never reaches, and eqy compares from any state, so these proofs
are miters of product and mutant run from reset in SymbiYosys (dv/mutants/eqy/, make
mutants-proofs, several minutes each, outside CI). Such a row carries its proof in the waiver
column, starting with ``equivalent:``, and is not counted as a waiver. The one waiver is m09,
whose eqy proof leaves the six partitions of the unreset ages open.
