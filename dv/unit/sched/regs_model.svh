// Register file reference model

// Channel side of one cycle, as the scheduler and channels present it
class regs_side;
  chan_state_e                 state       [NUM_CHANNELS];
  chan_state_e                 below_verify[NUM_CHANNELS];  // chan_state_i under in_verify_i
  bit           [BUDGET_W-1:0] admitted;
  bit           [ TIMER_W-1:0] timer;
  bit           [ TIMER_W-1:0] start_time  [NUM_CHANNELS];
  bit           [ COUNT_W-1:0] missed_count[NUM_CHANNELS];
  bit                          timed_clear [NUM_CHANNELS];
  bit                          dispatch    [NUM_CHANNELS];
  job_end_t                    sched_end   [NUM_CHANNELS];
  cause_vec_t                  sched_cause [NUM_CHANNELS];
  job_end_t                    chan_end    [NUM_CHANNELS];
  cause_vec_t                  cause_set   [NUM_CHANNELS];
  chan_result_t                result      [NUM_CHANNELS];
  log_status_t                 log_status  [NUM_CHANNELS];
  bit           [        31:0] log_wptr;
  bit                          log_error;
  ecc_event_t                  ecc_event   [NUM_BANKS];
  bit                          ecc_inject_applied;
  bit                          ecc_corrected[NUM_CHANNELS];
endclass

// One APB transfer
class apb_transfer;
  bit                  write;
  bit [APB_ADDR_W-1:0] addr;
  bit [          31:0] wdata;
  bit [           3:0] strb;
endclass

// Expected outputs of one cycle
class regs_expect;
  bit                    pready;
  bit [            31:0] prdata;
  bit                    pslverr;
  bit                    irq;
  bit                    budget_write;
  bit [NUM_CHANNELS-1:0] start;
  bit [NUM_CHANNELS-1:0] abort;
  bit [NUM_CHANNELS-1:0] start_time_write;
endclass

class regs_model;
  // Global page
  bit [BUDGET_W-1:0] budget;
  bit [        31:0] prep_lead;
  bit [        23:0] hs_timeout;
  bit [        31:0] timer_hi;
  bit [        31:0] log_base_lo;
  bit [         7:0] log_base_hi;
  bit                log_en;
  bit [         4:0] log_size;
  bit [        31:0] log_rptr;
  bit                irq;
  bit [        31:0] ecc_corr_count;
  bit [        31:0] ecc_err_count;
  bit [        31:0] ecc_event;   // ECC_EVENT as read
  bit [        31:0] ecc_inject;  // ECC_INJECT as read

  // Channel pages
  bit                timed_en      [NUM_CHANNELS];
  bit                periodic      [NUM_CHANNELS];
  bit                abort_pending [NUM_CHANNELS];
  bit                time_written  [NUM_CHANNELS];
  bit [NUM_CAUSES-1:0] cause      [NUM_CHANNELS];
  bit [NUM_CAUSES-1:0] cause_en   [NUM_CHANNELS];
  bit [        31:0] prog_base_lo  [NUM_CHANNELS];
  bit [         7:0] prog_base_hi  [NUM_CHANNELS];
  bit [        31:0] prog_len      [NUM_CHANNELS];
  bit [         1:0] mode          [NUM_CHANNELS];
  bit [         7:0] weight        [NUM_CHANNELS];
  bit [         3:0] priority_level[NUM_CHANNELS];
  bit [        63:0] start_time    [NUM_CHANNELS];
  bit [        31:0] period        [NUM_CHANNELS];
  bit [         5:0] start_level   [NUM_CHANNELS];
  bit [        15:0] log_cap       [NUM_CHANNELS];
  bit                crc_en        [NUM_CHANNELS];
  bit                self_test     [NUM_CHANNELS];
  bit [        31:0] prog_crc      [NUM_CHANNELS];
  bit [        31:0] verify_lead   [NUM_CHANNELS];
  bit [         1:0] outcome       [NUM_CHANNELS];
  bit [         1:0] verdict       [NUM_CHANNELS];
  bit [         4:0] end_cause     [NUM_CHANNELS];
  bit                truncated     [NUM_CHANNELS];
  bit [        63:0] start_stamp   [NUM_CHANNELS];
  bit [        63:0] end_stamp     [NUM_CHANNELS];
  bit [        31:0] underrun_count[NUM_CHANNELS];
  bit [        31:0] missed_base   [NUM_CHANNELS];
  bit                corrected     [NUM_CHANNELS];  // a corrected line taken for the job
  bit                was_pre_run   [NUM_CHANNELS];
  bit [        31:0] prpg_hi       [NUM_CHANNELS];  // high half latched by PRPG_LO

  // Events of the last step, for coverage
  int unsigned       corr_events;
  int unsigned       err_events;
  bit                count_write_met_event;
  bit                inject_write_met_applied;
  bit                ecc_inject_written;  // ECC_INJECT written at the edge before
  bit                inject_applied_met_written;
  bit                corrected_posted;
  bit                corrected_dropped;

  // Transfer progress: access cycles seen of the current transfer
  int                access_cycles;
  bit [        31:0] read_value;
  bit                read_error;

  function new();
    reset();
  endfunction

  function void reset();
    budget        = 12'hFFF;
    prep_lead     = 32'h1000;
    hs_timeout    = 24'h4000;
    timer_hi      = 0;
    log_base_lo   = 0;
    log_base_hi   = 0;
    log_en        = 0;
    log_size      = 0;
    log_rptr      = 0;
    irq           = 0;
    ecc_corr_count = 0;
    ecc_err_count = 0;
    ecc_event     = 0;
    ecc_inject    = 0;
    ecc_inject_written = 0;
    inject_applied_met_written = 0;
    access_cycles = 0;
    read_value    = 0;
    read_error    = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      timed_en[c]       = 0;
      periodic[c]       = 0;
      abort_pending[c]  = 0;
      time_written[c]   = 0;
      cause[c]          = 0;
      cause_en[c]       = 0;
      prog_base_lo[c]   = 0;
      prog_base_hi[c]   = 0;
      prog_len[c]       = 0;
      mode[c]           = 0;
      weight[c]         = 0;
      priority_level[c] = 0;
      start_time[c]     = 0;
      period[c]         = 0;
      start_level[c]    = (START_LEVEL_MAX < 24) ? START_LEVEL_MAX : 24;
      log_cap[c]        = 16'hFFFF;
      crc_en[c]         = 0;
      self_test[c]      = 0;
      prog_crc[c]       = 0;
      verify_lead[c]    = 0;
      outcome[c]        = 0;
      verdict[c]        = 0;
      end_cause[c]      = 0;
      truncated[c]      = 0;
      start_stamp[c]    = 0;
      end_stamp[c]      = 0;
      underrun_count[c] = 0;
      missed_base[c]    = 0;
      corrected[c]      = 0;
      was_pre_run[c]    = 0;
      prpg_hi[c]        = 0;
    end
  endfunction

  // Address decode: -1 unmapped, 0 global page, c + 1 channel page
  function int page_of(bit [APB_ADDR_W-1:0] addr);
    int page;
    int offset;
    page   = int'(addr >> 8);
    offset = int'(addr & 8'hFF);
    if ((addr & 3) != 0) return -1;
    if (page == 0) begin
      if (offset <= 'h20 || (offset >= 'h30 && offset <= 'h54)) return 0;
      return -1;
    end
    if (page <= NUM_CHANNELS && offset <= 'h84) return page;
    return -1;
  endfunction

  function bit [31:0] read_reg(bit [APB_ADDR_W-1:0] addr, regs_side side);
    int page;
    int offset;
    int c;
    page   = page_of(addr);
    offset = int'(addr & 8'hFF);
    if (page == 0) begin
      case (offset)
        'h00: return 32'h5347_4916;
        'h04: return {8'(MAX_PORT_W), 8'(NUM_SLOTS), 8'(RING_LINES), 8'(NUM_CHANNELS)};
        'h08: return 32'(budget);
        'h0C: return 32'(side.admitted);
        'h10: return prep_lead;
        'h14: return 32'(hs_timeout);
        'h18: return side.timer[31:0];
        'h1C: return timer_hi;
        'h20: return 32'(irq_status());
        'h30: return {log_base_lo[31:4], 4'b0};
        'h34: return 32'(log_base_hi);
        'h38: return {19'b0, log_size, 7'b0, log_en};
        'h3C: return side.log_wptr;
        'h40: return log_rptr;
        'h44: return 32'(side.log_error);
        'h48: return ecc_corr_count;
        'h4C: return ecc_err_count;
        'h50: return ecc_event;
        'h54: return ecc_inject;
        default: return 0;
      endcase
    end
    c = page - 1;
    case (offset)
      'h00: return {28'b0, periodic[c], timed_en[c], 2'b0};
      'h04: begin
        bit [31:0] value;
        value = 32'(side.state[c]);
        if (!pre_run(side.state[c])) begin
          value[5:4]  = outcome[c];
          value[7:6]  = verdict[c];
          value[12:8] = end_cause[c];
          value[16]   = truncated[c];
        end
        return value;
      end
      'h08: return 32'(cause[c]);
      'h0C: return 32'(cause_en[c]);
      'h10: return {prog_base_lo[c][31:2], 2'b0};
      'h14: return 32'(prog_base_hi[c]);
      'h18: return prog_len[c] & 32'h00FF_FFFC;
      'h1C: return {26'b0, self_test[c], crc_en[c], 2'b0, mode[c]};
      'h20: return {12'b0, priority_level[c], 8'b0, weight[c]};
      'h24: return side.start_time[c][31:0];
      'h28: return side.start_time[c][63:32];
      'h2C: return period[c];
      'h30: return 32'(start_level[c]);
      'h34: return 32'(log_cap[c]);
      'h38: return side.result[c].pc & 32'h00FF_FFFF;
      'h3C: return start_stamp[c][31:0];
      'h40: return start_stamp[c][63:32];
      'h44: return end_stamp[c][31:0];
      'h48: return end_stamp[c][63:32];
      'h4C: return side.result[c].signature[31:0];
      'h50: return side.result[c].signature[63:32];
      'h54: return side.result[c].fail_count;
      'h58: return side.log_status[c].overflow_count;
      'h5C: return side.result[c].bwait_count;
      'h60: return underrun_count[c];
      'h64: return side.missed_count[c] - missed_base[c];
      'h68: return 32'(side.result[c].poll_attempts[15:0]);
      'h6C: return side.result[c].poll_resp;
      'h70: return side.result[c].hold_count;
      'h74: return prog_crc[c];
      'h78: return verify_lead[c];
      'h7C: return side.result[c].crc_result;
      'h80: return side.result[c].prpg[31:0];
      'h84: return prpg_hi[c];
      default: return 0;
    endcase
  endfunction

  function bit [NUM_CHANNELS-1:0] irq_status();
    bit [NUM_CHANNELS-1:0] bits;
    for (int c = 0; c < NUM_CHANNELS; c++) bits[c] = (cause[c] & cause_en[c]) != 0;
    return bits;
  endfunction

  function bit is_setup(int offset);
    return (offset >= 'h10 && offset <= 'h34) || offset == 'h74 || offset == 'h78;
  endfunction

  // ECC_INJECT values that the register refuses
  function bit inject_refused(bit [31:0] value);
    if (value[3:0] >= NUM_CHANNELS) return 1;
    if (value[14:8] > 71) return 1;
    if (value[5] && (value[22:16] > 71 || value[22:16] == value[14:8])) return 1;
    return 0;
  endfunction

  // Add to a counter, saturating
  function bit [31:0] add_saturated(bit [31:0] count, int unsigned events);
    bit [32:0] sum;
    sum = 33'(count) + 33'(events);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // VERIFY and WAIT hide and clear the last outcome
  function bit pre_run(chan_state_e state);
    return state == CH_WAIT || state == CH_VERIFY;
  endfunction

  // Refusal of a write in its completing cycle
  function bit refused(apb_transfer t, regs_side side);
    int page;
    int offset;
    page   = page_of(t.addr);
    offset = int'(t.addr & 8'hFF);
    if (page < 0 || t.strb != 4'hF) return 1;
    if (page == 0) begin
      bit any_busy;
      any_busy = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) if (side.state[c] != CH_IDLE) any_busy = 1;
      if (offset == 'h08 && t.wdata[11:0] < side.admitted) return 1;
      if ((offset == 'h30 || offset == 'h34 || offset == 'h38) && any_busy) return 1;
      if (offset == 'h38 && (t.wdata[12:8] < 4 || t.wdata[12:8] > 20)) return 1;
      if (offset == 'h54 && inject_refused(t.wdata)) return 1;
      return 0;
    end
    if (is_setup(offset) && side.state[page-1] != CH_IDLE) return 1;
    if (offset == 'h00 && t.wdata[0] && side.state[page-1] != CH_IDLE) return 1;
    if (offset == 'h30 && t.wdata[5:0] > START_LEVEL_MAX) return 1;
    return 0;
  endfunction

  // One cycle: t is the transfer on the bus or null, in_reset skips everything
  function void step(apb_transfer t, bit psel, bit penable, regs_side side, regs_expect exp);
    bit write_now;
    bit accepted;
    int page;
    int offset;
    int ch;
    bit [NUM_CAUSES-1:0] clear[NUM_CHANNELS];

    exp.irq          = irq;
    exp.pready       = 0;
    exp.prdata       = 0;
    exp.pslverr      = 0;
    exp.budget_write = 0;
    exp.start        = '0;
    exp.abort        = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      exp.start_time_write[c] = time_written[c];
      exp.abort[c]            = abort_pending[c];
      time_written[c]         = 0;
      abort_pending[c]        = 0;
      clear[c]                = 0;
    end

    // The first access cycle reads, the second completes
    write_now = 0;
    accepted  = 0;
    if (psel && penable && t != null) begin
      access_cycles++;
      if (access_cycles == 1) begin
        read_error = page_of(t.addr) < 0 || (t.write && t.strb != 4'hF);
        read_value = (!t.write && !read_error) ? read_reg(t.addr, side) : 0;
        if (!t.write && !read_error && t.addr == 'h18) timer_hi = side.timer[63:32];
        if (!t.write && !read_error && (t.addr >> 8) > 0 && (t.addr & 8'hFF) == 'h80) begin
          prpg_hi[int'(t.addr >> 8)-1] = side.result[int'(t.addr >> 8)-1].prpg[63:32];
        end
      end else begin
        exp.pready = 1;
        exp.prdata = read_value;
        if (t.write) begin
          exp.pslverr = refused(t, side);
          write_now   = 1;
          accepted    = !exp.pslverr;
        end else begin
          exp.pslverr = read_error;
        end
        access_cycles = 0;
      end
    end else begin
      access_cycles = 0;
    end

    // Commands of an accepted write
    page   = (t != null) ? page_of(t.addr) : -1;
    offset = (t != null) ? int'(t.addr & 8'hFF) : 0;
    ch     = page - 1;
    if (accepted && page == 0 && offset == 'h08) exp.budget_write = 1;
    if (accepted && page > 0 && offset == 'h00) begin
      if (t.wdata[0]) begin
        exp.start[ch]     = 1;
        abort_pending[ch] = t.wdata[1];
      end else if (t.wdata[1]) begin
        exp.abort[ch] = 1;
      end
    end

    // Interrupt follows the causes of this cycle
    irq = irq_status() != 0;

    // Ring ECC: count the lines of the cycle, and keep an uncorrectable line before a corrected
    // one, then the lowest bank
    corr_events = 0;
    err_events  = 0;
    begin
      int pick;
      pick = -1;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (side.ecc_event[b].corrected) corr_events++;
        if (side.ecc_event[b].uncorrectable) begin
          err_events++;
          if (pick < 0 || !side.ecc_event[pick].uncorrectable) pick = b;
        end else if (side.ecc_event[b].corrected && pick < 0) begin
          pick = b;
        end
      end
      if (pick >= 0) begin
        ecc_event        = 0;
        ecc_event[15:0]  = side.ecc_event[pick].syndrome;
        ecc_event[23:16] = 8'(side.ecc_event[pick].row);
        ecc_event[25:24] = 2'(pick);
        ecc_event[30]    = side.ecc_event[pick].uncorrectable;
        ecc_event[31]    = 1;
      end
    end
    count_write_met_event    = 0;
    inject_write_met_applied = 0;
    if (accepted && page == 0 && offset == 'h48) begin
      ecc_corr_count = corr_events;
      count_write_met_event = (corr_events != 0);
    end else begin
      ecc_corr_count = add_saturated(ecc_corr_count, corr_events);
    end
    if (accepted && page == 0 && offset == 'h4C) begin
      ecc_err_count = err_events;
      count_write_met_event = count_write_met_event || (err_events != 0);
    end else begin
      ecc_err_count = add_saturated(ecc_err_count, err_events);
    end
    inject_applied_met_written = 0;
    if (accepted && page == 0 && offset == 'h54) begin
      ecc_inject = t.wdata & 32'h807F_7F3F;
      inject_write_met_applied = side.ecc_inject_applied;
    end else if (side.ecc_inject_applied && ecc_inject_written) begin
      // The pulse comes from a beat that read the value before the write
      inject_applied_met_written = 1;
    end else if (side.ecc_inject_applied) begin
      ecc_inject[31] = 0;
    end
    ecc_inject_written = accepted && page == 0 && offset == 'h54;

    // Apply the write
    if (accepted && page == 0) begin
      case (offset)
        'h08: budget = t.wdata[11:0];
        'h10: prep_lead = t.wdata;
        'h14: hs_timeout = t.wdata[23:0];
        'h30: log_base_lo = t.wdata;
        'h34: log_base_hi = t.wdata[7:0];
        'h38: begin
          log_en   = t.wdata[0];
          log_size = t.wdata[12:8];
        end
        'h40: log_rptr = t.wdata;
        default: ;
      endcase
    end else if (accepted) begin
      case (offset)
        'h00: begin
          timed_en[ch] = t.wdata[2] && !t.wdata[1];
          periodic[ch] = t.wdata[3];
        end
        'h08:    clear[ch] = t.wdata[NUM_CAUSES-1:0];
        'h0C:    cause_en[ch] = t.wdata[NUM_CAUSES-1:0];
        'h10:    prog_base_lo[ch] = t.wdata;
        'h14:    prog_base_hi[ch] = t.wdata[7:0];
        'h18:    prog_len[ch] = t.wdata;
        'h1C: begin
          mode[ch]      = t.wdata[1:0];
          crc_en[ch]    = t.wdata[4];
          self_test[ch] = t.wdata[5];
        end
        'h20: begin
          weight[ch]         = t.wdata[7:0];
          priority_level[ch] = t.wdata[19:16];
        end
        'h24: begin
          start_time[ch]   = {side.start_time[ch][63:32], t.wdata};
          time_written[ch] = 1;
        end
        'h28: begin
          start_time[ch]   = {t.wdata, side.start_time[ch][31:0]};
          time_written[ch] = 1;
        end
        'h2C:    period[ch] = t.wdata;
        'h30:    start_level[ch] = t.wdata[5:0];
        'h34:    log_cap[ch] = t.wdata[15:0];
        'h74:    prog_crc[ch] = t.wdata;
        'h78:    verify_lead[ch] = t.wdata;
        'h64:    missed_base[ch] = side.missed_count[ch];
        default: ;
      endcase
    end

    // Channel events
    corrected_posted  = 0;
    corrected_dropped = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bit [NUM_CAUSES-1:0] set;
      bit entry;
      if (exp.abort[c] || side.timed_clear[c]) timed_en[c] = 0;

      // A corrected line counts for the job from its entry into VERIFY or WAIT
      entry = pre_run(side.state[c]) && !was_pre_run[c];
      if (entry && corrected[c] && !side.ecc_corrected[c]) corrected_dropped = 1;
      corrected[c] = side.ecc_corrected[c] || (corrected[c] && !entry);
      was_pre_run[c] = pre_run(side.state[c]);

      set = side.sched_cause[c] | side.cause_set[c];
      if ((side.sched_end[c].valid || side.chan_end[c].valid) && corrected[c]) begin
        set[CAUSE_ECC_CORRECTED] = 1;
        corrected_posted = 1;
      end
      if (side.sched_end[c].valid) set[side.sched_end[c].cause] = 1;
      if (side.chan_end[c].valid) begin
        set[side.chan_end[c].cause] = 1;
        if (side.chan_end[c].verdict == VERDICT_FAIL) set[CAUSE_FAIL] = 1;
        if (side.log_status[c].truncated) set[CAUSE_LOG_TRUNCATED] = 1;
        if (side.log_status[c].error_drop) set[CAUSE_LOG_ERROR] = 1;
      end
      cause[c] = (cause[c] & ~clear[c]) | set;

      if (side.sched_end[c].valid) begin
        outcome[c]   = side.sched_end[c].outcome;
        verdict[c]   = side.sched_end[c].verdict;
        end_cause[c] = side.sched_end[c].cause;
        truncated[c] = 0;
        end_stamp[c] = side.timer;
      end else if (side.chan_end[c].valid) begin
        outcome[c]   = side.chan_end[c].outcome;
        verdict[c]   = side.chan_end[c].verdict;
        end_cause[c] = side.chan_end[c].cause;
        truncated[c] = side.log_status[c].truncated;
        end_stamp[c] = side.timer;
        if (side.chan_end[c].cause == CAUSE_UNDERRUN) underrun_count[c]++;
      end else if (pre_run(side.state[c])) begin
        outcome[c]   = 0;
        verdict[c]   = 0;
        end_cause[c] = 0;
        truncated[c] = 0;
      end
      if (side.dispatch[c]) start_stamp[c] = side.timer;
    end
  endfunction
endclass
