==============================
Isolation and abort controller
==============================

Each channel has one ``sgi_iso``. It owns the channel's lifecycle from
admission to hand-back: it runs the quiesce and isolate handshakes with the
power and reset manager (PRM), releases and asserts WRSTN, starts and stops
the port engine, collects abort causes, times every handshake wait and
reports the job's outcome. The scheduler shows VERIFY and WAIT itself, so
``sgi_iso`` is IDLE while a job checks its program or waits.

The response side of the channel, ``sgi_cmp`` and ``sgi_misr``, is described
at the end of this page, because its idle signal decides when DRAIN ends.

Ports
=====

=================== ===== ============ ================================================
Port                Dir   Type         Use
=================== ===== ============ ================================================
hs_timeout_i        in    24 bits      HS_TIMEOUT register
self_test_i         in    1            level, MODE.SELF_TEST, stable for the whole job
admit_i             in    1            pulse, scheduler admits the job (IDLE only)
dispatch_i          in    1            pulse, start of the job (ARMED only)
missed_i            in    1            pulse, start time missed (PREP or ARMED only)
host_abort_i        in    1            pulse, ABORT write
first_fill_done_i   in    1            level, first ring fill complete
bus_error_i         in    1            pulse, read error of the current job
ecc_error_i         in    1            pulse, uncorrectable ring line of the current job
interp_ready_i      in    1            level, first steps decoded
port_end_i          in    1            pulse, port engine reached END
port_abort_i        in    1            pulse, port engine abort
port_abort_cause_i  in    cause_e      ILLEGAL_INSTR, LENGTH_ERROR, UNDERRUN,
                                       POLL_TIMEOUT or CRC_ERROR
cap_timeout_i       in    1            pulse, at-speed handshake not closed in its window
cap_idle_i          in    1            level, no at-speed handshake open
rsp_idle_i          in    1            level, response side idle
verdict_i           in    verdict_e    verdict of the response side
log_pending_i       in    1            level, fail records not yet acknowledged
log_truncated_i     in    1            not used; the register file takes it directly
prm_quiesce_req_o   out   1            quiesce request
prm_quiesce_ack_i   in    1            quiesce acknowledge
prm_isolate_req_o   out   1            isolate request
prm_isolate_ack_i   in    1            isolate acknowledge
state_o             out   chan_state_e lifecycle state, registered
isolated_o          out   1            gates every strobe flop of the channel
wrstn_o             out   1            WRSTN, registered
run_o               out   1            level, high in RUN
run_start_o         out   1            pulse, first RUN cycle
job_start_o         out   1            pulse, first PREP cycle
job_exit_o          out   1            pulse, first DRAIN cycle
drain_enter_o       out   1            same pulse, releases the job's weight
job_end_o           out   job_end_t    outcome, verdict and cause, valid for one cycle
cause_set_o         out   cause_vec_t  RELEASE_TIMEOUT when it occurs
=================== ===== ============ ================================================

Every output comes from a flop. All state is reset by ``rst_ni``.

States
======

The controller has seven internal states. PREP covers both PRM handshakes and
the wait for the first fill. RELEASE has one state for each request, so that
the isolate request is always released before the quiesce request.

==================== ========= ==========================================
Internal state       state_o   Leaves when
==================== ========= ==========================================
ISO_IDLE             IDLE      ``admit_i``
ISO_PREP             PREP      isolated, fill done and steps decoded, or
                               an exit
ISO_ARMED            ARMED     ``dispatch_i``, or an exit
ISO_RUN              RUN       ``port_end_i``, or an exit
ISO_DRAIN            DRAIN     two idle cycles in a row
ISO_RELEASE_ISOLATE  RELEASE   isolate request released
ISO_RELEASE_QUIESCE  RELEASE   quiesce request released
==================== ========= ==========================================

Normal sequence
===============

The table gives the cycle of each step of a job that runs to END. A cycle is
named by the values that flops show in it.

========= ===========================================================
Cycle     What is seen
========= ===========================================================
t         ``admit_i`` high in IDLE
t + 1     PREP and ``job_start_o``; ``prm_quiesce_req_o`` high if
          ``prm_quiesce_ack_i`` was low in cycle t
q         quiesce acknowledge seen (request and acknowledge high)
q + 1     ``prm_isolate_req_o`` high if ``prm_isolate_ack_i`` was low in
          cycle q
i         isolate acknowledge seen
i + 1     ``isolated_o`` and ``wrstn_o`` high
r         first cycle with ``isolated_o``, ``first_fill_done_i`` and
          ``interp_ready_i`` all high
r + 1     ARMED
s         ``dispatch_i`` high in ARMED
s + 1     RUN, ``run_o`` high and ``run_start_o``
e         ``port_end_i`` high in RUN
e + 1     DRAIN, ``job_exit_o`` and ``drain_enter_o``; ``wrstn_o`` and
          ``run_o`` low
d         second DRAIN cycle in a row with ``cap_idle_i`` and
          ``rsp_idle_i`` high and ``log_pending_i`` low
d + 1     RELEASE; ``prm_isolate_req_o`` low (acknowledge seen)
x         first cycle with ``prm_isolate_req_o`` and
          ``prm_isolate_ack_i`` both low
x + 1     ``prm_quiesce_req_o`` low (acknowledge seen)
y         first cycle with ``prm_quiesce_req_o`` and
          ``prm_quiesce_ack_i`` both low
y + 1     IDLE and ``job_end_o.valid``
========= ===========================================================

A queued job is dispatched by the scheduler in its first ARMED cycle, so
s = r + 1 and the port engine sees ``run_start_o`` in cycle r + 2. The DRAIN
wait ignores idle cycles before the channel entered DRAIN, so d is at least
e + 2. The verdict in ``job_end_o`` is ``verdict_i`` of cycle y.

Self-test jobs
==============

With ``self_test_i`` high the controller runs the job without the PRM.
Neither request is raised, the acknowledges are ignored, and
``isolated_o`` and ``wrstn_o`` stay low from admission to the posting, so
the port engine and the capture sequencer keep every strobe and
``dcmp_o`` gated off. PREP enters ARMED in the cycle after the first cycle
with ``first_fill_done_i`` and ``interp_ready_i`` both high. Dispatch, RUN
and DRAIN follow the normal sequence, and the drain wait keeps its timeout.
RELEASE lasts exactly one cycle, d + 1, and IDLE and ``job_end_o.valid``
follow in cycle d + 2 with ``verdict_i`` of cycle d + 1. The quiesce,
isolate and release waits are never started, so QUIESCE_TIMEOUT,
ISOLATE_TIMEOUT and ISOLATION_LOST cannot be raised, and RELEASE_TIMEOUT
can come only from the drain wait. The level is a set-up bit, so it cannot
change while a job is under way.

Handshakes
==========

Both PRM handshakes follow the four-phase rules of the interface
specification. The controller keeps two flags per request, the request flop
and an acknowledged flag.

* A request flop is set only if its acknowledge is low in the same cycle, so
  the request rises in the cycle after a low acknowledge. An acknowledge left
  high from an earlier job or across a reset of the block holds the request
  back for as long as it stays high.
* The acknowledged flag is set by any cycle in which the request and its
  acknowledge are both high. Because the request rose only after a low
  acknowledge, such an acknowledge has risen at or after the request, and it
  is taken. The flag is cleared on admission.
* A request is dropped only in RELEASE. The isolate request is low from the
  first RELEASE cycle if its acknowledge was seen by then, and otherwise from
  the cycle after its acknowledge is first seen high. The quiesce request
  follows the same rule once the isolate request has been released.
* A request counts as released once it is low and its acknowledge is low.
  A request that was never acknowledged, or never raised, is released at
  once, so a stale high acknowledge never holds RELEASE.

Requests are raised only in PREP, and never in a cycle that leaves PREP. If
the quiesce handshake times out before its acknowledge comes, the isolate
request is never raised. A late acknowledge is still taken in DRAIN and
released in RELEASE.

``isolated_o`` is a flop loaded every cycle with ``prm_isolate_req_o`` AND
``prm_isolate_ack_i``. It is therefore high only in a cycle that follows a
cycle in which both were high, which is what the strobe gating of the port
engine and the capture sequencer relies on. ``wrstn_o`` is loaded with the
same term in PREP, ARMED and RUN, and with zero in a cycle that exits to
DRAIN and in every other state. With ``FORMAL`` defined the module carries
both facts as immediate assertions for the formal flow.

Timeouts
========

One down-counter times all waits. It is loaded with ``hs_timeout_i`` in the
cycle before a wait's first cycle and counts down to zero. A wait whose first
cycle is w times out in cycle w + HS_TIMEOUT if it has not completed in an
earlier cycle. An event in cycle w + HS_TIMEOUT itself is late. A change of
HS_TIMEOUT takes effect at the next wait.

================= ============================ =========================== ====================
Wait              First cycle                  Completes                   Timeout
================= ============================ =========================== ====================
quiesce           first PREP cycle             quiesce acknowledge seen    abort with
                                                                           QUIESCE_TIMEOUT
isolate           cycle after the quiesce      isolate acknowledge seen    abort with
                  acknowledge was seen                                     ISOLATE_TIMEOUT
drain             first DRAIN cycle            DRAIN left                  RELEASE_TIMEOUT
isolate release   first RELEASE cycle          isolate request released    RELEASE_TIMEOUT
quiesce release   cycle after the isolate      quiesce request released    RELEASE_TIMEOUT
                  request was released
================= ============================ =========================== ====================

The quiesce wait starts in the first PREP cycle whether the request rose
then or is held back by a high acknowledge, and the isolate wait likewise
starts in the cycle after the quiesce acknowledge was seen. A DRAIN or
RELEASE wait that times out pulses the RELEASE_TIMEOUT bit of
``cause_set_o`` in the next cycle, once for that wait, and goes on waiting.
An HS_TIMEOUT of zero makes every wait time out in its first cycle.

Aborts
======

An abort cause is taken only in PREP, ARMED and RUN. In IDLE, DRAIN and
RELEASE the causes are ignored, so an abort after END or after an earlier
abort changes nothing.

======================= ==== ===================================================
Cause                   Code Raised by
======================= ==== ===================================================
HOST_ABORT              1    ``host_abort_i``
START_MISSED            2    ``missed_i``
BUS_ERROR               4    ``bus_error_i``
ILLEGAL_INSTR           5    ``port_abort_i`` with that cause
LENGTH_ERROR            6    ``port_abort_i`` with that cause
CAPTURE_TIMEOUT         7    ``cap_timeout_i``
QUIESCE_TIMEOUT         8    quiesce wait timed out
ISOLATE_TIMEOUT         9    isolate wait timed out
ISOLATION_LOST          11   an acknowledge seen high falls while its request
                             is still high
UNDERRUN                12   ``port_abort_i`` with that cause
POLL_TIMEOUT            16   ``port_abort_i`` with that cause
CRC_ERROR               17   ``port_abort_i`` with that cause, a run's mismatch
                             at END
ECC_ERROR               18   ``ecc_error_i``
======================= ==== ===================================================

When several causes occur in one cycle, the lowest code is the job's cause,
so ECC_ERROR, CRC_ERROR and then POLL_TIMEOUT lose to every other abort
cause of their cycle. The CRC_ERROR of a pass in VERIFY never reaches ``sgi_iso``: the
scheduler posts it.
An abort cause and ``port_end_i`` in the same cycle end the job ABORTED. A
job whose cause is START_MISSED ends with outcome MISSED, every other abort
with ABORTED, and a job that reached END with DONE and cause DONE.

An abort cause seen in cycle a moves the channel to DRAIN at the end of that
cycle. For the causes of the port engine, cycle a is the cycle in which it
raises ``port_abort_i``, which for POLL_TIMEOUT is the cycle after the gap of
the last attempt. ``wrstn_o`` and ``run_o`` are low from cycle a + 1, and
``job_exit_o`` and ``drain_enter_o`` pulse in cycle a + 1. The port engine
parks its strobes one cycle later. The path from the cause to ``wrstn_o``
is one flop and waits for nothing, so the abort latency target of the
interface specification is met with a wide margin.

The controller reports the outcome, the verdict and the cause, and nothing
about the log. The register file adds LOG_TRUNCATED and LOG_ERROR to the
posting from the fail log's flags in the cycle of ``job_end_o.valid``. The
fail log sets its truncated flag for a dropped fail record and a dropped
DATA record alike, so a job that collects with LOG_CTRL.EN clear posts
LOG_TRUNCATED. The flags are final by the posting, because DRAIN has waited
for the response side to go idle and for ``log_pending_i`` to fall, and
RELEASE takes at least two more cycles.

The scheduler never sends ``admit_i`` together with ``host_abort_i``, because
an abort wins over an admission on the same edge. Assertions check this and
the other scheduler rules listed in the port table.

Response side
=============

``sgi_cmp`` takes the channel's response beats from the port engine and the
response operations (TAPS, SEED and CHECK) from the interpreter, drives
``sgi_misr``, compares, packs collected beats into DATA records and sends
the channel's records to the fail log.

=================== ===== ====================== ==============================================
Port                Dir   Type                   Use
=================== ===== ====================== ==============================================
beat_valid_i,       in    1, beat_t              one sampled shift cycle, no back-pressure
beat_i
rsp_free_o          out   RSP_FREE_W             free entries of the response queue, from a
                                                 flop
op_valid_i, op_i,   in,   1, rsp_op_t, 1         response operations, ready/valid
op_ready_o          out
misr_*              out                          taps and seed loads, step and data of the MISR
misr_sig_i          in    64                     signature
log_staged_i        in    STAGE_W                ``staged`` of the channel in the fail log
rec_valid_o, rec_o  out   [2], fail_rec_t [2]    up to two records per cycle, slot 0 first
verdict_o,          out                          verdict and FAIL_COUNT of the job
fail_count_o
idle_o              out   1                      nothing queued, in the pipeline or unsent
=================== ===== ====================== ==============================================

Issue and execute
-----------------

Beats go into the response queue of RSP_QUEUE_DEPTH = 8 entries.
``rsp_free_o`` is registered, so it does not yet show the push or pop of
the current cycle. The port engine reads it to hold a WRCK period before the
queue could overflow (see "Collect hold" in the interface document).
Operations are taken into a queue of four as soon as they are offered.
Each cycle one item is issued, in program order: the operation at the head
of its queue if its tag equals the number of beats taken in the job, and
otherwise the oldest beat. Every beat counts, whether it is a response
cycle, a collected cycle or both, because the interpreter counts tags over
every sampled cycle. The interpreter offers an operation before the port
engine can produce the beat that follows it, so an operation is always
queued before that beat can issue.

An issued item reaches the execute stage in the next cycle. A beat with
``respond`` set steps the MISR and, in bit mode with streamed expected data,
is compared. A beat with only ``collect`` set never reaches the MISR or the
failure count. A failure is registered in the execute stage, its record
leaves one cycle later, and ``fail_count_o`` rises one cycle after the
record. The signature therefore reflects a beat two cycles after the beat
was issued, and a CHECK always sees every earlier beat. The count saturates
at its maximum, and the verdict stays FAIL.

DATA packing
------------

A beat with ``collect`` set adds its lanes below ``beat.width`` to the open
DATA record, behind the bits already there, so bits follow in lane order and
then in cycle order. The issue stage keeps the count of bits in the open
record, and the execute stage keeps the bits and the shift cycle of the
record's first bit. A record is closed by the beat that brings its 64th bit,
and the bits of that beat above the 64th start the next record, whose
POSITION is that beat's shift cycle. A beat with ``last`` set closes the
open record whatever its length, and also the next one when its bits cross
the 64-bit boundary. COUNT is placed in the reserved byte (bits 63:56), and
the payload is zero above COUNT. PATTERN is the beat's pattern index.

A beat can therefore make up to three records: its fail record, the DATA
record it closes, and, as the last beat of its SHIFT across a record
boundary, the record of its remaining bits. They leave in that order. The
first two leave together in slots 0 and 1. The third leaves alone in a later
cycle, and nothing is issued until it has left.

Records and the collect wait
----------------------------

The fail log stages two records per channel and drops a fail record of a
response cycle that finds no free place, as before. The records of a
collected cycle must never be dropped for want of staging, so a collected
beat whose records are not known to fit waits at the head of the response
queue. The issue stage counts the head beat's records from the bits of the
open record, ``last``, and a failure noted as the beat was queued. The beat
issues only if ``log_staged_i`` plus the records still in the execute and
report stages plus its own records (at most two) does not exceed two. This
counts every record on its way as staged and none as leaving, so it holds
whatever the arbitration in the fail log does. A third record leaves only
when ``log_staged_i`` plus the records being reported is at most one.

Beats that are not collected and operations never wait for the staging.
Their records are sent as they are made, and the fail log may drop them.
While a collected beat waits, the queue fills and the port engine holds.
A single channel collecting at W = 32 and D = 2 with the writer always
ready makes one beat every two cycles and a DATA record every four. Its
records leave the staging before the next record is due, so no beat ever
waits (``make test TESTS=rsp_pace``).

``job_start_i`` empties both queues and clears the beat count, the open
DATA record, the failure count, the remembered seed, the MISR taps and the
signature, so every job starts from zero. The mode is latched at the same
time. A DATA record left open by an abort is never sent.

``idle_o`` is high when no beat is queued, arriving or in the pipeline, no
operation is offered or due, no record is leaving or waiting to leave, and
no failure is being counted. A queued operation whose tag is ahead of the
beats taken does not hold ``idle_o`` low, because after an abort those beats
never come.

The unit issues one item per cycle, so operations that fall due between two
closely spaced beats delay the beats behind them. At D = 2 a run of up to
eight operations between two response cycles is absorbed, and the beat
queue is empty again after as many further response cycles as the run had
operations. Programs stay well inside this, because a CHECK takes three
program words and a MISR instruction five. An overflow is reported by an
assertion.

Assertions check that the queue never overflows and its free count matches
its fill, that a collected record never reaches the staging unless it fits
with nothing leaving, that DATA records of a SHIFT start at position 0 and
rise until the SHIFT's last record, that only response beats step the MISR,
that a cycle with a DATA record in slot 0 counts no failure, and that every
item makes the records its issue count said.

Channel checks
==============

``sgi_chan`` connects the interpreter, the port engine, the capture
sequencer, ``sgi_iso``, ``sgi_cmp`` and ``sgi_misr`` of one channel. It passes
the POLL register from the interpreter to the port engine, the response
queue's free count and the staged count of the fail log to the units that
hold to them, and the compare unit's two record slots to the fail log.

In VERIFY the channel takes the scheduler's ``verify_i`` level and its start
and exit pulses. The fetch path starts on a job start or ``verify_start_i``
and is flushed on a job exit or ``verify_exit_i``, and ``fetch_ctl_o.verify``
follows ``verify_i``. The interpreter gets the level and the start pulse, is
flushed on ``verify_exit_i`` so that a pass cut short posts no value to
CRC_RESULT, and its ``crc_done_o`` and ``crc_match_o`` go back to the
scheduler. A read error
of the fetch path is passed to the scheduler as ``pass_error_o`` while
``verify_i`` is high. ``sgi_iso`` also sees the error, but ignores it in
IDLE. The channel's own assertions check what no single unit sees.

======================== =====================================================
Assertion                Rule
======================== =====================================================
``strobe_isolated_a``    no strobe or ``dcmp_o`` bit without an acknowledged
                         isolation in the cycle before
``dcmp_run_a``,          ``dcmp_o`` zero outside RUN and while WRSTN is low
``dcmp_wrstn_a``
``slot_order_a``         record slot 1 valid only together with slot 0
``rsp_free_range_a``     the free count never above RSP_QUEUE_DEPTH
``poll_taken_pulse_a``   the POLL register is taken in single cycles
``verify_quiet_a``       no PRM request, strobe, OCC request or ``dcmp_o``
                         bit while the channel is in VERIFY
``verify_iso_idle_a``    ``sgi_iso`` is IDLE throughout VERIFY
``verify_apart_a``       a VERIFY start or exit never meets a job start or
                         exit, so the fetch path sees one pulse at a time
``beat_sampled_a``       every beat has ``respond`` or ``collect`` set
``beat_account_a``       the beats of a job never outnumber the sampled shift
                         cycles of the SHIFT steps that the port engine has
                         taken, so no POLL response reaches the compare unit
======================== =====================================================

The last check counts steps as the port engine takes them, one step ahead
of the one it runs. A beat sent by a POLL is caught once the beats outrun
the sampled cycles taken, which happens at the latest with the job's last
beat, and not if the job is aborted before then. The port
engine checks the POLL itself with its own assertions.

Testbenches
===========

``dv/unit/iso`` drives ``sgi_iso`` with models of the scheduler, the
fetch path, the port engine and a PRM whose partners answer after random
delays, never answer, answer after the timeout, drop an acknowledge while
the request is high, hold an acknowledge high from before the job or across
a reset of the block, or release slowly. Aborts of every kind are injected in
every state, several in one cycle, and together with END. A cycle model
written from the interface specification and this page predicts every
output in every cycle, and separate checks on the pins alone verify the
four-phase rules, the strobe gating condition and the abort latency in
every cycle. The test fails unless every abort cause, every timeout and
every state has been reached a minimum number of times, unless
POLL_TIMEOUT has ended jobs in RUN and has lost to a lower code in the same
cycle, and unless ECC_ERROR has ended at least two jobs from each of PREP,
ARMED and RUN and has lost to a lower code twice. A run that has not met
every goal after its planned jobs (1500, or the number given with
``+JOBS``) runs on for at most a quarter more cycles, and fails if a goal
is still unmet then. Each further job is aimed at the first of these goals
that is still short, with partners that answer in time and the abort
placed before its state can end:

* the ECC_ERROR exits from PREP, ARMED and RUN (``ecc_error_i`` alone),
* ECC_ERROR outranked (``ecc_error_i`` beside other causes),
* the exits by each cause of the port engine (an abort in RUN).

A further job is drawn as any other once these goals are met.

``dv/unit/rsp`` drives ``sgi_cmp`` and ``sgi_misr`` with random jobs in
all three modes: MISR set-up, response, collected and collected response
shifts at widths that change between shifts, streamed, static, partial and
full masks, checks that pass and fail, and runs of operations between beats
up to the limit above. Beats and operations arrive with random timing, and
beats only while ``rsp_free_o`` shows a free entry, as the port engine
sends them. A model of the channel's staging passes records on at a random
rate, sometimes not at all for a while, drives ``log_staged_i`` from a
register and fails the test when a record of a collected cycle meets a full
staging. Jobs are cut short as an abort does, and the block is reset in
mid-traffic with a new job started in the first cycle after the reset. A
reference written from the response compaction and collected data rules of
the interface specification gives the signature, failure count, verdict and
records, numbering the bits of each SHIFT and cutting records at multiples
of 64. Records are compared in order, the first two records of a beat must
leave in one cycle, and whenever ``idle_o`` is high the outputs must equal
the reference after exactly the items delivered so far.

=========== ===================================================================
Test        What it does
=========== ===================================================================
random      400 random jobs (``rsp_random``, ``rsp_random_s2``)
pack        SHIFTs at W = 1, 3, 32, 24, 5 and 7, collected with and without
            responses, whose record positions and counts are also checked
            against values worked out by hand: SHIFTs that end inside a
            record, beats split over two records, and last beats that close
            two records
pair        bit mode with collected responses and failures on the beats that
            close records: the fail record in slot 0 beside the DATA record,
            and the third record of a failing last beat
wait        a full staging that passes nothing on: a response SHIFT that is
            never held, then a W = 32 collected SHIFT whose second beat waits
            while the queue fills to ``rsp_free_o`` = 0 after exactly 29
            beats, and no DATA record leaves
pace        W = 32 at one beat every two cycles with the staging passing a
            record on every cycle: the queue never holds more than one beat
=========== ===================================================================

The response testbench also builds with Verilator (``--binary --timing
--assert``), and every test of the table passes with it on seed 1.
