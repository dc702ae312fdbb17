-- Read path pipeline, cycle by cycle

const
  NUM_CHANNELS: 2;
  NUM_SLOTS: 2;
  RING_LINES: 2;
  MAX_BURST_BEATS: 2;
  PROGRAM_LINES: 3;
  LIST_DEPTH: 2;
  FILL_SLOTS: 1;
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
  -- PREP stands for PREP and ARMED (PREP with the first fill flag set),
  -- which the read path treats alike, and EXIT for END, any abort and
  -- START_MISSED.
  Phase: enum { IDLE, VERIFY, PREP, RUN };
  Response: enum { OKAY, SLVERR };
  InputKind: enum { NO_INPUT, R_BEAT, AR_READY, START, DISPATCH, EXIT,
                    INTERP_READ, MATCH };
  EventKind: enum { DISPATCH_EVENT, EXIT_EVENT, READ_EVENT, BAD_READ_EVENT,
                    MATCH_EVENT };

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
    bus_error: boolean;
    stopped: boolean;
    filled: boolean;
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

  -- R beat as registered from the bus (chan is for the checks only)
  BeatStage: record
    valid: boolean;
    id: SlotId;
    last: boolean;
    response: Response;
    data: LineData;
    chan: Channel;
  end;

  -- Kept beat after the slot table read
  WriteStage: record
    valid: boolean;
    chan: Channel;
    line: RingLine;
    entry: EntryIndex;
    last: boolean;
    slverr: boolean;
    data: LineData;
  end;

  -- Ring line read from its bank, checked and taken on the next edge
  FetchStage: record
    valid: boolean;
    chan: Channel;
    bad: boolean;
    data: LineData;
  end;

  Design: record
    channels: array [Channel] of ChannelState;
    slots: array [SlotId] of SlotState;
    queue: array [QueueIndex] of ReadRequest;
    queued: QueueCount;
    memory: array [SlotId] of MemoryBurst;
    beat: BeatStage;
    write: WriteStage;
    fetch: FetchStage;
  end;

  Input: record
    kind: InputKind;
    chan: Channel;
    slot: SlotId;
    response: Response;
    length: Length;
    check: boolean;
    bad: boolean;
  end;

  Issue: record
    chan: Channel;
    beats: BeatCount;
  end;

var
  now: Design;

  -- Arbiter requests, indexed by whether the AR queue's head is accepted on
  -- the edge. They are a function of now, recomputed after every edge.
  requests: array [boolean] of array [Channel] of array [BeatCount] of boolean;

  -- Starts, exits and error responses are allowed only while this is set.
  -- Once it is cleared no edge can undo progress, so every path ends in a
  -- state that only repeats itself, and the deadlock check shows that each
  -- one has every job ended and every slot freed.
  chaos: boolean;

-- Helpers on the flops of the cycle

function active(c: Channel): boolean;
begin
  return now.channels[c].phase != IDLE;
end;

function credit(c: Channel): Pointer;
begin
  return RING_LINES - (now.channels[c].alloc - now.channels[c].read);
end;

function lines_left(c: Channel): Pointer;
begin
  return now.channels[c].length - now.channels[c].alloc;
end;

function has_discarded(c: Channel): boolean;
begin
  return exists s: SlotId do
    now.slots[s].busy & now.slots[s].chan = c & now.slots[s].discard
  endexists;
end;

function fill_slots_held(): 0..NUM_SLOTS;
var
  count: 0..NUM_SLOTS;
begin
  count := 0;
  for s: SlotId do
    if now.slots[s].busy & now.slots[s].fill then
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
    if now.slots[s].busy & !now.slots[s].fill then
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
    if now.slots[s].busy then
      if now.channels[now.slots[s].chan].phase = RUN then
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
    if now.slots[s].busy then
      if now.slots[s].discard
         | now.channels[now.slots[s].chan].phase != RUN then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

function fill_complete(c: Channel): boolean;
var
  next_burst: Pointer;
begin
  next_burst := lines_left(c);
  if next_burst > MAX_BURST_BEATS then
    next_burst := MAX_BURST_BEATS;
  endif;
  return now.channels[c].alloc = now.channels[c].commit
    & (lines_left(c) = 0 | credit(c) < next_burst);
end;

-- Whether channel c may ask for a burst of n lines, its ID aside. A channel
-- in PREP asks for nothing once its first fill flag is set. The fill
-- condition itself also blocks the request in the cycle before the flag is
-- set, because the model's burst size is free and it could otherwise ask for
-- a burst smaller than the one that ended the fill, which the RTL never does.
function can_issue(accepted: boolean; c: Channel; n: BeatCount): boolean;
begin
  return active(c)
    & !(now.channels[c].phase = PREP
        & (now.channels[c].filled | fill_complete(c)))
    & !now.channels[c].stopped
    & (now.queued < AR_QUEUE_DEPTH | accepted)
    & now.channels[c].used < LIST_DEPTH
    & n <= lines_left(c)
    & n <= credit(c)
    & !has_discarded(c);
end;

-- RUN takes the IDs outside the reserve, fills and passes the reserve
function id_free(c: Channel): boolean;
begin
  if now.channels[c].phase = RUN then
    return run_ids_held() < NUM_SLOTS - FILL_SLOTS;
  endif;
  return fill_slots_held() < FILL_SLOTS;
end;

-- RUN first. The turn that serves a fill passed over by RUN on the next
-- edge is left out: with one RUN ID, RUN cannot win two edges in a row.
function may_issue(accepted: boolean; c: Channel; n: BeatCount): boolean;
begin
  if !can_issue(accepted, c, n) | !id_free(c) then
    return false;
  endif;
  if now.channels[c].phase = RUN then
    return true;
  endif;
  return !exists r: Channel do
    now.channels[r].phase = RUN & can_issue(accepted, r, 1) & id_free(r)
  endexists;
end;

procedure update_requests();
begin
  for a: boolean do
    for c: Channel do
      for n: BeatCount do
        requests[a][c][n] := may_issue(a, c, n);
      endfor;
    endfor;
  endfor;
end;

function any_issue(accepted: boolean): boolean;
begin
  return exists c: Channel do exists n: BeatCount do
    requests[accepted][c][n]
  endexists endexists;
end;

-- Every line of the program read and taken, none of them uncorrectable
function all_taken(c: Channel): boolean;
begin
  return !now.channels[c].stopped
    & now.channels[c].read = now.channels[c].length
    & !(now.fetch.valid & now.fetch.chan = c);
end;

function event_allowed(kind: EventKind; c: Channel): boolean;
begin
  switch kind
  case DISPATCH_EVENT:
    return now.channels[c].phase = PREP & now.channels[c].filled;
  case EXIT_EVENT:
    return active(c)
      & (chaos | now.channels[c].bus_error | now.channels[c].stopped
         | (now.channels[c].phase = RUN & all_taken(c)));
  case READ_EVENT:
    return active(c)
      & !now.channels[c].stopped
      & now.channels[c].read < now.channels[c].commit;
  case BAD_READ_EVENT:
    return chaos
      & active(c)
      & !now.channels[c].stopped
      & now.channels[c].read < now.channels[c].commit;
  case MATCH_EVENT:
    return now.channels[c].phase = VERIFY & all_taken(c);
  endswitch;
end;

function event_input(kind: EventKind): InputKind;
begin
  switch kind
  case DISPATCH_EVENT:
    return DISPATCH;
  case EXIT_EVENT:
    return EXIT;
  case READ_EVENT:
    return INTERP_READ;
  case BAD_READ_EVENT:
    return INTERP_READ;
  case MATCH_EVENT:
    return MATCH;
  endswitch;
end;

function beat_allowed(s: SlotId; response: Response): boolean;
begin
  return now.memory[s].busy & (response = OKAY | chaos);
end;

procedure reset_channel(var d: Design; c: Channel);
begin
  undefine d.channels[c];
  d.channels[c].phase := IDLE;
  d.channels[c].alloc := 0;
  d.channels[c].commit := 0;
  d.channels[c].read := 0;
  d.channels[c].head := 0;
  d.channels[c].used := 0;
  d.channels[c].bus_error := false;
  d.channels[c].stopped := false;
  d.channels[c].filled := false;
end;

procedure free_slot(var d: Design; s: SlotId);
begin
  undefine d.slots[s];
  d.slots[s].busy := false;
end;

-- One clock edge. All logic reads the flops of the cycle (prev) and writes
-- the next state (now). An edge takes at most one input from outside (an R
-- beat, ARREADY, a lifecycle event or a ring read), while the R beat
-- stages, the commit, the take and the burst issue advance on every edge.
--
-- R beat stages:
--   beat    R beat registered from the bus
--   lookup  slot table read by RID, an exit on this edge taken as a
--           discard, slot freed at RLAST, own slot discarded on an error
--   write   kept beat written to the ring RAM or reported as BUS_ERROR,
--           done bit set and the burst's lines sealed at RLAST
--   commit  one list entry per edge, from the done bits of the last edge
--
-- Ring read stages:
--   read    committed line read from the ring RAM, its space freed
--   take    line checked: pushed to the line buffer, or an uncorrectable
--           one stops the job's reads; dropped after a stop or on an exit
--
-- Stalls and bypasses, and no others:
--   - The lookup takes an exit of the beat's channel on its own edge as a
--     discard.
--   - An exit marks discard a slot granted on its own edge.
--   - The AR queue takes a grant on the edge its head is accepted.
--   - An exit resets the channel's ring pointers, in-order list and first
--     fill flag, and that reset wins over a commit, a done bit set, a list
--     push, a BUS_ERROR, an interpreter read and the setting of the flag on
--     the same edge.
procedure clock(i: Input; issue: boolean; x: Issue);
var
  prev: Design;
  c: Channel;
  s: SlotId;
  line: RingLine;
  accepted: boolean;
  discard: boolean;
  found: boolean;
  tail: EntryIndex;
begin
  prev := now;
  accepted := i.kind = AR_READY;

  -- Set the first fill flag, held until the exit, from the cycle's state
  for k: Channel do
    if prev.channels[k].phase = PREP & fill_complete(k) then
      now.channels[k].filled := true;
    endif;
  endfor;

  -- Write stage
  if prev.write.valid then
    alias w: prev.write do
      c := w.chan;
      if w.slverr then
        -- Raise BUS_ERROR
        assert w.data.job = 0 "error response of an earlier job's burst";
        now.channels[c].bus_error := true;
      else
        -- Write the reserved line
        assert w.data.job = 0 "ring written by a burst of an earlier job";
        assert prev.channels[c].phase != IDLE
               "ring written while the channel has no job";
        assert isundefined(prev.channels[c].ring[w.line].job)
               "ring line written twice";
        assert (w.line + RING_LINES - prev.channels[c].commit % RING_LINES)
               % RING_LINES
               < prev.channels[c].alloc - prev.channels[c].commit
               "ring line written outside the allocated lines";
        now.channels[c].ring[w.line] := w.data;

        if w.last then
          -- Set the done bit
          assert (w.entry + LIST_DEPTH - prev.channels[c].head)
                 % LIST_DEPTH < prev.channels[c].used
                 "done bit set outside the list";
          assert !prev.channels[c].list[w.entry].done "done bit set twice";
          now.channels[c].list[w.entry].done := true;

          -- Seal every line of the burst
          for b: BeatIndex do
            if b < prev.channels[c].list[w.entry].lines then
              now.channels[c].ring[(w.line + RING_LINES - b) % RING_LINES]
                .sealed := true;
            endif;
          endfor;
        endif;
      endif;
    endalias;
  endif;

  -- Lookup stage
  undefine now.write;
  now.write.valid := false;
  if prev.beat.valid then
    alias b: prev.beat do
      s := b.id;
      assert prev.slots[s].busy "R beat for a free slot";
      assert !prev.slots[s].waiting "R beat before its AR was accepted";
      assert prev.slots[s].received < prev.slots[s].beats
             "R beat past the burst";
      assert b.last = (prev.slots[s].received = prev.slots[s].beats - 1)
             "RLAST out of place";
      c := prev.slots[s].chan;
      discard := prev.slots[s].discard | (i.kind = EXIT & i.chan = c);

      -- Pass a kept beat on, and drop the rest of a burst after an error
      if !discard then
        now.write.valid := true;
        now.write.chan := c;
        now.write.line := (prev.slots[s].line + prev.slots[s].received)
                          % RING_LINES;
        now.write.entry := prev.slots[s].entry;
        now.write.last := b.last;
        now.write.slverr := b.response = SLVERR;
        now.write.data := b.data;
        if b.response = SLVERR then
          now.slots[s].discard := true;
        endif;
      endif;

      -- Step the slot, or free it at RLAST
      if b.last then
        free_slot(now, s);
      else
        now.slots[s].received := prev.slots[s].received + 1;
      endif;
    endalias;
  endif;

  -- Beat register
  undefine now.beat;
  now.beat.valid := false;
  if i.kind = R_BEAT then
    s := i.slot;
    alias m: prev.memory[s] do
      now.beat.valid := true;
      now.beat.id := s;
      now.beat.last := m.sent = m.beats - 1;
      now.beat.response := i.response;
      now.beat.data.job := m.job;
      now.beat.data.index := m.address + m.sent;
      now.beat.data.sealed := false;
      now.beat.chan := m.chan;
      if m.sent = m.beats - 1 then
        undefine now.memory[s];
        now.memory[s].busy := false;
      else
        now.memory[s].sent := m.sent + 1;
      endif;
    endalias;
  endif;

  -- Commit one list entry per channel
  for k: Channel do
    alias p: prev.channels[k]; q: now.channels[k] do
      if p.used > 0 then
        if p.list[p.head].done then
          for b: BeatIndex do
            if b < p.list[p.head].lines then
              assert !isundefined(p.ring[(p.commit + b) % RING_LINES].job)
                     "unwritten line committed";
            endif;
          endfor;
          q.commit := p.commit + p.list[p.head].lines;
          undefine q.list[p.head];
          q.head := (p.head + 1) % LIST_DEPTH;
          q.used := q.used - 1;
        endif;
      endif;
    endalias;
  endfor;

  -- Take stage
  undefine now.fetch;
  now.fetch.valid := false;
  if prev.fetch.valid then
    alias f: prev.fetch do
      c := f.chan;
      if !(i.kind = EXIT & i.chan = c) & !prev.channels[c].stopped then
        if f.bad then
          -- Stop the job's reads and keep the line out
          now.channels[c].stopped := true;
        else
          -- Push the line into the line buffer
          assert !prev.channels[c].stopped
                 "line taken after its job's uncorrectable line";
          assert !f.bad "uncorrectable line taken into the line buffer";
          assert f.data.job = 0 "interpreter read a line of an earlier job";
          assert f.data.sealed
                 "line read before its burst's last beat was written";
        endif;
      endif;
    endalias;
  endif;

  -- Ring read
  if i.kind = INTERP_READ then
    c := i.chan;
    line := prev.channels[c].read % RING_LINES;
    alias d: prev.channels[c].ring[line] do
      assert !isundefined(d.job) "interpreter read an unwritten line";
      assert d.index = prev.channels[c].read
             "interpreter read out of program order";
      now.fetch.valid := true;
      now.fetch.chan := c;
      now.fetch.bad := i.bad;
      now.fetch.data := d;
    endalias;
    undefine now.channels[c].ring[line];
    now.channels[c].read := prev.channels[c].read + 1;
  endif;

  -- AR queue head accepted
  if accepted then
    alias r: prev.queue[0] do
      s := r.id;
      assert !prev.memory[s].busy "ARID reused while its burst is outstanding";
      assert prev.slots[s].busy & prev.slots[s].waiting
             "AR accepted for a slot that is not waiting";
      now.slots[s].waiting := false;
      now.memory[s].busy := true;
      now.memory[s].address := r.address;
      now.memory[s].beats := r.beats;
      now.memory[s].sent := 0;
      now.memory[s].job := r.job;
      now.memory[s].chan := r.chan;
    endalias;
    for q: QueueIndex do
      if q < AR_QUEUE_DEPTH - 1 then
        now.queue[q] := prev.queue[q + 1];
      endif;
    endfor;
    undefine now.queue[AR_QUEUE_DEPTH - 1];
    now.queued := prev.queued - 1;
  endif;

  -- Grant on the first free slot. Free slots hold nothing, so which one is
  -- taken makes no difference under symmetry reduction.
  if issue then
    c := x.chan;
    found := false;
    for t: SlotId do
      if !found & !prev.slots[t].busy then
        s := t;
        found := true;
      endif;
    endfor;
    alias p: prev.channels[c]; q: now.channels[c] do
      tail := (p.head + p.used) % LIST_DEPTH;
      q.list[tail].lines := x.beats;
      q.list[tail].done := false;
      q.used := q.used + 1;
      q.alloc := p.alloc + x.beats;

      now.slots[s].busy := true;
      now.slots[s].chan := c;
      now.slots[s].line := p.alloc % RING_LINES;
      now.slots[s].beats := x.beats;
      now.slots[s].entry := tail;
      now.slots[s].discard := false;
      now.slots[s].fill := p.phase != RUN;
      now.slots[s].waiting := true;
      now.slots[s].received := 0;
      now.slots[s].job := 0;

      alias r: now.queue[now.queued] do
        r.id := s;
        r.address := p.alloc;
        r.beats := x.beats;
        r.job := 0;
        r.chan := c;
      endalias;
      now.queued := now.queued + 1;
    endalias;
  endif;

  -- Lifecycle
  if i.kind = START | i.kind = DISPATCH | i.kind = EXIT | i.kind = MATCH then
    c := i.chan;
  endif;
  switch i.kind
  case START:
    now.channels[c].phase := i.check ? VERIFY : PREP;
    now.channels[c].length := i.length;
  case DISPATCH:
    assert !exists t: SlotId do
             prev.slots[t].busy & prev.slots[t].chan = c
           endexists "channel dispatched with a burst outstanding";
    now.channels[c].phase := RUN;
  case MATCH:
    -- Fetch the program again from its start
    for t: SlotId do
      assert !(prev.slots[t].busy & prev.slots[t].chan = c)
             "pass matched with a burst outstanding";
    endfor;
    reset_channel(now, c);
    now.channels[c].phase := PREP;
    now.channels[c].length := prev.channels[c].length;
  case EXIT:
    -- Mark the channel's slots discard, with one granted on this edge
    for t: SlotId do
      if now.slots[t].busy & now.slots[t].chan = c then
        now.slots[t].discard := true;
      endif;
    endfor;

    -- Age the job ids of everything the job issued
    for t: SlotId do
      if now.slots[t].busy & now.slots[t].chan = c then
        now.slots[t].job := 1;
      endif;
      if now.memory[t].busy & now.memory[t].chan = c then
        now.memory[t].job := 1;
      endif;
    endfor;
    for q: QueueIndex do
      if q < now.queued then
        if now.queue[q].chan = c then
          now.queue[q].job := 1;
        endif;
      endif;
    endfor;
    if now.beat.valid & now.beat.chan = c then
      now.beat.data.job := 1;
    endif;
    if now.write.valid & now.write.chan = c then
      now.write.data.job := 1;
    endif;

    -- Reset ring pointers and in-order list
    reset_channel(now, c);
  else
  endswitch;

  update_requests();
end;

-- Reset

startstate "reset"
begin
  for c: Channel do
    reset_channel(now, c);
  endfor;
  for s: SlotId do
    free_slot(now, s);
    undefine now.memory[s];
    now.memory[s].busy := false;
  endfor;
  undefine now.queue;
  now.queued := 0;
  undefine now.beat;
  now.beat.valid := false;
  undefine now.write;
  now.write.valid := false;
  undefine now.fetch;
  now.fetch.valid := false;
  chaos := true;
  update_requests();
end;

-- Clock edges, one rule per input and issue choice. An edge without an
-- issue is taken only when the arbiter has no burst to issue.

rule "edge"
  !any_issue(false)
==>
var
  i: Input;
  x: Issue;
begin
  i.kind := NO_INPUT;
  clock(i, false, x);
end;

rule "edge with ARREADY"
  now.queued > 0 & !any_issue(true)
==>
var
  i: Input;
  x: Issue;
begin
  i.kind := AR_READY;
  clock(i, false, x);
end;

ruleset s: SlotId; response: Response do
  rule "edge with R beat"
    beat_allowed(s, response) & !any_issue(false)
  ==>
  var
    i: Input;
    x: Issue;
  begin
    i.kind := R_BEAT;
    i.slot := s;
    i.response := response;
    clock(i, false, x);
  end;
endruleset;

ruleset c: Channel; kind: EventKind do
  rule "edge with event"
    event_allowed(kind, c) & !any_issue(false)
  ==>
  var
    i: Input;
    x: Issue;
  begin
    i.kind := event_input(kind);
    i.bad := kind = BAD_READ_EVENT;
    i.chan := c;
    clock(i, false, x);
  end;
endruleset;

ruleset c: Channel; n: Length; check: boolean do
  rule "edge with start"
    chaos & now.channels[c].phase = IDLE & !any_issue(false)
  ==>
  var
    i: Input;
    x: Issue;
  begin
    i.kind := START;
    i.chan := c;
    i.length := n;
    i.check := check;
    clock(i, false, x);
  end;
endruleset;

ruleset ic: Channel; ib: BeatCount do
  rule "edge, issue"
    requests[false][ic][ib]
  ==>
  var
    i: Input;
    x: Issue;
  begin
    i.kind := NO_INPUT;
    x.chan := ic;
    x.beats := ib;
    clock(i, true, x);
  end;

  rule "edge with ARREADY, issue"
    now.queued > 0 & requests[true][ic][ib]
  ==>
  var
    i: Input;
    x: Issue;
  begin
    i.kind := AR_READY;
    x.chan := ic;
    x.beats := ib;
    clock(i, true, x);
  end;

  ruleset s: SlotId; response: Response do
    rule "edge with R beat, issue"
      beat_allowed(s, response) & requests[false][ic][ib]
    ==>
    var
      i: Input;
      x: Issue;
    begin
      i.kind := R_BEAT;
      i.slot := s;
      i.response := response;
      x.chan := ic;
      x.beats := ib;
      clock(i, true, x);
    end;
  endruleset;

  ruleset c: Channel; kind: EventKind do
    rule "edge with event, issue"
      event_allowed(kind, c) & requests[false][ic][ib]
    ==>
    var
      i: Input;
      x: Issue;
    begin
      i.kind := event_input(kind);
      i.bad := kind = BAD_READ_EVENT;
      i.chan := c;
      x.chan := ic;
      x.beats := ib;
      clock(i, true, x);
    end;
  endruleset;

  ruleset c: Channel; n: Length; check: boolean do
    rule "edge with start, issue"
      chaos & now.channels[c].phase = IDLE & requests[false][ic][ib]
    ==>
    var
      i: Input;
      x: Issue;
    begin
      i.kind := START;
      i.chan := c;
      i.length := n;
    i.check := check;
      x.chan := ic;
      x.beats := ib;
      clock(i, true, x);
    end;
  endruleset;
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
  & (forall c: Channel do now.channels[c].phase = IDLE endforall)
  & (forall s: SlotId do !now.slots[s].busy endforall)
==>
begin
  chaos := true;
end;

-- Properties

invariant "busy slot is owed by the bus or the pipeline"
  forall s: SlotId do
    now.slots[s].busy ->
      (now.slots[s].waiting
       & exists q: QueueIndex do q < now.queued & now.queue[q].id = s endexists)
      | (!now.slots[s].waiting
         & (now.memory[s].busy
            | (now.beat.valid & now.beat.id = s & now.beat.last)))
  endforall;

invariant "bus burst has its slot"
  forall s: SlotId do
    now.memory[s].busy -> now.slots[s].busy
  endforall;

invariant "fill slots within limit"
  fill_slots_held() <= FILL_SLOTS;

invariant "channels in RUN hold at most NUM_SLOTS - FILL_SLOTS IDs"
  running_ids() <= NUM_SLOTS - FILL_SLOTS;

invariant "fill or pass waits only behind bursts outside RUN"
  forall c: Channel do
    (active(c) & now.channels[c].phase != RUN
     & can_issue(false, c, 1) & !id_free(c))
    -> other_ids() >= FILL_SLOTS
  endforall;

invariant "committed lines written and sealed"
  forall c: Channel do forall k: RingLine do
    (k + RING_LINES - now.channels[c].read % RING_LINES) % RING_LINES
      < now.channels[c].commit - now.channels[c].read
    -> (!isundefined(now.channels[c].ring[k].job)
        & now.channels[c].ring[k].sealed
        & now.channels[c].ring[k].job = 0)
  endforall endforall;

invariant "pointers ordered"
  forall c: Channel do
    now.channels[c].read <= now.channels[c].commit
    & now.channels[c].commit <= now.channels[c].alloc
    & now.channels[c].alloc - now.channels[c].read <= RING_LINES
  endforall;
