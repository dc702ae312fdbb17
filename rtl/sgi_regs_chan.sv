// Channel register page

`include "sgi_assert.svh"

module sgi_regs_chan
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read port, offset of the first access cycle
    input  logic                  read_i,
    input  logic [           5:0] read_word_i,
    output logic [APB_DATA_W-1:0] read_data_o,

    // Write port, second access cycle
    input  logic                  write_i,
    input  logic [           5:0] write_word_i,
    input  logic [APB_DATA_W-1:0] write_data_i,
    output logic                  refuse_o,

    // Set-up and commands
    output chan_cfg_t cfg_o,
    output logic      start_time_write_o,
    output logic      start_o,
    output logic      abort_o,
    output logic      irq_o,

    // Channel status
    input logic         [TIMER_W-1:0] timer_i,
    input chan_state_e                state_i,
    input logic         [TIMER_W-1:0] start_time_i,
    input logic         [COUNT_W-1:0] missed_count_i,
    input logic                       timed_clear_i,
    input logic                       dispatch_i,
    input job_end_t                   sched_end_i,
    input cause_vec_t                 sched_cause_i,
    input job_end_t                   chan_end_i,
    input cause_vec_t                 cause_set_i,
    input chan_result_t               result_i,
    input logic                       ecc_corrected_i,
    // The pending flag is for the channel's drain, not for the registers
    /* verilator lint_off UNUSEDSIGNAL */
    input log_status_t                log_status_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Word index of each register in the page
  localparam logic [5:0] WordCtrl = 6'd0;
  localparam logic [5:0] WordStatus = 6'd1;
  localparam logic [5:0] WordCause = 6'd2;
  localparam logic [5:0] WordCauseEn = 6'd3;
  localparam logic [5:0] WordProgBaseLo = 6'd4;
  localparam logic [5:0] WordProgBaseHi = 6'd5;
  localparam logic [5:0] WordProgLen = 6'd6;
  localparam logic [5:0] WordMode = 6'd7;
  localparam logic [5:0] WordPower = 6'd8;
  localparam logic [5:0] WordStartTimeLo = 6'd9;
  localparam logic [5:0] WordStartTimeHi = 6'd10;
  localparam logic [5:0] WordPeriod = 6'd11;
  localparam logic [5:0] WordStartLevel = 6'd12;
  localparam logic [5:0] WordLogCap = 6'd13;
  localparam logic [5:0] WordPc = 6'd14;
  localparam logic [5:0] WordStartStampLo = 6'd15;
  localparam logic [5:0] WordStartStampHi = 6'd16;
  localparam logic [5:0] WordEndStampLo = 6'd17;
  localparam logic [5:0] WordEndStampHi = 6'd18;
  localparam logic [5:0] WordSigLo = 6'd19;
  localparam logic [5:0] WordSigHi = 6'd20;
  localparam logic [5:0] WordFailCount = 6'd21;
  localparam logic [5:0] WordOverflowCount = 6'd22;
  localparam logic [5:0] WordBwaitCount = 6'd23;
  localparam logic [5:0] WordUnderrunCount = 6'd24;
  localparam logic [5:0] WordMissedCount = 6'd25;
  localparam logic [5:0] WordPollAttempts = 6'd26;
  localparam logic [5:0] WordPollResp = 6'd27;
  localparam logic [5:0] WordHoldCount = 6'd28;
  localparam logic [5:0] WordProgCrc = 6'd29;
  localparam logic [5:0] WordVerifyLead = 6'd30;
  localparam logic [5:0] WordCrcResult = 6'd31;
  localparam logic [5:0] WordPrpgLo = 6'd32;
  localparam logic [5:0] WordPrpgHi = 6'd33;

  // MODE bits
  localparam int unsigned ModeCrcEn = 4;
  localparam int unsigned ModeSelfTest = 5;

  // CTRL bits
  localparam int unsigned CtrlStart = 0;
  localparam int unsigned CtrlAbort = 1;
  localparam int unsigned CtrlTimedEn = 2;
  localparam int unsigned CtrlPeriodic = 3;

  // Set-up registers
  logic       [        31:2] prog_base_lo_q;
  logic       [         7:0] prog_base_hi_q;
  logic       [        23:2] prog_len_q;
  logic       [         1:0] mode_q;
  logic       [WEIGHT_W-1:0] weight_q;
  logic       [  PRIO_W-1:0] priority_q;
  logic       [ TIMER_W-1:0] start_time_q;
  logic       [        31:0] period_q;
  logic       [ LEVEL_W-1:0] start_level_q;
  logic       [        15:0] log_cap_q;
  logic                      crc_en_q;
  logic                      self_test_q;
  logic       [        31:0] prog_crc_q;
  logic       [        31:0] verify_lead_q;

  // Control and results
  logic                      timed_en_q;
  logic                      periodic_q;
  logic                      abort_after_start_q;
  logic                      start_time_write_q;
  cause_vec_t                cause_q;
  cause_vec_t                cause_en_q;
  outcome_e                  outcome_q;
  verdict_e                  verdict_q;
  cause_e                    end_cause_q;
  logic                      truncated_q;
  logic       [ TIMER_W-1:0] start_stamp_q;
  logic       [ TIMER_W-1:0] end_stamp_q;
  logic       [ COUNT_W-1:0] underrun_count_q;
  logic       [ COUNT_W-1:0] missed_offset_q;
  logic                      pre_run_q;
  logic                      corrected_q;
  logic       [        31:0] prpg_hi_latch_q;

  logic                      idle;
  logic                      in_wait;
  logic                      in_verify;
  logic                      pre_run;
  logic                      job_entry;
  logic                      corrected;
  logic                      setup_word;
  logic                      ctrl_write;
  logic                      accept;
  logic                      write_start;
  logic                      write_abort;
  cause_vec_t                cause_set;
  cause_vec_t                cause_clear;
  logic       [ COUNT_W-1:0] missed_count;
  logic       [        31:0] status_word;

  function automatic cause_vec_t cause_bit(cause_e cause);
    return cause_vec_t'(1) << cause;
  endfunction

  assign idle    = (state_i == CH_IDLE);
  assign in_wait = (state_i == CH_WAIT);
  assign in_verify = (state_i == CH_VERIFY);
  assign pre_run = in_wait || in_verify;
  assign job_entry = pre_run && !pre_run_q;

  // Note a corrected line of the job. The flag left by the last job is dropped in the entry
  // cycle, which can also be the cycle that posts the new job's outcome.
  assign corrected = ecc_corrected_i || (corrected_q && !job_entry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_run_q   <= 1'b0;
      corrected_q <= 1'b0;
    end else begin
      pre_run_q   <= pre_run;
      corrected_q <= corrected;
    end
  end

  // Classify the write
  always_comb begin
    unique case (write_word_i)
      WordProgBaseLo, WordProgBaseHi, WordProgLen, WordMode, WordPower, WordStartTimeLo,
      WordStartTimeHi, WordPeriod, WordStartLevel, WordLogCap, WordProgCrc, WordVerifyLead:
      setup_word = 1'b1;
      default: setup_word = 1'b0;
    endcase
  end

  assign ctrl_write = write_i && (write_word_i == WordCtrl);
  assign write_start = write_data_i[CtrlStart];
  assign write_abort = write_data_i[CtrlAbort];

  // Refuse writes that the channel state or the value rules out
  assign refuse_o = write_i && (
      (setup_word && !idle) ||
      ((write_word_i == WordCtrl) && write_start && !idle) ||
      ((write_word_i == WordStartLevel) &&
       (write_data_i[LEVEL_W-1:0] > LEVEL_W'(START_LEVEL_MAX))));

  assign accept = write_i && !refuse_o;

  // Issue START and ABORT
  // An ABORT written together with START goes out a cycle later, once the job is in WAIT.
  assign start_o = ctrl_write && accept && write_start;
  assign abort_o = (ctrl_write && accept && write_abort && !write_start) || abort_after_start_q;

  // Set-up registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_base_lo_q <= '0;
      prog_base_hi_q <= '0;
      prog_len_q     <= '0;
      mode_q         <= '0;
      weight_q       <= '0;
      priority_q     <= '0;
      start_time_q   <= '0;
      period_q       <= '0;
      start_level_q  <= START_LEVEL_RESET;
      log_cap_q      <= 16'hFFFF;
      crc_en_q       <= 1'b0;
      self_test_q    <= 1'b0;
      prog_crc_q     <= '0;
      verify_lead_q  <= '0;
    end else if (accept) begin
      unique case (write_word_i)
        WordProgBaseLo:  prog_base_lo_q <= write_data_i[31:2];
        WordProgBaseHi:  prog_base_hi_q <= write_data_i[7:0];
        WordProgLen:     prog_len_q <= write_data_i[23:2];
        WordMode: begin
          mode_q      <= write_data_i[1:0];
          crc_en_q    <= write_data_i[ModeCrcEn];
          self_test_q <= write_data_i[ModeSelfTest];
        end
        WordPower: begin
          weight_q   <= write_data_i[WEIGHT_W-1:0];
          priority_q <= write_data_i[16+:PRIO_W];
        end
        // The half not written keeps the live start time
        WordStartTimeLo: start_time_q <= {start_time_i[63:32], write_data_i};
        WordStartTimeHi: start_time_q <= {write_data_i, start_time_i[31:0]};
        WordPeriod:      period_q <= write_data_i;
        WordStartLevel:  start_level_q <= write_data_i[LEVEL_W-1:0];
        WordLogCap:      log_cap_q <= write_data_i[15:0];
        WordProgCrc:     prog_crc_q <= write_data_i;
        WordVerifyLead:  verify_lead_q <= write_data_i;
        default:         ;
      endcase
    end
  end

  // Update control bits, where ABORT and the one-shot clear win over a set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timed_en_q          <= 1'b0;
      periodic_q          <= 1'b0;
      abort_after_start_q <= 1'b0;
      start_time_write_q  <= 1'b0;
    end else begin
      if (ctrl_write && accept) begin
        timed_en_q <= write_data_i[CtrlTimedEn] && !write_abort;
        periodic_q <= write_data_i[CtrlPeriodic];
      end
      if (abort_o || timed_clear_i) begin
        timed_en_q <= 1'b0;
      end
      abort_after_start_q <= ctrl_write && accept && write_abort && write_start;
      start_time_write_q  <= accept && ((write_word_i == WordStartTimeLo) ||
                                        (write_word_i == WordStartTimeHi));
    end
  end

  // Collect causes, where a set wins over a clear
  always_comb begin
    cause_set = sched_cause_i | cause_set_i;
    if ((sched_end_i.valid || chan_end_i.valid) && corrected) begin
      cause_set = cause_set | cause_bit(CAUSE_ECC_CORRECTED);
    end
    if (sched_end_i.valid) begin
      cause_set = cause_set | cause_bit(sched_end_i.cause);
    end
    if (chan_end_i.valid) begin
      cause_set = cause_set | cause_bit(chan_end_i.cause);
      if (chan_end_i.verdict == VERDICT_FAIL) begin
        cause_set = cause_set | cause_bit(CAUSE_FAIL);
      end
      if (log_status_i.truncated) begin
        cause_set = cause_set | cause_bit(CAUSE_LOG_TRUNCATED);
      end
      if (log_status_i.error_drop) begin
        cause_set = cause_set | cause_bit(CAUSE_LOG_ERROR);
      end
    end
  end

  assign cause_clear = (accept && (write_word_i == WordCause)) ? write_data_i[NUM_CAUSES-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q    <= '0;
      cause_en_q <= '0;
    end else begin
      cause_q <= (cause_q & ~cause_clear) | cause_set;
      if (accept && (write_word_i == WordCauseEn)) begin
        cause_en_q <= write_data_i[NUM_CAUSES-1:0];
      end
    end
  end

  assign irq_o = (cause_q & cause_en_q) != '0;

  // Post outcomes and clear them while the job verifies or waits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q        <= OUT_NONE;
      verdict_q        <= VERDICT_NONE;
      end_cause_q      <= CAUSE_DONE;
      truncated_q      <= 1'b0;
      end_stamp_q      <= '0;
      underrun_count_q <= '0;
    end else begin
      if (sched_end_i.valid) begin
        outcome_q   <= sched_end_i.outcome;
        verdict_q   <= sched_end_i.verdict;
        end_cause_q <= sched_end_i.cause;
        truncated_q <= 1'b0;
        end_stamp_q <= timer_i;
      end else if (chan_end_i.valid) begin
        outcome_q   <= chan_end_i.outcome;
        verdict_q   <= chan_end_i.verdict;
        end_cause_q <= chan_end_i.cause;
        truncated_q <= log_status_i.truncated;
        end_stamp_q <= timer_i;
      end else if (pre_run) begin
        outcome_q   <= OUT_NONE;
        verdict_q   <= VERDICT_NONE;
        end_cause_q <= CAUSE_DONE;
        truncated_q <= 1'b0;
      end

      if (chan_end_i.valid && (chan_end_i.cause == CAUSE_UNDERRUN)) begin
        underrun_count_q <= underrun_count_q + 1'b1;
      end
    end
  end

  // Stamp dispatch and move the zero point of MISSED_COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_stamp_q   <= '0;
      missed_offset_q <= '0;
    end else begin
      if (dispatch_i) begin
        start_stamp_q <= timer_i;
      end
      if (accept && (write_word_i == WordMissedCount)) begin
        missed_offset_q <= missed_count_i;
      end
    end
  end

  assign missed_count = missed_count_i - missed_offset_q;

  // Latch the high half of the PRPG state with the PRPG_LO read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_hi_latch_q <= '0;
    end else if (read_i && (read_word_i == WordPrpgLo)) begin
      prpg_hi_latch_q <= result_i.prpg[63:32];
    end
  end

  // Show the outcome fields as cleared from the first cycle in VERIFY or WAIT
  always_comb begin
    status_word      = '0;
    status_word[2:0] = state_i;
    if (!pre_run) begin
      status_word[5:4]  = outcome_q;
      status_word[7:6]  = verdict_q;
      status_word[12:8] = end_cause_q;
      status_word[16]   = truncated_q;
    end
  end

  // Read mux
  always_comb begin
    read_data_o = '0;
    unique case (read_word_i)
      WordCtrl: begin
        read_data_o[CtrlTimedEn]  = timed_en_q;
        read_data_o[CtrlPeriodic] = periodic_q;
      end
      WordStatus:        read_data_o = status_word;
      WordCause:         read_data_o = 32'(cause_q);
      WordCauseEn:       read_data_o = 32'(cause_en_q);
      WordProgBaseLo:    read_data_o = {prog_base_lo_q, 2'b00};
      WordProgBaseHi:    read_data_o = 32'(prog_base_hi_q);
      WordProgLen:       read_data_o = 32'({prog_len_q, 2'b00});
      WordMode: begin
        read_data_o[1:0]          = mode_q;
        read_data_o[ModeCrcEn]    = crc_en_q;
        read_data_o[ModeSelfTest] = self_test_q;
      end
      WordPower: begin
        read_data_o[WEIGHT_W-1:0] = weight_q;
        read_data_o[16+:PRIO_W]   = priority_q;
      end
      WordStartTimeLo:   read_data_o = start_time_i[31:0];
      WordStartTimeHi:   read_data_o = start_time_i[63:32];
      WordPeriod:        read_data_o = period_q;
      WordStartLevel:    read_data_o = 32'(start_level_q);
      WordLogCap:        read_data_o = 32'(log_cap_q);
      WordPc:            read_data_o = 32'(result_i.pc[PROG_LEN_W-1:0]);
      WordStartStampLo:  read_data_o = start_stamp_q[31:0];
      WordStartStampHi:  read_data_o = start_stamp_q[63:32];
      WordEndStampLo:    read_data_o = end_stamp_q[31:0];
      WordEndStampHi:    read_data_o = end_stamp_q[63:32];
      WordSigLo:         read_data_o = result_i.signature[31:0];
      WordSigHi:         read_data_o = result_i.signature[63:32];
      WordFailCount:     read_data_o = result_i.fail_count;
      WordOverflowCount: read_data_o = log_status_i.overflow_count;
      WordBwaitCount:    read_data_o = result_i.bwait_count;
      WordUnderrunCount: read_data_o = underrun_count_q;
      WordMissedCount:   read_data_o = missed_count;
      WordPollAttempts:  read_data_o = 32'(result_i.poll_attempts);
      WordPollResp:      read_data_o = result_i.poll_resp;
      WordHoldCount:     read_data_o = result_i.hold_count;
      WordProgCrc:       read_data_o = prog_crc_q;
      WordVerifyLead:    read_data_o = verify_lead_q;
      WordCrcResult:     read_data_o = result_i.crc_result;
      WordPrpgLo:        read_data_o = result_i.prpg[31:0];
      WordPrpgHi:        read_data_o = prpg_hi_latch_q;
      default:           read_data_o = '0;
    endcase
  end

  // Set-up seen by the channel
  always_comb begin
    cfg_o                = '0;
    cfg_o.prog_base      = {prog_base_hi_q, prog_base_lo_q, 2'b00};
    cfg_o.prog_len       = {prog_len_q, 2'b00};
    cfg_o.mode           = resolution_e'(mode_q);
    cfg_o.weight         = weight_q;
    cfg_o.priority_level = priority_q;
    cfg_o.timed_en       = timed_en_q;
    cfg_o.periodic       = periodic_q;
    cfg_o.start_time     = start_time_q;
    cfg_o.period         = period_q;
    cfg_o.start_level    = start_level_q;
    cfg_o.log_cap        = log_cap_q;
    cfg_o.crc_en         = crc_en_q;
    cfg_o.self_test      = self_test_q;
    cfg_o.prog_crc       = prog_crc_q;
    cfg_o.verify_lead    = verify_lead_q;
  end

  assign start_time_write_o = start_time_write_q;

  // Checks
  `SGI_ASSERT(start_when_idle_a, start_o |-> idle)
  `SGI_ASSERT(one_end_a, !(sched_end_i.valid && chan_end_i.valid))
  `SGI_ASSERT(setup_stable_a, !idle && !$past(idle) |-> $stable(cfg_o.weight) && $stable
                              (cfg_o.priority_level) && $stable(cfg_o.prog_base) && $stable
                              (cfg_o.self_test))
  `SGI_ASSERT_KNOWN(start_known_a, start_o)
  `SGI_ASSERT_KNOWN(abort_known_a, abort_o)

endmodule
