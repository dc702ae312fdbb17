=============
Formal proofs
=============

Three invariants of the block are proved with SymbiYosys on the small build
(``SGI_SMALL``, with the sizes of the build parameters table in the interface
specification). Each proof wraps one or more units in a harness under
``dv/formal``, drives every other input freely, constrains those inputs only
by the unit contracts and the interface specification, and asserts the
invariant in every cycle after reset. Reset can be asserted again at any
time.

Every proof uses the ``abc pdr`` engine, so a pass holds for every cycle of
every trace and has no depth bound. You run them with ``make formal``, which
stops at the first proof that does not pass. A proof that returns UNKNOWN or
runs out of time counts as a failure.

============ ======================== ================================= =========
Proof        Harness                  Units under proof                 Bound
============ ======================== ================================= =========
budget       ``budget_harness.sv``    ``sgi_regs``, ``sgi_sched``       unbounded
order        ``order_harness.sv``     ``sgi_wport``                     unbounded
order_timing ``order_harness.sv``     ``sgi_wport``                     unbounded
strobe       ``strobe_harness.sv``    ``sgi_iso``, ``sgi_wport``,       unbounded
                                      ``sgi_capseq``
============ ======================== ================================= =========

The immediate assertions in the ``FORMAL`` blocks of these units are proved
with each harness too.

Admitted power within the budget
================================

The budget proof shows that ADMITTED never exceeds BUDGET: ``admitted_o`` of
``sgi_sched`` is at most ``glob_cfg_i.budget`` in every cycle. The register
file is real and takes any APB traffic, so BUDGET writes, refused writes,
START, ABORT, timed starts and set-up changes all come from free host
accesses. The channel lifecycle is a small model of the isolation controller
contract. A channel enters PREP in the cycle after its admission, moves on to
ARMED, RUN, DRAIN and RELEASE at free times, leaves PREP or ARMED for DRAIN
on a free exit, a miss or an ABORT, and gives its weight back in its first
DRAIN cycle. With the real ``sgi_iso`` in place of this model the proof did
not finish within 15 minutes.

The program check of release 1.3 is part of the proof. MODE.CRC_EN comes
from a free register write, so a job can go through VERIFY before it enters
WAIT, and the CRC result, its match and the read error of each pass are free
inputs. A pass can therefore end at any time with a match, a mismatch, a
read error, an ABORT or a miss, and a timed job can stay in VERIFY until its
lead time. Channels in VERIFY sit beside channels that hold weight, and the
bound holds in every such cycle. The uncorrectable line of a pass (release
1.4) is a free input too, so a pass can also end with ECC_ERROR. The
register file's ring ECC inputs (events, the injection pulse and the
corrections of each channel) are tied to zero, because they reach no
scheduling decision, and ECC_INJECT is still written by free host accesses.

The bound by itself is not inductive. To spare pdr the search for the
missing facts, the ``FORMAL`` block of ``sgi_sched`` asserts them next to
the bound (``budget_invariant_p``), and they are proved with it:

* ADMITTED equals the sum of the weights that the channels hold
  (``held_sum_p``);
* a channel holds weight only in PREP, ARMED and RUN and in its first DRAIN
  cycle, which gives the weight back (``held_active_p``);
* a channel in WAIT or VERIFY is IDLE at the isolation controller, and it
  is never in both (``wait_iso_idle_p``, ``verify_iso_idle_p``,
  ``verify_not_waiting_p``);
* a matched CRC result is kept only while the channel is in VERIFY
  (``verified_in_verify_p``).

A release therefore never takes back more than ADMITTED, and an admission
never meets a channel that still holds weight, so the bound follows from
the fit check at admission and from the refusal of a BUDGET write below
ADMITTED. Every fact is asserted, and the only assumption of the harness
is reset in the first cycle.

Stimulus order
==============

The order proof shows that every stimulus record reaches the wrapper exactly
once and in order. The harness drives ``sgi_wport`` with free steps and
records that stay stable at the queue heads until they are popped. Every
step carries a legal port configuration, SHIFT, IDLE and POLL steps have a
non-zero count and at-speed steps a window of at least 4 cycles. Jobs start
while the engine is parked, run once and stay isolated while they run, as
the isolation controller drives them. The harness ties the engine's
self-test input low, because a self-test job never reaches the chain: its
strobes stay gated at the pins, which the strobe proof covers with the
self-test level free.

The harness picks one popped record at a free time and one lane, and counts
the records popped but not yet shifted. A record reaches the chain at a WRCK
rise under ShiftWR, or in the first cycle of a launch-off-shift window. The
shift periods of a POLL drive its fill and take no record, so a WRCK rise in
an output cycle of a POLL (the engine's ``poll_out_q``) is not a point. The
POLL parameters and the response queue's free count are free inputs. The
proof asserts that:

* every such point uses a record popped before it, and at most two records
  wait at any time;
* the picked record reaches the chain at the point whose index equals its
  own, with ShiftWR high, and its stimulus bit is on WSI (serial) or on its
  lane of WPI (parallel) in that cycle and in the cycle before the WRCK rise.

The port mode is fixed for a whole trace, and both modes are proved. SHIFT
counts, divides and windows keep their full ranges.

A SHIFT can take its stimulus from the PRPG (release 1.6). The steps'
``prpg`` and ``prpg_load`` flags and the PRPG register are free inputs, and
the records of a PRPG period are popped and counted like any other, so the
first assertion above covers them too. In place of the record's stimulus
bit the harness checks a PRPG period against a PRPG of its own. It loads the
taps and seed from the register where the engine loads its register, steps
the state by the rule of the interface specification at each launch of a
PRPG period, and forms the lanes from the phase shifter table typed from
that specification (``dv/unit/prpg/prpg_lanes.svh``). Both points in time
come from the engine (``prpg_load`` and ``prpg_step``), and the proof
asserts that:

* every WRCK rise of a PRPG period follows exactly one launch since the
  previous such rise, so the PRPG steps once per period and never in a held
  cycle;
* the followed lane shows, in that cycle and the one before, the lane of
  the state that the launch stepped from, and a lane at or above W is low.

To make this check inductive, the proof also asserts that the harness's
taps and state equal the engine's in every cycle. Without these two facts
the order proof had not finished after 20 minutes, and with them it took
155 s on a machine with a load average of about 13 on 8 cores.

The order_timing proof uses the same harness with ``ORDER_TIMING`` defined.
It shows that a stimulus lane changes only in the first low WRCK cycle of a
shift period, never while WRCK is high under ShiftWR, and that WRCK rises
only after a low cycle of the same period. The stimulus of a period is
therefore on the lane for the whole period. To make the proof inductive, it
also asserts a few facts about the port engine's sequencer (divide range,
phase and the launch-off-shift window count) and its held step through
hierarchical references into ``u_wport.u_seq`` and ``u_wport.u_intake``.
The PRPG check of the order proof reads the engine's ``prpg_q``,
``prpg_load`` and ``prpg_step`` and the sequencer's ``seq_q`` and ``cfg_q``
in the same way. You must update those lines when these internal names or
the module structure change.

Strobe gating
=============

The strobe proof shows that a strobe of the channel (WRCK, SelectWIR,
ShiftWR, CaptureWR, UpdateWR or ``occ_req_o``) is high only in a cycle that
follows a cycle in which both ``prm_isolate_req_o`` and
``prm_isolate_ack_i`` were high. Each bit of ``dcmp_o`` is held to the same
rule, and it is also proved low in every cycle in which WRSTN is low, which
includes the cycle after every abort cycle. The isolation controller, port engine and
capture sequencer are connected as in ``sgi_chan``. The scheduler, fetch,
interpreter, response side, PRM and OCC inputs are free, the POLL
parameters, the response queue's free count, the fetch path's ECC error,
the channel's self-test level of release 1.5, and the steps' PRPG flags and
the PRPG register of release 1.6 included, except that
admission, dispatch and a miss come only in the states in which the
scheduler gives them.

The self-test level may change at any time in the harness, even in the
middle of a job, so the proof covers self-test jobs, normal jobs and a
level that the register file would never change. The isolation controller
enters the one RELEASE cycle of a self-test job only while no isolate
request is high, which the proof needs for a level that rises in mid-job.

VERIFY is a state of the scheduler, not of the isolation controller, and the
harness takes the scheduler's VERIFY level of the channel as a free input
too. The scheduler enters VERIFY only while the isolation controller is
IDLE and admits no job while the channel is in VERIFY, and these are the
only constraints on the level, which can fall at any time. The proof also
asserts that in every VERIFY cycle:

* the isolation controller stays in IDLE (``verify_iso_idle``);
* no strobe, no bit of ``dcmp_o`` and neither the quiesce nor the isolation
  request is high (``verify_quiet``).

The program check itself never reaches these units. A pass drives only the
fetch path and the CRC unit of the interpreter, and the interpreter makes
no step or record in VERIFY. The harness still leaves the steps, records,
first fill and read errors free, so a VERIFY cycle is proved quiet whatever
the interpreter and fetch path do in it. Because no job starts without an
admission, the port engine and the capture sequencer stay parked, and the
strobe rule above holds in VERIFY as in every other cycle.

Assertions in simulation
========================

Each proved invariant is also written as a concurrent assertion, which runs
in every test whose testbench contains the unit (``make test``, and the
Verilator builds of ``make coverage``, which compile with ``--assert``).
The table gives the proved assertion of each harness and its counterpart.

============ ========================= ========================================
Proof        Proved assertion          Concurrent assertion
============ ========================= ========================================
order        ``point_has_record``      ``point_has_record_a``
order        ``held_bounded``          ``records_bounded_a``
order        ``due_stimulus``          ``serial_bit_a``, ``parallel_lanes_a``
order        ``due_shift``             ``launch_shift_a`` (a WRCK rise counts
                                       as a point only under ShiftWR)
order        ``due_stable``            ``held_to_rise_a``
order_timing ``still_while_low``,      ``data_on_fall_a`` of ``sgi_wport``
             ``still_while_high``
order_timing ``rise_after_low``        ``held_to_rise_a`` checks the stimulus
                                       of the cycle before the rise, not that
                                       WRCK was low in it
strobe       ``wrck_gated`` to         ``strobe_isolated_a`` of ``sgi_chan``
             ``occ_req_gated``,
             ``dcmp_gated``
strobe       ``dcmp_in_reset``         ``dcmp_wrstn_a`` of ``sgi_chan``
strobe       ``verify_iso_idle``       ``verify_iso_idle_a`` of ``sgi_chan``
                                       and of ``sgi_sched``
strobe       ``verify_quiet``          ``verify_quiet_a`` of ``sgi_chan``
budget       ``admitted_in_budget``,   ``admitted_in_budget_a`` of
             ``budget_invariant_p``    ``sgi_sched``
budget       ``held_sum_p``            ``admitted_is_held_sum_a``
budget       ``held_active_p``         ``held_active_a``, ``held_to_drain_a``
budget       ``wait_iso_idle_p``       ``wait_iso_idle_a``
budget       ``verify_iso_idle_p``     ``verify_iso_idle_a`` of ``sgi_sched``
budget       ``verify_not_waiting_p``  ``verify_not_waiting_a``
budget       ``verified_in_verify_p``  ``verified_in_verify_a``, which also
                                       holds the mismatch flag to VERIFY
============ ========================= ========================================

The order assertions are in the checker ``sgi_order_check``
(``dv/sva/sgi_order_check.sv``), which a bind statement in the same file
places in every ``sgi_wport``, with ``poll_out_q`` of the engine to leave
out the shift periods of a POLL. It is in the file lists of the top-level
testbench and of the port and channel-path testbenches, so it runs on all
16 channels of the top level and in both unit testbenches. The harness
facts of ``order_timing`` about the sequencer's internal state have no
counterpart, because the checker reads only ports and ``poll_out_q``.

The checker follows the same stream as the order proof, but every record
rather than one picked record. It keeps the SHIFT and launch-off-shift
steps and the shift records in the order the port engine takes them, and
at each point compares the head record's stimulus with WSI (serial) or
with each lane of WPI (parallel). As in the proof, a point is a WRCK rise
under ShiftWR, or the first cycle of a launch-off-shift window, which the
checker finds from the capture start of the port engine (``cap_start_o``
with ``cap_los_o``). Lanes at or above the step's width W
must be low on WPI and zero in the record. It also checks that:

* every point has a step and a record taken before it, and the point is
  of the kind the step asks for (``point_has_step_a``, ``point_kind_a``);
* no step or record is left over when the port engine reports END
  (``none_left_at_end_a``).

A lost or repeated record therefore fails either on a value compare or on
the count at the next END, and a swapped lane fails on the value compare.
The checker stops judging a job in which ``run_i`` is seen high while
``isolated_i`` is low, because the strobes are then gated while the port
engine still takes records, and the job is aborted. Fill values are
expanded by the interpreter before the record queue, so the checker sees
them as ordinary stimulus. The fill values themselves are checked by the
replay checker of the top-level testbench against the reference model.

To see the checker fail, plant a fault in a copy of ``rtl/`` (for example,
skip the record load of the third shift period of every SHIFT, or swap
WPI lanes 0 and 1) and run ``top_main_path`` or ``chanpath_random`` on the
copy. The test then fails on ``parallel_lanes_a``, ``serial_bit_a`` or
``point_has_record_a``, in the simulator and in a Verilator build alike.

Results
=======

The table gives two runs of ``make formal`` on 8 cores, in which the four
proofs ran side by side while simulations of other work kept the machine
loaded. The load is the one-minute load average from ``uptime`` when
``make formal`` started and when each proof ended, and each cell gives the
first run and then the second. At a load of 35 a proof gets about a quarter
of a core, so compare runs by the processor time, which sby reports beside
the run time.

============ ====== ========== ============== ============= ===========
Proof        Result Run time   Processor time Load at start Load at end
============ ====== ========== ============== ============= ===========
budget       pass   222, 228 s 52, 55 s       34.6, 41.2    34.8, 31.8
order        pass   257, 271 s 85, 80 s       34.6, 41.2    30.0, 29.7
order_timing pass   111, 64 s  17, 10 s       34.6, 41.2    47.9, 47.2
strobe       pass   10, 7 s    1, 1 s         34.6, 41.2    40.2, 43.0
============ ====== ========== ============== ============= ===========

With release 1.6 (the PRPG check of the order proof and its two equality
facts, and the split port engine), the proofs took 216 s (budget), 607 s
(order), 23 s (order_timing) and 3 s (strobe) in a run of ``.ci/run``,
beside the tests, coverage and mutant runs, while a layout of three blocks
ran on the same 8 cores, and 113 s, 249 s, 12 s and 1 s in a later run of
``.ci/run`` with nothing else on the machine.

Without the scheduler facts of the budget proof, that proof took 1,005 s
in the checks of ``.ci/run`` of release 1.5, and 1,113 s and 543 s in two
earlier runs. On the machine of the table it took 1,140 s (779 s of
processor time) in ``make formal``, at a load of 4.4 at the start and 33.6
at the end, and 382 s (371 s of processor time) when run by itself with
the sby command of ``make formal``, at a load of 45.1 at the start and 13.0
at the end.

The strobe proof first failed: ``isolated_o`` of ``sgi_iso`` was a plain
flop, so after ``prm_isolate_ack_i`` fell a strobe flop could still be set
for one more cycle (CaptureWR during an at-speed capture in the
counterexample). ``isolated_o`` now also needs the request and acknowledge
of the current cycle, and the proof passes.
