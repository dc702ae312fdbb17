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

Weaknesses
==========

* Two PATTERN instructions with no step between them, reached in the middle
  of a run right behind steps of one cycle, cost one boundary-wait cycle,
  because the port engine takes one queue entry per cycle. The
  specification says a released boundary takes no cycle. The random
  programs avoid the case, and it is counted in BWAIT_COUNT when it
  happens.
* ``top_worst_bank_run`` reaches runs of sixteen writes to one bank at the
  top level, but it does not place them against the victim's ring reads,
  which the pins do not show. A copy of the design built with a two-line
  buffer passed it, while ``fetch_worst_bank_run`` failed on that copy, so
  the line buffer sizing is shown by the unit test alone.
* The Murphi pipeline model of the read path runs at a smaller size than the
  message model, never has two outside inputs on one edge, and leaves out
  the one-cycle request lag of the RTL.
* At the RTL's sizes the in-order list cannot fill, because a channel lists
  at most five bursts against eight entries (three against four in the
  small build). ``fetch_list_overflow`` therefore shows the sequence of
  counterexample 1 and the bound, but never a request held back by a full
  list.
* The gate-level cores are faulted on their capture logic only, because the
  testbench's wrapper model shifts the chains (Top-level verification,
  Sites that are not modelled). ``make test`` runs 30 detected faults of
  each core in bit mode, 5 of them also in core and pattern mode, out of
  the 508 to 974 that kyupy detects. Every detected fault runs only in
  ``make faults``, outside CI and in bit mode, where all 2382 matched. When
  the fail log drops records, ``cores_bit_faults`` checks them as a prefix
  and runs the job again with fewer channels. The testbench cannot see
  whether a channel's staging register was full, so it does not check that
  a drop was allowed, and a wrong drop is caught only if the job also drops
  records when it runs alone.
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
* The stimulus-order invariant is proved by formal and checked by the
  unit testbenches' cycle models, but it is not written as a concurrent
  assertion in the RTL.
