============
Known issues
============

This page lists every test that fails, every target that is missed and
every feature that is not built yet, each with its reason, for release 1.6.
Tests listed in ``dv/tests/known_failing.txt`` are run by ``make test`` and
reported as expected failures; one that starts to pass fails the run until
it is taken off the list.

Failing tests
=============

``dv/tests/known_failing.txt`` lists no test, and ``make test`` passes
every test of ``dv/tests/tests.list``.

``dv/tests/known_failing_coverage.txt``, which lists the tests that fail in
the coverage build only, lists no test.

Missed targets
==============

Every target of the README is met, each measured by the make target named
with it.

Features not built yet
======================

None. Releases 1.1 to 1.5 build every item of the later hardware work of
the requirements: the linear decompressor interface, the dispatch of
memory BIST engines, the CRC check of each program, ECC on the prefetch RAM
and the self-test of the compare datapath. Release 1.6 adds the logic BIST
pattern source. The IEEE 1149.1 test access port for the safety
controller, planned as the next release, is not built yet, so the block
has no TCK, TMS, TDI, TDO or TRST_N port and the rows DR-25, DR-26 and
DR-29 of the review table have no test.

Weaknesses
==========

Design
------

* The boundary rule of the interface document is exact to the cycle: the
  step behind a boundary starts no earlier than four cycles after the
  PATTERN is released, so a PATTERN whose rule starts to hold in cycle t
  delays a step due before t + 4. A commit that finds the interpreter
  holding every earlier line holds the release of the PATTERN still being
  decoded until the lines are in hand, and a negative lead holds it until
  the decode is no longer behind. ``chanpath_lone_commit`` checks this with
  the commit of the last line swept from 4 cycles before to 30 cycles after
  the decode, its releases walked by the decode budget. In that sweep
  (seed 1) the last commit that cost no cycle came between five cycles
  before and twelve cycles after the decode, and the first wait of a sweep
  came behind a commit at the front in 187 sweeps and behind a negative lead
  in 326. ``chanpath_lone_bounds`` is the test that fails without the
  direct release.
* The interpreter runs at most nine records ahead of the port engine, so
  behind a long SHIFT it can decode what follows only in the last part of
  the SHIFT's run, whatever its length. The decode budget of the interface
  specification states this limit exactly, and ``chanpath_budget`` checks it
  to the cycle and one past it. The testbench's program generators hold
  their programs to it, or expect its waits, through one model
  (``dv/tb/sgi_budget.svh``).
* A run of PATTERNs whose first PATTERN is pushed fewer than three cycles
  before the step behind the run is due ends the job with UNDERRUN, not
  with a boundary wait, because the port engine learns of a boundary only
  from its entry in the step queue. The interface specification states this
  in its delivery figures, and ``top_boundary_late_pattern`` and
  ``chanpath_late_pattern`` check it. A program that puts many untimed
  instructions between a long step and a PATTERN can therefore underrun
  where a wait would serve.
* The interface specification bounds the decode behind the first timed step
  at dispatch by an earliest and a latest start, because how far it has gone
  depends on when the PRM handshakes and the first fill end. Begin cycles
  and BWAIT_COUNT are monotone in that start, but the wait at a single
  boundary is not: a release wait can grow with an earlier start, because
  the step in front of it ends earlier. The specification therefore bounds
  the sum of the waits up to each boundary, and so does the top-level
  replay.
* The count of PATTERNs in front of a step is 21 bits wide, so that a run
  of any length reaches the port engine whole. The port engine's test of
  the queue head against its credits is therefore 22 bits wide, and it is
  written as a carry-save stage and a carry tree because a plain add and
  compare would ripple.
* A commit holds the releases only when it finds the interpreter holding
  every earlier line. A commit that comes while earlier committed lines
  still wait outside the interpreter, because its buffer is full or they are
  on their way from the ring, holds nothing. The lines of such a commit lie
  behind those, and the interpreter takes up to a line a cycle, which keeps
  ahead of every SHIFT at D ≥ 2, but no test builds this case:
  ``chanpath_late_lines`` commits only at the front, and ``chanpath_random``
  still plans the step behind a PATTERN under slowly committed lines, and
  its first record, from the cycles in which the interpreter showed them.
* The hold of a commit at the front lasts until the interpreter holds its
  lines, because the cycles a committed line takes to reach it depend on
  the other channels' ring reads, which the lead cannot foresee. A program
  within the decode budget whose lines are in time can therefore still wait
  at a boundary when such a hold lasts into the fourth cycle before the step
  behind the PATTERN is due, as the interface specification states. No test
  places that case on purpose.
* The lead compares the decode with the account with the latest start, not
  with the slack of the program, so a decode that is behind that account by
  one cycle holds the release of the PATTERN it decodes until it first waits
  for room or stops, even where the program would have run without a wait.
  This happens when the last line of the first fill reaches the interpreter
  after the cycle in which the account decodes from it, which the
  specification leaves outside the programs that take no boundary wait. A
  cycle in which the decode lacks both the words and the room of its next
  instruction counts as a wait for words, so the lead can also drop where
  the account waits for room, until the next wait for room with the words
  in hand.
* The release path reads only registers and the compare of a commit at the
  front, and the lead's flop takes the cursor's advance and the decode's
  word conditions.
* Synthesis maps a plain add or multiply to a ripple chain, and it can
  turn a carry-selected increment back into one. The start time advance,
  the fail log's ring and reserved counts and the SHIFT's width product
  therefore rely on adders written as parallel-prefix trees and masks, and
  the fail log's overflow counts keep their upper bits plus one in a
  register, so that the late drop decision only selects. Slacks move by
  tens of picoseconds between runs when unrelated RTL changes, because the
  full build is synthesized flat and each of the sixteen channels is mapped
  on its own. The figures of the current RTL are given under Implementation
  below.
* A channel's start time advance is not precomputed into a register. An
  advance can fall in the first cycle of a new START_TIME or PERIOD, so the
  low halves of the two candidate sums are added in the same cycle from
  flops instead, and only the high half plus one is kept in a register.
* A PERIOD write that completes in the cycle that decides a timed entry is
  accepted, because STATE still shows IDLE then. The occurrence takes its
  class from the PERIOD before the write but adds the new PERIOD when it
  advances. A PERIOD of zero written in that cycle therefore advances
  START_TIME by zero, and unless the occurrence is aborted TIMED_EN stays
  set, so the channel meets the same start time once more, as a one-shot
  whose start has passed. This was found by reasoning. The random scheduler
  benches can write PERIOD in an entry cycle and model the same behaviour,
  and no test checks the zero case.
* The fail log's record queue and channel-tag array are flip-flops, not
  RAM macros, because they need a read and a write in one cycle. The tag
  array also keeps one DATA bit per place (512 flip-flops), so that a DATA
  record lost to a write error ends its channel's log.
* The step queue of each interpreter has a ninth place for the one
  boundary entry it can hold, which costs about 119 flip-flops per channel.
  The 21-bit count of PATTERNs in every step queue entry, the held step and
  the credit counter costs about 165 more. Both costs were measured by
  synthesizing the chan block of an earlier RTL with and without the
  part, outside the make targets, and were not measured again.

* The interface specification counts L_p up to the line that holds the
  next PATTERN's line-count word, and the interpreter takes L_p as the
  program gives it, so a program that counts only up to the next PATTERN
  word covers one line too few where that word ends its line. If the refill
  of that line is late, the PATTERN is not decoded when its boundary is due
  and the job ends with UNDERRUN. The program generators of the testbench
  and of ``dv/scripts`` count only up to the next PATTERN word, so
  ``top_refill_random`` moves such PATTERNs off the last word of the line
  with a SELECT 0, and the release hold tests set every L_p again by the
  definition. No other test places a late refill there on purpose.

* The interpreter's issue side takes the exit of a job alone, not the exit
  of a pass, because the pass exit settles late behind the start time
  compare. The issue side holds nothing in a pass and is cleared at the
  next job start, so the dispatch ready of a run that ended at END stays
  set through a later pass until that start, as it does in IDLE after
  every run. Only PREP and ARMED read it.
* After a pass of a program of no words ends, the fetch path's first-fill
  flag can rise in IDLE and stay until the next start. It is read only in
  PREP and ARMED, and the job's start clears it, so it has no effect.
  This was found by reading the RTL, and no test checks it.
* The first fill of a program of no words completes two cycles after its
  start, even while discarded bursts of its channel's earlier job are
  still outstanding, so such a job can enter RUN, where LENGTH_ERROR ends
  it, with reserved IDs still busy. Those bursts belong to no job and are
  counted as discards, so the IDs of RUN are not exceeded. This was found
  by reading the RTL, and no test places the case.

Verification
------------

* The decode budget model (``dv/tb/sgi_budget.svh``) does not model the
  operation queue that the interface specification now sizes in Delivery
  figures. A program whose MISR and CHECK wait for room there, so that END
  comes late, is taken as within the budget by the model, and no test
  places such a program.
* ``flushed_quiet_a`` of the prefetch channel does not cover the cycles
  after a start and a flush in one cycle, because the fetch testbench uses
  that pair as a restart. That an IDLE channel is quiet after a pass that
  ends in its entry cycle rests on three assertions together
  (``start_flush_empty_a``, ``classless_no_request_a`` and
  ``entry_exit_idle_a``), which ``top_crc_entry_exit`` reaches.

* The refill tests (``top_refill_records``, ``top_refill_steps`` and their
  small-build entries) bound the wait at the late PATTERN from below only:
  the step behind it may begin no earlier than four cycles after the first
  cycle in which its lines are committed, and BWAIT_COUNT must equal the
  delay of that step against the schedule without waits. When the release
  comes after that depends on how far the interpreter has decoded the late
  lines, which the pins do not show, so a release held longer than the
  specification allows is not caught.
* ``top_small_refill_records`` and the two ``top_small_refill_random``
  entries pass on the release 1.6 RTL without the release hold. A record of
  the small build carries at most 12 bits, so record 1 always lies in the
  first data word of its SHIFT and comes late only together with record 0,
  which the rule for the first record already covers. The full-build
  entries and ``top_small_refill_steps`` fail on that RTL.
* The full-build rows of ``top_hold_random`` passed on the RTL of the
  earlier hold in all 576 jobs. By reasoning from the earlier rule, the scan
  programs of the generators queue steps and records ahead of the first
  PATTERN behind the first step, so the decode waits for room soon after the
  last commit and that hold ends before the release is due.
  ``top_hold_shapes`` draws programs with few steps between the PATTERNs,
  and its full-build rows catch the earlier hold.
* ``hold_worked`` places its sweep from a first job whose second burst is not
  delayed, so the range follows the PREP and fill timing of the RTL under
  test. On the RTL of the earlier hold its first case had the last beat 16
  (small build) and 28 (full build) cycles ahead of the dispatch, and the
  fill set the dispatch in 35 and 23 of its 41 cases.
* The random release hold tests cannot see when a line reaches the
  interpreter, so they bound that cycle by ten cycles from the last beat of
  the line's burst, in commit order, and require no boundary wait only of
  jobs whose every word is within that bound of the cycle in which the
  account with the latest start decodes it. Reads of the other channel and
  writes of the bank could take a line past that bound, and a job whose
  lines came late is held only to its outcome and the model's pins. A job
  whose lines came just in time, but past the bound, is not required to
  take no wait.
* The constraint solver of the coverage build draws ``base_offset`` of
  ``sgi_gen_cfg`` only as 0 and 4, never 8 or 12, in a probe of 2,000 draws,
  where the simulator of ``make test`` gives all four about equally. Every
  generator program of the coverage build therefore starts in the first
  half of its line. ``top_hold_random`` draws the offset itself, and the
  other tests keep the solver's draw.
* ``top_periodic_abort`` aborts an occurrence in PREP only while the
  quiesce acknowledge is held back, and in ARMED 5 to 50 cycles after
  STATUS shows ARMED. An abort in PREP while the first fill or the decode
  is the part still running is not placed.
* The decode budget (``dv/tb/sgi_budget.svh``) takes the dispatch cycle as
  the cycle before the run start pulse, in which the channel path testbench
  dispatches the interpreter. It counts the lead from its own decode of the
  first step. ``chanpath_lone_commit`` gives it every
  line's hand-over, so that this decode follows the interpreter's; its
  decode of the last PATTERN matched the interpreter's in every run of
  seed 1. ``chanpath_late_lines`` dispatches 60 cycles after ready, so that
  the decode in front of the first wait for room is the same with any
  start.
* The budget reads from the ports that the interpreter holds three lines
  only in a cycle in which it is offered a line and does not take it. A
  committed line that has not been offered yet shows nothing, and only
  ``chanpath_late_lines`` has such lines, which the interpreter always
  takes in the cycle they are offered. A commit in the cycle of
  ``job_start_i`` counts as a commit at the front.
* A walk of the budget that ends in an underrun holds no release after the
  last cycle of decode it reached.
* ``tb_sgi_interp`` finds each commit at the front and the end of its hold
  itself, but takes the lead from the interpreter, so its random jobs do
  not check the lead's count. ``interp_release_holds`` checks the release
  against the lead's account run on the cycles it drove, in two jobs and in
  a sweep of the K table with a wait for words at the end of the K cycles
  and just after them. M110 of the mutant table survived ``interp_random``,
  whose jobs take the lead from the interpreter, and the sweep kills it.
  ``chanpath_late_lines`` checks the hold to the cycle against the decode
  budget, and ``chanpath_lone_commit`` takes the cycle in which each line
  was handed over and the first cycle of ready from what it saw at the
  interpreter's ports.
* ``make faults`` and ``make selftest-faults`` were last run on the RTL of
  release 1.5, and ``make lbist-faults`` on the release 1.6 RTL before its
  interpreter and port engine were split into submodules. Release 1.6 did
  not change the compare unit or the MISR, and every test passes on the
  split RTL, but these runs were not repeated on the current RTL.
* ``top_worst_bank_run`` reaches runs of twelve writes to one bank at the
  top level, the most that channels in RUN can make since release 1.3
  reserves FILL_SLOTS read IDs for first fills and passes. Runs of sixteen
  need four fills or passes in the reserve at once, which only
  ``fetch_worst_bank_run`` places. The top-level test does not place its
  runs against the victim's ring reads,
  which the pins do not show. A copy of the design built with a two-line
  buffer passed it, while ``fetch_worst_bank_run`` failed on that copy, so
  the line buffer sizing is shown by the unit test alone. The 33-cycle
  wait of the sizing analysis is not placed exactly by either test.
* The Murphi pipeline model of the read path runs at a smaller size than the
  message model, never has two outside inputs on one edge, and leaves out
  the one-cycle request lag of the RTL. It returns a line read from the
  ring one edge after the read, where the RTL takes two cycles, so it has
  at most one line read under way when an uncorrectable line is taken.
* Both Murphi models were made one ring line and one program line shorter,
  and the message model's list one entry shorter, when they took on the
  read-ID reserve and the ring ECC, to stay within the 300 s limit of
  ``make model``. At its new size the pipeline model's
  in-order list cannot fill, so only the message model checks the rule that
  a full list asks for no burst.
* At the RTL's sizes the in-order list cannot fill, because a channel lists
  at most five bursts against eight entries (three against four in the
  small build). ``fetch_list_overflow`` therefore shows the sequence of
  counterexample 1 and the bound, but never a request held back by a full
  list.
* ``fetch_grant_exit_edge`` finds the exit-edge grant from the cycle of its
  AR, which assumes that a granted AR is on the bus in the next cycle with
  ARREADY high. An exit-edge grant whose AR waits for ARREADY is covered
  only by ``fetch_flush_pending_ar``.
* The fetch checker tells that an AR after a complete first fill was asked
  for in RUN from the cycle in which the AR is first shown. A grant in PREP
  or ARMED whose AR waited in the queue behind one held by ARREADY is shown
  later than it was made, so the check can miss it.
  ``fetch_filled_decode_ahead`` keeps ARREADY high, where the check is
  exact. No other fetch unit test reaches the case: each of them passes on
  the RTL that still asked for bursts after a complete first fill, with and
  without assertions.
* The fetch checker's rule that a channel in its decode wait keeps asking
  for bursts starts its count again in every cycle in which an AR waits for
  ARREADY, because the queue can then hide a grant of the channel. In
  ``fetch_random``, where ARREADY is low at random, a stall is therefore
  caught only when it outlasts a run of cycles with ARREADY high.
  ``fetch_fill_decode_wait`` keeps ARREADY high, where every cycle counts.
  The fetch unit tests drive ``decode_wait`` themselves, so they do not
  check that ``sgi_chan`` raises it in PREP exactly while the interpreter
  is not ready.
* The gate-level cores are faulted on their capture logic only, because the
  testbench's wrapper model shifts the chains (Top-level verification,
  Sites that are not modelled). ``make test`` runs 30 detected faults of
  each core in bit mode, 5 of them also in core and pattern mode, out of
  the 508 to 1858 that kyupy detects. Every detected fault runs only in
  ``make faults``, outside CI and in bit mode.
* The case generator compares the compressed core's mapped codec with its
  own model on 4096 random draws of state and inputs, never with
  ``shift_i`` and ``capture_i`` high together, because the equations of the
  compressed core do not give that case. An LOS launch pulse of that core is
  therefore not checked against the netlist, and its programs contain no
  at-speed capture. The codec carries no stuck-at faults.
* The specification does not give the rate at which staged fail records
  enter the record queue, nor the queue's depth, so the reference model
  cannot predict which job drops records when many channels fail in the
  same cycles. The top-level check finds the first fail record left out
  where the logged records stop matching the model's, and then requires
  every later DATA record in order, with OVERFLOW_COUNT equal to the
  records left out. ``cores_bit_faults`` runs a job whose log dropped records again
  with fewer channels, so a drop that the specification does not allow is
  caught only if it also happens then.
* The BIST engine model runs on the core's functional clock, which the
  reference model gives its own copy of the wrapper through
  ``clock_cycles`` from the cycles of its schedule. Boundary waits and
  collect holds are not in that schedule. The MBIST programs of the tests
  have no PATTERN and collect only after DONE, so an engine that runs
  across a boundary wait or a collect hold is not covered.
* ``top_bist_abort_poll`` checks POLL_ATTEMPTS after the ABORT only when
  the abort cycle lies at least one cycle into the second attempt and five
  cycles before the third, because the specification lets the strobes run
  for up to four cycles after the abort cycle and does not say whether the
  attempt count stops with them.
* The MBIST tests run in the full build alone. Their repair and status
  registers use 24 and 32 lanes, above the small build's MAX_PORT_W of 4.
* The port engine's unit testbench treats a boundary entry as free, so its
  random jobs keep boundary entries at least one step apart. Boundary
  entries back to back reach the real port engine in
  ``chanpath_lone_bounds``, which also counts entries popped while the
  engine held no step. ``top_lone_bounds`` runs such programs at the top
  level, but the pins cannot show which entries reached the engine alone,
  so it does not count them.
* ``chanpath_lone_leading`` runs programs that open with 1,532 to 2,100
  PATTERNs through the real port engine and ends each on the model's cycles
  with BWAIT_COUNT 0. That the step queue never fills with boundary entries
  rests on assertions, not on a proof: the queue never holds two of them
  (``one_bound_entry_a``, ``bound_alone_a``), and the port engine takes a
  boundary entry at the queue head at once (``bound_head_pop_a``). The
  channel path testbench also asserts that the step queue never holds eight
  entries before the first timed step (``before_first_step_a``).
* ``top_long_runs`` and ``top_small_long_runs`` run programs longer than
  the ring, which the top-level replay does not hold to the decode budget.
  They check only programs at the budget's limit, for no wait and DONE, and
  they rely on an IDLE in front of the runs that is long enough for the
  fetch (12 cycles per PATTERN, 40 in the small build, plus 2,000), which
  the test does not measure. The waits and underruns past the limit are
  checked in ``chanpath_long_runs`` only.
* At the top level the replay walks the decode budget with the earliest
  and the latest start of the decode behind the first timed step. Where
  the two differ it accepts boundary waits whose running sum lies between
  the two starts' sums, and the boundary tests count such jobs. After a
  collect hold or an abort it holds each boundary wait to the larger of the
  two starts' waits at that boundary, a bound that the interface
  specification does not state, and no boundary test has a collect hold.
  The pins cannot show a boundary wait in front of END, so the replay
  takes that wait from BWAIT_COUNT when the running sum stays within the
  budget.
* ``top_boundary_late_pattern`` pins the UNDERRUN cycle of a late PATTERN
  run through the strobes of the CAPTURE or SHIFT behind it. Behind an
  IDLE 1 an underrun one cycle late looks the same on the pins, and only
  the four-cycle limit on WRSTN bounds it. ``chanpath_late_pattern`` drops
  the boundary marks of such a late run from the port engine's cycle
  model, which does not know the rule.
* Only the unit test ``faillog_enable_move`` moves a staged record into the
  fail log's record queue in the cycle in which LOG_CTRL.EN rises, because
  the register file takes LOG_CTRL writes only while every channel is
  IDLE. A deliberate test bug in the reserved count of that case, applied
  to a copy of the fail log, fails it (see the verification document). A
  ring count that misses that record is caught only by the assertion
  ``ring_used_form_a``, because the count is taken from the reserved count
  again one cycle later and the missing place cannot fill a ring of 16 or
  more.
* The fail log's unit model cannot tell when a drop for a full ring or a
  full staging happens, so it accepts any fail records left out in front of
  a logged DATA record. Only ``faillog_drop_data`` checks that every DATA
  record of a job is kept.
* The top-level log check accepts a lost DATA record only at the cap, after
  a write error posted as LOG_ERROR, or when the ring can have been full. It
  takes the ring as possibly full when LOG_WPTR after the jobs is a whole
  ring ahead of the lowest LOG_RPTR that the testbench had written when the
  jobs were armed, so a test that advances LOG_RPTR while its jobs run is
  checked more loosely.
* ``top_bist_dump_after_drop`` drops fail records for want of staging only.
  DATA records logged behind a fail record that a full ring or the cap
  dropped are not run at the top level. Whether the log check catches a
  fail record logged after the first one left out was worked out from the
  check's code but not run, because no copy of the design that does so was
  tried.
* The testbench's clock controller spaces pulses in units of 1/64 of a clock
  cycle, a choice of the testbench, so real pulse timing is not verified.
  Its window check reads the pins only and is skipped after a host ABORT.
* The corner-case cover points read the requirements as follows: a chain
  is ragged when its length in bits is not a multiple of the port width;
  an abort meets returning reads when a burst of the channel is still
  outstanding at the abort; and a log overflow under back-pressure is any
  drop below LOG_CAP without a write error while AW or W stalled, whether
  the staging register or the ring was full. Only ``top_log_overflow``
  hits the last one.
* ``sched_period`` reaches a start time advance in the cycle of a START_TIME
  write only 1 to 4 times per seed in the small build, and no top-level
  test does so at all.
* The stimulus-order checker (``dv/sva/sgi_order_check.sv``) is bound to
  each port engine rather than to the channel, because the channel unit
  testbenches contain no ``sgi_chan``. It cannot check fill values, which
  the record interface does not carry (the top-level replay compares them
  with the reference model). It compares LOS stimulus only in the first
  cycle of the window, stops judging a job once the job runs without
  isolation, and checks for leftover records only at END, so an aborted
  job gets no leftover check.
* ``dv/scripts/draw_mutants.py`` (477 lines) and
  ``dv/scripts/coverage_check.py`` (262 lines) are still longer than their
  jobs need. The draw's line scanner is kept as it was, so that each draw
  repeats byte for byte with the script of its own commit, and the
  coverage check keeps every failure case it had.
* The mutant table was run once before it was first committed. The rows
  were not changed by that run, except that two were then marked
  equivalent, which the runner proves again on every run.
* eqy's ``sat`` strategy passes any partition that holds a flop without
  checking it (see the mutation testing guide), so the runner gives such
  partitions to ABC's ``pdr`` engine, and every row marked equivalent is
  proved with it on every run. The reasons of the waivers of M031 and M042
  quote results of the ``sat`` strategy, which were not run again with
  ``pdr``.
* eqy compares a partition only where the gold output is not X, and a
  gold flop inside a partition starts at X. A flop without reset is
  therefore compared only once it has been loaded.
* The top-level testbench writes START_LEVEL = 24 by default, or 4 in the
  small build, whose maximum that is. ``make gate`` runs its top-level test
  on the full build's netlist. The netlists of the layout
  blocks are checked for their reset only, and that check runs on the
  synthesized netlists, while the routed ones are covered by the
  equivalence proofs.
* A boundary wait holds the ``dcmp_o`` LEVEL of the step before it, so a
  DCMP placed between that step and the PATTERN takes effect only after
  the wait. ``top_dcmp_boundary_wait`` directs this case at divides 2 and 5.
  Its padding follows the PATTERN, because untimed instructions in front of
  a PATTERN make it late (see Design).
* The specification names no abort cycle for ILLEGAL_INSTR, LENGTH_ERROR
  and CAPTURE_TIMEOUT. The replay takes the cycle in which the instruction
  would have run, or the first cycle after the at-speed window, and expects
  ``dcmp_o`` zero from the next cycle. After END it only checks that no bit
  rises and that all are zero four cycles later. The underrun job of
  ``top_r2_underrun`` is checked without the replay, and its ``dcmp_o`` is
  not checked after the underrun.
* The wrapper model's check that ``dcmp_o`` changes only while WRCK and
  UpdateWR are low is skipped after a host ABORT, like its other protocol
  checks. The replay still requires zero from the cycle after the abort
  cycle.
* The run time of the formal proofs depends on the machine's load (see
  Formal proofs, Results, for the times of ``make formal``). ``make formal``
  limits each proof to 2400 s, and a proof that runs out of time fails, so
  a heavily loaded machine can fail CI without a fault in the design.
* The channel's check that POLL responses never reach the compare unit
  (``beat_account_a`` of ``sgi_chan``) compares the beats of a job with the
  sampled shift cycles of the steps the port engine has taken. The engine
  takes a step ahead, so a POLL beat is caught only once the beats outrun
  those cycles, and it is not caught if the job is aborted before then.
* In the coverage build's simulator, ``iso_random`` and ``iso_random_s2``
  meet some of their goals only in the jobs that they run past their
  planned 1500. After 1500 jobs ``iso_random`` has one ECC_ERROR exit from
  RUN, and ``iso_random_s2`` has one from ARMED, too few POLL_TIMEOUT exits
  and too little traffic for a verdict. Those jobs are aimed only at the
  ECC_ERROR goals and the exits by port engine causes, so a seed that falls
  short of another goal can still fail at the cycle limit.

Decompressor control
--------------------

These points are left open by the decompressor control of release 1.1.

* The compressed test core's programs capture through WRCK only. Its
  decompressor clear on an OCC pulse and on an LOS launch pulse is modelled
  in the wrapper model and checked at the pins by ``top_dcmp_follow``, but
  no kyupy prediction covers an at-speed capture of that core.
* ``top_comp_abort`` and ``top_comp_isolation`` abort loads of the
  compressed gate-level core at divide 2 only. Larger divides are aborted
  only with a behavioural core, in ``top_dcmp_abort`` at divides 7 and 11.
* The compressed core uses ``dcmp_o`` bits 0 and 1. Bits 2 and 3 are driven
  and checked at the pins in every cycle, and every bit is seen at both
  levels, but no core model gives them a meaning.
* The codec of the compressed core (decompressor and compactor) carries no
  stuck-at fault. Its faults would corrupt every load and unload, which the
  capture-only fault model of the testbench does not cover.
* The mutant M031 of the interpreter's direct release is waived, not killed
  or proved: it changes the design only while the committed count is below
  the line being read, which never happens while the interpreter decodes.

Memory BIST dispatch
--------------------

These points are left open by the top-level checks of POLL and COLLECT.

* The wrapper model's BIST status register is register-level: a start
  command written with an UPDATE restarts a count of WRCK captures, and the
  captured status is busy until the count reaches a set number. No memory,
  algorithm or repair data stands behind it.
* A collect hold repeats the outputs of the first cycle of a WRCK period.
  When the divide gives two or more low cycles, a held cycle looks on the
  pins like the low cycles that follow, so the replay accepts extra low
  cycles anywhere before the rise of a sampled period, not only at k = 0.
  It refuses a hold with WRCK high, one in a period that samples nothing,
  and one in a job that has not collected yet.
* HOLD_COUNT is compared with the held cycles on the pins only for jobs
  whose schedule the replay follows to its end (DONE, ILLEGAL_INSTR,
  LENGTH_ERROR, CAPTURE_TIMEOUT and POLL_TIMEOUT). After a host ABORT or a
  lost isolation it is not checked.
* The random programs take EXPECT and LIMIT of each POLL from a run of the
  reference model, so a random POLL checks the pins, POLL_ATTEMPTS and
  POLL_RESP against the model and not against an outcome chosen apart from
  it. The directed tests give their attempt counts, abort cycles and record
  orders from their own arithmetic.
* ``top_poll_last_bit``, ``top_collect_bit_records`` and
  ``top_collect_hold`` need 16 or 32 lanes and run in the full build only.
  The small build runs ``poll_serial_done`` and ``random_bist``.
* The interface gives delivery figures for the full build only. With the
  default read latency of 100 to 300 cycles, a random BIST program of the
  small build underran at the END behind a POLL (seed 4), because its ring
  of eight lines could not hold enough of a pattern of 15 lines. The small
  build's ``random_bist`` therefore reads with a latency of 20 to 60
  cycles.
* The random BIST programs collect at up to a dozen lanes, slower than the
  write channel takes their records in most rounds, so they rarely hold.
  ``top_collect_hold`` holds on purpose.
* The UPDATE of a POLL attempt reaches the status register, which ignores
  every value but the start command, so only the pins show that it ran.

Implementation
--------------

* The full top is synthesized and timed by ``make synth`` but not laid
  out, because it is past 40,000 cells. The register file, scheduler and
  fail log are laid out only at the small build's size.
* The fetch and channel blocks time each port between units against a
  budget of 40% of the period on either side, so a path from a register of
  one unit to a register of another may take up to 120% of the period and
  both blocks still pass. The paths between units are timed whole only by
  ``make synth``, flat and with estimated wires, not after layout at full
  size. A trial on the routed blocks with 50% on either side (not part of
  ``make pnr``) passed every path between a register and a port, the
  thinnest at +75.5 ps (``fetch_status_i`` into the held boundary count of
  the channel's interpreter, WC), but failed seven paths that cross the
  channel from an input to an output without a register, by up to 376.4 ps
  at WC (``verify_start_i`` to ``fetch_ctl_o``). The VERIFY handshake runs
  from the fetch status through the channel and the scheduler and back
  through the channel into the fetch path in one cycle, so no budget per
  port can cover it. Closing that would need a register on the handshake,
  which changes its timing at the ports.
* The inputs between units of the fetch and channel blocks have a minimum
  input delay of 0, but the reset input keeps 5% (156 ps), the delay that
  is assumed for the reset tree of the whole design behind the
  synchronizer. A trial with 0 on the reset too (not part of
  ``make pnr``) missed the removal checks of the fetch block by 4.4 ps at
  BC.
* The reset tree of the full build, which reaches its 52,003 flip-flops
  with an asynchronous reset (``make synth``), is never built or timed.
  ``make synth`` times register data pins and outputs only, and the
  layouts build the reset trees of the small top, one fetch path and one
  channel. The fetch and channel blocks assume
  that the reset arrives between 5% and 40% of the period after the edge.
  The integration must build and time that tree.
* The layout check tests that every port has a minimum and a maximum
  delay on ``clk_i``, not their values, and it does not test the loads,
  driving cells and input transitions of the ports. A renamed wrapper port
  is caught by the check of the port groups in the constraints, which
  covers ``sgi_top`` and ``sgi_chan`` only.
* ``make synth`` checks the period of its estimate and that the
  constraints it read hold no timing exception, but not the clock
  uncertainties, which its reports do not give. The layouts check both.
* The libraries of each corner are checked as the flow's corner settings
  name them at the end of the layout, not read back from the timer.
* The fast libraries of the ``XOR2`` and ``XNOR2`` cells hold one arc from
  input A to the output without a condition that the slow libraries, to
  which the netlist is linked, lack. The timer passes that arc by at BC
  and times these cells there by their conditional arcs of both senses,
  which both libraries hold.
* The layout check counts a net with two or more pins as routed when the
  final DEF gives it routed wires. It does not trace each net's wires from
  pin to pin, so a net routed only in part would be found only by the
  router's own violation count and report, and by nothing else.
* The fetch path has 59,844 cells after synthesis (``make pnr``), past
  40,000, and is laid out whole as one unit.
* Only channel 5 is laid out. Another channel number changes only a
  constant. Only the fastest WRCK divide (2) is timed.
* The power grid of each block is checked for connection at the floorplan.
  The flow's final report also runs its IR-drop analysis, but ``make pnr``
  neither reads nor limits its result.
* The fetch path's hold slack at BC is +0.6 ps (``make pnr``), on a write
  input of a check-bit RAM macro. The flow repairs hold to 20 ps on
  global-route wires, and the detailed route of the write data paths into
  the RAM macros takes most of that back.
* The full build meets the clock in synthesis by +0.6 ps in the estimate,
  on a decompressor output, and by +256.4 ps in the path report
  (``make synth``). An output path is a register, the inverter behind its
  QN pin and the output buffer, so its margin is set by the cells and the
  estimated clock tree, not by logic, and a larger design leaves it less.
  The margins move by tens of picoseconds when unrelated RTL changes.
* Each wrapper output must leave within 625 ps of the ``clk_i`` edge, and
  that includes the clock tree to its register. The worst setup path of the
  routed small top is at +88.3 ps (WC). The full build is not
  laid out, and its deeper clock tree is covered only by the synthesis
  estimate of that tree.
* The WRCK loop budget gives 1500 ps to the wrapper and the routes to the
  cores. The controller's constraints cannot check that part, so the
  integration must meet it. The strobes, WSI and WPI are timed against
  ``clk_i`` in the window of ``wrck_o``, not against the WRCK edges, so the
  wrapper's own setup and hold times are covered only by the window and the
  spacing of one ``clk_i`` period that the interface specification gives.
* The wrapper inputs have a minimum input delay of 0, although a response
  can change only after WRCK has left the controller through its own clock
  tree. The hold repair therefore puts a chain of buffers on each
  ``wso_i`` and ``wpo_i`` path: the shortest ``wpo_i`` path of the routed
  channel arrives at 419 ps at WC, about 300 ps of it in hold buffers
  (``make pnr``), which the 1000 ps input part of the loop still covers.
* The port drives and loads are estimates of an integration (the SoC's
  drivers, and the first repeated segment of each route to a core), not
  figures of a real floorplan.
* The setup and hold uncertainties keep their 40 ps of skew after clock
  tree synthesis, where the flow times the real skew as well, so the routed
  slacks are pessimistic by up to that amount.

POLL and the collect hold
-------------------------

These points are left open by the port engine's POLL step and collect hold
of release 1.2.

* ``poll_taken_o`` is combinational from the step selection, a path from
  the step queue head through the credit compare. The interpreter must
  register it before any wide logic.
* The hold is judged one cycle before the ``k`` = 0 cycle that it repeats,
  and a beat counts against the response queue until the cycle after
  ``beat_valid_o``. A SHIFT at divide 2 that samples every period is
  therefore held unless two entries are free. The specification counts
  held cycles and does not give them, and ``port_hold`` checks the engine's
  own rule to the cycle against a queue model of the testbench, not
  against the compare unit's queue.
* The POLL tests of ``tb_sgi_port`` take the responses from a status
  register model that the POLL's capture loads and its shift moves by W.
  In jobs whose response queue never stops, the status shows only in the
  sample cycles of the schedule and random values elsewhere, so a sample in
  another cycle is caught. In the ``poll_random`` jobs with stopped pops a
  hold can move the schedule, so the status register there holds its value
  through each period, and a POLL sample one cycle early or late is not
  caught by those jobs.
* A fail record of a response cycle that is not collected, or of a CHECK,
  is still dropped when the channel's staging has no free place, as in
  release 1.1. The job then logs none of its later fail records, but its
  DATA records are still logged.
* The last cycle of a collecting SHIFT can close two DATA records and fail
  as well, three records against a staging of two. The compare unit then
  waits for an empty staging and sends the third record a cycle later.
  Only ``rsp_pair``, ``top_collect_bit_records`` and ``top_bist_repair``
  reach this case.
* The mutant M042 of the fail log's staging is waived, not killed or
  proved. It changes a register input only in a cycle in which that
  register is not written, and eqy proves every partition of the unit but
  the staging register, whose proof needs the bound on the staged count.
  With M031 of release 1.1 the table now holds the two waivers it allows.

Program CRC check
-----------------

These points are left open by the program CRC check of release 1.3.

* The bound on the pass time (T_VERIFY) of the interface specification is
  derived from the fetch path's design, not proved. It takes the round
  robin's share of the read-ID reserve as exact over the whole pass, so a
  single burst can come later than its share, and it counts the worst wait
  of a line read in a bank once per ring turn. ``fetch_pass_bound`` checks
  it with the read latency at 300 and 4, 8 and 12 channels sharing the
  reserve, and the top-level tests check it with the latency measured on
  the bus.
* The end of a matching pass cannot be seen at the pins. The top-level
  tests take the quiesce request, or the refetch after a match, as a late
  estimate of it, which makes their check of the bound safe but not exact.
* The reserved read IDs are fixed (12 to 15 in the full build, 2 and 3 in
  the small build), which the fetch document states and the interface does
  not. The top-level tests count the IDs that running channels hold, not
  their values.
* With MODE.CRC_EN set, END waits in decode up to three cycles after the
  last line is taken, for the CRC of that line. The decode budget of the
  interface specification does not count this wait, so a program whose END
  follows closely behind its last timed step can underrun where the budget
  gives none. This was found by reasoning, and no test was built to place
  an END that close with CRC_EN set.
* CRC_RESULT is not checked when an exit and the CRC_ERROR posting meet in
  one cycle. The result is then known a cycle before the exit, so
  CRC_RESULT holds it.
* No top-level test places an ABORT or another abort cause in the cycle of
  a run's CRC mismatch at END, which the specification orders. Only the
  unit tests check that order.
* ``top_crc_reserve`` runs twelve channels above the bus rate, so one of
  its running jobs can end with UNDERRUN (1 of 12 with seed 1). The
  specification allows this for a program beyond the delivery figures, and
  the test checks only the outcome of such a job.
* The Murphi models of the read protocol hold the read-ID reserve of
  release 1.3, and of the ring ECC of release 1.4 the commit after the last
  beat's RAM write and the stop at an uncorrectable line. They leave out
  the turn that serves a fill or pass passed over by RUN, which never
  decides a grant with their one slot outside the reserve, the round robin
  within a kind, corrected lines, the code itself and ECC_INJECT. The
  deliberate test bugs of the models' first table in the read path
  protocol document were run before the models held the reserve and the
  ECC, and were not run again.
* A done bit set one edge early, at the lookup of RLAST, is caught in the
  pipeline model only by the commit's own check for unwritten lines. With
  that check removed the run ends without an error, because the commit
  then falls on the edge of the RAM write and the model reads the ring
  RAM without latency.
* Counterexample 5 of the read protocol models, a dispatch with a fill
  burst outstanding, is kept out of the RTL by the burst request, which in
  the fill class reads the first-fill flag. The assertion
  ``filled_no_request_a`` of ``sgi_prefetch_chan`` checks in every
  simulation that a channel asks for no burst between a complete first
  fill and RUN. The tests ``top_fill_hold_prep``, ``top_fill_hold_armed``
  and ``fetch_filled_decode_ahead`` aim at a decode that frees ring space
  in PREP and ARMED, but none aims at the counterexample's own case, a
  fill that ends one line of credit short of the next burst, and no proof
  covers the rule.
* The top-level checks of the first-fill rule see only the ports and
  STATUS. For a queued job, a burst asked for in PREP after the first fill
  is complete that also returns before the dispatch is seen only by
  ``filled_no_request_a``. The tests read STATUS every 4 to 8 cycles, so
  the first few cycles of ARMED before the first read that shows it go
  unchecked for ARs. In the small build the request shows at the ports only
  with reads answered within a few cycles, so ``top_small_fill_hold_prep``
  answers its reads after 2 cycles.
* ``top_fill_decode_beyond`` and its timed and small-build forms check the
  bursts from the addresses that memory accepted, so a burst asked for
  before the dispatch but accepted after it is not checked. Their memory
  with latencies of 100 to 300 cycles accepts an address in 80% of cycles.
  On the RTL whose first fill ended on a full ring ahead of the decode, the
  small-build jobs stayed in PREP only with reads answered in 1 or 2
  cycles, so the small-build forms answer their fast reads after 2 cycles
  and would miss such a hang at other latencies.

Ring ECC
--------

These points are left open by the ring ECC of release 1.4.

* Only the ring RAMs are protected. The registered R beat ahead of the
  encoder, the beat register that feeds the bank write and the line buffer
  behind the check hold data without check bits, so a flipped bit there is
  not detected (the CRC check of a program with CRC_EN set still catches it
  at END).
* A line is checked when the channel takes it from the ring, not when its
  words run. With CRC_EN clear, an uncorrectable line that holds only words
  behind END aborts a job whose executed program was intact. The
  specification states this, and ``top_ecc_behind_end`` checks it.
* ECC_EVENT keeps one event, so when several lines are counted in one
  cycle only one is recorded. The counters count lines, not halves or bits.
* Bits 31:16 of each check-bit RAM are unused, because the PDK's smallest
  fitting macro is 32 bits wide, so half of each fakeram7_256x32 is area
  without use.
* The fetch path's ECC properties (a line read only after its beat was
  written, the stop after an uncorrectable line, one touched write per
  injection) are simulation assertions only. No proof covers the fetch
  path.
* The top-level check that no stimulus of an uncorrectable line reaches the
  pins counts shift periods. A SHIFT whose instruction starts before the
  line is allowed all of its periods, so a step whose data runs into the
  line is not checked period by period. The fetch-level tests check that no
  word of the line or of a later line is delivered.
* An uncorrectable line meeting another abort cause in one cycle is tested
  at the top level with an ABORT write in VERIFY (``top_ecc_abort_meet``)
  and in RUN (``top_ecc_run_meet``). The meeting with BUS_ERROR is checked
  only by the unit tests ``iso_ecc`` and ``sched_ecc``.
* ``top_ecc_abort_meet`` and ``top_ecc_run_meet`` place the abort cycle
  of an ABORT write from g to g + 6, where g is the RAM read of an
  uncorrectable line, and check ECC_ERR_COUNT, ECC_EVENT, STATUS.CAUSE and
  the HOST_ABORT and ECC_ERROR bits of CAUSE in every run. The expected
  values follow from the exit cycle of an abort (the abort cycle in VERIFY,
  the cycle after it in RUN), so the line is counted from g + 3 in VERIFY
  and from g + 2 in RUN. An ABORT in g in VERIFY exits in the cycle of the
  line's RAM read, and the tests expect that line not to be counted,
  because the channel is in IDLE when it returns. An abort cycle before g
  is not aimed at, the other CAUSE bits of these runs are not compared,
  ``top_ecc_abort_meet`` runs in the full build only, and both tests run
  with seed 1 only in the test list.
* In ``top_ecc_run_meet`` the RAM read of one line of the same job, under
  a fixed read latency and fixed handshake delays, comes 5,653 to 5,655
  cycles after the START write (seed 1). The cause of the spread has not
  been traced. The test aims each run with the read cycle of the run
  before, then aims further runs at each abort cycle from g to g + 3 that
  no run has reached, and fails if one is still missing after 31 runs.
  Seed 1 needs 13 runs. In the small build the read cycle did not move
  (seed 1).
* The plan of the ring ECC aborts the job in the cycle in which the
  uncorrectable line would enter the line buffer. The abort cycle is the
  cycle after that check (g + 3), because the check's result is registered
  before it reaches the isolation controller. The line itself is kept out
  of the line buffer in its own cycle (``bad_line_kept_out_a``), so no word
  of it reaches the port engine, and the strobes are parked by g + 7.
* The rule that ECC_EVENT records an uncorrectable line before a corrected
  one of the same cycle is reached at the top level only by chance in
  ``top_ecc_banks`` (seed 2 has such a cycle, seed 1 does not). The unit
  test ``regs_ecc`` checks the order directly.
* The fetch ECC scoreboard does not decide whether a line whose read was
  granted in the cycle of its channel's exit or start, or in the cycle
  after, is taken. It checks only that any event for such a line matches
  the stored contents, because the specification defines only the line
  that returns in the exit cycle.
* The random power-up state of the RAMs in ``fetch_ecc_commit`` and
  ``top_ecc_dr20`` has been confirmed only in the simulator of ``make
  test``. In the coverage build it depends on ``+verilator+rand+reset+2``,
  whose effect on the RAM arrays has not been checked.
* A call of ``flip_stored`` in the same time step as a rising clock edge can
  land at that edge or at the next one, depending on scheduling order. The
  top-level tests call it at the falling clock edge.

Compare self-test
-----------------

These points are left open by the compare self-test of release 1.5.

* A self-test job checks the response path from the port engine's sample
  point on: the loopback select, the MISR, the compare, the records and the
  log. The ``wso_i`` and ``wpo_i`` input paths, the output flops of WSI
  and WPI beyond the sample point and the strobe path are not exercised by
  it, so a fault there is not found by a self-test.
* In a self-test job RELEASE lasts one cycle, while a normal job whose
  acknowledges are already low spends two cycles in RELEASE, so the
  RELEASE timing of the two kinds of job differs. The specification states
  both.
* The one-cycle RELEASE and the cycle of the ARMED entry of a self-test job
  are checked by the unit test ``iso_selftest`` only. No pin shows them, and
  the top-level tests check END_STAMP only against the rise of ``irq_o``.
  Self-test jobs run together share ``irq_o``, so one job per batch has its
  END_STAMP checked.
* In a self-test job BWAIT_COUNT is checked at the top level only to be
  zero when the whole program fits in the ring, and HOLD_COUNT of a job
  with COLLECT is not compared with anything, because boundary waits and
  the collect hold cannot be seen at the pins without WRCK. The WSI and WPI
  schedule check is skipped in a job that had a boundary wait or a collect
  hold.
* The generated programs of ``top_selftest_random`` contain no POLL, so the
  POLL cover bins of the self-test come from the known-answer, mission,
  timed and CRC tests.
* The seven deliberate faults of ``make selftest-faults`` stand for the
  faults that the requirements name and their opposite polarities. They
  were chosen by hand on four lines of the compare unit and the MISR, and
  are not a sample of the compare datapath's faults.
* The condition that no isolate request is high on the self-test path from
  DRAIN to its one RELEASE cycle cannot change anything while
  MODE.SELF_TEST stays stable through a job, which the register file
  ensures. A mutant that removes it would survive every simulation test.
  Only the strobe proof, which leaves the self-test level free, needs it.
* What the lifecycle does if MODE.SELF_TEST changed in the middle of a job
  is neither specified nor simulated, because set-up writes are refused
  outside IDLE. Only strobe safety is proved for that case, and the
  assertions ``self_test_stable_a`` and ``setup_stable_a`` flag such a
  change.
* ``top_selftest_known_answer`` runs its jobs in batches. When all its jobs
  ran at once, the fail records of four bit-mode jobs at D = 2 filled the
  staging of one channel, and in one seed its 32-lane job dropped 9 of its
  27 records with TRUNCATED set. The test runs the jobs three at a time,
  with one bit-mode job in each batch, and requires OVERFLOW_COUNT zero.
  That no record is dropped then rests on the log writer keeping up with
  one bit-mode job at the testbench's memory settings, for which the
  specification gives no rate. Seeds 1 to 26 of the full build and 1 to 8
  of the small build pass.
* Of the fourteen mutant rows drawn from the self-test's lines (M059 to
  M072), only M060, M061, M063 and M067 name a unit test of the self-test
  (``iso_selftest``, ``port_selftest_poll`` and ``port_selftest_parallel``).
  M059 and M064 make the channel registers take the wrong bit of MODE and
  are caught by ``regs_random``. M062, M065, M066 and M068 to M071 change
  terms of the isolation controller that a normal job also takes, and
  ``iso_random``, which runs no self-test job, catches them there. M068
  changes the self-test term of its line, but its change can only be seen
  in a normal job. M072 lies on the capture sequencer's self-test line, the
  gate of its timeout, but changes the handshake term, and
  ``capseq_selftest`` catches it in a normal window.
* The loopback select of the port engine has a row on each of its two
  lines. M074 forces the serial select to WSO and is caught by
  ``port_selftest_serial``. M073 forces the parallel select to the looped
  WPI, which a normal job sees, and is caught by ``port_random``. No row
  forces the parallel select to WPO or the serial select to WSI, because
  the draw picks one fault per line.
* Every candidate line of the capture sequencer has a row (M027, M072 and
  M075 to M095). M085 and M087 lie on the two lines of the request gate,
  but the draw picked the acknowledge and hold terms, so no row removes
  the isolation term of ``raise`` or ``req_q``. The term that keeps a
  self-test job's request low is checked by ``capseq_selftest``, the
  assertion ``self_test_quiet_a`` and the strobe proof, but not by a
  mutant.
* M088 and M090 are proved equivalent by the harness of the capture
  sequencer, on the small build and from reset only. The proof covers the
  unit's ports with every input free, including inputs that its own
  assertions restrict, such as a window shorter than 4.
* At the top level a self-test job is ended by HOST_ABORT, POLL_TIMEOUT,
  CRC_ERROR, ILLEGAL_INSTR, LENGTH_ERROR, START_MISSED (in WAIT),
  WEIGHT_ERROR, BUS_ERROR (in PREP and in RUN) and ECC_ERROR (a line read
  in RUN and an ECC_INJECT with two positions), and posts LOG_TRUNCATED,
  ECC_CORRECTED and LOG_ERROR. ``selftest_underrun`` ends self-test jobs
  with UNDERRUN from decode and from memory, ``selftest_release_timeout``
  posts RELEASE_TIMEOUT from the DRAIN wait with the log's B responses
  late and with AWREADY and WREADY held low, and ``selftest_start_missed``
  ends timed jobs with START_MISSED in PREP, one-shot and periodic.
  ``selftest_mission`` lets RELEASE_TIMEOUT be posted but does not
  require it.
* After an UNDERRUN the specification leaves SIG and FAIL_COUNT open, so
  ``selftest_underrun`` compares neither. It checks the log only to be an
  exact prefix of the model's records from the periods before the cut,
  with nothing dropped. In seeds 1 to 12 of the full build and 1 to 6 of
  the small build every record before the cut was logged, but the test
  does not require it.
* The reference model does not place an UNDERRUN. For the program held in
  the ring, the cycle of the UNDERRUN comes from the testbench's decode
  budget, so that check rests on the budget agreeing with the delivery
  figures. For the program cut by memory timing, the cut is taken from
  WSI and WPI, which bounds the records that may be logged but predicts
  nothing.
* No pin of a self-test job shows when it enters DRAIN. The posting of
  RELEASE_TIMEOUT is therefore checked to a window of HS_TIMEOUT to
  HS_TIMEOUT + 4 cycles after END, from CAUSE reads three or four cycles
  apart. In those seeds the reads place it HS_TIMEOUT + 2 cycles after
  END.
* A START_MISSED in ARMED cannot be reached, because a timed job that is
  ARMED when the timer reaches START_TIME dispatches, and a job that
  reaches ARMED later was in PREP at START_TIME. For a miss in PREP,
  END_STAMP is checked only to be at least START_TIME + 4, the shortest
  path through DRAIN and RELEASE. A periodic occurrence skipped behind
  such a miss, which would count in MISSED_COUNT, is not reached. The
  miss is posted a few cycles after START_TIME, so only a PERIOD of a few
  cycles would leave the advanced START_TIME behind the timer.

Logic BIST
----------

These points are left open by the top-level tests of the logic BIST of
release 1.6.

* The PRPG state after a job is compared wherever the steps that ran decide
  it. A PRPG instruction in front of END counts as taken, and so does one
  in front of an ILLEGAL_INSTR or LENGTH_ERROR. Whether a PRPG in front of
  an END that fails the run's CRC check is taken is not stated, so that
  state is not compared. After a CAPTURE_TIMEOUT the abort cycle is the
  first cycle of the next step, and the state before or after that step's
  first period is accepted.
* The reference model expands an LBIST block only up to 4,000,000 shift
  periods, so no block with the largest legal K or L (2\ :sup:`24` − 1) is
  run. ``top_lbist_illegal`` checks only that a count word with bit 24 set
  is refused.
* ``top_lbist_collect_hold`` runs on the full build only. At four lanes a
  period brings too few bits to fill the response queue within the stall.
* In ``top_lbist_diagnosis`` with seed 1 the drawn fault fails all four
  blocks. Seed 2 fails three of four, so a block that passes in pattern
  mode beside failing ones is shown by that seed alone.
* The budget tests hold the decode account of an LBIST and of a held PRPG
  to closed forms worked out for the programs of ``top_lbist_budget``. A
  block whose records are late inside the block, beyond its first step, is
  not reached, because a block that starts in time stays in time.
* The pins do not show which stage of a SHIFT's length check a flush meets,
  so ``top_lbist_window_sweep`` cannot tell that it reached the last one.
  It sweeps the return of the SHIFT's line over 12 cycles, from 26 to 15
  cycles before the late window in the full build and from 14 to 3 in the
  small build. On the RTL in which ``fast_is_exact_a`` fired there, it
  fired in every run of the test list, at 19 cycles in the full build and
  7 in the small build. A change of the read path or of the decode
  latency by more than a few cycles can move that case out of the sweep,
  and the test then passes without reaching it.

Logic BIST of the gate-level cores
----------------------------------

* ``sgi_core_crc`` reaches a logic BIST coverage of 88.4% (610 of 690
  faults) with the 256 patterns of its core-mode block, against 98.6% to
  100% for the other cores. Its match flop compares two 8-bit values for
  equality (the next CRC byte with the high CRC byte, and the low CRC byte
  with the count and three data bits). A random pattern makes either
  comparison true with a probability of 1/256, and most of the faults
  inside the comparators are seen only when one is true. The generator
  gives 687 of 690 (99.6%) at K = 1,024 and every fault at K = 4,096
  (``make lbist-faults LBIST_PATTERNS=1024``, or
  ``gen_lbist_cases.py --all-faults --core-patterns 1024`` for its kyupy
  figure alone).
* Of the faults that the stored patterns detect, one of ``sgi_core_alu``
  and one of ``sgi_core_comp`` change no core-mode logic BIST signature at
  K = 256.
* The bit-mode re-run of the interface specification (Diagnosis with logic
  BIST) loads the PRPG with the block's starting state and runs the block.
  That gives the block's own loads only when nothing else in the load path
  keeps state from the block before. The compressed core's decompressor
  keeps its state across the unload of the block before, which its next
  load continues from, so the generator's re-run of that core starts one
  shift length earlier and repeats that unload, unsampled. A re-run from the
  block's starting state alone would load other states into the block's
  first pattern than the block did, so its BIT records would not be those
  of the failing block.
* ``top_small_cores_lbist_bit`` runs the bit-mode re-runs with a read
  latency of 10 to 30 cycles instead of the memory model's 100 to 300. The
  small build's ring of eight lines holds about 180 cycles of a re-run's
  data, and at the longer latency both re-runs, the one with a pattern
  boundary in front of every pattern included, ended with UNDERRUN there.
  The interface specification gives the delivery figures for the full
  build only. The full build runs them at 100 to 300 cycles.
* The core tables hold only the states that the generator's programs load,
  so the gate-level logic BIST tests run the case files' programs and no
  drawn ones.
