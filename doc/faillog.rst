=================
Fail-log writer
=================

``sgi_faillog`` takes the fail records and DATA records of all channels and
writes them to the log ring in memory through the AXI4 write channels. It is instantiated once
in ``sgi_top``. What software sees of the log (LOG_CTRL, LOG_WPTR, LOG_RPTR,
LOG_STATUS, LOG_CAP, OVERFLOW_COUNT, TRUNCATED and the LOG_ERROR and
LOG_TRUNCATED causes) is specified in "Sweetgum-IST interface", section "Fail
log". This page describes how the unit meets it and the cycle timing you can
rely on inside the block.

Structure
=========

::

   rec_i[c][0..1] --> staging[c] (2) --+
                                       |  round robin, one record per cycle
                                       v
                      ring place free? --no--> drop, count
                             | yes
                             v
                  record queue (32) ------------> W register --> W
                  tag (512)           burst former --> AW register --> AW
                                           |
                  burst lengths (16) <-----+---------------------- B
                             |
                             v
                      LOG_WPTR, pending per channel

Every record that enters the record queue gets the next sequence number n
and the ring place n mod 2\ :sup:`SIZE_LOG2`. Four 32-bit sequence pointers
describe the whole log:

=========== ==============================================================
Pointer     Meaning
=========== ==============================================================
reserved    next number to give to a record entering the queue
formed      next number not yet in a write burst
LOG_WPTR    next number not yet acknowledged by an OKAY B response
counted     after a write error, next number not yet counted as dropped
=========== ==============================================================

Ports
=====

=================== ===== ======================= ============================================
Port                Dir   Type                    Use
=================== ===== ======================= ============================================
glob_cfg_i          in    glob_cfg_t              log_en, log_size_log2, log_base, log_rptr,
                                                  log_restart (one-cycle pulse)
chan_cfg_i          in    chan_cfg_t [16]         log_cap of each channel
job_start_i         in    [16]                    first cycle of PREP: clears the channel's
                                                  counters and flags
rec_valid_i, rec_i  in    [16][2],                up to two records per channel and cycle,
                          fail_rec_t [16][2]      slot 0 first, no ready
log_status_o        out   log_status_t [16]       pending, truncated, error_drop,
                                                  overflow_count, staged
wptr_o              out   [32]                    LOG_WPTR
error_o             out   1                       LOG_STATUS.ERROR
m_axi_aw*, w*, b*   AXI4                          write channels of the AXI4 manager
=================== ===== ======================= ============================================

Normal operation
================

Staging and reservation
-----------------------

Each channel has a staging register of two records, which leave in the
order they arrived. A channel can send two records in one cycle, slot 0
first, and slot 1 is valid only together with slot 0. A place that the
oldest staged record leaves in a cycle can take an arriving record in the
same cycle. ``staged`` in ``log_status_o`` is the number of records held,
from a flop, so it does not yet show the arrivals or departures of the
current cycle. The compare unit uses it to hold a collected response until
its records surely fit.

A round-robin arbiter over the channels with a staged record offers the
oldest record of the granted channel to the record queue, one record per
cycle. If the ring has a free place (reserved − LOG_RPTR below
2\ :sup:`SIZE_LOG2`) and the queue has room, the record moves, takes the
place and writes its channel, and whether it is a DATA record, into the tag
array at its sequence number. If the ring is full, the offered record and
any record staged behind it are dropped at once, so a record never waits
for software. If only the queue is full, the record stays staged. The
free-place count is registered, so a LOG_RPTR write frees places from the
cycle after the one in which the unit sees it.

The CHANNEL field of a staged record is replaced by the number of the
channel that sent it.

Write bursts
------------

A burst never crosses a 256-byte block. Because the ring is at least 16
records and is aligned to its own size, this keeps every burst inside 4 KB
and inside the ring, and gives at most 16 records per burst. A burst is
formed from the records in the queue that are not yet in a burst, when the
AW register is free and fewer than 16 bursts are outstanding, and either the
records reach the end of the 256-byte block or fewer than 8 bursts are
outstanding. A light load therefore leaves at once in short bursts, and a
heavy load fills whole blocks.

Forming a burst loads the AW register and queues the burst length for the W
side and for the B side. The W side loads beats from the record queue into
the W register without waiting for AW to be accepted. AXI allows a
subordinate to wait for WVALID before it raises AWREADY, so the writer never
waits for AWREADY before it offers W. Every AW uses ID 0, so B responses
return in order, and each OKAY response adds its burst's length to LOG_WPTR.

Pending
-------

``pending`` of a channel is high while its staging holds a record or while
the last record it moved into the queue has a sequence number at or above
the acknowledged pointer (LOG_WPTR, or ``counted`` after a write error).
Because responses return in order, that one comparison covers every record
of the channel. The comparison uses the next value of the pointer, so
pending falls in the cycle after the B response, together with the LOG_WPTR
update.

Drops and counters
==================

An arriving record is handled by the first rule that matches. Two records
of one cycle are decided in slot order, and the second sees the cap count
and the free places as the first leaves them. "Truncated" is set by the
first drop of the job, and "closed" by its first dropped DATA record.

===== ========================================= =========================================
Order Condition                                 Result
===== ========================================= =========================================
1     LOG_CTRL.EN clear, fail record            ignored, nothing counted
2     LOG_CTRL.EN clear, DATA record            counted, truncated, closed
3     fail record, the channel is truncated     counted
4     the channel is closed                     counted
5     the log is stopped after a write error    counted, truncated, error_drop
6     LOG_CAP records were staged in the job    counted, truncated
7     a staged record is dropped this cycle     counted, truncated
      because the ring is full
8     no free place in the staging              counted, truncated
9     otherwise                                 staged
===== ========================================= =========================================

A fail record left out by rule 3 takes no place. It can only arrive in slot
0, because slot 1 carries DATA records alone, and a DATA record in slot 1
of the same cycle then takes slot 0 and is decided as if it had arrived
alone. The choice depends only on flops and the inputs, so it is made ahead
of every other decision. Rules 5 to 7 drop the second record of a cycle
whenever they drop the first.

Rule 8 never applies to a DATA record, nor to a fail record that arrives
together with one, because the compare unit sends the records of a
collected cycle only when the staging has room for them. An assertion
checks this.

When the arbiter offers a staged record and the ring is full, that record
and the one behind it are dropped together, counted, and the channel is
marked truncated. After a write error the staged records are dropped one
per cycle. The cap counts staged records of both kinds. A dropped DATA
record closes the channel, whether it arrives, is staged, or is lost after
a write error (the walk reads its kind from the tag array). No fail record
is staged after the first drop of a job and nothing is staged once the
channel is closed, and staged records leave in order, so the records in
memory are the channel's records with every fail record after the first
drop left out, cut after the first dropped DATA record. Up to four drops of
one channel can meet in one cycle (two arrivals and two staged records, or
two arrivals, a staged record and a record counted after a write error),
and OVERFLOW_COUNT adds them all.

The grant of the arbiter is the latest signal of the drop decisions. Every
decision of a channel and the low bits of its overflow count are therefore
worked out for both values of the grant, and the grant only selects one.
The upper part of the count plus one is kept in a register, so the carry
out of the low bits only selects it. The cap count is also kept one record
ahead, so the second record of a cycle is checked with an equality instead
of a second comparison.

``job_start_i`` clears OVERFLOW_COUNT, TRUNCATED, the closed flag,
error_drop and the cap count. A record must not arrive in that cycle, which
the channel lifecycle guarantees because DRAIN waits for pending to fall.

Write errors
============

A B response with SLVERR or DECERR sets LOG_STATUS.ERROR from the next cycle
and stops the log:

* LOG_WPTR stays at the first record of the failing burst. Later B
  responses, OKAY or not, do not move it, because their records would sit
  behind a hole.
* No burst is formed from that cycle on, including in the cycle of the
  error response. An AW already offered stays valid until accepted, and
  every burst already formed sends all its W beats, as AXI requires.
* Every record from LOG_WPTR to ``reserved`` is lost. The unit walks these
  numbers one per cycle, reads each record's channel from the tag array, and
  counts the record as dropped with error_drop set. This takes at most 288
  cycles (32 queued records and 16 bursts of 16).
* Staged records are dropped one per cycle, and every later arrival is
  dropped (rule 4).
* Queued records that were never put in a burst are discarded once the
  formed bursts have left the queue.

Writing one to LOG_STATUS.ERROR gives a one-cycle ``log_restart`` pulse. It
takes effect only when no burst is outstanding (every formed burst has its B
response), the walk has finished and the record queue and the W register
are empty. Otherwise it is ignored and ERROR stays set, and you write it
again later. A restart clears ERROR in the next cycle and sets ``reserved``
and ``formed`` to LOG_WPTR, so the next record takes the place after the
last acknowledged one.

Enabling the log
================

When LOG_CTRL.EN rises and the log is not stopped, the sequence pointers and
LOG_WPTR return to zero in the next cycle. You should write LOG_RPTR to zero
with it. When EN rises while ERROR is set, the pointers keep their values.
The register file accepts LOG_CTRL and LOG_BASE writes only while every
channel is IDLE, so no record is queued or in a burst when they change, and
an assertion checks this.

A record can still be staged when EN rises if EN was cleared while records
were staged, which the register file does not allow but the unit does. A
staged record that moves into the record queue in the cycle in which EN
rises takes sequence number 0, the first place of the new log. The reserved
count becomes 1 and the ring count 1 − LOG_RPTR in the next cycle, so the
ring neither counts a place as free while that record holds it nor keeps a
place that no record holds. A record that finds the old ring full in that
cycle is dropped as in any other cycle, because the free-place count of the
new log takes effect in the next cycle.

Timing
======

All outputs come from flops except ``pending``, which is the OR of the
staged count and a flop.

======================================= ===========================================
Event in cycle t                        Seen at the outputs
======================================= ===========================================
record staged                           pending high and ``staged`` raised from
                                        t + 1
record dropped                          OVERFLOW_COUNT and TRUNCATED from t + 1
B response OKAY                         LOG_WPTR advanced and pending updated
                                        from t + 1
B response SLVERR or DECERR             ERROR from t + 1; records arriving from
                                        t + 1 are dropped
``log_restart`` taken                   ERROR low from t + 1
reset released                          BREADY high from t + 1
======================================= ===========================================

Assertions
==========

The module checks these properties with the project's assertion macros:

* AW and W hold valid, address, length, data and WLAST until accepted.
* The W beats of every burst match the AWLEN that was offered for it.
* A B response arrives only for a burst whose W beats are complete, with
  BID 0.
* Every AW stays inside a 256-byte block and has at most 16 beats.
* The record queue is pushed only when it has room, the unformed records are
  in the queue, at most 16 bursts are outstanding, and the tag array never
  holds more than 288 records.
* A record is reserved only when the ring has a free place.
* No burst is formed while the log is stopped.
* Per channel, no fail record is staged after a drop in the same job,
  nothing is staged after a dropped DATA record or in a cycle that drops a
  staged record, a DATA record is never dropped only because an earlier
  fail record was, a fail record left out is counted, every drop marks the
  channel truncated, and no record arrives with ``job_start_i``.
* Slot 1 carries DATA records only.
* The record queue is empty and no burst is outstanding when EN rises, and
  a record that moves in that cycle leaves the reserved count at 1.
* The staging never holds more than two records, slot 1 arrives only with
  slot 0, and a record that moves to the queue is the oldest one the
  channel staged.
* A DATA record, or a fail record that arrives with one, always finds a
  free place in the staging.

Verification
============

The unit testbench is ``dv/unit/faillog/tb_sgi_faillog.sv``. It drives 16
channels with random runs of fail records, DATA records and pairs of
records in one cycle. Like the compare unit, it sends the records of a
collected cycle only when ``staged`` leaves room for all of them. It also
drives an AXI4 write memory with random AW,
W and B delays, long stalls and random SLVERR and DECERR responses, and a
software model that reads the ring and moves LOG_RPTR at random. The
reference model is written from the interface document. It checks every AW
(address of the next record, 4 KB and ring limits, no write over an unread
record), that each acknowledged record is the next record of its channel
that the log keeps, LOG_WPTR and ERROR in every cycle, pending in every
cycle against the records that are neither acknowledged nor counted, the
contents of memory whenever software reads, and at the end of each job OVERFLOW_COUNT,
TRUNCATED, the cap and error_drop. Where no drop other than the cap can
happen, it checks that each job logs exactly the smaller of its record count
and LOG_CAP. The model cannot tell when a drop for a full ring or a full
staging happens, so it accepts fail records left out in front of a logged
DATA record, and from then on it refuses any logged fail record of the job.
A test passes only if every check it lists has run.

============== ===============================================================
Test           What it does
============== ===============================================================
calm           sparse records on a busy but never stalled bus, small caps;
               every job is predicted exactly
ring_fill      rings of 16, 32 and 64 records that software leaves unread:
               the ring takes exactly its free places and the jobs still end
backpressure   dense records while AW, W or B is held for 3000 cycles, so the
               log overflows while the write channel is back-pressured; then
               a load of 16 records per 17 cycles on a ready bus
bus_error      random write errors, restarts taken and refused, then a
               phase that is predicted exactly
disabled       records with LOG_CTRL.EN clear, then with it set
reset          reset in mid-traffic, records in the first cycle after reset
random         every knob at random, with the log reconfigured and disabled
               between epochs
data_disabled  DATA dumps with LOG_CTRL.EN clear: every DATA record is counted
               in OVERFLOW_COUNT and sets TRUNCATED, fail records are not
               counted; then the same dumps with the log enabled
cap_dump       dense DATA dumps with pairs and small caps, so that the cap
               falls inside a dump and between the two records of one cycle;
               every job is predicted exactly
error_dump     write errors during DATA dumps, restarts, then a phase that is
               predicted exactly
drop_data      fail records sent back to back while W is held, so that every
               channel drops some for want of staging, then DATA records,
               pairs and more fail records: each job logs a prefix of its
               fail records and every one of its DATA records, in order, and
               OVERFLOW_COUNT counts the rest
enable_move    every channel stages a record while the ring is full, EN falls
               for one cycle and rises with LOG_RPTR = 0, and a staged record
               moves into the record queue in the cycle of the rise (the
               testbench counts these cycles); LOG_WPTR must then be one less
               than the channel count, and a ring that software does not read
               must take exactly its free places
============== ===============================================================

The tests run with ``make test TESTS=faillog``. At the load of 16 records
per 17 cycles (0.941 per cycle) on a ready bus with B latencies of 20 to 100
cycles, the writer carried 0.940 records per cycle with no drop
(``make test TESTS=faillog_backpressure``, seed 1).

The testbench also builds with Verilator (``--binary --timing --assert``),
and every test of the table passes with it on seed 1. DATA records also
reach the unit at the top level, in the ``top_collect_`` and ``top_bist_``
tests. No formal proof covers the unit.
