==========================================
Wrapper port engine and capture sequencer
==========================================

Each channel drives its IEEE 1500 wrapper through ``sgi_wport`` and its
clock controller (OCC) through ``sgi_capseq``. The port engine takes steps
and shift records from the interpreter and plays them back to back, each
with the exact length and phases of the timing schedule in the interface
specification. Every wrapper output comes from a flop whose D input is
forced low while the channel is parked, and every strobe flop is also gated
by the channel's isolated state.

Structure
=========

The engine has three stages. The intake and the sequencer are modules of
their own inside ``sgi_wport``, and the output stage is in ``sgi_wport``
itself.

* The intake (``sgi_wport_intake``) holds one step ahead of the running one,
  and one shift record ahead of the running period. Every queue entry
  carries the number of pattern boundaries in front of it (``bounds``). A
  boundary entry is popped as soon as it reaches the queue head and its
  count is added to the next real step, so boundaries with release credits
  take no cycle. Boundaries are popped from ``job_start_i`` on, before the
  run starts, and nothing else is popped while ``run_i`` is low. The intake
  counts the release credits, selects the next step and raises
  ``cap_start_o`` for an at-speed step.
* The sequencer (``sgi_wport_seq``) runs one cycle ahead of the outputs. It
  keeps the step kind, the WRCK phase ``k`` within the period, the periods
  or cycles left, the period index and the step's port set-up. In the cycle
  that describes the last cycle of a step it takes the next step, which the
  intake selects from the held step or, when none is held, straight from the
  queue head. The selection of the held step is formed from registers
  alone, and the pop of the step queue and the load of the holding register
  depend on that selection only, so neither waits for the sum and compare of
  the boundary count at the queue head. The holding register loads on every
  pop of a real step and stays unused when that step begins at once. The
  sequencer also runs the POLL attempts and the collect hold, asks for the
  records, and registers SelectWIR and ``dcmp_o``, which follow the step
  from its first cycle.
* The output stage registers WRCK, ShiftWR, CaptureWR, UpdateWR, WSI and
  WPI, and a sample flag that captures WSO or WPO on the edge on which WRCK
  rises. It decodes the sequencer's state, whose codes (``wport_seq_e``) are
  in the package, and keeps each sampled period's record for its response
  beat.

The POLL datapath is a unit of its own, ``sgi_wport_poll``, inside the
sequencer. It holds the step's copy of the POLL parameters, rotates the
fill, registers the sampled lanes, builds the attempt's response R and
compares it.

The logic BIST pattern source is another unit, ``sgi_prpg``, inside the port
engine. It holds the PRPG's taps and state and the fixed phase shifter, and
its lanes feed the WSI and WPI flops in place of the record's stimulus
during a SHIFT with the PRPG source (see `PRPG`_).

``sgi_capseq`` is a separate unit. It opens the four-phase handshake with
the OCC and times the capture window.

Ports
-----

The port lists are fixed by ``sgi_chan``. The signals that need a rule of
their own are listed here.

===================== ===== ==================================================
Port                  Dir   Use
===================== ===== ==================================================
``job_start_i``       in    clears credits, held step and record, BWAIT count
``start_i``           in    run start pulse; step 0 shows 3 cycles later
``run_i``             in    level; low parks every output and stops every pop
                            but that of a boundary before run start
``isolated_i``        in    ANDed into the D input of every strobe flop and
                            of ``dcmp_o``
``self_test_i``       in    level, MODE.SELF_TEST of the job; selects the
                            loopback, also an input of ``sgi_capseq``
``job_abort_i``       in    the isolation controller's abort cycle, which
                            clears ``dcmp_o`` on the edge that ends it
``step_ready_o``      out   pop of the step queue head
``rec_ready_o``       out   pop of the record queue head
``pattern_release_i`` in    one release credit per pulse
``poll_param_i``      in    the channel's POLL register, taken with the step
``poll_taken_o``      out   pulse in the cycle the engine selects a POLL step
                            and takes ``poll_param_i``
``rsp_free_i``        in    free entries of the response queue, registered in
                            the compare unit, without this cycle's push or pop
``prpg_param_i``      in    the channel's PRPG register (taps and seed), taken
                            with a step that has ``prpg_load`` set
``prpg_taken_o``      out   pulse in the first cycle of that step, after the
                            register was taken
``prpg_state_o``      out   PRPG state, read by the register file as PRPG_LO
                            and PRPG_HI
``beat_valid_o``      out   one pulse per sampled shift period (RSP or COLLECT)
``cap_start_o``       out   pulse in the cycle before an at-speed step begins
``end_o``             out   pulse in the first cycle of END
``abort_o``           out   pulse with ``abort_cause_o`` for ERROR, UNDERRUN
                            or POLL_TIMEOUT
``bwait_count_o``     out   cycles waited at boundaries in this job
``poll_attempts_o``   out   attempt number of the latest POLL (POLL_ATTEMPTS)
``poll_resp_o``       out   R of the latest finished attempt (POLL_RESP)
``hold_count_o``      out   cycles held by the collect hold in this job
                            (HOLD_COUNT)
===================== ===== ==================================================

``job_start_i`` also clears ``poll_attempts_o``, ``poll_resp_o``,
``hold_count_o`` and the PRPG's taps and state.

Timing
======

Start
-----

The run start pulse arrives in cycle *s*, one cycle after dispatch. The
engine pops step 0 in cycle *s*, selects it in cycle *s* + 1, and shows its
first cycle on the wrapper in cycle *s* + 3, which is dispatch + 4 = T_START.
Cycles *s* + 1 and *s* + 2 show all strobes, WSI and WPI low.

Steps
-----

The table gives the outputs of each step, for a WRCK divide *D* with
*L* = *D* − ⌊*D*/2⌋ low cycles per period. Cycle *j* counts from the
first cycle of the step, and ``k`` = *j* mod *D*.

============= =========== ============================================================
Step          Length      Outputs
============= =========== ============================================================
SHIFT *N*     *N* × *D*   WRCK high for ``k`` ≥ *L*; ShiftWR high; record *p* on WSI
                          (serial) or WPI (parallel) from ``k`` = 0 of period *p*;
                          response sampled in ``k`` = *L* − 1
CAPTURE       *D*         WRCK high for ``k`` ≥ *L*; CaptureWR high
UPDATE        2 × *D*     WRCK high for ``k`` ≥ *L*; UpdateWR high for *L* ≤ *j* ≤ *D* + *L* − 1
IDLE *N*      *N*         WRCK, ShiftWR, CaptureWR and UpdateWR low
POLL *N*      attempts    see `POLL`_
ATSPEED       window      WRCK low; LOC: CaptureWR high; LOS: ShiftWR high and the launch
                          record on WSI or WPI from the first cycle
boundary wait as needed   as IDLE; SelectWIR, WSI and WPI keep their values
END, ERROR    one cycle   every strobe, WSI and WPI low, ``end_o`` or ``abort_o`` high
============= =========== ============================================================

SelectWIR takes the step's value in the first cycle of every SHIFT,
CAPTURE, UPDATE, IDLE, ATSPEED or POLL step. A serial step drives WSI and leaves
WPI as it was, and a parallel step drives WPI and leaves WSI as it was. WPI
lanes at or above MAX_PORT_W are always low.

WRCK phases
-----------

=========== ======================== ======================================
Divide *D*  WRCK high in ``k``       Response sampled in ``k``
=========== ======================== ======================================
2           1                        0
3           2                        1
4           2, 3                     1
5           3, 4                     2
*D*         *L* to *D* − 1           *L* − 1
=========== ======================== ======================================

UpdateWR rises in ``k`` = *L* of the first period and falls in ``k`` = *L*
of the second, both cycles in which WRCK rises, so it is high across
exactly one falling WRCK edge. WSI, WPI, ShiftWR, CaptureWR and SelectWIR
change only in ``k`` = 0 or in the first cycle of a step, where WRCK is low.

Responses
---------

A SHIFT period is sampled when the step has RSP or COLLECT set. The sample
is taken on the clock edge that ends cycle ``k`` = *L* − 1.
``beat_valid_o`` is high in the next cycle, with ``resp`` equal to
``wso_i`` in lane 0 for a serial step or to ``wpo_i`` with the lanes at or
above the width cleared for a parallel step. The other fields of the beat
are filled as follows.

================================================ ==================================
Field                                            Value
================================================ ==================================
``expect_bits``, ``mask`` and ``expect_valid``   from the period's record
``pattern``                                      the step's pattern index
``position``                                     period index within the SHIFT
``respond``                                      the step's RSP
``collect``                                      the step's COLLECT
``last``                                         set in the SHIFT's last period
``width``                                        the port width *W* of the step
================================================ ==================================

A POLL sends no beat.

Loopback
--------

With ``self_test_i`` high the sample flag takes the engine's own stimulus
instead of the wrapper's outputs, on the same edge. In a serial step the
sample is the WSI output flop in lane 0, and in a parallel step it is the
WPI output flops with the lanes at or above the width cleared, so every
response equals the stimulus of its own period. ``wso_i`` and ``wpo_i`` are
not used. The engine selects the looped-back lanes once and gives them to
``sgi_wport_poll`` in place of ``wso_i`` and ``wpo_i`` (its inputs
``resp_serial_i`` and ``resp_parallel_i``), so its lane register takes the
same values during a POLL's shift part, and the POLL compare and
``poll_resp_o`` work unchanged on them. The strobe and ``dcmp_o`` gating is
untouched. The isolation controller holds ``isolated_i`` low for the whole
job, so WSI and WPI are the only outputs that move at the pins.

The WSI and WPI flops are loaded in ``k`` = 0 and change next in ``k`` = 0
of the following period, or hold through a collect hold, so they still carry
the period's stimulus on the sample edge at ``k`` = *L* − 1 for every divide.
WPI drives every record lane below MAX_PORT_W, so the lanes at or above the
width are cleared from the looped-back sample, as from ``wpo_i``. No state
of the sequencer, the intake, the hold or the POLL datapath reads
``isolated_i``, so the schedule of a self-test job is that of any job.

POLL
----

A POLL step runs its attempts inside the sequencer. The capture, shift and
update parts use the sequencer states of CAPTURE, SHIFT and UPDATE with a
POLL flag set, and the decision gap and the interval use a state of their
own in which WRCK and every strobe are low and the data lanes hold. The
step's divide, width, port and SelectWIR come from the step, and *N* is its
count.

The engine selects a POLL step two cycles before its first cycle, like any
step. In that cycle it raises ``poll_taken_o`` and copies ``poll_param_i``
into ``sgi_wport_poll``, so the interpreter can write the next POLL's
parameters from the following cycle on.

Each attempt takes *T* = *D* (1 + *N* + 2*U*) + 4 cycles, and *I* interval
cycles follow a mismatch that is not the last. Cycle *j* counts from the
first cycle of the attempt.

==================== ==========================================================
Cycles *j*           Outputs
==================== ==========================================================
0 to *D* − 1         as CAPTURE (CaptureWR high, WRCK high for ``k`` ≥ *L*)
*D* to               as SHIFT, with lane *l* of period *p* driving
*D* (1 + *N*) − 1    FILL[(*p* *W* + *l*) mod 32] from ``k`` = 0; lanes at or
                     above *W* low
next 2 *D* if UPD    as UPDATE
next 4               decision gap: WRCK, ShiftWR, CaptureWR and UpdateWR low
next *I*             interval, as the gap
==================== ==========================================================

``poll_attempts_o`` shows the attempt number from the attempt's first cycle,
and ``poll_resp_o`` shows its R from the first cycle of its gap.
``dcmp_o`` is LEVEL for the whole step, because the capture-follow bits do
not apply to the POLL's captures.

The response of period *p* is sampled on the edge that ends ``k`` = *L* − 1,
as for a SHIFT, and goes through three registers:

#. the lanes below *W* (or ``wso_i``) are registered,
#. the registered lanes are inserted into R at bit *p* *W*, and bits at or
   above 32 are dropped,
#. R is compared with EXPECT under MASK into a match flop.

The last sample of an attempt is taken on the edge that ends ``k`` = *L* − 1
of its last period, so the match flop is settled by the second cycle of the
gap even at *D* = 2 and *D* = 3. The decision is made in the sequencer cycle that describes the
last cycle of the gap, and the assertion ``poll_decide_settled_a`` checks
that no sample is still in the three registers then. After a match the
next step begins in the cycle after the gap. After a mismatch the interval
and the next attempt follow, or, when the attempt was number LIMIT, the
sequencer enters the abort state, so ``abort_o`` rises with
CAUSE_POLL_TIMEOUT in the cycle after the gap and the outputs are parked in
that cycle as for an underrun.

The fill is rotated right by *W* after each period. The rotator, the
insertion and the compare each sit between flops, and the attempt limit is
compared with the attempt counter, which is a register too.

Collect hold
------------

Every sampled SHIFT period passes the hold check in the sequencer cycle that
describes its ``k`` = 0. The engine counts the beats it has committed to: a
period commits when the sequencer leaves its ``k`` = 0, and its beat stops
counting in the cycle after ``beat_valid_o``, because ``rsp_free_i`` does
not show the push of the beat's own cycle. The period is held while
``rsp_free_i`` is smaller than the committed count plus one. The committed
count can therefore never exceed ``rsp_free_i``, and the queue of
RSP_QUEUE_DEPTH entries never overflows (``queue_no_overflow_a``).

A held cycle repeats ``k`` = 0: WRCK stays low, every other output keeps its
value, and the sequencer does not advance. The period's record is taken in
the first ``k`` = 0 cycle only, and an underrun is judged only there. Each
held cycle adds one to ``hold_count_o``. With the engine sampling every
period at *D* = 2, a period is held unless ``rsp_free_i`` is at least 2,
because the beat of the period before still counts in the decision cycle.

PRPG
----

``sgi_prpg`` keeps the 64-bit taps and state. It steps the state by
*s* ← (*s* << 1) ⊕ (*s*\ [63] ? *t* : 0) and forms lane *l* of the phase
shifter as the XOR of the three state bits that ``PHASE_TABLE[l]`` of
``sgi_pkg`` names. The table is generated by
``dv/scripts/gen_phase_table.py`` and is the table of the interface
specification.

The engine notes a step's ``prpg`` and ``prpg_load`` flags when it selects
the step, two cycles before the step's first cycle. In the next cycle, the
first sequencer cycle of the step, a step with ``prpg_load`` loads the taps
and seed from ``prpg_param_i``, so the state reads as the seed from the
step's first cycle on. ``prpg_taken_o`` pulses in that first cycle. The
interpreter must hold ``prpg_param_i`` until it sees the pulse, and it can
write the next taps and seed from the following cycle on. A step of any kind
can load the PRPG, END and ERROR included. A step that is selected but never
begins because the run stops first loads nothing.

In a SHIFT with ``prpg`` set, the WSI or WPI flops take the phase shifter's
lanes at the edge that starts ``k`` = 0 of each period, the same edge on
which they would take the record's stimulus, and the PRPG steps on that
edge. The lanes are formed from the state before the step. When the load
and the first period of a PRPG SHIFT fall on one edge, the lanes are formed
from the seed itself and the state becomes the seed stepped once, so in the
step's first cycle the state reads as the seed stepped once. A serial step
drives lane 0 on WSI. A parallel step drives lanes 0 to *W* − 1 on WPI and
clears the lanes at or above *W* with the step's lane enables, which for
streamed stimulus the interpreter has already done in the record.

The period's record is still taken in the first ``k`` = 0 cycle, for its
expected data, mask and the underrun check, and its stimulus field is not
used. A held cycle of the collect hold repeats ``k`` = 0 without loading the
data flops, so the PRPG does not step in it. A POLL's shift part and an LOS
launch never step the PRPG. The self-test loopback samples the WSI and WPI
flops, so a PRPG period loops back its own lanes as a streamed period does.

``prpg_state_o`` is the state flop itself, so a PRPG_LO read in the first
cycle of a period's ``k`` = 0 sees the state stepped by that period. On the
way to the WPI flops the lanes add a 2-to-1 multiplexer for the seed and a
3-input XOR in front of the record multiplexer.

Boundaries
----------

Each boundary consumes one release credit. A real step with ``bounds`` = *n*
needs the credits of its own *n* boundaries and of every boundary entry
popped since the last real step. The engine selects a step two cycles
before it begins and counts a release pulse from the cycle after it
arrives, so a release in cycle *r* lets a step begin in cycle *r* + 3 or
later. Without the credits the engine waits as in IDLE, and
``bwait_count_o`` counts each cycle of the wait.

A SHIFT or an LOS capture behind a boundary also waits at the boundary
until its first record is at hand, in the engine's record register or at
the head of the record queue. Such a step has a ``bounds`` count above zero
or follows a popped boundary entry. The held step keeps this flag in a
register of its own (``next_record_gate_q``), and the flag adds one input to
the final AND of the selection and nothing to the credit compare. The
record is popped in the cycle of the selection, so the step begins two
cycles after the record reaches the queue head, four cycles after the
interpreter issues it. Each cycle of this wait counts in ``bwait_count_o``
like any other boundary wait. The records of the steps before have all
been loaded by then, so the record at hand is always the step's own.

The interpreter folds a run of PATTERN instructions into the step behind
it, so the engine takes a whole run with the step, in the same cycle, and
a run of credited boundaries takes no cycle whatever its length. A run
reaches the engine as a boundary entry of its own only when fewer than
two entries, none of them a boundary entry, are queued ahead of it. Such an
entry is popped at once, like a step that takes no time, and at job start
it costs nothing, because boundaries are popped before the run starts.

The boundaries popped ahead of the next real step are added up in a
pending count. They all belong to the run in front of that step, so the
count, the ``bounds`` field and their sum fit BOUND_W = 21 bits for any
program (``run_fits_a``), and the credit counter of BOUND_W + 1 bits has
room for every PATTERN of a program. A step is selected when the credits
cover the pending count and its own ``bounds``. The test of the queue head
forms credits minus both counts in a carry-save stage and one carry tree,
so no add stands in front of the compare on the path from the queue head
to the sequencer (``covers_head_a`` checks it against the plain compare).

When the step after a boundary entry is not yet in the queue the engine
waits there, since a boundary is the one place where the schedule may
move. A real step that is late with its boundaries folded in, and no
boundary entry popped ahead of it, is an underrun. The interpreter never
produces that case, because it holds a run back only while two entries are
queued ahead of it or a boundary entry of the same run is queued, and the
engine pops that entry ahead of the step.

Underrun
--------

A step is due two cycles before its first cycle, when it is selected. If no
step is held and the queue head holds none, and no boundary is pending,
``abort_o`` pulses with CAUSE_UNDERRUN in the cycle the step would have
begun. A shift record is due in the cycle before ``k`` = 0 of its period,
and a record that is not held by then gives the same abort in the period's
first cycle. A record must therefore be at the queue head two cycles before
its period begins. The first record of a SHIFT or an LOS capture behind a
boundary is the exception, because the selection waits for it. An LOS
capture with no boundary in front whose launch record is not at hand when
the step is selected sends no ``cap_start_o`` and aborts in its first cycle.

Parking
-------

With ``run_i`` low in cycle *a* + 1, every strobe, WSI and WPI is low from
cycle *a* + 2, and nothing more is popped. END, ERROR, UNDERRUN and
POLL_TIMEOUT park the outputs in their own cycle and stop the engine until
the next ``job_start_i``.

Decompressor control
--------------------

``dcmp_o`` is driven by a flop behind a held value, in the manner of
SelectWIR. In the first sequencer cycle of a CAPTURE or at-speed step the
held value becomes the step's LEVEL | FOLLOW, and in the first cycle of any
other step its LEVEL. In the first cycle of a boundary wait the held value
is masked with the LEVEL of the step before, which drops the follow bits and
gives zero before the first step. Parking and ``job_abort_i`` clear it. The
output flop takes the held value only while ``isolated_i`` is high, so an
abort from the isolation controller clears ``dcmp_o`` in the cycle after its
abort cycle, one cycle ahead of the other strobes.

Capture handshake
=================

``sgi_capseq`` keeps the four-phase rules of the interface specification.

======================================== ==============================================
Event                                    Action
======================================== ==============================================
``cap_start_o`` in cycle *S* − 1         request raised in *S* if ``occ_ack_i`` was
                                         low, the channel isolated and running, and
                                         no handshake open in *S* − 1
``occ_ack_i`` high with request high     request low in the next cycle
``occ_ack_i`` low after it was high      handshake closed, ``idle_o`` high next cycle
not closed by cycle *S* + *W* − 1        ``timeout_o`` pulse in cycle *S* + *W*
``run_i`` low                            window dropped, no timeout; an open
                                         handshake still runs to its end
``isolated_i`` low                       request low in the next cycle
======================================== ==============================================

A request is not raised at all for a window whose step starts while the
acknowledge is still high, or while an earlier handshake is still open.
Such a window times out. The pulse count, spacing and LOS flag are loaded
when the request is raised and held until the next one.

With ``self_test_i`` high ``sgi_capseq`` raises no request and never pulses
``timeout_o``, and ``idle_o`` stays high, so DRAIN finds the handshake
closed. ``occ_ack_i`` is ignored, and the pulse count, spacing and LOS flag
keep the values of the last request. The port engine still times the
window, so an at-speed step lasts its programmed length.

Checks
======

Both units carry concurrent assertions on the queue handshakes, the step
fields, the WRCK phase rules (data on the falling edge, UpdateWR across one
falling edge, SelectWIR stable under UpdateWR), the four-phase rules and the
strobe gating. The port engine also asserts that ``poll_taken_o`` comes
only in the cycle before a POLL's first sequencer cycle, that a POLL
decides only on settled compares, makes no capture after its match and
sends no beat, that a hold comes only at ``k`` = 0 of a sampled SHIFT
period and repeats its outputs, and that the committed beats never exceed
``rsp_free_i``. A step held for its first record must be a SHIFT or an LOS
capture and must find that record in its register in its first cycle
(``gated_step_record_a``), so it never underruns on it. The PRPG steps only
at ``k`` = 0 of a PRPG SHIFT period outside a hold (``prpg_step_launch_a``),
and is loaded only in the first sequencer cycle of a step
(``prpg_load_first_a``). Under ``FORMAL``
each unit also states the gating invariant as an immediate assertion: no
strobe is high unless ``isolated_i`` was high in the cycle before.

In a self-test job the port engine also checks the loopback.

========================== ==========================================================
Assertion                  Property
========================== ==========================================================
``loop_beat_a``            the beat of each sampled period carries the stimulus of
                           that period's record, with the lanes at or above *W*
                           cleared, or its bit 0 in a serial step
``loop_poll_a``            each POLL sample takes the fill lanes driven in its period
``loop_no_isolation_a``    ``isolated_i`` stays low while ``self_test_i`` is high
``loop_pins_low_a``        every strobe and ``dcmp_o`` stay low at the pins
``loop_data_on_fall_a``    WSI and WPI change only in ``k`` = 0 or in a step's first
                           cycle, as in a normal job
``loop_held_a``            WSI and WPI hold through a collect hold
========================== ==========================================================

The stimulus copies these assertions compare with are kept apart from the
output flops, from the record register and the POLL fill, so a sample taken
from the wrong cycle fails them.

The unit testbench ``dv/unit/chan/tb_sgi_port.sv`` drives both units from
step and record queues and compares every output in every cycle with a
cycle model written from the timing schedule. It also replays the wrapper
side through a behavioural IEEE 1500 wrapper, which checks that every
shifted value reaches the chain once and in order and that WIR loads
deliver the program's opcode. For POLL steps the testbench puts a BIST
status register behind the wrapper, which the POLL's capture loads from a
status that changes at chosen cycles and its shift moves *W* bits at a time,
and it drives ``poll_param_i`` as the interpreter's register does. Where no
hold can move the schedule, the register's bits show only in the POLL's
sample cycles and random values in the others. The
response queue is modelled with pops that can be stopped for chosen cycles,
and ``rsp_free_i`` is driven from it. The cycle model lays out the hold from
the free counts that the engine saw. Its sets are selected with
``+TEST=``:

===================== ====================================================================
Set                   Content
===================== ====================================================================
``divides``           every divide from 2 to 16 with every step kind, serial and parallel
``widths``            every width from 1 to MAX_PORT_W
``wir``               WIR loads of 3 to 31 bits, then data shifts and updates
``boundaries``        credited, late and missing releases, late steps after a boundary
``folds``             runs of 2 to 255 boundaries folded into a step or queued as one
                      entry right behind one-cycle steps, the third of a folded run
                      released late, three entries of 200 back to back, and late
                      steps behind a boundary entry and behind a folded run
``underrun``          missing steps and records, one cycle either side of the due cycle
``late_first_record`` a one-cycle SHIFT and an LOS capture at divides 2 and 3 behind a
                      boundary entry or a folded boundary, with the first record or the
                      step one to three cycles late, both late, or late beside a late
                      release, a late second record, and the same lateness with no
                      boundary, which underruns. Each late trace is compared with the
                      in-time job's trace with the wait put in at the due cycle
``aborts``            a host abort at every cycle of a job, and isolation loss
``occ``               acknowledge delays and hold times around the window edge, an
                      acknowledge left high
``dcmp``              capture-follow and level bits over every step kind, boundary
                      waits, and every kind of abort while a follow bit is high
``poll``              divides 2, 3 and 7 with intervals 0, 1 and 5, with and without
                      update, matching on attempt 1 or 3 or timing out after 4, one
                      period of MAX_PORT_W lanes, the fill over more than 32 shift
                      bits at widths 1 and 3, only the last shift bit compared, two
                      POLLs back to back, and a host abort in each cycle of a job
                      with a short POLL
``hold``              the queue full when a collecting SHIFT begins, filling during
                      a long one, at divides 2, 3 and 5, and random pop stops
``random``            constrained-random jobs (``+JOBS=``), with all the faults above
``poll_random``       the random jobs with POLL steps, collecting SHIFTs and stopped
                      pops of the response queue added
``selftest_serial``   self-test serial SHIFTs at every divide from 2 to 16, between
                      CAPTURE, UPDATE, IDLE and WIR steps
``selftest_parallel`` self-test parallel SHIFTs at 1, 16 and 32 lanes and at every width
                      of the build, with stimulus in every lane, then a serial SHIFT
``selftest_poll``     self-test POLLs at divides 2, 3 and 7 and widths 1, 3 and
                      MAX_PORT_W, over fewer and more than 32 shift bits, with and
                      without update, that expect their own fill and match on attempt
                      1, or differ in one compared bit and time out after 3
``selftest_collect``  self-test collecting SHIFTs, serial and parallel, held by a full
                      response queue at divides 2, 3 and 5
``selftest_atspeed``  self-test LOC and LOS windows of 4, 7 and 20 cycles, each followed
                      by a sampled SHIFT, and a second window one cycle longer, at
                      divides 2 and 3
``selftest_random``   the ``poll_random`` jobs in self-test, without isolation loss
``selftest``          every ``selftest_`` set
===================== ====================================================================

In a self-test job the testbench holds ``isolated_i`` low, drives ``wso_i``,
``wpo_i`` and the BIST status as in any job, and takes the expected response
of each beat from the period's record and that of each POLL from its fill.
A POLL's status is set to give the opposite outcome, so an engine that
samples the wrapper fails. Every cycle must show every strobe, ``dcmp_o``,
the OCC request and the capture timeout low, and the behavioural wrapper
must take no shift value.

The joint testbench ``dv/unit/chan/tb_sgi_chanpath.sv`` runs programs
through ``sgi_interp``, ``sgi_wport`` and ``sgi_capseq`` together. It
assembles each program itself, feeds its lines at a random rate and commits
them either all at once or line by line, and expands the program into the
steps, records and response operations that the program format defines.
Against that expansion it checks every step, record and operation taken
from the interpreter, with folded boundaries expanded again, that each
pattern is released only once its start rule holds, the program counter at
the end, and every wrapper output in every cycle through the same cycle
model. Its sets are ``widths`` (every width, with records straddling words
and lines), ``errors`` (every illegal form, and the program cut at every
word), ``folds``, ``random`` and ``selftest`` (the ``widths`` programs and
random programs, run in self-test). The ``folds`` set runs 2, 3, 8 and 12
PATTERN instructions in a row, right behind IDLE 1, CAPTURE at divide 2 or
a one-cycle SHIFT at divide 2, and at job start, and checks that the
schedule and BWAIT_COUNT show no wait. It also holds a line back so that
the third boundary of a run of five is released late, and checks that the
run waits for it. The ``long_runs`` set runs 256 to 1,300 PATTERN
instructions in a row, and programs with several such runs, behind a long
IDLE with none, one or three CAPTUREs in front of the run. Twelve CAPTUREs
behind the run fill the step queue, and SELECT words in front of the next
step put it exactly at the limit of the decode budget and one word past it.
At the limit the schedule must show no wait, and past it the job must
underrun where the budget says.

Run each testbench with its file list in ``dv/unit/chan`` (``port.f``,
``chanpath.f``, and ``port_small.f`` or ``chanpath_small.f`` for the small
build) and the simulator of the test runner.
