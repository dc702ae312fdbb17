// Decode budget of the delivery figures

localparam int SGI_BUDGET_EARLY = -1_000_000;
localparam int SGI_BUDGET_NONE = -2_000_000;
localparam int SGI_BUDGET_NEVER = 1 << 30;
localparam int SGI_BUDGET_DEPTH = 9;

// Start lead of the latest start: dispatch T_START cycles before the first
// timed step begins
localparam int SGI_BUDGET_LATEST_LEAD = 4;

// Range of the decode's lead
localparam int SGI_BUDGET_LEAD_LOW = -128;
localparam int SGI_BUDGET_LEAD_HIGH = 127;

typedef enum int {
  SGI_BUDGET_UNTIMED,
  SGI_BUDGET_PATTERN,
  SGI_BUDGET_STEP,
  SGI_BUDGET_SHIFT,
  SGI_BUDGET_LOS,
  SGI_BUDGET_POLL,
  SGI_BUDGET_END,
  SGI_BUDGET_PRPG,
  SGI_BUDGET_BLOCK_SHIFT,
  SGI_BUDGET_BLOCK_CAPTURE
} sgi_budget_kind_e;

// What the decode does in a cycle, in rising order of precedence where two
// apply at once
typedef enum int {
  SGI_BUDGET_IN_HAND,
  SGI_BUDGET_WORDS,
  SGI_BUDGET_PROGRESS
} sgi_budget_cycle_e;

// Why a release came later than its condition and the one before allow
typedef enum int {
  SGI_BUDGET_FREE,
  SGI_BUDGET_BY_FRONT,
  SGI_BUDGET_BY_LEAD
} sgi_budget_hold_e;

// One instruction as the budget sees it
typedef struct {
  sgi_budget_kind_e kind;
  int               decode;
  int               length;
  int               divide;
  int               records;
  bit               near_end;
  int               release_floor;
  // First SHIFT of an LBIST block, and the unload that ends it
  bit               block_first;
  bit               block_last;
} sgi_budget_item_t;

// Start or end of a span of decode cycles of one kind
typedef struct {
  int cycle;
  int progress;
  int words;
} sgi_budget_edge_t;

// Walks a program through the decode account and the boundary and underrun
// rules. Cycles count from the start given to run(), and the first timed step
// begins three cycles after it, so the dispatch cycle is the cycle before the
// start (T_START = 4 cycles before that step). A queue shows a step in the
// cycle after its push and a record two cycles after its issue. A release
// time is that of its pulse, the cycle after the release. The collect hold is
// not modelled. The first PATTERN of a run is an entry of the step queue, so
// it must be pushed in time like a step, or the job underruns in the cycle the
// step behind it is due.
class sgi_budget;
  sgi_budget_item_t  items        [$];

  // Cycles by item, SGI_BUDGET_NONE where an item has none
  int                push         [$];
  int                decoded      [$];
  int                begins       [$];
  int                released     [$];

  // Boundary wait in front of each item, and the index of its first record
  // (-1 for none)
  int                waits        [$];
  int                first_record [$];

  // Issue cycle and first cycle of use of each record, in job order
  int                issue        [$];
  int                due          [$];

  // Release cycles of the PATTERNs in program order, and what held each
  int                releases     [$];
  sgi_budget_hold_e  held_by      [$];

  // First cycle in which an item's words, or a record's, are in the
  // interpreter, for lines that reach it late; items without one have them in
  // hand
  int                decode_floor [int];
  int                record_floor [int];

  // Commits that find the interpreter holding every line committed before,
  // each with the first later cycle in which it has taken every committed
  // line or holds three lines, the last cycle that the commit holds
  int                front_commits[$];
  int                front_in_hand[$];

  // First timed step (-1 for none), its first decode cycle, the cycles from
  // there to the earliest dispatch (K), the dispatch cycle, and the first
  // cycle in which the interpreter has stopped
  int                first_step;
  int                first_decode;
  int                first_offset;
  int                dispatch_at;
  int                stopped_at;

  // Spans of decode cycles that make progress or wait for words; every other
  // cycle from the first step's decode waits with the words in hand
  int                span_first   [$];
  int                span_last    [$];
  sgi_budget_cycle_e span_kind    [$];

  // Lead at the end of the dispatch cycle, and the spans of cycles at the end
  // of which it is below zero
  int                dispatch_lead;
  int                negative_from[$];
  int                negative_to  [$];

  // What the walk before this one found, which holds the releases of this one
  bit                hold_known;
  int                hold_decoded [$];
  int                hold_stopped;
  int                hold_from    [$];
  int                hold_to      [$];

  // Totals
  int                total_wait;
  int                wait_count;

  // Cycles by which the first late step or record misses, 0 if none is late
  int                late;

  // Fewest spare cycles of a step or record behind the first timed step
  int                slack;

  // Items whose decode or push waited for room in the step queue
  int                queue_holds;

  // Steps behind a run whose first PATTERN was pushed late, the cause of an
  // underrun if one is
  int                late_boundaries;

  // Underrun cycle, and the item and record (-1 for a step) that cause it
  bit                underrun;
  int                underrun_at;
  int                underrun_item;
  int                underrun_record;

  // First cycle of END or of the step that ends the job with an error
  int                end_at;

  // Results of the earliest start kept by run_range(), and whether they
  // differ from those of the latest start
  int                early_waits  [$];
  int                early_begins [$];
  int                early_total_wait;
  int                early_late;
  bit                early_underrun;
  int                early_underrun_at;
  int                early_underrun_item;
  bit                start_bound;

  function void clear();
    items.delete();
    decode_floor.delete();
    record_floor.delete();
    front_commits.delete();
    front_in_hand.delete();
    hold_known = 1'b0;
    reset_results();
  endfunction

  function void reset_results();
    push.delete();
    decoded.delete();
    begins.delete();
    released.delete();
    waits.delete();
    first_record.delete();
    issue.delete();
    due.delete();
    releases.delete();
    held_by.delete();
    span_first.delete();
    span_last.delete();
    span_kind.delete();
    negative_from.delete();
    negative_to.delete();
    total_wait      = 0;
    wait_count      = 0;
    late            = 0;
    slack           = 1 << 30;
    queue_holds     = 0;
    late_boundaries = 0;
    underrun        = 1'b0;
    underrun_at     = -1;
    underrun_item   = -1;
    underrun_record = -1;
    end_at          = -1;
    first_decode    = SGI_BUDGET_NONE;
    first_offset    = 0;
    dispatch_at     = SGI_BUDGET_NONE;
    stopped_at      = SGI_BUDGET_NEVER;
    dispatch_lead   = 0;
  endfunction

  function void add(sgi_budget_kind_e kind, int decode, int length, int divide, int records,
                    bit near_end, int release_floor);
    sgi_budget_item_t item;
    item.kind          = kind;
    item.decode        = decode;
    item.length        = length;
    item.divide        = divide;
    item.records       = records;
    item.near_end      = near_end;
    item.release_floor = release_floor;
    items.push_back(item);
  endfunction

  // PORT, SELECT, MASK, DCMP and CHECK take one decode cycle, MISR two
  function void add_untimed(int cycles = 1);
    add(SGI_BUDGET_UNTIMED, cycles, 0, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // A PATTERN; a floor holds its release back, for a start rule met late
  function void add_pattern(int release_floor = SGI_BUDGET_EARLY);
    add(SGI_BUDGET_PATTERN, 1, 0, 0, 0, 1'b0, release_floor);
  endfunction

  // CAPTURE, UPDATE, IDLE or LOC at-speed capture of the given run time
  function void add_step(int length);
    add(SGI_BUDGET_STEP, 1, length, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  function void add_shift(int count, int divide, bit near_end);
    add(SGI_BUDGET_SHIFT, 1, count * divide, divide, count, near_end, SGI_BUDGET_EARLY);
  endfunction

  function void add_los(int window);
    add(SGI_BUDGET_LOS, 1, window, 0, 1, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // A POLL with the run time it takes, all attempts included
  function void add_poll(int length);
    add(SGI_BUDGET_POLL, 2, length, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // A PRPG, decoded in two cycles
  function void add_prpg();
    add(SGI_BUDGET_PRPG, 2, 0, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // A SHIFT of an LBIST block; the first is decoded with the LBIST in two cycles, and its
  // step is pushed together with its first record
  function void add_block_shift(int count, int divide, bit first, bit last);
    add(SGI_BUDGET_BLOCK_SHIFT, first ? 2 : 0, count * divide, divide, count, 1'b0,
        SGI_BUDGET_EARLY);
    items[$].block_first = first;
    items[$].block_last  = last;
  endfunction

  // The capture of a pattern of an LBIST block, pushed in the cycle after the SHIFT's last
  // record
  function void add_block_capture(int length);
    add(SGI_BUDGET_BLOCK_CAPTURE, 0, length, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // END, or an instruction that ends the job with a program error
  function void add_end();
    add(SGI_BUDGET_END, 1, 0, 0, 0, 1'b0, SGI_BUDGET_EARLY);
  endfunction

  // The words of item index reach the interpreter in the given cycle
  function void set_decode_floor(int index, int cycle);
    decode_floor[index] = cycle;
  endfunction

  // Record index of the job reaches the interpreter in the given cycle
  function void set_record_floor(int index, int cycle);
    record_floor[index] = cycle;
  endfunction

  // A commit in cycle commit_cycle finds every line committed before it
  // taken, and in_hand_cycle is the first later cycle in which the
  // interpreter has taken every committed line or holds three lines
  function void add_front_commit(int commit_cycle, int in_hand_cycle);
    front_commits.push_back(commit_cycle);
    front_in_hand.push_back(in_hand_cycle);
  endfunction

  function int floor_of(int index, int cycle);
    return decode_floor.exists(index) ? most(cycle, decode_floor[index]) : cycle;
  endfunction

  function int record_floor_of(int index, int cycle);
    return record_floor.exists(index) ? most(cycle, record_floor[index]) : cycle;
  endfunction

  static function int most(int a, int b);
    return (a > b) ? a : b;
  endfunction

  static function int least(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // Note what the decode does from cycle first to cycle last. A cycle left
  // out waits with its words in hand.
  function void note(int first, int last, sgi_budget_cycle_e kind);
    if (last < first) return;
    if (span_kind.size() > 0 && span_kind[$] == kind && span_last[$] + 1 == first) begin
      span_last[$] = last;
      return;
    end
    span_first.push_back(first);
    span_last.push_back(last);
    span_kind.push_back(kind);
  endfunction

  // Stop the walk at an underrun
  function void stop(int cycle, int index, int record);
    underrun        = 1'b1;
    underrun_at     = cycle;
    underrun_item   = index;
    underrun_record = record;
  endfunction

  // Fewest cycles from the decode of a first timed step to its dispatch. The
  // channel dispatches three cycles after the push of the first step at the
  // earliest, and four after the issue of the last record it needs to begin.
  // This is K of the lead.
  static function int dispatch_offset(sgi_budget_item_t item);
    int push_after;
    int needed;
    case (item.kind)
      SGI_BUDGET_SHIFT: push_after = item.near_end ? 4 : 1;
      SGI_BUDGET_POLL: push_after = 1;
      SGI_BUDGET_BLOCK_SHIFT: push_after = 2;
      default: push_after = 0;
    endcase
    case (item.kind)
      SGI_BUDGET_SHIFT: needed = (item.records >= 2) ? 2 : item.records;
      SGI_BUDGET_LOS: needed = 1;
      default: needed = 0;
    endcase

    // The records of a block's SHIFT start with its push
    if (item.kind == SGI_BUDGET_BLOCK_SHIFT) return most(5, (item.records >= 2) ? 7 : 6);
    return most(push_after + 3, (needed > 0) ? needed + 4 : 0);
  endfunction

  // Walk the items. With a start lead, the first timed step is decoded in the
  // last cycle that lets the channel dispatch that many cycles before the step
  // begins, and the rest follows by the account. Without one, the walk takes
  // the earliest start, with decode as early as the queues allow. The releases
  // of a walk are held by the decode of the walk before, so walk again until
  // they settle.
  function void run(int start_at = 0, int start_lead = -1);
    int previous[$];
    bit same;
    hold_known = 1'b0;
    walk(start_at, start_lead);
    for (int pass = 0; pass < 20; pass++) begin
      if (!keep_holds() && pass == 0) return;
      previous = releases;
      walk(start_at, start_lead);
      same = previous.size() == releases.size();
      foreach (releases[r]) if (same && previous[r] != releases[r]) same = 1'b0;
      if (same) return;
    end
    $error("sgi_budget: the releases held by the decode do not settle");
  endfunction

  // Keep what holds the releases of the next walk. Returns whether anything
  // can hold one.
  function bit keep_holds();
    hold_known   = 1'b1;
    hold_decoded = decoded;
    hold_stopped = stopped_at;
    hold_from.delete();
    hold_to.delete();

    // A release waits in the cycle after one that ends with a negative lead
    foreach (negative_from[n]) begin
      hold_from.push_back(negative_from[n] + 1);
      hold_to.push_back(negative_to[n] + 1);
    end
    return hold_from.size() > 0 || front_commits.size() > 0;
  endfunction

  // First cycle from the given one in which the release of PATTERN item index
  // is not held, and what held it. Only a PATTERN behind the first step can be
  // held, and only until the cycle after the decode of the next PATTERN or
  // until the interpreter has stopped.
  function int release_free(int index, int cycle, output sgi_budget_hold_e why);
    int free_from;
    int at;
    bit moved;
    why = SGI_BUDGET_FREE;
    if (!hold_known || first_step < 0 || index < first_step) return cycle;
    free_from = hold_stopped;
    for (int j = index + 1; j < items.size(); j++) begin
      if (items[j].kind != SGI_BUDGET_PATTERN) continue;
      if (j < hold_decoded.size() && hold_decoded[j] != SGI_BUDGET_NONE) begin
        free_from = least(free_from, hold_decoded[j] + 1);
      end
      break;
    end
    at = cycle;
    do begin
      moved = 1'b0;
      foreach (front_commits[f]) begin
        if (at < free_from && at >= front_commits[f] && at <= front_in_hand[f]) begin
          at    = front_in_hand[f] + 1;
          why   = SGI_BUDGET_BY_FRONT;
          moved = 1'b1;
        end
      end
      foreach (hold_from[h]) begin
        if (at < free_from && at >= hold_from[h] && at <= hold_to[h]) begin
          at    = hold_to[h] + 1;
          why   = SGI_BUDGET_BY_LEAD;
          moved = 1'b1;
        end
      end
    end while (moved);
    if (at < free_from) return at;
    if (free_from <= cycle) why = SGI_BUDGET_FREE;
    return most(cycle, free_from);
  endfunction

  function void walk(int start_at, int start_lead);
    walk_items(start_at, start_lead);
    find_lead();
  endfunction

  function void walk_items(int start_at, int start_lead);
    int               step_begins[$];
    int               decode_at;
    int               enter;
    int               free_at;
    int               last_release;
    int               poll_taken;
    int               room;
    int               d;
    int               earliest;
    int               begin_at;
    int               next_issue;
    int               period;
    int               back;
    int               run_push;
    int               prpg_step;
    bit               prpg_waiting;
    int               block_issue;
    bit               boundary;
    bit               started;
    sgi_budget_hold_e why;
    reset_results();
    decode_at    = SGI_BUDGET_EARLY;
    free_at      = start_at + 3;
    dispatch_at  = start_at - 1;
    last_release = SGI_BUDGET_EARLY;
    poll_taken   = SGI_BUDGET_EARLY;
    boundary     = 1'b0;
    run_push     = SGI_BUDGET_NONE;
    started      = 1'b0;
    prpg_step    = -1;
    prpg_waiting = 1'b0;
    block_issue  = SGI_BUDGET_EARLY;

    // The first step is the first instruction that pushes a step other than
    // a boundary
    first_step   = -1;
    foreach (items[i]) begin
      if (!(items[i].kind inside {SGI_BUDGET_UNTIMED, SGI_BUDGET_PATTERN, SGI_BUDGET_PRPG})) begin
        first_step = i;
        break;
      end
    end
    if (first_step >= 0) first_offset = dispatch_offset(items[first_step]);

    foreach (items[i]) begin
      push.push_back(SGI_BUDGET_NONE);
      decoded.push_back(SGI_BUDGET_NONE);
      begins.push_back(SGI_BUDGET_NONE);
      released.push_back(SGI_BUDGET_NONE);
      waits.push_back(0);
      first_record.push_back(-1);
    end

    foreach (items[i]) begin
      enter = decode_at;

      // Instructions without a step
      if (items[i].kind == SGI_BUDGET_UNTIMED) begin
        decode_at  = floor_of(i, decode_at);
        note(enter, decode_at - 1, SGI_BUDGET_WORDS);
        decoded[i] = decode_at;
        note(decode_at, decode_at + items[i].decode - 1, SGI_BUDGET_PROGRESS);
        decode_at += items[i].decode;
        continue;
      end

      // A PRPG waits at decode while the register is held for a step already pushed, until
      // the cycle after that step begins and takes it
      if (items[i].kind == SGI_BUDGET_PRPG) begin
        decode_at = floor_of(i, decode_at);
        note(enter, decode_at - 1, SGI_BUDGET_WORDS);
        if (prpg_step >= 0) decode_at = most(decode_at, begins[prpg_step] + 1);
        decoded[i] = decode_at;
        note(decode_at, decode_at + 1, SGI_BUDGET_PROGRESS);
        decode_at += items[i].decode;
        prpg_waiting = 1'b1;
        prpg_step    = -1;
        continue;
      end

      // Step j is pushed no earlier than the cycle before step j - 9 begins
      decode_at = floor_of(i, decode_at);
      if (!(items[i].kind inside {SGI_BUDGET_BLOCK_SHIFT, SGI_BUDGET_BLOCK_CAPTURE})
          || items[i].block_first) begin
        note(enter, decode_at - 1, SGI_BUDGET_WORDS);
      end
      room = (step_begins.size() >= SGI_BUDGET_DEPTH) ?
          step_begins[step_begins.size()-SGI_BUDGET_DEPTH] - 1 : SGI_BUDGET_EARLY;
      if (room > decode_at + ((items[i].kind == SGI_BUDGET_SHIFT) ? 1 : 0)) queue_holds++;

      // A PATTERN is released in the cycle after its decode, one per cycle,
      // and not while its release is held
      if (items[i].kind == SGI_BUDGET_PATTERN) begin
        d            = most(decode_at, room);
        decoded[i]   = d;
        push[i]      = d;
        note(d, d, SGI_BUDGET_PROGRESS);
        last_release = most(most(d + 1, last_release + 1), items[i].release_floor);
        last_release = release_free(i, last_release - 1, why) + 1;
        released[i] = last_release;
        releases.push_back(last_release);
        held_by.push_back(why);
        if (!boundary) run_push = d;
        boundary  = 1'b1;
        decode_at = d + 1;
        continue;
      end

      // Decode the first timed step as late as a dispatch start_lead cycles
      // before it begins allows
      if (!started && start_lead >= 0) begin
        decode_at = most(decode_at, free_at - start_lead - dispatch_offset(items[i]));
      end

      // Decode and push; a SHIFT is decoded without room and pushed with it. The steps of a
      // block are pushed one entry a cycle behind the LBIST's two decode cycles, a SHIFT
      // together with its first record. The cycles of a length check or of a block's entry
      // with a place in the queues make progress.
      case (items[i].kind)
        SGI_BUDGET_SHIFT: begin
          d       = decode_at;
          push[i] = most(items[i].near_end ? d + 4 : d + 1, room);
          note(d, d, SGI_BUDGET_PROGRESS);
          note(most(d + 1, room), push[i], SGI_BUDGET_PROGRESS);
        end
        SGI_BUDGET_BLOCK_SHIFT: begin
          if (items[i].block_first) begin
            d = most(decode_at, room);
            note(d, d + 1, SGI_BUDGET_PROGRESS);
            block_issue = d + 2;
          end else d = block_issue;
          back = issue.size() - SGI_BUDGET_DEPTH;
          push[i] = most(most(block_issue, room), (back >= 0) ? due[back] : SGI_BUDGET_EARLY);
          note(push[i], push[i], SGI_BUDGET_PROGRESS);
        end
        SGI_BUDGET_BLOCK_CAPTURE: begin
          d       = block_issue;
          push[i] = most(block_issue, room);
          note(push[i], push[i], SGI_BUDGET_PROGRESS);
        end
        SGI_BUDGET_POLL: begin
          d       = most(most(decode_at, room - 1), poll_taken + 1);
          push[i] = d + 1;
          note(d, d + 1, SGI_BUDGET_PROGRESS);
        end
        default: begin
          d       = most(decode_at, room);
          push[i] = d;
          note(d, d, SGI_BUDGET_PROGRESS);
        end
      endcase
      decoded[i] = d;
      if (i == first_step) first_decode = d;

      // The first step behind a PRPG takes its register
      if (prpg_waiting) begin
        prpg_step    = i;
        prpg_waiting = 1'b0;
      end

      // Issue times of the records that do not depend on this step
      next_issue = (items[i].kind == SGI_BUDGET_BLOCK_SHIFT) ? push[i] : d + 1;
      if (items[i].records > 0) begin
        enter           = next_issue;
        next_issue      = record_floor_of(issue.size(), next_issue);
        note(enter, next_issue - 1, SGI_BUDGET_WORDS);
        first_record[i] = issue.size();
        back            = issue.size() - SGI_BUDGET_DEPTH;
        if (back >= 0) next_issue = most(next_issue, due[back]);
      end

      // Underrun where the run in front has no entry queued in time
      if (started && boundary && run_push + 3 > free_at) begin
        late_boundaries++;
        if (late == 0) late = run_push + 3 - free_at;
        stop(free_at, i, -1);
        return;
      end
      if (started && boundary && free_at - run_push - 3 < slack) slack = free_at - run_push - 3;

      // Begin on time, wait at a boundary, or underrun
      earliest = push[i] + 3;
      if (items[i].records > 0 && boundary) earliest = most(earliest, next_issue + 4);
      if (boundary) earliest = most(earliest, last_release + 3);
      begin_at = free_at;
      if (started && earliest > free_at) begin
        if (late == 0) late = earliest - free_at;
        if (!boundary) begin
          stop(free_at, i, -1);
          return;
        end
        waits[i] = earliest - free_at;
        total_wait += waits[i];
        wait_count++;
        begin_at = earliest;
      end
      if (started && free_at - earliest < slack) slack = most(0, free_at - earliest);
      begins[i] = begin_at;
      step_begins.push_back(begin_at);

      // Issue the records, each against the one nine places before it
      for (int p = 0; p < items[i].records; p++) begin
        back       = issue.size() - SGI_BUDGET_DEPTH;
        enter      = next_issue;
        next_issue = record_floor_of(issue.size(), next_issue);
        note(enter, next_issue - 1, SGI_BUDGET_WORDS);
        if (back >= 0) next_issue = most(next_issue, due[back]);
        period = (items[i].kind inside {SGI_BUDGET_SHIFT, SGI_BUDGET_BLOCK_SHIFT}) ?
            begin_at + p * items[i].divide : begin_at;
        issue.push_back(next_issue);
        due.push_back(period);
        note(next_issue, next_issue, SGI_BUDGET_PROGRESS);
        if (started && period - next_issue - 4 < slack) slack = most(0, period - next_issue - 4);
        if (started && next_issue + 4 > period) begin
          if (late == 0) late = next_issue + 4 - period;
          stop(period, i, issue.size() - 1);
          return;
        end
        next_issue++;
      end

      // Decode on behind the last record; a POLL holds the next POLL until
      // the port engine takes its register. Inside a block the next entry follows the last
      // one, and the instruction behind the block is decoded after its unload.
      if (items[i].kind == SGI_BUDGET_POLL) begin
        decode_at  = d + 2;
        poll_taken = begin_at - 2;
      end else if (items[i].kind == SGI_BUDGET_BLOCK_SHIFT) begin
        block_issue = next_issue;
        if (items[i].block_last) decode_at = next_issue;
      end else if (items[i].kind == SGI_BUDGET_BLOCK_CAPTURE) begin
        block_issue = push[i] + 1;
      end else begin
        decode_at = most(next_issue, push[i] + 1);
      end

      // The interpreter has stopped from the cycle after the decode of END
      if (items[i].kind == SGI_BUDGET_END) begin
        stopped_at = d + 1;
        end_at     = begin_at;
        break;
      end
      free_at  = begin_at + items[i].length;
      boundary = 1'b0;
      run_push = SGI_BUDGET_NONE;
      started  = 1'b1;
    end
  endfunction

  // Cut the cycles from the first step's decode into spans of one kind and
  // follow the lead through them. The lead is zero at the first decode, a
  // wait for words in the K cycles after it lowers it by one, and a cycle of
  // progress behind them up to and including the dispatch cycle raises it by
  // one. After the dispatch cycle, a wait for words lowers it by one, and a wait with the words in
  // hand lowers a positive lead by one and sets a negative one to zero.
  function void find_lead();
    sgi_budget_edge_t edges[$];
    sgi_budget_edge_t point;
    int               progress;
    int               words;
    int               at;
    int               next;
    int               last;
    int               lead;
    int               k;
    if (first_step < 0 || first_decode == SGI_BUDGET_NONE) return;

    // Start and end of every span, in cycle order
    foreach (span_first[s]) begin
      if (span_last[s] < first_decode) continue;
      point.cycle    = most(span_first[s], first_decode);
      point.progress = (span_kind[s] == SGI_BUDGET_PROGRESS) ? 1 : 0;
      point.words    = (span_kind[s] == SGI_BUDGET_WORDS) ? 1 : 0;
      edges.push_back(point);
      point.cycle    = span_last[s] + 1;
      point.progress = -point.progress;
      point.words    = -point.words;
      edges.push_back(point);
    end
    for (int e = 1; e < edges.size(); e++) begin
      point = edges[e];
      k     = e - 1;
      while (k >= 0 && edges[k].cycle > point.cycle) begin
        edges[k+1] = edges[k];
        k--;
      end
      edges[k+1] = point;
    end

    // The interpreter stops after END, or the walk stops at an underrun
    last = (stopped_at < SGI_BUDGET_NEVER) ? stopped_at - 1 : first_decode;
    if (stopped_at >= SGI_BUDGET_NEVER && edges.size() > 0) last = most(last, edges[$].cycle - 1);
    if (stopped_at >= SGI_BUDGET_NEVER) stopped_at = last + 1;

    lead     = 0;
    progress = 0;
    words    = 0;
    at       = first_decode;
    k        = 0;
    while (at <= last) begin
      while (k < edges.size() && edges[k].cycle <= at) begin
        progress += edges[k].progress;
        words    += edges[k].words;
        k++;
      end
      next = (k < edges.size()) ? least(edges[k].cycle - 1, last) : last;

      // Before the dispatch cycle, in the K cycles after the first decode and
      // behind them, and after it
      if (at <= dispatch_at) begin
        if (at <= first_decode + first_offset) begin
          lead = follow(most(at, first_decode + 1), least(least(next, dispatch_at),
                        first_decode + first_offset), 1'b0, progress == 0 && words > 0, 1'b0,
                        lead);
        end
        if (next > first_decode + first_offset) begin
          lead = follow(most(at, first_decode + first_offset + 1), least(next, dispatch_at),
                        progress > 0, 1'b0, 1'b0, lead);
        end
        if (next >= dispatch_at) dispatch_lead = lead;
      end
      if (next > dispatch_at) begin
        lead = follow(most(at, dispatch_at + 1), next, 1'b0, progress == 0 && words > 0,
                      progress == 0 && words == 0, lead);
      end
      at = next + 1;
    end
  endfunction

  // Lead at the end of cycles first to last of one kind, from the lead before
  // them, noting the cycles that end below zero
  function int follow(int first, int last, bit counts, bit starves, bit in_hand, int lead);
    int length;
    int below;
    length = last - first + 1;
    if (counts) begin
      // Only the first cycles of progress before dispatch end below zero
      below = -lead - 1;
      if (below > 0) negative(first, least(last, first + below - 1));
      return least(SGI_BUDGET_LEAD_HIGH, lead + length);
    end
    if (starves) begin
      if (lead < 0) negative(first, last);
      else if (lead < length) negative(first + lead, last);
      return most(SGI_BUDGET_LEAD_LOW, lead - length);
    end
    if (in_hand) return (lead <= 0) ? 0 : most(0, lead - length);
    if (lead < 0) negative(first, last);
    return lead;
  endfunction

  function void negative(int first, int last);
    if (last < first) return;
    if (negative_to.size() > 0 && negative_to[$] + 1 == first) begin
      negative_to[$] = last;
      return;
    end
    negative_from.push_back(first);
    negative_to.push_back(last);
  endfunction

  // Whether the lead ends the given cycle below zero, by the results in place
  function bit lead_negative(int cycle);
    foreach (negative_from[n]) begin
      if (cycle >= negative_from[n] && cycle <= negative_to[n]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // What held the releases of the run of PATTERNs in front of item index: a
  // negative lead if it held any of them, else a commit at the front if one
  // did
  function sgi_budget_hold_e hold_before(int index);
    sgi_budget_hold_e why;
    int               mark;
    why  = SGI_BUDGET_FREE;
    mark = 0;
    for (int j = 0; j < index && j < items.size(); j++) begin
      if (items[j].kind == SGI_BUDGET_PATTERN) mark++;
    end
    for (int j = index - 1; j >= 0; j--) begin
      if (items[j].kind == SGI_BUDGET_UNTIMED) continue;
      if (items[j].kind != SGI_BUDGET_PATTERN) break;
      mark--;
      if (mark < held_by.size() && held_by[mark] == SGI_BUDGET_BY_LEAD) why = SGI_BUDGET_BY_LEAD;
      if (mark < held_by.size() && held_by[mark] == SGI_BUDGET_BY_FRONT && why == SGI_BUDGET_FREE) begin
        why = SGI_BUDGET_BY_FRONT;
      end
    end
    return why;
  endfunction

  // Walk with the latest start, which decides whether a program is within the
  // budget
  function void run_latest(int start_at = 0);
    run(start_at, SGI_BUDGET_LATEST_LEAD);
  endfunction

  // Walk with the earliest start (a lead, or -1 for decode as early as the
  // queues allow) and then with the latest. The results of the latest stay in
  // place, those of the earliest go to the early fields. Returns whether the
  // waits or the underrun depend on the start.
  function bit run_range(int start_at = 0, int earliest_lead = -1);
    run(start_at, earliest_lead);
    early_waits         = waits;
    early_begins        = begins;
    early_total_wait    = total_wait;
    early_late          = late;
    early_underrun      = underrun;
    early_underrun_at   = underrun_at;
    early_underrun_item = underrun_item;
    run(start_at, SGI_BUDGET_LATEST_LEAD);
    start_bound = early_underrun != underrun || early_underrun_at != underrun_at
        || early_total_wait != total_wait || early_waits.size() != waits.size();
    foreach (waits[i]) if (!start_bound && early_waits[i] != waits[i]) start_bound = 1'b1;
    return start_bound;
  endfunction

  // No step or record late and no wait, by the results in place
  function bit in_budget();
    return late == 0 && !underrun && total_wait == 0;
  endfunction

  // Wait cycles in front of the timed step or END of an item
  function int wait_before(int index);
    return (index < waits.size()) ? waits[index] : 0;
  endfunction

  function void show(string name);
    $display("%s: %0d items, %0d wait cycles at %0d boundaries, late %0d, underrun %0d at %0d, %0d late boundaries",
             name, items.size(), total_wait, wait_count, late, underrun, underrun_at,
             late_boundaries);
    $display("  first step %0d decoded %0d, K %0d, dispatch %0d with lead %0d, stopped from %0d",
             first_step, first_decode, first_offset, dispatch_at, dispatch_lead, stopped_at);
    foreach (front_commits[f]) begin
      $display("  commit at the front in %0d, lines in hand in %0d", front_commits[f],
               front_in_hand[f]);
    end
    foreach (negative_from[n]) begin
      $display("  lead below zero from %0d to %0d", negative_from[n], negative_to[n]);
    end
    foreach (items[i]) begin
      if (i >= push.size()) break;
      $display("  %0d %s: decoded %0d, pushed %0d, begins %0d, release %0d, wait %0d", i,
               items[i].kind.name(), decoded[i], push[i], begins[i], released[i], waits[i]);
    end
  endfunction
endclass
