================
Mutation testing
================

Mutation testing measures whether the unit tests notice a wrong line of RTL.
A mutant is a deliberate test bug: a one-line change, such as ``&&`` turned
into ``||``, that is applied to a copy of ``rtl/`` and run against the test
that should catch it. Mutants never reach the product. The RTL has no switch,
define or parameter that selects one, and the copy is deleted once its test
has failed.

The first sample is 30 lines, drawn once at random across the units, half of
them in control logic and half in the datapath. Each later feature adds a
draw of its own from the lines it added. Every mutant must be caught by the
named test or be proved equivalent to the original RTL, and at most two may be
waived, each with a reason.

Mutant table
============

The mutants are kept in ``dv/mutants/mutants.tsv``, one tab-separated row
each. Comment lines start with ``#``. The header records, for every draw, the
exact ``draw_mutants.py`` and ``shuf`` commands, the seed and a checksum of
the candidate list, so that you can repeat the draw.

========= ==============================================================
Column    Meaning
========= ==============================================================
id        mutant name, ``M`` and a number that is never reused
unit      module whose file is changed
file      RTL file, from the repository root
line      line number of the change
old       text of the line before the change, without indentation
new       text of the line after the change
class     ``control`` or ``data``
operator  fault operator, see `Drawing mutants`_
test      test of ``dv/tests/tests.list`` that must catch the mutant
status    ``active``, ``equivalent: reason`` or ``waived: reason``
========= ==============================================================

Rows are only ever appended, and afterwards only their status changes,
except that a row whose line moves keeps its text and takes the line that
now does the same job: in another file, with its unit, when a unit is
split, or in the same file when lines added above it would leave another
copy of its text nearest to its old number. A row leaves
the table only when its mutant no longer builds or its line is gone from
the RTL, and the commit that removes it says which and why. A later draw
adds rows with new numbers and a new seed.

Drawing mutants
===============

``dv/scripts/draw_mutants.py`` takes the RTL files to draw from, a count and
a seed. It lists the candidate lines of each file, shuffles the whole list
once with ``shuf`` fed by a seeded random source, and walks the shuffled list
until every unit has its share. For example:

.. code-block:: sh

   python3 dv/scripts/draw_mutants.py --count 30 --seed sweetgum-1 rtl/sgi_wport.sv ...

A candidate is a line of a statement that the fixed operators can change:
the right-hand side of a continuous or procedural assignment, or the
condition of an ``if``. Comments, declarations, parameters, instances,
assertions, loop headers, ``FORMAL`` blocks and the reset branch of each
flop are not candidates. A line is control when it is an ``if`` condition,
or when the signal it assigns names a state, valid, ready, enable, count,
request or similar control signal. Every other line is data.

Half of the count goes to control lines and half to data lines, and each
half is split over the units in proportion to their candidate lines of that
class. Each drawn line gets one fault, picked from the line's choices by a
hash of the seed and the line's place:

============ ========================================================
Operator     Change
============ ========================================================
eq_ne        ``==`` and ``!=`` swapped
relation     ``<`` and ``>=`` swapped, ``>`` and ``<=`` swapped
add_sub      binary ``+`` and ``-`` swapped, outside index and cast sizes
and_or       ``&`` and ``|`` swapped
land_lor     ``&&`` and ``||`` swapped
drop_not     a ``~`` or ``!`` removed
const_0_1    a constant 0 made 1, or 1 made 0
index_off    a bit or element index moved down by one
cond_true    an ``if`` condition replaced by ``1'b1``
cond_false   an ``if`` condition replaced by ``1'b0``
select_0_1   the condition of a ``?:`` that is the outermost operator
             of an assignment replaced by ``1'b0`` or ``1'b1``
============ ========================================================

The ``select_0_1`` operator was added for the eighth draw, because a line
whose only fault site is a ``?:`` select had no operator and was never a
candidate. It makes such lines candidates, and it adds two choices to every
line that already was one and holds such a select. Draws from the eighth on
use the list above, which stays fixed. The first seven draws used the list
without ``select_0_1``, so their candidate checksums and faults are repeated
only with the draw script of their own commit.

A draw leaves out every line that a row of the table already changes. It
finds that line as the runner does, as the line nearest to the row's line
number that holds the row's old text, because edits above a line move it.

With ``--since COMMIT`` the draw takes only the lines that were added or
changed after that commit, so that a feature's draw falls on its own lines.
A line counts when ``git blame -w -M -C -C COMMIT..HEAD`` puts it on a
commit after ``COMMIT``. Blame follows a line that was moved or copied,
within its file or from another file of the same commit, back to the commit
that wrote it, so a line that only moved counts only if it was written
after ``COMMIT``. Changes of white space alone do not count. Every file of
a draw with ``--since`` must be committed, because blame reads the file of
``HEAD``.

A unit that is split into submodules also renames some signals, and blame
cannot follow a line whose text changed. Name each commit that only moves
and renames code with ``--refactor COMMIT``. A line that blame puts on such
a commit takes the status of the most similar line that the commit removed
from ``rtl/`` (a ``difflib`` ratio of at least 0.6), which blame then
follows further back. Where the commit removed several lines of that text,
the one whose two lines above and below are most like the new line's wins. A line of the commit that is like no removed line,
such as the wiring of a new submodule port, does not count. For example,
after the split of the port engine (``--refactor 9658041``), no line of
``sgi_wport_seq.sv`` counts for release 1.6, and in ``sgi_wport.sv`` the
PRPG lines count, although the split renamed the sequencer states in them.

The draws up to the ninth counted the lines of ``git diff COMMIT`` instead,
which takes every line of a file that a split creates as added. To repeat
one of them, use the draw script of its own commit.

The test of each row is the unit's own broadest test: the random test of the
unit's own testbench on the full build. You can name another with
``--test UNIT=TEST``.

A draw can be repeated only on the RTL it was drawn from, because the line
numbers and the candidate checksum depend on it. The first draw (seed
``sweetgum-1``) was made on the RTL of the commit "Add the top-level
testbench, reference model and tests". The commit that added the table
already had one more line in ``sgi_capseq.sv``, so a draw on its own RTL
gives another checksum and line 117 for M027. To repeat the first draw,
extract that commit's tree into a scratch folder, run the command of the
table header there with ``--table`` naming a new file, and compare the
result with the table. The rows must be equal except for a status that was
changed later (M006 and M022).

Running mutants
===============

``make mutants`` runs every row. ``dv/scripts/run_mutants.py --ci`` runs the
rows of the units listed in ``dv/mutants/ci_units.txt``, which holds every
unit that has rows and whose own tests pass, and ``--unit`` or ``--id`` pick
rows by hand. The runner refuses a listed unit without a row.

The runner first runs each named test on an unchanged copy of the RTL, which
must pass, or none of that test's mutants can count. Then, for every row, it
copies ``rtl/`` and ``dv/`` to a scratch folder under ``build/mutants``,
finds the old text on its line, writes the new text, checks that the copy
elaborates with slang, and runs the test with the same command as
``make test``. If edits above the line have moved it, the runner changes the
nearest line that holds the old text and reports its new number. Runs of
blanks inside the line do not count, because the formatter realigns a line
when a name next to it grows. Each row
ends with one result:

=========== ===============================================================
Result      Meaning
=========== ===============================================================
KILLED      the test failed: an assertion, a scoreboard error or the
            testbench's cycle watchdog
SURVIVED    the test passed
EQUIVALENT  the test passed and eqy proved the mutated unit equal to the
            original
NO BUILD    the copy does not elaborate; this is not a kill
LINE GONE   the file no longer holds the old text; the table must be fixed
TIMEOUT     the run exceeded its wall-clock limit; this is not a kill
ERROR       the unchanged test fails, or the row cannot be run
=========== ===============================================================

The runner exits with an error unless every selected row is KILLED,
EQUIVALENT, or SURVIVED with a waiver. Results are written to
``build/mutants/results.tsv``.

Survivors
=========

A surviving mutant shows a gap in the tests, and you close it in one of
three ways.

* Add a test, or extend the unit's test, that fails on the mutant and passes
  on the RTL. Then name that test in the row.
* If the change cannot be seen at the unit's ports, set the status to
  ``equivalent:`` and the reason. The runner then proves the mutated unit
  equal to the original on the small build, on every run, and a proof that
  fails, times out or cannot be run makes the row a survivor again or an
  error. Every proof is unbounded, as described in `Equivalence proofs`_.
* Waive the row with ``waived:`` and the reason. At most two rows of the
  table may be waived.

Never weaken the RTL or its assertions to catch a mutant.

Equivalence proofs
==================

By default the runner proves a row with eqy. Gold and gate are matched at
the unit's ports and at every flop of the same name (``_q``), and each
partition is proved on its own:

* a partition that holds no flop is proved by eqy's ``sat`` strategy at
  depth 1, which is exact for logic without state
* a partition that holds a flop is proved by SymbiYosys in prove mode with
  ABC's ``pdr`` engine, which is unbounded

The runner first lets eqy cut the partitions (``eqy -m``), reads each
partition's netlist for flops and then writes the configuration that gives
each partition its strategy. Note that eqy's ``sat`` strategy must never get
a partition with a flop. It turns the gate's flop into an ``$anyinit`` cell
and then solves with ``-set-init-undef -set-def-formal``, two constraints
that no initial state meets, so its base case has no trace and it reports
a differing flop as proved. It passed the change of M075 in this way,
although ``capseq_selftest`` kills it. With ``pdr`` the partition of
``closed_q`` fails for M075, as it must.

A change that makes two matched flops differ while the ports stay equal
cannot be proved partition by partition. For such a unit you add a harness
``dv/mutants/equiv/<unit>.sv`` with a module ``<unit>_equiv``. When it
exists, the runner proves the unit's rows with it instead of eqy. It reads
both copies, renames them ``<unit>_gold`` and ``<unit>_gate``, turns each
flop output into a port of the same name (``expose -dff``) and proves the
harness with ABC's ``pdr`` engine. The harness instantiates both copies on
the same inputs, holds reset in the first cycle and asserts that the ports
stay equal. Where the proof needs more than that, it asserts relations of
the flops as well, and these are proved with the ports, never assumed.

``dv/mutants/equiv/sgi_capseq.sv`` asserts equal ports, equal ``req_q``,
``fall_wait_q``, ``window_q`` and ``timeout_q``, and that ``owned_q`` and
``closed_q`` differ only while ``window_q`` is zero. The same harness fails
on the change of M075 and on a change of the ``timeout_q`` term that reads
``closed_q``.

``dv/mutants/equiv/sgi_prpg.sv`` asserts equal ports and state, and that
the taps differ only while the state is zero.

Results
=======

The first draw (seed ``sweetgum-1``) took 30 lines from the candidates of 20
units, 15 control and 15 data, and they fell in 13 units. The second draw
(seed ``sweetgum-2``, rows M031 to M036) took 6 of the 28 candidate lines
that release 1.1 added to the interpreter and the port engine for the
decompressor control and the pattern release, 3 control and 3 data. The
third draw (seed ``sweetgum-3``, rows M037 to M044) took 8 of the 235
candidate lines that release 1.2 added to the interpreter, the port engine,
the compare unit and the fail log for memory BIST dispatch, 4 control and
4 data, and names the test of each feature. The fourth draw (seed
``sweetgum-4``, rows M045 to M050) took 6 of the 141 candidate lines that
release 1.3 added for the program CRC check to the CRC unit, the
interpreter, the scheduler and its timer, the read port, the prefetch
channel, the channel registers and the channel, 3 control and 3 data. Two
lines fell in each of ``sgi_crc``, ``sgi_interp`` and ``sgi_sched``. The
draw named the test of the check for each unit with ``--test``, which the
table header does not record:

.. code-block:: sh

   --test sgi_interp=interp_crc_run --test sgi_axi_rd=fetch_reserve
   --test sgi_prefetch_chan=fetch_pass --test sgi_chan=top_crc_random

``interp_crc_run`` runs a pass and then the job over the same program, so
it exercises the interpreter's CRC in VERIFY and in RUN. The CRC unit keeps
its own ``crc_random`` and the scheduler its ``sched_random``, whose model
covers the VERIFY entries and exits.

The fifth draw (seed ``sweetgum-5``, rows M051 to M058) took 8 of the 99
candidate lines that release 1.4 added or changed for the ring ECC in the
encoder and decoder, the read port, the prefetch banks, rings and buffer,
the register files, the isolation controller and the scheduler, 4 control
and 4 data. Three lines fell in ``sgi_regs``, two each in ``sgi_axi_rd``
and ``sgi_prefetch_chan`` and one in ``sgi_prefetch``. Before the table was
committed, the test of each row on ECC logic was set by hand to the ECC
test of its unit, because the units' random tests never make an ECC error
or arm an injection: ``regs_ecc`` for M051 and M058, ``fetch_ecc_double``,
``fetch_ecc_inject``, ``fetch_ecc_banks`` and ``fetch_ecc_single`` for the
fetch path. M053, a bound of LOG_CTRL's SIZE_LOG2 check, kept
``regs_random`` and survived it: the test passes with the mutant, which
refuses every LOG_CTRL write of a valid size. ``top_reg_map`` kills it and
is now its test.

The sixth draw (seed ``sweetgum-6``, rows M059 to M062) took 4 of the 14
candidate lines that release 1.5 added for the compare self-test to the
channel registers, the isolation controller and the POLL datapath of the
port engine, 2 control and 2 data. The tests of M060 (``iso_selftest``) and
M061 (``port_selftest_poll``) were set by hand before the table was
committed, because the units' random tests run no self-test job.

The seventh draw (seed ``sweetgum-7``, rows M063 to M072) was made over the
same files and commit as the sixth and took the 10 candidate lines that the
sixth had left, all of them control lines. The count of 20 gives half to
each class, so the control half took every line and the data half, with no
line left, took none. Seven lines fell in ``sgi_iso`` and one in each of
``sgi_wport``, ``sgi_regs_chan`` and ``sgi_capseq``. The tests of M063
(``port_selftest_parallel``) and M067 (``iso_selftest``) were set by hand
before the table was committed, because the mutated term is taken in
self-test jobs. The two draws together hold every line that release 1.5
added or changed in their six files and that was a candidate under the
operators of their time.

The eighth draw (seed ``sweetgum-8``, rows M073 and M074) was made over the
same files and commit with the operator list that includes ``select_0_1``.
It took the only two candidate lines that the seventh had not drawn, the
loopback select of the port engine for WSO and for WPO, both data lines,
with a count of 4. M074 forces the serial select to WSO, which only a
self-test job can see, so its test was set by hand to
``port_selftest_serial`` before the table was committed. The ninth draw
(seed ``sweetgum-9``, rows M075 to M095) took all 21 remaining candidate
lines of ``sgi_capseq``, all control lines, with a count of 42 and no
``--since``, so that the request gate, which is older than release 1.5, is
covered by a draw of the whole unit. Two rows fell on the gate's lines but
not on their isolation term, because each line's fault is picked by the
hash: M085 removes the inversion of the acknowledge in ``raise`` (line
53), and M087 turns the hold term of ``req_q`` into an OR (line 64). M027 and M072 already lay
on two other lines of the unit, and the draw left them out.

Three rows of earlier draws (M014, M034 and M036) sit on a line that now
has two copies in its file, and their line numbers were moved to the copy
they were drawn from, because the runner follows a moved line to its
nearest copy. Release 1.3 added lines to ``sgi_interp.sv`` ahead of both
copies of M034's line, which left the reset copy nearest to the old number.
The runner then mutated the reset value of PC, which every job start
overwrites, and the row survived. Its line number was moved again, to the
copy in the job start branch (line 772). Release 1.4 added lines to
``sgi_interp.sv`` between the two copies, which again left the reset copy
nearest, and the row survived the first run of release 1.4 in the same way.
It now names the job start copy at line 778, where it is killed.

The port engine was later split into ``sgi_wport``, ``sgi_wport_intake``
and ``sgi_wport_seq``. M018 and M023 moved to ``sgi_wport_intake``, and
M019, M020, M035, M036, M038 and M041 to ``sgi_wport_seq``, each with its
text unchanged and the exact line of its new file. M036 now names the
decompressor control's copy of its line, the copy it was drawn from. Before
the split, lines added above both copies had left the SelectWIR copy
nearest to its old number. M063 stayed in ``sgi_wport.sv``.

The interpreter was split in the same way into ``sgi_interp``,
``sgi_interp_intake`` and ``sgi_interp_issue``. M031, M032 and M048 moved
to ``sgi_interp_intake``, and the other rows of ``sgi_interp`` stayed in
``sgi_interp.sv``. M034 stays at line 778, and after the split the job
start copy of its line is again the nearest one.

M100 names the flush copy of its line in ``sgi_interp_issue.sv``, which has
three copies. The function that multiplies a SHIFT's count by the port
width was added above all three, which left the reset copy nearest to the
old number, so the row's line number was moved to the flush copy (line
558).

M008, an add of the fail log's reserved count, left the table because its
line is gone: the reserved count now flips bits through carries taken from
the registered count, to meet the clock. M015, an index of the read port's fill-slot count, left
the table for the same reason: release 1.3 removed that count from
``sgi_axi_rd``, and the runner reports the row as LINE GONE. M030, a
constant of the scheduler's compare of the timer's high half plus one with
START_TIME, left the table in release 1.4 for the same reason: each
magnitude compare of ``sgi_sched_time`` is now the carry out of a prefix
subtraction, to meet the clock, and the old line is gone. M002, an OR of
the interpreter's operation push, left the table in release 1.6 for the
same reason: the PRPG instruction shares the SEED sequence and pushes no
operation, so the line reads ``(seed_fire && !seed_prpg_q) || (decode_fire && instr_op)``.

The table below gives the ``make mutants`` run after the seventh draw (69
rows, 3 jobs). Release 1.4's first run also reported M030 as LINE GONE, and
that row then left the table, and M034 was killed in its own run after its
line number was moved to its job start copy.

========== ===== ================================================
Result     Rows  Measured by ``make mutants``
========== ===== ================================================
KILLED     64    by the named test, the eight rows of the fifth
                 draw, the four of the sixth and the ten of the
                 seventh among them
EQUIVALENT 3     M006, M022 and M037, each a default assignment
                 that is overridden on every path where it could
                 be seen, proved by eqy (M022 with the CRC unit's
                 state partition proved by ABC)
waived     2     M031, a guard of the interpreter's direct release
                 that is always true while it decodes, which the
                 assertion ``reads_committed_a`` checks; eqy cannot
                 prove it at the unit's ports. M042, a default of
                 the fail log's staging that is used only in a
                 cycle in which the staging register is not
                 written; eqy proves every partition but that
                 register, whose proof needs the bound that
                 ``staging_bound_a`` checks
========== ===== ================================================

The rows of the eighth and ninth draws were run with
``dv/scripts/run_mutants.py --id``, with the simulator command of
``make mutants`` and 3 jobs. The earlier rows were not run again, and no
RTL file has changed since the run above was recorded.

========== ===== ================================================
Result     Rows  Measured by ``run_mutants.py --id M073 ... M095``
========== ===== ================================================
KILLED     21    by the named test, M073 by ``port_random``, M074
                 by ``port_selftest_serial``, 14 rows by
                 ``capseq_selftest`` and M076, M078, M081, M084
                 and M089 by ``capseq_handshake``
SURVIVED   2     M088 and M090, see below
========== ===== ================================================

Five rows of the ninth draw first survived ``capseq_selftest``, which runs
only short windows and checks ``idle_o`` only in self-test jobs.
``capseq_handshake`` was added for them. It checks ``idle_o`` in every
cycle against a model of the four-phase handshake, lowers the acknowledge
late so that the handshake closes on the last cycle of the window or one
cycle after it, cuts a window short by lowering RUN, holds RUN for 70,000
cycles without a step and runs the longest window of 65,535 cycles. It
catches all five, and their rows now name it.

M088 and M090 set ``closed_q`` and ``owned_q`` to 1 instead of 0 while RUN
is low. Both flops are read only together with a window that ends, and the
window counter is cleared in the same branch and reloaded, with both flops,
by the next step. Both rows are marked equivalent and are proved by the
harness of the capture sequencer in about 2 s each.

The rows of the eighth and ninth draws were run again with the new
equivalence proofs, with ``dv/scripts/run_mutants.py --id`` for M073 to
M095, the simulator command of ``make mutants`` and 3 jobs.

========== ===== ================================================
Result     Rows  Measured by ``run_mutants.py --id M073 ... M095``
========== ===== ================================================
KILLED     21    by the same tests as above
EQUIVALENT 2     M088 and M090, proved by the harness
========== ===== ================================================

The five rows marked equivalent were then run on their own with
``run_mutants.py --id``, 3 jobs and 2 eqy jobs each.

===== ========== ======= =================================================
Row   Result     Time    Proof
===== ========== ======= =================================================
M006  EQUIVALENT 349 s   eqy, 2498 partitions by ``sat``, 92 by ``pdr``
M022  EQUIVALENT 392 s   eqy, 2014 partitions by ``sat``, 139 by ``pdr``
M037  EQUIVALENT 141 s   eqy, 302 partitions by ``sat``, 60 by ``pdr``
M088  EQUIVALENT 1.4 s   harness of ``sgi_capseq``, ``pdr``
M090  EQUIVALENT 2.4 s   harness of ``sgi_capseq``, ``pdr``
===== ========== ======= =================================================

The whole table was then run with ``make mutants`` and 3 jobs, and the run
passed.

========== ===== ================================================
Result     Rows  Measured by ``make mutants`` (92 rows)
========== ===== ================================================
KILLED     85    by the named test
EQUIVALENT 5     M006, M022, M037, M088 and M090
waived     2     M031 and M042, as above
SURVIVED   0
========== ===== ================================================

The tenth draw (seed ``sweetgum-10``, rows M096 to M107) took 12 of the
122 candidate lines that release 1.6 added for logic BIST, 6 control and 6
data. It was the first draw whose ``--since`` follows moved lines, and it
names both unit splits with ``--refactor``. It was drawn over every RTL file
of the PRPG, the LBIST expansion, the interpreter, the port engine, the
register files and the channel, with ``--since b10f8dc``, the head of the
maintenance of release 1.5, which release 1.6 contains. With ``af9c14d``,
the last commit of release 1.5 before its maintenance, the maintenance's
own lines counted too (4 candidate lines in ``sgi_interp_out.sv`` and 15
that moved from ``sgi_wport.sv`` to ``sgi_wport_intake.sv``).

========================= ========== ======= ====
File                      Candidates Control Data
========================= ========== ======= ====
``sgi_lbist.sv``          46         42      4
``sgi_interp_issue.sv``   33         22      11
``sgi_interp.sv``         16         11      5
``sgi_wport.sv``          14         8       6
``sgi_prpg.sv``           10         6       4
``sgi_interp_intake.sv``  2          2       0
``sgi_regs_chan.sv``      1          1       0
========================= ========== ======= ====

No line of ``sgi_wport_intake``, ``sgi_wport_seq``, ``sgi_wport_poll``,
``sgi_interp_extract``, ``sgi_interp_out``, ``sgi_regs`` or ``sgi_chan``
counted. The lines of ``sgi_wport.sv`` are the PRPG's and those of the
response drop after an abort cycle. A count of 8 would have given the PRPG
no row, because its share of the data half rounds to none, so the count
was 12. The tests of seven rows were set by hand before the table was
committed, because the units' random tests do not aim at the PRPG and LBIST
paths.

===== ====================== ===== ================================= =========================
Row   Unit                   Line  Change                            Test
===== ====================== ===== ================================= =========================
M096  ``sgi_interp``         432   LBIST error exit never taken      ``interp_lbist_errors``
M097  ``sgi_interp``         277   every instruction a PRPG          ``interp_prpg_handoff``
M098  ``sgi_wport``          314   PRPG loaded whenever RUN is high  ``port_prpg_random``
M099  ``sgi_interp_issue``   508   PRPG flag of a SEED never taken   ``interp_prpg_handoff``
M100  ``sgi_interp_issue``   558   PRPG load pending after a clear   ``interp_prpg_handoff``
M101  ``sgi_lbist``          173   block loaded at its last pattern  ``lbist_random``
M102  ``sgi_interp_issue``   512   PRPG load never pending           ``interp_prpg_handoff``
M103  ``sgi_prpg``           46    taps cleared to all ones          ``prpg_random``
M104  ``sgi_lbist``          183   every capture taken as the last   ``lbist_random``
M105  ``sgi_lbist``          178   record count never stepped        ``lbist_random``
M106  ``sgi_lbist``          192   step fields default to ones       ``lbist_random``
M107  ``sgi_wport``          306   PRPG flag on every SHIFT          ``port_prpg_random``
===== ====================== ===== ================================= =========================

The rows were run with ``dv/scripts/run_mutants.py --id`` for M096 to
M107, the simulator command of ``make mutants`` and 3 jobs. Eleven were
killed by their tests, by an assertion or a scoreboard error. M103
survived ``prpg_random``. It sets the taps to all ones when a job start
clears the PRPG. The taps act only through a set top bit of the state,
which the clear zeroes, and a zero state stays zero until a load replaces
the taps, so the change cannot be seen. The row is marked equivalent and is
proved by the harness ``dv/mutants/equiv/sgi_prpg.sv``, which asserts equal
ports and state and that the taps differ only while the state is zero. The
same harness fails on a change of the taps' hold and on a change of the
seed load.

========== ===== ================================================
Result     Rows  Measured by ``run_mutants.py --id M096 ... M107``
========== ===== ================================================
KILLED     11    by the named test
EQUIVALENT 1     M103, proved by the harness of ``sgi_prpg``
========== ===== ================================================

After both splits, the 24 rows of ``sgi_interp*`` and ``sgi_wport*`` were
run again with ``run_mutants.py --id``. Each found its text, 21 were
killed, M022 was proved equivalent again and M031 survived with its
waiver. M004, which lets ``sgi_interp_out`` call a job ready before the
launch record of a first ATSPEED with LOS is queued, survived
``interp_random``. It was killed on the RTL of release 1.5 and survives on
release 1.6 before the interpreter split as well, because the random jobs
now carry LBIST blocks and rarely begin with such a step. The full test of
the interpreter now runs 200 jobs that begin with an ATSPEED with LOS after
its random jobs, and kills it.

The whole table was then run with ``make mutants`` and 3 jobs, after both
splits and the tenth draw, and the run passed. M022 was proved by eqy with
4635 partitions without a flop, and M103 by its harness in 79 s.

========== ===== ================================================
Result     Rows  Measured by ``make mutants`` (103 rows)
========== ===== ================================================
KILLED     95    by the named test, M004 by ``interp_random``
EQUIVALENT 6     M006, M022, M037, M088, M090 and M103
waived     2     M031 and M042, as above
SURVIVED   0
========== ===== ================================================

M044, which counts a DATA record made with the log disabled against the
wrong channel, is caught by the fail log's own assertions in
``faillog_data_disabled``, which end the run at its hundredth error.

M034, which starts PC at all ones, first survived ``interp_random``. The
testbench now checks PC in the cycle after the job start, and kills it.

The eleventh draw (seed ``sweetgum-11``, rows M108 to M111) took 4 of the 55
candidate lines that the decode lead and the new release holds added after
the maintenance of release 1.6, with ``--since 1227d2d``, over
``sgi_interp_lead``, ``sgi_interp_out``, ``sgi_interp`` and
``sgi_interp_issue``. ``sgi_interp_lead`` has no random test of its own, so
the draw named ``interp_release_holds`` for it.

===== ====================== ===== ================================= =========================
Row   Unit                   Line  Change                            Test
===== ====================== ===== ================================= =========================
M108  ``sgi_interp_lead``    114   K of every first step taken as 3  ``interp_release_holds``
M109  ``sgi_interp_lead``    56    K of a POLL taken as another's    ``interp_release_holds``
M110  ``sgi_interp_out``     288   direct release held without cause ``interp_release_holds``
M111  ``sgi_interp``         424   sequencer taken as stopped        ``interp_random``
===== ====================== ===== ================================= =========================

The rows were run with ``run_mutants.py --id``. M108 and M109 survived the
first form of ``interp_release_holds``, which had no first step but a
CAPTURE, and M110 survived ``interp_random``, whose jobs take the lead from
the interpreter. The test now sweeps the K table of the lead, and kills all
three. M110's row names it in place of ``interp_random``. M111 is killed by
``interp_random``, where a release comes while the testbench holds it.

The whole table was then run with ``make mutants`` in a run of the CI
checks on the current RTL, and the run passed.

========== ===== ================================================
Result     Rows  Measured by ``make mutants`` (107 rows)
========== ===== ================================================
KILLED     99    by the named test
EQUIVALENT 6     M006, M022, M037, M088, M090 and M103
waived     2     M031 and M042, as above
SURVIVED   0
========== ===== ================================================

The twelfth draw (seed ``sweetgum-12``, rows M112 and M113) was made on the
lines of the fetch request that keeps a complete first fill from asking for
bursts before dispatch, with ``--since 407c5d4`` over
``sgi_prefetch_chan``. The change rewrote two lines of one statement, both
control lines, so the draw of four took both, one fault each.

===== ====================== ===== ================================= =========================
Row   Unit                   Line  Change                            Test
===== ====================== ===== ================================= =========================
M112  ``sgi_prefetch_chan``  200   no request in the fill or verify  ``fetch_random``
                                   class
M113  ``sgi_prefetch_chan``  201   request only in a clear cycle     ``fetch_random``
===== ====================== ===== ================================= =========================

Both were run with ``run_mutants.py --id`` and killed by ``fetch_random``,
whose checker finds the first fills not done. Neither fault removes the
first fill flag from the request. Leaving it out gives the RTL before the
change, on which ``fetch_filled_decode_ahead`` and
``fetch_small_filled_decode_ahead`` fail with and without assertions.

The thirteenth draw (seed ``sweetgum-13``, rows M114 and M115) was made on
the lines that keep the first fill open until the decode ahead is ready,
with ``--since e98e907`` over ``sgi_prefetch_chan`` and ``sgi_chan``. Each
file has one such line, one of control and one of data, so the draw of two
took both.

===== ====================== ===== ================================= =========================
Row   Unit                   Line  Change                            Test
===== ====================== ===== ================================= =========================
M114  ``sgi_chan``           192   decode wait raised once the       ``top_random_programs``
                                   interpreter is ready
M115  ``sgi_prefetch_chan``  340   first fill done whenever the      ``fetch_random``
                                   decode wait is low
===== ====================== ===== ================================= =========================

Both were run with ``run_mutants.py --id``. M114 is killed by the cycle
watchdog of ``top_random_programs``, because a job whose interpreter is
ready before its fill ends never leaves PREP, and M115 by the fetch
checker, which sees a first fill done without a job. Leaving the decode
wait out of the first fill is caught by ``fetch_fill_decode_wait`` and by
``top_fill_decode_beyond``.

The whole table was then run with ``make mutants`` in a run of the CI
checks on the current RTL, and the run passed.

========== ===== ================================================
Result     Rows  Measured by ``make mutants`` (111 rows)
========== ===== ================================================
KILLED     103   by the named test
EQUIVALENT 6     M006, M022, M037, M088, M090 and M103
waived     2     M031 and M042, as above
SURVIVED   0
========== ===== ================================================
