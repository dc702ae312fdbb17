============
Known issues
============

This page lists every test that fails, every target that is missed and
every feature that is not built yet, each with its reason. Tests listed in
``dv/tests/known_failing.txt`` are run by ``make test`` and reported as
expected failures; one that starts to pass fails the run until it is taken
off the list.

Failing tests
=============

None. ``make test`` passes every test of ``dv/tests/tests.list``.

Missed targets
==============

* Setup timing of the full build at 3125 ps (``make synth``). The synthesis
  estimate meets the clock with 19.6 ps to spare, but the path report,
  which estimates wires from the area, misses by 206.0 ps. The failing
  paths are a channel's start time in the scheduler (the START_TIME write
  select, the 32-bit PERIOD add and the high-half select in one cycle) and
  the interpreter's count of program words left (three carry chains in a
  row). Both need an extra pipeline stage in the RTL; the clock is not
  relaxed.

The other figures, and the make target that measured each, are in the
README.

Features not built yet
======================

* The later hardware work of the requirements is not built: the linear
  decompressor interface, dispatch of memory BIST engines with repair data,
  a CRC check of each program, ECC on the prefetch RAM, and a self-test of
  the compare datapath.
* The OCC drives the core's own at-speed shift enable for launch-off-shift.
  The block has no port for it, so an LOS capture depends on that signal
  outside the block.

Weaknesses
==========

* Two PATTERN instructions with no step between them, reached in the middle
  of a run right behind steps of one cycle, cost one boundary-wait cycle,
  because the port engine takes one queue entry per cycle. The
  specification says a released boundary takes no cycle. The random
  programs avoid the case, and it is counted in BWAIT_COUNT when it
  happens.
* The line buffer of each prefetch ring (four lines) is sized from the worst
  run of writes to one bank. The tests reach runs of eight beats, not the
  sixteen of the analysis, so the sizing rests on the analysis alone.
* The Murphi pipeline model of the read path runs at a smaller size than the
  message model, never has two outside inputs on one edge, and leaves out
  the one-cycle request lag of the RTL. Its counterexamples 1 (list overflow)
  and 3 (a grant on the exit edge) have no directed test of their own in
  the fetch testbench.
* The gate-level cores are faulted on their capture logic only, because the
  testbench's wrapper model shifts the chains. Seven faults per core are
  simulated at the top level out of the 690 to 1244 that the case
  generator simulates.
* The fail log's record queue and channel-tag array are flip-flops, not
  RAM macros, because they need a read and a write in one cycle.
* The mutant table was run once before it was first committed. The rows
  were not changed by that run, except that two were then marked
  equivalent, which the runner proves again on every run.
* The top-level testbench writes START_LEVEL = 24 by default, which the
  small build refuses (its maximum is 4). ``make gate`` therefore runs its
  top-level test on the full build's netlist; the small build's netlist is
  checked for its reset only.
* The run time of the formal order proof depends on the machine's load: it
  took 81 s in an otherwise idle run and over ten minutes beside other
  jobs. ``make formal`` limits each proof to 2400 s, and a proof that runs
  out of time fails.
* The small build keeps its prefetch rings in flip-flops, so the layout of
  ``make pnr`` places no RAM macro. The full build is synthesized but not
  laid out.
