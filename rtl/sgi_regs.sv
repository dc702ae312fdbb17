// Register file and APB4 target

`include "sgi_assert.svh"

module sgi_regs
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // APB4 target
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           2:0] pprot_i,    // ignored by the map
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o,

    // Set-up and commands
    output glob_cfg_t                    glob_cfg_o,
    output chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg_o,
    output logic                         budget_write_o,
    output logic      [NUM_CHANNELS-1:0] start_time_write_o,
    output logic      [NUM_CHANNELS-1:0] start_o,
    output logic      [NUM_CHANNELS-1:0] abort_o,

    // Scheduler
    input logic        [     TIMER_W-1:0]              timer_i,
    input logic        [    BUDGET_W-1:0]              admitted_i,
    input chan_state_e [NUM_CHANNELS-1:0]              chan_state_i,
    input logic        [NUM_CHANNELS-1:0]              in_verify_i,
    input logic        [NUM_CHANNELS-1:0][TIMER_W-1:0] start_time_i,
    input logic        [NUM_CHANNELS-1:0][COUNT_W-1:0] missed_count_i,
    input logic        [NUM_CHANNELS-1:0]              timed_clear_i,
    input logic        [NUM_CHANNELS-1:0]              dispatch_i,
    input job_end_t    [NUM_CHANNELS-1:0]              sched_end_i,
    input cause_vec_t  [NUM_CHANNELS-1:0]              sched_cause_i,

    // Channels and fail log
    input job_end_t     [NUM_CHANNELS-1:0] chan_end_i,
    input cause_vec_t   [NUM_CHANNELS-1:0] cause_set_i,
    input chan_result_t [NUM_CHANNELS-1:0] result_i,
    input log_status_t  [NUM_CHANNELS-1:0] log_status_i,
    input logic         [            31:0] log_wptr_i,
    input logic                            log_error_i,

    // Ring ECC
    input ecc_event_t [   NUM_BANKS-1:0] ecc_event_i,
    input logic                          ecc_inject_applied_i,
    input logic       [NUM_CHANNELS-1:0] ecc_corrected_i
);

  // Word index of each register in the global page
  localparam logic [5:0] WordId = 6'd0;
  localparam logic [5:0] WordConfig = 6'd1;
  localparam logic [5:0] WordBudget = 6'd2;
  localparam logic [5:0] WordAdmitted = 6'd3;
  localparam logic [5:0] WordPrepLead = 6'd4;
  localparam logic [5:0] WordHsTimeout = 6'd5;
  localparam logic [5:0] WordTimerLo = 6'd6;
  localparam logic [5:0] WordTimerHi = 6'd7;
  localparam logic [5:0] WordIrqStatus = 6'd8;
  localparam logic [5:0] WordLogBaseLo = 6'd12;
  localparam logic [5:0] WordLogBaseHi = 6'd13;
  localparam logic [5:0] WordLogCtrl = 6'd14;
  localparam logic [5:0] WordLogWptr = 6'd15;
  localparam logic [5:0] WordLogRptr = 6'd16;
  localparam logic [5:0] WordLogStatus = 6'd17;
  localparam logic [5:0] WordEccCorrCount = 6'd18;
  localparam logic [5:0] WordEccErrCount = 6'd19;
  localparam logic [5:0] WordEccEvent = 6'd20;
  localparam logic [5:0] WordEccInject = 6'd21;

  // Last word of a channel page (PRPG_HI)
  localparam logic [5:0] ChanLastWord = 6'd33;

  localparam int unsigned PageW = APB_ADDR_W - 8;

  localparam logic [4:0] LogSizeMin = 5'd4;
  localparam logic [4:0] LogSizeMax = 5'd20;

  localparam logic [ECC_POS_W-1:0] EccPosMax = ECC_POS_W'(ECC_CODE_W - 1);
  localparam int unsigned EventCountW = $clog2(NUM_BANKS + 1);

  localparam logic [31:0] ConfigValue = {
    8'(MAX_PORT_W), 8'(NUM_SLOTS), 8'(RING_LINES), 8'(NUM_CHANNELS)
  };

  // Transfer state
  logic                    pready_q;
  logic                    static_error_q;
  logic                    write_q;
  logic                    global_q;
  logic [NUM_CHANNELS-1:0] chan_sel_q;
  logic [             5:0] word_q;
  logic [  APB_DATA_W-1:0] wdata_q;
  logic [  APB_DATA_W-1:0] prdata_q;

  // Global registers
  logic [    BUDGET_W-1:0] budget_q;
  logic [            31:0] prep_lead_q;
  logic [            23:0] hs_timeout_q;
  logic [            31:0] timer_hi_latch_q;
  logic [            31:4] log_base_lo_q;
  logic [             7:0] log_base_hi_q;
  logic                    log_en_q;
  logic [             4:0] log_size_q;
  logic [            31:0] log_rptr_q;
  logic                    irq_q;

  // Ring ECC registers
  typedef struct packed {
    logic                    valid;
    logic                    uncorrectable;
    logic [BANK_SEL_W-1:0]   bank;
    logic [BANK_ROW_W-1:0]   row;
    logic [LINE_CHECK_W-1:0] syndrome;
  } ecc_record_t;

  logic        [            31:0] ecc_corr_count_q;
  logic        [            31:0] ecc_err_count_q;
  ecc_record_t                    ecc_event_q;
  ecc_inject_t                    ecc_inject_q;

  // First access cycle decode
  logic                           access;
  logic        [       PageW-1:0] page;
  logic        [             5:0] word;
  logic                           is_global;
  logic        [NUM_CHANNELS-1:0] chan_sel;
  logic                           mapped;
  logic                           static_error;
  logic        [  APB_DATA_W-1:0] read_data;
  logic        [  APB_DATA_W-1:0] global_read;
  logic        [  APB_DATA_W-1:0] chan_read         [NUM_CHANNELS];

  // Second access cycle
  logic                           global_write;
  logic                           global_refuse;
  logic                           global_accept;
  logic        [NUM_CHANNELS-1:0] chan_refuse;
  logic        [NUM_CHANNELS-1:0] chan_irq;
  logic                           any_busy;
  logic        [             4:0] write_log_size;
  logic                           inject_no_channel;
  logic                           inject_bad;

  // Ring ECC events of the cycle
  logic        [ EventCountW-1:0] corr_events;
  logic        [ EventCountW-1:0] err_events;
  logic                           event_seen;
  logic        [  BANK_SEL_W-1:0] event_bank;
  logic        [  BANK_ROW_W-1:0] event_row;
  logic        [LINE_CHECK_W-1:0] event_syndrome;
  logic        [            32:0] corr_sum;
  logic        [            32:0] err_sum;

  assign access = psel_i && penable_i && !pready_q;
  assign page   = paddr_i[APB_ADDR_W-1:8];
  assign word   = paddr_i[7:2];

  // Decode the address
  always_comb begin
    is_global = (page == '0);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      chan_sel[c] = (page == PageW'(c + 1));
    end

    if (paddr_i[1:0] != 2'b00) begin
      mapped = 1'b0;
    end else if (is_global) begin
      mapped = (word <= WordIrqStatus) || ((word >= WordLogBaseLo) && (word <= WordEccInject));
    end else begin
      mapped = (chan_sel != '0) && (word <= ChanLastWord);
    end

    static_error = !mapped || (pwrite_i && (pstrb_i != 4'b1111));
  end

  // Read the global page
  always_comb begin
    global_read = '0;
    unique case (word)
      WordId:           global_read = ID_VALUE;
      WordConfig:       global_read = ConfigValue;
      WordBudget:       global_read = 32'(budget_q);
      WordAdmitted:     global_read = 32'(admitted_i);
      WordPrepLead:     global_read = prep_lead_q;
      WordHsTimeout:    global_read = 32'(hs_timeout_q);
      WordTimerLo:      global_read = timer_i[31:0];
      WordTimerHi:      global_read = timer_hi_latch_q;
      WordIrqStatus:    global_read = 32'(chan_irq);
      WordLogBaseLo:    global_read = {log_base_lo_q, 4'b0000};
      WordLogBaseHi:    global_read = 32'(log_base_hi_q);
      WordLogCtrl: begin
        global_read[0]    = log_en_q;
        global_read[12:8] = log_size_q;
      end
      WordLogWptr:      global_read = log_wptr_i;
      WordLogRptr:      global_read = log_rptr_q;
      WordLogStatus:    global_read = 32'(log_error_i);
      WordEccCorrCount: global_read = ecc_corr_count_q;
      WordEccErrCount:  global_read = ecc_err_count_q;
      WordEccEvent: begin
        global_read[15:0]           = ecc_event_q.syndrome;
        global_read[16+:BANK_ROW_W] = ecc_event_q.row;
        global_read[24+:BANK_SEL_W] = ecc_event_q.bank;
        global_read[30]             = ecc_event_q.uncorrectable;
        global_read[31]             = ecc_event_q.valid;
      end
      WordEccInject: begin
        global_read[CHAN_W-1:0]    = ecc_inject_q.channel;
        global_read[4]             = ecc_inject_q.codeword;
        global_read[5]             = ecc_inject_q.two;
        global_read[8+:ECC_POS_W]  = ecc_inject_q.position0;
        global_read[16+:ECC_POS_W] = ecc_inject_q.position1;
        global_read[31]            = ecc_inject_q.armed;
      end
      default:          global_read = '0;
    endcase
  end

  // Select the page read
  always_comb begin
    read_data = is_global ? global_read : '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_sel[c]) begin
        read_data = chan_read[c];
      end
    end
  end

  // Register the transfer, so that read data leaves from a flop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q         <= 1'b0;
      static_error_q   <= 1'b0;
      write_q          <= 1'b0;
      global_q         <= 1'b0;
      chan_sel_q       <= '0;
      word_q           <= '0;
      wdata_q          <= '0;
      prdata_q         <= '0;
      timer_hi_latch_q <= '0;
    end else begin
      pready_q       <= access;
      static_error_q <= access && static_error;
      write_q        <= access && pwrite_i && !static_error;
      prdata_q       <= (access && !pwrite_i && !static_error) ? read_data : '0;
      if (access) begin
        global_q   <= is_global;
        chan_sel_q <= chan_sel;
        word_q     <= word;
        wdata_q    <= pwdata_i;
      end

      // Latch the high half with the TIMER_LO read
      if (access && !pwrite_i && !static_error && is_global && (word == WordTimerLo)) begin
        timer_hi_latch_q <= timer_i[63:32];
      end
    end
  end

  // Refuse global writes by value or channel state
  always_comb begin
    any_busy = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if ((chan_state_i[c] != CH_IDLE) || in_verify_i[c]) begin
        any_busy = 1'b1;
      end
    end
  end

  assign write_log_size = wdata_q[12:8];

  // Refuse an injection that names no channel or does not make one or two distinct flips
  if (NUM_CHANNELS < 16) begin : g_inject_channel
    assign inject_no_channel = (wdata_q[3:0] >= 4'(NUM_CHANNELS));
  end else begin : g_inject_any_channel
    assign inject_no_channel = 1'b0;
  end

  assign inject_bad = inject_no_channel || (wdata_q[14:8] > EccPosMax) ||
                      (wdata_q[5] && ((wdata_q[22:16] > EccPosMax) ||
                                      (wdata_q[22:16] == wdata_q[14:8])));

  assign global_write = write_q && global_q;
  assign global_refuse  = global_write && (
      ((word_q == WordBudget) && (wdata_q[BUDGET_W-1:0] < admitted_i)) ||
      (((word_q == WordLogBaseLo) || (word_q == WordLogBaseHi) || (word_q == WordLogCtrl)) &&
       any_busy) ||
      ((word_q == WordLogCtrl) && ((write_log_size < LogSizeMin) || (write_log_size > LogSizeMax))) ||
      ((word_q == WordEccInject) && inject_bad));
  assign global_accept = global_write && !global_refuse;
  assign budget_write_o = global_accept && (word_q == WordBudget);

  // Global registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      budget_q      <= '1;
      prep_lead_q   <= 32'h0000_1000;
      hs_timeout_q  <= 24'h00_4000;
      log_base_lo_q <= '0;
      log_base_hi_q <= '0;
      log_en_q      <= 1'b0;
      log_size_q    <= '0;
      log_rptr_q    <= '0;
    end else if (global_accept) begin
      unique case (word_q)
        WordBudget:    budget_q <= wdata_q[BUDGET_W-1:0];
        WordPrepLead:  prep_lead_q <= wdata_q;
        WordHsTimeout: hs_timeout_q <= wdata_q[23:0];
        WordLogBaseLo: log_base_lo_q <= wdata_q[31:4];
        WordLogBaseHi: log_base_hi_q <= wdata_q[7:0];
        WordLogCtrl: begin
          log_en_q   <= wdata_q[0];
          log_size_q <= write_log_size;
        end
        WordLogRptr:   log_rptr_q <= wdata_q;
        default:       ;
      endcase
    end
  end

  // Count the lines of each kind and pick the event to keep: an uncorrectable line first, then
  // the lowest bank
  always_comb begin
    corr_events    = '0;
    err_events     = '0;
    event_seen     = 1'b0;
    event_bank     = '0;
    event_row      = '0;
    event_syndrome = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      corr_events = corr_events + EventCountW'(ecc_event_i[b].corrected);
      err_events  = err_events + EventCountW'(ecc_event_i[b].uncorrectable);
      if (ecc_event_i[b].corrected) begin
        event_seen     = 1'b1;
        event_bank     = BANK_SEL_W'(b);
        event_row      = ecc_event_i[b].row;
        event_syndrome = ecc_event_i[b].syndrome;
      end
    end
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (ecc_event_i[b].uncorrectable) begin
        event_bank     = BANK_SEL_W'(b);
        event_row      = ecc_event_i[b].row;
        event_syndrome = ecc_event_i[b].syndrome;
      end
    end
    event_seen = event_seen || (err_events != '0);
  end

  assign corr_sum = {1'b0, ecc_corr_count_q} + 33'(corr_events);
  assign err_sum  = {1'b0, ecc_err_count_q} + 33'(err_events);

  // Count ring lines, saturating. A write clears a counter, and the events of its cycle then
  // make the new count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corr_count_q <= '0;
      ecc_err_count_q  <= '0;
    end else begin
      if (global_accept && (word_q == WordEccCorrCount)) begin
        ecc_corr_count_q <= 32'(corr_events);
      end else begin
        ecc_corr_count_q <= corr_sum[32] ? '1 : corr_sum[31:0];
      end
      if (global_accept && (word_q == WordEccErrCount)) begin
        ecc_err_count_q <= 32'(err_events);
      end else begin
        ecc_err_count_q <= err_sum[32] ? '1 : err_sum[31:0];
      end
    end
  end

  // Keep the latest event
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_event_q <= '0;
    end else if (event_seen) begin
      ecc_event_q.valid         <= 1'b1;
      ecc_event_q.uncorrectable <= (err_events != '0);
      ecc_event_q.bank          <= event_bank;
      ecc_event_q.row           <= event_row;
      ecc_event_q.syndrome      <= event_syndrome;
    end
  end

  // Arm and disarm the injection. A write in the cycle of the applying pulse
  // stands, and so does one at the edge before it: that pulse comes from a
  // beat that read the old value, so it must not clear the new arming.
  logic inject_write;

  assign inject_write = global_accept && (word_q == WordEccInject);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_inject_q <= '0;
    end else begin
      ecc_inject_q.written <= inject_write;
      if (inject_write) begin
        ecc_inject_q.armed     <= wdata_q[31];
        ecc_inject_q.channel   <= wdata_q[CHAN_W-1:0];
        ecc_inject_q.codeword  <= wdata_q[4];
        ecc_inject_q.two       <= wdata_q[5];
        ecc_inject_q.position0 <= wdata_q[8+:ECC_POS_W];
        ecc_inject_q.position1 <= wdata_q[16+:ECC_POS_W];
      end else if (ecc_inject_applied_i && !ecc_inject_q.written) begin
        ecc_inject_q.armed <= 1'b0;
      end
    end
  end

  // Channel pages
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    sgi_regs_chan u_chan (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .read_i            (access && !pwrite_i && !static_error && chan_sel[c]),
        .read_word_i       (word),
        .read_data_o       (chan_read[c]),
        .write_i           (write_q && chan_sel_q[c]),
        .write_word_i      (word_q),
        .write_data_i      (wdata_q),
        .refuse_o          (chan_refuse[c]),
        .cfg_o             (chan_cfg_o[c]),
        .start_time_write_o(start_time_write_o[c]),
        .start_o           (start_o[c]),
        .abort_o           (abort_o[c]),
        .irq_o             (chan_irq[c]),
        .timer_i           (timer_i),
        .state_i           (in_verify_i[c] ? CH_VERIFY : chan_state_i[c]),
        .start_time_i      (start_time_i[c]),
        .missed_count_i    (missed_count_i[c]),
        .timed_clear_i     (timed_clear_i[c]),
        .dispatch_i        (dispatch_i[c]),
        .sched_end_i       (sched_end_i[c]),
        .sched_cause_i     (sched_cause_i[c]),
        .chan_end_i        (chan_end_i[c]),
        .cause_set_i       (cause_set_i[c]),
        .result_i          (result_i[c]),
        .ecc_corrected_i   (ecc_corrected_i[c]),
        .log_status_i      (log_status_i[c])
    );
  end

  // Raise the interrupt a cycle after an enabled cause
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (chan_irq != '0);
    end
  end

  always_comb begin
    glob_cfg_o               = '0;
    glob_cfg_o.budget        = budget_q;
    glob_cfg_o.prep_lead     = prep_lead_q;
    glob_cfg_o.hs_timeout    = hs_timeout_q;
    glob_cfg_o.log_en        = log_en_q;
    glob_cfg_o.log_size_log2 = log_size_q;
    glob_cfg_o.log_base      = {log_base_hi_q, log_base_lo_q, 4'b0000};
    glob_cfg_o.log_rptr      = log_rptr_q;
    glob_cfg_o.log_restart   = global_accept && (word_q == WordLogStatus) && wdata_q[0];
    glob_cfg_o.ecc_inject    = ecc_inject_q;
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && (static_error_q || global_refuse || (chan_refuse != '0));
  assign prdata_o  = prdata_q;
  assign irq_o     = irq_q;

  // Checks
  `SGI_ASSERT(one_wait_state_a, pready_q |-> $past(psel_i && penable_i && !pready_q))
  `SGI_ASSERT(no_back_to_back_a, pready_q |=> !pready_q)
  `SGI_ASSERT(apb_held_a, pready_q |-> psel_i && penable_i && (pwrite_i == $past(pwrite_i)
                          ) && (paddr_i == $past(paddr_i)))
  `SGI_ASSERT(budget_not_below_admitted_a, budget_q >= admitted_i)
  `SGI_ASSERT(refuse_one_page_a, $onehot0(chan_refuse))
  `SGI_ASSERT(chan_select_onehot_a, $onehot0(chan_sel_q))
  `SGI_ASSERT(read_data_zero_a, pready_q && (write_q || pslverr_o) |-> prdata_q == '0)
  `SGI_ASSERT_KNOWN(pready_known_a, pready_o)
  `SGI_ASSERT_KNOWN(pslverr_known_a, pready_o && pslverr_o)

  // Injection: a pulse follows an armed cycle, and clears only the arming that its beat read
  `SGI_ASSERT(inject_pulse_armed_a, ecc_inject_applied_i |-> $past(ecc_inject_q.armed))
  `SGI_ASSERT(
      inject_cleared_a,
      ecc_inject_applied_i && !ecc_inject_q.written && !inject_write |=> !ecc_inject_q.armed)
  `SGI_ASSERT(inject_rewrite_held_a, ecc_inject_q.written && !inject_write |=> $stable
                                     (ecc_inject_q.armed))
  `SGI_ASSERT(inject_idle_held_a, !ecc_inject_applied_i && !inject_write |=> $stable
                                  (ecc_inject_q.armed))

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ecc_check
    `SGI_ASSERT(ecc_event_kind_a, !(ecc_event_i[b].corrected && ecc_event_i[b].uncorrectable))
  end

endmodule
