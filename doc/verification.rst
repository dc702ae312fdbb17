==========================
Top-level verification
==========================

The top-level testbench checks ``sgi_top`` against a transaction-level
reference model that is written from the interface specification alone. It
is a class-based, constrained-random SystemVerilog environment of plain
classes and tasks. It runs in the simulator of the test runner
(``make test``) and compiles unchanged in Verilator (``--binary --timing``),
which measures coverage (``make coverage``).

Environment
===========

The testbench top (``dv/tb/tb_sgi_top.sv``) drives the clock and the reset,
connects one interface per wrapper group and runs the test named by
``+TEST``. The classes are in the package ``sgi_tb_pkg``.

================== =========================================================
Component          What it does
================== =========================================================
APB driver         One transfer at a time. Checks one wait state on every
                   transfer set up after the first cycle out of reset, and a
                   zero PRDATA for writes and refused reads.
AXI memory         Sparse memory of 128-bit lines. Read latency is drawn per
                   burst (100 to 300 cycles by default), bursts of different
                   IDs return in any order with their beats interleaved, and
                   a SLVERR or DECERR can be placed on a line or a burst. A
                   line can be held back until a given cycle. The
                   write side has random back-pressure on AW and W, a random
                   B delay and B error injection. A test can give a range of
                   lines its own latency, which every read burst that
                   touches the range then takes.
Wrapper model      One per channel, driven by the pins. It holds a WIR with
                   the core's own length and opcodes, WBY, a WBR and the
                   core's scan chains. It shifts and captures on a rising
                   WRCK, updates on a falling WRCK and then presents WSO and
                   WPO. For the compressed core it also holds the
                   decompressor and the compactor, controlled by
                   ``dcmp_o``.
BIST engine model  A memory BIST engine behind the wrapper model of a core,
                   clocked by the core's functional clock while the WIR
                   holds one of its instructions. See `Memory BIST engine
                   model`_.
Core model         Parallel chains of unequal length and a fixed capture
                   function, with optional stuck-at faults. It is a class
                   of its own, so a gate-level core can replace it.
OCC model          Latches the request's fields as it rises and gives the core
                   the programmed number of pulses from the next cycle on,
                   spaced by the spacing code counted in 1/64 of a cycle, with
                   the core's at-speed shift enable on the launch pulse of an
                   LOS capture. It acknowledges after the last pulse and a
                   random delay, or a delay that the test plans for each
                   request, inside or outside the window, or keeps its
                   acknowledge high. On the pins it drives ``occ_ack_i`` only.
PRM model          One quiesce and one isolate partner per channel, with
                   random delays, a partner that answers late, an
                   acknowledge left high across jobs and resets, and an
                   acknowledge dropped to cause a loss of isolation.
Program builder    Writes every instruction of the program format, packs
                   shift records as specified (without a stimulus field for
                   a SHIFT from the PRPG) and fills in each PATTERN's line
                   count for any base offset.
Scan generator     Builds WIR loads, WBR accesses and scan patterns for a
                   core, and fills expected data and signatures from a run
                   of the reference model on the fault-free core. With
                   random steps, about a third of the patterns are entered
                   through a run of up to eight PATTERNs right behind steps
                   of one cycle or one WRCK period. It can also load the
                   PRPG, take loads from it and put LBIST blocks in place
                   of stored patterns.
Reference model    Decodes a program image, turns it into steps and runs
                   them against its own copy of the wrapper. Each step
                   carries the SelectWIR value and the DCMP levels and
                   capture-follow flags in force when it was decoded. It
                   predicts the responses, the MISR signature, the fail
                   and DATA records in order, FAIL_COUNT, the verdict and
                   the cause of the outcome. It runs every POLL attempt
                   against the wrapper, so it predicts the attempt that
                   matches or the POLL_TIMEOUT, POLL_ATTEMPTS and
                   POLL_RESP. It expands an LBIST into its steps and
                   steps its own PRPG through every period of a SHIFT
                   from the PRPG (see `Logic BIST`_).
Replay checker     Compares every wrapper output of a channel, ``dcmp_o``
                   included, in every cycle of a job with the schedule, from
                   the dispatch cycle in START_STAMP, then checks the
                   parking after END or an abort. It takes a collect hold
                   only at k = 0 of a sampled period of a job that has
                   collected before, counts its cycles and compares them
                   with HOLD_COUNT.
================== =========================================================

Each model also checks the protocol it sees:

* the memory checks that AR, AW and W stay stable until accepted, that no
  burst crosses 4 KB or leaves the log ring, and ARLEN, ARSIZE, AWLEN,
  WSTRB, WLAST, the cache and protection fields and the ready outputs;
* the wrapper model checks that data and control change only while WRCK is
  low, that UpdateWR changes only with a rising WRCK and is high across
  exactly one falling edge, and that SelectWIR holds while UpdateWR is high;
* the wrapper model checks that ``dcmp_o`` changes only while WRCK and
  UpdateWR are low, is zero at the latest in the cycle in which WRSTN falls,
  and does not change while WRSTN stays low;
* the handshake models check the four-phase rules, the order of the quiesce
  and isolate requests and the OCC request fields;
* the OCC model checks that every pulse finds the wrapper parked for the
  window (WRCK low, WRSTN high, CaptureWR or ShiftWR held) and that every
  train has the requested count and spacing and ends before its
  acknowledge;
* every cycle, no strobe and no ``dcmp_o`` bit may be high unless the
  isolate request and its acknowledge were both high in the cycle before,
  and every output is low in reset.

At the end of every test the environment checks the program reads against
the dispatches (``dv/tb/sgi_fill_check.svh``). It learns each dispatch cycle
from the START_STAMP reads of the test, and sees ARMED in the STATUS reads
that show it. No port shows the entry into ARMED, which waits for the first
fill and the decode after WRSTN is released in PREP, so a channel is seen in
ARMED only in the cycles in which a test reads its STATUS. The check holds
these rules:

* every AR of a channel that is on the bus up to a dispatch cycle of that
  channel has returned its last beat before that cycle, so no channel enters
  RUN holding a read ID of the reserve;
* an AR that starts a program again comes only after every earlier read of
  its channel has returned, discarded reads included;
* from a STATUS read that shows ARMED to the dispatch, no AR of the channel
  is issued, and none issued before the read is still outstanding at it.
  The read counts only when WRSTN stays released from it to the dispatch, so
  that both belong to one job, which leaves self-test jobs out.

An AR belongs to the channel whose armed program holds its lines. Where the
programs of several channels hold them, as when two channels run one image
at one address, a channel whose job has posted its outcome is dropped. Each
channel reads its program in order from its first line, and a job without
CRC_EN or PERIODIC starts it once, so a channel is then kept only if the AR
continues its last read, may start its program, or follows a read that may
have been its own. An AR that is still undecided, or that lies in no armed
program, is counted and left out of the check. A ``RESULT`` line of each
test gives the bursts checked and these counts. In the top-level list only
``fill_random``, which runs some jobs on another job's image, has such ARs.

A cycle watchdog ends every test. A test prints ``TEST PASSED`` only when it
found no error and every check that it promises has run.

Timing conventions
------------------

Cycle ``n`` starts at rising edge ``n`` of ``clk_i``. Every model samples
the outputs at a rising edge and files them under the cycle that the edge
ends, and drives its inputs with nonblocking assignments for the cycle that
the edge starts. The wrapper model alone works at the falling edge, in the
middle of the cycle it reads. The testbench keeps its own copy of the
timer, which is zero in the second cycle after ``rst_ni`` rises.

The dispatch cycle of a job is the cycle whose timer value is in
START_STAMP, and the first step is compared from four cycles later. The
posting cycle is the cycle after the quiesce acknowledge is seen low in
RELEASE, and END_STAMP must hold its timer value. CAUSE shows the posted
bits from the next cycle, so with the cause enabled ``irq_o`` must be high
two cycles after the posting cycle. ``m_axi_rready_o`` and
``m_axi_bready_o`` are checked from the second cycle out of reset.

The replay expects ``dcmp_o`` at the LEVEL of each step, with the FOLLOW
bits added for the whole of every CAPTURE and at-speed step, and at the
LEVEL of the step before a boundary wait. It must be zero before the first
step, from the cycle after an abort cycle, and from four cycles after END.
Bits may only fall in the cycles in between. For an ABORT write or a lost
acknowledge the abort cycle is compared with the schedule. For an illegal
instruction or a truncated program it is the cycle in which the instruction
would have run, and for a capture timeout it is the first cycle after the
window.

Where the wait at a pattern boundary depends on memory timing, the replay
takes the number of idle cycles it sees on the pins. It then checks that
the total equals BWAIT_COUNT, that no boundary waits when the whole program
fits in the ring, and that no pattern starts before its lines were returned
on the read channel.

Ring RAM model
--------------

The simulation model of ``sgi_ram_1rw``, compiled when SYNTHESIS is not
defined, has four functions that a test calls by hierarchical name. They
let a test disturb the stored ring lines and see when a row is used. They
belong to the model alone, so the netlist and the product have no such
switch.

=============================== ====================================================
Function                        Effect
=============================== ====================================================
``flip_stored(addr, mask)``     XORs ``mask`` into the word stored at row ``addr``
                                at the next rising edge. A write of that row at the
                                same edge wins, and the flip is lost.
``flip_next_write(addr, mask)`` The next write of row ``addr`` stores its write data
                                XOR ``mask``. One flip can be pending per RAM, and a
                                second call replaces it.
``read_count(addr)``            Reads of row ``addr`` since time zero
                                (``int unsigned``).
``write_count(addr)``           Writes of row ``addr`` since time zero.
=============================== ====================================================

A read or a write is counted at the rising edge that ends its cycle,
together with the RAM's own update. The data RAM of bank b is
``tb_sgi_top.dut.u_fetch.u_prefetch.g_bank[b].u_bank.u_ram``, whose masks
are 128 bits wide, and its check RAM is ``u_check_ram`` in the same bank,
whose masks are 32 bits wide with the check bits of half 0 in bits 7:0 and
those of half 1 in bits 15:8. Bits 31:16 are never read, so a flip there
is never seen. Line i of channel c's ring is row (RING_LINES / NUM_BANKS) ×
c + i / NUM_BANKS of bank i mod NUM_BANKS, which gives 16 rows per channel
in each of 4 banks in the full build and 8 rows per channel in the single
bank ``g_bank[0]`` of the small build. A job's first line, and the first
line of each pass, is ring line 0. The fetch unit testbench reaches the same
RAMs under ``tb_sgi_fetch.dut.u_prefetch``.

A test that expects ECC_ERROR takes the cycle g of the interface
specification's abort timing as the cycle whose closing edge raised
``read_count`` of the line's row. A flip by ``flip_next_write`` differs from
ECC_INJECT in that it can touch any bits of a row, both codewords of a line
included.

Tests
=====

Every test runs with a fixed seed from ``dv/tests/tests.list``, where the
top-level tests are the lines named ``top_*``. You run one or all of them
through the test runner:

.. code-block:: console

   make test TESTS='^top_main_path$'
   make test TESTS='^top_'

Each test writes ``RESULT`` lines with its measured figures and a ``COVER``
line with the cover points it reached.

=================== ==========================================================
Test                What it checks
=================== ==========================================================
model_check         The program builder against the worked example, the
                    decoder, the MISR and bit records, and that pins played
                    from the schedule give the model's responses.
reg_map             Reset values of every register, read and write of every
                    RW register, read-only registers, every refused access,
                    the timer latch, a channel held in PREP, a dropped job,
                    W1C with CAUSE_EN and the exact ``irq_o`` timing.
main_path           One channel: WIR load, serial WBR access, parallel scan
                    with a signature check from START to DONE, a faulty core
                    that fails, and a serial scan. The first strobe must be
                    at START_STAMP + 4.
all_channels        Sixteen channels at once, mixed widths, divides and modes,
                    with the fail log.
random_programs     Random programs: unaligned bases, programs ending in a
                    line, records across word and line boundaries, fill
                    values, every mask mode, port changes, at-speed steps,
                    runs of PATTERNs behind short steps, and DCMPs with
                    random levels and capture-follow flags, before the first
                    step and inside patterns. Some patterns are followed by
                    a POLL of the wrapper's BIST status, and some unloads
                    also collect.
diagnosis           Pattern and bit modes with faulty cores: fail records in
                    the log, FAIL_COUNT and the verdict. Some unloads also
                    collect, so fail and DATA records share the log.
illegal             Each kind of illegal instruction and programs that run
                    past PROG_LEN, with the abort at the right point.
timed               One-shot timed start, a start time in the past, a start
                    missed in PREP, and START meeting a timed entry.
periodic            Periodic starts, catch-up with MISSED_COUNT, a busy
                    occurrence and a PERIOD of zero.
power               Admission order, head-of-line blocking, weight above
                    BUDGET, BUDGET writes while jobs wait and ABORT near the
                    admission. ADMITTED is polled against BUDGET, and the
                    weights of the released wrappers are checked against
                    BUDGET in every cycle.
abort_states        ABORT in WAIT, PREP, ARMED, RUN, during an at-speed
                    request and in RELEASE, and an ABORT after an earlier
                    abort. WRSTN must be low within 64 cycles. The jobs
                    aborted in RUN set DCMP levels, which must be cleared.
abort_reads         ABORT with reads in flight, then a new program: no stale
                    data, and no new fetch before the old reads returned.
handshakes          Quiesce and isolate timeouts, loss of isolation in RUN
                    with DCMP levels set, a late OCC, and an OCC that keeps
                    its acknowledge high so that DRAIN waits, with an ABORT in
                    DRAIN.
reset_traffic       Reset during traffic with ``dcmp_o`` levels on the pins,
                    a transfer set up inside reset, a quiesce acknowledge left
                    high across the reset, a START in the first cycle after
                    reset, and new jobs.
random_state        The main path from the simulator's random start state.
log_overflow        Fail-log overflow, cap and ring full with a back-pressured
                    write channel, then a write error and the restart, then
                    bit-mode records faster than a write channel that takes
                    AW and W in 5% and 10% of the cycles, dropped below the
                    cap in a ring with room.
delivery            Eight channels, 16 lanes at divide 2, read latency 100 to
                    300 cycles: the delivered shift cycles over 20,000 cycles.
boundary_waits      Patterns streamed faster than memory delivers, with
                    START_LEVEL at its maximum: the patterns wait at their
                    boundaries, never inside, and BWAIT_COUNT counts the wait.
r2_stale_reads      A job missed in PREP and a job that ends long before its
                    length, each with reads in flight, then a restart with
                    another program that must run only its own words.
r2_abort_timed      One-shot and periodic jobs aborted in WAIT never enter
                    WAIT again; a periodic job aborted by a timeout advances
                    START_TIME before its next occurrence.
periodic_abort      A periodic occurrence (PERIOD 1,000 to 1,500, PREP_LEAD
                    400) aborted by CTRL = 0x2 and 0xA in WAIT, PREP, ARMED
                    and VERIFY: ABORTED with HOST_ABORT, TIMED_EN clear and
                    START_TIME one PERIOD on. The job is then re-armed ahead
                    of the new start time, where the next occurrence
                    dispatches at START_TIME with its first strobe four
                    cycles later, or behind it, where the occurrence ends
                    MISSED and MISSED_COUNT counts the periods skipped.
r2_los              Launch-off-shift captures: ShiftWR and the launch
                    stimulus for the whole window, and one launch shift.
r2_fill_starve      Eight channels at the delivery target while eight more
                    make their first fills: no pause inside a pattern and at
                    most FILL_SLOTS read IDs held by first fills.
r2_underrun         A bit-mode pattern faster than memory aborts with
                    UNDERRUN and no verdict; at a safe divide it passes.
r2_occ_late_fall    OCC acknowledges that fall just inside, at the end of and
                    after the window, with a second capture right behind.
abort_drain         An ABORT in DRAIN after END leaves the outcome DONE.
cause_collision     A W1C meeting the set of the same CAUSE bit, and a BUDGET
                    write swept across the admission cycle.
never_answers       A quiesce acknowledge that never comes holds only its own
                    channel, while other jobs run to DONE.
cores_pass          Gate-level cores, fault-free, in all three resolutions,
                    the compressed core through its decompressor: verdict
                    and signature equal kyupy's prediction.
cores_faulty        Stuck-at faults of the gate-level cores, the compressed
                    core included: the failing patterns, shift positions and
                    lanes kyupy predicts, and PASS for the faults it
                    predicts undetected.
worst_bank_run      Fifteen channels at half the delivery rate while channel 0
                    shifts 16 lanes at divide 2. In eight waves the memory
                    holds their full bursts until they fill every read ID
                    that running channels may hold (NUM_SLOTS - FILL_SLOTS,
                    12), then returns one beat of each in turn, so that every
                    round of beats writes one bank twelve times in a row. The
                    longest run on the read data channel must be exactly
                    twelve, and every job is replayed, with UNDERRUN_COUNT 0
                    and BWAIT_COUNT equal to the waits seen.
cores_bit_faults    A fixed draw of 25 more detected faults per gate-level
                    core in bit mode, the compressed core included, with the
                    good cores, against kyupy's failing patterns, shift
                    positions and lanes.
comp_bypass         The compressed core's decompressor bypass (parallel
                    INTEST) in core resolution: PASS with the predicted
                    signature.
cores_lbist_core    Logic BIST blocks of the good gate-level cores in core
                    mode, with a WRCK and an at-speed capture: PASS with the
                    generator's signature (see `Logic BIST of the cores`_).
cores_lbist_pattern Eight logic BIST blocks of every good core in pattern
                    mode, the PRPG running on across them.
cores_lbist_bit     A failing block run again as PRPG shifts with streamed
                    expected data: the generator's BIT records.
cores_lbist_faulty  Kept faults of every core in core, at-speed and pattern
                    mode: the signature changes, and the failing blocks are
                    exactly the generator's.
comp_no_update      The compressed core's core-resolution program with and
                    without its DCMP, side by side on the good core. Without
                    DCMP the decompressor never leaves its reset state, so
                    the job must end FAIL with the predicted signature and
                    FAIL_COUNT, while the program with DCMP passes.
boundary_runs       Runs of 2, 3 and 8 PATTERNs with no step between them,
                    behind three IDLE 1, CAPTURE at divide 2 or one-cycle
                    SHIFT steps, in each resolution. Each run is padded with
                    SELECT words to inside, exactly at, or one to three words
                    past the decode budget's limit. With the whole program in
                    the ring, the waits on the pins and BWAIT_COUNT must be
                    the budget's, every pin and OCC request on the model's
                    cycle, and fail records must carry the index of the last
                    PATTERN of each run.
boundary_late\_     One PATTERN behind a SHIFT, pushed from six cycles before
pattern             the step behind it is due to one cycle after: a wait of
                    the budget's length where the PATTERN is pushed three or
                    more cycles ahead, and UNDERRUN in the due cycle, with no
                    verdict, where it is pushed later (24 of 30 programs).
boundary_record\_   The step behind a PATTERN one cycle inside, at and past
edge                the decode budget's limit behind each kind of short step,
                    with the budget's waits.
boundary_run_gaps   Lone programs whose last run is padded to the decode
                    budget's limit and one word past it, among them five or
                    more runs of two PATTERNs each followed by SHIFT 1 and
                    IDLE 1: no wait inside the limit, the budget's waits past
                    it. The interpreter of the first round of this release
                    waited a cycle more in 24 of its 96 programs.
lone_bounds         Runs of one and two PATTERNs behind a step queue drained
                    by a long step, on sixteen channels at a time. A SHIFT of
                    2 to 56 cycles at 32 lanes and divide 2, or an IDLE of 20
                    or 60, is followed by up to three one-cycle steps and by
                    four or eight runs, each followed by one or two steps of
                    IDLE 1, CAPTURE at divide 2 or a one-cycle SHIFT. The
                    programs of ``chanpath_lone_bounds`` with eight runs of
                    two right behind IDLE 1 are among them. Every program is
                    within the decode budget and in the ring before
                    dispatch, and each job must end DONE with PASS,
                    BWAIT_COUNT 0, no wait on the pins and every pin on the
                    model's cycle. The test fails on the release 1.0 RTL,
                    where 15 of its 341 programs then waited one cycle at
                    their first run.
lone_long           The programs of the same sweep that are past the decode
                    budget, among them eight runs of two, each followed by a
                    one-cycle SHIFT. Each job must end DONE with no UNDERRUN,
                    every wait at a boundary and of the budget's length, and
                    BWAIT_COUNT equal to the waits. On the release 1.2 RTL 24
                    of its 32 programs underran on the one-cycle SHIFT.
long_runs           Runs of 256, 300, 511, 1,000 and 1,300 PATTERNs with no
                    step between them, and programs with runs of 300, 2, 600
                    and 256 or of 1,000, 511 and 3, behind an IDLE long
                    enough for the fetch of every run, with none, one or
                    three CAPTUREs in front of the run. Twelve CAPTUREs fill
                    the step queue behind the run, and SELECT words put the
                    IDLE 1 behind them exactly at the decode budget's limit.
                    The programs are longer than the ring, so the test
                    checks the waits itself: each job must end DONE with
                    PASS, BWAIT_COUNT 0, no wait on the pins and every pin on
                    the model's cycle. It also runs on the small build
                    (``top_small_long_runs``). On the RTL that split a run
                    into entries of 255, 12 of the 21 programs waited 1 to 7
                    cycles in both builds.
refill_records      A pattern whose last lines are refilled about 2,000 to
                    4,000 cycles late, with reads otherwise answered in 20
                    cycles and START_LEVEL 48. IDLE 6 words with a PATTERN
                    every 31 lines lead to a PATTERN with L_p = 5 in the last
                    two words of line 94, followed by a SHIFT of 6 cycles at
                    W = 32 and D = 2 with streamed stimulus and expected
                    data, a CAPTURE and END. A 4 KB boundary places the
                    start of the late burst at the SHIFT's line, at record
                    1, 3 or 5, inside or in front of record 0, and at record
                    1 of W = 24 and record 2 of W = 16 (25 cases). Each job
                    must end DONE with the reference model's signature and
                    verdict and no UNDERRUN, show every shift period on the
                    pins, and begin the step behind the PATTERN no earlier
                    than four cycles after the first cycle in which the late
                    lines are committed (four cycles after their last R
                    beat). BWAIT_COUNT must equal the wait cycles on the pins
                    and the delay of that step against the schedule without
                    waits. The small build runs the case scaled to its ring
                    and port (``top_small_refill_records``). On the release
                    1.6 RTL 7 of the 25 cases ended with UNDERRUN in the
                    first cycle of shift period 1, the worked case among
                    them, while the small build's 9 cases, whose records are
                    too narrow to leave record 1 behind record 0, passed.
refill_steps        The same lead-in with DCMP, SELECT, PORT (W = 8, D = 2 or
                    3) and CAPTURE behind the PATTERN, then the SHIFT, late
                    from the first or the second line behind it (12 cases,
                    W = 4 in the small build). The CAPTURE must wait at the
                    boundary and run, and the SHIFT behind it must run to
                    DONE. On the release 1.6 RTL every case of both builds
                    ended with UNDERRUN in the first cycle of the SHIFT.
refill_random       Random programs at D = 2 on 1 to 32 lanes in every
                    resolution, longer than the ring, each within the decode
                    budget and with every L_p within START_LEVEL, on all
                    channels at once. One to three refill bursts of each job
                    are answered 200 to 3,000 cycles late, and for half of
                    the jobs a 4 KB boundary starts the late burst at the
                    second record of a SHIFT behind a PATTERN. Every job
                    must end as the reference model predicts with no
                    UNDERRUN and BWAIT_COUNT equal to the wait cycles on the
                    pins. A PATTERN on the last word of a line is moved with
                    a SELECT 0, because its line count word lies outside the
                    lines of the pattern in front and a late refill of that
                    word may end the job with UNDERRUN. On the release 1.6
                    RTL 4, 4 and 7 of the 48 jobs of seeds 1, 2 and 3
                    underran 7 to 9 cycles after a refill committed. The two
                    small-build seeds passed there.
hold_worked         A queued program exactly at the decode budget's limit
                    that is committed whole before dispatch: PORT W = 4
                    parallel at D = 3, MISR, SELECT 1, PATTERN 0, CAPTURE,
                    PATTERN 1, a PRPG whose last word opens the second read
                    burst, three PORTs, CAPTURE and END. The small build runs
                    it with PROG_LEN 88 and START_LEVEL 4, the full build
                    with 48 SELECT 0 words in front of the SELECT 1 and
                    START_LEVEL 16. Reads are answered in order 20 cycles
                    after their address, the quiesce acknowledge comes 60
                    cycles after its request and the isolate acknowledge 3.
                    A first job answers the second burst like the first, and
                    41 more delay it in steps of one cycle, from 15 cycles
                    short of the delay that brings its last beat to the
                    first job's dispatch cycle. Each job must dispatch after
                    that last beat, begin the second CAPTURE exactly at
                    START_STAMP + 4 plus the first CAPTURE's length, end
                    DONE with the reference model's signature, BWAIT_COUNT 0
                    and no wait on the pins, and match the model on every
                    pin. On the RTL whose commit at the front held the
                    release until the decode had caught up, 36 of the 42
                    small-build cases waited, one cycle in the first and two
                    in the rest, and 18 of the 42 full-build cases waited two
                    cycles, in each case with the last beat 10 or 11 cycles
                    before dispatch.
hold_random         Scan programs of the generators in every resolution that
                    fit the ring and are within the decode budget with the
                    latest start, with each L_p reaching the line of the
                    next PATTERN's line-count word, on every channel at once
                    (400 jobs in the small build, 192 in the full build).
                    Each round draws read latencies between 4 and 200
                    cycles, ARREADY and R gaps, and each job its PRM
                    acknowledges and one or two lines answered up to 300
                    cycles late. Three jobs in four are aimed at a release
                    due soon after the last commit: the first step of the
                    program runs at D = 2 (with chains of four cells in the
                    small build), the quiesce acknowledge comes within 40
                    cycles, and the line behind the first step alone comes
                    late, at the start of a burst, answered after the
                    round's longest latency and the quiesce delay. Every
                    job must read all its lines before dispatch, end as the
                    reference model predicts, and match the model on every
                    pin. A job whose every word is in the interpreter by
                    the cycle in which the account with the latest start
                    decodes it, by a bound of ten cycles from the last beat
                    of each line's burst taken in commit order, must also
                    have BWAIT_COUNT 0 and no wait on the pins and begin
                    the step behind its first PATTERN on its cycle. The
                    test judges the waits of the others itself, and needs a
                    quarter of the jobs in time. On the RTL of the earlier
                    release hold 42, 51 and 44 of the 400 small-build jobs
                    of seeds 1, 2 and 3 failed, jobs in time that waited,
                    and the full-build seeds passed.
hold_shapes         The same timing with programs drawn in the form of the
                    worked program in core resolution (400 jobs in the small
                    build, 192 in the full build): a port, a MISR for most,
                    up to 4 (small build) or 60 (full build) instructions
                    without run time, then one to three PATTERNs, each
                    followed by up to eight SELECT, DCMP, MASK, PORT, PRPG or
                    CHECK words and one to three CAPTURE, UPDATE, IDLE or
                    SHIFT steps of a few cycles, judged as in
                    ``hold_random``. On the RTL of the earlier release hold
                    28 and 23 of the small-build jobs and 10 and 11 of the
                    full-build jobs of seeds 1 and 2 failed.
fill_hold_prep      Queued jobs, one at a time, of a program three times the
                    ring: PORT W = 4 parallel at D = 2, SELECT 1, PATTERN 0,
                    CAPTURE, IDLE 968, 762 SELECT 0 words, PATTERN 1,
                    SELECT 1, CAPTURE and END (PROG_LEN 3092 in 194 lines,
                    START_LEVEL 48), so that the decode runs far ahead of the
                    dispatch. Reads are answered in order 40 cycles after
                    their address, one beat per cycle, and the isolate
                    acknowledge comes 3 cycles after its request. The quiesce
                    acknowledge comes 600 cycles after its request in the
                    first job, then 150 to 750 cycles in steps of 30. Every
                    burst asked for before the dispatch must return its last
                    beat before the dispatch cycle, and no burst may be asked
                    for in the dispatch cycle, the one cycle of a queued job
                    in ARMED. The bursts must read every line once and in
                    order, each of the size that the interface specification
                    gives. Each job must begin its first step at
                    START_STAMP + 4 and end DONE with the reference model's
                    verdict and signature, no UNDERRUN and BWAIT_COUNT 0. The
                    small build runs 306 SELECT 0 words (80 lines), IDLE 600
                    and START_LEVEL 4, with quiesce delays of 150 and of 20 to
                    340 in steps of 7. Its reads are answered after 2 cycles,
                    because with 3 to 20 cycles a 40-line version read its
                    whole program before ARMED and passed on the earlier RTL.
                    On the RTL whose channel kept asking for bursts after its
                    first fill was complete, 14 of the 22 full-build jobs and
                    14 of the 47 small-build jobs failed with the assertions
                    left out (SGI_NO_SVA), and ``filled_no_request_a``
                    stopped both runs with them in.
fill_hold_armed     Timed jobs of the same programs with PREP_LEAD 1000 and
                    START_TIME 700, 1100 and 1600 cycles after the TIMED_EN
                    write, the PRM acknowledges coming 3 and 4 cycles after
                    their requests. STATUS is read back to back from the
                    start, and no burst may be asked for from the first read
                    that shows ARMED to the dispatch, which must come at
                    START_TIME. The other checks are those of
                    ``fill_hold_prep``. On the same earlier RTL with the
                    assertions left out, every job asked for bursts in ARMED,
                    8 in each full-build job and 14 in each small-build job.
fill_decode_beyond  Queued jobs whose first timed step lies beyond the lines
                    of one ring, behind SELECT 0 words over 64, 70, 100, 150
                    or 300 lines (8, 9, 12, 19 or 38 in the small build,
                    ``top_small_fill_decode_beyond``), the first of them
                    ending exactly at the ring's end. The first step is a
                    CAPTURE, an IDLE, a POLL or a SHIFT with streamed stimulus
                    and expected data in bit mode, with or without a PATTERN
                    in front, and is followed by a long IDLE, 20 lines (6 in
                    the small build) of SELECT 0 words and a CAPTURE, or ends
                    a program of 130 lines (17). Reads are answered in 40
                    cycles or in 100 to 300, and the quiesce acknowledge comes
                    1 to 8 or 600 cycles after its request (24 jobs). The
                    small build answers the fast reads in 2 cycles, so that
                    its ring of eight lines can complete a first fill ahead of
                    the decode. Each job must end as the reference model
                    predicts, DONE with its verdict, signature and fail
                    records, begin its first step at START_STAMP + 4, and have
                    every burst it asked for before the dispatch back, last
                    beat included, before the dispatch cycle. A job still
                    running after a cycle limit fails and is aborted. On the
                    RTL whose first fill could complete before the decode had
                    queued the first step, 5 of the full-build jobs and 4 of
                    the small-build jobs stayed in PREP, and with small-build
                    reads of 3 or 4 cycles none did. On the RTL before that,
                    which asked for bursts after a complete first fill, the
                    assertion ``filled_no_request_a`` failed in both builds.
                    With assertions left out, 2 full-build jobs had a burst
                    still outstanding at the dispatch, and the small build
                    passed.
fill_decode_timed   The same jobs as timed jobs, with START_TIME and PREP_LEAD
                    a quarter above the longer of the quiesce acknowledge and
                    an estimate of the fill, four cycles a line or a ring per
                    read latency (``top_small_fill_decode_timed`` in the small
                    build). Each job must also dispatch with START_STAMP equal
                    to START_TIME. On the RTL whose first fill could complete
                    early, 9 of the full-build jobs and 4 of the small-build
                    jobs ended MISSED with START_MISSED. On the RTL before
                    that, with assertions left out, every job passed.
fill_random         Scan programs of the generator in every resolution,
                    longer than the ring. In front of the first generated
                    PATTERN each program has an IDLE and a run of one to
                    four PATTERNs that holds 384 to 768 SELECT, PORT and
                    DCMP words (160 to 320 in the small build) and no step,
                    and half of the generated patterns begin with an IDLE
                    and such words, MASKs among them, within START_LEVEL.
                    Each added word sets again what is already set, so the
                    generator's signatures hold. Three rounds of two to five
                    jobs (eight rounds of two in the small build) alternate
                    between a fast memory, with latencies of 2 to 60 cycles
                    (2 to 6 in the small build) that fill the ring while the
                    decode still runs through the untimed words, and a slow
                    one of 40 to 400 cycles, with ARREADY and R gaps drawn.
                    Queued jobs mostly get their quiesce acknowledge while
                    the decode runs, some after up to 1,500 cycles (300 in
                    the small build). Timed jobs, most of them in the fast
                    rounds, get a PREP_LEAD above the round's fill time and
                    wait in ARMED while the test reads their STATUS every 4
                    to 40 cycles. In half of the slow rounds the second job
                    runs the first job's image at its address. Every job
                    must end as the reference model predicts, a timed job
                    with START_STAMP equal to START_TIME, and the read check
                    of the environment must hold. Also run with seed 2 and
                    in the small build (``top_small_fill_random``). On the
                    RTL that still asked for bursts after a complete first
                    fill, built with SGI_NO_SVA, both seeds of both builds
                    failed on the read check alone, on four channels in each
                    full-build seed and on both channels in each small-build
                    seed.
dcmp_follow         Capture-follow over a WRCK CAPTURE, an LOC and an LOS
                    capture at D = 2 and D = 16: ``dcmp_o`` at LEVEL | FOLLOW
                    at each capture edge and OCC request, at the level at
                    each shift edge, and every cycle on the schedule.
dcmp_first_step     A DCMP ahead of the first step, with a CAPTURE and with
                    the WIR load as that step: zero up to START_STAMP + 3 and
                    the new value at START_STAMP + 4. A job without DCMP on the
                    same channel then keeps ``dcmp_o`` at zero.
dcmp_boundary       Captures followed by boundary waits on slow memory: the
                    follow bits fall in the first cycle of the wait and the
                    level holds through it.
dcmp_boundary_wait  A DCMP placed between a SHIFT (or a CAPTURE with
                    capture-follow) and a PATTERN whose step waits, at
                    divides 2 and 5: BWAIT_COUNT as the budget and a closed
                    form give, ``dcmp_o`` at the LEVEL of the step before
                    through the wait, and the new value from the first cycle
                    of the step behind the boundary.
dcmp_illegal        DCMPs with a reserved operand bit, ahead of every step,
                    in front of a capture and right behind one: ILLEGAL_INSTR
                    where the DCMP would have run, PC at the DCMP, and
                    ``dcmp_o`` zero from the next cycle.
dcmp_abort          ABORT written in the middle of a compressed load at
                    D = 2, 7 and 11: the abort cycle inside the load,
                    ``dcmp_o`` and WRSTN low from the next cycle, and WRSTN
                    within 64 cycles.
dcmp_isolation      The isolate and the quiesce acknowledge dropped during a
                    compressed load: ISOLATION_LOST and ``dcmp_o`` zero from
                    the cycle after the acknowledge falls.
comp_abort          ABORT written inside the loads of the compressed core's
                    program 0 on the good core, one job each early, in the
                    middle and late in the load shift of a drawn pattern and
                    in its masked shift. The abort cycle must show ShiftWR
                    and ENABLE, and ``dcmp_o`` must be zero and WRSTN low
                    from the next cycle. WRSTN must be low within 64 cycles
                    and the job must end ABORTED with HOST_ABORT. Program 0
                    then runs again on the same channel and wrapper and must
                    pass with kyupy's signature.
comp_isolation      The isolate acknowledge dropped in a load shift and in a
                    masked shift of program 0. The job must end ABORTED with
                    ISOLATION_LOST, with ``dcmp_o`` zero and WRSTN low from
                    the cycle after the acknowledge falls and every strobe
                    low while isolation is not acknowledged. A repeat of the
                    program must pass as in ``comp_abort``.
poll_serial_done    A serial POLL of 32 and of 3 cycles with mask 0xFFFFFFFB
                    on a status whose DONE bit 2 is set from the third
                    capture. The busy status differs from EXPECT in DONE
                    alone, the done status in every other bit, so the POLL
                    must match on attempt 3 exactly. Also run in the small
                    build.
poll_last_bit       N = 1, W = 32, D = 2 with I = 0 and I = 1, comparing lane
                    31 of the only shift cycle: one WRCK capture per attempt,
                    no WRCK edge in the gap of the matching attempt, and the
                    SHIFT behind it starting at POLL start + 2T + I.
poll_timeout        A POLL that never matches: abort cycle at dispatch + 4 +
                    LIMIT × T + (LIMIT − 1) × I, strobes and ``dcmp_o`` parked
                    in it, WRSTN low within 64 cycles, POLL_ATTEMPTS = LIMIT
                    and the cause POLL_TIMEOUT (bit 16).
poll_update         UPD = 1, matching on the first attempt and on the fourth.
poll_illegal        Reserved operand bits, N = 0, count bits 31:24, LIMIT = 0,
                    POLLs cut by PROG_LEN, and the order of these checks.
collect_bit_records A bit-mode SHIFT of 10 cycles on 16 lanes with EXP, RSP
                    and COLLECT whose failing cycles 3, 7 and 9 close DATA
                    records: every record logged, the fail record first.
                    Then two SHIFTs of 6 cycles on 24 lanes back to back,
                    whose failing last cycles each close two DATA records
                    behind their fail record.
collect_log_off     COLLECT with LOG_CTRL.EN clear, on 24 lanes (3 in the
                    small build) so that the last cycle of each SHIFT closes
                    two DATA records: OVERFLOW_COUNT equal to the DATA
                    records, TRUNCATED and LOG_TRUNCATED.
collect_cap         DATA records that reach LOG_CAP in the middle of a dump:
                    exactly LOG_CAP records logged, the rest counted.
collect_write_error A SLVERR on the first write burst of a dump: LOG_ERROR,
                    TRUNCATED and LOG_WPTR plus OVERFLOW_COUNT equal to the
                    DATA records.
collect_hold        32-lane collection at D = 2 against a stalled write
                    channel beside a scan job: the collect hold on the pins
                    equals HOLD_COUNT, no collected record is lost, and the
                    scan job never holds.
random_bist         Random programs with status POLLs, some left to time out,
                    and unloads that also collect, against a write channel
                    drawn from free to mostly stalled in each round. Also
                    run in the small build.
bist_model          The engine model alone against hand-worked cases: run
                    length, status one cycle before DONE and after it, the
                    repair fields of a row, column and unrepairable case, a
                    fault that MATS+ misses, the never-ending mode, captures
                    every few cycles that leave the run unchanged, and the
                    repair register's bit order on 24 lanes.
bist_pass           Fault-free engines on two channels at once, one polled
                    and judged on the serial port, one polled with N = 1 and
                    I = 0 on 32 lanes and collected on 24: DONE and PASS,
                    repair registers of zeros collected exactly.
bist_repair         Repairable memories on four channels, with March C-,
                    March Y, March X and MATS+, POLL with UPD = 1 and with
                    I = 1, and a judge in bit mode and by MISR and CHECK:
                    PASS under the repair acceptance, and the repair data
                    reassembled from the DATA records bit for bit. One
                    264-bit register on 24 lanes ends with a cycle that
                    closes two DATA records.
bist_unrepairable   An unrepairable memory judged in bit mode and by MISR
                    and CHECK: verdict FAIL, with the bit-mode fail records
                    before the DATA records in the log.
bist_timeout        Engines that never finish, on the serial and the 32-lane
                    status: ABORTED with POLL_TIMEOUT, POLL_ATTEMPTS equal
                    to LIMIT, the outputs parked in the abort cycle and
                    WRSTN low within 64 cycles of it.
bist_abort_poll     ABORT written in the capture, the shift, the decision
                    gap and the interval of a POLL's second attempt: ABORTED
                    with HOST_ABORT, WRSTN within 64 cycles, then the
                    program again on the same channel to a PASS with exact
                    repair data.
bist_collect_load   Four channels collect 4,096-bit repair registers at
                    W = 32 and D = 2 together, beside a failing bit-mode
                    scan, while the log's AW and W are ready in 15% and 20%
                    of the cycles: no DATA record lost, HOLD_COUNT non-zero
                    and equal to the held cycles on the pins, every repair
                    register exact.
bist_log_off        An MBIST job that collects with LOG_CTRL.EN clear:
                    nothing written, OVERFLOW_COUNT equal to its DATA
                    records, TRUNCATED and LOG_TRUNCATED, and the verdict of
                    its judge.
bist_beside_scan    An MBIST job judged by MISR and CHECK beside a core-mode
                    and a failing bit-mode scan job, each checked against
                    its own model.
bist_dump_after\_   One job runs 40 failing bit-mode patterns with the log's
drop                AW and W ready in 5% and 8% of the cycles, so that fail
                    records are dropped for want of staging, and then
                    collects a 4,096-bit repair register at 32 lanes: the
                    logged fail records an exact prefix, OVERFLOW_COUNT equal
                    to the fail records left out, and all 64 DATA records
                    logged and equal to the engine model's. On the release
                    1.2 RTL no DATA record was logged.
=================== ==========================================================

``top_periodic_abort`` also runs with seed 2 and on the small build
(``top_small_periodic_abort``).

Program CRC check
-----------------

The testbench has its own CRC-32, written bytewise from the IEEE 802.3
definition and checked against the known values of "123456789"
(0xCBF43926), a sentence and an empty string. The reference model runs a
job with CRC_EN through VERIFY: the pass, CRC_RESULT, the timed stay, each
exit with its outcome, and the run's check at END. For a job that ends in
VERIFY the environment checks that no PRM request was raised, WRSTN was
never released and no strobe moved. Every test below fails on the release
1.2 RTL, which has no VERIFY.

.. code-block:: console

   make test TESTS='crc'

=================== ==========================================================
Test                What it checks
=================== ==========================================================
crc_match           Jobs with CRC_EN whose programs match: a pass that reads
                    the whole program and holds no weight, then a run as in
                    release 1.2, with CRC_RESULT equal to the testbench's
                    CRC.
crc_flip            One flipped bit anywhere in a program, a partly used
                    first or last line among them: CRC_ERROR after the pass,
                    no PRM handshake, no strobe, and CRC_RESULT the computed
                    value.
crc_changed         A word changed in memory between the pass and the run,
                    chosen so that the run still decodes to END: CRC_ERROR at
                    END and no verdict (DR-21).
crc_end_early       END before the last word: LENGTH_ERROR. An empty program
                    gives the result 0 within 4 cycles of the entry.
crc_exits           An ABORT, a read error and START_MISSED in VERIFY, each
                    back to IDLE with its outcome and the reads discarded.
crc_same_cycle      ABORT or START_MISSED in the cycle of a CRC_ERROR posting
                    or of a match, with fixed read timing, and control cases
                    one cycle later.
crc_collision       Exits of VERIFY that meet the end of the pass.
crc_timed_entry     A timed and a queued entry: the first program read comes
                    as many cycles after the timed entry as after the queued
                    one.
crc_periodic        A periodic job verified at every occurrence, one of them
                    against a corrupted image (CRC_ERROR, START_TIME still
                    advances).
crc_entry_exit      Jobs that leave VERIFY in their first cycle: one CTRL
                    write of START with ABORT (HOST_ABORT, END_STAMP the
                    first VERIFY cycle), TIMED_EN written with PREP_LEAD and
                    VERIFY_LEAD zero when START_TIME is reached or 1 to 5
                    cycles away (START_MISSED in the cycle after the entry
                    rule held), and a periodic job re-armed behind its start
                    time. CRC_RESULT is kept, and a normal job follows each.
crc_random          Random programs with CRC_EN on a share of the jobs.
crc_pass_bound      Passes on several channels at once, each within the
                    specification's bound on the pass time, with the read
                    latency measured on the bus.
crc_budget          Budget 10, two periodic weight-8 jobs, one with a long
                    CRC program: both run at every START_TIME, and the pass
                    runs in VERIFY while the other job holds the budget
                    (DR-22).
crc_reserve         Twelve channels running above the bus rate beside a first
                    fill and a pass: the fill and the pass end within the
                    bound, and running channels never hold more than
                    NUM_SLOTS - FILL_SLOTS read IDs (DR-23).
crc_delivery        The eight delivering channels of ``top_delivery`` beside
                    four channels verifying long programs: 100% of the
                    programmed rate, no pause inside a pattern.
=================== ==========================================================

The unit tests ``crc_random`` (the CRC unit against the testbench's
bytewise CRC over every first and last word alignment), ``interp_crc_pass``
and ``interp_crc_run`` (the pass and the run's check in the interpreter),
``fetch_pass``, ``fetch_reserve`` and ``fetch_pass_bound`` (the pass
through the ring, the read-ID reserve and the bound) and ``sched_random``
(VERIFY in the scheduler) check the units alone. ``top_crc_match``,
``top_crc_flip``, ``top_crc_random``, ``top_crc_pass_bound`` and
``top_crc_same_cycle`` and ``top_crc_entry_exit`` also run on the small
build (``top_small_crc_``).

Ring ECC
--------

The testbench has its own SECDED model, which builds the H matrix from the
rule of the interface specification and not from the package's table, so a
wrong table is caught. The tests flip stored bits through the ring RAM
model, with ``flip_stored`` in the cycle after a line's write, and the
reference model predicts the job's pins, verdict, signature and records as
if no bit had flipped.

.. code-block:: console

   make test TESTS='ecc'

=================== ==========================================================
Test                What it checks
=================== ==========================================================
ecc_model           The testbench's column table against all 64 columns that
                    the specification prints, 26 ones per row, every
                    single-bit error corrected and every double-bit error
                    detected.
ecc_regs            Reset values of the four ECC registers, counters cleared
                    by a write, every refused ECC_INJECT write, ARMED held on
                    an idle channel and cancelled by a write of zero.
ecc_single          6 to 10 single-bit errors in data and check bits of both
                    halves, beyond the first ring turn too: pins, verdict,
                    signature and fail log as without errors, ECC_CORRECTED
                    posted with DONE, ECC_CORR_COUNT exact and ECC_EVENT
                    equal to the last event.
ecc_double          A double-bit error in a line read in RUN: ABORTED with
                    ECC_ERROR, no shift period of that line or a later one at
                    the pins, WRSTN low 4 cycles after the line's RAM read
                    (bound 7), every strobe and WRCK low from g + 7 and
                    ``dcmp_o`` zero from g + 4 up to the posting,
                    ECC_ERR_COUNT 1, and a clean job after it.
ecc_crc             A corrected line in a pass (the job passes with
                    ECC_CORRECTED) and an uncorrectable one (ECC_ERROR, never
                    CRC_ERROR, no PRM request and WRSTN never released).
ecc_banks           Every line of four channels flipped, up to two flipped
                    lines read in one cycle: the counts add up, and ECC_EVENT
                    read back to back matches the latest line taken. A second
                    pass mixes an uncorrectable line among corrected ones.
ecc_inject          ECC_INJECT with one position (corrected, counted, the job
                    passes, ARMED clears), with positions 5 and 36 of
                    codeword 1 and with a data and a check bit (ECC_ERROR,
                    DR-24), a cancelled injection, one for another channel,
                    and one that lands in a CRC pass.
ecc_dr20            PROG_BASE at 0x...0FF4, a one-line first burst at a 4 KB
                    split and a one-line last burst, after power-up from
                    random state and after a job that filled every ring row:
                    every read of a ring row two cycles or more after that
                    row's latest write in the job, no ECC event and both
                    counts zero (DR-20).
ecc_abort_meet      An ABORT write whose abort cycle is swept from g to
                    g + 6, where g is the RAM read of an uncorrectable line
                    in VERIFY. Up to g + 2 the line is dropped with the
                    exit (HOST_ABORT, ECC_ERR_COUNT and ECC_EVENT
                    unchanged). From g + 3 it is counted and ECC_EVENT
                    shows it, with HOST_ABORT in g + 3 and ECC_ERROR after
                    it. Of HOST_ABORT and ECC_ERROR, CAUSE holds the job's
                    cause only. Each run flips another pair of the line, so
                    that its ECC_EVENT differs from the run before.
ecc_positions       Every position of both halves through every bank: line
                    NUM_BANKS × i + b has position i of half 0 and position
                    (i + 36) mod 72 of half 1 flipped. The job's pins and
                    verdict are as without errors, ECC_CORR_COUNT equals the
                    number of lines, and ECC_EVENT, read back to back, always
                    shows the latest line with both syndromes.
ecc_run_meet        As ``ecc_abort_meet``, for a line read in RUN, after a
                    probe job that also takes a corrected line (CAUSE holds
                    ECC_ERROR and ECC_CORRECTED, both counts 1). The exit
                    of an abort in RUN is one cycle after its abort cycle,
                    so the line is dropped up to g + 1 and counted from
                    g + 2, with HOST_ABORT up to g + 3. The read cycle of
                    the line moves by a cycle or two between runs, so each
                    run aims with the one seen last, and further runs aim
                    at each abort cycle from g to g + 3 not yet reached
                    (at most 31 runs). Every run is parked from g + 7.
ecc_behind_end      A program eight lines longer than the ring, PROG_LEN
                    three lines past the line of END, and a double-bit
                    error in the first line behind it: the channel takes
                    the line while the job runs, so the job ends ABORTED
                    with ECC_ERROR and not DONE, parked from g + 7,
                    ECC_ERR_COUNT 1.
ecc_inject_rewrite  ECC_INJECT written again 1, 2 and 3 cycles after the
                    first beat of a pass, which takes the pending injection,
                    once with the next beats right behind and once with no
                    beat for 40 cycles. The new value must read back armed
                    in the gap and be taken by the first beat from the
                    write's cycle on: ECC_CORR_COUNT reads 2, ECC_EVENT
                    names that beat's line and ARMED reads zero at the end.
                    A probe pass gives the beat's cycle.
=================== ==========================================================

Each name above is run as ``top_ecc_<name>``. ``regs``, ``single``,
``double``, ``crc``, ``inject``, ``dr20``, ``positions``, ``run_meet``,
``behind_end`` and ``inject_rewrite`` also run on the small build
(``top_ecc_small_``), and ``single``, ``double``, ``banks``,
``abort_meet``, ``positions``, ``run_meet`` and ``behind_end`` with seed 2. The unit tests check the pieces alone:

* ``ecc_enc_dec`` (and ``_s2``, ``_long``) runs the encoder and decoder
  against the testbench's model: all 72 single-bit errors on 200 words
  (2,000 in ``_long``), all 2,556 double-bit errors on 3 words, 4,000
  random triple errors that must never decode clean, and every syndrome.
* The ``fetch_ecc_`` tests run the fetch path with an ECC scoreboard that
  watches both RAMs of every bank: the check bits of every write, the rule
  that a line is read only after its beat was written in the same job, the
  events and status pulses at their cycles, the stop after an
  uncorrectable line, and one touched write per injection. ``single``,
  ``banks``, ``double``, ``inject``, ``inject_rewrite``, ``inject_error``
  and ``commit`` (one-line bursts from random power-up state) run on both
  builds, and ``fetch_ecc_d_faults`` adds directed write faults and
  injection timing. ``inject_rewrite`` writes ECC_INJECT again 1, 2 or 3
  cycles after the beat that took the pending injection, with or without
  the channel's next beat in the cycle after it, and requires the new value
  to be taken by the first write of the channel from a beat on the bus in
  the write's cycle or later, and by no other. ``inject_error`` arms an injection ahead of a job whose every
  burst has an error response on its first beat, and requires it to stay
  armed until the first beat of the next job is written.
* ``regs_ecc``, ``iso_ecc`` and ``sched_ecc`` check the registers, the
  abort in PREP, ARMED and RUN, and the exit from VERIFY beside the other
  causes of one cycle. ``regs_ecc`` drives the applied pulse only after an
  armed cycle, and keeps a new arming through a pulse in the cycle after
  its write.

Compare self-test
-----------------

In a self-test job the reference model takes each response from the
stimulus of the same shift period: the WSI bit, or the W lanes of WPI, and
for a POLL its fill cut to min(N × W, 32) bits. It then predicts the
verdict, FAIL_COUNT, the signature and every fail and DATA record as for
any job. From START to the posting, the environment checks at the pins that
no PRM or OCC request is raised, WRSTN stays asserted and every strobe and
``dcmp_o`` stay low, and it compares WSI and WPI cycle by cycle with the
schedule from START_STAMP + 4. CAUSE must never hold CAPTURE_TIMEOUT,
QUIESCE_TIMEOUT, ISOLATE_TIMEOUT or ISOLATION_LOST. The PRM model can
toggle its acknowledges or hold them high on its own, as the PRM of a core
in mission mode may.

.. code-block:: console

   make test TESTS='selftest'

========================== ===================================================
Test                       What it checks
========================== ===================================================
selftest_known_answer      Twelve jobs, core, pattern and bit resolution on
                           serial and 1, 16 and 32 lanes (1, 2 and 4 in the
                           small build): mismatches in every lane in both
                           polarities, masked mismatches in every lane under
                           a static mask and its complement, a streamed mask
                           and mode 3, beside unmasked mismatches in the
                           same cycles, fully masked cycles, non-default
                           taps and seed with each tap bit set in one job
                           and clear in another, a matching and a wrong
                           CHECK, CAPTURE, UPDATE, LOC at the minimum window,
                           LOS, COLLECT and a POLL that matches on its fill;
                           a job whose POLL times out; and the specification's
                           worked example with its stated answer. Pairs of
                           jobs that differ only in the at-speed window
                           differ in length by exactly that difference. The
                           testbench works out the answer from the stimulus
                           alone, every BIT, PATTERN and DATA record
                           included, and checks it against the model, then
                           checks verdict, FAIL_COUNT, SIG, the POLL
                           registers, OVERFLOW_COUNT zero with TRUNCATED
                           clear, and every record in memory. The jobs run
                           three at a time with one bit-mode job in each
                           batch, because the fail records of several
                           bit-mode jobs at D = 2 can fill the staging, and
                           a dropped record would leave part of the answer
                           unchecked.
selftest_mission           Self-test jobs while the PRM model toggles its
                           acknowledges, then holds them high with
                           HS_TIMEOUT = 2: no request, no timeout.
selftest_mission_outputs   Known-answer jobs (serial, MAX_PORT_W − 1 and
                           MAX_PORT_W lanes) while ``wso_i`` and ``wpo_i``
                           take random values in every cycle and the PRM
                           acknowledges toggle. The answer must not change.
                           At MAX_PORT_W − 1 lanes a collected cycle is split
                           over two DATA records.
selftest_abort             Host aborts in PREP, ARMED and RUN.
selftest_beside_real       A self-test job beside three real jobs, whose
                           handshakes, pins and verdicts are as usual.
selftest_timed             A one-shot and two periodic occurrences, each
                           dispatched at its START_TIME.
selftest_crc               CRC_EN with a matching and a wrong PROG_CRC.
selftest_causes            Known-answer jobs ended by ILLEGAL_INSTR after the
                           last CHECK and by LENGTH_ERROR without END, each
                           with every record of the answer logged; a start
                           time already past (START_MISSED); a WEIGHT above
                           BUDGET (WEIGHT_ERROR); and LOG_CAP 3, which counts
                           every further record in OVERFLOW_COUNT and posts
                           LOG_TRUNCATED.
selftest_fault_causes      Known-answer jobs ended by a DECERR on the first
                           program line (BUS_ERROR in PREP, no dispatch), by
                           a SLVERR on the last quarter of a program four
                           rings long (BUS_ERROR in RUN, posted after the
                           error beat), by two flipped bits in a line read
                           in RUN (ECC_ERROR, ECC_ERR_COUNT 1) and by an
                           ECC_INJECT with two positions, taken by ring
                           line 0 at a fixed read latency (ECC_ERROR in
                           PREP, no dispatch). A job
                           with one injected position and a job with a
                           data bit and a check bit flipped in two lines
                           read in RUN post ECC_CORRECTED with their usual
                           verdict and the unchanged answer, with
                           ECC_CORR_COUNT and ECC_EVENT as the ECC tests
                           check them. A SLVERR on the first log burst of a
                           bit-mode job posts LOG_ERROR and LOG_TRUNCATED
                           with DONE and FAIL, sets LOG_STATUS.ERROR, and
                           the records logged and OVERFLOW_COUNT add up to
                           the answer's records. The pins of every job are
                           checked as for any self-test job.
selftest_random            Generated programs run by loopback.
selftest_underrun          UNDERRUN from decode and from memory. A bit-mode
                           program held whole in the ring has PORT
                           instructions between two SHIFTs of one pattern,
                           one more than the decode budget allows. It ends
                           with UNDERRUN in the cycle in which the second
                           SHIFT is due by the decode budget, with WSI or
                           WPI on the schedule up to that cycle and low
                           from 4 cycles after it. The same program with one
                           PORT fewer runs to END with the whole answer. A
                           program four rings long streams stimulus,
                           expected data and a mask of MAX_PORT_W lanes at
                           D = 2 at a read latency of 300 cycles, and ends
                           with UNDERRUN inside its SHIFT. Each UNDERRUN job
                           ends ABORTED with verdict NONE and CAUSE holding
                           UNDERRUN alone, and UNDERRUN_COUNT rises by one.
                           Its log is an exact prefix of the model's records
                           from the periods before the cut, with
                           OVERFLOW_COUNT zero and TRUNCATED clear.
selftest_release_timeout   Bit-mode jobs with HS_TIMEOUT = 300 whose fail
                           records are not acknowledged in time, first
                           because every B response comes 3000 cycles late,
                           then because AWREADY and WREADY stay low.
                           RELEASE_TIMEOUT is posted HS_TIMEOUT to
                           HS_TIMEOUT + 4 cycles after END. At that point
                           STATUS shows DRAIN without an outcome, ADMITTED
                           no longer holds the job's weight and LOG_WPTR has
                           not moved. Once cleared, it is not posted again
                           in two more timeouts. Each job then ends DONE with
                           the whole answer, posted after the B response of
                           its last record, and WSI and WPI stay low from 4
                           cycles after END.
selftest_start_missed      Timed jobs that are admitted into PREP but cannot
                           reach ARMED by START_TIME, while another
                           self-test job holds weight 7. A periodic job's
                           first fill waits for a read latency of 3000
                           cycles with PREP_LEAD 1000. A one-shot job has
                           PREP_LEAD 24 at a read latency of 100. Each ends
                           MISSED with START_MISSED, without dispatch or
                           log write, and with END_STAMP at least
                           START_TIME + 4, which takes DRAIN and RELEASE.
                           ADMITTED includes the job's weight in PREP and
                           returns to 7 after the miss. The periodic job
                           keeps TIMED_EN and PERIODIC, and START_TIME
                           advances by PERIOD with MISSED_COUNT still zero.
                           Its next occurrence dispatches at the new
                           START_TIME and ends DONE with the whole answer.
                           The one-shot job ends with TIMED_EN clear.
========================== ===================================================

Each name above is run as ``top_selftest_<name>``. ``known_answer`` and
``random`` and ``fault_causes`` also run with seed 2, and ``known_answer``,
``mission_outputs``, ``random`` and ``fault_causes`` on the small build
(``top_selftest_small_``). ``underrun`` also runs with seed 2, and
``underrun``, ``release_timeout`` and ``start_missed`` run on the small
build. The unit tests
``port_selftest_`` (serial shifts at every divide, parallel at 1, 16, 32
and every width, POLL, COLLECT, at-speed windows and random jobs, against a
port model that takes each response from the record or the POLL fill),
``chanpath_selftest``, ``iso_selftest`` (the lifecycle without handshakes,
aborts, acknowledges that toggle and are ignored, RELEASE of one cycle) and
``capseq_selftest`` (windows without a request) check the units alone.

The self-test must show a fault of the compare datapath, not only pass on
a good one. ``make selftest-faults`` applies each deliberate test bug of
``dv/mutants/selftest_faults.tsv`` to a copy of the design, never to the
product, and runs ``top_selftest_known_answer`` on it. Each must change
the known answer:

==== ================================== =====================================
Bug  Change in the copy                 How the known answer differs
==== ================================== =====================================
S1   lane 7 of the compare stuck at     bit records of the 16- and 32-lane
     match                              jobs miss lane 7 of their failing
                                        lanes
S2   mask bit 2 stuck at masked in the  signature and FAIL_COUNT of the
     MISR's data                        core-mode jobs
S3   MISR tap 1 stuck at 0              signature and FAIL_COUNT of the
                                        core-mode jobs
S4   the bit records of shift position  records missing from the log, and
     0 dropped                          the rest out of place
S5   mask bit 0 stuck at unmasked in    FAIL_COUNT and bit records of the
     the compare                        bit-mode jobs
S6   MISR tap 5 stuck at 1              signature and FAIL_COUNT
S7   the PATTERN records dropped        records missing from the log of the
                                        pattern-mode jobs
==== ================================== =====================================

All seven change the answer (``make selftest-faults``).

Logic BIST
----------

The reference model keeps the PRPG state and taps of the job. A PRPG
instruction leaves its taps and seed pending, and the first step with run
time behind it takes them in its first cycle, so two PRPGs with no step
between them leave the later one. For every period of a SHIFT from the PRPG
the model takes the stimulus from the phase shifter of the state before
the period's step, W lanes of it on WPI or lane 0 on WSI, and then steps
the state once. The phase shifter table is typed into
``dv/tb/sgi_tb_types.svh`` from the interface specification, and
``top_prpg_stimulus`` checks it at hand-worked states (state bit 0 drives
lane 16 alone, bit 63 drives lanes 9, 20 and 21) and checks the step
formula from state 1 with the recommended taps over 64 steps. The model
also decodes the logic BIST example of the interface and must find its
26,024 cycles and 12,012 PRPG steps.

An LBIST is expanded at decode into the steps it stands for: K times a
SHIFT of L cycles from the PRPG and its capture, then the unload. The first
SHIFT samples nothing, and each later one samples with RSP = 1, no expected
data, the block's MASK mode and, with COLLECT, packs DATA records. The
capture is a CAPTURE step, or an at-speed LOC step with the block's pulses,
spacing and window. Every step of a block carries the block's number and
place, so the replay, the decode budget and the cover points can find it,
and everything else (responses, MISR, fail and DATA records, the replay on
the pins, self-test loopback) treats these steps as any other. The model
refuses a block of more than 4,000,000 shift periods, which no test needs.

After each job that loads or steps the PRPG, the environment reads PRPG_LO
and then PRPG_HI and compares the pair with the state that the model leaves
after the steps that ran: after END, after an ILLEGAL_INSTR, LENGTH_ERROR
or CRC_ERROR at the abort point, and after a POLL_TIMEOUT. END and the
abort point of an ILLEGAL_INSTR or LENGTH_ERROR take a PRPG pending in
front of them, as the step behind it does. A PRPG pending at a CRC_ERROR
of END is not compared (see the known issues). After a CAPTURE_TIMEOUT the
state either before or after the first cycle of the next step is accepted,
because that cycle is the abort cycle.

The decode budget (``dv/tb/sgi_budget.svh``) takes a PRPG in two decode
cycles, held at decode while the register still waits for the step behind
an earlier PRPG, until the cycle after that step begins. An LBIST is decoded
in two cycles and then issues one entry a cycle: each SHIFT's step together
with its first record, its other records, then the capture's step. The
step and record queue rules apply to these entries as to any, and the
instruction behind the block is decoded in the cycle after the last record
of the unload.

.. code-block:: console

   make test TESTS='^top_(lbist|prpg)_'

========================== ===================================================
Test                       What it checks
========================== ===================================================
prpg_stimulus              SHIFTs from the PRPG at W = 1, 16 and 32 (1, 4 and
                           4 in the small build): a SHIFT before any PRPG
                           drives zeros, two PRPGs with no step between them
                           leave the second, a streamed SHIFT leaves the
                           PRPG alone and a PRPG between two SHIFTs reloads
                           it. The stimulus of every period on WSI or WPI is
                           compared with a PRPG stepped in the test, the
                           32-lane job runs in bit mode with streamed
                           expected data on a faulty core, and a job without
                           PRPG behind each finds the PRPG cleared.
prpg_torn_read             PRPG_LO and PRPG_HI read in pairs, some with a
                           wait between them and some with PRPG_HI read
                           twice, while a PRPG SHIFT steps every second
                           cycle: every pair is one state of the model's
                           sequence and the state of the first access cycle
                           of the PRPG_LO read (DR-27).
lbist_timing               Twelve blocks back to back at D = 2, 3, 4, 5, 7
                           and 16, with L = 1 at D = 2, a block of 300
                           patterns, MASK modes 0, 1 and 3, WRCK captures and
                           LOC captures of 1 to 4 pulses: each block takes
                           exactly (K + 1) × L × D + K × C cycles on the pins,
                           with no gap and no boundary wait, and every OCC
                           handshake closes.
lbist_diagnosis            A behavioral core in core mode (PASS, then FAIL
                           with faults), in pattern mode (PATTERN b, LBIST,
                           CHECK for four blocks, with one PATTERN record for
                           each failing block and each block starting from
                           the seed stepped b × (K + 1) × L times), then the
                           first failing block run again in bit mode from its
                           starting state as PRPG SHIFTs with streamed
                           expected data, and once more as an LBIST with
                           COLLECT. The re-run must repeat the block's
                           responses, and its BIT records must name the bits
                           in which the DATA records differ from the good
                           core.
lbist_collect_hold         A collecting block at W = 32 and D = 2 whose
                           write channel stops for 600 cycles: HOLD_COUNT
                           equals the held cycles on the pins, every DATA
                           record is logged, and the block takes its
                           sequence's cycles plus HOLD_COUNT (DR-28).
lbist_illegal              Every ILLEGAL_INSTR case of PRPG, LBIST and a
                           SHIFT from the PRPG (zero K and L, MASK mode 2, LOS
                           with and without AT, windows below 4, reserved
                           operand bits, count words with bits 31:24 set,
                           PRPG with STIM), the order of the checks at the
                           end of PROG_LEN, and truncated PRPG, LBIST and
                           PRPG SHIFT: the cause, PC at the instruction, the
                           steps before it in full and the outputs parked in
                           the cycle where it would have run. Three legal
                           controls (a window with bits 31:16 set, a window
                           below 4 without AT, and pulses and spacing without
                           AT) must end DONE.
lbist_abort                ABORT written inside blocks at D = 2, 7 and in an
                           LOC block at D = 3: WRSTN low within 64 cycles, the
                           strobes parked and ``dcmp_o`` zero from the next
                           cycle. An OCC that answers too late from the
                           first and from the third capture of an LOC block:
                           CAPTURE_TIMEOUT at that capture, with SIG,
                           FAIL_COUNT and the PRPG of the steps before it.
lbist_selftest             Self-test jobs: two blocks in pattern mode whose
                           signatures are worked out in the test from the
                           phase shifter's stimulus, one CHECK changed on
                           purpose, and a bit-mode PRPG SHIFT whose expected
                           data is the stimulus with chosen bits flipped,
                           followed by a collecting block.
lbist_delivery             The delivery set-up of ``top_delivery`` on seven
                           channels and a block of 170 patterns of 64 cycles
                           on 16 lanes at D = 2 on the eighth: the seven
                           deliver at least 95% of the programmed rate over
                           20,000 cycles with no pause inside a pattern, and
                           the block takes exactly its sequence's cycles.
lbist_budget               Programs on the edge of the decode budget, each
                           held whole in the ring: a PRPG held at decode
                           behind the step between it and an earlier PRPG, at
                           D = 2, 3, 7 and 8 and with and without a PATTERN,
                           and an LBIST decoded 19 to 12 cycles before the end
                           of a 24-cycle SHIFT in front of it, with and
                           without a PATTERN and behind short steps. The test
                           checks the budget against closed forms worked out
                           for these programs (UNDERRUN below D = 8, or below
                           D = 6 with the PATTERN late, and waits of 9 − D; an
                           LBIST's first record late from 14 padding words
                           on), and each job must end as the budget gives,
                           with its waits or its UNDERRUN.
lbist_window_sweep         Blocks of LOC captures in a 6-cycle window, with a
                           SHIFT of 30 periods at W = 13 (the widest port of
                           the small build there) behind them. The OCC's
                           acknowledge delays are planned from 1 to 6 cycles,
                           so the test knows which capture times out: every
                           such job ends CAPTURE_TIMEOUT at that capture and
                           the others DONE. In half of the jobs the SHIFT's
                           line is held back to a swept cycle around the late
                           window, behind a job whose SHIFT ran past PROG_LEN,
                           so that the flush of the timeout meets the SHIFT's
                           length check in each of its stages.
lbist_random               Generated programs in all three resolutions, some
                           on faulty cores, where half of the patterns are
                           LBIST blocks (random K, MASK mode, COLLECT and
                           capture kind), loads come from the PRPG and the
                           PRPG is reloaded between patterns. Every program
                           held whole in the ring must be within the decode
                           budget.
========================== ===================================================

Each name above is run as ``top_<name>``. ``lbist_diagnosis`` also runs
with seed 2 and ``lbist_random`` with seeds 2 and 3, and
``prpg_stimulus``, ``lbist_timing``, ``lbist_illegal``, ``lbist_selftest``
and ``lbist_random`` also run on the small build (``top_prpg_small_`` and
``top_lbist_small_``). ``lbist_window_sweep`` runs with seeds 1 to 3 and on
the small build with seeds 1 and 2.

Fetch path cases
----------------

The fetch path testbench (``dv/unit/fetch/``) runs the cases below besides
those of the fetch path document. Two of them reproduce counterexamples of
the read protocol models, named as in the read path protocol document. The
list runs ``list_overflow`` and ``grant_exit_edge`` on the full and the
small build, and ``worst_bank_run`` on the full build only, because the
small build has one bank.

.. code-block:: console

   make test TESTS='^fetch_(small_)?(worst_bank_run|list_overflow|grant_exit_edge)'

================= ============================================================
Test              What it checks
================= ============================================================
worst_bank_run    The worst run of the line buffer sizing. Channels in RUN
                  free the ring space of twelve bank-aligned full bursts,
                  first fills take the four reserved read IDs with four
                  more, and the memory holds those bursts until they take
                  every slot, then returns them in lockstep. Each round of
                  beats is then a run of sixteen writes to one bank. In every
                  run, channel 0 and the fifteen others take a line whose
                  refill read goes to that bank in the same cycle, and
                  channel 0 read each bank last before the wave, so the
                  bank's round robin serves it last. The release is swept
                  from 6 cycles before to 2 cycles after that take over
                  eight waves. The longest run must be exactly sixteen,
                  every wave must give sixteen runs of sixteen, and no
                  channel that takes a line every 16 cycles may wait.
list_overflow     Counterexample 1, in-order list overflow. Channels in RUN
                  hold all but three slots (two in the small build) with
                  held bursts. Channel 0 then fetches a full burst H up to
                  one line before a 4 KB boundary, a one-line burst A up to
                  it, full bursts and a last line. H returns all but its
                  RLAST, then A and B return, and each freed slot must be
                  granted again to the channel's next burst. The bursts
                  granted and not committed must reach five (three) and
                  never exceed LIST_DEPTH, nothing may commit before H's
                  RLAST, every line must then arrive once and in order, and
                  every slot must still be usable at once afterwards.
grant_exit_edge   Counterexample 3, a grant on the exit edge. The exit is
                  swept over every cycle of the first fill's grants and of
                  a refill grant in RUN, with the levels dropping in the
                  exit cycle or the next, and the next job starting with the
                  exit or later. The old bursts return only after the next
                  job has started. An AR of the old job is allowed only in
                  the cycle after its exit, which is a grant on the exit
                  edge, and every grant edge of the sweep must be met. The
                  first AR of a job must be on the bus 4 cycles after its
                  start, and the next job must fetch only once the old
                  bursts have returned and see only its own lines.
================= ============================================================

Read protocol models
--------------------

``make model`` checks the two Murphi models of the read path with Rumur,
outside CI. Besides the fetch protocol they hold the read-ID reserve, the
rule that a burst commits only after its last beat is in the ring RAM, and
the stop at an uncorrectable line. The read path protocol document
(``doc/read_protocol.rst``) gives their checks, sizes, state counts and
run times, the counterexamples they found, and the deliberate test bugs
that were applied to copies of them to show that each check can fail.

Channel path cases
------------------

The channel path testbench (``dv/unit/chan/tb_sgi_chanpath.sv``) runs the
cases below besides its ``widths``, ``errors``, ``folds`` and ``random``
sets. Each program is committed whole, so every start rule holds from the
first cycle, and the wrapper outputs are compared with the port engine's
cycle model in every cycle. Each program of the ``lone_`` sets is walked
through the decode budget model that both testbenches share
(``dv/tb/sgi_budget.svh``). Within the budget it must take no boundary wait,
and past it the port engine must wait or end in UNDERRUN exactly where the
budget says. A program whose waits depend on how far decode has gone at
dispatch is run twice, dispatched early and late, and checked against the
budget's latest and earliest start. The ``budget`` set checks the budget
itself.

.. code-block:: console

   make test TESTS='^chanpath_(lone_|long_|budget)'

================= ============================================================
Test              What it checks
================= ============================================================
lone_bounds       Runs of one and two PATTERNs that reach the port engine as
                  entries of their own. A SHIFT of 2 to 40 cycles at divide
                  2, or an IDLE 60, is followed by up to three one-cycle
                  steps and by four or eight runs, each followed by one to
                  three steps of IDLE 1, CAPTURE at divide 2 or a one-cycle
                  SHIFT. Eight runs of two right behind IDLE 1 follow a
                  SHIFT of 24 to 48 cycles, so that the step after the last
                  PATTERN is taken in the cycle it is queued. BWAIT_COUNT
                  must be 0 and the schedule must have no wait. The test
                  counts the boundary entries popped in the run, those
                  popped while the port engine held no step, and those
                  popped within four cycles of another, and fails if any of
                  these counts is too low.
lone_long         Runs of two to four PATTERNs, four to eight of them, behind
                  a SHIFT of 24 to 48 cycles at divide 2. Its programs are
                  past the decode budget: every job must end DONE with the
                  budget's waits, each at a boundary, and BWAIT_COUNT equal
                  to them. On the release 1.2 RTL 28 of its 180 programs
                  ended in UNDERRUN on a one-cycle SHIFT behind a run.
lone_commit       The last line of a program, which the last PATTERN needs,
                  is held back and committed in each cycle from 4 before to
                  30 after that PATTERN's decode, behind a SHIFT of 24 to 48
                  cycles or an IDLE 60 and up to 14 runs of two PATTERNs
                  behind one-cycle steps. The schedule is planned from the
                  release cycles of the boundary rule of the interface
                  document, computed from the committed count in every
                  cycle, not from the design's release pulses, and moved by
                  the holds that the decode budget walks from the lines as
                  they were handed over and refused at the interpreter's
                  ports. The test needs a commit that costs no cycle one
                  cycle or less after the decode, some that cost cycles,
                  and more than 20 sweeps whose first wait comes behind a
                  release held by a commit at the front and 20 behind one
                  held by a negative lead. The dispatch delay and the
                  operation queue are set, not drawn, so that the coverage
                  build reaches the same cases.
queue_bounds      IDLE 60, then runs of two PATTERNs each followed by IDLE 1,
                  CAPTURE, SHIFT 1 or a mix of them, committed whole: no wait
                  up to the budget's limit and the budget's waits past it.
                  On the interpreter of the first round of this release,
                  whose lone boundary entries took a place of the step
                  queue, programs inside the limit waited 1 to 4 cycles.
late_pattern      One PATTERN behind a SHIFT of 24 or 32 cycles at divides 2
                  and 3, pushed from six cycles before the step behind it is
                  due to one cycle after: a wait or no wait three or more
                  cycles ahead, UNDERRUN two or fewer.
long_runs         Runs of 256, 300, 511, 1,000 and 1,300 PATTERNs, and two
                  programs with several runs of up to 1,000, behind an IDLE
                  long enough to decode every run, with none, one or three
                  CAPTUREs in front of the run, so that the port engine
                  holds no step, one step, or one step with two more queued
                  while the run is decoded. Twelve CAPTUREs behind the run
                  fill the step queue, and SELECT words put the IDLE 1 or
                  SHIFT of two fill cycles behind them at the budget's limit
                  and one word past it. At the limit the schedule and
                  BWAIT_COUNT must show no wait, and past it the job must
                  underrun where the budget says. The test needs all 72
                  programs run and cycles with eight steps queued beside a
                  boundary entry. On the RTL that split a run into entries
                  of 255, up to five boundary entries were queued at once,
                  20 of the 36 programs at the limit waited 1 to 9 cycles,
                  and past the limit the port engine waited where the
                  budget gives an underrun.
lone_leading      Programs that open with 1,532, 1,533, 1,600 and 2,100
                  PATTERNs, committed whole and line by line. Each must end
                  with its schedule on the model's cycles, and with
                  BWAIT_COUNT 0 when committed whole. The test counts the
                  cycles in which the step queue holds eight entries before
                  the first timed step.
budget            Runs of untimed instructions (PATTERN, MASK, SELECT, DCMP,
                  or the four in turn) in front of an IDLE 1, a CAPTURE or
                  a SHIFT of two fill cycles. They follow a SHIFT of 12,
                  24 or 64 cycles at divide 2, 3 or 5, a SHIFT of 1, 3 or 6
                  cycles behind a SHIFT of 32 at divides 2 and 2, 2 and 4 or
                  4 and 2, or twelve CAPTUREs behind an IDLE 120, which fill
                  the step queue. The programs of ``lone_long`` follow. The
                  testbench walks each program through the decode budget of
                  the interface specification, which gives the cycle in
                  which every step, record and release reaches the port
                  engine. The cycle model plans its schedule from those
                  cycles. Each run is swept up to the longest one that the
                  budget allows and one past it. Within the budget the
                  schedule and BWAIT_COUNT must show no wait and no
                  underrun, and past it the wait cycles or the UNDERRUN
                  must come where the budget puts them. Behind one long
                  SHIFT the longest run must also match the closed form
                  that the specification gives. First the budget must give
                  the release and step cycles of the specification's
                  example of a release held by a commit at the front, and
                  no hold at the latest start with every line in hand.
================= ============================================================

Every program that these sets hold to the budget, committed whole, must
have a lead that ends no cycle after dispatch below zero at the latest
start, and a release that the lead holds must come no later than the
cycle after dispatch.

Every chanpath test also asserts that the step queue never holds eight
entries before the first timed step. ``lone_bounds``, ``lone_long``,
``lone_leading``, ``lone_commit``, ``queue_bounds``, ``late_pattern``,
``long_runs`` and ``budget`` run on the small build too (names ending in
``_small``).

Logic BIST pattern source cases
-------------------------------

The PRPG and its phase shifter have a testbench of their own
(``dv/unit/prpg/tb_sgi_prpg.sv``). Its model (``prpg_model.svh``) steps the
state by the rule of the interface specification and forms the lanes from
the phase shifter table typed from that specification, which
``python3 dv/scripts/gen_phase_table.py --format list`` also prints. The
port engine's cycle model and the stimulus order checker
(``dv/sva/sgi_order_check.sv``) use the same model, so every port engine,
channel path and top-level test checks the PRPG stimulus of each shift
period it runs against it, and the port engine testbench also checks
``prpg_state_o`` and ``prpg_taken_o`` in every cycle.

.. code-block:: console

   make test TESTS='^(prpg_|port_prpg_)'

=================== ==========================================================
Test                What it checks
=================== ==========================================================
prpg_directed       Zero after reset and while stepping from zero, seed 1 with
                    the recommended taps reaching bit 63 after 63 steps and
                    the taps after 64, a load with a step in the same cycle
                    (lanes of the seed, state of the seed stepped with the new
                    taps), the state held without a step, the later of two
                    loads, and the clear.
prpg_widths         200 periods each at W = 1 (serial, lane 0), 16 and 32,
                    with the lanes at or above W cleared as the port does.
prpg_random         Random clears, loads and steps in every cycle, with all
                    32 lanes and the state compared in each cycle (seeds 1
                    and 2).
port_prpg_shift     PRPG SHIFTs at W = 1 (serial), 16 and 32 and every divide
                    from 2 to 16, loaded by the first, continued across a
                    CAPTURE and around a SHIFT of streamed stimulus. The
                    wrapper model must take every PRPG value once and in
                    order. The records carry noise in their stimulus field.
port_prpg_load      The register taken in the first cycle of a loading CAPTURE,
                    IDLE 1, streamed SHIFT, at-speed capture, POLL, END and
                    ERROR step, behind a boundary wait, in two loads one shift
                    period apart, with a late first record (the seed loaded,
                    no step, UNDERRUN), an abort in each cycle of a PRPG
                    SHIFT, and a job without a load after a loaded one, whose
                    PRPG SHIFT then drives zeros.
port_prpg_selftest  Self-test jobs at W = 1, 16, 32 and every width of the
                    build, serial and parallel: each sampled PRPG period must
                    loop back its own lanes.
port_prpg_hold      Collecting PRPG SHIFTs held by a full response queue at
                    divides 2, 3 and 5: no step in a held cycle, the held
                    period's lanes kept, HOLD_COUNT as the model counts it.
port_prpg_random    The random jobs of ``poll_random`` with half the SHIFTs
                    from the PRPG and loads on some SHIFTs and CAPTUREs
                    (seeds 1 and 2, and on the small build).
=================== ==========================================================

``port_prpg_small`` runs ``port_prpg_shift`` on the small build, where
the widths are cut to its MAX_PORT_W of 4.

The register testbench (``regs_random``, ``regs_small`` and their second
seeds) reads PRPG_LO and PRPG_HI of every channel after reset, with the high
half latched only by the PRPG_LO read of its own channel. A torn-read case
steps the state in every cycle, also during the PRPG_LO transfer, and
requires PRPG_HI:PRPG_LO to equal the state of the PRPG_LO read's first
access cycle while the live high half has moved. The random traffic reads
PRPG_HI right behind PRPG_LO of the same page in about half the cases.
=======
Logic BIST blocks through the port engine
-----------------------------------------

The ``lbist`` set of the channel path testbench runs LBIST blocks through
the interpreter and the port engine together, with every line committed and
read at full rate. Each program loads the PRPG and the MISR, runs one block
between two UPDATEs and checks the signature. The cycle model plans the
block from its expansion with no wait, and the wrapper outputs must follow
it in every cycle, so the port engine never waits for a step or a record
inside the block. The test also measures each block at the pins, from the
UpdateWR pulses of the UPDATEs around it, and requires exactly
(K + 1) × L × D + K × C cycles, with C = D for a WRCK capture and the window
for an LOC capture. BWAIT_COUNT must stay 0.

.. code-block:: console

   make test TESTS='^chanpath_lbist'

================= ============================================================
Test              What it checks
================= ============================================================
lbist             K = 1, 3 and 8 with L = 1, 2 and 5 at divides 2, 3, 5 and
                  16, each with a WRCK capture and with an LOC capture of a
                  window from 4 to 16, a third of them right behind a
                  streamed SHIFT of 24 cycles; then 60 patterns of L = 1 at
                  divide 2 with each capture kind and 40 patterns of L = 2
                  with LOC captures of 6 cycles. The program's own
                  expansion gives every step, its PRPG flags and every
                  record, which the popped streams must match.
================= ============================================================

``lbist`` also runs on the small build (``chanpath_lbist_small``).

The ``check_flush`` set (``chanpath_check_flush`` and
``chanpath_check_flush_small``) runs LBIST blocks of K = 1 and 2 and
L = 1 and 4 with LOC captures in a 6-cycle window that the clock controller
answers 8 cycles late, so that the first capture times out. Behind each
block comes a SHIFT of 30 cycles at W = 13 (the widest port of the small
build) with one streamed field that the fast length check passes, and its
line is held back to a cycle swept from 10 to 89, so that the flush of the
timeout meets every stage of the SHIFT's length check. Each program follows one whose last exact check found a
misfit. The cycle model checks every timeout, and the run fails unless a
flush met the last stage of the check.

The unit tests of the expansion and the interpreter's decode are described in
the interpreter's document (``lbist_*``, ``interp_lbist_*`` and
``interp_prpg_*``).

Memory BIST engine model
========================

The engine model (``dv/tb/sgi_bist_model.svh``) is an independent
implementation of a core's memory BIST, written for the testbench. Its
memory instances share one March sequencer, which does one operation on
every instance in each cycle of the core's functional clock. The core's
clock control gives that clock while the WIR holds MBIST_CONTROL or
MBIST_STATUS. Stuck-at 0 and 1 cells and cells that cannot rise or fall are
injected per instance. After the March a redundancy analysis allocates the
spare rows and columns of each instance by an exhaustive search that tries
rows first. A never-ending mode keeps the sequencer looping, so DONE never
rises.

A run takes 4 + C × E + 8 functional clock cycles for C cells per instance
and E operations per cell (10 for March C-, 5 for MATS+, 6 for March X, 8
for March Y). The reference model must give its own copy of the wrapper the
cycles of its schedule through ``clock_cycles``, split at each WRCK edge.
The tests predict the POLL attempts from the same cycle count and compare
their prediction with the reference model's.

==== ============== ====================================================
WIR  Register       Access
==== ============== ====================================================
0x9  MBIST_CONTROL  8 bits, serial: [0] START, [2:1] algorithm (0 March
                    C-, 1 MATS+, 2 March X, 3 March Y)
0xA  MBIST_STATUS   32 bits, serial
0xB  MBIST_REPAIR   serial
0xC  MBIST_REPAIR   parallel, bit b in shift cycle b / W on lane b mod W
0xD  MBIST_STATUS   parallel, bit b on lane b
==== ============== ====================================================

An update of MBIST_CONTROL with START set restarts the engine. A capture of
MBIST_STATUS copies the status and leaves the run alone. MBIST_REPAIR is
loaded from the analysis as DONE rises and by every capture.

======= =========== =====================================================
Bits    Field       Value
======= =========== =====================================================
0       BUSY        the sequencer runs
1       FAIL        a read has failed since the start command
2       DONE        the run and the analysis are complete
3       REPAIRABLE  DONE, FAIL and every failing instance repaired
5:4     ALGORITHM   algorithm of the run
15:8    MEMORIES    instances with a failing cell, saturating
31:16   READS       failing reads, saturating
======= =========== =====================================================

The repair register holds one field per instance, instance 0 at bit 0.
A field starts with FAIL and UNREPAIRABLE bits of the instance, followed by
a used bit and the row address of each spare row, then a used bit and the
column address of each spare column, and is padded with zeros to its fixed
width. The tests use fields of 32, 40, 44 and 64 bits, for registers of
256, 480, 264 and 4,096 bits.

The MBIST programs of the tests start the engine, POLL the status with a
mask that compares DONE alone, judge BUSY, FAIL, DONE and REPAIRABLE
against an acceptance value, and collect the repair register. The clean
acceptance expects DONE alone and the repair acceptance expects FAIL, DONE
and REPAIRABLE, so an unrepairable memory gives verdict FAIL.

Gate-level scan cores
=====================

Four small scan cores in ``dv/cores`` are mapped by Yosys to two-input
gates, multiplexers and D flip-flops (``dv/cores/map.ys``). kyupy simulates
each netlist for the core's loaded patterns, fault-free and with every
single stuck-at fault, and ``dv/scripts/gen_core_cases.py`` turns the
captures into the case files of ``dv/tests/cases``. You regenerate them with
``make cores`` after a change of a core or of the generator, and never edit
them by hand.

A case file holds the core's WIR opcodes, its chain lengths, every loaded
pattern with its fault-free capture, and for each listed fault the captures
that it changes. It also holds the program of each resolution and, for the
good core and each fault, the VERDICT, FAIL_COUNT, SIG and fail records. The
generator predicts these from kyupy's captures with its own model of the
MISR and the compare, written from the interface specification. In the
testbench the core behind the wrapper model is the table of these captures,
and a capture of a state that kyupy did not simulate is an error.

============== ============== ======== ================= ======== ==========
Core           Chains         Patterns Stuck-at faults   Detected Undetected
============== ============== ======== ================= ======== ==========
sgi_core_alu   12, 10, 9      12       1244              974      270
sgi_core_crc   19, 15         10       690               508      182
sgi_core_mac   8, 6, 5, 4     12       1120              900      220
sgi_core_comp  18, 18, 18, 18 12       2210              1858     352
============== ============== ======== ================= ======== ==========

Fault sample
------------

The generator keeps a few faults of each core for every resolution and
draws a larger sample for bit mode. Both draws use the generator's fixed
seed (``--seed``, 1 by default), each from a random stream of its own, so
that changing one leaves the other as it was.

================= ================================================ ============
Run               Faults of each core                              Resolutions
================= ================================================ ============
cores_pass        none, the good core                              all three
cores_faulty      5 detected (the fewest and the most failing      all three
                  patterns and 3 drawn) and 2 undetected
cores_bit_faults  25 more detected faults, drawn                   bit
``make faults``   every detected fault                             bit
================= ================================================ ============

CI (``make test``) therefore runs 30 detected faults of each core in bit
mode, and 5 of them also in core and pattern mode.

A faulty job matches kyupy when it ends DONE with VERDICT FAIL, SIG and
FAIL_COUNT as predicted, and the log holds the predicted fail records in
order: pattern index, shift position, failing lanes and the response lanes
below the port width. The patterns that the records name must be exactly
the patterns whose capture the fault changes.

The fail log may drop a channel's record while its staging register is
still full, which happens when many channels fail in the same cycles. In
that case ``cores_bit_faults`` checks the logged records as a prefix and
OVERFLOW_COUNT as the rest, then runs the job again, four channels and then
one channel at a time. A fault counts as matched only from a run whose log
held every record. The tests ``cores_pass`` and ``cores_faulty`` require
OVERFLOW_COUNT to be zero.

Every detected fault
--------------------

``make faults`` runs outside CI. It writes a case file of every detected
fault to ``build/faults/cases`` (``gen_core_cases.py --all-faults``, not
committed) and runs ``cores_bit_faults`` on it in FAULT_SLICES simulations
(16 by default), JOBS at a time. Each simulation takes the good cores and
every FAULT_SLICES-th fault, sixteen channels a round. The target prints
how many faults matched per core and in all, and fails if one did not match
or a simulation failed.

.. code-block:: console

   make faults JOBS=6

============== ======== ========
Core           Detected Matched
============== ======== ========
sgi_core_alu   974      974
sgi_core_crc   508      508
sgi_core_mac   900      900
sgi_core_comp  1858     1858
All            4240     4240
============== ======== ========

The run on the RTL of release 1.5 compared every one of the 27,402 fail
records that kyupy's captures give, and no job's log dropped records. Its
16 simulations took 125 s, six at a time, on the 8-core CI machine with
nothing else running, and the whole target, with the mapping and the case
files, took 2 min 50 s.

Compressed core
---------------

``sgi_core_comp`` is a scan core behind a linear decompressor and an XOR
space compactor, all inside its wrapper. Its functional logic is an 8-bit
accumulator with an adder, a rotator and a signature register, beside a
5-bit counter that is compared with a limit. It is mapped and
fault-simulated like the other cores, and its four internal chains are the
chains of its case file. The decompressor and the compactor are a second
module, ``sgi_core_comp_codec``, mapped the same way. The testbench's wrapper
model and the generator each implement the equations below on their own,
and the generator checks them against the mapped codec before it writes a
case file.

The WIR selects one of five registers. BYPASS (opcode 0) selects WBY, and
EXTEST and serial INTEST are as for the other cores. Parallel INTEST is the
decompressor bypass: lane i of WPI feeds chain i and chain i drives lane i of
WPO, four lanes. Compressed INTEST puts the codec between three WPI lanes
(the channels x0 to x2) and the four chains, and between the chains and
three WPO lanes (the outputs o0 to o2). Its opcode is given on the case
file's ``compress`` line.

The decompressor is a 12-bit register s[11:0] with three injectors. On a
rising WRCK edge with ShiftWR high in compressed INTEST, chain i takes the
phase shifter output p_i, computed from s before the edge, and s then takes
the next state below if ``dcmp_o[1]`` (ENABLE) is high, or keeps its value
if it is low. All XORs are over GF(2).

=========== ===================================== ==================================
Bit         Next state                            Phase shifter output
=========== ===================================== ==================================
s'[0]       s[11] ⊕ x0                            p0 = s[0] ⊕ s[5] ⊕ s[9]
s'[1]       s[0]                                  p1 = s[1] ⊕ s[6] ⊕ s[11]
s'[2]       s[1]                                  p2 = s[2] ⊕ s[7] ⊕ s[10]
s'[3]       s[2]                                  p3 = s[3] ⊕ s[4] ⊕ s[8]
s'[4]       s[3] ⊕ s[11] ⊕ x1
s'[5]       s[4]
s'[6]       s[5] ⊕ s[11]
s'[7]       s[6]
s'[8]       s[7] ⊕ x2
s'[9]       s[8]
s'[10]      s[9]
s'[11]      s[10] ⊕ s[11]
=========== ===================================== ==================================

``dcmp_o[0]`` (UPDATE) clears s to zero on every capture clock while it is
high, in every WIR mode: a rising WRCK edge with CaptureWR high, or a pulse
of the OCC. On a launch pulse of an LOS capture the chains first take p_i
as on a shift. ``dcmp_o[2]`` and ``dcmp_o[3]`` are not used by this core.
WRSTN low clears s together with the WIR.

The compactor drives o0 = c0 ⊕ c3, o1 = c1 ⊕ c3 and o2 = c2 ⊕ c3, where
c_i is the scan output (bit 0) of chain i. In compressed INTEST these are
WPO lanes 0 to 2, and WPO lanes 3 and up are zero.

A compressed program sets ``DCMP`` with LEVEL = 2 (ENABLE) and FOLLOW = 1
(UPDATE at each capture) before its first load, so every load starts from
s = 0. A load of chains of length L is L + I shift cycles, I being the
initialization cycles of the case file's ``compress`` line. The bits shifted
in during the first I cycles leave the chains again in the last I cycles, so
the responses of those cycles are masked, and the first L responses unload
the previous capture.

The generator draws the channel data of every pattern, L + I cycles of three
bits, and expands it with its own model of these equations into the chain
state that the pattern loads. It then shifts the same data through its model
of the wrapper chains, as a program run does, and stops if the two states
differ. Before that it simulates the mapped codec
(``build/cores/sgi_core_comp_codec.v``) in kyupy, with the flops of
``state_q`` as pseudo inputs and outputs, for 4096 random draws of the state
and the inputs, and compares the next state, ``phase_o`` and ``compact_o``
with the model. No draw has ``shift_i`` and ``capture_i`` high together,
because the equations do not give that case. A mismatch stops generation
with the signal, the draw, and the model's and the netlist's values.

A compressed core's case file holds five programs. Its faults run with
programs 0 to 2 exactly as for the other cores.

======= ========== ============================================================
Program Resolution Steps
======= ========== ============================================================
0, 1, 2 core,      WIR load of the compressed opcode, PORT W = 3 at the core's
        pattern,   divide, MISR, and DCMP with LEVEL = 2 and FOLLOW = 1. Pattern
        bit        p is PATTERN p, a SHIFT of L cycles that unloads capture
                   p − 1 (without RSP for p = 0), a SHIFT of I cycles with RSP
                   and MASK mode 3, and a CAPTURE. A last PATTERN unloads the
                   last capture with L cycles of a fill value. Pattern mode
                   checks after every unload, core and bit mode once at the end.
3       core       The decompressor bypass: the parallel INTEST opcode and four
                   lanes, laid out as the core-mode program of the other cores
                   and loading the same chain states.
4       core       Program 0 without its DCMP, so ENABLE and UPDATE stay low. s
                   keeps its reset value of zero and every load is all zeros,
                   while the CHECK still holds program 0's signature. The
                   fault-free core must end with VERDICT FAIL.
======= ========== ============================================================

Capture p is unloaded under the PATTERN that carries p + 1, so its fail
records name the index of its ``pattern`` line, as for the other cores. The
generator predicts the loads of program 4 with its model and captures them
in kyupy.

The case file of a compressed core has these lines beside those of the other
cores, whose lines are unchanged.

================================================ ==================================
Line                                             Content
================================================ ==================================
``compress OPCODE INIT``                         the compressed INTEST opcode in
                                                 hex, as on the ``wir`` line, and I
                                                 in decimal, after the ``wir`` line
``extra LOAD GOOD``                              the fault-free capture of a state
                                                 that only program 4 loads, both
                                                 flat states in hex as on a
                                                 ``pattern`` line, after the
                                                 ``pattern`` lines
``program P BASE NWORDS``                        P from 0 to 4, where the other
                                                 cores have 0 to 2
``expect P FAULT VERDICT FAILCOUNT SIG NREC``    fault 0 only for programs 3 and 4
================================================ ==================================

Logic BIST of the cores
-----------------------

``dv/scripts/gen_lbist_cases.py`` writes a logic BIST case file for every
core (``dv/tests/cases/<core>_lbist.case``, listed in ``lbist.txt``). ``make
cores`` runs it after the stored-pattern generator, on the same mapped
netlists and fault lists. It models the stimulus from the interface
specification alone and never from the RTL or the testbench's reference
model:

* the PRPG step rule, with the recommended taps 0x1B and a drawn seed;
* the phase shifter lanes, read from ``gen_phase_table.py --format list``.
  The generator stops if they differ from the table of the interface
  specification;
* the wrapper chains as the stored-pattern programs shift them. Lane l
  feeds chain l, so after L shift cycles bit i of a chain of n cells holds
  the stimulus of shift cycle L − n + i;
* the capture of the loaded state through the netlist in kyupy;
* the unload into the MISR with the block's mask, the first SHIFT of every
  block unsampled.

The blocks use the port of the stored-pattern programs, the parallel INTEST
opcode with one lane per chain at the core's divide, and L is the longest
chain. The compressed core runs in compressed INTEST on three lanes, with
DCMP LEVEL = 2 and FOLLOW = 1, and L is its chain length plus its four
initialization cycles, 22. Its responses in all 22 cycles enter the MISR.
The last four hold bits of the same load, which are equal for the good and
the faulty core.

======= ========== ============================================================
Program Resolution Steps
======= ========== ============================================================
0       core       WIR load, PORT, MISR, PRPG, one LBIST of K = 256 with a
                   WRCK capture and MASK mode 0, and CHECK
1       core       as program 0 with a static MASK of the top lane, MASK mode
                   1, and an at-speed LOC capture of two pulses (spacing 3,
                   window 24), K = 48
2       pattern    PRPG, then eight blocks, each PATTERN b (b from 1 to 8), an
                   LBIST of K = 32 and CHECK
3       bit        PATTERN b, PRPG with the starting state of a failing block
                   b of program 2, then the block as 32 pairs of a SHIFT with
                   the PRPG source and a CAPTURE, and the unload SHIFT. Every
                   SHIFT but the first has RSP and EXP with the good core's
                   responses. MISR and CHECK as in program 2
4       bit        program 3 with a PATTERN b in front of every pattern, so
                   that the block can wait at a boundary while its data is
                   read
======= ========== ============================================================

The testbench's core model looks up every capture in a table, so the
generator runs each program against its own chain model, captures every
state that the run meets in kyupy, and runs it again until it meets no new
state. The case file holds the good capture of each such state, and for
each kept fault every capture that differs, including the states that only
the faulty core reaches between two pulses.

Each fault's results come from the loads of programs 0 and 2. The chains,
the decompressor, the compactor and the MISR are linear, and the stimulus
does not depend on the core, so a faulty core's signature is the good
signature XOR the MISR image of the response bits that its changed
captures flip. The generator computes the core-mode signature and the
failing pattern-mode blocks of every fault in this way, and compares them
with a full program run of every kept fault. It keeps the fault with the
fewest failing blocks, the one with the most, two drawn from the rest (all
four change the core-mode signature) and one fault that changes no capture.
``sgi_core_mac`` has no such fault, because its block detects every fault.
Each kept fault runs in all four programs.

Block b of program 2 starts from the seed stepped (b − 1) × (K + 1) × L
times. The generator checks this against the state that its run of program
2 reaches in front of the block, and checks that the re-run of every kept
fault ends with the signature of the block's PATTERN record and has BIT
records exactly when the block fails. Programs 3 and 4 re-run the first
failing block of the kept fault with the fewest failing blocks, and must
give the same results. A decompressor keeps
its state across the unload of the block before, so the compressed core's
re-run starts L steps earlier and repeats that unload, unsampled, from the
decompressor's reset state of the job.

A logic BIST case file has these lines, each in hex where it holds a state,
a signature or a record.

============================================== ==================================
Line                                           Content
============================================== ==================================
``core``, ``wir``, ``compress``, ``chains``    as in the stored-pattern case file
``port W D``                                   the blocks' port width and divide
``coverage K L FAULTS SIG STORED BOTH ALIAS``  program 0's coverage, see below
``state LOAD GOOD``                            the good capture of a state
``fault N SITE``                               a kept fault
``capture N STATE VALUE``                      fault N's capture of a state
``program P MODE BASE NWORDS``                 program P, its resolution and
                                               base offset, then ``words``
``lbist P K L BLOCKS MASK PULSES STATE``       the blocks of program P and the
                                               PRPG state that it loads
``rerun P 2 BLOCK LEAD``                       the block that program P re-runs,
                                               and the unsampled shift cycles in
                                               front of it
``expect P N VERDICT FAILCOUNT SIG PRPG NREC`` results of fault N (0 for the
                                               good core), the PRPG state after
                                               the job, then NREC ``record``
``blocks P N INDEX...``                        PATTERN indices of the failing
                                               blocks, pattern mode only
============================================== ==================================

The tests run these programs at the top level, sixteen channels at once,
on the full and the small build. Each job is checked for OUTCOME DONE,
VERDICT, SIG, FAIL_COUNT, OVERFLOW_COUNT zero, every fail record in order,
the PATTERN indices in the log against the failing blocks, the PRPG state
read through PRPG_LO and PRPG_HI after the job, and the reference model's
signature and records against the generator's.

======================= =========================================================
Test                    What it checks
======================= =========================================================
``cores_lbist_core``    Programs 0 and 1 of every good core: PASS with the
                        generator's signature.
``cores_lbist_pattern`` Program 2 of every good core: PASS, no record, the PRPG
                        state after eight blocks.
``cores_lbist_bit``     Programs 3 and 4 of the good core and every kept fault,
                        on the small build with a read latency of 10 to 30
                        cycles (see Known issues). The test steps the
                        PRPG from program 2's seed to the block and compares the
                        state with the case file's. A fault that fails the
                        block in pattern mode gives the predicted BIT records
                        and ends with the SIG of the block's PATTERN record,
                        and any other fault passes.
``cores_lbist_faulty``  Programs 0 to 2 of every kept fault. A detected fault
                        changes the signature and logs exactly its failing
                        blocks as PATTERN records, and the fault that changes
                        no capture passes with the good signature.
======================= =========================================================

Fault coverage
~~~~~~~~~~~~~~

The logic BIST fault coverage of a core is the share of its stuck-at
faults whose program 0 signature differs from the good one, at K = 256 and
the L of the core. The fault list is not collapsed. The table gives it over
every fault and over the faults that the core's stored patterns detect
(the Detected column of the table above). No fault's changes cancel in the
MISR.

============== == ======================= =========================== ===========
Core           L  Every fault             Detected by stored patterns Matched
============== == ======================= =========================== ===========
sgi_core_alu   12 1239 of 1244 (99.6%)    973 of 974                  1239
sgi_core_crc   19 610 of 690 (88.4%)      508 of 508                  610
sgi_core_mac   8  1120 of 1120 (100.0%)   900 of 900                  1120
sgi_core_comp  22 2180 of 2210 (98.6%)    1857 of 1858                2180
============== == ======================= =========================== ===========

``make lbist-faults`` runs outside CI and gives these figures. It writes a
case file of program 0 with every fault that changes one of its captures to
``build/lbist_faults/cases`` (``gen_lbist_cases.py --all-faults``, not
committed), and runs ``cores_lbist_faults`` on it in FAULT_SLICES
simulations. Each simulation takes the good cores and every FAULT_SLICES-th
fault, sixteen channels a round, and checks each job as above. The target
prints one line per core with the generator's coverage and the faults whose
top-level signature matched the generator, and fails if one did not match
or a simulation failed. LBIST_PATTERNS sets K (256 by default). The
Matched column counts the faults whose signature at the top level was the
generator's, on the RTL of release 1.6. Every fault that changes a capture
of program 0 matched.

.. code-block:: console

   make lbist-faults JOBS=3

In two runs on the 8-core machine, shared with other runs, its 16
simulations took 540 s and 793 s, three at a time, and the whole target
10 min 40 s and 14 min 32 s.

Sites that are not modelled
---------------------------

The fault list of a core is every line of its mapped netlist except the
clock, each stuck at 0 and at 1. It includes gate outputs, fan-out
branches, the core's ports and the D and Q lines of every flop. The
following are not modelled:

* The scan path. The netlists hold no scan multiplexer, scan enable or
  chain wiring, because the wrapper model shifts the chains. In silicon a
  stuck-at fault there corrupts every bit shifted through it.
* The shift side of a flop fault. A stuck Q line is simulated in the
  capture only. In silicon it would also force every bit shifted out of
  that cell, including the bits of the cells behind it in the chain.
* The clock. ``clk_i`` has no fault site, because the capture is one ideal
  clock edge.
* The wrapper. WIR, WBY, the WBR and the wrapper cells that hold the core's
  ports belong to the wrapper model and carry no fault.
* Other fault models. Only single stuck-at faults are simulated, and every
  capture, each pulse of an at-speed capture included, is one ideal clock
  of the same logic, so there is no transition, bridging or multiple
  fault.

An undetected fault leaves kyupy's capture table equal to the good one, so
its run at the top level is the run of the good core. ``cores_faulty``
keeps two per core for that check, and ``make faults`` runs none.

Cover points
============

The class ``sgi_coverage`` samples every checked job:

* the kind of every step (each instruction, the pattern boundary, END and
  the abort point of an illegal or truncated program);
* for every SHIFT, the divide (2 to 16), the width (1, 2 to 8, 9 to 16, 17
  to 32 lanes), the mask mode crossed with fill or streamed stimulus, RSP and
  the serial or parallel port;
* the resolution, the outcome and the cause of every job;
* capture-follow on the pins through a whole CAPTURE, LOC and LOS step,
  from jobs whose pins matched the schedule in that step;
* each ``dcmp_o`` bit low and high on the pins in RUN, in cycles that
  matched the schedule;
* the PATTERN runs of every job that ended DONE with its pins on the
  schedule, by length (2, 3 to 7, 8 or more), where the step before the run
  took at most two cycles;
* the corner cases of the requirements, each from a job as it ran and the
  bus as the memory model saw it:

  ========================= ===================================================
  Bin                       Hit by a job that
  ========================= ===================================================
  unaligned_mid_burst       ended DONE from a PROG_BASE inside a line, and whose
                            last line came in a read burst of fewer than 16
                            beats that does not end at a 4 KB boundary
  ragged_chain              ended DONE and shifted at least the longest chain
                            through W ≥ 2 parallel lanes into a core whose
                            chain bits are not a multiple of W
  masked_cycle              ended DONE and sampled a response cycle with every
                            lane masked (static, streamed or MASK mode 3)
  abort_reads_returning     was aborted while a read burst that it issued had
                            not returned every beat
  overflow_backpressure     dropped records below LOG_CAP without a write error,
                            while AW or W was valid and not ready during its
                            RUN
  ========================= ===================================================

* how each POLL ended (a match on the first attempt, on a later attempt, or
  a timeout), from jobs whose pins matched the schedule;
* a collect hold on the pins, and a cycle that gave two records or more
  (a fail record and a DATA record, or two DATA records), all logged as the
  model predicted;
* the entries, exits and same-cycle pairs of VERIFY (``cg_crc`` and
  ``cg_crc_pair``);
* the ring ECC events: a corrected data bit and check bit, an
  uncorrectable line in VERIFY and in RUN, several lines in one cycle, one
  and two injected positions, and an uncorrectable line meeting an abort
  (``cg_ecc``);
* the self-test jobs: each resolution, serial and parallel ports and the
  widest port, a POLL that matches and one that times out, COLLECT, LOC,
  LOS, an abort in PREP, ARMED and RUN, CRC_EN, a timed job and a FAIL
  verdict;
* the logic BIST (``cg_lbist``), from jobs whose outcome agreed with the
  model and steps that matched on the pins: WRCK and LOC captures of a
  block, MASK modes 0, 1 and 3 and COLLECT of a whole block, K = 1, K > 1
  and L = 1, SHIFTs from the PRPG at W = 1, 16 and 32 and with expected
  data, a block in a self-test job and in pattern mode, and a bit-mode
  re-run from the PRPG;
* the ILLEGAL_INSTR causes of the logic BIST (``cg_lbist_illegal``): zero K,
  zero L, MASK mode 2, LOS, a window below 4, a reserved operand bit, a
  count word with bits 31:24 set and a SHIFT with both PRPG and STIM.

The simulator prints the coverage of each group at the end of a test.
Verilator collects the same points with ``--coverage-user`` for the
coverage target. Abort states and abort latency are reported as ``RESULT``
lines, not as cover points.

What is not covered yet
=======================

* SIG and FAIL_COUNT of a job aborted by a write in the middle of a shift,
  which the interface leaves open.
* Fail records of a burst that got a write error: the tests check
  LOG_STATUS, LOG_ERROR and the restart, not the records of that burst.
* WPI lanes at or above W during a parallel step, WSI during a parallel
  step, and the response lanes at or above W in a BIT record are not
  compared.
* PC is checked for its reset value and after an illegal DCMP only.
* Where a collect hold happens, and how long, depends on the write channel,
  so the replay accepts any hold at k = 0 of a sampled period of a job that
  has collected. A hold in a later cycle of a period with WRCK still low
  looks the same on the pins and is accepted too.
* Records of a burst that got a write error during a dump are not compared.
* Faults on the scan path of the gate-level cores and the other fault
  sites of `Sites that are not modelled`_.

No top-level test can move a staged fail-log record into the record queue
in the cycle in which LOG_CTRL.EN rises, because LOG_CTRL is written only
while every channel is IDLE. ``faillog_enable_move`` reaches that cycle in
the unit testbench, and a deliberate test bug, applied to a copy of
``rtl/sgi_faillog.sv`` and never to the product, shows that it is checked:
the reserved count ignores the record that moves (old text
``reserved_d = SEQ_W'(move_any);``, new text ``reserved_d = '0;``). On that
copy the record is never written, its channel ends with one record neither
logged nor counted, and ``enable_move_a`` and ``ring_used_form_a`` fail. If
the ring count alone ignores the record (``ring_used_d = move_any ?
used_enable_moved : used_enable;`` made ``ring_used_d = used_enable;``),
only ``ring_used_form_a`` fails, because the ring count is taken from the
reserved count again one cycle later and the one place it misses cannot
fill a ring of 16 or more.

Status
======

Every top-level test passes (``make test TESTS='^top_'``). The logic BIST tests measured the figures below
(``make test TESTS='^top_(lbist|prpg)_'``):

=========================== =================================================
Figure                      Measured
=========================== =================================================
Delivery beside LBIST       100% of the programmed shift cycles over 20,000
                            cycles on each of seven channels, and every shift
                            cycle of the block on the eighth
                            (``top_lbist_delivery``)
Block length                (K + 1) × L × D + K × C exactly for all twelve
                            blocks of ``top_lbist_timing``, 6 cycles for the
                            shortest (K = 1, L = 1, D = 2)
Collecting block under a    572 cycles of sequence plus 451 held cycles,
600-cycle WREADY stall      HOLD_COUNT 451, all 120 DATA records logged
                            (``top_lbist_collect_hold``)
PRPG_LO and PRPG_HI pairs   333 pairs, 323 of them across a step of the high
                            half, each one state of the sequence
                            (``top_prpg_torn_read``)
Abort inside a block        WRSTN low 1 cycle after the ABORT write
                            (``top_lbist_abort``)
=========================== =================================================

==================== =========================================== ============
Figure               Measured (``make test TESTS='^top_'``)      Target
==================== =========================================== ============
Sustained delivery   100% of the programmed shift cycles over    95%
                     20,000 cycles, no boundary wait
                     (``top_delivery``)
Start timing         first strobe at START_STAMP + 4 in all      + 4
                     1,145 jobs measured
Abort latency        WRSTN low 1 cycle after an ABORT write or    64 cycles
                     an isolation loss, worst case seen
Worst bank run       12 writes to one bank in a row, 128 such     no pause
                     runs in 8 waves, and channel 0 delivered     in a
                     every programmed shift cycle with            pattern
                     UNDERRUN_COUNT 0 and no boundary wait
                     (``top_worst_bank_run``)
==================== =========================================== ============
