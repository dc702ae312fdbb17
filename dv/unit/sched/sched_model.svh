// Scheduler reference model

// Expected outputs of one cycle
class sched_expect;
  bit         [     TIMER_W-1:0] timer;
  bit         [    BUDGET_W-1:0] admitted;
  bit         [NUM_CHANNELS-1:0] admit;
  bit         [NUM_CHANNELS-1:0] dispatch;
  bit         [NUM_CHANNELS-1:0] missed;
  bit         [NUM_CHANNELS-1:0] in_wait;
  bit         [NUM_CHANNELS-1:0] timed_clear;
  bit         [     TIMER_W-1:0] start_time  [NUM_CHANNELS];
  bit         [     COUNT_W-1:0] missed_count[NUM_CHANNELS];
  bit         [NUM_CHANNELS-1:0] end_valid;
  outcome_e                      end_outcome [NUM_CHANNELS];
  cause_e                        end_cause   [NUM_CHANNELS];
  cause_vec_t                    cause_set   [NUM_CHANNELS];
  bit         [NUM_CHANNELS-1:0] in_verify;
  bit         [NUM_CHANNELS-1:0] verify_start;
  bit         [NUM_CHANNELS-1:0] verify_exit;
endclass

// Inputs of one cycle, as the register file and channels present them
class sched_inputs;
  glob_cfg_t                      glob;
  chan_cfg_t                      cfg              [NUM_CHANNELS];
  bit                             budget_write;
  bit          [NUM_CHANNELS-1:0] start_time_write;
  bit          [NUM_CHANNELS-1:0] start;
  bit          [NUM_CHANNELS-1:0] abort;
  chan_state_e                    iso_state        [NUM_CHANNELS];
  bit          [NUM_CHANNELS-1:0] drain_enter;
  bit          [NUM_CHANNELS-1:0] crc_done;
  bit          [NUM_CHANNELS-1:0] crc_match;
  bit          [NUM_CHANNELS-1:0] pass_error;
  bit          [NUM_CHANNELS-1:0] pass_ecc_error;
endclass

// Waiting set, start times and power admission, one call per cycle
class sched_model;
  bit [ TIMER_W-1:0] timer;
  bit [BUDGET_W-1:0] admitted;
  bit                waiting     [NUM_CHANNELS];
  bit [ TIMER_W-1:0] entered     [NUM_CHANNELS];
  bit                held        [NUM_CHANNELS];
  bit [WEIGHT_W-1:0] held_weight [NUM_CHANNELS];
  bit [ TIMER_W-1:0] start_time  [NUM_CHANNELS];
  bit                timed_job   [NUM_CHANNELS];
  bit                timed_periodic[NUM_CHANNELS];
  bit                advanced    [NUM_CHANNELS];
  bit [ COUNT_W-1:0] missed_count[NUM_CHANNELS];
  bit                verifying   [NUM_CHANNELS];
  bit                verified    [NUM_CHANNELS];
  bit                mismatch    [NUM_CHANNELS];
  bit                first_check [NUM_CHANNELS];

  function new();
    reset();
  endfunction

  function void reset();
    timer    = '0;
    admitted = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      waiting[c]        = 0;
      entered[c]        = '0;
      held[c]           = 0;
      held_weight[c]    = '0;
      start_time[c]     = '0;
      timed_job[c]      = 0;
      timed_periodic[c] = 0;
      advanced[c]       = 0;
      missed_count[c]   = '0;
      verifying[c]      = 0;
      verified[c]       = 0;
      mismatch[c]       = 0;
      first_check[c]    = 0;
    end
  endfunction

  // Start time in force this cycle
  function bit [TIMER_W-1:0] time_of(sched_inputs in, int c);
    return in.start_time_write[c] ? in.cfg[c].start_time : start_time[c];
  endfunction

  function bit reached(sched_inputs in, int c);
    return timer >= time_of(in, c);
  endfunction

  // Wide arithmetic, so nothing wraps
  function bit lead_reached(sched_inputs in, int c);
    bit [TIMER_W+1:0] sum;
    sum = (TIMER_W + 2)'(timer) + (TIMER_W + 2)'(in.glob.prep_lead);
    return sum >= (TIMER_W + 2)'(time_of(in, c));
  endfunction

  // Entry of a timed job, VERIFY_LEAD ahead of PREP_LEAD when checked
  function bit entry_reached(sched_inputs in, int c);
    bit [TIMER_W+1:0] sum;
    sum = (TIMER_W + 2)'(timer) + (TIMER_W + 2)'(in.glob.prep_lead);
    if (in.cfg[c].crc_en) sum += (TIMER_W + 2)'(in.cfg[c].verify_lead);
    return sum >= (TIMER_W + 2)'(time_of(in, c));
  endfunction

  function bit periodic(sched_inputs in, int c);
    return in.cfg[c].periodic && (in.cfg[c].period != 0);
  endfunction

  function bit is_idle(sched_inputs in, int c);
    return !waiting[c] && !verifying[c] && (in.iso_state[c] == CH_IDLE);
  endfunction

  // Priority first, then entry cycle, then channel number
  function bit ahead_of(sched_inputs in, int a, int b);
    if (in.cfg[a].priority_level != in.cfg[b].priority_level) begin
      return in.cfg[a].priority_level > in.cfg[b].priority_level;
    end
    if (entered[a] != entered[b]) begin
      return entered[a] < entered[b];
    end
    return a < b;
  endfunction

  function int head(sched_inputs in);
    int best;
    best = -1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (waiting[c] && (best < 0 || ahead_of(in, c, best))) begin
        best = c;
      end
    end
    return best;
  endfunction

  // A catch-up step is due: the start time moved last cycle and is still not ahead
  function bit catching_up(sched_inputs in, int c);
    return advanced[c] && reached(in, c) && in.cfg[c].timed_en && periodic(in, c);
  endfunction

  // Would the timed occurrence enter WAIT this cycle, apart from START and ABORT
  function bit timed_entry_due(sched_inputs in, int c);
    return is_idle(in, c) && in.cfg[c].timed_en && entry_reached(in, c) && !catching_up(in, c);
  endfunction

  // Would the head be admitted this cycle if nothing intervened
  function bit head_fits(sched_inputs in, int c);
    return (int'(admitted) + int'(in.cfg[c].weight)) <= int'(in.glob.budget);
  endfunction

  function void step(sched_inputs in, sched_expect exp);
    bit leaving       [NUM_CHANNELS];
    bit admitting     [NUM_CHANNELS];
    bit entering      [NUM_CHANNELS];
    bit checking      [NUM_CHANNELS];
    bit failing       [NUM_CHANNELS];
    bit passing       [NUM_CHANNELS];
    int h;
    int release_total;

    // Outputs that come from state
    exp.timer    = timer;
    exp.admitted = admitted;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      exp.in_wait[c]      = waiting[c];
      exp.start_time[c]   = start_time[c];
      exp.missed_count[c] = missed_count[c];
      exp.end_valid[c]    = 0;
      exp.end_outcome[c]  = OUT_NONE;
      exp.end_cause[c]    = CAUSE_DONE;
      exp.cause_set[c]    = '0;
      exp.admit[c]        = 0;
      exp.dispatch[c]     = 0;
      exp.missed[c]       = 0;
      exp.timed_clear[c]  = 0;
      exp.in_verify[c]    = verifying[c];
      exp.verify_start[c] = first_check[c];
      exp.verify_exit[c]  = 0;
      leaving[c]          = 0;
      admitting[c]        = 0;
      entering[c]         = 0;
      checking[c]         = 0;
      failing[c]          = 0;
      passing[c]          = 0;
    end

    // Jobs in VERIFY: the exit of lowest cause code wins, and any exit wins over a match
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!verifying[c]) continue;
      failing[c] = 1;
      if (in.abort[c]) begin
        exp.end_outcome[c] = OUT_ABORTED;
        exp.end_cause[c]   = CAUSE_HOST_ABORT;
      end else if (timed_job[c] && reached(in, c)) begin
        exp.end_outcome[c] = OUT_MISSED;
        exp.end_cause[c]   = CAUSE_START_MISSED;
      end else if (in.pass_error[c]) begin
        exp.end_outcome[c] = OUT_ABORTED;
        exp.end_cause[c]   = CAUSE_BUS_ERROR;
      end else if (mismatch[c]) begin
        exp.end_outcome[c] = OUT_ABORTED;
        exp.end_cause[c]   = CAUSE_CRC_ERROR;
      end else if (in.pass_ecc_error[c]) begin
        exp.end_outcome[c] = OUT_ABORTED;
        exp.end_cause[c]   = CAUSE_ECC_ERROR;
      end else begin
        failing[c] = 0;
      end
      if (!failing[c] && (verified[c] || (in.crc_done[c] && in.crc_match[c]))) begin
        verified[c] = 1;
        passing[c]  = !timed_job[c] || lead_reached(in, c);
      end
      exp.verify_exit[c] = failing[c] || passing[c];
    end

    // Jobs that leave WAIT by abort or by their own missed start
    h = head(in);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!waiting[c]) continue;
      if (in.abort[c]) begin
        leaving[c]         = 1;
        exp.end_outcome[c] = OUT_ABORTED;
        exp.end_cause[c]   = CAUSE_HOST_ABORT;
      end else if (timed_job[c] && reached(in, c)) begin
        leaving[c]         = 1;
        exp.end_outcome[c] = OUT_MISSED;
        exp.end_cause[c]   = CAUSE_START_MISSED;
      end
    end

    // The head is dropped, admitted or waits
    if (h >= 0 && !leaving[h]) begin
      if (int'(in.cfg[h].weight) > int'(in.glob.budget)) begin
        leaving[h]         = 1;
        exp.end_outcome[h] = OUT_ABORTED;
        exp.end_cause[h]   = CAUSE_WEIGHT_ERROR;
      end else if (!in.budget_write && head_fits(in, h)) begin
        admitting[h] = 1;
      end
    end

    // Dispatch and missed starts before RUN
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (in.iso_state[c] == CH_ARMED) begin
        if (!timed_job[c] || (timer == time_of(in, c))) begin
          exp.dispatch[c] = 1;
        end else if (reached(in, c)) begin
          exp.missed[c] = 1;
        end
      end else if (in.iso_state[c] == CH_PREP && timed_job[c] && reached(in, c)) begin
        exp.missed[c] = 1;
      end
    end

    // Timed occurrences
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit [TIMER_W-1:0] now;
      bit job_done;
      bit skip;
      bit busy;
      bit advance;

      now = time_of(in, c);
      job_done = timed_job[c] && (exp.dispatch[c] || exp.missed[c] || leaving[c] ||
                                  failing[c] || in.drain_enter[c]);
      skip = catching_up(in, c);
      busy = !is_idle(in, c) && !timed_job[c] && !advanced[c] && in.cfg[c].timed_en &&
          reached(in, c);
      entering[c] = in.start[c] || (timed_entry_due(in, c) && !in.abort[c] && !in.start[c]);

      // A timed occurrence is periodic or not from its entry on, whatever CTRL writes follow
      if (timed_entry_due(in, c) && !in.abort[c] && !in.start[c]) begin
        timed_job[c]      = 1;
        timed_periodic[c] = periodic(in, c);
        if (!periodic(in, c)) exp.timed_clear[c] = 1;
      end else if (job_done) begin
        timed_job[c] = 0;
      end

      if (busy) begin
        exp.cause_set[c][CAUSE_START_MISSED] = 1;
        if (!periodic(in, c)) exp.timed_clear[c] = 1;
      end

      advance = (job_done && timed_periodic[c]) || skip || (busy && periodic(in, c));
      if (skip || (busy && periodic(in, c))) begin
        missed_count[c]++;
      end
      start_time[c] = advance ? now + TIMER_W'(in.cfg[c].period) : now;
      advanced[c]   = advance;
    end

    // Power accounting
    release_total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (in.drain_enter[c] && held[c]) begin
        release_total += int'(held_weight[c]);
        held[c] = 0;
      end
      if (admitting[c]) begin
        exp.admit[c]   = 1;
        held[c]        = 1;
        held_weight[c] = in.cfg[c].weight;
        admitted       = admitted + BUDGET_W'(in.cfg[c].weight);
      end
    end
    admitted = admitted - BUDGET_W'(release_total);

    // Program check and waiting set
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      checking[c] = entering[c] && in.cfg[c].crc_en;
      if (checking[c]) entering[c] = 0;
      entering[c] = entering[c] || passing[c];

      if (leaving[c] || failing[c]) begin
        exp.end_valid[c] = 1;
      end
      mismatch[c] = verifying[c] && !failing[c] && in.crc_done[c] && !in.crc_match[c];
      if (failing[c] || passing[c]) begin
        verifying[c] = 0;
        verified[c]  = 0;
      end
      first_check[c] = checking[c];
      if (checking[c]) begin
        verifying[c] = 1;
        verified[c]  = 0;
      end

      if (leaving[c] || admitting[c]) begin
        waiting[c] = 0;
      end
      if (entering[c]) begin
        waiting[c] = 1;
        entered[c] = timer;
      end
    end

    timer++;
  endfunction
endclass
