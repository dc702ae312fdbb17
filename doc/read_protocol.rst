==================
Read path protocol
==================

The fetch path streams each channel's program from memory into the
channel's ring, puts AXI read data that returns in any order back into
program order, and keeps every beat of an ended job out of the next job's
ring. This page gives the rules of that protocol and what two Murphi models
of it found. The models are ``dv/murphi/read_msgs.m`` (the messages) and
``dv/murphi/read_pipe.m`` (the pipeline of ``sgi_axi_rd`` and
``sgi_prefetch``, cycle by cycle). You run both with ``make model``.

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

Each channel has a ring of RING_LINES lines with three pointers (alloc,
commit and read) and an in-order list of its outstanding bursts. A list
entry holds the burst's line count and a done bit. The credit of a channel
is its unallocated ring space, and a channel asks for a burst only when the
credit covers the burst and its list has a free entry. A grant allocates the
lines, pushes a list entry with its done bit cleared and takes a slot.

R beats of different slots return in any order and may be interleaved beat
by beat, while the beats of one slot come in order. A beat is registered,
looked up by RID in the next cycle and written into its ring line in the
cycle after that. The slot is freed at the lookup of RLAST, and the entry's
done bit is set with the write of RLAST. The write stage carries the
channel, line and entry of its beat, so a slot granted again at once cannot
be confused with the burst that held it before. The channel commits done
entries from the head of its list, one entry per cycle, so the interpreter
sees program order however the data returned. The interpreter reads
committed lines in order, and each line read returns its space to the
credit.

Job exit
--------

Every exit of a job from PREP, ARMED or RUN (END, any abort and
START_MISSED) marks every busy slot of the channel discard, including a
slot whose AR still waits in the queue and a slot granted on the exit edge
itself. On the same edge the channel's ring pointers and in-order list are
reset. The beats of a discarded slot are accepted and dropped at the
lookup. They write nothing, set no done bit, raise no error, and RLAST
frees the slot. The channel asks for the first burst of a new job only when
none of its discarded slots is left.

Bus errors
----------

An error response (SLVERR or DECERR) on a beat that is kept marks that
beat's own slot discard at the lookup, so the rest of the burst is dropped
and its list entry never becomes done. The error is reported from the write
stage, and the channel's job is aborted with BUS_ERROR some cycles later.
An error on a discarded slot is ignored.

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
done bit set and commit                         the commit sees the done bit one cycle later
AR accepted and a grant                         the grant enters the queue on that edge
=============================================== ===========================================

Decisions
=========

The protocol rests on the rules below. The first list was set before the
models were written, the second came from the models' counterexamples, and
the third fixes the pipeline's timing.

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

Models
======

Both models keep a memory side apart from the read manager. The memory
accepts ARs, sends each burst's beats in order, chooses freely which burst
sends next, and may answer any beat with an error. A line's data is the
pair (job, program line), with the job counted relative to the channel's
current job, so that the states differ by no counter. A beat or any other
message that its receiver does not expect stops the check with an error.

The read manager checks:

* ownership: a ring line is written only by a burst of the current job,
  only inside the lines allocated and not yet committed, and only once, and
  a slot that is not discarded always belongs to the current job;
* data: a committed line has been written, and every line that the
  interpreter reads is its own job's line;
* order: the interpreter reads the program lines in order, and the ring
  pointers stay in order (read ≤ commit ≤ alloc);
* messages: an R beat for a free slot, before its AR is accepted, past its
  burst or with RLAST out of place, an AR accepted for a slot that is not
  waiting, an ARID used again while its burst is outstanding, a done bit set
  twice or outside the list, and an error of an ended job's burst;
* slots: every busy slot is owed a beat by the bus, and FILL_SLOTS holds;
* deadlock: every job can end and every slot is freed.

Starts, exits and error responses happen only while a flag of the model is
set, and the model can clear the flag at any time. Once it is clear, no
rule undoes progress, so every path ends. Rumur's deadlock check then
reports any state, short of every channel idle and every slot free, from
which no rule makes progress. Every job can therefore still end from any
reachable state, and no slot leaks. Rumur's own liveness check was not used,
because on a first version of the message model its final pass alone took
255 s.

The message model, ``read_msgs.m``, treats each rule as one message:
a start, the fill becoming complete, dispatch, END at the program's end or
inside it, an abort, START_MISSED, a grant, ARREADY, one R beat, a commit
and a line read. Its R beat is handled whole, so a BUS_ERROR abort takes
effect with its beat.

The pipeline model, ``read_pipe.m``, has one rule per clock edge. All its
logic reads the state of the cycle and writes the next one, and its
comments list the only stalls and bypasses that it has. On each edge it
takes at most one input from outside (an R beat, ARREADY, a start,
dispatch, an exit, or a line read), while the beat stages, the commit and
the arbiter act on every edge. The arbiter grants whenever a channel may
ask, choosing the channel and the burst size freely. PREP and ARMED are
one phase, and END, abort and START_MISSED are one exit, because the read
path treats them alike.

======================= ============= ==============
Size                    read_msgs     read_pipe
======================= ============= ==============
channels                2             2
slots                   3             2
AR queue entries        2             2
ring lines              4             3
program lines           1 to 5        1 to 4
burst lines             1 or 2        1 or 2
in-order list entries   3             2
FILL_SLOTS              2             1
states                  3,930,842     1,216,526
rules fired             27,143,398    5,894,714
run time                49 s          39 s
======================= ============= ==============

The states, rules and run times were measured by ``make model`` on a
machine with 8 cores, with other jobs running. Under a heavier load the
message model took 176 s. Each run is limited to 300 s, and a run out of
time fails. The verifier uses as many threads as the machine that
generates it has, so a machine with fewer cores takes longer.

What the models leave out
-------------------------

* The burst size is chosen freely as 1 or 2 lines within the lines left,
  which stands for the 4 KB split.
* DRAIN, RELEASE and WAIT are not modelled. A job's exit returns the channel
  to IDLE at once, and the next start may follow at once.
* The ring RAM banks, the line buffer, the bank arbitration, the
  interpreter's decode and the pattern start rule are not modelled. The
  interpreter takes committed lines at any time.
* The pipeline model is smaller than the message model. At the message
  model's size, an earlier version of it had explored 14.9 million states
  after 15 minutes without finishing. It never has two outside inputs on
  one edge, so an R beat never arrives on the edge of an exit or of
  ARREADY. Each of those events can still meet every stage of a beat that
  arrived earlier.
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

Deliberately broken copies
==========================

To show that the checks catch a broken rule, each change below was applied
to a copy of a model and run. These are deliberate test bugs, and the
copies are not part of the repository.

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

A done bit that outlives the reset is harmless, because a list push clears
its entry's done bit before the entry can be committed. The rule that a new
job waits for the channel's discarded slots was not shown to be needed for
the checked properties, because the dropping of discarded beats already
keeps them out of the ring. Its broken copies ran out of time without an
error, so it is kept as specified.
