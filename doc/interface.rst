=============================
Sweetgum-IST interface
=============================

Sweetgum-IST is a structural test controller for sixteen IEEE 1500-wrapped
cores. You program it through an APB4 register target, it fetches each
channel's scan program over a 128-bit AXI4 manager, and it drives one wrapper
per channel on a schedule that memory timing cannot move. Responses are
compacted in a MISR or compared bit by bit, and results come back in
registers, through one interrupt and in a fail log in memory. The same
wrappers reach a core's memory BIST engines: the block starts them, waits
for them with POLL, judges their status and writes their repair data to
the log. A channel can also check its program against an expected CRC-32
before the job holds any power weight or touches the core, and again as the
program runs. Every line of the prefetch rings is stored with a SECDED
code, so one flipped bit in a stored line is corrected and two are
detected before the line is used. A channel can also test its own response
path, with its wrapper port looped back inside the block, while the core
stays in mission mode, and can make pseudo-random logic BIST patterns on
chip from a few program words.

This document specifies everything that can be seen at the ports and in the
registers. It is the reference for verification: the reference model and the
tests are written from it alone. Sizes are given for the full build. The
small build used for proofs has the sizes of `Build parameters`_.

.. contents::
   :local:
   :depth: 1

Clock, reset and build parameters
=================================

Everything runs on ``clk_i`` (320 MHz in the reference flow) and every port
is synchronous to it. ``rst_ni`` is active low, asserted asynchronously and
released through a two-flop synchronizer, so the block leaves reset on the
second rising edge of ``clk_i`` after ``rst_ni`` rises. The integrator resets
the AXI interconnect and the memory together with the block, as AXI
requires.

While the block is in reset:

* ``pready_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``, ``m_axi_awvalid_o``,
  ``m_axi_wvalid_o``, ``m_axi_bready_o`` and ``irq_o`` are low, so no port
  accepts or starts a transfer;
* every ``wrstn_o`` is low (wrapper reset asserted), and ``wrck_o``,
  ``selectwir_o``, ``shiftwr_o``, ``capturewr_o``, ``updatewr_o``, ``wsi_o``,
  ``wpi_o``, ``dcmp_o`` and ``occ_req_o`` are low;
* ``prm_quiesce_req_o`` and ``prm_isolate_req_o`` are low.

An APB transfer with any cycle in reset, in its setup or its access phase,
is held with ``pready_o`` low until the block has left reset. It then
completes normally, with its one wait state, on the reset values, and a
write takes effect. A transfer set up in the first cycle out of reset
completes normally. Every register returns its reset
value until it is written. The block has one clock domain, so there is no
partial reset.

Build parameters
----------------

============================= ============ =================
Parameter                     Full build   Small build
============================= ============ =================
NUM_CHANNELS                  16           2
RING_LINES (128-bit lines)    64           8
NUM_BANKS                     4            1
NUM_SLOTS (read bursts)       16           4
MAX_BURST_BEATS               16           4
MAX_PORT_W (wrapper lanes)    32           4
FILL_SLOTS                    4            2
START_LEVEL_MAX               48           4
============================= ============ =================

The small build is selected by the ``SGI_SMALL`` define. Its ports keep the
widths of the full build. Lanes at or above MAX_PORT_W are driven low and
their inputs are ignored.

Ports
=====

Host side
---------

=================== ===== ====== =========================================
Port                Dir   Width  Use
=================== ===== ====== =========================================
clk_i               in    1      system clock
rst_ni              in    1      asynchronous reset, active low
psel_i              in    1      APB4 select
penable_i           in    1      APB4 enable
pwrite_i            in    1      APB4 write
paddr_i             in    13     byte address
pwdata_i            in    32     write data
pstrb_i             in    4      write strobes, must be all ones
pprot_i             in    3      ignored
prdata_o            out   32     read data
pready_o            out   1      transfer done
pslverr_o           out   1      transfer refused
irq_o               out   1      interrupt, level, active high
=================== ===== ====== =========================================

Every APB transfer has exactly one wait state. In the first cycle of the
access phase ``pready_o`` is low. In the second it is high, with
``prdata_o`` and ``pslverr_o`` valid. A write takes effect on the rising edge
that ends the second cycle, and a refused write changes nothing.
``prdata_o`` is zero for writes and for refused reads.

Memory side
-----------

The AXI4 manager has one read and one write channel set, with 40-bit
addresses and 128-bit data.

======================== ===== ===== ==========================================
Port                     Dir   Width Value or use
======================== ===== ===== ==========================================
m_axi_arvalid_o          out   1
m_axi_arready_i          in    1
m_axi_arid_o             out   4     read slot number
m_axi_araddr_o           out   40    16-byte aligned
m_axi_arlen_o            out   8     beats minus one, at most 15
m_axi_arsize_o           out   3     4 (16 bytes)
m_axi_arburst_o          out   2     1 (INCR)
m_axi_arcache_o          out   4     4'b0011
m_axi_arprot_o           out   3     3'b000
m_axi_rvalid_i           in    1
m_axi_rready_o           out   1     high from the second cycle out of reset
m_axi_rid_i              in    4
m_axi_rdata_i            in    128
m_axi_rresp_i            in    2     SLVERR or DECERR is a bus error
m_axi_rlast_i            in    1
m_axi_awvalid_o          out   1
m_axi_awready_i          in    1
m_axi_awid_o             out   4     always 0
m_axi_awaddr_o           out   40    16-byte aligned
m_axi_awlen_o            out   8     records minus one, at most 15
m_axi_awsize_o           out   3     4
m_axi_awburst_o          out   2     1 (INCR)
m_axi_awcache_o          out   4     4'b0011
m_axi_awprot_o           out   3     3'b000
m_axi_wvalid_o           out   1
m_axi_wready_i           in    1
m_axi_wdata_o            out   128   one fail record
m_axi_wstrb_o            out   16    all ones
m_axi_wlast_o            out   1
m_axi_bvalid_i           in    1
m_axi_bready_o           out   1     high from the second cycle out of reset
m_axi_bid_i              in    4
m_axi_bresp_i            in    2     SLVERR or DECERR stops the log
======================== ===== ===== ==========================================

Read bursts never cross a 4 KB boundary and write bursts never cross a 4 KB
boundary or the end of the log ring. The block issues at most one AR per
cycle. Read data may return in any order across IDs, with beats of
different IDs interleaved. Beats of one ID return in order, as AXI
requires. Address and data of a valid request stay stable until it is
accepted.

Wrapper side
------------

Each channel ``c`` has one IEEE 1500 wrapper group. Every output comes
straight from a flop clocked by ``clk_i``.

=================== ===== ====== =========================================
Port                Dir   Width  Use
=================== ===== ====== =========================================
wrck_o[c]           out   1      WRCK, a registered divide of clk_i
wrstn_o[c]          out   1      WRSTN, wrapper reset, active low
selectwir_o[c]      out   1      SelectWIR
shiftwr_o[c]        out   1      ShiftWR
capturewr_o[c]      out   1      CaptureWR
updatewr_o[c]       out   1      UpdateWR
wsi_o[c]            out   1      serial input WSI
wso_i[c]            in    1      serial output WSO
wpi_o[c]            out   32     parallel input WPI, lane 0 at bit 0
wpo_i[c]            in    32     parallel output WPO
dcmp_o[c]           out   4      decompressor control, DCMP_W = 4 bits
occ_req_o[c]        out   1      at-speed capture request
occ_ack_i[c]        in    1      at-speed capture acknowledge
occ_pulses_o[c]     out   2      capture pulses minus one
occ_spacing_o[c]    out   8      pulse spacing, passed to the OCC as is
occ_los_o[c]        out   1      1 for launch-off-shift, 0 for LOC
prm_quiesce_req_o   out   1      quiesce request to the PRM
prm_quiesce_ack_i   in    1      quiesce acknowledge
prm_isolate_req_o   out   1      isolate request to the PRM
prm_isolate_ack_i   in    1      isolate acknowledge
=================== ===== ====== =========================================

WRCK, SelectWIR, ShiftWR, CaptureWR, UpdateWR and ``occ_req_o`` are called
the strobes below. ``dcmp_o`` drives the control inputs of a compressed
core's decompressor (see `Compressed cores`_). It is not a strobe, but it
is gated like one.

Register map
============

The global page is at 0x000. The page of channel ``c`` is at
0x100 × (c + 1). Every register is 32 bits wide at a 4-byte aligned
address. Reserved bits read as zero and are ignored on write.

Global page
-----------

====== ============== ====== =========== ============================================
Offset Name           Access Reset       Fields
====== ============== ====== =========== ============================================
0x000  ID             RO     0x53474916  [3:0] MINOR, [7:4] MAJOR release number,
                                         [31:8] block identity 0x534749 ("SGI")
0x004  CONFIG         RO     build       [7:0] NUM_CHANNELS, [15:8] RING_LINES,
                                         [23:16] NUM_SLOTS, [31:24] MAX_PORT_W
0x008  BUDGET         RW     0xFFF       [11:0] power budget
0x00C  ADMITTED       RO     0           [11:0] sum of admitted weights
0x010  PREP_LEAD      RW     0x1000      [31:0] cycles a timed job is prepared early
0x014  HS_TIMEOUT     RW     0x4000      [23:0] PRM and drain handshake timeout, cycles
0x018  TIMER_LO       RO     0           [31:0] timer, low half; latches TIMER_HI
0x01C  TIMER_HI       RO     0           [31:0] high half latched by the last TIMER_LO read
0x020  IRQ_STATUS     RO     0           bit c: channel c has an enabled pending cause
0x030  LOG_BASE_LO    RW     0           [31:4] log ring base, bits 31:4
0x034  LOG_BASE_HI    RW     0           [7:0] log ring base, bits 39:32
0x038  LOG_CTRL       RW     0           [0] EN, [12:8] SIZE_LOG2 (4 to 20)
0x03C  LOG_WPTR       RO     0           [31:0] records written and acknowledged
0x040  LOG_RPTR       RW     0           [31:0] records read by software
0x044  LOG_STATUS     W1C    0           [0] ERROR, write error seen, log stopped
0x048  ECC_CORR_COUNT RW     0           [31:0] ring lines corrected, saturating
0x04C  ECC_ERR_COUNT  RW     0           [31:0] uncorrectable ring lines, saturating
0x050  ECC_EVENT      RO     0           [7:0] SYNDROME0, [15:8] SYNDROME1, [23:16] ROW,
                                         [25:24] BANK, [30] UNCORRECTABLE, [31] VALID
0x054  ECC_INJECT     RW     0           [3:0] CHANNEL, [4] CODEWORD, [5] TWO,
                                         [14:8] POSITION0, [22:16] POSITION1, [31] ARMED
====== ============== ====== =========== ============================================

ID tells software which block and which release it talks to. This document
specifies release 1.6, so ID reads 0x53474916 (MAJOR 1, MINOR 6).

The timer is 64 bits wide. It is zero in the first cycle after reset and
counts every cycle. A read of TIMER_LO returns the timer value of the first
cycle of its access phase and copies the high half of that same value into
the register that TIMER_HI returns.

The counters and the event and injection registers of the ring ECC are
described in `Ring ECC`_.

Channel page
------------

====== ================ ====== ========= =================================================
Offset Name             Access Reset     Fields
====== ================ ====== ========= =================================================
0x00   CTRL             RW/W1  0         [0] START (W1), [1] ABORT (W1), [2] TIMED_EN,
                                         [3] PERIODIC
0x04   STATUS           RO     0         [2:0] STATE, [5:4] OUTCOME, [7:6] VERDICT,
                                         [12:8] CAUSE, [16] TRUNCATED
0x08   CAUSE            W1C    0         one bit per cause, see `Causes`_
0x0C   CAUSE_EN         RW     0         interrupt enable per cause bit
0x10   PROG_BASE_LO     RW     0         [31:2] program base, bits 31:2
0x14   PROG_BASE_HI     RW     0         [7:0] program base, bits 39:32
0x18   PROG_LEN         RW     0         [23:2] program length in bytes
0x1C   MODE             RW     0         [1:0] resolution: 0 core, 1 pattern, 2 bit;
                                         3 acts as core; [4] CRC_EN,
                                         [5] SELF_TEST
0x20   POWER            RW     0         [7:0] WEIGHT, [19:16] PRIORITY
0x24   START_TIME_LO    RW     0         [31:0] start time, low half
0x28   START_TIME_HI    RW     0         [31:0] start time, high half
0x2C   PERIOD           RW     0         [31:0] period of a periodic job, cycles
0x30   START_LEVEL      RW     24 [#]_   [5:0] pattern start level, lines
0x34   LOG_CAP          RW     0xFFFF    [15:0] records logged per job at most
0x38   PC               RO     0         [23:0] byte offset of the latest decoded
                                         instruction
0x3C   START_STAMP_LO   RO     0         timer value at dispatch, low half
0x40   START_STAMP_HI   RO     0         high half
0x44   END_STAMP_LO     RO     0         timer value of the posting cycle, low half
0x48   END_STAMP_HI     RO     0         high half
0x4C   SIG_LO           RO     0         MISR signature, low half
0x50   SIG_HI           RO     0         high half
0x54   FAIL_COUNT       RO     0         failures found in the job
0x58   OVERFLOW_COUNT   RO     0         records of the job that were not logged
0x5C   BWAIT_COUNT      RO     0         cycles waited at pattern boundaries in the job
0x60   UNDERRUN_COUNT   RO     0         jobs of this channel ended by UNDERRUN
0x64   MISSED_COUNT     RW     0         periodic occurrences missed; a write clears it
0x68   POLL_ATTEMPTS    RO     0         [15:0] attempts of the latest POLL
0x6C   POLL_RESP        RO     0         response R of the latest POLL attempt whose
                                         gap has begun, in shift-bit order
0x70   HOLD_COUNT       RO     0         cycles held by the collect hold in the job
0x74   PROG_CRC         RW     0         [31:0] expected CRC-32 of the program
0x78   VERIFY_LEAD      RW     0         [31:0] cycles a timed job verifies ahead of
                                         its PREP_LEAD
0x7C   CRC_RESULT       RO     0         [31:0] CRC-32 computed by the latest pass
0x80   PRPG_LO          RO     0         [31:0] PRPG state, low half; latches PRPG_HI
0x84   PRPG_HI          RO     0         [31:0] high half latched by the last PRPG_LO
                                         read
====== ================ ====== ========= =================================================

.. [#] The small build resets START_LEVEL to its START_LEVEL_MAX of 4.

CTRL.START and CTRL.ABORT read as zero. STATUS.STATE encodes IDLE 0, WAIT 1,
PREP 2, ARMED 3, RUN 4, DRAIN 5, RELEASE 6 and VERIFY 7. STATUS.OUTCOME
encodes NONE 0, DONE 1, ABORTED 2 and MISSED 3. STATUS.VERDICT encodes NONE
0, PASS 1 and FAIL 2. STATUS.CAUSE holds the cause code of the outcome.
OUTCOME, VERDICT, CAUSE and TRUNCATED are cleared when a job enters VERIFY
or WAIT and are set when its outcome is posted.

Writing START_TIME_LO or START_TIME_HI sets that half of the start time.
Reads return the start time the scheduler is using, which a periodic job
advances.

The set-up registers are PROG_BASE_LO, PROG_BASE_HI, PROG_LEN, MODE, POWER,
START_TIME_LO, START_TIME_HI, PERIOD, START_LEVEL, LOG_CAP, PROG_CRC and
VERIFY_LEAD. The counters
PC, FAIL_COUNT, OVERFLOW_COUNT, BWAIT_COUNT, SIG, TRUNCATED, POLL_ATTEMPTS,
POLL_RESP, HOLD_COUNT and the PRPG's taps and state are cleared when a job is admitted (enters PREP) and hold their values after the job
ends. While a job runs, PC moves ahead of the schedule, because the
interpreter decodes ahead. After the job it holds the offset of END, or of
the instruction that caused ILLEGAL_INSTR or LENGTH_ERROR, or PROG_LEN for a
program that ran past its end without END. PC does not move in VERIFY.
CRC_RESULT is written only by a pass, as `Program CRC check`_ gives, and is
not cleared at admission.

Refused accesses
----------------

A transfer completes with ``pslverr_o`` high, and changes nothing, in
exactly these cases:

* the address is not in the map: a reserved offset, a page of a channel at
  or above NUM_CHANNELS, or ``paddr_i[1:0]`` not zero;
* a write whose ``pstrb_i`` is not 4'b1111;
* a write to a set-up register of a channel whose STATE is not IDLE (VERIFY
  included);
* a write to CTRL with START set while the channel's STATE is not IDLE
  (ABORT, TIMED_EN and PERIODIC of that write are not applied either);
* a write to BUDGET of a value below the current ADMITTED;
* a write to START_LEVEL of a value above START_LEVEL_MAX;
* a write to LOG_BASE_LO, LOG_BASE_HI or LOG_CTRL while any channel's
  STATE is not IDLE, or of a SIZE_LOG2 outside 4 to 20;
* a write to ECC_INJECT of a CHANNEL at or above NUM_CHANNELS, of a
  POSITION0 above 71, or with TWO set and a POSITION1 above 71 or equal to
  POSITION0, whatever ARMED is.

A write to a read-only register is ignored without an error. A CTRL write
with both START and ABORT set is a START followed by an ABORT of the new
job: the job enters WAIT (VERIFY with CRC_EN set) and leaves it at once,
ABORTED with HOST_ABORT.

Causes
------

CAUSE has one sticky bit per cause. A bit is set when its event is posted
and cleared by writing one to it. When a set and a clear meet in one cycle,
the set wins. ``irq_o`` is high in the cycle after any channel has a CAUSE
bit set together with its CAUSE_EN bit, and low in the cycle after none
has. A bit posted in cycle t reads as set from cycle t + 1, so an enabled
bit raises ``irq_o`` in cycle t + 2 (for a bit posted with the outcome, the
cycle whose timer value is END_STAMP + 2). A write to CAUSE or CAUSE_EN
takes effect from the cycle after it completes, so ``irq_o`` falls when the
write leaves no enabled bit set, and rises when it enables a pending bit,
in the second cycle after the write completes.

==== ================= ==================================================================
Bit  Name              Posted when
==== ================= ==================================================================
0    DONE              a job executed END and finished RELEASE
1    HOST_ABORT        a job aborted by an ABORT write has finished
2    START_MISSED      a timed occurrence was missed
3    WEIGHT_ERROR      a job was dropped because its weight exceeds BUDGET
4    BUS_ERROR         a program read returned SLVERR or DECERR
5    ILLEGAL_INSTR     the program reached an illegal instruction
6    LENGTH_ERROR      the program ran past PROG_LEN
7    CAPTURE_TIMEOUT   an at-speed handshake did not close within its window
8    QUIESCE_TIMEOUT   the quiesce acknowledge did not rise within HS_TIMEOUT
9    ISOLATE_TIMEOUT   the isolate acknowledge did not rise within HS_TIMEOUT
10   RELEASE_TIMEOUT   a release or drain wait exceeded HS_TIMEOUT (the wait goes on)
11   ISOLATION_LOST    the PRM dropped an acknowledge while its request was high
12   UNDERRUN          a step, a record or END reached the port engine late
13   FAIL              a job finished with verdict FAIL (set together with DONE)
14   LOG_TRUNCATED     a finished job has at least one record that was not logged
15   LOG_ERROR         a finished job lost a record because the log had stopped after
                       a write error
16   POLL_TIMEOUT      a POLL reached its attempt limit without a match
17   CRC_ERROR         the program's CRC-32 differed from PROG_CRC, in the pass or
                       at END
18   ECC_ERROR         a ring line of the job was uncorrectable
19   ECC_CORRECTED     a finished job took at least one corrected ring line
==== ================= ==================================================================

The cause of a job's outcome (STATUS.CAUSE) is DONE, START_MISSED,
WEIGHT_ERROR or the first abort cause. When several abort causes occur in
one cycle, the one with the lowest code is the job's cause. Only the job's
cause, FAIL, LOG_TRUNCATED, LOG_ERROR and ECC_CORRECTED are posted with the
outcome.
RELEASE_TIMEOUT is posted when it occurs, and so is START_MISSED for a timed
occurrence that finds the channel busy with another job.

Channel lifecycle
=================

Each channel is in exactly one state. VERIFY is used only by jobs with
MODE.CRC_EN set. With CRC_EN clear a job goes from IDLE to WAIT.

======== ==================================================== =============================
State    Meaning                                              Leaves when
======== ==================================================== =============================
IDLE     no job, WRSTN asserted, the core belongs to the SoC  a start is accepted
VERIFY   the program is read and its CRC-32 checked; no       CRC match, CRC mismatch,
         weight is held and the core is untouched             abort, bus or ECC error
                                                              or START_MISSED
WAIT     in the scheduler's waiting set                       admitted, aborted or dropped
PREP     weight counted, PRM handshakes and first fill run    ARMED, START_MISSED or abort
ARMED    isolated, WRSTN released, fill done, steps decoded   dispatch, START_MISSED or abort
RUN      the port engine executes the schedule                END executed or abort
DRAIN    WRSTN asserted, weight released, waits to finish     capture handshake closed,
                                                              responses done, records acked
RELEASE  isolate and quiesce requests dropped in turn         both acknowledges low
======== ==================================================== =============================

A self-test job passes through the same states without a PRM handshake,
keeps WRSTN asserted in ARMED and RUN, and spends exactly one cycle in
RELEASE (see `Lifecycle of a self-test job`_).

Starting a job
--------------

A job is started in one of two ways.

* A queued job is started by writing CTRL with START set while the channel
  is IDLE. It enters WAIT in the cycle after the write completes, or VERIFY
  if CRC_EN is set.
* A timed job is armed by setting CTRL.TIMED_EN. While the channel is IDLE
  it enters WAIT in the cycle after the first cycle in which timer +
  PREP_LEAD ≥ START_TIME. With CRC_EN set it instead enters VERIFY in the
  cycle after the first cycle in which timer + PREP_LEAD + VERIFY_LEAD ≥
  START_TIME. A one-shot job (PERIODIC clear) clears TIMED_EN as it enters
  VERIFY or WAIT.

A job in VERIFY enters WAIT after its program has matched PROG_CRC, as
`Program CRC check`_ gives: a queued job in the next cycle, a timed job in
the cycle after the first cycle in which the match is known and timer +
PREP_LEAD ≥ START_TIME holds.

A START write and a timed entry in the same cycle start one queued job, and
the timed occurrence then finds the channel busy. A timed occurrence that
finds the channel busy until the timer reaches its START_TIME is missed. It
posts START_MISSED without changing STATUS, adds one to MISSED_COUNT if the
job is periodic, and clears TIMED_EN if the job is a one-shot. If the queued
job is done before START_TIME, the timed occurrence enters VERIFY or WAIT as
usual.

Scheduling and power admission
------------------------------

The waiting set holds at most one job per channel. It is ordered by
PRIORITY, higher first, and within one priority by the cycle in which the
job entered WAIT, older first. Jobs that enter in the same cycle are ordered
by channel number, lower first. Only the head of the set can be admitted,
and at most one job is admitted per cycle.

* The head is admitted when WEIGHT ≤ BUDGET − ADMITTED. ADMITTED rises by
  WEIGHT as the job enters PREP.
* A head whose WEIGHT exceeds BUDGET is dropped. The job ends with OUTCOME
  ABORTED and cause WEIGHT_ERROR and the channel returns to IDLE.
* Otherwise the head waits, and so does everything behind it, so that a
  heavy job is never starved by lighter ones.
* ADMITTED falls by the job's weight at the end of the channel's first
  DRAIN cycle, so the freed weight can admit a job from the next cycle.
* No job is admitted in the cycle in which BUDGET is written. A head whose
  weight exceeds BUDGET can still be dropped in that cycle.

A WEIGHT of zero is allowed and always fits, so such a head never waits for
weight to be released.

A job can be admitted in its first cycle in WAIT and then shows PREP from
the next cycle, so STATUS may never show it in WAIT. A job that leaves WAIT
without admission, or leaves VERIFY other than by a match, is posted in the
cycle it leaves, with END_STAMP the timer value of that cycle, and STATUS
shows IDLE and the outcome from the next cycle. A job started and aborted
by one CTRL write leaves in the cycle after the write completes, its one
cycle in WAIT or VERIFY, and is posted in that cycle in the same way.

A register read returns the value the register holds in the first cycle of
its access phase.

ADMITTED never exceeds BUDGET. This is one of the block's proved
invariants.

Preparation
-----------

In PREP three things run at once.

* The PRM handshakes: quiesce, then isolate (see `Handshakes`_). WRSTN is
  released in the cycle after the isolate acknowledge is seen high.
* The first fill of the channel's ring from memory. It is complete when
  the decode ahead below is done, every burst requested has returned, the
  ring has no room for the next burst or holds the whole program, and the
  line buffer in front of the interpreter is full or holds every committed
  line. Until the decode ahead is done the channel goes on asking for
  bursts as lines are taken, so a first timed step that lies beyond the
  lines of one ring is reached in PREP.
* The interpreter decodes ahead until the first timed step and its data are
  queued.

The channel enters ARMED when all three are done. A self-test job makes no
PRM handshake, so its PREP ends as soon as the first fill and the decode are
done.

Dispatch and start timing
-------------------------

A queued job dispatches in its first cycle in ARMED. A timed job dispatches
in the cycle in which the timer equals START_TIME while it is ARMED. The
timer value of the dispatch cycle is stored in START_STAMP.

The first step of the program begins exactly T_START = 4 cycles after the
dispatch cycle. Its outputs are seen in the cycle whose timer value is
START_STAMP + 4. For a program whose first step is a SHIFT, a CAPTURE, an
at-speed capture or a SelectWIR change, that cycle is the cycle of the first
wrapper strobe. This holds for every job, on every run.

A timed occurrence is missed when the timer reaches START_TIME (timer ≥
START_TIME) while the job is in VERIFY, WAIT or PREP, or when the channel is
still busy with an earlier job. A missed occurrence ends with OUTCOME MISSED
and cause START_MISSED. From VERIFY or WAIT the channel returns to IDLE
directly. From
PREP or ARMED it goes through DRAIN and RELEASE, which give back what the
job acquired.

Periodic jobs
-------------

With PERIODIC and TIMED_EN set, START_TIME advances by PERIOD after every
occurrence: when the occurrence dispatches, and when it ends without
dispatching for any reason (missed, aborted, dropped or a CRC mismatch). A
periodic job with CRC_EN set verifies every occurrence. The advance repeats,
one PERIOD per cycle, until START_TIME is above the timer, and every
occurrence skipped this way adds one to MISSED_COUNT. No timed entry into
VERIFY or WAIT happens in a cycle that advances START_TIME. A PERIOD of zero
makes the job behave as a one-shot. An occurrence whose start time comes
while the channel is still busy with another job adds one to MISSED_COUNT
and posts START_MISSED. An occurrence that was itself in VERIFY, WAIT or
PREP when its start time came ends MISSED and does not count in
MISSED_COUNT. A host ABORT clears TIMED_EN, and the aborted occurrence still
advances START_TIME once. Whether an occurrence is periodic is set by PERIODIC
and PERIOD in the cycle that decides its timed entry. A CTRL write that
completes in that cycle or later, an ABORT included, changes TIMED_EN and
PERIODIC for later occurrences only.

A write of one half of START_TIME keeps the other half of the value in use.
When the write completes in a cycle that advances START_TIME, the written
half stands and the other half keeps its value from before that advance.
A write of MISSED_COUNT in a cycle in which a miss is counted clears the
earlier count and keeps the new one.

Running
-------

In RUN the port engine executes the steps of the program back to back, as
`Timing schedule`_ describes. The job leaves RUN when the port engine
reaches END, or on an abort.

Ending a job
------------

END moves the channel to DRAIN. In DRAIN the wrapper is held in reset, the
weight has been released and the channel waits until the at-speed handshake
has closed, every response has been compacted and compared, and every fail
record of the job that was accepted by the log has been acknowledged by a B
response. It then enters RELEASE, drops the isolate request, waits for its
acknowledge to fall, drops the quiesce request and waits for that
acknowledge to fall. A self-test job has no request to drop, so its
RELEASE lasts exactly one cycle. In the cycle after RELEASE the outcome is
posted: STATUS, END_STAMP, the verdict and the CAUSE bits. STATUS shows IDLE from the cycle
after the posting, together with the outcome. So when software sees DONE,
every fail record of the job is in memory and the core has been handed
back. DRAIN ends only after two cycles in a row in which nothing is left to
wait for. DATA records count as fail records do in this wait.

Every exit from VERIFY, PREP, ARMED or RUN (END, an abort, START_MISSED or
a CRC mismatch) discards the channel's outstanding reads and empties its
ring, so that data of one job can never reach the next job. The exit of
an abort is its abort cycle in VERIFY, and the cycle after the abort cycle
(the first DRAIN cycle) in PREP, ARMED and RUN. The move from VERIFY to
WAIT after a match resets the fetch in the same way, and finds nothing to
discard.

Aborts
------

A job is aborted by a write of CTRL.ABORT, a PRM handshake timeout, the loss
of isolation, a bus error on a program read, an illegal instruction, a
program that runs past PROG_LEN, an at-speed capture timeout, an underrun,
a POLL that reaches its attempt limit (POLL_TIMEOUT), a CRC mismatch
(CRC_ERROR) or an uncorrectable ring line (ECC_ERROR). A self-test job
never has a PRM handshake timeout, a loss of isolation or an at-speed capture
timeout, and every other cause applies to it.

============ ===================================================================
State        Effect of an abort
============ ===================================================================
IDLE         an ABORT write clears TIMED_EN and does nothing else
VERIFY       the pass stops, its outstanding reads are discarded and the
             channel returns to IDLE; OUTCOME ABORTED is posted in the abort
             cycle
WAIT         the job leaves the waiting set and the channel returns to IDLE;
             OUTCOME ABORTED with HOST_ABORT is posted in the abort cycle
PREP, ARMED  the channel enters DRAIN and then RELEASE, and the outcome
             ABORTED is posted when RELEASE completes
RUN          the strobes are parked within 4 cycles, then as for PREP
DRAIN,       the job has already left RUN; an abort after END does not change
RELEASE      the outcome, and an abort after an earlier abort does not change
             the cause
============ ===================================================================

An ABORT write always clears TIMED_EN, in every state, so an aborted timed
job cannot enter VERIFY or WAIT again. Every abort, whatever its cause and
state, sets ``dcmp_o`` to zero in the cycle after the abort cycle, the same
cycle in which ``wrstn_o`` is first low. The port engine itself raises an
underrun, an illegal instruction, a program that runs past PROG_LEN,
POLL_TIMEOUT and the CRC_ERROR of a run, and it parks its outputs one cycle
ahead, so for these causes ``dcmp_o`` is already zero in the abort cycle,
together with the strobes. For an abort in RUN, every strobe is low and
``wrck_o`` is parked low no later than 4 cycles after the abort cycle, and
``wrstn_o`` is low no later than 4 cycles after it. The abort cycle of an
ABORT write is the second access-phase cycle of the write, or the cycle
after it when the write also sets START, and the abort cycle of ECC_ERROR
is given in `Abort timing`_. The requirement is 64 cycles at most, which
the top-level tests measure.

Events that meet in one cycle
-----------------------------

================================= ===================================================
Events in the same cycle          Outcome
================================= ===================================================
ABORT and admission of the        the abort wins: the job is not admitted, no weight
same channel                      is counted, and it ends ABORTED from WAIT
ABORT and a timed entry           the entry is cancelled and TIMED_EN is cleared
START and a timed entry           one queued job; the timed occurrence is busy
ABORT and END reached             the abort wins: OUTCOME ABORTED
abort cause and START_MISSED      the lower cause code wins
in PREP
BUDGET write and admission        no admission in that cycle
START_TIME reached and ARMED      dispatch; the job is not missed
reached in the same cycle
dispatch and an abort             START_STAMP takes the timer value, and the job
                                  ends ABORTED without running
END and a cap or log error        records are counted as in `Fail log`_; the
                                  outcome is DONE
RLAST of a burst and the job's    the burst's data is discarded; it never reaches
exit                              the next job
two channels admitted in one      only the head is admitted; the next head can be
cycle                             admitted in the next cycle
two or more exits from VERIFY     the lowest cause code wins: HOST_ABORT (1), then
(ABORT write, START_TIME          START_MISSED (2), BUS_ERROR (4), CRC_ERROR (17),
reached, bus error of the pass,   ECC_ERROR (18); the outcome is ABORTED, or MISSED
CRC_ERROR posting, uncorrectable  for START_MISSED
line of the pass)
an exit from VERIFY and a match   the exit wins and the job does not enter WAIT
match and timer + PREP_LEAD ≥     the job enters WAIT in the next cycle
START_TIME in the same cycle
ABORT and END with a CRC          the abort wins: HOST_ABORT. Any other abort cause
mismatch                          in the END cycle wins over CRC_ERROR, except
                                  ECC_ERROR, which cannot occur there because the
                                  END line is the program's last
END not the last word with        LENGTH_ERROR; no CRC compare is made
CRC_EN set
ECC_ERROR and another abort       the other cause wins, because ECC_ERROR has the
cause                             higher code; the line is still counted in
                                  ECC_ERR_COUNT
ECC_ERROR and END reached         the abort wins: OUTCOME ABORTED with ECC_ERROR
ring lines taken from several     each line is counted, and ECC_EVENT records one
banks in one cycle                of them (see `Counters and events`_)
a ring line returning to its      the line is dropped unchecked and not counted
channel in the cycle of the
channel's exit or start
ECC_INJECT write and the          the written value stands, ARMED included (see
injection applied                 `Error injection`_)
ECC counter write and lines       the counter takes the number of lines counted
counted in the same cycle         in that cycle
================================= ===================================================

A timed entry takes place in the cycle before the job is in WAIT or VERIFY,
the first cycle in which timer + PREP_LEAD ≥ START_TIME holds (with CRC_EN
set, timer + PREP_LEAD + VERIFY_LEAD ≥ START_TIME). An ABORT, START or
set-up write that completes in that cycle meets the entry, and a set-up
write is then accepted, because the channel is still IDLE. A write that
completes a cycle later finds the job in WAIT or VERIFY.

A START write cannot meet a job in VERIFY, because it is refused outside
IDLE. A match needs every burst of the pass to have committed, and a burst
with a bus error never commits, so a bus error of the pass and a match never
meet. An uncorrectable line of a pass never reaches the CRC unit, so the
pass reaches no result after it, and its ECC_ERROR meets neither a match
nor CRC_ERROR.

Handshakes
==========

Every handshake with the PRM and the OCC is four-phase and keeps these
rules in every state and after a reset of the block.

1. A request is raised only in a cycle after one in which its acknowledge
   was seen low.
2. Only a rising acknowledge that follows the rising request counts.
3. A request is never dropped before its acknowledge has been seen high.
4. The request is dropped in the cycle after the acknowledge is seen high,
   except the PRM requests, which stay high until RELEASE.

PRM
---

In PREP the channel raises ``prm_quiesce_req_o``. When ``prm_quiesce_ack_i``
is seen high it raises ``prm_isolate_req_o``. When ``prm_isolate_ack_i`` is
seen high the channel is isolated and WRSTN is released in the next cycle.
Each wait is limited by HS_TIMEOUT cycles. The quiesce wait starts in the
first cycle of PREP, so an acknowledge left high from earlier that holds the
request back counts against it. The isolate wait starts in the cycle after
the quiesce acknowledge is seen. A wait whose first cycle is w times out in
cycle w + HS_TIMEOUT, and an acknowledge seen in that cycle is late. Every
wait, in PREP, DRAIN or RELEASE, uses the HS_TIMEOUT held in cycle w − 1,
so a write that completes in that cycle or later applies from the next
wait. A wait
that runs out aborts the job with QUIESCE_TIMEOUT or ISOLATE_TIMEOUT. The handshake itself goes
on, so a late acknowledge is still taken, and dropped in RELEASE. A
self-test job raises neither request and ignores both acknowledges.

If ``prm_quiesce_ack_i`` or ``prm_isolate_ack_i`` falls while its request is
high and after it was seen high, the job is aborted with ISOLATION_LOST.

In RELEASE the channel drops ``prm_isolate_req_o`` (once its acknowledge
has been seen high) and waits for ``prm_isolate_ack_i`` low, then drops
``prm_quiesce_req_o`` and waits for ``prm_quiesce_ack_i`` low. A wait in
DRAIN or RELEASE that exceeds HS_TIMEOUT posts RELEASE_TIMEOUT once and goes
on waiting, for ever if the partner never answers. The DRAIN wait, the
isolate release and the quiesce release are
three waits, so a job can post RELEASE_TIMEOUT up to three times. STATUS
shows the channel held in DRAIN or RELEASE, and only that channel is held,
because its weight was released on entry to DRAIN.

Strobe gating
-------------

A strobe output of a channel is high only in a cycle that follows a cycle in
which both ``prm_isolate_req_o`` and ``prm_isolate_ack_i`` of that channel
were high. No strobe therefore reaches a core whose isolation is not
acknowledged. This is one of the block's proved invariants. Every bit of
``dcmp_o`` is gated in the same way, and the proof covers it too. A
self-test job is never isolated, so the same gating keeps its strobes and
``dcmp_o`` low at the pins.

OCC
---

An at-speed capture step raises ``occ_req_o`` in its first cycle, with
``occ_pulses_o``, ``occ_spacing_o`` and ``occ_los_o`` valid while the
request is high. If the acknowledge was still high in the cycle before, no
request is raised in that window and the handshake times out at its end. The OCC must raise ``occ_ack_i``, and lower it again, within
the step's window. The request is dropped in the cycle after the acknowledge
is seen high. The handshake is closed when the acknowledge is seen low after
it was seen high. If it is not closed by the last cycle of the window the
job is aborted with CAPTURE_TIMEOUT in the next cycle. The window ends at its
programmed length in any case, so the next step starts on time.

After an abort, a request already raised stays high until its acknowledge
has been seen high. DRAIN waits until the handshake has closed, limited by
HS_TIMEOUT as above. The strobe gating wins over these rules: when
isolation is lost, ``occ_req_o`` falls at once like every other strobe.

Timing schedule
===============

The program is turned into steps, each of an exact length in clk cycles.
The port engine runs them back to back with no gap. In the formulas below D
is the WRCK divide of the step, and a WRCK period of D cycles has
L = D − ⌊D/2⌋ low cycles followed by H = ⌊D/2⌋ high cycles.

=================== ================= ===============================================
Step                Length (cycles)   Outputs
=================== ================= ===============================================
SHIFT of N cycles   N × D             ShiftWR high; WRCK toggles; stimulus period p on
                                      WSI/WPI during period p, streamed, fill or
                                      from the PRPG
LBIST block         (K + 1) × L × D   its SHIFT and capture steps, see `LBIST`_
                    + K × C
CAPTURE             D                 CaptureWR high; WRCK toggles once
UPDATE              2 × D             WRCK toggles twice; UpdateWR high from cycle L
                                      to cycle D + L − 1 of the step
IDLE of N cycles    N                 WRCK low, ShiftWR, CaptureWR and UpdateWR low
at-speed capture    window            WRCK low; LOC: CaptureWR high; LOS: ShiftWR
                                      high with the launch stimulus on WSI/WPI;
                                      ``occ_req_o`` raised in the first cycle
POLL                attempts, see     each attempt a capture, N shift periods of
                    `POLL`_           fill, an optional update and the decision gap
pattern boundary    0, or the wait    all as IDLE while waiting
END                 —                 all strobes low; the channel enters DRAIN
=================== ================= ===============================================

A SHIFT with sampled responses can also be lengthened by the collect hold
(see `Collect hold`_), which is the only wait inside a pattern.

SelectWIR takes the value of the latest SELECT instruction from the first
cycle of the next step, and keeps its value through a boundary wait.
``dcmp_o`` follows the rules of `Decompressor control`_. WSI and
WPI hold their last values in steps that drive no stimulus, and the one not
selected by PORT keeps its last value too. WPI lanes at or above W are low
while WPI carries stimulus. Before dispatch every strobe, WSI and WPI are
low. After END, an abort or an underrun they are low within 4 cycles, and so
is WRSTN.

WRCK phases
-----------

Within a WRCK step, cycle k of period p (k from 0 to D − 1) is cycle
p × D + k of the step. WRCK is low for k < L and high for k ≥ L. The
outputs are launched half a WRCK period from the edge that uses them:

* WSI, WPI, ShiftWR, CaptureWR and SelectWIR change only in cycles with
  k = 0, the cycle in which WRCK falls (or stays low), so they are stable
  when WRCK rises.
* UpdateWR changes only in cycles with k = L, in which WRCK rises, so it is
  high across exactly one falling edge of WRCK. SelectWIR never changes
  while UpdateWR is high.
* The response of period p is the value of ``wso_i`` or ``wpo_i`` in cycle
  k = L − 1 of that period, sampled on the clock edge at which WRCK rises.
  The wrapper is expected to update WSO and WPO after a falling WRCK edge.

==== === === ========================
D    L   H   WRCK rises in cycle k
==== === === ========================
2    1   1   1
3    2   1   2
4    2   2   2
5    3   2   3
6    3   3   3
7    4   3   4
8    4   4   4
9    5   4   5
10   5   5   5
11   6   5   6
12   6   6   6
13   7   6   7
14   7   7   7
15   8   7   8
16   8   8   8
==== === === ========================

At D = 2 the response to a WRCK fall is sampled on the next ``clk_i`` edge,
so the whole loop has one ``clk_i`` period (3125 ps): ``wrck_o`` leaves the
controller, the wrapper acts on the falling edge, and WSO or WPO returns to
the register that samples it. The period is shared as follows, with all
times counted from the ``clk_i`` edge at the controller's clock pin:

================================================ ============ ============
Part of the loop                                 Maximum      Minimum
================================================ ============ ============
Controller, ``clk_i`` edge to ``wrck_o`` and to  625 ps       0 ps
every other wrapper output and ``dcmp_o``
Wires to the core, WRCK fall to WSO or WPO in    1500 ps      0 ps
the wrapper, and wires back
Controller, ``wso_i`` and ``wpo_i`` to the       1000 ps      none
sampling register, setup included
================================================ ============ ============

The clock uncertainty of ``clk_i`` is taken out of the two controller
parts. Because the strobes, WSI and WPI leave in the same window as
``wrck_o``, their skew to WRCK at the controller's ports is at most 625 ps,
and each of them is stable for one ``clk_i`` period before and after the
WRCK edge that uses it. The wrapper's setup and hold times and the skew of
the routes to the core must fit in the remaining 2500 ps. A larger divide
adds whole ``clk_i`` periods to every one of these margins.

The SDC declares each WRCK as a clock generated from ``clk_i`` by the
fastest divide, 2, on the output of the register that drives ``wrck_o``.
The port itself keeps the minimum and maximum output delays of the table.

Decompressor control
--------------------

Each bit b of ``dcmp_o`` has a level LEVEL[b] and a capture-follow flag
FOLLOW[b], both set by the latest DCMP instruction and both zero at the start
of a job. Like SELECT, a DCMP takes effect from the first cycle of the next
step, so a DCMP placed before the first step of a program applies from that
step on.

============================= ==============================================
Cycles                        ``dcmp_o``
============================= ==============================================
before dispatch               0
SHIFT, UPDATE, IDLE step      LEVEL
CAPTURE step, at-speed step   LEVEL | FOLLOW, for every cycle of the step,
(LOC and LOS)                 the whole window of an at-speed step included
boundary wait                 the LEVEL of the step before the wait, or 0
                              for a wait before the first step
after END or an underrun      0 within 4 cycles, with the strobes
from the cycle after an       0
abort cycle
isolation not acknowledged    0, as for the strobes
============================= ==============================================

``dcmp_o`` changes only in the first cycle of a step or of a boundary wait.
That is a cycle with k = 0 in which WRCK is low and UpdateWR is low, the
cycle in which SelectWIR may change, so every decompressor control input is
stable across each WRCK edge of a step. A capture-follow bit returns to its
level in the first cycle of the step that follows the capture. Two steps in a
row with the same value leave ``dcmp_o`` unchanged.

POLL
----

A POLL step repeats an attempt until the response matches or the attempt
limit is reached. Let D, W and the port be those of the step, N its shift
count, U one if its update flag is set and zero otherwise, and I its
interval. Attempt a (from 1) begins in cycle A_a of the step, with A_1 = 0,
and runs these parts back to back:

=============== ================== ===========================================
Part            Length (cycles)    Outputs
=============== ================== ===========================================
capture         D                  as a CAPTURE step
shift           N × D              as a SHIFT step with the fill stimulus;
                                   responses sampled as for a SHIFT
update          2 × D × U          as an UPDATE step
decision gap    G_POLL = 4         WRCK, ShiftWR, CaptureWR and UpdateWR low
interval        I, only after a    as the gap
                mismatch that is
                not the last
=============== ================== ===========================================

An attempt without the interval takes T = D × (1 + N + 2U) + G_POLL cycles,
so A_(a+1) = A_a + T + I.

The stimulus of shift bit j, the bit of lane l in shift period p of the
attempt with j = p × W + l, is FILL[j mod 32]. On the serial port it is
driven on WSI, and on the parallel port on WPI lane l, with the lanes at or
above W low. The response bits are numbered the same way. The attempt's
response R is the 32-bit value whose bit j is response bit j for
j < N × W, and zero for j ≥ N × W. The attempt matches when
(R ⊕ EXPECT) ∧ ¬MASK is zero, so a set MASK bit is not compared. FILL,
EXPECT and MASK are used as the instruction gives them, whatever W and
MAX_PORT_W are.

* After a matching attempt the step ends with the last cycle of that
  attempt's gap, and the next step begins in the cycle after it. The
  schedule behind the POLL moves as a whole.
* After a mismatching attempt a below the limit, I interval cycles follow
  the gap (none for I = 0) and attempt a + 1 begins.
* After a mismatching attempt a equal to the limit, the job is aborted with
  POLL_TIMEOUT. The cycle after that attempt's gap is the abort cycle, and
  the outputs are parked in it as for an underrun.

A matching attempt m therefore ends the step after m × T + (m − 1) × I
cycles, and a POLL that times out has its abort cycle at
LIMIT × T + (LIMIT − 1) × I cycles after the step's first cycle.
SelectWIR takes the step's value from its first cycle, and ``dcmp_o`` is
LEVEL for the whole step, with no capture-follow. In the first cycle of
each attempt POLL_ATTEMPTS takes the attempt's number, and in the first
cycle of its gap POLL_RESP takes the attempt's R. No POLL response reaches
the MISR, the compare or the fail log, and a POLL changes neither
FAIL_COUNT nor the verdict.

Collect hold
------------

The responses of every sampled shift cycle (RSP or COLLECT set) pass
through the channel's response queue. The queue fills only while collected
responses wait for room in the channel's staging in the fail log (see
`Fail log`_), because a collected response is never dropped for rate. A
SHIFT with sampled responses therefore holds in the first cycle (k = 0) of
a WRCK period while the queue has no room for that period's response.
Each held cycle repeats the outputs of cycle k = 0, so WRCK stays low and
every other output keeps its value, and adds one to HOLD_COUNT. The period
goes on, from its first cycle, once the queue has room. The rest of the
schedule moves as a whole.

A hold can only follow collected responses that are still queued, so a
program without COLLECT is never held. When it happens depends on the
write channel and on the other channels' records, so the held cycles are
counted and not specified. A WIR or BIST register loses nothing by a
stopped WRCK. No shift cycle underruns during a hold, and the boundary
rules are unchanged.

Pattern boundaries
------------------

A PATTERN instruction is the only place where the schedule may wait. Let P
be the index of the program line (0 for the line that holds the byte at
PROG_BASE) that holds the PATTERN word, L_p the line count in the
instruction, N the number of lines of the program and C the number of lines
committed to the ring in this job. The pattern starts when

   C − P ≥ min(L_p, START_LEVEL, N − P).

Cycles here are counted against the value of C that the channel holds,
which the prefetcher raises as it commits lines. The PATTERNs of a program are
released in program order, at most one per cycle. A PATTERN is released in
the first cycle in which its condition holds, the PATTERN before it has been
released in an earlier cycle, and the releases are not held.

The release of a PATTERN decoded after the first step (see `Delivery
figures`_) can be held while its pattern is still being decoded, so that
the schedule behind it never meets a step or record that reaches the port
engine late. From the cycle after the decode of a later PATTERN, and once
the interpreter has stopped, every step and record of the pattern is queued
and its release is never held. The interpreter has stopped from the cycle
after the decode of END or of an instruction that ends the job with an
error. Until then the release is held in two cases:

* A commit holds it when it finds the interpreter at the front of its
  lines, that is, when C rises in a cycle in which the interpreter has
  taken every line committed before that cycle. The hold lasts from the
  cycle of the commit up to and including the first later cycle in which
  the interpreter has taken every committed line or holds three lines.
* A negative lead holds it. The release waits in every cycle that follows
  a cycle at the end of which the lead of `Delivery figures`_ is below
  zero.

For example, if a commit in cycle t finds the interpreter waiting for
a line, the interpreter takes that line in cycle t + 3 and has taken every
committed line from cycle t + 4, and the lead is never negative, a PATTERN
whose condition holds from cycle t is released in cycle t + 5 and the step
behind it begins in cycle t + 9 at the earliest.

A step behind a boundary has at least one PATTERN between it and the step
before. It begins in the cycle in which it is due, or in the latest of these
cycles if one of them is later:

* four cycles after the release of its PATTERN, or of the last PATTERN of a
  run with no step between them;
* three cycles after the step is pushed, counted as `Delivery figures`_
  gives;
* for a SHIFT or an LOS capture, four cycles after the issue of its first
  record, counted the same way.

If none of them is later, the boundary takes no cycle. Otherwise the port
engine waits with WRCK low until the step begins, each cycle of the wait
adds one to BWAIT_COUNT, and the rest of the schedule moves as a whole. For
example, a PATTERN whose condition starts to hold in cycle t delays a step
due in cycle t + 3 or earlier to cycle t + 4. The port engine can wait at a
boundary only once the boundary has reached it, so these rules hold only
when the first PATTERN of the run is in time as `Delivery figures`_ gives.
A program within the decode budget of `Delivery figures`_ waits at a
boundary only for a release. One that is also committed whole before
dispatch, with its lines in the interpreter by the cycles in which the
account with the latest start decodes them, takes no boundary wait. The last pattern of a program always
starts.

Underrun
--------

Inside a pattern the schedule waits only in the collect hold, so the port
engine cannot wait there for a step or a record. A step that is late by the
account of `Delivery figures`_ and has no PATTERN between it and the step
before ends the job with UNDERRUN, and so does a late record, unless it is
the first record of a SHIFT or an LOS capture behind a boundary. A late END
with no PATTERN in front of it ends the job with UNDERRUN after every step
has run. UNDERRUN_COUNT rises by one and no verdict is posted. A late step
behind a boundary, and a late first record of such a step, make the port
engine wait at the boundary instead (see `Pattern boundaries`_). A run of
PATTERNs whose first PATTERN is late leaves the port engine without a
boundary in the cycle in which the step behind the run is due, and the job
ends with UNDERRUN as for a late step with no boundary in front. A program
within the decode budget never underruns.

Delivery figures
----------------

A channel whose SHIFT records carry B streamed bits per shift cycle (the
sum of W for each streamed field) at divide D needs B / D bits per cycle
from memory. The block sustains 8 bits per cycle per channel on eight
channels at once with read latencies up to 300 cycles. Choose
D ≥ max(2, ⌈B / 8⌉) to stay within it, for example D = 2 for a 16-lane
stimulus-only scan, and D = 6 for 16 lanes with streamed stimulus, expected
and mask data.

The interpreter decodes ahead of the port engine only as far as its queues
reach. It keeps up to eight steps and eight shift records queued, and the
port engine holds one more of each. With data in hand it decodes one
instruction per cycle (two for MISR). Behind a SHIFT of N cycles it then
issues one record per cycle, N in all, and behind an LOS capture one
record, and it decodes the next instruction in the cycle after the last
record. Counting the steps (END included, PATTERN boundaries left out) and
the records of the job in order:

* step j is pushed no earlier than the cycle before step j − 9 begins, and
  an instruction that pushes a step or a boundary is decoded no earlier
  than that either, except SHIFT, whose step alone waits;
* record k is issued no earlier than the first cycle of the shift period or
  LOS window that uses record k − 9.

A step is pushed in its decode cycle, and the step of a SHIFT one cycle
later, or four cycles later for a SHIFT near the program end, which also
holds the next decode until the cycle after that push. A SHIFT is near the
program end when it streams at least one field and its count N is at least
⌊L / 4⌋, with L the
words from its instruction word to the end of PROG_LEN. A PATTERN is pushed
in its decode cycle, because a boundary is an entry of the step queue like
a step. A step reaches the port engine in time when it is pushed at least
three cycles before its first cycle, and a record when it is issued at
least four cycles before its period or window begins. The first PATTERN of
a run is in time when it is pushed at least three cycles before the cycle
in which the step behind the run is due, that is, the cycle after the step
in front of the run ends. A PATTERN whose start rule holds at its decode, and
whose release is not held, lets the step behind it begin four cycles after
the decode.

The run starts with the first step that takes run time, and every
instruction in front of it, already decoded. How far the decode behind that
step has gone depends on when the PRM handshakes and the first fill end,
because the interpreter does not wait for dispatch. The channel dispatches
no earlier than three cycles after the push of the first step, and four
cycles after the issue of the last record that the step needs to start (the
second record of a SHIFT of two or more cycles, the only record of a SHIFT
of one cycle or of an LOS capture). The budget takes the latest start, in
which the first step is decoded in the last cycle that these two rules
allow for the dispatch cycle, T_START cycles before the step begins, and
the rest of the decode follows by the account. For example, a first IDLE
is pushed seven cycles before it begins and the instruction behind it is
decoded six cycles before, and a first SHIFT of two or more cycles is
decoded ten cycles before it begins. Decode may have started earlier, by up to the
cycles the job spent after the first step was queued. The earliest start
is the account with every instruction in front of the first step decoded
as early as the queues allow.

The interpreter keeps a lead, the cycles by which its decode is ahead of
the account with the latest start. The first step is the first instruction
decoded that pushes a step other than a boundary. Let d be its first decode
cycle and K the cycles from d to the earliest dispatch that a decode
without waits allows:

========================================================== ===
First step                                                  K
========================================================== ===
CAPTURE, UPDATE, IDLE, at-speed capture with LOC, END       3
POLL                                                        4
at-speed capture with LOS, SHIFT of one cycle               5
SHIFT of two or more cycles, LBIST whose SHIFTs have one    6
SHIFT near the program end, LBIST whose SHIFTs have more    7
========================================================== ===

In each cycle from d the decode makes progress, waits for words or waits
with its words in hand. It makes progress when it takes words at its
cursor, or when its issue side goes on without the cursor (a SHIFT's length
check while the step queue has a place, an LBIST block while the step and
record queues both have a place). It waits for words when the words of its
next instruction, extension words, second decode cycle, record or LBIST
window word are not all in the interpreter, and while an END waits for the
CRC of the last line. An instruction whose first word is missing counts as
waiting for words, whatever room it would need. In every other cycle it
waits with its words in hand, for room in a queue or for the port engine
to take the POLL or PRPG register.

The lead is zero in cycle d. In each of the K cycles after d in which the
decode waits for words it drops by one, and in each later cycle up to and
including the dispatch cycle in which it makes progress it rises by one.
Before dispatch it is thereby a bound that takes the dispatch to come as
early as the first step allows. A wait with the words in hand leaves it
unchanged before dispatch, because the account with the latest start waits
there too. After the dispatch cycle, each cycle in which the decode waits
for words lowers the lead by one, and each cycle in which it waits with its
words in hand lowers a positive lead by one and sets a negative lead to
zero. Cycles of progress leave it unchanged. The lead is kept within −128
and 127. A decode with the latest start and all lines in hand keeps a lead
of zero up to its dispatch cycle and never has a negative one. A decode
that has waited for words for more cycles than its earlier start gained has
a negative lead, until it waits for room with its words in hand, which it
does only once it is as far ahead as the queues allow.

A program is within the decode budget when every step and record of it is
in time by this account, with all lines in hand, the start rule of every
PATTERN holding at its decode, and room in the operation queue for MISR and
CHECK. The port engine then never waits for a step or a record. A program
beyond the budget waits at a boundary or underruns, as `Pattern
boundaries`_ and `Underrun`_ give. The releases held by a commit at the
front of the lines wait until its lines have reached the interpreter,
because the cycles that a committed line takes to get there depend on the
ring reads of other channels, and those held by a negative lead wait until
the decode is no longer behind the account. A pattern therefore never
underruns for a line that was committed when it was released, and the
account holds behind a held release as with all lines in hand. The first
record of a SHIFT or an LOS capture is issued in the cycle after its
decode, so a late SHIFT behind a boundary that is decoded in cycle d begins
in cycle d + 5 at the earliest, a cycle after its step alone would allow.

Every time in the account is a lower bound that moves no later when the
start moves earlier, so an earlier start can only remove waits. A program
is within the decode budget when it is within it with the latest start, and
it then runs the same schedule with any earlier start, with the lines in
the interpreter by the cycles in which the account with the latest start
decodes them. A line is in the interpreter from the cycle after the one in
which the interpreter takes it from the ring. Such a decode can have a
negative lead only before dispatch, when it waited for words in the K
cycles after d, and its lead is zero or more from the dispatch cycle on, so
a release that the lead holds comes by the cycle after dispatch, in time
for the step behind it. A hold of a commit at the front of the lines is the
one exception: if it still lasts in the fourth cycle before the step behind
the PATTERN it holds is due, that step waits. For a program beyond the
budget that underruns with neither start, every step begins no earlier than
the account gives with the earliest start and no later than with the
latest, so BWAIT_COUNT lies between the two totals. A wait for a release
can grow with an earlier start, because the step in front of it then ends
earlier, so only the totals and the first cycles of the steps are bounded
in this way, not the wait at each boundary. A program that underruns with
one start and not with the other can end either way.

MISR and CHECK push their response operations into the channel's operation
queue, which holds eight of them. A MISR pushes one in each of its two
decode cycles and a CHECK one in its decode cycle, and each push waits at
decode for a free place. The compare logic takes the sampled responses and
the operations in program order, one in each cycle, and takes a response no
earlier than the second cycle after its sample. The place of an operation
is free from the second cycle after the compare logic takes it, so the
first operation behind a response sampled in cycle s (cycle k = L − 1 of its
period) frees its place in cycle s + 5 at the earliest.

A PRPG is decoded in two cycles, like MISR. Its taps and seed go to the
channel's PRPG register, which the port engine takes in the first cycle of
the next step. A PRPG that finds the register still held for a step that
has already been pushed is held at decode until the cycle after the
register is taken.

An LBIST is decoded in two cycles, like MISR, in cycles d and d + 1. The
interpreter then issues the steps and records of its sequence in order,
at most one push or record issue per cycle: the step of each SHIFT of the
block together with its first record in one cycle, its other L − 1
records in the following cycles, and the step of each capture in the
cycle after the SHIFT's last record. The step of the first SHIFT is pushed
in cycle d + 2 at the earliest, and the next instruction is decoded in the
cycle after the last record of the unload SHIFT. The rules above for step
j and record k hold for these steps and records as for any, and every
record of a block carries only the block's mask. A block whose first step
is in time therefore never waits inside: at L = 1 and D = 2 it issues the
three entries of every four-cycle pattern (the SHIFT step with its record,
and the capture step) in two cycles.

A POLL is decoded in two cycles, like MISR, and pushes its one step in
the second. Its parameters go to the channel's POLL register, which the port engine takes
two cycles before the first cycle of the POLL step. A POLL that finds the
register still waiting for an earlier POLL step is held at decode until
the cycle after the register is taken. A POLL needs no records.

Behind a SHIFT of N ≥ 10 cycles at divide D whose records run nine ahead,
the next instruction is decoded 10D − 1 cycles before the SHIFT ends,
whatever N. Instructions without run time (PORT, SELECT, MASK, DCMP, PATTERN
and CHECK one cycle each, MISR two) can then take up to 10D − 4 decode
cycles in front of the next step or END, or 10D − 6 in front of a SHIFT or
an LOS capture. At D = 2 these are 16 and 14 cycles. A CAPTURE, UPDATE, IDLE,
POLL or LOC at-speed capture adds the part of its run time beyond its one decode
cycle. Note that the rest of a long SHIFT's run time cannot be spent on
the instructions behind it.

The first cycle of END in this account is the cycle after the last step
ends. For example, at D = 2, behind a SHIFT of 40 cycles whose records run
nine ahead and a CAPTURE, a job with 17 SELECTs between the CAPTURE and END
ends DONE, and one with 18 ends with UNDERRUN.

Program format
==============

A program is a sequence of 32-bit little-endian words at a 4-byte aligned
PROG_BASE, PROG_LEN bytes long. It is fetched as 16-byte lines, so its first
and last lines can be partly used. Execution starts at the word at
PROG_BASE.

An instruction word has the opcode in bits 31:24 and an operand in bits
23:0. Some instructions are followed by extension words, and SHIFT and an
LOS at-speed capture by data words. Reserved operand bits must be zero.

========= ====== ===================================== ===================================
Name      Opcode Operand                               Words that follow
========= ====== ===================================== ===================================
PORT      0x01   [4:0] W − 1, [5] PAR, [11:8] D − 1    none
SELECT    0x02   [0] SelectWIR value                   none
MASK      0x03   0                                     static lane mask
DCMP      0x04   [3:0] LEVEL, [11:8] FOLLOW            none
PRPG      0x05   0                                     taps low, taps high, seed low,
                                                       seed high
SHIFT     0x10   [0] STIM, [1] EXP, [3:2] MASK mode,   count N; fill value if STIM = 1;
                 [4] RSP, [5] COLLECT, [6] PRPG        data words
CAPTURE   0x11   0                                     none
UPDATE    0x12   0                                     none
ATSPEED   0x13   [1:0] pulses − 1, [2] LOS,            window; one data word if LOS = 1
                 [15:8] spacing
IDLE      0x14   [23:0] cycles N                       none
POLL      0x15   [0] UPD                               count N; interval I in [15:0] and
                                                       LIMIT in [31:16]; FILL; EXPECT;
                                                       MASK
LBIST     0x16   [1:0] MASK mode, [2] COLLECT, [3] AT, patterns K; shift length L; window
                 [4] LOS, [6:5] pulses − 1,
                 [15:8] spacing
PATTERN   0x20   [23:0] pattern index                  line count L_p in [15:0]
MISR      0x30   0                                     taps low, taps high, seed low,
                                                       seed high
CHECK     0x31   0                                     expected signature low, high
END       0x3F   0                                     none
========= ====== ===================================== ===================================

PORT
   Sets the port for the following steps. PAR = 0 selects the serial pair
   WSI and WSO and needs W = 1. PAR = 1 selects W lanes of WPI and WPO, W
   from 1 to MAX_PORT_W. D is the WRCK divide, 2 to 16. A job starts with
   the serial port, W = 1, D = 2 and SelectWIR low.
SELECT
   Sets SelectWIR for the following steps. A WIR opcode is loaded by a
   SHIFT with SelectWIR high, followed by an UPDATE, so every core's own
   opcodes come from its program.
PRPG
   Loads the taps and the state of the channel's PRPG for the following
   steps, as `PRPG`_ gives.
MASK
   Sets the static lane mask used by SHIFT with MASK mode 1. A set bit masks
   its lane. The mask is zero at the start of a job.
DCMP
   Sets the level and the capture-follow flag of each bit of ``dcmp_o`` for
   the following steps, as `Decompressor control`_ gives. Bit b of LEVEL and
   bit b of FOLLOW belong to ``dcmp_o[b]``. The other operand bits are
   reserved.
SHIFT
   Shifts N cycles, N from 1 to 2\ :sup:`24` − 1 (bits 31:24 of the count
   word must be zero). STIM = 0 streams the stimulus, STIM = 1 drives the
   fill value's low W bits in every cycle. EXP = 1 streams expected data.
   MASK mode 0 masks nothing, 1 uses the static mask, 2 streams a mask and
   3 masks every lane. RSP = 1 samples the responses and sends them to the
   MISR and compare, and RSP = 0 ignores them. COLLECT = 1 samples the
   responses too and packs every response bit into DATA records of the
   fail log (see `Collected data`_), whatever RSP and the mask are.
   PRPG = 1 takes the stimulus of every cycle from the phase shifter (see
   `Logic BIST`_) and needs STIM = 0, so no stimulus is streamed. Expected
   data and masks are streamed as EXP and MASK mode give.
CAPTURE and UPDATE
   One capture through WRCK, and one update, as `Timing schedule`_ gives.
ATSPEED
   Requests 1 to 4 capture pulses from the OCC with the given spacing code,
   launch-off-capture (LOS = 0) or launch-off-shift (LOS = 1). The window
   word gives the step length in cycles in bits 15:0, from 4 to 65535. For
   LOS, one data word follows that holds the W-bit launch stimulus in its
   low bits. The block holds ShiftWR high and drives that stimulus for the
   whole window. The OCC drives the core's own at-speed shift enable, which
   overrides ShiftWR and CaptureWR inside the wrapper during the window, so
   that the launch pulse shifts and the following pulses capture. The bit
   that the launch pulse shifts out is not sampled.
IDLE
   Waits N cycles, N ≥ 1.
POLL
   Waits for a memory BIST engine, as `POLL`_ gives. The count word gives
   the shift cycles N of each attempt, from 1 to 2\ :sup:`24` − 1 (bits
   31:24 must be zero). I is 0 to 65535 and LIMIT, the most attempts, 1 to
   65535. FILL, EXPECT and MASK are 32-bit words in shift-bit order, so bit
   0 is the first bit shifted. UPD = 1 adds an UPDATE to every attempt.
LBIST
   Runs a block of K patterns of L shift cycles each from the PRPG, as
   `LBIST`_ gives. K and L are count words, 1 to 2\ :sup:`24` − 1 (bits
   31:24 must be zero). AT = 0 captures each pattern with a CAPTURE step,
   and AT = 1 with an at-speed launch-off-capture step of the given pulses
   and spacing, whose window is bits 15:0 of the window word, from 4 to
   65535. With AT = 0 the window word is read but not used. LOS must be 0
   and MASK mode must not be 2. COLLECT = 1 packs the sampled responses of
   the block into DATA records.
PATTERN
   Marks a pattern boundary, sets the pattern index reported with
   failures, and gives L_p, the lines from the line holding this PATTERN
   word up to and including the line holding the next PATTERN's line-count
   word, or the END word.
MISR
   Loads the MISR taps and seeds the signature, in order with the
   responses: every earlier response has been compacted before it.
CHECK
   Compares the signature with the expected value, in order with the
   responses.
END
   Ends the program.

An instruction with an unknown opcode, a reserved bit set, or a field out of
range (a W above MAX_PORT_W, a serial port with W above 1, D below 2, a zero
count, a count word with bits 31:24 set, a window below 4, a POLL LIMIT
of zero, a SHIFT with both PRPG and STIM set, or an LBIST with a zero K or
L, MASK mode 2, LOS set, or AT set and a window below 4) aborts the job
with ILLEGAL_INSTR. An instruction, or any of its
extension or data words, that lies beyond PROG_LEN aborts the job with
LENGTH_ERROR, and so does a program without END. Both take effect at the
point of the schedule where the instruction would have run: every step
before it runs in full. Each instruction is checked in this order, and the
first check that fails gives the cause:

#. the instruction word lies beyond PROG_LEN (LENGTH_ERROR);
#. the opcode, a reserved operand bit or an operand field (ILLEGAL_INSTR);
#. an extension word lies beyond PROG_LEN (LENGTH_ERROR);
#. an extension word is out of range (ILLEGAL_INSTR);
#. the data words of a SHIFT run past PROG_LEN (LENGTH_ERROR);
#. with MODE.CRC_EN set, an END that is not the last word of the program
   (LENGTH_ERROR, see `Program CRC check`_).

Bits 31:16 of the window and line-count words, the window word of an
LBIST with AT = 0, and the bits of the fill
value and of the LOS launch word at or above W, are ignored.

Shift records
-------------

Each shift cycle has a record of the streamed fields, in the order
stimulus, expected, mask, each W bits wide with lane 0 at the least
significant bit. The records of one SHIFT are packed back to back from bit 0
of the first data word: bit j of the data is bit j mod 32 of data word
⌊j / 32⌋. The last data word is padded with zeros, and the next instruction
starts at the next word. A record can straddle word and line boundaries.
With B streamed bits per record, a SHIFT has ⌈N × B / 32⌉ data words.

Worked example
--------------

A program at PROG_BASE 0x8000_0004 that loads the WIR of a core with the
5-bit opcode 0b10110, then shifts two 3-lane parallel cycles with streamed
stimulus and expected data at D = 2 into a pattern, and checks the
signature:

====== ============ ================================================
Offset Word         Meaning
====== ============ ================================================
0x00   0x0200_0001  SELECT 1
0x04   0x1000_0000  SHIFT, STIM streamed, RSP = 0, no mask
0x08   0x0000_0005  N = 5
0x0C   0x0000_0016  stimulus 10110, bit 0 shifted first
0x10   0x1200_0000  UPDATE
0x14   0x0200_0000  SELECT 0
0x18   0x0100_0122  PORT W = 3, PAR = 1, D = 2
0x1C   0x3000_0000  MISR
0x20   0x0000_001B  taps low
0x24   0x0000_0000  taps high
0x28   0x0000_0000  seed low
0x2C   0x0000_0000  seed high
0x30   0x2000_0007  PATTERN 7
0x34   0x0000_0003  L_p = 3 (lines 3 to 5)
0x38   0x1000_0012  SHIFT, STIM streamed, EXP = 1, RSP = 1
0x3C   0x0000_0002  N = 2
0x40   0x0000_0E5D  records: stim 101, exp 011; stim 001, exp 111
0x44   0x3100_0000  CHECK
0x48   E_LO         expected signature low
0x4C   E_HI         expected signature high
0x50   0x3F00_0000  END
====== ============ ================================================

Each record is 6 bits: stimulus 101 (lanes 2 to 0) in bits 2:0, expected
011 in bits 5:3, then the second record in bits 11:6. The word at offset
0x40 is therefore 0b111_001_011_101 = 0xE5D. The program's first byte is at
offset 4 of line 0, so the PATTERN word is in line 3 and END in line 5.
E_LO and E_HI come from the program generator's simulation of the good
core.

Program CRC check
=================

With MODE.CRC_EN set, a job reads its whole program once in VERIFY and
checks it against PROG_CRC before it enters WAIT, so a corrupted or
misplaced program never holds power weight, never quiesces the core and
never reaches a wrapper. The run then checks the program again as it reads
it, so a program that changed in memory, or was corrupted on the bus,
between the pass and the run never yields a verdict.

The CRC
-------

The CRC is the CRC-32 of IEEE 802.3 and zlib: polynomial 0x04C11DB7,
reflected input and output, initial value 0xFFFFFFFF and final XOR
0xFFFFFFFF. It is taken over the PROG_LEN bytes from PROG_BASE in address
order, so software computes PROG_CRC with ``zlib.crc32`` over the program
image as it lies in memory. Each 32-bit word w of the program is the four
bytes w[7:0], w[15:8], w[23:16] and w[31:24], in that order.

For example, the two-word program PORT W = 1, D = 2 (0x0100_0100) followed
by END (0x3F00_0000) is the byte string 00 01 00 01 00 00 00 3F, and its
PROG_CRC is 0x4853_D050:

.. code-block:: python

   import struct, zlib
   image = struct.pack("<2I", 0x01000100, 0x3F000000)
   assert zlib.crc32(image) == 0x4853D050

The pass
--------

On entry to VERIFY the channel starts fetching its program from PROG_BASE
through its own ring, exactly as for a run. Every line the interpreter takes
from the ring goes to the CRC unit, one whole line per cycle, and is freed at
once. Only the program's own words are used from the partly used first and
last lines. Nothing is decoded, no step or fail record is made, PC does not
move and no PRM request or strobe is raised. VERIFY holds no power weight
and does not wait for admission.

The result of the pass is known after its last word, at most 4 cycles after
the cycle in which the interpreter takes the last line. CRC_RESULT takes the
computed value in that cycle, whether it matches or not, and keeps it until
the next pass of the channel ends with a result. A pass that ends by another
exit leaves CRC_RESULT unchanged. The value is then compared with PROG_CRC.
A program with PROG_LEN zero reads nothing, and its result, 0x0000_0000, is
known within 4 cycles of the entry.

* On a match, a queued job enters WAIT in the next cycle. A timed job stays
  in VERIFY, holding nothing but its empty ring, until timer + PREP_LEAD ≥
  START_TIME holds, and enters WAIT in the cycle after (in the next cycle if
  that already holds at the match). The fetch is reset and the program is fetched again from
  PROG_BASE when the job is admitted.
* On a mismatch, the job ends with OUTCOME ABORTED and cause CRC_ERROR,
  posted in the cycle after the result is known, and the channel returns to
  IDLE.

A pass can also end in these ways, each posted in its own cycle, with the
pass's outstanding reads discarded and the channel back in IDLE:

================================ ================ =============================
Event in VERIFY                  OUTCOME          Cause
================================ ================ =============================
ABORT write                      ABORTED          HOST_ABORT; TIMED_EN cleared
timer ≥ START_TIME (timed job)   MISSED           START_MISSED
bus error on a read of the pass  ABORTED          BUS_ERROR
uncorrectable line of the pass   ABORTED          ECC_ERROR, a cycle after the
                                                  line is taken
result differs from PROG_CRC     ABORTED          CRC_ERROR, a cycle after the
                                                  result
================================ ================ =============================

When several of these meet in one cycle, the one with the lowest cause code
wins, and any of them wins over a match in the same cycle (see `Events that
meet in one cycle`_). A periodic job advances START_TIME after every
occurrence, whether it was verified, missed or aborted, and verifies every
occurrence.

The check in the run
--------------------

With CRC_EN set, the CRC unit runs again over the lines that the run takes
into the interpreter, starting at PROG_BASE, and END must be the last word of
the program (the byte offset of END plus 4 equals PROG_LEN), so that the run
reads every word that the pass checked. An END elsewhere ends the job with
LENGTH_ERROR at the point of the schedule where the END would run.

When the last word is reached, that is at END, the run's value is compared
with PROG_CRC, and no compare is made before it. On a match END runs as
before. On a mismatch the job is aborted with CRC_ERROR in the cycle in which
END would run, as for an illegal instruction: every step before END runs in
full, OUTCOME is ABORTED and no verdict is posted. The run's value is not
shown in CRC_RESULT.

Sizing VERIFY_LEAD
------------------

A timed job enters VERIFY VERIFY_LEAD cycles before it would enter WAIT.
Choose VERIFY_LEAD no smaller than the pass time T_VERIFY below, so that the
pass has ended before the job is due in WAIT and the job keeps its whole
PREP_LEAD. A job whose pass ends later enters WAIT in the cycle after its
match, with less time left for PREP.

T_VERIFY counts from the first cycle in VERIFY to the cycle in which the
result is known. It depends on these values:

========= ===================================================================
Symbol    Value
========= ===================================================================
N         lines of the program, ⌈(PROG_BASE mod 16 + PROG_LEN) / 16⌉
B         bursts of the pass: the sum of ⌈n / MAX_BURST_BEATS⌉ over the 4 KB
          pages that hold n lines of the program each, at most
          ⌈N / MAX_BURST_BEATS⌉ plus the number of pages minus one
L         read latency bound, from the cycle in which an AR is first valid to
          the cycle in which its RLAST is on the bus, ARREADY waits included
K         channels that ask for or hold reserved read IDs during the pass
          (see `Memory reads and reordering`_), this channel included
========= ===================================================================

With R = FILL_SLOTS, M = RING_LINES / MAX_BURST_BEATS and the build's
constants,

   T_TURN = L + 9 + RING_LINES + NUM_SLOTS + NUM_CHANNELS

   P = ⌈max(T_TURN / M, K × (L + 7) / R)⌉

   W = ⌈(K − 1) / R⌉ × (L + 7)

   T_VERIFY = 8 + W + (B − 1) × P + B + T_TURN

T_TURN is the ring turn of a burst, from its grant to the request of the
burst that reuses its ring space: its latency plus the cycles to commit the
burst and read every unread line of the ring. P is the longest mean spacing
of the pass's grants, set either by the ring or by this channel's round
robin share of the reserve, W the longest wait for the first grant while
other channels hold the reserve, and B the cycles that grants to channels in
RUN can add. The constant 8 covers the 4 cycles from the entry to the first
burst request and the 4 cycles from the last line to the result. In the full
build T_TURN = L + 105, M = 4 and R = 4, and in the small build
T_TURN = L + 23, M = 2 and R = 2.

For example, a 4 KB program that starts on a line boundary (N = 256,
B = 16) at L = 300 in the full build takes at most
8 + 0 + 15 × 102 + 16 + 405 = 1959 cycles with no other channel sharing the
reserve, 8 + 307 + 15 × 307 + 16 + 405 = 5341 cycles with K = 4, and
8 + 1228 + 15 × 1228 + 16 + 405 = 20077 cycles with K = 16.

The bound assumes that the interpreter takes each line in the cycle it is
offered, which it does in VERIFY, and that L holds for every read of the
pass and of the channels counted in K. It is derived from the fetch path's
design and is not proved. It takes the round robin's share as exact over the
whole pass, so a single burst can come later than P after the one before it,
but the pass as a whole ends within T_VERIFY.

Response compaction and diagnosis
=================================

Every response cycle (a shift cycle of a SHIFT with RSP = 1) is sent, in
order, to the MISR and the compare logic with its expected data and mask. A
shift cycle of a SHIFT with COLLECT = 1 is a collected cycle. Response and
collected cycles are the sampled cycles, and they pass in order through the
channel's response queue. MISR and CHECK are response operations and act in
order with the sampled cycles. A program must place at most eight response
operations (a MISR counts two, a CHECK one) between two sampled cycles. A
job starts with taps and signature zero. The effective mask of a cycle is
the static mask, the streamed mask, all ones or zero, by MASK mode, with
every lane at or above W masked too. With m the effective mask and r the
response, the MISR update is

   s ← (s << 1) ⊕ (s[63] ? taps : 0) ⊕ zero_extend(r ∧ ¬m)

on 64 bits, so masked lanes enter as zero and a fully masked cycle still
advances the register. SIG_LO and SIG_HI read the signature at any time.

MODE selects the resolution.

========== ================================== ==========================================
Resolution Program contains                   Result
========== ================================== ==========================================
core       a CHECK at the end                 verdict PASS or FAIL; signature readable
pattern    a CHECK at each pattern's unload   one PATTERN fail record per failing
                                              CHECK; after every CHECK the signature
                                              is reloaded with the last seed
bit        streamed expected and mask data    one BIT fail record per shift cycle with a
                                              failing lane
========== ================================== ==========================================

A CHECK that mismatches counts one failure in every mode. In bit mode each
cycle with streamed expected data is also compared, and a cycle whose
failing lanes f = (r ⊕ e) ∧ ¬m are not all zero counts one failure. The
verdict of a job that reaches END is FAIL if FAIL_COUNT is not zero, and
PASS otherwise. FAIL_COUNT saturates at 2\ :sup:`32` − 1. After an abort by
ILLEGAL_INSTR, LENGTH_ERROR or CAPTURE_TIMEOUT, SIG and FAIL_COUNT hold
every response of the steps before the abort point. After any other abort
they are not specified.

Fail records
------------

A record of the log is one 128-bit beat, stored little-endian. Fail
records (KIND 1 and 2) report failures and DATA records (KIND 3) carry
collected response bits.

========= ============== ==================================================
Bits      Field          Value
========= ============== ==================================================
23:0      PATTERN        index of the latest PATTERN instruction (0 before
                         any)
27:24     CHANNEL        channel number
31:28     KIND           1 pattern, 2 bit, 3 DATA
55:32     POSITION       bit: shift cycle within its SHIFT, from 0;
                         pattern: 0; DATA: shift cycle of the first bit
63:56     COUNT          DATA: valid payload bits, 1 to 64; otherwise 0
127:64    PAYLOAD        bit: failing lanes f in 95:64, response r in
                         127:96 with its lanes at or above W zero;
                         pattern: the signature before the reload;
                         DATA: collected bits from bit 64 up, zero above
                         COUNT
========= ============== ==================================================

Collected data
--------------

A SHIFT with COLLECT = 1 numbers its response bits in lane order, then cycle
order: the bit of lane l in shift cycle p is bit b = p × W + l of the SHIFT,
for every lane below W, masked or not. DATA record r of the SHIFT (from 0)
holds bits 64r to 64r + 63 in PAYLOAD bits 64 up, its POSITION is ⌊64r / W⌋
and its COUNT is the smaller of 64 and N × W − 64r, so a SHIFT makes ⌈N × W
/ 64⌉ DATA records. A record is closed by the cycle that brings its 64th
bit, or by the SHIFT's last cycle, and the bits of one cycle can be split
over two records. The last cycle of a SHIFT can therefore close two records
when W does not divide 64. PATTERN is the SHIFT's pattern index.

A DATA record is not a failure. It changes neither FAIL_COUNT nor the
verdict. The records of a channel enter the log in the order in which they
are made: fail records and DATA records in the order of their cycles and
response operations, and when one cycle both fails in bit mode and closes
DATA records, the fail record first. The record that is being packed when
the job is aborted is lost.

Fail log
========

The log is a ring of 2\ :sup:`SIZE_LOG2` records at LOG_BASE, which must be
aligned to the ring's size. Record n of the log, counting from zero since
the log was enabled, is written at LOG_BASE + 16 × (n mod 2\ :sup:`SIZE_LOG2`).
LOG_WPTR counts the records written and acknowledged. Software owns
LOG_RPTR and writes it as the count of records it has read. Both counts run
freely and wrap at 2\ :sup:`32`.

Each channel has a staging register for two records. Staged records move, in
order within a channel and round robin over the channels, into one record
queue, and each one reserves its place in the ring as it moves. The writer
sends bursts of up to 16 records in the order the records were reserved,
with up to 16 bursts outstanding, and advances LOG_WPTR by the records of
each burst as its B response arrives.

A channel's record is dropped, and counted in OVERFLOW_COUNT, when

* the job has already logged LOG_CAP records,
* the record is a fail record of a response cycle that is not collected,
  or of a CHECK, and the channel's staging has no free place,
* the ring has no free place (reserved − LOG_RPTR = 2\ :sup:`SIZE_LOG2`),
* the log has stopped after a write error,
* the record is a fail record (KIND 1 or 2) and an earlier record of the
  job was dropped, or
* an earlier DATA record of the job was dropped.

The first drop of a job sets TRUNCATED. From then on the channel logs no
fail record in that job, so the fail records in memory are always an exact
prefix of the job's fail records, whatever the bus timing. DATA records
are still logged under the first four rules, and the first dropped DATA
record ends the channel's log for the job. A channel's log is therefore
its sequence of records, in order, with every fail record after the first
dropped record left out, cut after the first dropped DATA record. Every
record that is not logged is counted in OVERFLOW_COUNT. A scan test never
waits for the log and an accepted record never waits for software.

The records of a collected cycle (its DATA records and its fail record) are
never dropped for want of staging. The cycle's response waits in the
response queue until the staging has room for them, and the port engine
holds as `Collect hold`_ gives. So repair data is lost only at the cap, at
a full ring, after a write error, with the log disabled or behind an
earlier dropped DATA record, and in each case the loss is counted,
TRUNCATED is set and LOG_TRUNCATED is posted with the outcome. A dropped
fail record does not stop the DATA records of the job.

With LOG_CTRL.EN clear no fail record is logged or counted as dropped, and
FAIL_COUNT still counts. Every DATA record made with EN clear is counted in
OVERFLOW_COUNT and sets TRUNCATED, so a job that collects with the log
disabled ends with LOG_TRUNCATED. When a write takes EN from 0 to 1 while
the log has not stopped, LOG_WPTR and the reserved count return to zero, so
you write LOG_RPTR = 0 together with it. No record is on its way into the
log then, because the write is refused unless every channel is IDLE. A
write that finds EN already set leaves them as they are.

A B response with SLVERR or DECERR sets LOG_STATUS.ERROR and stops the log.
LOG_WPTR does not move for that response or any later one, no further AW is
issued, and every record that is queued, staged or in a burst not yet
acknowledged is dropped and counted. Each job that loses a record this way
posts LOG_ERROR with its outcome. The count of lost records is complete
within 300 cycles of the last B response. Writing one to LOG_STATUS.ERROR
then restarts the log at the next record. A restart written while a burst
is outstanding, or before that count is complete, is ignored and ERROR
stays set.

LOG_CAP counts the records of the job, of both kinds, accepted into the
staging register. A LOG_RPTR write frees ring places from the cycle after it
takes effect. The writer fills in the CHANNEL field of every record.

Compare self-test
=================

A self-test job checks the channel's own response path while the core
keeps running in mission mode. The port engine runs the program as in any
job, but every response it samples is the stimulus it drove in the same
shift period, looped back inside the block. The wrapper is not touched,
because the channel is never isolated. Because the response is known exactly,
a program whose expected data differs from its stimulus in chosen bits
fails in exactly those bits, after masking, in every resolution. Software
then checks that the sampling, the MISR, the compare, the fail records and
the log give that answer and no other.

You select self-test with MODE.SELF_TEST. It is a set-up bit like CRC_EN,
so it can be written only while the channel is IDLE and it holds for the
whole job. It combines with every resolution and with CRC_EN.

What a self-test job does
-------------------------

A self-test job is started queued, timed or periodic, scheduled, admitted
against the budget, fetched (with its pass when CRC_EN is set), decoded and
run exactly as any other job. These are the only differences.

#. No PRM handshake is made. ``prm_quiesce_req_o`` and
   ``prm_isolate_req_o`` stay low for the whole job, and
   ``prm_quiesce_ack_i`` and ``prm_isolate_ack_i`` are ignored, whatever
   they do. ``wrstn_o`` stays low for the whole job. The channel is never
   isolated, so the gating of `Strobe gating`_ keeps WRCK, SelectWIR,
   ShiftWR, CaptureWR, UpdateWR, ``occ_req_o`` and every bit of ``dcmp_o``
   low at the pins.
#. No OCC request is raised. An at-speed capture step runs its window for
   its programmed length, and the next step begins when the window ends.
   The DRAIN wait for the capture handshake is met at once.
   ``occ_pulses_o``, ``occ_spacing_o`` and ``occ_los_o`` are loaded only
   with a request, so they keep their values.
#. Every sampled response is looped back as `Loopback`_ gives, and
   ``wso_i`` and ``wpo_i`` are ignored.

WSI and WPI are driven as in any job, with the stimulus, fill and launch
values of `Timing schedule`_. The wrapper ignores them, because it sees no
WRCK. The timing schedule, the pattern boundaries, the collect hold, the
MISR, the compare, the fail and DATA records, the log, the verdict,
FAIL_COUNT, the signature, STATUS and every other register behave as for
any job.

A self-test job draws no test power from the core, so you can give it a
WEIGHT of zero.

Loopback
--------

The response of shift period p is taken at the usual sample point, in
cycle k = L − 1 of the period. It is the stimulus that the block drives in
period p, which is the value that ``wsi_o`` or ``wpi_o`` shows in that
cycle.

=================== ===========================================================
Step                Response
=================== ===========================================================
serial SHIFT        lane 0 is the WSI bit of the period, and lanes 1 and above
                    are zero
parallel SHIFT at   lanes 0 to W − 1 are the W lanes of WPI of the period, and
width W             lanes W and above are zero
POLL attempt        shift bit j is FILL[j mod 32], the bit driven for it
=================== ===========================================================

The stimulus of a SHIFT period is its streamed record or its fill value,
so every response is known from the program alone.

The response R of a POLL attempt is therefore FILL with every bit at or
above min(N × W, 32) cleared, the same in every attempt. A POLL matches in
its first attempt when (R ⊕ EXPECT) ∧ ¬MASK is zero, and otherwise it
times out after LIMIT attempts with POLL_TIMEOUT. COLLECT packs the
looped-back bits into DATA records, numbered as `Collected data`_ gives.

Causes in a self-test job
-------------------------

A self-test job can end with every outcome and cause of a normal job except
these four, which need the PRM or the OCC:

================= ==============================================
Cause             Why it cannot occur
================= ==============================================
CAPTURE_TIMEOUT   no OCC request is raised
QUIESCE_TIMEOUT   no quiesce request is raised
ISOLATE_TIMEOUT   no isolate request is raised
ISOLATION_LOST    the PRM acknowledges are ignored
================= ==============================================

HOST_ABORT, START_MISSED, WEIGHT_ERROR, BUS_ERROR, ILLEGAL_INSTR,
LENGTH_ERROR, UNDERRUN, POLL_TIMEOUT, CRC_ERROR and ECC_ERROR abort it as
they abort any job, and DONE, FAIL, LOG_TRUNCATED, LOG_ERROR and
ECC_CORRECTED are posted with its outcome. RELEASE_TIMEOUT can come only
from the DRAIN wait, which HS_TIMEOUT still limits, because RELEASE has
nothing to wait for. A self-test job therefore posts RELEASE_TIMEOUT at most
once. No cause is added for self-test.

Lifecycle of a self-test job
----------------------------

The job passes through the usual states with this timing.

======== =====================================================================
State    In a self-test job
======== =====================================================================
PREP     weight counted, first fill and decode run, no PRM handshake and no
         isolation wait; the channel enters ARMED in the cycle after the
         first cycle in which the first fill is complete and the first timed
         step and its data are queued
ARMED    dispatch as in any job
RUN      the first step begins T_START = 4 cycles after the dispatch cycle,
         although no strobe shows it at the pins
DRAIN    as in any job, with the capture handshake already closed
RELEASE  exactly one cycle; the outcome is posted in the next cycle
======== =====================================================================

START_MISSED, aborts in every state and the events of `Events that meet in
one cycle`_ are handled as in any job.

Building a known-answer self-test
---------------------------------

You write a self-test program as you would write a program for a core, with
one difference: you know every response in advance, because it is the
stimulus of the same cycle. Set up the channel as for any job, with
MODE.SELF_TEST set, the resolution you want to test in MODE[1:0], the log
enabled, and LOG_CAP and the log ring large enough for every record the
program makes. Then start the job queued, timed or periodic.

A program that exercises the whole response path contains the following.

* Stimulus. Stream the stimulus (STIM = 0) so that every lane below W takes
  both values. Cover the serial port and the parallel widths that your cores
  use, MAX_PORT_W included.
* Chosen mismatches. In bit mode, stream expected data equal to the stimulus
  except in the bits where you want a failure. Flip every lane below W at
  least once with stimulus 0 and expected 1, and at least once with
  stimulus 1 and expected 0, so that a compare lane stuck at either value
  is found.
* Masked mismatches. Place further mismatches in masked lanes under each
  kind of mask: the static mask (MASK instruction and MASK mode 1), a
  streamed mask (mode 2) and mode 3, which masks every lane. A good block
  reports none of them. Put unmasked mismatches in other lanes of the same cycles, so
  that a mask that masks too much is found as well.
* Fully masked cycles. Include cycles in which every lane is masked, by
  mode 3 or by a streamed mask of all ones. They count no failure and still
  advance the MISR with zero.
* A signature check. Load the MISR with taps and a seed of your choice, and
  choose them so that every bit of the taps and of the signature takes part.
  Check the signature with CHECK against the value you computed. In core
  mode this CHECK decides the verdict. In pattern mode place a CHECK at the
  end of each pattern, and give one of them an expected value that you
  changed on purpose, so that one PATTERN record is expected.
* POLL. Give a POLL an EXPECT equal to R in the compared bits and expect it
  to match in its first attempt, with POLL_ATTEMPTS 1 and POLL_RESP equal
  to R. A POLL whose EXPECT differs in a compared bit ends the job with
  POLL_TIMEOUT after LIMIT attempts, so test it in a job of its own.
* COLLECT. A SHIFT with COLLECT = 1 writes its stimulus bits to the log as
  DATA records, which exercises the collect path, the staging and the
  collect hold.

You compute the answer by running the rules of `Response compaction and
diagnosis`_ over the program, with the response r of every sampled cycle set
to its stimulus as `Loopback`_ gives. For each response cycle, with m its
effective mask and e its expected data, the failing lanes are
f = (r ⊕ e) ∧ ¬m. The answer is:

* the signature, by the MISR update with r, from the taps and seed of each
  MISR instruction and the reloads of pattern mode;
* one failure and one BIT fail record (its pattern index, its shift cycle,
  f and r) for each cycle with streamed expected data and f not zero, in bit
  mode;
* one failure for each CHECK whose expected value differs from the
  signature, and in pattern mode its PATTERN record with the signature
  before the reload;
* the DATA records of every collected SHIFT;
* the verdict FAIL if the answer has any failure, and PASS otherwise.

Then judge the job by these results.

================== ==========================================================
Result             Expected
================== ==========================================================
STATUS             OUTCOME DONE, the verdict of the answer, cause DONE and
                   TRUNCATED clear
CAUSE              DONE of the job, and FAIL when the verdict is FAIL
FAIL_COUNT         the failures of the answer
SIG_LO, SIG_HI     the final signature of the answer
OVERFLOW_COUNT     zero
log                the records of the answer, in order, each with the
                   channel's number
POLL_ATTEMPTS,     1 and R of the latest POLL
POLL_RESP
================== ==========================================================

OVERFLOW_COUNT is zero only while no record is dropped by the rules of
`Fail log`_. Under those rules a fail record of a cycle that is not
collected is dropped when the channel's staging is full, which can happen
when several channels log fail records at a small divide at the same time.
A job with TRUNCATED set then holds only a prefix of the answer's fail
records in the log, so you run it again with fewer channels logging before
you judge its records.

Note that a good self-test with chosen mismatches ends with verdict FAIL.
What shows a good response path is that every result equals the answer.
A difference points to the part at fault. A chosen mismatch that is
missing in one lane points to a stuck compare lane, a masked mismatch that
is reported to a mask that masks too little, a missing unmasked mismatch
beside a masked one to a mask that masks too much, a wrong signature with
correct fail records to the MISR, and a record that is missing while
FAIL_COUNT is right to the fail log.

Self-test example
-----------------

This bit-mode program (MODE = 0x22) shifts four cycles on two parallel lanes
at D = 2. Each record streams stimulus, expected data and a mask, two bits
each, in bits 1:0, 3:2 and 5:4.

====== ============ ================================================
Offset Word         Meaning
====== ============ ================================================
0x00   0x0100_0121  PORT W = 2, PAR = 1, D = 2
0x04   0x3000_0000  MISR
0x08   0x0000_001B  taps low
0x0C   0x0000_0000  taps high
0x10   0x0000_0001  seed low
0x14   0x8000_0000  seed high
0x18   0x1000_001A  SHIFT, STIM streamed, EXP = 1, MASK mode 2, RSP = 1
0x1C   0x0000_0004  N = 4
0x20   0x00CC_4589  four records of 6 bits
0x24   0x3100_0000  CHECK
0x28   0x0000_00C8  expected signature low
0x2C   0x0000_0000  expected signature high
0x30   0x3F00_0000  END
====== ============ ================================================

PROG_LEN is 0x34. The records and the answer, with lane 1 written first:

===== ========= ======== ==== ============= ========== =====================
Cycle Stimulus  Expected Mask Failing lanes r ∧ ¬m     Signature after
      (= r)     e        m    f                        the cycle
===== ========= ======== ==== ============= ========== =====================
0     01        10       00   11            01         0x0000_0000_0000_0018
1     10        01       01   10            10         0x0000_0000_0000_0032
2     00        01       00   01            00         0x0000_0000_0000_0064
3     11        00       11   00            00         0x0000_0000_0000_00C8
===== ========= ======== ==== ============= ========== =====================

Lane 0 fails with stimulus 1 in cycle 0 and with stimulus 0 in cycle 2, and
lane 1 with stimulus 0 in cycle 0 and with stimulus 1 in cycle 1. The
mismatch of lane 0 in cycle 1 is masked, and cycle 3 is fully masked. The
seed has bit 63 set, so the first update folds in the taps. The CHECK
matches, so the job ends DONE with verdict FAIL, FAIL_COUNT 3 and SIG
0x0000_0000_0000_00C8. The log holds three BIT records (KIND 2, PATTERN 0,
COUNT 0) with POSITION 0, 1 and 2, failing lanes 0b11, 0b10 and 0b01 in
bits 95:64, and responses 0b01, 0b10 and 0b00 in bits 127:96.

Memory reads and reordering
===========================

Each channel's program is fetched into its ring of RING_LINES lines.
Bursts are the smallest of 16 beats, the lines left in the program and the
lines up to the next 4 KB boundary. A channel may have bursts outstanding
up to its free ring space. Returned data is committed to the ring in program
order, whatever the return order. A channel whose first fill is complete
asks for no burst until its dispatch, although the decode ahead in PREP and
ARMED goes on taking lines and frees ring space. It asks for the bursts
that refill that space once it is in RUN, and so enters RUN holding no read
ID.

FILL_SLOTS of the NUM_SLOTS read IDs are a reserve for first fills and CRC
passes. Channels in RUN are served first but never hold more than NUM_SLOTS −
FILL_SLOTS IDs together (12 of 16 in the full build, 2 of 4 in the small
build). Channels in PREP, ARMED or VERIFY share the reserve round robin and
never hold more than FILL_SLOTS IDs together. One exception keeps a stream
of RUN grants from holding a fill or pass back: a channel in PREP, ARMED or
VERIFY that could have been served in a cycle won by RUN is served in the
next cycle, ahead of RUN. Running channels therefore
cannot starve first fills and passes, and first fills and passes cannot
starve running channels. The delivery target of `Targets`_ applies with the
reserve in place. A burst keeps the kind of ID it was granted until its
RLAST.

On every exit of a job from VERIFY, PREP, ARMED or RUN, every read of the channel
still outstanding, including one still waiting for ARREADY, is discarded:
its beats are accepted and dropped and a SLVERR or DECERR on it is ignored.
The channel starts fetching for a new job only after its discarded reads
have all returned. A bus error on a read of the current job aborts the job
with BUS_ERROR.

Ring ECC
========

Every 128-bit line written into a channel's ring is stored with 16 check
bits, and every line that a channel reads from its ring is checked, and
corrected where it can be, before any of its words reach the interpreter.
One flipped bit in either half of a stored line is corrected, and two in
the same half are detected. The check adds no cycle to the fetch path, so
the delivery figures and every timing rule of this document hold as
before.

The code
--------

Each 64-bit half of a line is one codeword of a Hsiao (72,64) code. Half h
(0 or 1) holds line bits 64h + 63 to 64h, where line bit 0 is bit 0 of
the AXI beat that carried the line. A codeword has 72 positions. Positions
0 to 63 are the data bits of the half, and positions 64 to 71 are its check
bits 0 to 7.

Each position has an 8-bit column of the H matrix, in which bit r belongs
to row r. Check bit r has the weight-1 column 1 << r. Data bit j has the
column in the table below. Bits 0 to 55 take the 56 columns of weight 3 in
increasing order, and bits 56 to 63 take the complements of the weight-3
columns {i, i + 1, i + 3 mod 8} for i = 0 to 7. Every column has odd
weight, and every row has 26 ones among the data columns. The table is
printed by ``python3 dv/scripts/gen_ecc_table.py --format rst``, the
script that also generates the column table of the RTL package.

========== ===== ===== ===== ===== ===== ===== ===== =====
Data bits  +0    +1    +2    +3    +4    +5    +6    +7
========== ===== ===== ===== ===== ===== ===== ===== =====
0-7        0x07  0x0B  0x0D  0x0E  0x13  0x15  0x16  0x19
8-15       0x1A  0x1C  0x23  0x25  0x26  0x29  0x2A  0x2C
16-23      0x31  0x32  0x34  0x38  0x43  0x45  0x46  0x49
24-31      0x4A  0x4C  0x51  0x52  0x54  0x58  0x61  0x62
32-39      0x64  0x68  0x70  0x83  0x85  0x86  0x89  0x8A
40-47      0x8C  0x91  0x92  0x94  0x98  0xA1  0xA2  0xA4
48-55      0xA8  0xB0  0xC1  0xC2  0xC4  0xC8  0xD0  0xE0
56-63      0xF4  0xE9  0xD3  0xA7  0x4F  0x9E  0x3D  0x7A
========== ===== ===== ===== ===== ===== ===== ===== =====

Check bit r of a half is the XOR of the data bits j of that half whose
column has bit r set. The check of a half recomputes its check bits from
the stored data, and its syndrome s is the stored check bits XOR the
recomputed ones.

======================== ============= ======================================
Syndrome s of a half     Half is       Data used
======================== ============= ======================================
0                        clean         as stored
the column of data bit j corrected     as stored, with data bit j inverted
1 << r                   corrected     as stored (check bit r was flipped)
any other value          uncorrectable none
======================== ============= ======================================

A line is uncorrectable when either half is uncorrectable. It is corrected
when neither half is uncorrectable and at least one half is corrected, and
clean otherwise. Because every column has odd weight, two flipped
positions in one codeword always give a nonzero syndrome of even weight, so
the half is uncorrectable.

Storage
-------

Each bank of the ring RAM has a check-bit RAM beside its data RAM. The
check bits of a line are kept at the same row as its data and are written
and read in the same cycles. The check word of a row holds the check bits
of half 0 in bits 7:0 and those of half 1 in bits 15:8. Bits 31:16 are
written as zero and ignored on a read.

Line i of the ring of channel c is row (RING_LINES / NUM_BANKS) × c +
i / NUM_BANKS of bank i mod NUM_BANKS, that is row 16c + i / 4 of bank
i mod 4 in the full build, and row 8c + i of bank 0 in the small build.
Program line n of a job, counted from the line that holds the byte at
PROG_BASE, is written into ring line n mod RING_LINES. The ring restarts at
line 0 at every job start, at the start of every pass and after a match.

A line is read only after it has been written in the current job, and
every write stores a whole line with its check bits, so the contents of the
RAMs at power-up never raise an error.

Writing and reading lines
-------------------------

The check bits are computed from each R beat in the pipeline stage that
already registers the beat for its bank write, so a beat reaches the RAM in
the cycle it did without the check. A burst commits only after its last
beat is in the RAM. The burst is marked done at the clock edge that writes
its last beat, its lines commit in the next cycle, and the first of them
can be read a cycle after that. No line is ever read before the beat that
fills it has been written in the current job. Note that this holds for a
burst of one line as well, such as the first burst of a program whose
PROG_BASE is 0x...0FF4, which a 4 KB boundary cuts after one line. The
read ID of a burst can still be granted again from its RLAST on.

A line read from a bank returns to its channel two cycles after the read
is granted, and it is checked in that cycle on the bank's registered read
data. A clean or corrected line goes into the channel's line buffer with
its corrected data. The check takes no pipeline stage, so the line buffer
and the delivery figures are unchanged.

Checked lines in a channel
--------------------------

A line that returns to its channel is taken and checked, unless it returns
in the cycle of the channel's exit or start (see `Events that meet in one
cycle`_).

============== ==============================================================
Line taken     Effect
============== ==============================================================
clean          pushed into the line buffer
corrected      pushed into the line buffer with the corrected data, counted
               in ECC_CORR_COUNT, and ECC_CORRECTED is posted with the job's
               outcome
uncorrectable  not pushed, counted in ECC_ERR_COUNT, and the job is aborted
               with ECC_ERROR (see `Abort timing`_)
============== ==============================================================

After an uncorrectable line the channel sends no further line read for the
rest of the job, and lines whose reads are already under way are dropped
unchecked and not counted. A channel takes at most one line per cycle, so a
job counts at most one uncorrectable line and raises ECC_ERROR at most
once. No word of an uncorrectable line reaches the interpreter or the CRC
unit.

A line is checked when the channel takes it from the ring, ahead of the
interpreter, and not when its words run. A job whose program goes on past
END is therefore aborted by an uncorrectable line that holds only words
behind END, if the channel takes it before the job leaves RUN.

ECC_CORRECTED is posted with the outcome of every job for which a
corrected line was taken, whatever the outcome. Lines taken in the job's
pass count, so a verified job keeps a correction of its pass through WAIT
to its posting.

Abort timing
------------

Let g be the cycle in which an uncorrectable line is read from its RAM (the
cycle in which the line's bank RAM is enabled for a read of its row). The
line returns to its channel and is checked in cycle g + 2, and cycle g + 3
is the abort cycle of ECC_ERROR.

* In PREP, ARMED or RUN the job is aborted as for any other cause (see
  `Aborts`_). In RUN every strobe is low, ``wrck_o`` is parked low and
  ``wrstn_o`` is low no later than cycle g + 7, and ``dcmp_o`` is zero
  from cycle g + 4.
* In VERIFY the pass ends as a bus error of the pass does, and OUTCOME
  ABORTED with cause ECC_ERROR is posted in cycle g + 3.
* A line taken in the last cycle before the job enters DRAIN raises its
  ECC_ERROR in the first DRAIN cycle, where it changes nothing. The line is
  still counted.

Counters and events
-------------------

ECC_CORR_COUNT counts the corrected lines and ECC_ERR_COUNT the
uncorrectable lines that channels have taken since reset, in every state
that reads the ring (VERIFY, PREP, ARMED and RUN), whatever becomes of the
job. Each saturates at 0xFFFFFFFF. Lines of one kind taken from several
banks in one cycle add their number. A write of any value clears the
counter.

A line taken in cycle t is counted at the end of cycle t + 1, so a read
whose access phase begins in cycle t + 2 or later sees it.
ECC_EVENT changes in the same cycle as the counters. It records the latest
corrected or uncorrectable line. Of several lines counted in one cycle it
records an uncorrectable line before a corrected one, and then the line of
the lowest bank. A clean line is not recorded.

====== ============== ==========================================================
Bits   Field          Value
====== ============== ==========================================================
7:0    SYNDROME0      syndrome of half 0
15:8   SYNDROME1      syndrome of half 1
23:16  ROW            bank row of the line
25:24  BANK           bank of the line, 0 in the small build
30     UNCORRECTABLE  1 for an uncorrectable line, 0 for a corrected one
31     VALID          a line has been recorded since reset
====== ============== ==========================================================

A corrected half shows the column of its flipped position, and a clean half
shows 0. VALID stays set until reset.

Error injection
---------------

ECC_INJECT lets you check the code and its reporting in the field. It flips
one or two stored bits of one codeword in the next line written into a
channel's ring, and then clears itself.

====== ============== ==========================================================
Bits   Field          Value
====== ============== ==========================================================
3:0    CHANNEL        channel whose next written line is touched
4      CODEWORD       0: line bits 63:0 and check bits 7:0 of the row (half 0),
                      1: line bits 127:64 and check bits 15:8 (half 1)
5      TWO            1: flip POSITION1 as well
14:8   POSITION0      position in the codeword, 0 to 63 for a data bit and 64 to
                      71 for a check bit
22:16  POSITION1      second position, used when TWO is set
31     ARMED          1 while an injection is pending
====== ============== ==========================================================

A write sets every field. Writing ARMED as one arms an injection, and
writing it as zero cancels a pending one. The writes that `Refused
accesses`_ lists for ECC_INJECT change nothing, so the two positions of an
injection are always different positions of one codeword and always make
it uncorrectable. With TWO clear, POSITION1 is kept and read back but not
used.

The injection is taken by the first beat of CHANNEL that is written into
the ring while it is pending. The check bits are computed from the beat as
it arrived, and the named positions of the chosen codeword are inverted in
what is stored, so the line reads back with exactly the flips you asked
for. A beat that is not written into the ring does not take the injection:
a beat dropped because of a job exit, and a beat that carries an error
response or follows one in its burst. The beats of a pass do take it. One
injection touches exactly one line, even when the channel's beats are
written in consecutive cycles, and no other write is ever touched.

A beat on the R channel in cycle b is written into its bank in cycle b + 2.
It takes the injection when it is the first beat of CHANNEL to be written
since the arming, and ECC_INJECT held ARMED in cycle b + 1, so a beat on
the bus in the cycle in which the arming write completes, or later, can
take it. ARMED then reads as zero from cycle b + 3, unless ECC_INJECT is
written again. A write of ECC_INJECT that completes in cycle b + 1 or later
is a new arming, and the beat of cycle b does not clear it. It stays
pending, with ARMED read as one, until a beat of its CHANNEL on the bus in
the cycle in which the write completes or later is written into the ring,
or another write changes it. A write that cancels or changes an injection
acts on the beats on the bus from the cycle in which it completes, so a
beat one cycle earlier can still take the injection that was pending
before.

Checking the ECC at key-on
--------------------------

You can test the whole path at key-on with a short program that is known
to pass. With its channel in IDLE:

#. Read ECC_CORR_COUNT and ECC_ERR_COUNT, or clear them.
#. Write ECC_INJECT with the channel, CODEWORD 0, one POSITION0, TWO clear
   and ARMED set, then start the job. Expect ECC_CORR_COUNT to rise by one,
   ECC_EVENT to show a corrected line with the column of that position in
   SYNDROME0, ARMED to read zero, and the job to end DONE with verdict PASS
   and ECC_CORRECTED set in CAUSE.
#. Write ECC_INJECT again with TWO set and a second position, and start the
   job again. Expect ECC_ERR_COUNT to rise by one, ECC_EVENT to show an
   uncorrectable line, and the job to end ABORTED with cause ECC_ERROR.

With MODE.CRC_EN set, the injected line is a line of the pass, so the
uncorrectable line ends the job in VERIFY, before it holds any power weight
or touches the core. A touched line that the job never reads, because the
job ended first, is not counted.

Integration with the clock controller
=====================================

The block does not make capture pulses. For an at-speed capture it parks the
wrapper, asks the OCC for the pulses through one four-phase handshake and
starts the next step when the window ends. The OCC owns the core's
functional clock and the core's own at-speed shift enable. The block owns
every wrapper input (WRCK, WRSTN, SelectWIR, ShiftWR, CaptureWR, UpdateWR,
WSI and WPI), and the OCC must never drive them.

Each step of the handshake falls in a cycle of the window, counted from 0
at the first cycle of the at-speed step. "Seen" means sampled on the clock
edge that ends the cycle.

=========== ============================================= ==============================================
Cycle       Block                                         OCC
=========== ============================================= ==============================================
0           raises ``occ_req_o`` with ``occ_pulses_o``,
            ``occ_spacing_o`` and ``occ_los_o``; WRCK
            low; CaptureWR high (LOC), or ShiftWR high
            and the launch stimulus on WSI or WPI (LOS)
1 to a − 1                                                gives occ_pulses_o + 1 pulses, spaced by
                                                          occ_spacing_o
a                                                         ``occ_ack_i`` high, after the last pulse
a + 1       drops ``occ_req_o``
b                                                         ``occ_ack_i`` low, after it has seen the
                                                          request low
window − 1  last cycle: the handshake must be closed
            (b ≤ window − 1)
window      next step starts
=========== ============================================= ==============================================

The block holds the fields stable while the request is high and keeps the
wrapper as in cycle 0 for the whole window, so every pulse that the OCC
gives between the request and its acknowledge finds the wrapper parked. The
spacing code is passed as the program gives it, and its unit is the OCC's.
You choose the window from the OCC's figures, so that its latency to the
first pulse, the pulse train at the largest spacing code that your programs
use and both edges of the acknowledge fit in it. A window too short ends in
CAPTURE_TIMEOUT, and the OCC must then still complete the handshake. A
self-test job raises no request, and its at-speed step simply runs the
window for its programmed length without CAPTURE_TIMEOUT.

Launch-off-capture
------------------

With ``occ_los_o`` low the OCC keeps the at-speed shift enable low and every
pulse captures into the core's chains. CaptureWR stays high for the whole
window.

Launch-off-shift
----------------

With ``occ_los_o`` high the ATSPEED instruction carries one shift record,
the launch stimulus, and the block drives it on WSI or WPI with ShiftWR high
for the whole window. The OCC asserts the core's at-speed shift enable for
the first pulse only. That pulse shifts the chains one bit from the wrapper's
scan inputs, and the following pulses capture with the shift enable low. The
at-speed shift enable overrides ShiftWR and CaptureWR inside the wrapper for
the window. The bit that the launch pulse shifts out is not sampled, and an
LOS capture of one pulse is a launch shift only.

Compressed cores
================

A compressed core holds a linear decompressor between its WPI lanes and its
internal scan chains, and an XOR space compactor between those chains and its
WPO lanes, both inside its wrapper. The block treats the decompressor's
inputs as W parallel lanes. A compressed load is a SHIFT of W channel bits
per cycle, with streamed stimulus, and its responses are the compactor
outputs on WPO, sampled as for any parallel port. The block does not know
how the core expands or compacts the data, and the delivery figures hold
unchanged, because the stimulus rate per shift cycle is the same.

The block drives the decompressor's control through ``dcmp_o``. The meaning
of each bit is the core's, as WIR opcodes are, and typical uses are an
update or reset of the decompressor at each capture, a bypass, a
configuration select or a low-power shift. What each bit sees follows from
`Decompressor control`_.

* Every bit is stable across every WRCK edge of a step, and changes only
  while WRCK and UpdateWR are low.
* A bit with FOLLOW set is high across the WRCK edge of every CAPTURE step
  and across every pulse that the OCC gives in the window of an at-speed
  step, LOC or LOS. So a decompressor that resets or updates on the capture
  clock while that bit is high starts each load from a known state, with no
  instruction per pattern.
* A bit that the program sets with LEVEL stays high in every step from the
  next one to the next DCMP that clears it, through boundary waits.
* Every bit is low before dispatch, after the job, while isolation is not
  acknowledged and from the cycle after an abort cycle on, so the core sees
  its decompressor controls at rest whenever the wrapper is not under test.

The decompressor's initialization cycles are ordinary shift cycles. The
program streams their channel data like the rest of the load and masks the
responses that the shift moves out in those cycles, with MASK mode 3 or a
streamed mask.

Logic BIST
==========

A channel can make pseudo-random stimulus on chip, so that a long logic
BIST test of a core costs a few program words and no memory bandwidth. Each
channel's port engine holds a PRPG, a 64-bit register with programmable
taps, and a fixed phase shifter that spreads the PRPG state over the 32
lanes. A SHIFT with the PRPG source drives the phase shifter's lanes instead
of streamed stimulus, and the LBIST instruction runs a whole block of
pseudo-random patterns from four words. Responses are compacted, compared
and logged as for any SHIFT, so stored and pseudo-random patterns can be
mixed in one program and judged in every resolution.

PRPG
----

The PRPG state s and its taps t are 64 bits wide. In every shift period of
a SHIFT that takes PRPG stimulus the state steps once:

   s ← (s << 1) ⊕ (s[63] ? t : 0)

The PRPG instruction loads t and s, in order with the steps. It takes
effect at the start of the first step behind it, so the first PRPG shift
period after it uses the new seed. Of two PRPG instructions with no step
between them the later one applies. Taps and state are cleared when a job is
admitted (enters PREP), together with the counters of the channel page, and
hold their values after the job ends.

Bit b of s is X\ :sup:`b` in a Galois register whose characteristic
polynomial is x\ :sup:`64` plus the polynomial of t, so taps of a primitive
polynomial give a sequence of period 2\ :sup:`64` − 1 from any state but
zero. The recommended taps are 0x0000_0000_0000_001B, the primitive
polynomial x\ :sup:`64` + x\ :sup:`4` + x\ :sup:`3` + x + 1. A zero state
stays zero.

The state can be read at any time through PRPG_LO and PRPG_HI. A read of
PRPG_LO returns bits 31:0 of the state in the first cycle of its access
phase and copies bits 63:32 of that same state into the register that
PRPG_HI returns, so a PRPG_LO read followed by a PRPG_HI read gives one
state even while the PRPG steps.

Phase shifter
-------------

Lane l of the PRPG stimulus, for l from 0 to 31, is the XOR of three state
bits:

   lane l = s[A_l] ⊕ s[B_l] ⊕ s[C_l]

with s the state before the period's step, so the stimulus of the first
period after a PRPG instruction is taken from the seed itself. The serial
port drives lane 0 on WSI. The parallel port drives lanes 0 to W − 1 on
WPI, and lanes at or above W are low, as for streamed stimulus. The table
is part of the interface and does not depend on the build.

The table is printed by ``python3 dv/scripts/gen_phase_table.py --format
rst``, the generator of the constant table in the RTL package.

==== ==== ==== ====   ==== ==== ==== ====
Lane A_l  B_l  C_l    Lane A_l  B_l  C_l
==== ==== ==== ====   ==== ==== ==== ====
0    62   14   9      16   25   18   0
1    51   43   26     17   56   45   40
2    48   4    1      18   57   44   36
3    49   43   2      19   54   47   16
4    60   10   2      20   63   43   23
5    58   20   17     21   63   62   1
6    50   20   9      22   55   24   19
7    57   37   30     23   59   58   33
8    48   46   33     24   30   27   13
9    63   32   29     25   54   22   17
10   15   14   11     26   57   50   23
11   57   29   7      27   55   33   17
12   23   18   5      28   49   35   27
13   49   46   1      29   45   41   29
14   44   35   32     30   44   39   34
15   62   55   49     31   53   40   13
==== ==== ==== ====   ==== ==== ==== ====

With taps of a primitive polynomial every lane is the same maximal-length
sequence at its own phase, because each lane is a nonzero linear function of
the state. Two lanes whose phases differ by less than the longest scan
chain would load shifted copies of one another into neighbouring chains. The
table was chosen, with the recommended taps, so that no lane is a copy of
another lane shifted by 4,096 periods or fewer in either direction, far
more than the chains of the cores that the testbench uses. The generator
checks this by comparing, for every pair of lanes and every shift from
−4,096 to 4,096, 128 consecutive bits of the two lanes, which is enough
because 64 consecutive states of a maximal-length register are linearly
independent.

Stimulus timing
---------------

The PRPG steps at the clock edge at which its period's stimulus appears on
WSI or WPI (the first cycle, k = 0, of the period), and in no cycle of a
collect hold. A read of PRPG_LO in the first cycle of a period's k = 0 or
later therefore sees the state stepped by that period. A period that does
not begin, because the job has ended or been aborted before it or because
its record is missing (UNDERRUN), does not step the PRPG.

In the first cycle of the step behind a PRPG instruction the state reads as
the new seed, or as the seed stepped once when that step is a SHIFT with the
PRPG source and its first period begins. The step behind can be of any
kind. END, and the abort of an instruction that fails with ILLEGAL_INSTR or
LENGTH_ERROR, count as steps here, so a PRPG right before END leaves the
seed in the state after the job. A PRPG whose step never begins, because
the job is aborted first, loads nothing.

A SHIFT with the PRPG source and the steps of an LBIST are ordinary steps in
every other respect: ShiftWR, WRCK, SelectWIR, ``dcmp_o``, the sample point,
the collect hold, the self-test loopback and the strobe gating are those of
`Timing schedule`_.

LBIST
-----

LBIST runs a block of K patterns of shift length L with one capture kind.
It is exactly this sequence of steps:

#. K times: a SHIFT of L cycles with the PRPG source, then the capture;
#. one more SHIFT of L cycles with the PRPG source, the unload.

The first SHIFT of the block samples no response. Each later SHIFT of the
block samples its responses as a SHIFT with RSP = 1 and no expected data,
with the block's MASK mode (0 none, 1 the static lane mask, 3 every lane),
and, with COLLECT set, also packs them into DATA records as `Collected
data`_ gives. The capture is a CAPTURE step, or with AT set an at-speed
launch-off-capture step with the block's pulses, spacing and window, as the
ATSPEED instruction with LOS = 0 makes. Every step carries the pattern index
of the latest PATTERN, and a response's POSITION is its shift cycle within
its own SHIFT, from 0.

A block has no data words and takes no wait inside it, so a block without
COLLECT takes exactly (K + 1) × L × D + K × C cycles, where C is D for a
WRCK capture and the window for an at-speed capture, on every run. The
shortest block, L = 1 at D = 2, runs with no gap. A block with COLLECT is
held by the collect hold as a collecting SHIFT is (see `Collect hold`_), and
the held cycles are counted in HOLD_COUNT. An abort, CAPTURE_TIMEOUT, the
self-test loopback and the CRC check act on the steps of a block as on the
same steps written out.

Diagnosis with logic BIST
-------------------------

The three resolutions work with LBIST as with stored patterns.

========== ======================================= =======================================
Resolution Program                                 Result
========== ======================================= =======================================
core       PRPG, MISR, one LBIST of every pattern, verdict PASS or FAIL; signature
           CHECK                                   readable
pattern    PRPG, MISR, then for each block b:      one PATTERN fail record with index b
           PATTERN b, LBIST, CHECK                 for every failing block; the MISR
                                                   reloads its seed after every CHECK,
                                                   the PRPG runs on across blocks
bit        PRPG loaded with the failing block's    one BIT fail record per failing shift
           starting state, then its patterns as    cycle, or the responses in DATA
           SHIFTs with the PRPG source and         records with COLLECT
           streamed expected data
========== ======================================= =======================================

To find the failing bits of a block that failed in pattern mode, you re-run
that block alone in bit mode:

#. Compute the block's starting state. The PRPG steps (K + 1) × L times
   in a block, so block b of a program of equal blocks starts from the seed
   stepped b × (K + 1) × L times. You can step the register in software, or
   raise its step matrix to that power.
#. Write a program of PRPG (the taps and that state), then K times a SHIFT
   of L cycles with the PRPG source followed by the block's capture, then
   an unload SHIFT of L cycles with the PRPG source. The first SHIFT has
   RSP = 0. Each later SHIFT has RSP = 1, EXP = 1 and the expected responses
   of the good core as streamed data, with the block's mask as MASK mode 1
   or a streamed mask.
#. Run it with MODE in bit resolution. Each BIT record gives the failing
   pattern of the block by its order in the log, the shift cycle in
   POSITION and the failing lanes.

The re-run gives the block's own loads only when nothing in the core's load
path keeps state from one pattern to the next. A compressed core whose
decompressor continues from its state at the end of the previous unload is
such a case. For it, start the re-run one shift length earlier, with the
PRPG state at the start of the previous block's unload, and run that unload
unsampled in front of the block's first SHIFT.

You can instead run the same block again with COLLECT set and compare the
DATA records with the good core's responses in software.

Logic BIST example
------------------

This core-mode program runs 1,000 patterns of 12 shift cycles on four
parallel lanes at D = 2, with a WRCK capture, and checks the signature.

====== ============ ================================================
Offset Word         Meaning
====== ============ ================================================
0x00   0x0100_0123  PORT W = 4, PAR = 1, D = 2
0x04   0x0500_0000  PRPG
0x08   0x0000_001B  taps low
0x0C   0x0000_0000  taps high
0x10   0x0000_0001  seed low
0x14   0x0000_0000  seed high
0x18   0x3000_0000  MISR
0x1C   0x0000_001B  taps low
0x20   0x0000_0000  taps high
0x24   0x0000_0000  seed low
0x28   0x0000_0000  seed high
0x2C   0x1600_0000  LBIST, WRCK capture, MASK mode 0
0x30   0x0000_03E8  K = 1,000
0x34   0x0000_000C  L = 12
0x38   0x0000_0000  window, not used by a WRCK capture
0x3C   0x3100_0000  CHECK
0x40   E_LO         expected signature low
0x44   E_HI         expected signature high
0x48   0x3F00_0000  END
====== ============ ================================================

The block runs for 1,001 × 12 × 2 + 1,000 × 2 = 26,024 cycles and steps
the PRPG 12,012 times. E_LO and E_HI come from a simulation of the good
core under the stimulus that the phase shifter gives.

Memory BIST engines
===================

A core's memory BIST engine is reached through the core's own wrapper. The
core's WIR opcodes select the engine's control, status and repair data
registers as wrapper data registers, and a program reads and writes them
with SELECT, SHIFT, CAPTURE and UPDATE like any other register. The engine
runs on the core's functional clock, which the core's clock control gives
it while the WIR holds the BIST instruction. The block makes no clock for
it, sends no OCC request for it and does not see its memories. It drives
the wrapper inputs and ``dcmp_o`` as in a scan job and nothing else.

An MBIST job is an ordinary job. It is queued or timed, admitted against
the power budget with the engine's weight, isolated and released like a
scan job, and every abort rule holds. A typical program does the
following.

#. Loads the control register's WIR opcode, shifts in the start command
   and updates it, so the engine starts its algorithm.
#. Loads the status register's WIR opcode and POLLs the status with a
   mask that compares only the DONE bit, with an interval and a limit
   chosen from the algorithm's length. An engine that never finishes ends
   the job with POLL_TIMEOUT.
#. Judges the status. A SHIFT with streamed expected data in bit mode, or a
   MISR and CHECK, compares the FAIL and REPAIRABLE bits, so an
   unrepairable memory gives verdict FAIL.
#. Loads the repair register's WIR opcode and shifts it out with COLLECT.
   The repair data goes to the log as DATA records, which software
   reassembles from their POSITION and COUNT in the channel's order.

The POLL's WRCK capture loads the status register while the engine runs,
so the engine must let its status be captured at any time without
disturbing the algorithm. The capture of the attempt that matched is the
last one, and the decision gap keeps any later capture from starting
(see `POLL`_).

Targets
=======

============================= ===================================================
Target                        Requirement
============================= ===================================================
Sustained delivery            eight channels, 16 parallel lanes, D = 2, core
                              mode, read latency 100 to 300 cycles: no pause
                              inside a pattern and at least 95% of the
                              programmed rate over 20,000 cycles
Start timing                  first strobe exactly T_START = 4 cycles after the
                              dispatch cycle, every run and seed
Abort latency                 WRSTN asserted at most 64 cycles after an ABORT
                              write or a handshake timeout
============================= ===================================================

Measured figures are listed in the README with the make target that
measured them.
