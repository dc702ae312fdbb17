==================
Read path protocol
==================

The fetch path streams each channel's program from memory into the
channel's ring, puts AXI read data that returns in any order back into
program order, and keeps every beat of an ended job out of the next job's
ring. It also keeps FILL_SLOTS read IDs for first fills and CRC passes, and
puts no line from the ring into a line buffer before its whole burst is in
the ring RAM or after an uncorrectable line. This page gives the rules of
that protocol and what two Murphi models of it found. The models are
``dv/murphi/read_msgs.m`` (the messages) and ``dv/murphi/read_pipe.m`` (the
pipeline of ``sgi_axi_rd`` and ``sgi_prefetch``, cycle by cycle). You run
both with ``make model``.

Protocol
========

Normal operation
----------------

Every outstanding read burst holds one read slot, and its ARID is the slot
number. A slot is taken when the arbiter grants the burst, before the AR is
accepted, and it records the channel, the ring line of the burst's next
beat, the beat count, the burst's entry in the channel's in-order list, a
discard flag and a fill flag. Granted requests wait in an AR queue of
AR_QUEUE_DEPTH = 2 entries for ARREADY, and an AR on the bus is never
withdrawn.

The slots are of two kinds. FILL_SLOTS of them are a reserve for channels
in VERIFY, PREP or ARMED (first fills and passes), and channels in RUN take
only the other NUM_SLOTS − FILL_SLOTS. A burst keeps the kind of its slot
until its RLAST. Among the requests that find a free slot of their kind,
RUN is served first, and a fill or pass that was passed over in a cycle won
by RUN is served in the next cycle. A channel whose first fill is complete
asks for no burst before its dispatch, so a channel enters RUN holding no
slot.

Each channel has a ring of RING_LINES lines with three pointers (alloc,
commit and read) and an in-order list of its outstanding bursts. A list
entry holds the burst's line count and a done bit. The credit of a channel
is its unallocated ring space, and a channel asks for a burst only when the
credit covers the burst and its list has a free entry. A grant allocates the
lines, pushes a list entry with its done bit cleared and takes a slot.

R beats of different slots return in any order and may be interleaved beat
by beat, while the beats of one slot come in order. A beat is registered,
looked up by RID in the next cycle and written into its ring line, with its
check bits, in the cycle after that. The slot is freed at the lookup of
RLAST, and the entry's done bit is set at the edge that writes RLAST into
the ring RAM, so a burst commits only after its last beat is stored. The
write stage carries the channel, line and entry of its beat, so a slot
granted again at once cannot be confused with the burst that held it
before. The channel commits done entries from the head of its list, one
entry per cycle, so the interpreter sees program order however the data
returned. The channel reads committed lines from the ring in order, and
each line read returns its space to the credit. A line is checked when it
returns from the ring, and a clean or corrected line is pushed into the
channel's line buffer for the interpreter (or the CRC unit in VERIFY).

Job exit
--------

Every exit of a job from VERIFY, PREP, ARMED or RUN (END, any abort and
START_MISSED) marks every busy slot of the channel discard, including a
slot whose AR still waits in the queue and a slot granted on the exit edge
itself. On the same edge the channel's ring pointers and in-order list are
reset. The beats of a discarded slot are accepted and dropped at the
lookup. They write nothing, set no done bit, raise no error, and RLAST
frees the slot. The channel asks for the first burst of a new job only when
none of its discarded slots is left.

A pass that matches has read every line of the program, so it holds no
slot. Its ring pointers and list are reset, and the program is fetched
again from its start for the run.

Bus errors
----------

An error response (SLVERR or DECERR) on a beat that is kept marks that
beat's own slot discard at the lookup, so the rest of the burst is dropped
and its list entry never becomes done. The error is reported from the write
stage, and the channel's job is aborted with BUS_ERROR some cycles later.
An error on a discarded slot is ignored.

Uncorrectable lines
-------------------

A line that is uncorrectable when it returns from the ring is not pushed
into the line buffer. The channel then stops for the rest of the job. It
reads no further line and asks for no further burst, a line whose read is
already under way is dropped unchecked, and the job is aborted with
ECC_ERROR some cycles later.

Events on one edge
------------------

=============================================== ===========================================
Events on one edge                              Outcome
=============================================== ===========================================
exit and a grant to the same channel            the slot is taken with its discard flag set
exit and the lookup of one of its beats         the beat is dropped
exit and the write of one of its beats          the line is written into the ending job's
                                                ring, and the reset wins over its done bit
exit and a commit                               the reset wins
exit and an error report of its beat            the reset wins, no BUS_ERROR
exit and a line read by the interpreter         the reset wins
exit and the return of a line from the ring     the line is dropped unchecked
done bit set and commit                         the commit sees the done bit one cycle later
AR accepted and a grant                         the grant enters the queue on that edge
=============================================== ===========================================

Decisions
=========

The protocol rests on the rules below. The first list was set before the
models were written, the second came from the models' counterexamples, the
third fixes the pipeline's timing, and the last came with the read-ID
reserve and the ring ECC.

Taken before the models:

* A slot is taken at the grant, and ARID = slot.
* A slot records channel, ring line, beat count, list entry and discard flag.
* Completion (line count and done bit) lives in the channel's in-order list,
  not in the slot.
* RLAST of a kept beat sets its entry's done bit and frees the slot.
* A channel commits done entries from the head of its list only.
* A channel asks for a burst only when its credit covers the burst.
* Every exit marks every slot of the channel discard, a slot whose AR waits
  for ARREADY included, and resets the ring pointers and the list at once.
* The reset wins over a commit on the same edge.
* Discarded beats are dropped, commit nothing and raise no error, and their
  slot is freed at RLAST.
* A new job asks for bursts only once none of the channel's discarded slots
  is left.
* An error on a kept beat aborts the job with BUS_ERROR, and an error on a
  discarded slot is ignored.
* Channels in RUN are served before channels in PREP or ARMED. A slot
  granted to a channel in PREP or ARMED is flagged fill until its RLAST, and
  no such channel gets a slot while FILL_SLOTS flagged slots are busy.
* The interpreter reads committed lines in program order and frees them.

Found by the models (counterexamples 1 to 4 below):

* The in-order list has LIST_DEPTH entries, and a channel asks for a burst
  only when its list has a free entry.
* The lookup takes an exit of the beat's channel on the same edge as a
  discard.
* A slot granted on the edge of its channel's exit is taken with its discard
  flag set.
* An error on a kept beat marks its own slot discard on the same edge.

Pipeline timing, checked by the pipeline model:

* The slot is freed at the lookup of RLAST, one cycle before the done bit is
  set, and the write stage carries channel, line and entry.
* Each channel commits at most one list entry per cycle, from the done bits
  of the cycle before.
* A list push clears its entry's done bit.
* The AR queue takes a grant on the edge its head is accepted.

Added with the read-ID reserve and the ring ECC:

* FILL_SLOTS slots are a reserve for channels in VERIFY, PREP or ARMED, and
  channels in RUN take only the others. This replaces the rule above that
  served RUN strictly first and only capped the slots flagged fill.
* A channel whose first fill is complete asks for no burst before its
  dispatch (counterexample 5).
* The done bit is set at the edge that writes the burst's last beat into
  the ring RAM, with its check bits.
* An uncorrectable line stops the channel's ring reads and burst requests
  for the rest of the job, and a line whose read is under way is dropped.

Models
======

Both models keep a memory side apart from the read manager. The memory
accepts ARs, sends each burst's beats in order, chooses freely which burst
sends next, and may answer any beat with an error. A line read from the
ring may be found uncorrectable, which stands for two flipped bits in one
half of the stored line. A line's data is the pair (job, program line),
with the job counted relative to the channel's current job, so that the
states differ by no counter, and a flag that is set on every line of a
burst when its last beat is written (the line is sealed). A beat or any
other message that its receiver does not expect stops the check with an
error.

The read manager checks:

* ownership: a ring line is written only by a burst of the current job,
  only inside the lines allocated and not yet committed, and only once, and
  a slot that is not discarded always belongs to the current job;
* data: every committed line that is not yet read has been written by the
  current job and sealed, and every line that the interpreter reads is its
  own job's line and sealed, so no line is read before its burst's last
  beat is in the ring RAM;
* ECC (pipeline model): no uncorrectable line and no line read after it in
  the same job is pushed into the line buffer;
* order: the interpreter reads the program lines in order, and the ring
  pointers stay in order (read ≤ commit ≤ alloc);
* messages: an R beat for a free slot, before its AR is accepted, past its
  burst or with RLAST out of place, an AR accepted for a slot that is not
  waiting, an ARID used again while its burst is outstanding, a done bit set
  twice or outside the list, and an error of an ended job's burst;
* slots: every busy slot is owed a beat by the bus, at most FILL_SLOTS
  slots are of the reserved kind, channels in RUN hold at most NUM_SLOTS −
  FILL_SLOTS slots of either kind, a fill or pass that waits for a slot
  finds every reserved slot held by a fill, a pass or a discarded burst,
  and (pipeline model) a channel is dispatched holding no slot;
* deadlock: every job, pass and ECC stop can end and every slot is freed.

Starts, exits and error responses happen only while a flag of the model is
set, and the model can clear the flag at any time. Once it is clear, no
rule undoes progress, so every path ends. Rumur's deadlock check then
reports any state, short of every channel idle and every slot free, from
which no rule makes progress. Every job can therefore still end from any
reachable state, and no slot leaks. With the check on waiting fills and
passes, which shows that channels in RUN never hold the reserve, this is
the models' form of the rule that a fill or pass always gets a slot in the
end. Rumur's own liveness check was not used, because on a first version
of the message model its final pass alone took 255 s.

The message model, ``read_msgs.m``, treats each rule as one message:
a start with or without a pass, a pass that matches, the fill becoming
complete, dispatch, END at the program's end or inside it, an abort,
START_MISSED, ECC_ERROR, a grant, ARREADY, one R beat, a commit and a line
read, clean or uncorrectable. Its R beat is handled whole, so a BUS_ERROR
abort takes effect with its beat. Its line read is taken whole as well, so
it holds the stop and the ECC_ERROR abort of an uncorrectable line but has
no line read under way. It grants the two kinds of slot in any order.

The pipeline model, ``read_pipe.m``, has one rule per clock edge. All its
logic reads the state of the cycle and writes the next one, and its
comments list the only stalls and bypasses that it has. On each edge it
takes at most one input from outside (an R beat, ARREADY, a start with or
without a pass, dispatch, a pass that matches, an exit, or a line read from
the ring, clean or uncorrectable), while the beat stages, the commit, the
take of a line read on the edge before and the arbiter act on every edge.
The arbiter grants whenever a channel may ask and finds a slot of its
kind, RUN first, choosing the channel and the burst size freely within a
kind. PREP and ARMED are one phase, and END, every abort and START_MISSED
are one exit, because the read path treats them alike.

Each channel of the pipeline model keeps a first fill flag, as the RTL
does. The flag is set on the edge after the fill condition holds in PREP
(every requested burst committed, and either the whole program fetched
or the credit short of the next burst), and it is cleared by a start, an
exit or a pass that matches. While the flag is set, the channel asks for no
burst, and it can be dispatched on any later edge, whatever its credit is
by then. The interpreter goes on reading lines in the meantime, so the
credit can cover a burst again before the dispatch. In the cycle in which
the fill condition holds, before the flag is set, the condition itself
also keeps the channel from asking. The RTL's condition also waits for the
line buffer to top up and for the decode ahead to hold the first timed
step, so its fill can end many edges after the ring is first full. The
pipeline model leaves both out and sets the flag on the first edge it can.
The message model's fill ends on any step at which its condition holds,
so it covers a fill that ends late.

======================= ============= ==============
Size                    read_msgs     read_pipe
======================= ============= ==============
channels                2             2
slots                   3             2
FILL_SLOTS (reserve)    2             1
AR queue entries        2             2
ring lines              3             2
program lines           1 to 4        1 to 3
burst lines             1 or 2        1 or 2
in-order list entries   2             2
states                  2,376,996     851,004
rules fired             15,665,417    3,880,317
run time                26 to 36 s    11 to 17 s
======================= ============= ==============

The states, rules and run times were measured by two runs of ``make
model`` on a machine with 8 cores, with other jobs running (a load average
of 4 to 11). On the same machine under a load average of about 75, the
earlier, larger message model ran out of its time. Each run is limited to 300 s, and a run out of time fails. The
verifier uses as many threads as the machine that generates it has, so a
machine with fewer cores takes longer.

What the models leave out
-------------------------

* The burst size is chosen freely as 1 or 2 lines within the lines left,
  which stands for the 4 KB split. A complete first fill could therefore
  ask for a burst smaller than the one that ended it, and in both models
  the interpreter reads lines in PREP and ARMED, so the credit grows again
  before the dispatch. The models need the rule that a complete first fill
  asks for no burst (counterexample 5) for both reasons. The RTL keeps the
  rule by raising a request in the fill class only while its first fill is
  not complete.
* DRAIN, RELEASE and WAIT are not modelled. A job's exit returns the channel
  to IDLE at once, and the next start may follow at once. A pass that
  matches goes on to PREP at once.
* The ring RAM banks, the bank arbitration, the line buffer's four lines
  and its pops, the interpreter's decode and the pattern start rule are not
  modelled. Committed lines are read from the ring at any time, in PREP and
  ARMED as well, and the pipeline model returns a line read one edge later
  where the RTL takes two cycles, so at most one read is under way.
* The ECC code, the check bits, corrected lines and ECC_INJECT are not
  modelled. A line is clean or uncorrectable, it is found uncorrectable
  only when it is read and only while starts and exits are allowed, and the
  CRC value is not modelled, so a CRC mismatch is one of the aborts.
* The turn that serves a fill or pass passed over by RUN in the next cycle
  is not modelled. With one slot outside the reserve, RUN cannot win two
  edges in a row, so the turn never changes a grant at these sizes.
  Within a kind, the round robin is left to the model's free choice.
* The pipeline model is smaller than the message model. At the message
  model's size, an earlier version of it had explored 14.9 million states
  after 15 minutes without finishing. It never has two outside inputs on
  one edge, so an R beat never arrives on the edge of an exit or of
  ARREADY. Each of those events can still meet every stage of a beat that
  arrived earlier.
* Both models were made smaller when the reserve and the ECC were added,
  to stay within the time limit. Their rings and programs are one line
  shorter than before, and the message model's list has two entries
  instead of three, so that it can still fill. At the earlier sizes, with
  an AR queue of one entry, the message model had explored 8.9 million
  states and the pipeline model 6.9 million after about 12 minutes, without
  finishing. At the pipeline model's size a channel has at most two lines
  outstanding, so its list cannot fill, and the rule that a full list asks
  for no burst is checked by the message model alone.
* The pipeline model's arbiter grants from the state of the same cycle.
  The RTL computes a channel's request from the state of the cycle before
  and clears it on an exit, and the model does not check that lag.

Counterexamples
===============

Each counterexample below became a rule of the protocol, and each is a
directed test case of the fetch path.

1. In-order list overflow (message model)
-----------------------------------------

A channel had as many list entries as there are slots. It issued one-line
bursts A and B, A returned and freed its slot, C was granted on that slot,
B returned and freed its slot, and D was granted on it. A and B were done
but not yet committed, so D needed a fourth entry in a list of three.
Completed entries stay listed until the commit reaches them, which can take
long behind an unfinished head burst.

Rule: a channel asks for a burst only when its list has a free entry.

Test case: hold back the RLAST of a channel's oldest burst while its later
short bursts return at once. The channel stops asking once its list is
full, even with slots free, and every line commits in order when the held
burst returns.

2. Exit on the lookup edge (pipeline model)
-------------------------------------------

A one-line job's beat was registered, and the job exited on the next edge.
On that edge the lookup read the slot's discard flag, which was still
clear, while the exit set it. The beat went on as kept, and on the edge
after it wrote its line into the ring that the exit had reset.

Rule: the lookup takes an exit of the beat's channel on the same edge as a
discard. Reading the discard flag in the write stage would serve as well.

Test case: end a job 0 to 3 cycles after one of its beats is on the bus,
start the channel again at once, and check that the new job's ring holds
only its own lines.

3. Grant on the exit edge (pipeline model)
------------------------------------------

A job exited on the edge on which the arbiter granted the channel's burst.
The exit marked the slots that were busy before the edge, so the new slot
stayed live, and its beat was later written into the reset ring.

Rule: a slot granted on the edge of its channel's exit is taken with its
discard flag set.

Test case: abort a channel in the cycle in which its burst is granted, and
check that the burst's beats are dropped and that the next job starts from
an empty ring.

4. Error inside a burst (pipeline model)
----------------------------------------

The first beat of a two-line burst returned SLVERR, and the abort it raised
had not yet taken effect when RLAST returned OKAY. RLAST set the entry's
done bit, and the commit exposed the line of the failed beat, which had
never been written.

Rule: an error on a kept beat marks its own slot discard on the same edge.

Test case: answer the first beat of a multi-beat burst with SLVERR and the
rest with OKAY right behind it, and check that no line of that burst is
committed and that the job ends with BUS_ERROR.

5. Dispatch with a fill burst outstanding (message model)
---------------------------------------------------------

This was found at the message model's earlier size, with rings of four
lines. A channel's first fill completed with one line of credit left,
because the next burst was to be two lines. In ARMED the channel asked for a one-line
burst, got a reserved slot, and was dispatched before the burst returned.
In RUN it then took a slot of its own kind as well and held two slots,
one more than channels in RUN may hold.

Rule: a channel whose first fill is complete asks for no burst before its
dispatch. The RTL keeps it by raising a request in the fill class only
while the first fill is not complete. The credit alone cannot keep it,
because the interpreter decodes ahead in PREP and ARMED and takes lines,
so the line buffer reads the ring and the credit grows. The first fill
itself ends either when the whole program is fetched, or when the credit
is short of the very burst that the channel would ask for next and the
line buffer is full, in either case only once the decode ahead holds the
first timed step. The
assertion ``filled_no_request_a`` of ``sgi_prefetch_chan`` checks the rule
in every simulation. A copy of the RTL whose first fill ended with credit
left for the next burst failed it in ``fetch_random`` and ``top_main_path``.
No directed test aims at the case.

Deliberately broken copies
==========================

To show that the checks catch a broken rule, each change below was applied
to a copy of a model and run. These are deliberate test bugs, and the
copies are not part of the repository. The first table was run on the
models before they held the read-ID reserve and the ring ECC, at their
earlier sizes, and was not run again.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Broken rule
     - Result
   * - Message model: an exit does not mark a slot whose AR waits
     - invariant "new job has no slot of an earlier job writing", and with that invariant removed, "ring written by a burst of an earlier job"
   * - Message model: END inside the program marks no slot discard
     - invariant "new job has no slot of an earlier job writing"
   * - Message model: a commit when any list entry is done, not only the head
     - "unwritten line committed"
   * - Message model: a burst granted with the channel's list full
     - "in-order list overflow" (counterexample 1)
   * - Message model: an error on a discarded slot is handled as a live one
     - "error response of an earlier job's burst"
   * - Message model: a new job asks for bursts while discarded slots are left
     - no error after 600 s and 33.0 million states, stopped unfinished
   * - Pipeline model: the lookup takes no exit of the same edge as a discard
     - "ring written by a burst of an earlier job" (counterexample 2)
   * - Pipeline model: a slot granted on the exit edge stays live
     - "ring written by a burst of an earlier job" (counterexample 3)
   * - Pipeline model: an error does not discard its own slot
     - "unwritten line committed" (counterexample 4)
   * - Pipeline model: a commit on the exit edge wins over the reset
     - invariant "pointers ordered"
   * - Pipeline model: a done bit set on the exit edge wins over the reset
     - no error, complete run
   * - Pipeline model: a new job asks for bursts while discarded slots are left
     - no error after 636 s and 15.7 million states, stopped unfinished

The second table was run on copies of the models as they are now, at the
sizes above, except that the pipeline model's rows before its last two
were run before it kept a first fill flag. Each copy was generated and run
as ``make model`` does, with two threads.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Broken rule
     - Result
   * - Message model: a channel in RUN takes a reserved slot when the others are held
     - invariant "channels in RUN hold at most NUM_SLOTS - FILL_SLOTS IDs"
   * - Message model: one pool of slots, in which fills and passes are only capped at FILL_SLOTS (the rule before the reserve)
     - invariant "channels in RUN hold at most NUM_SLOTS - FILL_SLOTS IDs", and with that invariant removed, "fill or pass waits only behind bursts outside RUN"
   * - Message model: a channel whose first fill is complete asks for bursts (counterexample 5)
     - invariant "fill or pass waits only behind bursts outside RUN"
   * - Message model: fills and passes get no slot
     - invariant "fill or pass waits only behind bursts outside RUN", after the first start
   * - Message model: no ECC_ERROR abort follows an uncorrectable line
     - deadlock, with the stopped channel's job never ended
   * - Message model: a burst granted with the channel's list full
     - "in-order list overflow" (counterexample 1, at the new size)
   * - Pipeline model: a channel in RUN takes a reserved slot when the other is held
     - invariant "channels in RUN hold at most NUM_SLOTS - FILL_SLOTS IDs"
   * - Pipeline model: fills and passes get no slot
     - invariant "fill or pass waits only behind bursts outside RUN", after the first start
   * - Pipeline model: the done bit is set at the lookup of RLAST, an edge before the ring RAM write of the last beat
     - "unwritten line committed"
   * - Pipeline model: the same, with the commit's check for unwritten lines removed
     - no error, complete run, because the commit then falls on the edge of the RAM write and no line is read early
   * - Pipeline model: the done bit is set at the write of a burst's first beat, with the commit's check for unwritten lines removed
     - invariant "committed lines written and sealed"
   * - Pipeline model: a line whose read is under way at an uncorrectable line is taken
     - "line taken after its job's uncorrectable line"
   * - Pipeline model: the uncorrectable line itself is pushed, and the stop acts from the next line
     - "uncorrectable line taken into the line buffer"
   * - Pipeline model: no exit follows an uncorrectable line
     - deadlock, with the stopped channel's job never ended
   * - Pipeline model: the channel is dispatched on its first fill flag, but asks again in PREP and ARMED once its credit covers a burst
     - "channel dispatched with a burst outstanding", after a fill of two lines of a three-line program, one line read and the third line asked for in ARMED, and with that check removed, invariant "fill or pass waits only behind bursts outside RUN"
   * - Pipeline model: only the first fill flag keeps the channel from asking, and the fill condition does not in its own cycle
     - no error, complete run, with the same 851,004 states and 3,880,317 rules as the model, so at these sizes no fill ends with credit left for a smaller burst

A done bit that outlives the reset is harmless, because a list push clears
its entry's done bit before the entry can be committed. The rule that a new
job waits for the channel's discarded slots was not shown to be needed for
the checked properties, because the dropping of discarded beats already
keeps them out of the ring. Its broken copies ran out of time without an
error, so it is kept as specified.
