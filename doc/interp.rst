=====================
Program interpreter
=====================

Each channel has one interpreter, ``sgi_interp``. It reads the channel's
program as 128-bit lines from the prefetch ring, decodes it, and fills three
queues: steps for the port engine, shift records for the port engine, and
response operations for the compare unit. It holds the channel's POLL
register, which the port engine reads as a POLL step begins, and the PRPG
register, which the port engine takes at the first step behind a PRPG. An
LBIST instruction is expanded into the ordinary steps and records of its
block, so the port engine never sees the instruction itself. It also tells
the port engine when each pattern may start, and tells the channel
controller when the job is ready to be dispatched.

It also computes the program's CRC-32, both in the verify pass that comes
before a job with MODE.CRC_EN set and again during its run.

The unit is split into eight modules.

===================== ===========================================================
Module                Contents
===================== ===========================================================
sgi_interp            instruction decode, sequencer, port set-up and PC, CRC
                      check of END, operations and pattern-start targets
sgi_interp_intake     line buffer, cursor, program size, pattern start rule, CRC
                      feed and compare
sgi_interp_issue      record format and issue, SHIFT length check, POLL and PRPG
                      registers, step selection into the queues
sgi_interp_extract    record alignment and field split
sgi_interp_out        step, record, operation and pattern-start queues, release
                      holds, ready
sgi_interp_lead       decode lead over the account with the latest start
sgi_lbist             expansion of an LBIST block into steps and record issues
sgi_crc               CRC-32 of one line per cycle
===================== ===========================================================

``sgi_interp_intake``, ``sgi_interp_issue`` and ``sgi_interp_lead`` sit
inside ``sgi_interp``.
The issue side holds ``sgi_interp_extract``, ``sgi_interp_out`` and
``sgi_lbist``, and the intake holds ``sgi_crc``. The instruction word and
operand layouts are in the package, next to the opcodes.

Pipeline
========

::

   lines --> line buffer --> cursor --+--> decode ----------+--> step queue (9)
             (3 lines)                |                     +--> op queue (4)
                                      |                     +--> start queue (8)
                                      |                     +--> POLL register
                                      |                     +--> PRPG register
                                      |                     +--> LBIST expansion --+
                                      |                                            |
                                      +--> align --> split ----> record queue (8) <+

The line buffer holds up to three lines. The first two form a 256-bit window,
and the cursor gives the bit position of the next item in the first line. Each
cycle the sequencer does one of three things:

* decodes one instruction, reading the instruction word and all its
  extension words (up to three words) from the window at once;
* reads the two seed words of a MISR or PRPG instruction, the FILL, EXPECT
  and MASK words of a POLL, or the window word of an LBIST;
* issues one shift record of B bits at any bit offset;
* lets the LBIST expansion push one step or issue one record.

The cursor then moves by the words or bits used. When it passes the end of
the first line, that line leaves the buffer. The count of program words left
falls by the words used in the same cycle. For a record this count is taken
from the record's bit offset within its word and its size, rounded up on the
last record of a SHIFT, so it does not wait for the new cursor. The
subtraction works on the low three bits and selects the upper bits from a
decrement made in parallel. The buffer takes a new line
whenever it holds fewer than three, so a sustained 96-bit record per cycle
(0.75 line per cycle) never waits for the buffer.

A record goes through two registered stages. The align stage shifts the
256-bit window right by the cursor (a 7-level shifter) and keeps 96 bits. The
split stage cuts the stimulus, expected and mask fields at offsets 0, W and
2W, masks lanes at or above W, substitutes the fill value or the static mask,
and pushes the record. Records are issued only against free queue space, so
the two stages never stall.

Decode timing
-------------

The table gives when each result reaches its queue, counted from the decode
cycle d. A queue shows an entry in the cycle after it is pushed.

=============================== ========================== ======================
Instruction                     Step pushed                Sequencer busy
=============================== ========================== ======================
PORT, SELECT, MASK, DCMP        none                       d
CAPTURE, UPDATE, IDLE, END      d                          d
PATTERN                         d (BOUNDARY), or folded    d
ATSPEED, LOC                    d                          d
ATSPEED, LOS                    d, record in d + 2         d, d + 1
MISR                            TAPS in d, SEED in d + 1   d, d + 1
PRPG                            none                       d, d + 1
POLL                            d + 1                      d, d + 1
LBIST of K patterns of L        from d + 2, see `LBIST     d to d + 1 + (K + 1) L
                                expansion`_                + K
CHECK                           CHECK op in d              d
SHIFT of N cycles               d + 1                      d to d + N
SHIFT near the program end      d + 4                      d to max(d + N, d + 4)
=============================== ========================== ======================

The record of shift cycle k of a SHIFT is pushed in d + 2 + k at the
earliest. A SHIFT is near the program end when it streams data (B > 0) and
N ≥ ⌊R / 4⌋, where R is the number of program words from the SHIFT word to
the end of the program. Only then can its data run past PROG_LEN, and the exact
check, N × B ≤ 32 × words left, takes three more cycles (a 24 × 6 bit
multiply, a multiply by the number of streamed fields, and a compare). The
records of such a SHIFT are issued while the check runs, and the next
instruction is decoded only after its step has been pushed.

Decode rate
-----------

With lines in the buffer and room in the queues, the interpreter guarantees
these decode costs:

* one cycle for every instruction, whatever its extension words, except
  MISR, PRPG, POLL and LBIST, which take two;
* one more cycle for every shift cycle of a SHIFT, fills included, and one
  for the record of an LOS at-speed capture;
* for a SHIFT near the program end, at least five cycles from its decode to
  the next decode;
* for a POLL behind an earlier POLL, a decode no earlier than the cycle after
  the earlier one's take, so three cycles per POLL when each step is taken
  as soon as it is queued;
* for a PRPG behind a step that carries an earlier PRPG's load, a decode no
  earlier than the cycle after that load is taken;
* for an LBIST, one more cycle for every entry of its block, (K + 1) × L +
  K in all.

The sequencer issues a record only against free space in the record queue
(``rec_credit``), and it decodes nothing behind a SHIFT until the SHIFT's
last record is issued. Behind a long SHIFT it therefore runs nine records
ahead of the port engine (eight queued and one held), not the whole spare
run time of the SHIFT, and the instructions behind it are decoded only
near its end. The decode budget in the delivery figures
of the interface specification is built from these costs and limits. Note
that a run of PATTERN instructions runs in zero cycles when their start
rules already hold, because the run is folded into the step behind it.

The decoder stops when a queue it needs is full: the step queue for a step
or a PATTERN when it holds eight steps, the operation queue for MISR and CHECK, the start queue for PATTERN, and the
record queue for records. It also stops at a POLL while the POLL register
still waits for the port engine to take an earlier POLL (see `POLL
register`_), and at a PRPG while the PRPG register does (see `PRPG
register`_).

Queues
======

================= ===== =====================================================
Queue             Depth Entry
================= ===== =====================================================
steps             9     ``step_t``, eight steps and one boundary entry
records           8     ``record_t``
response ops      4     ``rsp_op_t``
pattern starts    8     P + L_p and P + START_LEVEL of one PATTERN
================= ===== =====================================================

Every step carries the port set-up and the pattern index that were current
when it was decoded, and in ``bounds`` the number of PATTERN instructions
decoded directly in front of it. A STEP_BOUNDARY entry carries the set-up
and index of the last PATTERN of its run. Unused fields of a step are zero.
``bounds`` is BOUND_W = 21 bits wide. A PATTERN takes two words, so a
program of at most 2\ :sup:`24` − 1 bytes holds at most 2\ :sup:`21` − 1
of them, and a run of any length fits one count.

Room in the step queue is counted on the steps alone. The ninth place is
for the one STEP_BOUNDARY entry that the queue can hold, so the queue keeps
eight steps whatever the runs of PATTERN instructions in it, as the decode
budget of the interface specification counts them.

Boundary folding
----------------

The decoder pushes one STEP_BOUNDARY for each PATTERN, and the step queue
folds runs of them. A boundary pushed while two or more entries are queued,
or while a STEP_BOUNDARY entry is queued, is held back in a run count. The
next step that is not a STEP_BOUNDARY takes the count in its ``bounds``
field and clears it. Otherwise the boundary goes into the queue as a
STEP_BOUNDARY entry with ``bounds`` set to the held count plus one. A run
held back from earlier is pushed the same way in the first cycle in which
fewer than two entries are queued, none of them a STEP_BOUNDARY, and
nothing else is pushed. The queue therefore never holds two STEP_BOUNDARY
entries, whatever the length of a run (assertions ``one_bound_entry_a`` and
``bound_alone_a``). The queue is empty while a boundary is held back only
in the cycle after the port engine pops a STEP_BOUNDARY entry of the same
run, and every entry reaches the head no later than it would with one entry
per boundary, so the port engine never takes a boundary wait for an
underrun.

A record of a SHIFT has stim set to the streamed stimulus or to the fill
value, expect_bits to the streamed expected data (zero with EXP = 0), and
mask to the effective mask, with every lane at or above W masked. The record
of an LOS at-speed capture has the launch stimulus in stim, expect_valid
low, no expected data and only the lanes at or above W masked. A SHIFT with
the PRPG source streams no stimulus, so its records have stim zero, and a
record of an LBIST block has stim and expect_bits zero, expect_valid low
and the block's mask in mask.

A SHIFT step carries RSP in ``respond``, COLLECT in ``collect`` and the
PRPG source bit in ``prpg``. A SHIFT
with COLLECT set issues its records exactly as any other SHIFT, because
COLLECT changes only what the compare unit does with the responses.

An operation carries as tag the number of sampled cycles decoded before its
instruction, and the current pattern index. The sampled cycles are the shift
cycles of SHIFTs with RSP = 1 or COLLECT = 1, each counted once, because
the compare unit counts every beat it takes. An LBIST block adds K × L, one
SHIFT of L at a time as its steps are pushed.

Flush
-----

On ``flush_i`` the interpreter stops at once and pops one entry of every
queue per cycle until all four are empty, which takes at most eight cycles.
During that time every valid output and ``pattern_release_o`` stay low. The
CRC of the job is cleared, and a pass in progress gives no result and leaves
``crc_value_o`` as it was. The channel must flush the interpreter in the cycle
in which a pass ends by an abort, START_MISSED or a bus error, so that the
value of that pass never reaches CRC_RESULT, even when the last line's fold
completes in that cycle. A
``job_start_i`` that comes before the queues are empty is taken, and the new
job starts decoding once they are.

POLL register
=============

A POLL is decoded in two cycles. The first reads the POLL word, the count
word and the word with I and LIMIT, and the second reads FILL, EXPECT and
MASK. The register is written over these two cycles, and the STEP_POLL
step is pushed in the second, so the port engine cannot take the step
before the register is complete. The step carries N in ``count``, the
current port set-up and the current pattern index. A POLL issues no
records.

=================== ======================================================
Field               Source
=================== ======================================================
``fill``            FILL word
``expect_bits``     EXPECT word
``mask``            MASK word (a set bit is not compared)
``interval``        bits 15:0 of the third word, I
``limit``           bits 31:16 of the third word, LIMIT
``update``          operand bit 0, UPD
=================== ======================================================

The words are passed as the program gives them. They are never masked to
the port width and do not depend on MAX_PORT_W.

=================== ===== ===================================================
Port                Dir   Use
=================== ===== ===================================================
``poll_param_o``    out   the POLL register (``poll_param_t``)
``poll_taken_i``    in    pulse from the port engine in the cycle in which it
                          begins a STEP_POLL and takes the register
=================== ===== ===================================================

The register is busy from the push of the STEP_POLL until ``poll_taken_i``.
A POLL that reaches decode while it is busy waits there, and so does every
instruction behind it. It is decoded no earlier than the cycle after the
take, so the new values never reach the port engine while it still needs
the old ones. ``job_start_i`` and ``flush_i`` clear the busy state. A POLL
that fails a check does not wait, because it never writes the register.

PRPG register
=============

A PRPG is decoded in two cycles, like MISR. The first reads the PRPG word
and the two taps words into ``prpg_param_o.taps``, and the second reads the
two seed words into ``prpg_param_o.seed``. The register is then pending,
and the next step pushed into the step queue carries ``prpg_load``. A
STEP_BOUNDARY entry never carries it, so the load goes with the step behind
a PATTERN. A STEP_END or STEP_ERROR that follows the PRPG carries it like
any other step. Of two PRPGs with no step between them the later one
overwrites the register, and one step carries the load.

=================== ===== ===================================================
Port                Dir   Use
=================== ===== ===================================================
``prpg_param_o``    out   the PRPG register (``prpg_param_t``)
``prpg_taken_i``    in    pulse from the port engine in the first cycle of
                          the step that carries ``prpg_load``
=================== ===== ===================================================

The register is busy from the push of the step with ``prpg_load`` until
``prpg_taken_i``. A PRPG that reaches decode while it is busy waits there,
and so does every instruction behind it, so the new taps and seed never
reach the port engine while it still needs the old ones. The decode comes
no earlier than the cycle after the take. ``job_start_i`` and ``flush_i``
clear the pending and busy states.

LBIST expansion
===============

The decoder checks an LBIST in its first cycle d: the operand (reserved
bits, LOS and MASK mode 2), four words within PROG_LEN, and the count
words K and L. It hands the operand fields, K and L to ``sgi_lbist`` and
moves the cursor past the first three words. In cycle d + 1 the sequencer
reads the window word, once it is in the line buffer, and ``sgi_lbist``
checks it when AT is set. A window below 4 becomes a STEP_ERROR with
ILLEGAL_INSTR, pushed by ``sgi_lbist`` as soon as the step queue has room,
and the sequencer stops as for any failed check. With AT clear the window
word is read and ignored.

``sgi_lbist`` then issues the block in order, one entry per cycle:

#. the SHIFT step, together with the issue of its first record;
#. the other L − 1 records of the SHIFT, one per cycle;
#. the capture step, unless the SHIFT was the unload.

Steps 1 to 3 run K times, and steps 1 and 2 once more for the unload. The
first entry comes in d + 2 at the earliest. A SHIFT step waits for room in
the step queue and a record credit at once, a record for a credit, and a
capture for room, so an entry goes out in the first cycle in which its
queue can take it. In the cycle of the last record of the unload
``sgi_lbist`` raises ``done_o``, and the sequencer decodes again in the
next cycle. At full queue rate a block of K patterns of L cycles issues its
last record in d + 1 + (K + 1) × L + K.

=================== ==========================================================
Step                Fields
=================== ==========================================================
SHIFT               ``count`` L, ``prpg`` 1, ``respond`` 0 for the first
                    SHIFT of the block and 1 for the others, ``collect``
                    COLLECT for all but the first
CAPTURE (AT = 0)    ``STEP_CAPTURE``
LOC (AT = 1)        ``STEP_ATSPEED`` with ``pulses``, ``spacing`` and
                    ``window`` of the instruction and ``los`` 0
=================== ==========================================================

Every step carries the port set-up and the pattern index current at the
LBIST, as for any step. The records go through the same align and split
stages as those of a SHIFT. The decoder loads the record format at d with
no streamed field (the fill path with a zero value), no expected data and
the block's MASK mode, and the cursor does not move on these issues.

K and L are 24-bit counters. Each counter is decremented once per entry
and compared with one, both from registers, so no stage is longer than a
24-bit decrement. ``job_start_i``, ``flush_i`` and ``verify_start_i`` clear
the expansion, and nothing is pushed or issued in the cycle of the clear.

Program CRC
===========

The CRC unit, ``sgi_crc``, folds one whole 128-bit line into the CRC-32 of
IEEE 802.3 in each cycle in which it is given one. A mask names the words of
the line that belong to the program. They are a contiguous run: the first
line can start at word 1 to 3 and the last can end at word 0 to 2, and a
one-line program can do both. The line and its mask are registered on entry,
and the fold then moves the last program word to word 3, so that word p
advances the CRC by 4 − p words and the register by as many words as the
mask holds. Each of these maps is a constant 32 × 32 matrix over GF(2),
computed when the design is elaborated, so the fold is a 32-bit XOR tree per
output bit behind a word shift and a four-way select. The register starts at
0xFFFFFFFF, and the value given out is its complement.

The interpreter gives the unit every line it takes that lies in the program,
counted from PROG_BASE against the line count N taken at the start. The mask
of line 0 starts at word PROG_BASE[3:2] and the mask of line N − 1 ends at
word (PROG_BASE[3:2] + PROG_LEN / 4 − 1) mod 4. The value is known two
cycles after the take of the last line, and the compare with PROG_CRC is
registered a cycle later.

================== ===== ====================================================
Port               Dir   Use
================== ===== ====================================================
``crc_en_i``       in    MODE.CRC_EN, taken at ``job_start_i``
``prog_crc_i``     in    PROG_CRC
``verify_i``       in    level, the channel is in VERIFY
``verify_start_i`` in    pulse at the entry to VERIFY, as the fetch starts
``crc_done_o``     out   pulse, the pass's result is known
``crc_match_o``    out   the pass's value equals PROG_CRC, valid with
                         ``crc_done_o``
``crc_value_o``    out   the pass's CRC-32 for CRC_RESULT, written in the
                         cycle of ``crc_done_o`` and held until the next
                         pass has a result
================== ===== ====================================================

The pass
--------

``verify_start_i`` sizes the program from PROG_BASE and PROG_LEN as
``job_start_i`` does, empties the line buffer, clears the CRC and sends the
sequencer to idle. While ``verify_i`` is high, ``line_ready_o`` is high, so
every line offered is taken in its cycle, given to the CRC unit and freed at
once. It never enters the line buffer. Nothing is decoded, no step, record,
operation or release is pushed, and ``pc_o`` keeps its value.
``crc_done_o`` rises three cycles after the take of the last line, with
``crc_match_o`` and the new ``crc_value_o``. A program with PROG_LEN = 0 has
no lines, and its result (0x00000000) comes two cycles after the entry.
``crc_done_o`` stays low once ``verify_i`` has fallen, so a pass that ends
early gives no result.

The run
-------

When MODE.CRC_EN is set at ``job_start_i``, the unit runs again over the
lines the run takes into the line buffer, from PROG_BASE. Only END is
checked against it:

* An END that is not the last word of the program (fewer or more than one
  word left at its decode) becomes a STEP_ERROR with LENGTH_ERROR.
* An END that is the last word waits in decode until the compare of the
  last line is registered, at most three cycles after the line's take, and
  is then pushed as STEP_END on a match, or as a STEP_ERROR with CRC_ERROR
  on a mismatch.

No other instruction waits for the CRC, and no compare is made before the
last word. The STEP_ERROR stands in the place of the END, so the port engine
runs every earlier step and aborts the job where the END would run, as it
does for ILLEGAL_INSTR. The run's value is not given to CRC_RESULT. With
MODE.CRC_EN clear the unit is given no lines in a run.

Pattern start rule
==================

For each PATTERN the decoder pushes the STEP_BOUNDARY and, in the same cycle,
an entry into the start queue with two line targets, P + L_p and
P + START_LEVEL, where P is the index of the line that holds the PATTERN word.
The rule C − P ≥ min(L_p, START_LEVEL, N − P) is then the same as

   C ≥ P + L_p, or C ≥ P + START_LEVEL, or C ≥ N,

three compares against the committed line count C (``committed_i``) with no
subtraction. The head of the start queue is compared every cycle. When the
rule holds it is popped and ``pattern_release_o`` is high in the next cycle.
A PATTERN whose rule already holds when it is decoded, with the start queue
empty, is not queued. It is released from the decode cycle, and
``pattern_release_o`` is high in the next cycle. Its credit then reaches
the port engine no later than the step decoded behind it, which the engine
can take in the cycle after that step is pushed. For this test the
sequencer compares C − P, taken from registers, with L_p and START_LEVEL
(``rel_holds``), so that the line count read from the window meets only a
compare. Either way a PATTERN is released in the first cycle in which its
rule holds, no earlier than its decode cycle and after the PATTERN before
it, unless its release is held (see `Release holds`_). There is at most one
release per cycle, in program order. START_LEVEL and N are taken at
``job_start_i``.

Release holds
=============

Only the release of the newest PATTERN decoded behind the first step can be
held, and only until the sequencer stops, as the interface specification
gives under Pattern boundaries. In ``sgi_interp_out`` the queue head is that
PATTERN while it is the only entry and no PATTERN in front of the first step
is queued (``first_seen_q`` set and ``held_boundaries_q`` zero). A PATTERN
decoded in a cycle is queued in the next, so the head is still the newest in
that cycle. A release in the decode cycle is the newest by itself.

Two causes hold it:

* ``commit_front_o`` of the intake, a rise of C while the interpreter has
  taken every line committed before, holds in its own cycle, and
  ``behind_q`` from the next cycle up to and including the first cycle in
  which ``lines_in_hand_o`` is high (every committed line taken or three
  lines held). Only the job start clears ``behind_q``, because a job can
  start while the queues still drain from a flushed one.
* The sign of the lead of ``sgi_interp_lead`` holds it in every cycle after
  one that ends with a negative lead.

The release path reads only these registers, the queue count, the
sequencer state and the compare of ``commit_front_o``.

``sgi_interp_lead`` keeps the lead as a signed 8-bit count that saturates at
−128 and 127. It is zero until the first decode cycle d of the first step,
the first instruction that pushes a step other than a boundary (an error
step included), and is still zero at the end of d. It keeps K from the
table of the interface specification, and the fast length check of the
issue side tells, in cycle d, whether a first SHIFT is near the program
end. Each later cycle is one of three kinds:

* progress: the cursor advances, or the issue side goes on without it
  (``goes_on_o``: a SHIFT's length check while the step queue has a place,
  an LBIST block past its window word while the step and record queues both
  have a place);
* a wait for words: a word of the next instruction is missing (its first
  word whatever room it would need, or any of its words for an instruction
  that passes its header and length checks), or a word of its second decode
  cycle, of the next record or the LBIST window word, or END waits for the
  CRC of the last line;
* a wait with the words in hand, every other cycle of the decode.

Up to and including the dispatch cycle (``dispatch_i``, the channel's
dispatch pulse), a wait for words in the K cycles after d takes one off,
and each later cycle of progress adds one. An assertion checks that a
running decode never dispatches before the K-th cycle after d. After the
dispatch cycle a wait for words
takes one off, a wait with the words in hand takes a positive lead down by
one and sets a negative one to zero, and progress leaves the lead as it is.
The lead holds still once the sequencer stops and is cleared at the job
start and at ``run_flush_i``. The cursor's advance picks last between values
formed from the register, so the decode paths gain one load on it.

Ready
=====

``ready_o`` rises when the first step that is not a STEP_BOUNDARY has been
pushed, every PATTERN decoded before it has been released, and the records
of that step are queued: min(N, 2) for a SHIFT, one for an LOS at-speed
capture. A STEP_END or STEP_ERROR counts as such a first step. ``ready_o``
then stays high until the next ``job_start_i`` or ``flush_i``. The first
leading PATTERN is queued as an entry of its own, and the rest are folded
into the first step or queued as one entry behind it, so leading PATTERN
instructions never fill the step queue, whatever their number.

Errors
======

Each instruction is checked in this order, and the first check that fails
gives the cause:

#. the instruction word lies beyond PROG_LEN (LENGTH_ERROR, also for a
   program without END);
#. the instruction word has an unknown opcode, a reserved operand bit set or
   a field out of range (ILLEGAL_INSTR);
#. one of its extension words lies beyond PROG_LEN (LENGTH_ERROR);
#. an extension word is out of range: a count of zero or with bits 31:24
   set (K and L of an LBIST included), a window below 4 (of an LBIST only
   with AT set), or a POLL LIMIT of zero (ILLEGAL_INSTR);
#. the data words of a SHIFT run past PROG_LEN (LENGTH_ERROR);
#. with MODE.CRC_EN set, an END is not the last word of the program
   (LENGTH_ERROR);
#. with MODE.CRC_EN set, the CRC of the run differs from PROG_CRC at an END
   that is the last word (CRC_ERROR).

Bits 31:16 of the window and line-count words and the bits of the fill
value and of the LOS launch word above W are not checked. All six words of
a POLL, all five of a PRPG and all four of an LBIST count in the third
check. The operand checks of the second include a SHIFT with both STIM and
PRPG set, a PRPG operand other than zero, and an LBIST with a reserved bit
(7 or 23:16), LOS set or MASK mode 2. The window of an LBIST is checked a
cycle after the rest, and its STEP_ERROR still stands in the place of the
block's first step.

The STEP_ERROR takes the place of the failing instruction's step, after every
earlier step, and nothing is pushed after it. If a SHIFT fails the last
check, the record queue can hold records of that SHIFT that were issued while
the check ran. The port engine stops at the STEP_ERROR and never takes them.

``pc_o`` holds the byte offset of the most recently decoded instruction
word. After STEP_END it is the offset of END and after STEP_ERROR that of the
failing instruction. For a program that runs past its end without END it is
PROG_LEN.

Verification
============

The unit testbench ``dv/unit/interp/tb_sgi_interp.sv`` drives the
interpreter alone. It builds programs with a program builder written from
the program format, runs them through a reference model of the step, record
and operation streams, and compares every item that the interpreter pops out.
Lines come with random gaps and the committed count grows at random, never
more than RING_LINES ahead of the lines taken. The step consumer waits at
each STEP_BOUNDARY for a release, as the port engine does.

It checks:

* every step, record and operation, in order, and nothing after END;
* every release against the start rule at the cycle of the release, that the
  PATTERN's line had been read, that no release comes in a cycle in which
  the testbench holds it, and that a due release that it does not hold comes
  within three cycles;
* at the rise of ``ready_o``, the leading releases, and that the first step
  and its records are queued;
* ``pc_o`` at the end of each job;
* the POLL register against the model in every cycle in which a STEP_POLL is
  queued or waits to be taken, and at its take;
* that no POLL is decoded (``pc_o``) or pushed before the cycle after the
  take of the POLL before it;
* every queue empty and every output low after a flush or a reset in
  mid-job, with the next job started in the first cycle after reset.

The testbench holds a release by its own view: it finds each commit at the
front from the committed count and its own line hand-overs, keeps its hold
up to the first cycle with every committed line taken or ``line_ready_o``
low, follows the PATTERN decodes and the stop from the queue pushes, and
takes only the lead from the interpreter. It dispatches at ready or up to 40
cycles later, and the consumers start at ready whatever the dispatch.

Directed jobs cover the worked example of the interface specification, every
width from 1 to MAX_PORT_W with every field mix and mask mode, every kind of
illegal instruction, one program cut after each of its words, a program that
begins with eleven PATTERN instructions, runs of one to three PATTERN
instructions pushed as an entry of their own behind one step with eight
steps queued behind them while no step is taken, rates, and a slow compare
side.
Further directed jobs end PROG_LEN inside the extension words of every
multi-word instruction (at every base offset), at every word of the data of a
SHIFT and just after it, for three field mixes, and exactly at END or one word
short of it, with END at every word of a line. For these jobs the testbench
also checks the model's last step and final PC against the word that the
program format names. The random jobs start at every word offset of a line,
end at every word offset, and contain records that straddle words and lines.
The run fails if any of these corner cases was not met.

POLL jobs take every field at its limits and at every base offset, stop at
each kind of illegal POLL (every reserved operand bit among them) and at
each of its six words cut off by PROG_LEN, in every combination that the
check order decides, and run POLLs back to back while the testbench delays
each take by up to 60 cycles. A COLLECT job checks the ``collect`` flag of
each SHIFT and the tags behind SHIFTs with RSP, COLLECT, both and neither.
For these jobs the testbench also checks the model against the values
written into the program.

A flush job (tests ``interp_flush_check`` and ``interp_flush_check_small``)
flushes a SHIFT that the fast check passes (N = 30, one streamed field, W =
13 or the widest port of the small build) in each of the six cycles after
its decode, and then runs a SHIFT that only the exact check passes and one
whose data runs past PROG_LEN. The run fails unless a flush met the last
stage of the exact check.

========================================= ==============
Rate, every queue drained at once         Measured
========================================= ==============
400 records of 96 bits                    400 cycles
201 one-word steps                        201 cycles
102 steps of two-cycle SHIFTs             302 cycles
100 POLLs and END, each taken at once     299 cycles
50 PRPG and CAPTURE pairs and END         198 cycles
LBIST of 100 patterns at L = 1 and END    202 cycles
========================================= ==============

These figures are printed by the unit test (``make test``, tests
``interp_*``) and checked against the decode rate above. The tests
``interp_poll`` and ``interp_poll_small`` run the POLL jobs on their own,
followed by random programs in which POLL is frequent, and
``interp_collect`` runs the COLLECT job followed by random programs.
``interp_boundary_places`` runs the jobs with a boundary entry beside eight
steps and the eleven leading PATTERN instructions on their own.
``interp_release_holds`` runs the example of Pattern boundaries in the
interface specification at every base offset, a commit in t at the front of
the lines that completes the start rule of the PATTERN just decoded with the
line handed over in t + 3, whose release must come in t + 5, and a job that
waits for words after dispatch, whose PATTERN must wait for the cycle after
the decode first waits for room in the full step queue. It then sweeps the
K table of the lead: for each kind of first step, one job waits for words
in cycle d + K and one in d + K + 1, so that a K one too small or one too
large moves the release. The testbench gets every expected cycle from the
lead's account run on the cycles it drove.

The model expands PRPG, SHIFT with the PRPG source and LBIST from the
program format, marks ``prpg_load`` on the first step behind each PRPG
that the port engine takes, and keeps one register value per load. The
step consumer pulses ``prpg_taken_i`` when it pops such a step, or up to 60
cycles later. The testbench checks the PRPG register at every take and
while a loaded step waits to be taken, and that no PRPG is decoded (seen
on ``pc_o``) while the register is held.

=========================== ====================================================
Test                        What it runs
=========================== ====================================================
``interp_lbist_errors``     every ILLEGAL_INSTR case of LBIST, PRPG and SHIFT
                            with the PRPG source (zero K or L, bits 31:24 of
                            K or L, MASK mode 2, LOS, windows 0 to 3 with AT,
                            reserved bits 7 and 23:16, STIM with PRPG, a
                            PRPG operand bit) at every base offset; windows
                            0 to 3 with AT clear, which are legal; LBIST and
                            PRPG cut after each of their words, with an
                            operand error, a bad extension word or neither,
                            so that every order of the checks is met; a
                            SHIFT from the PRPG with streamed expected data
                            and mask cut at each data word, whose STEP_ERROR
                            must not carry ``prpg``; then the
                            illegal-instruction sweep
``interp_lbist_timing``     blocks of K = 1, 3 and L = 1, 2, 5 with WRCK and
                            LOC captures and every MASK mode, at full queue
                            rate and with slow consumers, and one block of
                            100 one-cycle patterns
``interp_lbist_random``     random programs in which a quarter of the other
                            instructions are LBIST, PRPG or SHIFTs from the
                            PRPG
``interp_prpg_handoff``     PRPG before a SHIFT from the PRPG, two PRPGs in a
                            row, a PRPG before a PATTERN, an LBIST, a POLL
                            and END, with takes delayed by up to 60 cycles;
                            50 PRPG and CAPTURE pairs taken at once; then the
                            random programs
=========================== ====================================================

In ``interp_lbist_timing`` the testbench follows each block cycle by cycle.
From the cycle in which ``pc_o`` shows the LBIST it knows d, and from d + 2
on it expects the block's next entry in every cycle in which the step
queue's room and the record credit allow it, and nothing in the others. A
record issued in cycle c must reach the record queue in c + 1. The
instruction behind the block must push its step in the cycle after the
last record when the queue has room. At full rate the first SHIFT must come
in d + 2 and the last record in d + 1 + (K + 1) × L + K. The tests with
names ending in ``_small`` run the same sets on the small build.

``dv/unit/lbist/tb_sgi_lbist.sv`` drives ``sgi_lbist`` alone. It expands
each block from the LBIST sequence into its entries, draws the step room
and the record credit at random in every cycle (from always to one cycle
in five), and expects each entry in the first cycle from d + 2 in which its
room is there, with every step field, ``done_o`` with the last record, and
nothing else. At full rate the block must end in d + 1 + (K + 1) × L + K.
It also delays the window word, gives every window from 0 to 4 with and
without AT, clears and resets blocks in mid-run, and loads blocks back to
back.

=================== ============================================================
Test                What it runs
=================== ============================================================
``lbist_corners``   K = 1, 2, 3 with L = 1, 2, 5, both capture kinds, at full
                    and reduced rate; the window sweep; six blocks back to back
``lbist_random``    the corners, then 2,000 random blocks with clears and
                    resets (``lbist_random_s2`` with seed 2)
``lbist_long``      L of 2\ :sup:`17` + 5, 2\ :sup:`23` + 3 and 2\ :sup:`16` + 1,
                    and K of 70,000, so that every counter bit above 16 is used
=================== ============================================================

The CRC has two testbenches of its own, both with a bytewise CRC-32 written
from the definition of the standard as their reference. The reference is
checked against the standard check value (0xCBF43926 for the ASCII string
123456789).

* ``dv/unit/crc/tb_sgi_crc.sv`` drives ``sgi_crc`` alone with every first
  and last word of 1 to 12 words, then with programs of random length at
  random alignments, lines back to back and with random gaps, and random
  data in the words outside the mask. It checks one result per program, its
  value and that the value holds (tests ``crc_random`` and
  ``crc_random_s2``).
* ``dv/unit/interp/tb_sgi_interp_crc.sv`` drives the interpreter. Its pass
  test runs passes of empty, one-line and longer programs of random words at
  every alignment against a correct and a wrong PROG_CRC. It checks one
  result, its value and match, that the result follows the last line, that
  every offered line is taken at once, and that nothing is pushed and
  ``pc_o`` does not move. It then flushes passes after a random number of
  lines, and in the two cycles after the take of the last line, and checks
  that they give no result and leave ``crc_value_o`` alone (tests
  ``interp_crc_pass`` and ``interp_crc_pass_small``). Its run test makes programs of one-word steps
  with END as the last word and runs a pass and then a run of each. The run
  ends with STEP_END when the program is unchanged and with CRC_ERROR when
  one word was changed to another legal step between the pass and the run.
  A program with END ahead of its last word ends in LENGTH_ERROR with
  MODE.CRC_EN set and in STEP_END without it. Every step and ``pc_o`` at
  the last step are checked (tests ``interp_crc_run`` and
  ``interp_crc_run_small``).
  Its entry-exit test ends passes in their entry cycle, with the flush
  raised together with the start of the pass, after a finished pass, a run
  (at times left stopped after END) or another such pass. It checks that
  they give no result, leave ``crc_value_o`` alone and drive no output, and
  that a pass and a checked run of the same program then behave as usual
  (tests ``interp_crc_entry_exit`` and ``interp_crc_entry_exit_small``). Its
  empty-run test runs a pass, then a run of a program of no words, then a
  pass of another program that is cut short, and checks that
  ``crc_value_o`` still holds the first pass's value (tests
  ``interp_crc_empty_run`` and ``interp_crc_empty_run_small``).

The assertions of ``sgi_interp`` and ``sgi_interp_intake`` check that a
pass takes no line, pushes nothing and advances nothing, that the CRC is
compared only at an END that is the last word, after the last line's fold,
that a pass ending in its entry cycle leaves the line buffer and the CRC
empty, and that ``crc_value_o`` changes only with the result of a pass. Those of ``sgi_crc`` check that its
mask is a contiguous run of words, that no line follows the last one before
a clear, and that the result comes once, after the last line.
