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

``dv/mutants/table.csv`` holds one row per mutant. Its first line is a comment
that says the rows are deliberate test bugs.

=========  ===================================================================
Column     Contents
=========  ===================================================================
id         Row number, never reused
file       RTL file that the fault goes into
line       Line number when the row was drawn
kind       ``control`` or ``datapath``
old        The line as drawn, without indentation or comment
new        The same line with the fault in it
test       Unit test that must catch it
waiver     Empty, or the reason a surviving mutant is accepted
=========  ===================================================================

A line is ``control`` when it is an ``if`` or ``case`` condition inside an
``always_ff`` or ``always_comb`` block, or when it is part of an assignment
there to a ``_q`` register or to a state, valid, ready, grant, count or pointer
signal. Every other line is ``datapath``.

The table holds at least 30 rows and is committed before any of its new rows
is run. Rows are never edited or reordered, apart from filling in a waiver or
moving a row to the line that now holds its old text. A row leaves the table
only when its old text is on no line of its RTL file or its fault no longer
builds, and it then moves to ``dv/mutants/dropped.csv`` with that reason. A
later draw only appends rows, and their ids continue after the highest id in
either file.

Units
-----

Each RTL file belongs to the unit test that exercises it, and every mutant in
the file runs against that test alone.

=========  ==========================================================  =========
Unit       Files                                                       Rows
=========  ==========================================================  =========
keyarb     ``brl_key``, ``brl_key_fifo``, ``brl_slot_arb``             3
pipe       ``brl_lpm_pipe``, ``brl_lpm_level``, ``brl_ram_lanes``      3
probe      ``brl_acl_probe``                                           3
acl_upd    ``brl_acl_upd``, ``brl_acl_clean``, ``brl_acl_stash``,      5
           ``brl_acl_port``
lpm_upd    ``brl_lpm_upd``, ``brl_lpm_plan``, ``brl_lpm_copy``,        9
           ``brl_lpm_host``, ``brl_lpm_reserve``
alloc      ``brl_alloc``, ``brl_alloc_bank``, ``brl_alloc_run``,       4
           ``brl_alloc_quarantine``, ``brl_alloc_reserve``
cmd        ``brl_cmd``, ``brl_cmd_regs``, ``brl_fifo``                 4
=========  ==========================================================  =========

``brl_fifo`` is also used by ``brl_alloc``, and we give it to ``cmd``, whose
test drives four of its instances. ``brl_top``, ``brl_pkg``, ``brl_ram_1rw``
and ``brl_rst_sync`` carry no mutants. The top level and the reset
synchronizer are exercised only by the top-level tests, ``brl_ram_1rw`` stands
in for the SRAM macros, and the hash and mask functions of ``brl_pkg`` are
shared with the testbench models, so a fault there would move both sides.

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

The 30 rows are shared over the seven units in proportion to their lines of
logic, with at least 3 per unit, and half of them are control lines. Within
each unit and kind, ``shuf`` orders the candidates with a random source derived
from seed 11 and the number of rows already in the table, and the first ones
are taken. The fault on a line is then chosen among its operator
sites with the same seed. Each drawn fault is linted with Verilator on its
unit test's file list, and one that does not build gives its place to the next
line in the shuffled order.

``draw --fill`` brings the table back to 30 rows after rows have left it. Each
unit aims at its share of the 30 on today's code, less the rows it still has,
and the new control rows bring the table back to 15 of them. Rows that a unit
keeps above its share are not taken away, so a smaller unit can end one row
short of its share, never below 3. Lines that already carry a row are skipped,
wherever they have moved to.

Lines that move
---------------

The RTL keeps changing after a row is drawn, so a row's line number soon
points elsewhere. The script places a row by its old text. Comments and
whitespace are ignored in the compare, so realigned or reformatted lines keep
their row. When the old text stands on exactly one line of the file, that line
is taken. When it stands on several, the script looks for the newest committed
version of the file that has the old text on the row's own line and follows
that line through a diff to today's file. If the line it lands on holds the
old text, it is taken, and otherwise the occurrence nearest the recorded line
number is taken (the earlier one on a tie). A row is ``line gone`` only when
its old text is on no line of the file.

For example, row 13 changes ``finish = 1'b1;``, which stands on nine lines of
``brl_acl_upd``, and the diff follow keeps it on the one it was drawn on.

A row can also be moved by hand to the line that now holds its old text,
keeping its fault. The three rows of ``brl_lpm_pipe`` were moved this way when
the pipe's banks were given input registers, and every one of them kept its
line and fault.

``python3 dv/scripts/mutants.py prune`` drops the rows whose line is gone and
the rows whose fault Verilator now rejects, by the same lint as the draw. It
also drops a row that the last run reported as ``not built`` if that run saw
the same sources. After a prune, ``draw --fill`` refills the table, and the
table is committed before the next run. Neither step simulates anything, and
both run their lints four at a time.

Running
-------

``make mutants`` runs ``python3 dv/scripts/mutants.py run`` for every unit.
The script first copies ``rtl/``, ``dv/`` and ``include/`` into one snapshot,
so that edits made during the run do not mix in. It builds and runs each
unmutated unit test from that snapshot, and a unit whose test fails there is
reported and fails the target. As soon as a unit's own test has passed, its
mutants are queued. Each mutant gets its own ``rtl/`` folder in
``build/mutants/m<id>/``, holding links to the snapshot and a copy of the one
file with the fault, and is built with Verilator and run with ``+SEED=11``,
four at a time.

A mutant build starts from the objects of its unit's unmutated build. Every
generated C++ file that comes out of Verilator unchanged gets its old time
stamp back, so make recompiles only the files that the fault changed, which is
mostly one or two. The Verilator runtime objects are compiled once and copied
into every unmutated build. The unit tests are compiled at ``-O1`` (``-O0``
for the code that runs once), because each one runs for seconds and its build
is most of the cost.

=============  ===============================================================
Result         Meaning
=============  ===============================================================
killed         The test printed ``TEST FAILED``, or an assertion fired
survived       The test ended with ``TEST PASSED``
equivalent     Survived, and the row's eqy check proves it equivalent
waived         Survived, and the waiver gives another reason
not built      Verilator or the C++ compiler rejected the copy, which is no kill
line gone      The old text is on no line of the file
timed out      No verdict within five times the unmutated run time plus 60 s,
               and at least 120 s
no verdict     The test stopped without a final line
not run        The unit test fails without the mutant
=============  ===============================================================

The watchdog in each testbench counts clocks and prints ``TEST FAILED``, so a
mutant that hangs the design is killed. A wall-clock time-out is not a kill.
The target fails on any survivor without a waiver, any time-out or missing
verdict, more than two plain waivers, and a table of fewer than 30 rows. Its
report goes to ``build/mutants/report.txt`` and ``build/mutants/report.csv``.

Proofs and waivers
------------------

A survivor needs a new test, or a proof with eqy that the change is
equivalent. A proved row has a waiver that starts with ``equivalent`` and an
eqy configuration in ``dv/mutants/m<id>.eqy``, and ``make mutants`` runs that
proof again each time the row survives. A failed proof counts as a survivor.
The proof reads the gold design from ``rtl/`` and the gate from a copy with the
fault in it. Any other waiver is a plain reason, and at most two rows may carry
one.

Results
-------

The table holds 31 rows, numbered from 3 to 46, and 16 of them are control
lines. Fifteen rows are in ``dropped.csv``, fourteen because their old text is
on no line of its file and row 6 because it no longer builds (it indexes the
generate block of level 16, which does not exist). Rows 31 to 46 were drawn by
``draw --fill`` after rows had left, and the table was committed before they
were run. Row 16 is the one row above 30. Its old text is still in
``brl_lpm_upd``, so it keeps its place, and rows drawn since are never taken
out to make room.

``make mutants`` ran all 31 rows, after every unmutated unit test had passed,
and ran the eqy check of row 5 again because the row survived. Of the 31 rows,
28 were killed, row 5 is proved equivalent and rows 17 and 23 are waived, so
the target passes. The places are the lines at the time of the run.

====  ========  ===============================  ==========
Row   Kind      Place                            Result
====  ========  ===============================  ==========
3     datapath  ``brl_slot_arb`` 80              killed
4     control   ``brl_lpm_pipe`` 579             killed
5     control   ``brl_lpm_pipe`` 224             equivalent
9     datapath  ``brl_acl_probe`` 129            killed
10    control   ``brl_acl_upd`` 446              killed
13    datapath  ``brl_acl_upd`` 372              killed
16    control   ``brl_lpm_upd`` 422              killed
17    control   ``brl_lpm_host`` 257             waived
21    datapath  ``brl_lpm_upd`` 387              killed
23    datapath  ``brl_lpm_upd`` 122              waived
25    datapath  ``brl_lpm_host`` 164             killed
27    control   ``brl_cmd_regs`` 291             killed
28    control   ``brl_cmd`` 282                  killed
29    datapath  ``brl_cmd_regs`` 244             killed
30    datapath  ``brl_cmd`` 347                  killed
31    control   ``brl_key_fifo`` 93              killed
32    control   ``brl_key_fifo`` 109             killed
33    control   ``brl_acl_probe`` 192            killed
34    control   ``brl_acl_probe`` 439            killed
35    datapath  ``brl_lpm_pipe`` 292             killed
36    control   ``brl_acl_upd`` 602              killed
37    datapath  ``brl_acl_clean`` 207            killed
38    datapath  ``brl_acl_upd`` 405              killed
39    control   ``brl_lpm_upd`` 385              killed
40    datapath  ``brl_lpm_plan`` 277             killed
41    datapath  ``brl_lpm_upd`` 545              killed
42    control   ``brl_alloc`` 487                killed
43    control   ``brl_alloc`` 576                killed
44    datapath  ``brl_alloc`` 316                killed
45    datapath  ``brl_alloc_bank`` 106           killed
46    control   ``brl_lpm_plan`` 106             killed
====  ========  ===============================  ==========

Row 5 changes ``>=`` to ``>`` where a walk's level limit is clamped to
``NUM_LEVELS``. At equality the other branch loads ``walk_levels``, which is
the same value. The line feeds only ``carry_d``, so ``m5.eqy`` cuts both
designs down to the logic cone of ``carry_d`` and eqy proves them equal in
about 30 s. The same check fails on a fault that does change the clamp
(``NUM_LEVELS - 1``), so it does compare the line. eqy on the whole of
``brl_lpm_pipe`` with its default partitions did not finish.

Row 16 lets the route engine leave ``ST_COMMIT`` in the first clock of its
commit write, whether the node bank granted it or not. The unit test's bank
model gives slots to lookups at random, and ``node_req_stable`` in
``brl_lpm_upd_chk`` fires when the commit request is dropped without its
grant.

Row 17 resets ``req_way_q`` to 1. Outside a request it is read only in
``H_LOOK``, which follows a request, and every request loads it. This is an
argument, not a proof. eqy cannot compare two different reset values, because
it cuts both designs at matched flops and leaves the rest free, so the row
carries one of the two plain waivers.

Row 23 raises ``walk_start`` in every idle clock. Its only reader in
``brl_lpm_plan`` clears ``last_any_q`` and ``keep_any_q``, which no walk report
sets while the engine is idle and which ``brl_lpm_plan`` reads only after the
next walk, whose start clears them anyway. It carries the other plain waiver.

Row 33 resets ``probe_valid_s2`` to 1. In the first clock after reset, stage 2
compares the bank words it still holds against its own key, which is not
reset, and a lookup that was in flight when reset came can give a hit with no
lookup behind it. The probe unit test runs hitting lookups into its
mid-stream reset with their key held on the intake, which kills the row. The
held key hits a rule in a bucket, because reset clears the live bits of the
stash, which is in the probe.

The run took 508 s on the shared 8-core machine, at a load average of 20 to
33 with other builds beside it. The unit tests have no length option, so every
mutant runs its test in full.

Late read data probe
--------------------

A bank macro drives its read data on every enabled clock, writes included, and
on a write it shows the old word of the written address. The behavioural model
in ``brl_ram_1rw`` does the same. An engine that takes a word after another
access to the same bank, either one clock late or from the bank output left
over from an older read, gets a different word on silicon. We planted such
bugs by hand to see whether the tests catch them. They are deliberate test
bugs, each one small edit on a copy of ``rtl/`` under ``build/probe/``, and
they are not rows of ``table.csv``, whose rows only the draw may add.

Where the engines take read data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every RAM here has a registered output, so a word is there in the clock after
its access, and an engine has at most one access to a RAM in flight.

=======================  ==========================  ================================  ==============================
Engine                   RAM                         Read data taken                   Access in between
=======================  ==========================  ================================  ==============================
``brl_lpm_copy``         node bank of the copied     ``window_q``, in the clock after  None. The next request is
                         level, result bank          the grant (``rdata_valid_q``)     loaded in that clock, so it
                                                                                       reaches the bank two clocks
                                                                                       after the read at the
                                                                                       earliest.
``brl_lpm_host``         host way banks              ``bucket_q``, in the ``*_DATA``   None, for the same reason.
                                                     state after each grant            Every use of ``bucket_q``
                                                                                       follows its own read, and a
                                                                                       write goes back to the bucket
                                                                                       just read.
``brl_acl_port``         ACL way banks of the tuple  ``bucket_q``, one clock after     None. The engine issues its
                                                     the grant (``return_q``)          next request when the data
                                                                                       lands, or on a write's grant
                                                                                       during a move.
``brl_acl_clean``        cleanup list RAM            ``list_rdata`` in                 None. Records are written
                                                     ``CLEAN_FETCH``, then             only while a batch is staged,
                                                     ``current_q``                     and commands wait for the
                                                                                       cleanup.
``brl_alloc``            map, next, prev and head    ``ST_PAGE_DATA``,                 None. The RAMs are private to
                         RAMs                        ``ST_PAGE_READ`` and              the allocator, and the head
                                                     ``ST_LINK_WRITE``                 write in ``ST_LINK_WRITE``
                                                                                       goes to the address read in
                                                                                       the clock before.
``brl_alloc_reserve``    reserve table               ``table_rdata`` in the take or    None. The take or refill
                                                     refill clock                      writes the address it read.
=======================  ==========================  ================================  ==============================

No engine can write a RAM in the clock after it reads it, so a write cannot
land between a read and its capture with today's request spacing. A late
capture in the route and ACL engines can only be overrun by a lookup. In the
allocator the words of the map, next and prev RAMs are last used in
``ST_UNLINK``, the clock of their first write, and the head word used in
``ST_LINK_BACK`` was written back to its own address, so a late use there would
still see the word it read. The one place where a word is used after the
engine has written the same bank is a result copy, where two writes of the new
array can follow each other and draw on the same old word in the window.

Planted bugs
~~~~~~~~~~~~

Each bug below was run against the unit test of its engine and the top-level
tests ``hazard_*``, ``race_*``, ``route_random`` and ``acl_fill`` on the small
build at seed 11. The unmodified design passes all of them. A bug is killed by
a test that prints ``TEST FAILED`` or fires an assertion. Lines are those of
the RTL files when the copies were made.

====  ======================  ==================================  ======================  ===============================
Bug   File and line           Edit                                Access in between       Caught by
====  ======================  ==================================  ======================  ===============================
L1    ``brl_lpm_copy`` 166    ``rdata_valid_q`` also set after a  The copy's own write    ``unit_lpm_upd``,
                              write, so the window takes the                              ``hazard_route_copy``
                              word the write returns
L2    ``brl_lpm_copy`` 145    The newest window word of a result  Own write or a lookup   ``unit_lpm_upd``,
                              copy comes from the bank output                             ``hazard_route_copy``,
                              rather than ``window_q[1]``                                 ``race_vrf``, ``race_mixed``,
                                                                                          ``route_random``
L3    ``brl_acl_port`` 148    ``bucket_q`` also loaded in the     The engine's own write  survived
                              clock after a command or cleanup
                              write (new flag ``wrote_q``)
L4    ``brl_acl_port`` 148    ``bucket_q`` loaded again one       A lookup                ``unit_acl_upd``,
                              clock late (``land_q``)                                     ``hazard_acl_moves``, every
                                                                                          ``race_acl_*``, ``race_vrf``,
                                                                                          ``race_mixed``,
                                                                                          ``race_reset_mid``,
                                                                                          ``race_default_action``,
                                                                                          ``acl_fill``
L5    ``brl_lpm_host`` 203    ``bucket_q`` loaded again in the    A lookup                ``unit_lpm_upd``
                              first clock of ``H_LOOK``, one
                              clock late
L6    ``brl_lpm_copy`` 218    ``window_q[1]`` alone reloaded in   The copy's own write    ``unit_lpm_upd``,
                              the clock after a write (new flag                           ``hazard_route_copy``
                              ``wrote_q``), with no shift
====  ======================  ==================================  ======================  ===============================

L1 and L6 are the bugs that the hazard tests were written for. After a write
of a copy, the window takes the word that the write returns, which on silicon
is the old word of the new array, and a later write of the same copy that
draws on the window gets it. L1 also shifts the older window word out, and L6
only replaces the newest one. Among the top-level tests only
``hazard_route_copy`` catches them, with 30 wrong next hops on its /20 routes,
which sit in result arrays. The race tests and ``route_random`` pass.

This does not yet show that ``hazard_route_copy`` depends on the word a write
returns. We ran L1 and L6 again on copies whose RAM model keeps its read data
across a write (``rdata`` loaded only when ``we`` is low), and
``hazard_route_copy`` failed there with the same 30 mismatches and the same
next hops. The unmodified design passes ``hazard_route_copy`` and
``unit_lpm_upd`` on that model. We did not trace the failing copies. A likely
path is ``brl_ram_lanes``, which enables only the written lanes on a write,
so the other lanes go on showing the last word read there, often a lookup's,
in both models. The unit test is stronger here, because its bench drives noise on every
bank output in a clock that follows no read, so any capture outside the clock
after a read fails it on any RAM model.

L2 and L4 are also caught by assertions. In L2 the write request of a result
copy changes while it waits for its grant, which ``res_req_stable`` in
``brl_lpm_upd_chk`` reports. In L4 the ACL checker sees a write that drops a
rule or a cleanup write that does not copy the active live bits.

L5 made ``hazard_host_moves`` and ``race_host_moves`` print route mismatches
and wrong completions, but neither test ended before the 900 s limit of the
run script, so by our rule they did not kill it. Their round loops picked
routes with unbounded ``do ... while`` loops over the routes that the model
holds, and a draw that finds no candidate spins without simulation time
passing, where the cycle watchdog never fires. A test now ends with a failure
after a million draws in one time step. The probe runs above predate that
guard.

L3 survived every test, and we think it cannot be seen. After a write, the
port's bucket register is not read again before a new read of the same way
lands. A plain add or delete finishes on its write, a cleanup write is followed
by the read of the next bucket, and a move step issues the reads of its next
two buckets on the grant of its write. The last step of a move writes the new
rule into the first bucket of the path from a fresh read of that bucket. This
is an argument, not a proof, and no eqy check was run. No new test was written
for it.

Bug L1 was run as below, and each other bug in its own copy in the same way,
with the unit test of its engine. ``TOP_TESTS`` lists the three ``hazard_*``
tests, every ``race_*`` test of ``dv/tests/ci_tests.txt``, ``route_random`` and
``acl_fill``::

  mkdir -p build/probe/m1
  cp -r rtl dv include Makefile build/probe/m1/
  # edit build/probe/m1/rtl/brl_lpm_copy.sv
  cd build/probe/m1 && make test BUILD=small SEED=11 JOBS=2 UNIT_TESTS=lpm_upd \
    TOP_TESTS="hazard_route_copy hazard_host_moves hazard_acl_moves race_route_flap ..."
