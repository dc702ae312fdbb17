// Line consumer of one channel

class fetch_consumer;
  int unsigned ready_percent;
  int unsigned period;
  int unsigned fixed_period;
  int unsigned prep_budget;
  int unsigned wait_percent;
  int          quota        = -1;
  longint      next_due;

  // Take a few lines ahead in PREP, like the decoder does
  function void new_job(fetch_knobs knobs, fetch_job job);
    ready_percent = knobs.ready_percent;
    period        = (fixed_period != 0) ? fixed_period : knobs.period;
    prep_budget   = $urandom_range(knobs.prep_lines_max);
    wait_percent  = job.wait_take_percent;
    quota         = -1;
  endfunction

  // Take count lines in RUN, one every period cycles from first_due or at
  // random with period 0. A negative count never runs out.
  function void pace(int unsigned period, longint first_due, int count);
    this.period = period;
    next_due    = first_due;
    quota       = count;
  endfunction

  // Take up to count more lines in PREP and ARMED
  function void take_ahead(int unsigned count);
    prep_budget = count;
  endfunction

  function void run_start(longint cycle);
    next_due = cycle;
  endfunction

  // A periodic consumer wants a line every period cycles from RUN on
  function bit due(longint cycle);
    return (period != 0) && (quota != 0) && (cycle >= next_due);
  endfunction

  function bit ready(longint cycle, bit fill, bit run, bit waiting);
    if (run) begin
      if (quota == 0) return 1'b0;
      if (period != 0) return due(cycle);
      return $urandom_range(99) < ready_percent;
    end
    if (fill && waiting) return $urandom_range(99) < wait_percent;
    if (fill) return (prep_budget != 0) && ($urandom_range(1) == 1);
    return $urandom_range(1) == 1;
  endfunction

  // Lines taken in a decode wait leave the budget alone
  function void taken(bit run, bit waiting);
    if (run && (quota > 0)) quota--;
    if (run && (period != 0)) begin
      next_due += period;
    end else if (!run && !waiting && (prep_budget != 0)) begin
      prep_budget--;
    end
  endfunction
endclass
