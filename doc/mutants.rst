Mutants
=======

We check the unit tests by breaking the RTL on purpose. Each mutant is a
deliberate test bug: one line of one RTL file with one operator changed. It is
applied only to a copy of ``rtl/`` under ``build/mutants/``, and the files in
``rtl/`` are never touched. A good test fails on the copy, which kills the
mutant. A mutant that the test passes shows a gap in the test, unless the
change cannot be seen at all.

The table
---------

``dv/mutants/table.csv`` holds one row per mutant.

=========  ===================================================================
Column     Contents
=========  ===================================================================
id         Row number, never reused
file       RTL file that the fault goes into
line       Line number when the row was drawn
kind       ``control`` or ``datapath``
old        The line as drawn, without indentation or comment
new        The same line with the fault in it
test       Unit test that must catch it (two tests for the allocator files)
waiver     Empty, or the reason a surviving mutant is accepted
=========  ===================================================================

A line is ``control`` when it is an ``if`` or ``case`` condition inside an
``always_ff`` or ``always_comb`` block, or when it is part of an assignment
there to a ``_q`` register or to a state, valid, ready, grant, count or pointer
signal. Every other line is ``datapath``.

The table was drawn once, with 30 rows, and committed before any mutant was
run. Rows are never edited or reordered, apart from filling in a waiver. A row
only leaves the table when its mutant does not build or its line is gone from
the RTL. A later draw only appends rows.

Drawing
-------

``python3 dv/scripts/mutants.py draw`` picks the lines. A candidate is a
statement line that carries one of these operators:

* ``==`` and ``!=`` swapped
* ``&`` and ``|`` swapped, and ``&&`` and ``||``
* ``+`` and ``-`` swapped
* ``<`` and ``<=`` swapped, and ``>`` and ``>=``
* a ``~`` or ``!`` removed
* ``1'b0`` and ``1'b1`` swapped
* a constant or single-name index moved by one

Declarations, port connections, generate conditions, reset conditions,
part-select bounds, cast widths and the target of an assignment are left out,
because a fault there mostly fails to build or changes nothing.

The 30 rows are shared over the six units in proportion to their lines of
logic, with at least 3 per unit, and half of them are control lines. Within
each unit and kind, ``shuf`` orders the candidates with a random source derived
from the seed (11 by default) and the number of rows already in the table, and
the first ones are taken. The fault on a line is then chosen among its operator
sites with the same seed. A later draw skips lines that already have a row.

========  ==============================================  ==================
Unit      Files                                           Unit test
========  ==============================================  ==================
keyarb    ``brl_key``, ``brl_slot_arb``                   keyarb
pipe      ``brl_lpm_pipe``, ``brl_lpm_level``             pipe
probe     ``brl_acl_probe``                               probe
acl_upd   ``brl_acl_upd``, ``brl_acl_clean``              acl_upd
lpm_upd   ``brl_lpm_upd``, ``brl_lpm_plan``,              lpm_upd
          ``brl_lpm_copy``, ``brl_lpm_host``
lpm_upd   ``brl_alloc``, ``brl_alloc_bank``               alloc, then lpm_upd
cmd       ``brl_cmd``                                     cmd
========  ==============================================  ==================

Running
-------

``make mutants`` runs ``python3 dv/scripts/mutants.py run`` for the units whose
tests are in CI. The script first copies ``rtl/``, ``dv/`` and ``include/`` into
one snapshot, so that edits made during the run do not mix in. It builds and
runs every unmutated unit test it needs from that snapshot, and a unit whose
test fails there is reported and fails the target. Each mutant then gets its
own copy of ``rtl/`` in ``build/mutants/m<id>/``. The old text must still be
on its line, or on exactly one line of the file if lines have moved since the
draw. The unit test is built with Verilator and run with ``+SEED=11``, four
mutants at a time at most.

=============  ===============================================================
Result         Meaning
=============  ===============================================================
killed         The test printed ``TEST FAILED``, or an assertion fired
survived       The test ended with ``TEST PASSED``
equivalent     Survived, and the waiver names an equivalence proof
waived         Survived, and the waiver gives another reason
not built      Verilator rejected the copy, which is no kill
line gone      The old text is no longer in the file
timed out      No verdict within five times the unmutated run time plus 60 s
no verdict     The test stopped without a final line
=============  ===============================================================

The watchdog in each testbench counts clocks and prints ``TEST FAILED``, so a
mutant that hangs the design is killed. A wall-clock time-out is not a kill.
The target fails on any survivor without a waiver, any time-out or missing
verdict, and more than two plain waivers in the table.

A survivor needs a new test, or a proof with eqy or mcy that the change is
equivalent. A proved row gets a waiver that starts with ``equivalent`` and
names the proof. Any other waiver is a plain reason, and at most two rows may
carry one.

Last run
--------

The table was run once in full on the RTL as committed with it, all seven
unmutated unit tests passing first, and rows 23 to 26 were run again after
testbench edits made during the first run had kept them from building.
Of the 30 rows, 24 were killed, 4 survived, 1 did not build and 1 lost its line.

====  ========  ==========================  ==========
Row   Kind      Place                       Result
====  ========  ==========================  ==========
1     control   ``brl_key`` 106             killed
2     datapath  ``brl_slot_arb`` 94         killed
3     datapath  ``brl_slot_arb`` 138        killed
4     control   ``brl_lpm_pipe`` 505        killed
5     control   ``brl_lpm_pipe`` 183        survived
6     datapath  ``brl_lpm_pipe`` 406        not built
7     control   ``brl_acl_probe`` 189       killed
8     datapath  ``brl_acl_probe`` 232       killed
9     datapath  ``brl_acl_probe`` 122       killed
10    control   ``brl_acl_upd`` 522         killed
11    control   ``brl_acl_upd`` 296         killed
12    control   ``brl_acl_clean`` 134       killed
13    datapath  ``brl_acl_upd`` 457         killed
14    datapath  ``brl_acl_upd`` 368         killed
15    control   ``brl_lpm_host`` 241        killed
16    control   ``brl_lpm_upd`` 472         killed
17    control   ``brl_lpm_host`` 190        survived
18    control   ``brl_lpm_copy`` 221        killed
19    control   ``brl_lpm_plan`` 350        killed
20    control   ``brl_lpm_upd`` 247         killed
21    datapath  ``brl_lpm_upd`` 443         killed
22    datapath  ``brl_lpm_plan`` 218        survived
23    datapath  ``brl_lpm_upd`` 134         survived
24    datapath  ``brl_lpm_plan`` 126        killed
25    datapath  ``brl_lpm_host`` 148        killed
26    datapath  ``brl_alloc`` 453           line gone
27    control   ``brl_cmd`` 722             killed
28    control   ``brl_cmd`` 344             killed
29    datapath  ``brl_cmd`` 679             killed
30    datapath  ``brl_cmd`` 409             killed
====  ========  ==========================  ==========

Row 6 indexes the generate block of level 16, which does not exist. The old
text of row 26 now appears on three lines of ``brl_alloc``, so it cannot be
placed.

We believe all four survivors are equivalent, and none has a waiver yet:

* Row 5 changes ``>=`` to ``>`` where a walk's level limit is clamped to
  ``NUM_LEVELS``. At equality the other branch loads ``walk_levels``, which is
  the same value. A Yosys equivalence check (``equiv_make``, ``equiv_simple``,
  ``equiv_induct``) of ``brl_lpm_pipe`` against the mutant, with the RAM
  wrappers and ``brl_lpm_level`` as black boxes, proved all 14,813 compare
  points. eqy with its default bit-level partitions did not finish in 15
  minutes.
* Row 17 resets ``req_way_q`` to 1. It is read only together with
  ``req_valid_q``, and each of the four places that raise ``req_valid_q`` load
  it in the same clock.
* Row 22 also marks the surviving ancestor as removed in a collapse. The free
  that this adds for its child bank is then overwritten, in the same block, by
  the ancestor's own free of the same pointer.
* Row 23 raises ``walk_start`` in every idle clock. Its only reader clears
  ``path_valid_q``, which no walk report sets while the engine is idle and
  which is not read before the next walk.

Rows 22 and 23 are waived with these reasons, which uses both waivers that
the table allows. Row 17 has no proof yet (the equivalence checks ran out of
time), so it still counts as a survivor, and the share of the route engine and
allocator stays out of ``make mutants`` until it is proved or a test catches
it. ``make mutants`` runs the shares of ``keyarb``, ``pipe``, ``probe``,
``acl_upd`` and ``cmd``. Rows 6 and 26 leave the table under the rule above,
and the draw that replaces them has not been made yet.
