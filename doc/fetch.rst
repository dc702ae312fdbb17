==========
Fetch path
==========

The fetch path reads each channel's program from memory over the AXI4 read
channel and hands it to the channel's interpreter as 128-bit lines, in
program order and exactly once. It consists of ``sgi_fetch``, which only
connects two units:

* ``sgi_axi_rd``, the read manager: it chooses the next burst among the
  channels, holds the table of read slots (ARID = slot), issues AR, looks
  every R beat up by its ID and reports bus errors;
* ``sgi_prefetch``, the prefetch buffer: one ``sgi_prefetch_chan`` per
  channel keeps the fetch address, the ring pointers, the in-order list of
  outstanding bursts and the line buffer, and one ``sgi_prefetch_bank`` per
  RAM bank arbitrates the bank between beat writes and line reads and
  checks every line it reads.

Every ring line is stored with 16 check bits of a Hsiao (72,64) code, 8 for
each 64-bit half, as the interface specification gives. The read manager
computes them from the beat, and the bank checks and corrects the line on
its way to the channel.

::

   ctl_i, chan_cfg_i --> sgi_prefetch_chan (x NUM_CHANNELS) --> line_valid_o/line_data_o
                           |  burst request        ^ ring read
                           v                       |
                        sgi_axi_rd  --- beat --> sgi_prefetch_bank (x NUM_BANKS)
                           ^   |                   1RW RAM 256 x 128
                        R  |   v AR                + check RAM 256 x 32

Ports
=====

==================== ===== ================================================================
Port                 Dir   Use
==================== ===== ================================================================
clk_i, rst_ni        in    clock and active-low asynchronous reset
chan_cfg_i[c]        in    only ``prog_base`` and ``prog_len``, read in the cycle of a start
ctl_i[c].start       in    one-cycle pulse: a new job begins
ctl_i[c].flush       in    one-cycle pulse: the job exits (END, any abort, START_MISSED)
ctl_i[c].run         in    level: the channel is in RUN
ctl_i[c].fill        in    level: the channel is in PREP or ARMED
ctl_i[c].verify      in    level: the channel is in VERIFY
ctl_i[c].decode_wait in    level: the channel is in PREP and its interpreter is not yet ready,
                           so only with ``fill``
status_o[c]          out   ``first_fill_done``, ``committed``, ``bus_error``, ``discard_busy``,
                           ``ecc_error``, ``ecc_corrected``
ecc_inject_i         in    the ECC_INJECT register (``ecc_inject_t``)
ecc_inject_applied_o out   pulse in the cycle of the bank write that takes the injection
ecc_event_o[b]       out   per bank, the line taken from it one cycle earlier, if it was
                           corrected or uncorrectable (``ecc_event_t``)
line_valid_o[c]      out   a program line is offered
line_data_o[c]       out   the line, as the AXI data of its beat
line_ready_i[c]      in    the line is taken in a cycle with ``line_valid_o`` high
m_axi_ar*            out   AXI4 read address, one AR per cycle at most
m_axi_r*             in    AXI4 read data; ``m_axi_rready_o`` is high out of reset
==================== ===== ================================================================

Every output comes from flops, with no path from an input to an output in
the same cycle.

Normal operation
================

Starting a job
--------------

A start pulse loads the channel's fetch line (``prog_base`` >> 4) and its
line count. The count is ⌈(``prog_base`` mod 16 + ``prog_len``) / 16⌉, or
zero for an empty program. A start also clears the ring, the in-order list,
the line buffer and the status, exactly as an exit does.

Bursts
------

The next burst of a channel is the smallest of MAX_BURST_BEATS, the lines
left and the lines up to the next 4 KB boundary. It is sized from registers
in the cycle after any change of the fetch line, and the channel asks for it
one cycle later, so a channel can issue one burst every three cycles. With
ARREADY high, the first AR of a job is on the bus 4 cycles after the start
cycle. A channel asks for a burst only when all of these hold:

* its job has started and the channel is in VERIFY or RUN, or in PREP or
  ARMED while ``first_fill_done`` is low;
* its credit, the unallocated ring space, covers the burst;
* its in-order list has a free entry;
* none of its discarded slots is still outstanding.

``sgi_axi_rd`` grants one request per cycle. The NUM_SLOTS read IDs are
split in two fixed pools. The top FILL_SLOTS IDs (12 to 15 in the full
build, 2 and 3 in the small one) are the reserve, and only channels in PREP,
ARMED or VERIFY take them. The other NUM_SLOTS − FILL_SLOTS IDs serve
channels in RUN. Channels in RUN are served first, round robin among
themselves, whenever one of their IDs is free, and otherwise the cycle goes
to the channels in PREP, ARMED or VERIFY, round robin among themselves, if
a reserved ID is free. One exception keeps a stream of RUN grants from
holding a fill back: a fill or pass that could have been granted in a cycle
won by RUN is granted in the next cycle, ahead of RUN. Each pool therefore bounds its own class, so RUN never
holds more than NUM_SLOTS − FILL_SLOTS IDs, fills and passes never hold more
than FILL_SLOTS, and however busy RUN is, a fill or a pass always finds the
reserve's IDs returning to it. A grant takes the lowest free ID of its pool
at once, and the AR waits in a two-entry queue for ARREADY. A request that
waits there already owns its slot, so a job exit reaches it like any burst
in flight. A burst keeps the pool it was granted from until its RLAST.
Every burst granted in PREP has returned before ``first_fill_done`` rises,
and none is granted after it, so no reserved ID is still held when the
channel enters RUN.

======================= =================================================
Slot field              Use
======================= =================================================
busy                    taken at the grant, freed by RLAST
discard                 set by the channel's exit or start, or by an error
channel                 owning channel
ring line               ring line of the next beat
list entry              entry of the burst in the channel's in-order list
beats left              for the RLAST and range assertions
======================= =================================================

Read data
---------

RREADY is high in every cycle out of reset, so R is never held. A beat is
registered, then looked up by RID in the next cycle, and its line and list
entry are registered again with the data. The check bits are encoded in
that lookup cycle from the registered beat and registered with it, so they
cost no cycle, and they reach the bank on ``write_check`` together with the
data. The bank is written in the third cycle, in which the entry's done bit
is also set if the beat carried RLAST. The slot is freed in the lookup
cycle, so a slot can be granted again before its burst has committed, and
the list entry, not the slot, carries the completion.

A burst therefore commits only after its last beat is in the RAM. Its done
bit is set by the edge that writes the last beat, the channel commits the
entry in the next cycle, and the first read of its lines is granted a cycle
after that at the earliest, so no line is read before the beat that fills
it has been written in the current job. The tight case is a burst of one
line, such as the first burst of a program at PROG_BASE 0x...0FF4, which
the 4 KB boundary cuts after one line, or a one-line last burst. Had the
done bit followed RLAST instead of the write, the channel would read the
line's bank before the beat reached it. It would find the RAM's power-up
contents, which raise ECC_ERROR, or a line of an earlier job, whose valid
check bits let old words through.

Each channel commits done entries from the head of its list, one entry per
cycle, and ``committed`` counts the lines committed since the start.
``committed`` shows a burst 4 cycles after its RLAST is on the bus, and its
first line can be offered 7 cycles after RLAST.

The in-order list has LIST_DEPTH entries, 8 in the full build and 4 in the
small one. A channel never has more than RING_LINES lines uncommitted, and a
burst is short only at a 4 KB boundary or at the program's end, so at most
five bursts are listed (three in the small build) and the free-entry
condition never holds a request back at these sizes. It stays because
completed entries remain listed behind an unfinished head while their slots
are reused, which could overflow a smaller list.

Ring RAM and line reads
-----------------------

Line i of the ring of channel c is row (RING_LINES / NUM_BANKS) × c +
i / NUM_BANKS of bank i mod NUM_BANKS. Each bank is one ``sgi_ram_1rw`` of
256 × 128 in the full build and 16 × 128 in the small build, with a check
RAM ``sgi_ram_1rw`` of BANK_ROWS × CHECK_RAM_W beside it (256 × 32, the
macro fakeram7_256x32, in the full build and 16 × 32 in flops in the small
build). Both RAMs of a bank share the row, the enable and the write enable.
Check word bits 7:0 hold half 0's check bits and bits 15:8 half 1's. Bits
31:16 are written as zero and not read. In each cycle a bank either takes
the R beat that falls into it or reads one line for one of the channels
whose next line lies in it, round robin. A line read is granted in one
cycle, leaves the RAM in the next and reaches the line buffer in the one
after, since the bank's read data is registered.

The bank checks the line in that last cycle, on its registered data and
check bits, and hands the corrected line, its status and its syndromes to
the channel it read for. The check has no register of its own.

A channel reads its committed lines in ring order into a line buffer of
BUFFER_LINES = 4 lines and offers the oldest one on ``line_valid_o``. A read
is requested only while the buffer has room for it and for the reads in
flight. A line leaves the ring, and adds to the credit, when it is read.

Line buffer size
----------------

Successive beats of one burst write successive banks, so in a run of writes
to one bank every slot appears at most once, and the longest run is
NUM_SLOTS = 16 cycles. A channel whose next line is in that bank then waits
for the run, for up to NUM_CHANNELS − 1 = 15 other channels ahead of it in
the bank's round robin, and for the 2 cycles of the read, 33 cycles at
most. At the delivery target a channel takes one line every 16 cycles.
Right after it takes a line, a buffer of 4 lines still holds 3, which last
48 cycles and cover the worst wait with 15 cycles to spare. A buffer of 3
lines would hold 32 cycles of data, one cycle short. The ECC check adds no
stage between the bank and the buffer, so a read still takes two cycles
and this sizing holds unchanged.

Checked lines
-------------

A channel takes every line that returns to it from a bank, except in a
cycle with a flush or a start, in which the line is dropped unchecked. A
clean or corrected line is pushed into the line buffer, and a corrected one
also pulses ``ecc_corrected`` in the next cycle. An uncorrectable line is
not pushed. The channel then stops for the rest of the job. It requests no
further line read, drops unchecked the lines whose reads are under way, and
pulses ``ecc_error`` in the next cycle, so the pulse comes once per job at
most. ``sgi_chan`` turns the pulse into the ECC_ERROR abort, or into
the end of the pass in VERIFY.

``ecc_event_o[b]`` is registered and shows, one cycle after the take, the
line taken from bank b if it was corrected or uncorrectable, with its row
and the syndromes of both halves. A bank serves one channel per cycle, so
one event per bank is enough. Lines are counted from these events, which is
why a line dropped unchecked is never counted.

Error injection
---------------

``ecc_inject_i`` carries the ECC_INJECT register. While it is armed, the
read manager alters the next beat of the named channel that it writes into
a bank. It encodes the check bits from the beat as received and inverts the
named positions of one codeword in the registered data and check bits, in
the same stage, so the decision uses the register of the lookup cycle. A
beat that is dropped (a discarded slot, an error response or a flush) is
not written and does not take the injection. ``ecc_inject_applied_o``
pulses in the cycle of the altered bank write, and the register file clears
ARMED at the end of it. The register still shows ARMED in the lookup cycle
of the channel's next beat, so the read manager must not alter a second
beat on its own account. The exception is a write of ECC_INJECT that
completed in the cycle before, which the ``written`` bit of
``ecc_inject_i`` shows for one cycle: the value is then a new arming, and
the beat in lookup takes it. The register file does not clear ARMED for a
pulse that meets ``written``, because that pulse comes from a beat that
read the value before the write. The new arming then stays until a later
beat of its channel takes it. Normal writes are never touched.

First fill
----------

``first_fill_done`` rises when all of these hold, and stays high until the
next exit or start:

* every burst requested by the job has committed;
* the ring has no room for the next burst (its credit is below the next
  burst's size), or no line of the program is left to request;
* the line buffer is full, or every committed line has been read into it;
* ``decode_wait`` is low.

The flag is registered, so it rises in the cycle after these conditions
first hold together. The buffer condition keeps the first line reads after
dispatch from meeting a bank that is busy with a neighbour's fill. A program
of zero lines is filled two cycles after its start, or once its decode wait
has fallen.

The decode wait keeps the fill open while the channel is in PREP and its
interpreter is not yet ready. The interpreter decodes ahead in PREP and can
need lines beyond those of one ring before it is ready, for example when
its first timed step lies further on. No burst is asked for once the fill
is complete, so a fill that completed on a full ring would leave the
interpreter waiting for lines that are never fetched. Until the wait falls, the channel asks
for a burst whenever its credit covers the next one, however many rings'
worth of lines the interpreter takes.

Once ``first_fill_done`` is high the channel asks for no burst while its
class is ``fill``. The interpreter goes on taking lines in PREP and ARMED,
so the credit can cover the next burst again long before the dispatch, and
a burst granted then would take a reserved ID that could still be busy in
RUN. The request is therefore raised in the ``fill`` class only while
``first_fill_done`` is low, and the channel asks again from the first cycle
of the ``run`` class.

Verify pass
-----------

A channel with CRC checking on reads its program once in VERIFY before
admission. For the fetch path a pass is a first fill that is read as it
arrives: the start pulse at VERIFY entry loads the fetch line and the count
as for any job, the channel asks for bursts while ``verify`` is high, and
its bursts take IDs of the reserve. The interpreter takes every offered
line in the cycle it is offered, so the ring empties as fast as it is read
and the pass ends when the last line of the program has been taken. After a
match every burst has committed and every line has been read, so the flush
that resets the fetch finds nothing to discard and ``discard_busy`` stays
low. Any other exit from VERIFY discards the pass's outstanding reads
exactly as the exit of a first fill does.

Pass time
---------

You size VERIFY_LEAD from a bound on the pass time, counted from the VERIFY
entry to the cycle in which the last line is taken. These symbols are used:

========= =================================================================
Symbol    Meaning
========= =================================================================
N         program lines, ⌈(PROG_BASE mod 16 + PROG_LEN) / 16⌉
B         bursts of the pass, the sum of ⌈n / MAX_BURST_BEATS⌉ over the
          4 KB pages that hold n lines of the program each, at most
          ⌈N / MAX_BURST_BEATS⌉ + (pages touched − 1)
L         read latency bound, from the cycle an AR is first presented to the
          cycle its RLAST is on the bus, ARREADY waits included
K         channels in PREP, ARMED or VERIFY during the pass, this one among
          them
R         FILL_SLOTS, the IDs of the reserve
M         RING_LINES / MAX_BURST_BEATS, the full bursts a ring holds
E         NUM_SLOTS + NUM_CHANNELS + 1, the worst wait of one line read for
          its bank (see Line buffer size): 33 cycles in the full build, 7 in
          the small one
========= =================================================================

An ID of the reserve is held from its grant to the cycle after its RLAST.
The AR is on the bus at most 2 cycles after the grant (one AR ahead of it
in the queue), so the ID is held for at most T_ID = L + 4 cycles and can be
granted again in the next cycle.

The ring turn of a burst, T_TURN, runs from its grant to the cycle in which
the channel can ask for the burst that reuses its ring space. Its RLAST is
on the bus by L + 2 cycles after the grant. Every earlier burst of the
channel was granted earlier and is done too, so the burst commits 3 cycles
later and its first line read can be granted 2 cycles after that. At most
RING_LINES lines are then unread, the burst's own and those ahead of it,
and they are read in order, one per cycle, with at most E cycles of bank
waits. The request follows the last read by one cycle, so

   T_TURN = L + 8 + RING_LINES + E

which is L + 105 in the full build (405 cycles at L = 300) and L + 23 in
the small build. This counts the whole ring as unread behind a late burst,
which happens only when bursts granted far apart return together.

The pass asks for a burst whenever its ring has room, and two limits set how
often it is granted one. The ring holds M bursts, each for T_TURN, so the
ring alone allows one burst every T_TURN / M cycles. The reserve returns R
IDs every T_ID + 3 cycles at least (the 3 cycles cover the release, the
request register and the grant), and the round robin gives this channel one
of every K grants among channels that ask, so the reserve alone allows one
burst every K (T_ID + 3) / R cycles. The period of the pass's bursts is the
larger of the two,

   P = ⌈max(T_TURN / M, K (T_ID + 3) / R)⌉

and, with K − 1 other channels possibly holding the whole reserve when the
pass begins, its first grant comes at most

   W = ⌈(K − 1) / R⌉ (T_ID + 3)

cycles after the first request, which is 4 cycles after the entry. A grant
of the pass can lose one cycle to a grant in RUN, and no more (see Bursts),
which adds B cycles. The last burst's lines are taken within T_TURN of its
grant, so the last line is taken at most

   T_PASS = 4 + W + (B − 1) P + B + T_TURN

cycles after the entry. For example, a program of 4 KB from a line boundary
(N = 256, B = 16) at L = 300 in the full build takes at most
4 + 0 + 15 × 102 + 16 + 405 = 1955 cycles alone, 4 + 307 + 15 × 307 + 16 +
405 = 5337 cycles with K = 4 channels sharing the reserve, and 4 + 1228 +
15 × 1228 + 16 + 405 = 20073 cycles with K = 16. The interpreter knows the
result 4 cycles after the last line.

The period takes the round robin's share as exact over the pass. A grant
can come later than its share in a single round when other channels' bursts
are short, and earlier in the next, so the bound holds for the pass as a
whole and not burst by burst. The bound is derived here and checked by the
unit test ``pass_bound`` at the worst latency with several channels sharing
the reserve. It is not proved.

Job exit and restart
====================

A flush pulse (or a start) marks every busy slot of the channel discard,
including a slot whose AR still waits in the queue or for ARREADY, and
resets the ring pointers, the in-order list, the line buffer and the
status. ``committed`` and ``first_fill_done`` read zero from the next cycle.
Beats of a discarded slot are taken and dropped. They write nothing, set no
done bit and raise no error, and RLAST frees the slot. ``discard_busy`` is
high from the cycle after the exit while a discarded slot is outstanding,
and falls 2 cycles after the last such RLAST is on the bus. The new job
asks for its first burst only once ``discard_busy`` is low, so no beat of
the old job can reach the new ring.

Events on the same edge have this outcome:

======================================== ==============================================
Events in one cycle                      Outcome
======================================== ==============================================
exit and a grant to the channel          the slot is taken with its discard bit set
exit with a beat on the bus              the beat is dropped
exit one cycle after a beat              the beat is dropped at its lookup
exit two cycles after a beat             the beat is written on the exit edge, into the
                                         exiting job's ring, and its done bit is lost.
                                         It takes a pending injection, which is then
                                         spent on a line that is never read
exit and the error report of a beat      no ``bus_error``
exit and a line taken                    the line belongs to the exiting job
exit or start and a line returning from  the line is dropped unchecked, with no push,
its bank                                 no ECC status and no event
exit and start                           the ring is cleared and the new job begins
======================================== ==============================================

Bus errors
==========

A beat with SLVERR or DECERR on a slot that is not discarded marks that slot
discard, so the rest of the burst is dropped and its list entry is never
done. The channel commits nothing from that burst on and ``discard_busy``
is high until its RLAST. ``bus_error`` pulses for one cycle, 3 cycles after
the beat is on the bus, once per job. An error on a discarded slot, and one
reported in a cycle with an exit or a start, are ignored.

Reset
=====

While ``rst_ni`` is low, ``m_axi_arvalid_o`` and ``m_axi_rready_o`` are low,
every channel is idle and every slot is free. ``m_axi_rready_o`` rises with
the first clock edge after ``rst_ni`` rises, and a start in that first cycle
is taken. The interconnect must be reset together with the block, because
beats of bursts issued before the reset would find free slots.

Assertions
==========

The RTL carries concurrent assertions on:

* AR: ARVALID held and the payload stable until ARREADY, at most
  MAX_BURST_BEATS beats, no burst across 4 KB, and a busy slot behind every
  queued request;
* reserve: a RUN request granted only an ID below NUM_SLOTS − FILL_SLOTS, a
  fill or pass granted only a reserved ID, and a fill passed over for RUN
  granted in the next cycle;
* slots: grants one-hot and to requesting channels, RUN first, only free
  slots granted, discard held until RLAST, every beat on a busy slot within
  its burst, RLAST on the burst's last beat;
* ring: read ≤ commit ≤ alloc, at most RING_LINES allocated, the credit never
  negative and covering every burst granted;
* in-order list: at most LIST_DEPTH entries, a done bit set once and only on
  a listed entry, an empty list with no uncommitted line;
* writes only into lines allocated and not yet committed;
* the line buffer never overfilled, offered lines stable until taken,
  ``committed`` never falling within a job, ``first_fill_done`` held, and
  no burst asked for between a complete first fill and RUN;
* a pass: every offered line taken in the cycle it is offered, and a flush
  after the last line discarding nothing;
* at most one of ``run``, ``fill`` and ``verify`` high, and ``decode_wait``
  only with ``fill``;
* known read data out of every bank and one access per bank and cycle;
* no line read before the beat that fills it was written in the current
  job;
* an uncorrectable line never pushed into the line buffer in the cycle it
  is taken, and after ``ecc_error`` no further line read or push for the
  channel in that job;
* at most one bank write altered per arming of the injection.

Verification
============

The unit testbench ``dv/unit/fetch/tb_sgi_fetch.sv`` drives ``sgi_fetch``
alone. Its classes are an AXI memory model (latency 100 to 300 cycles by
default, reordering across IDs, beat interleaving at random or in lockstep,
error injection, held bursts), a line consumer per channel (random, or one
line every N cycles), a decode wait per job (held from the start for a
number of cycles or until the consumer has taken a number of lines, while
the consumer takes lines at a set rate), and a checker whose expected
values come from the memory contents: every line holds its own address and a hash of it, and
every job sits at its own address, so a stale or misplaced line never
matches. The checker follows each job through its ARs, beats and lines and
checks that:

* every AR is the next burst of exactly one job, sized by the burst rule,
  on an ID with no burst outstanding, and held stable until ARREADY;
* every program line reaches its channel exactly once, in order, and no line
  is offered without a job;
* ``committed`` never runs ahead of the bursts returned in order, never
  falls, and catches up within 8 cycles;
* ``first_fill_done`` rises only as the first fill rule above allows, and
  never in a cycle after one with the decode wait high;
* a channel in its decode wait asks for bursts as its credit allows. While
  the wait is high, the job has lines left and its credit surely covers the
  next burst, the channel's request to the read manager must be high within
  3 cycles. The checker counts the credit from the ARs accepted and the
  lines taken, which never puts it above the channel's own. The request
  register follows the credit by one cycle, and a grant takes the request
  down for two cycles while the next burst is sized, in which the granted
  AR may not yet be accepted. A start also takes two cycles to load the job
  and size its first burst, so 3 cycles leave one to spare. Cycles in which
  an AR waits for ARREADY, which can hide a grant behind it, or in which
  discarded slots are outstanding start the count again. The request is the
  only signal inside ``sgi_fetch`` that the checker reads, besides the RAM
  ports;
* no burst is asked for between a complete first fill and RUN. An AR
  accepted after ``first_fill_done`` was seen must not have been shown
  before it, and must be shown at least 2 cycles after the switch to RUN,
  the earliest that a request in RUN reaches the bus. An AR that waited in
  the queue was granted earlier than it was shown, so while ARREADY is low
  the check can miss a grant made just before RUN;
* ``bus_error`` pulses once for an error of the current job, within 8
  cycles, and never for an error of a discarded burst;
* ``discard_busy`` is high while a discarded burst is outstanding and low
  once none is;
* a new job issues no AR while a burst of an earlier job is outstanding;
* first fills and passes together never hold more than FILL_SLOTS bursts;
* a burst granted while its channel was in RUN has an ID below
  NUM_SLOTS − FILL_SLOTS, and one granted in PREP, ARMED or VERIFY has a
  reserved ID (the class is known when it did not change after the
  handshake of the AR two places ahead, which precedes the grant);
* a pass has taken every line and has nothing outstanding when it matches;
* in RUN, a consumer that takes a line every 16 cycles never waits once its
  first fill is done.

A cycle watchdog ends a test that hangs. Each test prints ``TEST PASSED``
only if every check passed and its own events (stale beats, error pulses,
4 KB splits and so on) occurred. Run them with ``make test
TESTS=fetch_``. The testbench also builds with Verilator (``--binary
--timing``) from the same file list.

======================= ====================================================================
Test (``+TEST=``)       Case
======================= ====================================================================
unaligned_start         programs from any word of any line
end_mid_burst           programs of 0 to 90 words that end inside a burst
page_split              programs that start up to 40 lines before a 4 KB boundary
all_channels            every channel at once, with aborts
flush_pending_ar        exit while the channel's AR waits for ARREADY, then restart
flush_in_flight         exit with bursts in flight, restart in the same cycle or later
restart_stale           restart while the old job's bursts are held back, then released
rlast_flush_edge        exit 3 cycles before to 4 cycles after RLAST, half with an error
stale_error             error response of an exited job after the restart, then live errors
bank_runs               4 channels at the delivery rate while 12 fill, beats in lockstep
delivery                8 channels at one line per 16 cycles, latency 300
delivery_spread         the same at latency 100 to 300
reset                   reset in mid-traffic and a start in the first cycle after it
random                  random latency, gaps, errors and aborts on every channel
worst_bank_run          sixteen bursts written back to back into one bank beside a channel
                        at the delivery rate
list_overflow           the sequence of counterexample 1 of the read protocol models
grant_exit_edge         the sequence of counterexample 3, swept across first-fill and refill
                        grants
pass                    passes on 8 channels, each matched and refetched from PROG_BASE,
                        aborted with bursts out, or ended by a bus error
reserve                 12 channels in RUN that want more bursts than the bus carries, beside
                        rounds of 4 equal passes and of first fills on the other channels
pass_bound              4, 8 and 12 passes beside busy RUN channels at latency 300, each
                        against T_PASS
filled_decode_ahead     lines taken in PREP and ARMED for 0 to 2048 cycles after the first
                        fill, up to every line the ring holds, then a refill in RUN and the
                        rest of the program, on up to 6 channels at latency 20 to 300
fill_decode_wait        lines taken in a decode wait, which falls before the ring is first
                        full, in the cycle it becomes full, after several rings or after
                        the last line. The fill then completes, more lines are taken in
                        the fill class, and RUN takes the rest
======================= ====================================================================

``fill_decode_wait`` first holds back the last beat of a fill on channel 0
alone and moves the fall of the wait from 4 cycles before that RLAST to 8
cycles after it. The ring becomes full when the last commit shows, 4 cycles
after the RLAST, and the test checks that ``first_fill_done`` rises in the
cycle after the later of that commit and the fall. Then 4 channels (2 in
the small build) each run 13 jobs whose wait ends after 1 to 1500 cycles,
or once the consumer has taken a burst's worth of lines, one, two, three or
five rings' worth (with the line buffer), or the whole program. A wait that
ends with the last line must see the fill complete in the next cycle. In
``random`` 30% of the jobs draw a decode wait of up to 2000 cycles or up
to the whole program.

``list_overflow`` holds the reserve with a first fill of another channel,
because RUN can no longer hold every ID, and ``worst_bank_run`` adds one
first fill burst on each reserved ID to the twelve held refills in RUN.
``fetch.f`` builds the full build and ``fetch_small.f`` the small build;
the test list runs every case but ``bank_runs``, ``worst_bank_run`` and the
two delivery tests on both.

Results
=======

========================================= ======================= =============
Figure                                    Measured                Make target
========================================= ======================= =============
delivery, 8 channels, latency 300         1250 lines per channel  ``make test``
                                          in 20,000 cycles (100%) (fetch_delivery)
delivery, 8 channels, latency 100 to 300  1250 lines per channel  ``make test``
                                          in 20,000 cycles (100%) (fetch_delivery_spread)
longest pass, 320 lines, K = 4, beside    7345 cycles, T_PASS     ``make test``
12 busy RUN channels, L up to 487         10991                   (fetch_pass_bound)
longest pass, 320 lines, K = 8, beside    14540 cycles, T_PASS    ``make test``
8 busy RUN channels, L up to 503          22053                   (fetch_pass_bound)
longest pass, 192 lines, K = 12, beside   12311 cycles, T_PASS    ``make test``
4 busy RUN channels, L up to 503          18984                   (fetch_pass_bound)
========================================= ======================= =============

The delivery tests run with the reserve in place, so the eight channels
in RUN share the twelve IDs below it. They fail below 95% of the rate, and
fail at once if a consumer waits. In ``pass_bound`` the memory returns the
first beat 300 cycles after each AR, and the busy RUN channels keep the R
channel full, so the latency L from AR to RLAST that the test measures and
puts into T_PASS reaches about 500 cycles. The test fails a pass that takes
longer than T_PASS. ``worst_bank_run`` reaches the worst case of the line buffer
analysis: sixteen bursts of several channels are written back to back into
one bank, in eight waves, while channel 0 takes a line every 16 cycles.
The longest run of writes to one bank is 16 beats, and channel 0 took 481
lines without a wait. A copy of the fetch path built with a 2-line buffer
fails this test, and one with a 3-line buffer passed it on seeds 1 to 4,
so the 4-line size keeps at least one line of margin over what the test
needs. The longer wait of the analysis above (33 cycles) is not placed
exactly by the test.
