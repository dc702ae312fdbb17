-- Read path protocol, message level

const
  NUM_CHANNELS: 2;
  NUM_SLOTS: 3;
  RING_LINES: 3;
  MAX_BURST_BEATS: 2;
  PROGRAM_LINES: 4;
  LIST_DEPTH: 2;
  FILL_SLOTS: 2;
  AR_QUEUE_DEPTH: 2;

type
  Channel: scalarset(NUM_CHANNELS);
  SlotId: scalarset(NUM_SLOTS);
  RingLine: 0..RING_LINES - 1;
  Pointer: 0..PROGRAM_LINES;
  LineIndex: 0..PROGRAM_LINES - 1;
  Length: 1..PROGRAM_LINES;
  BeatCount: 1..MAX_BURST_BEATS;
  BeatIndex: 0..MAX_BURST_BEATS - 1;
  EntryIndex: 0..LIST_DEPTH - 1;
  EntryCount: 0..LIST_DEPTH;
  QueueIndex: 0..AR_QUEUE_DEPTH - 1;
  QueueCount: 0..AR_QUEUE_DEPTH;
  Phase: enum { IDLE, VERIFY, PREP, ARMED, RUN };
  Response: enum { OKAY, SLVERR };

  -- Job ids are kept relative to the channel's current job: 0 is the
  -- current job and 1 any earlier one, so that states differ by no counter.
  JobId: 0..1;

  LineData: record
    job: JobId;
    index: LineIndex;
    sealed: boolean;
  end;

  ListEntry: record
    lines: BeatCount;
    done: boolean;
  end;

  ChannelState: record
    phase: Phase;
    length: Length;
    alloc: Pointer;
    commit: Pointer;
    read: Pointer;
    head: EntryIndex;
    used: EntryCount;
    stopped: boolean;
    list: array [EntryIndex] of ListEntry;
    ring: array [RingLine] of LineData;
  end;

  SlotState: record
    busy: boolean;
    chan: Channel;
    line: RingLine;
    beats: BeatCount;
    entry: EntryIndex;
    discard: boolean;
    fill: boolean;
    waiting: boolean;
    received: BeatIndex;
    job: JobId;
  end;

  -- Memory side, kept apart from the slot table
  ReadRequest: record
    id: SlotId;
    address: LineIndex;
    beats: BeatCount;
    job: JobId;
    chan: Channel;
  end;

  MemoryBurst: record
    busy: boolean;
    address: LineIndex;
    beats: BeatCount;
    sent: BeatIndex;
    job: JobId;
    chan: Channel;
  end;

var
  channels: array [Channel] of ChannelState;
  slots: array [SlotId] of SlotState;
  queue: array [QueueIndex] of ReadRequest;
  queued: QueueCount;
  memory: array [SlotId] of MemoryBurst;

  -- Starts, exits and error responses are allowed only while this is set.
  -- Once it is cleared no rule can undo progress, so every path ends, and
  -- the deadlock check shows that each one ends with every job ended and
  -- every slot freed.
  chaos: boolean;

-- Channel helpers

function active(c: Channel): boolean;
begin
  return channels[c].phase != IDLE;
end;

-- First fills and passes, which take the reserved IDs
function filling(c: Channel): boolean;
begin
  return channels[c].phase = VERIFY
    | channels[c].phase = PREP
    | channels[c].phase = ARMED;
end;

function credit(c: Channel): Pointer;
begin
  return RING_LINES - (channels[c].alloc - channels[c].read);
end;

function lines_left(c: Channel): Pointer;
begin
  return channels[c].length - channels[c].alloc;
end;

function has_discarded(c: Channel): boolean;
begin
  return exists s: SlotId do
    slots[s].busy & slots[s].chan = c & slots[s].discard
  endexists;
end;

function fill_slots_held(): 0..NUM_SLOTS;
var
  count: 0..NUM_SLOTS;
begin
  count := 0;
  for s: SlotId do
    if slots[s].busy & slots[s].fill then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function run_ids_held(): 0..NUM_SLOTS;
var
  count: 0..NUM_SLOTS;
begin
  count := 0;
  for s: SlotId do
    if slots[s].busy & !slots[s].fill then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

-- IDs held by the bursts of channels in RUN, whatever their kind
function running_ids(): 0..NUM_SLOTS;
var
  count: 0..NUM_SLOTS;
begin
  count := 0;
  for s: SlotId do
    if slots[s].busy then
      if channels[slots[s].chan].phase = RUN then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- IDs held by fills, passes and discarded bursts, whatever their kind
function other_ids(): 0..NUM_SLOTS;
var
  count: 0..NUM_SLOTS;
begin
  count := 0;
  for s: SlotId do
    if slots[s].busy then
      if slots[s].discard | channels[slots[s].chan].phase != RUN then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- Whether channel c may ask for a burst of n lines, its ID aside. ARMED
-- stands for every cycle from a complete first fill to the dispatch, in
-- which the channel asks for nothing although its interpreter goes on
-- reading lines.
function can_issue(c: Channel; n: BeatCount): boolean;
begin
  return active(c)
    & channels[c].phase != ARMED
    & !has_discarded(c)
    & !channels[c].stopped
    & !isundefined(channels[c].length)
    & channels[c].used < LIST_DEPTH
    & n <= lines_left(c)
    & n <= credit(c)
    & queued < AR_QUEUE_DEPTH;
end;

-- RUN takes the IDs outside the reserve, fills and passes the reserve
function id_free(c: Channel): boolean;
begin
  if channels[c].phase = RUN then
    return run_ids_held() < NUM_SLOTS - FILL_SLOTS;
  endif;
  return fill_slots_held() < FILL_SLOTS;
end;

procedure free_slot(s: SlotId);
begin
  undefine slots[s];
  slots[s].busy := false;
end;

procedure reset_channel(c: Channel);
begin
  undefine channels[c];
  channels[c].phase := IDLE;
  channels[c].alloc := 0;
  channels[c].commit := 0;
  channels[c].read := 0;
  channels[c].head := 0;
  channels[c].used := 0;
  channels[c].stopped := false;
end;

-- Job exit: END, any abort, START_MISSED
procedure exit_job(c: Channel);
begin
  -- Mark every slot of the channel discard
  for s: SlotId do
    if slots[s].busy & slots[s].chan = c then
      slots[s].discard := true;
    endif;
  endfor;

  -- Age the job ids of every burst the job issued
  for s: SlotId do
    if slots[s].busy & slots[s].chan = c then
      slots[s].job := 1;
    endif;
  endfor;
  for q: QueueIndex do
    if q < queued then
      if queue[q].chan = c then
        queue[q].job := 1;
      endif;
    endif;
  endfor;
  for s: SlotId do
    if memory[s].busy & memory[s].chan = c then
      memory[s].job := 1;
    endif;
  endfor;

  -- Reset ring pointers and in-order list
  reset_channel(c);
end;

-- Interconnect delivers one R beat to the read manager
procedure receive_beat(s: SlotId; data: LineData; last: boolean;
                       response: Response);
var
  c: Channel;
  line: RingLine;
begin
  assert slots[s].busy "R beat for a free slot";
  assert !slots[s].waiting "R beat before its AR was accepted";
  assert slots[s].received < slots[s].beats "R beat past the burst";
  assert last = (slots[s].received = slots[s].beats - 1) "RLAST out of place";

  c := slots[s].chan;

  if slots[s].discard then
    -- Drop a discarded beat
    if last then
      free_slot(s);
    else
      slots[s].received := slots[s].received + 1;
    endif;

  elsif response = SLVERR then
    -- Abort the job with BUS_ERROR
    assert slots[s].job = 0 "error response of an earlier job's burst";
    exit_job(c);
    if last then
      free_slot(s);
    else
      slots[s].received := slots[s].received + 1;
    endif;

  else
    -- Write the beat into its reserved line
    line := (slots[s].line + slots[s].received) % RING_LINES;
    assert slots[s].job = 0 "ring written by a burst of an earlier job";
    assert active(c) "ring written while the channel has no job";
    assert isundefined(channels[c].ring[line].job) "ring line written twice";
    assert (line + RING_LINES - channels[c].commit % RING_LINES) % RING_LINES
           < channels[c].alloc - channels[c].commit
           "ring line written outside the allocated lines";
    channels[c].ring[line] := data;

    if last then
      -- Seal every line of the burst
      for i: BeatIndex do
        if i < slots[s].beats then
          channels[c].ring[(slots[s].line + i) % RING_LINES].sealed := true;
        endif;
      endfor;

      -- Mark the list entry done and free the slot
      assert (slots[s].entry + LIST_DEPTH - channels[c].head) % LIST_DEPTH
             < channels[c].used "done bit set outside the list";
      assert !channels[c].list[slots[s].entry].done "done bit set twice";
      assert channels[c].list[slots[s].entry].lines = slots[s].beats
             "list entry does not match its slot";
      channels[c].list[slots[s].entry].done := true;
      free_slot(s);
    else
      slots[s].received := slots[s].received + 1;
    endif;
  endif;
end;

-- Reset

startstate "reset"
begin
  for c: Channel do
    reset_channel(c);
  endfor;
  for s: SlotId do
    free_slot(s);
    undefine memory[s];
    memory[s].busy := false;
  endfor;
  undefine queue;
  queued := 0;
  chaos := true;
end;

-- Channel lifecycle

ruleset c: Channel; n: Length; check: boolean do
  rule "start"
    chaos & channels[c].phase = IDLE
  ==>
  begin
    channels[c].phase := check ? VERIFY : PREP;
    channels[c].length := n;
  end;
endruleset;

ruleset c: Channel do
  rule "first fill complete"
    channels[c].phase = PREP
    & channels[c].alloc = channels[c].commit
    & (lines_left(c) = 0
       | credit(c) < (lines_left(c) < MAX_BURST_BEATS
                      ? lines_left(c) : MAX_BURST_BEATS))
  ==>
  begin
    channels[c].phase := ARMED;
  end;

  rule "dispatch"
    channels[c].phase = ARMED
  ==>
  begin
    channels[c].phase := RUN;
  end;

  rule "pass matches"
    channels[c].phase = VERIFY
    & !channels[c].stopped
    & channels[c].read = channels[c].length
  ==>
  var
    length: Length;
  begin
    assert !exists s: SlotId do
             slots[s].busy & slots[s].chan = c
           endexists "pass matched with a burst outstanding";

    -- Fetch the program again from its start
    length := channels[c].length;
    reset_channel(c);
    channels[c].phase := PREP;
    channels[c].length := length;
  end;

  rule "ECC_ERROR"
    channels[c].stopped
  ==>
  begin
    exit_job(c);
  end;

  rule "END at program end"
    channels[c].phase = RUN
    & !channels[c].stopped
    & channels[c].read = channels[c].length
  ==>
  begin
    exit_job(c);
  end;

  rule "END inside the program"
    chaos & channels[c].phase = RUN
  ==>
  begin
    exit_job(c);
  end;

  rule "abort"
    chaos & active(c)
  ==>
  begin
    exit_job(c);
  end;

  rule "START_MISSED"
    chaos & filling(c)
  ==>
  begin
    exit_job(c);
  end;
endruleset;

-- Burst issue

ruleset c: Channel; s: SlotId; n: BeatCount do
  rule "issue AR"
    !slots[s].busy & can_issue(c, n) & id_free(c)
  ==>
  var
    tail: EntryIndex;
  begin
    alias ch: channels[c] do
      assert ch.used < LIST_DEPTH "in-order list overflow";
      tail := (ch.head + ch.used) % LIST_DEPTH;
      ch.list[tail].lines := n;
      ch.list[tail].done := false;
      ch.used := ch.used + 1;

      slots[s].busy := true;
      slots[s].chan := c;
      slots[s].line := ch.alloc % RING_LINES;
      slots[s].beats := n;
      slots[s].entry := tail;
      slots[s].discard := false;
      slots[s].fill := ch.phase != RUN;
      slots[s].waiting := true;
      slots[s].received := 0;
      slots[s].job := 0;

      queue[queued].id := s;
      queue[queued].address := ch.alloc;
      queue[queued].beats := n;
      queue[queued].job := 0;
      queue[queued].chan := c;
      queued := queued + 1;

      ch.alloc := ch.alloc + n;
    endalias;
  end;
endruleset;

-- Interconnect

rule "ARREADY"
  queued > 0
==>
begin
  alias r: queue[0] do
    assert !memory[r.id].busy "ARID reused while its burst is outstanding";
    assert slots[r.id].busy & slots[r.id].waiting
           "AR accepted for a slot that is not waiting";
    slots[r.id].waiting := false;

    memory[r.id].busy := true;
    memory[r.id].address := r.address;
    memory[r.id].beats := r.beats;
    memory[r.id].sent := 0;
    memory[r.id].job := r.job;
    memory[r.id].chan := r.chan;
  endalias;

  -- Pop the AR queue
  for q: QueueIndex do
    if q < AR_QUEUE_DEPTH - 1 then
      queue[q] := queue[q + 1];
    endif;
  endfor;
  undefine queue[AR_QUEUE_DEPTH - 1];
  queued := queued - 1;
end;

ruleset s: SlotId; response: Response do
  rule "R beat"
    memory[s].busy & (response = OKAY | chaos)
  ==>
  var
    data: LineData;
    last: boolean;
  begin
    data.job := memory[s].job;
    data.index := memory[s].address + memory[s].sent;
    data.sealed := false;
    last := memory[s].sent = memory[s].beats - 1;
    if last then
      undefine memory[s];
      memory[s].busy := false;
    else
      memory[s].sent := memory[s].sent + 1;
    endif;
    receive_beat(s, data, last, response);
  end;
endruleset;

-- Commit and interpreter

ruleset c: Channel do
  rule "commit list head"
    channels[c].used > 0 & channels[c].list[channels[c].head].done
  ==>
  begin
    alias ch: channels[c] do
      for i: BeatIndex do
        if i < ch.list[ch.head].lines then
          assert !isundefined(ch.ring[(ch.commit + i) % RING_LINES].job)
                 "unwritten line committed";
        endif;
      endfor;
      ch.commit := ch.commit + ch.list[ch.head].lines;
      undefine ch.list[ch.head];
      ch.head := (ch.head + 1) % LIST_DEPTH;
      ch.used := ch.used - 1;
    endalias;
  end;
endruleset;

-- A line read from the ring may be found uncorrectable
ruleset c: Channel; bad: boolean do
  rule "interpreter reads line"
    active(c)
    & !channels[c].stopped
    & channels[c].read < channels[c].commit
    & (!bad | chaos)
  ==>
  var
    line: RingLine;
  begin
    alias ch: channels[c] do
      line := ch.read % RING_LINES;
      assert !isundefined(ch.ring[line].job) "interpreter read an unwritten line";

      if bad then
        -- Stop the job's reads and keep the line out
        ch.stopped := true;
      else
        assert ch.ring[line].job = 0 "interpreter read a line of an earlier job";
        assert ch.ring[line].index = ch.read
               "interpreter read out of program order";
        assert ch.ring[line].sealed
               "line read before its burst's last beat was written";
      endif;
      undefine ch.ring[line];
      ch.read := ch.read + 1;
    endalias;
  end;
endruleset;

-- Liveness mode

rule "stop exits"
  chaos
==>
begin
  chaos := false;
end;

rule "allow exits"
  !chaos
  & (forall c: Channel do channels[c].phase = IDLE endforall)
  & (forall s: SlotId do !slots[s].busy endforall)
==>
begin
  chaos := true;
end;

-- Properties

invariant "busy slot is owed by the bus"
  forall s: SlotId do
    slots[s].busy ->
      (slots[s].waiting
       & exists q: QueueIndex do q < queued & queue[q].id = s endexists)
      | (!slots[s].waiting & memory[s].busy)
  endforall;

invariant "bus burst has its slot"
  forall s: SlotId do
    memory[s].busy -> slots[s].busy
  endforall;

invariant "fill slots within limit"
  fill_slots_held() <= FILL_SLOTS;

invariant "channels in RUN hold at most NUM_SLOTS - FILL_SLOTS IDs"
  running_ids() <= NUM_SLOTS - FILL_SLOTS;

invariant "fill or pass waits only behind bursts outside RUN"
  forall c: Channel do
    (filling(c) & can_issue(c, 1) & !id_free(c)) -> other_ids() >= FILL_SLOTS
  endforall;

invariant "committed lines written and sealed"
  forall c: Channel do forall k: RingLine do
    (k + RING_LINES - channels[c].read % RING_LINES) % RING_LINES
      < channels[c].commit - channels[c].read
    -> (!isundefined(channels[c].ring[k].job)
        & channels[c].ring[k].sealed
        & channels[c].ring[k].job = 0)
  endforall endforall;

invariant "pointers ordered"
  forall c: Channel do
    channels[c].read <= channels[c].commit
    & channels[c].commit <= channels[c].alloc
    & channels[c].alloc - channels[c].read <= RING_LINES
  endforall;

invariant "new job has no slot of an earlier job writing"
  forall s: SlotId do
    (slots[s].busy & !slots[s].discard) -> slots[s].job = 0
  endforall;
