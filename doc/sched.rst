=========
Scheduler
=========

The scheduler (``sgi_sched``) owns the block's timer, the live start time of
every channel, the VERIFY state of the program check, the waiting set and the
power account. One ``sgi_sched_time``
per channel handles start times and periodic advance. The waiting set and the
admission logic are shared. The register file (``sgi_regs``) feeds it START,
ABORT, the set-up and a pulse for each BUDGET and START_TIME write, and shows
its state in the registers.

Timer
=====

The timer is two 32-bit halves. The low half counts every cycle. Its carry
into the high half is decoded one cycle early from a copy of the next cycle's
low half, and the high half keeps a copy of itself plus one, so no stage holds
more than a 32-bit add. The timer is zero in the first cycle after reset.

Waiting set
===========

Each channel has one WAIT flag. Age is kept as one bit per pair of channels
(120 bits for 16 channels) that says which of the two entered first. When
channels enter in the same cycle, the lower channel number counts as older.

A waiting job beats another when its PRIORITY is higher, or equal and it is
older. The head is the waiting job that beats every other waiting job. This is
one level of 4-bit compares and a 16-input AND, so the head is taken straight
from the flops in the cycle it is used, with no registered stage and no lag
after an entry or an exit.

In each cycle the set is resolved in this order, and at most one job leaves
it by admission:

1. A waiting job with ABORT this cycle leaves with OUTCOME ABORTED and cause
   HOST_ABORT.
2. A timed job whose start time is reached (timer >= START_TIME) leaves with
   OUTCOME MISSED and cause START_MISSED.
3. If the head is still there and its WEIGHT exceeds BUDGET, it is dropped
   with OUTCOME ABORTED and cause WEIGHT_ERROR.
4. Otherwise the head is admitted when ADMITTED + WEIGHT <= BUDGET and BUDGET
   is not written in this cycle.

A head that does not fit blocks every job behind it. When the head leaves by
abort, miss or drop, the next head can be admitted in the following cycle.

Program check
=============

A job of a channel with MODE.CRC_EN set spends its time before WAIT in
VERIFY, which the scheduler owns as it owns WAIT. The isolation controller
stays in IDLE throughout, so VERIFY holds no weight, raises no PRM request
and is never seen by the admission. Each channel has one VERIFY flag, one
flag for a pass that has matched and one for a mismatch still to be posted.

A queued job enters VERIFY from the cycle after its START, and a timed job
in the cycle after timer + PREP_LEAD + VERIFY_LEAD >= START_TIME (see `Start
times`_). The scheduler pulses ``verify_start_o`` in the first VERIFY cycle,
which starts the fetch and the interpreter's pass. The interpreter returns
``crc_done_i`` with ``crc_match_i`` in the cycle the result is known, and the
channel passes a read error of the pass on as ``pass_error_i`` and an
uncorrectable line of the pass as ``pass_ecc_error_i``.

In each cycle in VERIFY the exits are resolved in this order, and the first
that applies ends the job and is posted on ``end_o`` in that cycle:

1. ABORT this cycle: OUTCOME ABORTED, cause HOST_ABORT.
2. A timed job whose start time is reached: OUTCOME MISSED, cause
   START_MISSED.
3. ``pass_error_i``: OUTCOME ABORTED, cause BUS_ERROR.
4. A mismatch of the previous cycle: OUTCOME ABORTED, cause CRC_ERROR.
5. ``pass_ecc_error_i``: OUTCOME ABORTED, cause ECC_ERROR. It never meets
   a mismatch or a match, because the pass reaches no result after an
   uncorrectable line.

A match counts only in a cycle without any of these exits. A queued job then
enters WAIT in the next cycle. A timed job keeps its matched flag and stays
in VERIFY until timer + PREP_LEAD >= START_TIME, which may already hold in
the cycle of the match, and enters WAIT in the cycle after. ``verify_exit_o``
pulses in the last VERIFY cycle of every job, after a match too, and the
channel resets its fetch path with it. A job entering WAIT from VERIFY is
aged by the cycle it enters WAIT. A timed job owns its occurrence from its
entry into VERIFY, so every exit from VERIFY ends the occurrence and a
periodic job advances as it does after an exit from WAIT.

Power account
=============

ADMITTED is one 12-bit register. It rises by the head's WEIGHT at the end of
the admission cycle and falls by the stored weight of every channel whose
``drain_enter_i`` is high, at the end of that cycle. The weight is stored per
channel at admission, so the release always matches what was added. All
releases of one cycle go through one adder tree.

ADMITTED <= BUDGET holds in every cycle. If you write BUDGET below ADMITTED,
the register file refuses the write in its completing cycle, and the scheduler
admits nothing in that cycle, so ADMITTED can only fall before the new budget
applies. ``make formal`` proves the invariant on the small build without a
depth bound, with the register file, the scheduler, free APB traffic and a
model of the channel lifecycle (see the formal proofs page). The same property is the concurrent assertion
``admitted_in_budget_a``, which every simulation checks.

Start times
===========

Each channel keeps its live START_TIME, which START_TIME_LO and START_TIME_HI
read. A write of one half completes in cycle w. The register file then holds
the new value, with the other half copied from the live start time, and
pulses ``start_time_write_o`` in cycle w + 1. In that cycle the scheduler
already compares against the new value and loads it, so the written start
time governs from cycle w + 1 on.

Write START_TIME before you set TIMED_EN, because an armed channel may
already enter VERIFY or WAIT on the old start time. Four compares are made per
channel in every cycle:

=============== ============================================= ==============================
Compare         Use                                           Implementation
=============== ============================================= ==============================
reached         timer >= START_TIME                           two 32-bit compares
lead reached    timer + PREP_LEAD >= START_TIME               see below
verify reached  timer + PREP_LEAD + VERIFY_LEAD >= START_TIME see below
hit             timer == START_TIME                           registered, from the next
                                                              cycle's timer a cycle ahead
=============== ============================================= ==============================

The lead compare never builds a 65-bit sum. The low halves give
timer_lo + PREP_LEAD − start_lo + 2\ :sup:`32`, whose bits 33:32 (0 to 2)
give the carry into the high half, plus one. The three terms are reduced to
two in carry-save form and added in one parallel-prefix tree. The result then
selects one of three parallel compares of the high halves: timer_hi >
start_hi, timer_hi >= start_hi, or timer_hi + 1 >= start_hi. Nothing can
overflow or underflow.

The verify compare adds VERIFY_LEAD as a fourth term of the low sum, whose
bits 33:32 then run from 0 to 3. A second carry-save stage reduces the four
terms to two ahead of the same kind of prefix tree, and the fourth case
compares timer_hi + 2 >= start_hi against a copy of timer_hi + 2 that the
timer keeps beside timer_hi + 1. The path is two full-adder levels longer
than the lead compare. A timed entry takes the verify compare when CRC_EN
is set and the lead compare otherwise. The precomputed hit is exact because the start time of
a timed job in ARMED cannot change: set-up writes are refused outside IDLE and
no advance happens while the job owns its occurrence.

Occurrences
-----------

A job started by its timed occurrence owns that occurrence until it
dispatches, is missed, leaves VERIFY other than for WAIT, leaves WAIT or
enters DRAIN. Periodic below means
PERIODIC set and PERIOD not zero. Everything else is one-shot.

Whether an owned occurrence is periodic is registered in its entry cycle
and read at its end. The end cannot read CTRL, because every CTRL write
sets PERIODIC, and an ABORT in PREP or ARMED ends the occurrence only at the
first DRAIN cycle, after the write has taken effect.

======================================== ==================================================
Situation in a cycle                     Action
======================================== ==================================================
IDLE, TIMED_EN, lead reached, no ABORT   enter WAIT and own the occurrence; a one-shot job
or START, no catch-up step, CRC_EN clear also pulses ``timed_clear_o``
as above with verify reached, CRC_EN set enter VERIFY and own the occurrence; a one-shot
                                         job also pulses ``timed_clear_o``
owned, in VERIFY or WAIT, reached        leave with OUTCOME MISSED
owned, PREP, reached                     ``missed_o``
owned, ARMED, hit                        ``dispatch_o``
queued job, ARMED                        ``dispatch_o`` (first cycle in ARMED)
not IDLE, not owned, TIMED_EN, reached,  busy occurrence: START_MISSED on ``cause_set_o``;
no advance in the previous cycle         periodic: advance and count it, one-shot:
                                         ``timed_clear_o``
owned occurrence ends without dispatch,  periodic at its entry: advance
or dispatches
advance in the previous cycle, TIMED_EN, catch-up step: advance and count it
periodic, reached
======================================== ==================================================

An advance adds PERIOD to START_TIME. The live and the written start time
each have their own adder, fed straight from flops, and the write select
comes after the adders. No sum can be prepared a cycle early, because an
advance can fall in the cycle of the ``start_time_write_i`` pulse (a catch-up
step that runs across the write, or a miss right after a timed entry in the
cycle of the write) or in the first cycle of a new PERIOD. The adders are
parallel-prefix trees, because synthesis maps a plain add to a ripple chain,
which does not meet the clock here. Counted occurrences go to the channel's
32-bit missed counter.

Output timing
=============

Cycle n is the cycle in which an input is seen. Outputs marked comb. depend
on the inputs of the same cycle, every other output comes from a flop.

==================== ====== ==========================================================
Output               Kind   Timing
==================== ====== ==========================================================
``timer_o``          flop   counts every cycle from zero
``in_wait_o``        flop   high from n + 1 after ``start_i`` or a timed entry in n
                            (CRC_EN clear) or after leaving VERIFY for WAIT in n,
                            low from n + 1 after the job leaves in n
``in_verify_o``      flop   high from n + 1 after ``start_i`` or a timed entry in n
                            (CRC_EN set), low from n + 1 after the job leaves in n
``verify_start_o``   flop   first cycle in VERIFY
``verify_exit_o``    comb.  last cycle in VERIFY, for any exit or a move to WAIT
``admit_o``          comb.  one channel at most; the channel is in PREP from n + 1
``admitted_o``       flop   includes an admission of n, and excludes a release of n,
                            from n + 1
``dispatch_o``       comb.  ARMED and (queued job, or timer == START_TIME)
``missed_o``         comb.  owned occurrence reached in PREP
``end_o``            comb.  valid in the cycle the job leaves WAIT without
                            admission or leaves VERIFY other than for WAIT; the
                            register file posts it at the end of n, so STATUS shows
                            the outcome together with IDLE in n + 1
``cause_set_o``      comb.  START_MISSED of a busy occurrence
``timed_clear_o``    comb.  TIMED_EN reads zero from n + 1
``start_time_o``     flop   START_TIME in force; an advance of n shows from n + 1
``missed_count_o``   flop   raw count; see MISSED_COUNT below
==================== ====== ==========================================================

A START write that completes in cycle w gives ``start_o`` in w, WAIT from
w + 1 and, at the earliest, admission in w + 1 and PREP from w + 2. With
CRC_EN set, VERIFY lasts from w + 1, a result known in cycle r with a match
gives WAIT from r + 1, and a mismatch is posted in r + 1 with IDLE from r + 2.

Register-file side
==================

MISSED_COUNT cannot be cleared in the scheduler, which has no clear input.
The register file keeps a copy of ``missed_count_o`` taken at the last
MISSED_COUNT write and reads the difference, so the register reads zero
after a write. An occurrence counted in the cycle of the write still counts
one.

Every refusal rule that depends on state (channel STATE, ADMITTED) is
checked in the second access cycle, the cycle in which a write takes effect.
``pready_o`` and ``prdata_o`` come from flops. ``pslverr_o`` is the flop of the
address and strobe checks ORed with these state checks.

A CTRL write with START and ABORT both set gives ``start_o`` in the completing
cycle and ``abort_o`` in the next, so the job spends one cycle in WAIT and then
ends ABORTED with HOST_ABORT. TIMED_EN is written as zero by any CTRL write
with ABORT set. When a CTRL write that sets TIMED_EN meets ``timed_clear_i``
in the same cycle, the clear wins.

Timing rules checked by the unit testbench
==========================================

The interface specification states the rules below, in Periodic jobs,
Scheduling and power admission and Events that meet in one cycle, except
where a rule says otherwise. They are
collected here because the unit testbench checks each of them to the cycle.

* No timed entry happens in a cycle that makes a catch-up step. The entry is
  decided against the advanced start time in a later cycle.
* MISSED_COUNT counts catch-up steps and busy occurrences of periodic jobs.
  A job's own missed occurrence, which ends with OUTCOME MISSED, is not
  counted.
* The advance after an owned occurrence does not depend on TIMED_EN, so a
  periodic job aborted by the host advances its start time once, while its
  catch-up stops because TIMED_EN is clear.
* A set-up write that completes in the cycle in which a timed entry happens
  is accepted (the channel was IDLE) and applies to the waiting job. A new
  PERIOD is then the one its advance adds, although whether the occurrence
  is periodic was taken from the PERIOD before the write. The
  specification does not state this PERIOD case, which the known issues
  list.
* A head is dropped against the BUDGET in force in the cycle, also in a cycle
  that writes BUDGET.
* The weight of a channel that enters DRAIN in cycle n is free for admission
  from cycle n + 1.
* A queued or timed job in ARMED gets ``dispatch_o``, and START_STAMP is
  taken, even when an abort reaches the channel in the same cycle.

Verification
============

The unit testbenches are in ``dv/unit/sched`` and run in the simulator and
in Verilator.

==================== ======================================================================
Test                 What it checks
==================== ======================================================================
``sched_random``     ``sgi_sched`` against a cycle model written from the specification,
``sched_random_s2``  every output on every cycle. Phases: queued jobs, timed and periodic
``sched_small``      jobs, aborts and budget writes, heavy jobs, short periods with
``sched_small_s2``   catch-up, PREP_LEAD near 2\ :sup:`32`, a carry out of the timer's low
                     half and reset in mid-traffic, then five phases with CRC_EN on
                     most set-ups: queued checks, timed and periodic checks with stays
                     after a match, slow passes behind short periods, both leads near
                     2\ :sup:`32`, and both leads just short of 2\ :sup:`32` with start
                     times 2\ :sup:`33` ahead. A last phase writes TIMED_EN and PERIODIC
                     while jobs are under way and gives ABORT writes a random PERIODIC,
                     as CTRL writes do. The bench plays the interpreter and the
                     fetch path, ending passes with a match, a mismatch or a read error,
                     now and then in the cycle of an ABORT or a missed start. The test
                     fails unless every listed same-cycle case was reached at least
                     once, each VERIFY entry and exit cause, two exits in one cycle, an
                     exit beside a match and a verify compare with two carries into the
                     high half among them, and PERIODIC cleared and set during a periodic
                     and a one-shot occurrence and a periodic occurrence aborted in PREP
                     or ARMED.
``regs_random``      ``sgi_regs`` through APB against a register model: read data,
``regs_random_s2``   PSLVERR, one wait state, pulses, set-up outputs and ``irq_o`` on every
``regs_small``       cycle, with random channel-side events and resets with a transfer
                     held across them. A directed pass on a quiet bus comes first: ID,
                     POLL_ATTEMPTS, POLL_RESP and HOLD_COUNT of every channel (zero after
                     reset, writes ignored, values shown as the channel gives them),
                     CAUSE bit 16 (set, enabled into ``irq_o``, cleared by writing one)
                     and a POLL_TIMEOUT outcome posted with LOG_TRUNCATED.
==================== ======================================================================

The testbench ``tb_sgi_sched_period.sv`` (file list ``sched_period.f``) runs the
same bench and model with two more host actions on idle channels: PERIOD is
written alone, most often while a catch-up runs, and START_TIME is written into
the past during a catch-up. It fails unless it sees an advance in the first
cycle of a new PERIOD and one in the cycle of a START_TIME write.

With ``+TEST=ctrl_writes`` (``sched_period_ctrl``, ``sched_period_ctrl_s2``
and ``sched_period_ctrl_small``) the same testbench scripts timed jobs on
channel 0, from reset for each case, and checks the scheduler against the
model in every cycle and against the start times that the case wrote.

=========================== ================================================================
Case                        CTRL write and what is expected
=========================== ================================================================
``verify_abort``,           0x2 in VERIFY, in WAIT behind a job that holds the budget, in
``wait_abort``,             PREP held there, and in ARMED waiting for the start time.
``prep_abort``,             START_TIME is then S + PERIOD and nothing enters while TIMED_EN
``armed_abort``             is clear. A prompt re-arm (0xC) dispatches at S + PERIOD with
                            no outcome posted on the way.
``prep_abort_late``,        0x2 in PREP and in ARMED, then a re-arm after S + PERIOD has
``armed_abort_late``        passed. The occurrence ends MISSED with START_MISSED, START_TIME
                            is S + 2 × PERIOD and MISSED_COUNT does not change.
``*_abort_periodic``        0xA, which keeps PERIODIC, in each of the four states, with a
                            late re-arm in VERIFY and WAIT and a prompt one in PREP and
                            ARMED.
``periodic_cleared``        0x4 in ARMED of a periodic occurrence. It still advances at its
                            dispatch, and the next occurrence is a one-shot.
``periodic_set``            0xC in PREP of a one-shot. It does not advance, the next
                            occurrence is due at once and finds the channel busy
                            (START_MISSED, MISSED_COUNT plus one), and the one after
                            dispatches at S + PERIOD.
=========================== ================================================================

S is the start time the case wrote, PREP_LEAD is 400, VERIFY_LEAD 300 and
PERIOD is drawn from 1,000 to 1,500.
