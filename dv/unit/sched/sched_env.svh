// Scheduler test environment

// Traffic profile of one phase
class sched_profile;
  string       name;
  int unsigned cycles;
  int unsigned start_percent;  // per idle channel and cycle, in tenths of a percent
  int unsigned abort_permille;  // per channel and cycle
  int unsigned timed_percent;  // share of set-ups that arm a timed job
  int unsigned periodic_percent;
  int unsigned period_max;
  int unsigned lead_max;
  int unsigned offset_max;  // start time ahead of the timer
  int unsigned weight_max;
  int unsigned budget_min;
  int unsigned budget_max;
  int unsigned budget_write_permille;
  int unsigned prep_max;
  int unsigned run_max;
  int unsigned drain_max;
  int unsigned internal_abort_permille;
  int unsigned priority_max;
  bit          wide_lead;  // PREP_LEAD near 2^32, start times above 2^32
  bit          reset_at_end;
  int unsigned crc_percent;  // share of set-ups with CRC_EN
  int unsigned verify_lead_max;
  bit          wide_verify_lead;  // VERIFY_LEAD near 2^32 on some set-ups
  bit [31:0]   wide_lead_value;  // PREP_LEAD at the start of a wide phase
  int unsigned pass_percent;  // chance per cycle that a pass in VERIFY ends
  int unsigned match_percent;
  int unsigned pass_error_percent;
  int unsigned pass_ecc_percent;  // share of pass ends by an uncorrectable line
  int unsigned ctrl_write_permille;  // CTRL writes per busy channel and cycle, nonzero also
                                     // gives each ABORT write a random PERIODIC
endclass

// Channel lifecycle outside the scheduler, as the isolation controller runs it
class iso_env;
  chan_state_e  state       [NUM_CHANNELS];
  int unsigned  remaining   [NUM_CHANNELS];
  bit           drain_first [NUM_CHANNELS];
  bit           aim_at_start[NUM_CHANNELS];
  sched_profile profile;

  function new();
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      state[c]        = CH_IDLE;
      remaining[c]    = 0;
      drain_first[c]  = 0;
      aim_at_start[c] = 0;
    end
  endfunction

  function int unsigned pick(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  // Next state from this cycle's scheduler outputs and host aborts; the
  // model has already stepped, so its timer is that of the next cycle
  function void update(sched_inputs in, sched_expect seen, sched_model model);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit internal_abort;
      drain_first[c] = 0;
      internal_abort = ($urandom_range(999) < profile.internal_abort_permille);
      case (state[c])
        CH_IDLE: begin
          if (seen.admit[c]) begin
            state[c]        = CH_PREP;
            remaining[c]    = pick(1, profile.prep_max);
            aim_at_start[c] = ($urandom_range(3) == 0);
          end
        end
        CH_PREP: begin
          if (in.abort[c] || seen.missed[c] || internal_abort) begin
            state[c]       = CH_DRAIN;
            drain_first[c] = 1;
            remaining[c]   = pick(1, profile.drain_max);
          end else if (aim_at_start[c] && model.timed_job[c]) begin
            // Reach ARMED in the very cycle the start time comes
            if (model.start_time[c] == model.timer) begin
              state[c] = CH_ARMED;
            end else if (model.start_time[c] < model.timer) begin
              aim_at_start[c] = 0;
            end
          end else if (remaining[c] <= 1) begin
            state[c] = CH_ARMED;
          end else begin
            remaining[c]--;
          end
        end
        CH_ARMED: begin
          if (in.abort[c] || seen.missed[c] || internal_abort) begin
            state[c]       = CH_DRAIN;
            drain_first[c] = 1;
            remaining[c]   = pick(1, profile.drain_max);
          end else if (seen.dispatch[c]) begin
            state[c]     = CH_RUN;
            remaining[c] = pick(1, profile.run_max);
          end
        end
        CH_RUN: begin
          if (in.abort[c] || internal_abort || remaining[c] <= 1) begin
            state[c]       = CH_DRAIN;
            drain_first[c] = 1;
            remaining[c]   = pick(1, profile.drain_max);
          end else begin
            remaining[c]--;
          end
        end
        CH_DRAIN: begin
          if (remaining[c] <= 1) begin
            state[c]     = CH_RELEASE;
            remaining[c] = pick(1, profile.drain_max);
          end else begin
            remaining[c]--;
          end
        end
        default: begin
          if (remaining[c] <= 1) begin
            state[c] = CH_IDLE;
          end else begin
            remaining[c]--;
          end
        end
      endcase
    end
  endfunction
endclass

// Register-file side: set-up writes, START, ABORT, BUDGET and PREP_LEAD
class host_env;
  sched_profile                profile;
  glob_cfg_t                   glob;
  chan_cfg_t                   cfg               [NUM_CHANNELS];
  bit                          abort_next        [NUM_CHANNELS];
  bit                          start_time_pending[NUM_CHANNELS];
  bit           [ TIMER_W-1:0] start_time_value  [NUM_CHANNELS];
  bit                          budget_pending;
  bit           [BUDGET_W-1:0] budget_value;
  bit                          pass_over         [NUM_CHANNELS];
  bit                          abort_write       [NUM_CHANNELS];
  bit                          ctrl_write        [NUM_CHANNELS];
  bit           [         3:0] ctrl_data         [NUM_CHANNELS];

  function new();
    reset();
  endfunction

  function void reset();
    glob           = '0;
    glob.budget    = '1;
    glob.prep_lead = 32'h1000;
    budget_pending = 0;
    budget_value   = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cfg[c]                = '0;
      cfg[c].start_level    = START_LEVEL_RESET;
      cfg[c].log_cap        = 16'hFFFF;
      abort_next[c]         = 0;
      start_time_pending[c] = 0;
      start_time_value[c]   = '0;
      pass_over[c]          = 0;
      abort_write[c]        = 0;
      ctrl_write[c]         = 0;
      ctrl_data[c]          = '0;
    end
  endfunction

  function int unsigned pick(int unsigned low, int unsigned high);
    return (high <= low) ? low : $urandom_range(high, low);
  endfunction

  // Choose this cycle's host actions; the model has not stepped yet
  // The caller has filled in the channel states
  function void drive(sched_inputs in, sched_model model);
    int h;

    // Writes of the previous cycle take effect now
    in.budget_write = 0;
    if (budget_pending) begin
      glob.budget    = budget_value;
      budget_pending = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in.start_time_write[c] = start_time_pending[c];
      if (start_time_pending[c]) begin
        cfg[c].start_time     = start_time_value[c];
        start_time_pending[c] = 0;
      end
      in.start[c]   = 0;
      in.abort[c]   = abort_next[c];
      abort_next[c] = 0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      in.cfg[c] = cfg[c];
    end
    in.glob = glob;

    h = model.head(in);

    // End the pass of a channel in VERIFY, now and then against its missed start
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit due;
      in.crc_done[c]   = 0;
      in.crc_match[c]  = 0;
      in.pass_error[c] = 0;
      in.pass_ecc_error[c] = 0;
      if (!model.verifying[c]) begin
        pass_over[c] = 0;
        continue;
      end
      if (pass_over[c]) begin
        // Meet the posting of a mismatch now and then, to check the order of the two causes
        if (model.mismatch[c] && $urandom_range(99) < profile.pass_ecc_percent) begin
          in.pass_ecc_error[c] = 1;
        end
        continue;
      end
      due = model.timed_job[c] && model.reached(in, c) && ($urandom_range(3) == 0);
      if (due || $urandom_range(99) < profile.pass_percent) begin
        pass_over[c] = 1;
        if ($urandom_range(99) < profile.pass_ecc_percent) begin
          // An uncorrectable line ends the pass without a result, at times beside a read error
          in.pass_ecc_error[c] = 1;
          in.pass_error[c]     = ($urandom_range(3) == 0);
        end else if ($urandom_range(99) < profile.pass_error_percent) begin
          in.pass_error[c] = 1;
        end else begin
          in.crc_done[c]  = 1;
          in.crc_match[c] = ($urandom_range(99) < profile.match_percent);
        end
      end
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit idle;
      bit entry_due;
      idle           = model.is_idle(in, c);
      entry_due      = model.timed_entry_due(in, c);
      abort_write[c] = 0;
      ctrl_write[c]  = 0;

      // Aborts in any state, aimed now and then at a timed entry or the head
      if (!in.abort[c]) begin
        if ($urandom_range(999) < profile.abort_permille) begin
          in.abort[c] = 1;
        end else if (entry_due && $urandom_range(7) == 0) begin
          in.abort[c] = 1;
        end else if (c == h && model.head_fits(in, c) && $urandom_range(15) == 0) begin
          in.abort[c] = 1;
        end else if (model.verifying[c] && (model.mismatch[c] || in.crc_done[c] ||
                                             in.pass_error[c] || in.pass_ecc_error[c]) &&
                     $urandom_range(7) == 0) begin
          in.abort[c] = 1;
        end
        abort_write[c] = in.abort[c];
      end

      // Rewrite TIMED_EN and PERIODIC while a job is under way
      if (profile.ctrl_write_permille != 0 && !idle && !in.abort[c] &&
          $urandom_range(999) < profile.ctrl_write_permille) begin
        ctrl_write[c] = 1;
        ctrl_data[c]  = {$urandom_range(1) == 1, $urandom_range(1) == 1, 2'b00};
      end

      // START on an idle channel, now and then with START and ABORT together
      if (idle && !in.abort[c]) begin
        if ($urandom_range(
                999
            ) < profile.start_percent || (entry_due && $urandom_range(
                7
            ) == 0)) begin
          in.start[c] = 1;
          if ($urandom_range(19) == 0) begin
            abort_next[c] = 1;
          end
        end
      end
    end

    // BUDGET write, never below what is admitted, sometimes against an admission
    if ($urandom_range(
            999
        ) < profile.budget_write_permille || (h >= 0 && model.head_fits(
            in, h
        ) && $urandom_range(
            31
        ) == 0)) begin
      int unsigned low;
      low = (model.admitted > profile.budget_min) ? model.admitted : profile.budget_min;
      in.budget_write = 1;
      budget_pending  = 1;
      budget_value    = BUDGET_W'(pick(low, (profile.budget_max > low) ? profile.budget_max : low));
    end

    // PREP_LEAD changes now and then
    if ($urandom_range(499) == 0) begin
      glob.prep_lead = profile.wide_lead ? 32'hFFFF_FFFF - pick(0, profile.lead_max) :
          pick(0, profile.lead_max);
    end
  endfunction

  // Register-file effects of this cycle's outputs and writes
  function void update(sched_inputs in, sched_expect seen, bit idle[NUM_CHANNELS],
                       bit [TIMER_W-1:0] timer);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // Every CTRL write sets PERIODIC, an ABORT write included
      if (ctrl_write[c]) begin
        cfg[c].timed_en = ctrl_data[c][2];
        cfg[c].periodic = ctrl_data[c][3];
      end
      if (abort_write[c] && profile.ctrl_write_permille != 0) begin
        cfg[c].periodic = ($urandom_range(1) == 1);
      end

      // An ABORT and the one-shot clear take TIMED_EN away
      if (in.abort[c] || seen.timed_clear[c]) begin
        cfg[c].timed_en = 0;
      end
    end

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // Set up an idle channel; the write lands at the end of this cycle
      if (idle[c] && !in.start[c] && $urandom_range(99) < 3) begin
        cfg[c].weight         = WEIGHT_W'(pick(0, profile.weight_max));
        cfg[c].crc_en         = ($urandom_range(99) < profile.crc_percent);
        cfg[c].verify_lead    = pick(0, profile.verify_lead_max);
        if (profile.wide_verify_lead && $urandom_range(1) == 0) begin
          cfg[c].verify_lead = 32'hFFFF_FFFF - pick(0, profile.verify_lead_max);
        end
        cfg[c].priority_level = PRIO_W'(pick(0, profile.priority_max));
        if ($urandom_range(
                99
            ) < profile.timed_percent && !in.abort[c] && !seen.timed_clear[c]) begin
          bit [TIMER_W-1:0] offset;
          offset                = TIMER_W'(pick(0, profile.offset_max));
          start_time_pending[c] = 1;
          start_time_value[c]   = timer + offset;

          // Now and then a start time already passed, so the periodic catch-up runs
          if ($urandom_range(7) == 0 && timer > 4 * profile.period_max) begin
            start_time_value[c] = timer - TIMER_W'(pick(0, 4 * profile.period_max));
          end
          if (profile.wide_lead && $urandom_range(1) == 0) begin
            start_time_value[c] += 64'h1_0000_0000;
          end
          if (profile.wide_verify_lead && $urandom_range(1) == 0) begin
            start_time_value[c] += 64'h1_0000_0000;
          end
          cfg[c].periodic = ($urandom_range(99) < profile.periodic_percent);
          cfg[c].period   = pick(0, profile.period_max);
          cfg[c].timed_en = 1;
        end
      end
    end
  endfunction
endclass
