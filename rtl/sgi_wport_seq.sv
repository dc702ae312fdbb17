// Port engine step sequencer

`include "sgi_assert.svh"

module sgi_wport_seq
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control
    input logic job_start_i,
    input logic run_i,
    input logic start_i,
    input logic isolated_i,
    input logic job_abort_i,

    // Step selection and the record held ahead
    output logic pop_enable_o,
    output logic take_o,
    input  logic go_i,
    input  logic pending_i,
    input  logic rec_valid_i,
    output logic load_stim_o,

    // Fields of the step that begins next
    input step_kind_e                     cand_kind_i,
    input port_cfg_t                      cand_port_i,
    input logic       [SHIFT_COUNT_W-1:0] cand_count_i,
    input logic                           cand_respond_i,
    input logic                           cand_collect_i,
    input logic                           cand_los_i,
    input logic       [     WINDOW_W-1:0] cand_window_i,
    input logic       [    PATTERN_W-1:0] cand_pattern_i,
    input cause_e                         cand_error_i,

    // POLL parameters and datapath
    input  poll_param_t                 poll_param_i,
    output logic                        poll_taken_o,
    output logic                        poll_load_o,
    output logic        [   PORT_W-1:0] poll_fill_o,
    input  logic                        poll_sample_i,
    input  logic                        resp_serial_i,
    input  logic        [   PORT_W-1:0] resp_parallel_i,
    output logic                        poll_attempt_o,
    output logic        [ATTEMPT_W-1:0] attempt_o,
    output logic                        poll_done_o,
    output logic        [   POLL_W-1:0] poll_resp_o,

    // Response queue room and the beats presented to it
    input logic [RSP_FREE_W-1:0] rsp_free_i,
    input logic                  beat_valid_i,

    // SelectWIR and decompressor control
    output logic              selectwir_o,
    output logic [DCMP_W-1:0] dcmp_o,

    // Sequencer state for the output stage
    output wport_seq_e             seq_o,
    output logic                   park_o,
    output logic                   high_o,
    output logic                   update_o,
    output logic                   los_o,
    output logic                   first_o,
    output logic                   part_first_o,
    output logic       [DIV_W-1:0] phase_o,
    output logic                   low_end_o,
    output logic                   sampled_o,
    output logic                   hold_o,
    output logic                   poll_o,
    output logic                   held_o,
    output logic                   rec_missing_o,
    output cause_e                 cause_o,

    // Step fields for the data lanes and the response beat
    output logic                     parallel_o,
    output logic [      WIDTH_W-1:0] width_o,
    output logic [       PORT_W-1:0] lanes_o,
    output logic [SHIFT_COUNT_W-1:0] position_o,
    output logic [    PATTERN_W-1:0] pattern_o,
    output logic                     respond_o,
    output logic                     collect_o,
    output logic                     last_o
);

  localparam logic [PORT_W-1:0] PORT_LANES = PORT_W'((64'd1 << MAX_PORT_W) - 64'd1);

  // Sequencer
  logic                           active_q;
  logic                           pop_enable;
  logic                           take;
  wport_seq_e                     seq_q;
  wport_seq_e                     seq_d;
  logic       [        DIV_W-1:0] phase_q;
  logic       [        DIV_W-1:0] phase_d;
  logic       [        DIV_W-1:0] low_last_q;
  logic       [        DIV_W-1:0] low_last_d;
  logic       [        DIV_W-1:0] phase_last_q;
  logic       [        DIV_W-1:0] phase_last_d;
  logic                           high_q;
  logic                           high_d;
  logic                           update_q;
  logic                           update_d;
  logic                           first_q;
  logic                           first_d;
  logic       [SHIFT_COUNT_W-1:0] remain_q;
  logic       [SHIFT_COUNT_W-1:0] remain_d;
  logic       [SHIFT_COUNT_W-1:0] position_q;
  logic       [SHIFT_COUNT_W-1:0] position_d;
  port_cfg_t                      cfg_q;
  port_cfg_t                      cfg_d;
  logic                           respond_q;
  logic                           respond_d;
  logic                           collect_q;
  logic                           collect_d;
  logic                           los_q;
  logic                           los_d;
  logic       [    PATTERN_W-1:0] pattern_q;
  logic       [    PATTERN_W-1:0] pattern_d;
  cause_e                         cause_q;
  cause_e                         cause_d;
  logic       [        DIV_W-1:0] cand_div_last;
  logic                           wrck_step;
  logic                           timed_step;
  logic                           period_end;
  logic                           low_end;
  logic                           remain_one;
  logic                           step_done;
  logic                           need_rec;
  logic                           rec_missing;
  logic                           load_stim;
  logic                           stopping;

  // POLL attempts and the collect hold
  logic                           poll_q;
  logic                           poll_d;
  logic                           interval_q;
  logic                           interval_d;
  logic                           part_first_q;
  logic                           part_first_d;
  logic       [    ATTEMPT_W-1:0] attempt_q;
  logic       [    ATTEMPT_W-1:0] attempt_d;
  logic       [SHIFT_COUNT_W-1:0] poll_count_q;
  logic       [SHIFT_COUNT_W-1:0] poll_count_d;
  logic                           poll_taken;
  logic                           poll_part_end;
  logic                           poll_decide;
  logic                           poll_attempt;
  logic                           poll_load;
  logic                           poll_publish;
  logic       [   INTERVAL_W-1:0] poll_interval;
  logic       [    ATTEMPT_W-1:0] poll_limit;
  logic                           poll_update;
  logic       [       PORT_W-1:0] poll_fill;
  logic                           poll_match;
  logic                           poll_busy;
  logic                           sampled;
  logic                           hold;
  logic                           held_q;
  logic                           commit;
  logic       [   RSP_FREE_W-1:0] committed_q;

  // SelectWIR and decompressor control
  logic                           park;
  logic                           select_value_q;
  logic                           select_value_d;
  logic                           follow_step;
  logic       [       DCMP_W-1:0] dcmp_value_q;
  logic       [       DCMP_W-1:0] dcmp_value_d;
  logic       [       DCMP_W-1:0] dcmp_q;
  logic                           selectwir_q;
  logic       [       PORT_W-1:0] lane_enable;

  // Let the intake pop steps and records once the run has started
  assign pop_enable = run_i && (active_q || start_i);

  // Decode the sequencer position
  assign wrck_step = (seq_q == WPORT_SHIFT) || (seq_q == WPORT_CAPTURE) || (seq_q == WPORT_UPDATE);
  assign timed_step = (seq_q == WPORT_IDLE) || (seq_q == WPORT_ATSPEED);
  assign period_end = (phase_q == phase_last_q);
  assign low_end = (phase_q == low_last_q);
  assign remain_one = (remain_q == SHIFT_COUNT_W'(1));

  // Decide a POLL attempt in the cycle that describes the last cycle of its
  // gap, from the registered compare
  assign poll_part_end = poll_q && (wrck_step ? (period_end && remain_one)
                                              : ((seq_q == WPORT_GAP) && remain_one));
  assign poll_decide = poll_q && (seq_q == WPORT_GAP) && !interval_q && remain_one;

  always_comb begin
    step_done = 1'b0;
    if (wrck_step) begin
      step_done = period_end && remain_one && !poll_q;
    end else if (timed_step) begin
      step_done = remain_one;
    end else if (seq_q == WPORT_GAP) begin
      step_done = poll_decide && poll_match;
    end else if ((seq_q == WPORT_PRE) || (seq_q == WPORT_WAIT)) begin
      step_done = 1'b1;
    end
  end

  // Hold a sampled period at k = 0 while the response queue cannot take its
  // beat on top of those committed. A beat counts until the cycle after it is
  // presented, because rsp_free_i does not show the push of its own cycle.
  assign sampled = (respond_q || collect_q) && !poll_q;
  assign hold = run_i && (seq_q == WPORT_SHIFT) && sampled && (phase_q == '0)
             && ((RSP_FREE_W + 1)'(committed_q) + 1'b1 > (RSP_FREE_W + 1)'(rsp_free_i));

  // Ask for the record of a shift period or of an LOS launch, once per period
  assign need_rec = run_i
                 && (((seq_q == WPORT_SHIFT) && (phase_q == '0) && !poll_q && !held_q)
                     || ((seq_q == WPORT_ATSPEED) && first_q && los_q));
  assign rec_missing = need_rec && !rec_valid_i;
  assign load_stim = need_rec && rec_valid_i;
  assign commit = (seq_q == WPORT_SHIFT) && sampled && (phase_q == '0) && run_i && !hold
               && !rec_missing;

  // Drive the fill in every POLL shift period
  assign poll_load = run_i && poll_q && (seq_q == WPORT_SHIFT) && (phase_q == '0);
  assign poll_attempt = poll_q && (seq_q == WPORT_CAPTURE) && (first_q || part_first_q);
  assign poll_publish = poll_q && (seq_q == WPORT_GAP) && !interval_q && part_first_q;

  // Take the next step once this one is done
  assign take = active_q && run_i && step_done;
  assign poll_taken = go_i && (cand_kind_i == STEP_POLL);

  // Derive the divide limits of the next step
  assign cand_div_last = cand_port_i.div - 1'b1;

  // Advance the sequencer
  always_comb begin
    seq_d        = seq_q;
    phase_d      = phase_q;
    low_last_d   = low_last_q;
    phase_last_d = phase_last_q;
    high_d       = high_q;
    update_d     = update_q;
    first_d      = 1'b0;
    remain_d     = remain_q;
    position_d   = position_q;
    cfg_d        = cfg_q;
    respond_d    = respond_q;
    collect_d    = collect_q;
    los_d        = los_q;
    pattern_d    = pattern_q;
    cause_d      = cause_q;
    poll_d       = poll_q;
    interval_d   = interval_q;
    part_first_d = 1'b0;
    attempt_d    = attempt_q;
    poll_count_d = poll_count_q;

    // Move within the step; a hold repeats k = 0
    if (wrck_step) begin
      if (!hold) begin
        phase_d    = period_end ? '0 : phase_q + 1'b1;
        high_d     = low_end ? 1'b1 : (period_end ? 1'b0 : high_q);
        update_d   = (seq_q == WPORT_UPDATE) && (low_end ? !remain_one : update_q);
        remain_d   = period_end ? remain_q - 1'b1 : remain_q;
        position_d = period_end ? position_q + 1'b1 : position_q;
      end
    end else if (timed_step || (seq_q == WPORT_GAP)) begin
      remain_d = remain_q - 1'b1;
    end else if ((seq_q == WPORT_END) || (seq_q == WPORT_ABORT)) begin
      seq_d = WPORT_OFF;
    end

    // Step through the parts of a POLL attempt: capture, shift, update, gap,
    // then the interval and the next attempt, or the timeout
    if (poll_part_end && !step_done) begin
      part_first_d = 1'b1;
      phase_d      = '0;
      high_d       = 1'b0;
      update_d     = 1'b0;
      unique case (seq_q)
        WPORT_CAPTURE: begin
          seq_d    = WPORT_SHIFT;
          remain_d = poll_count_q;
        end
        WPORT_SHIFT: begin
          seq_d    = poll_update ? WPORT_UPDATE : WPORT_GAP;
          remain_d = poll_update ? SHIFT_COUNT_W'(2) : SHIFT_COUNT_W'(G_POLL);
        end
        WPORT_UPDATE: begin
          seq_d    = WPORT_GAP;
          remain_d = SHIFT_COUNT_W'(G_POLL);
        end
        default: begin
          if (!interval_q && (attempt_q == poll_limit)) begin
            seq_d   = WPORT_ABORT;
            cause_d = CAUSE_POLL_TIMEOUT;
          end else if (!interval_q && (poll_interval != '0)) begin
            interval_d = 1'b1;
            remain_d   = SHIFT_COUNT_W'(poll_interval);
          end else begin
            seq_d      = WPORT_CAPTURE;
            interval_d = 1'b0;
            remain_d   = SHIFT_COUNT_W'(1);
            attempt_d  = attempt_q + 1'b1;
          end
        end
      endcase
    end

    // Begin the next step, wait at a boundary, or stop for want of a step
    if (take) begin
      poll_d = 1'b0;
      if (go_i) begin
        first_d      = 1'b1;
        phase_d      = '0;
        high_d       = 1'b0;
        update_d     = 1'b0;
        position_d   = '0;
        phase_last_d = cand_div_last;
        low_last_d   = cand_div_last >> 1;
        cfg_d        = cand_port_i;
        respond_d    = cand_respond_i;
        collect_d    = cand_collect_i;
        los_d        = cand_los_i;
        pattern_d    = cand_pattern_i;
        cause_d      = cand_error_i;
        remain_d     = cand_count_i;
        unique case (cand_kind_i)
          STEP_SHIFT: begin
            seq_d = WPORT_SHIFT;
          end
          STEP_CAPTURE: begin
            seq_d    = WPORT_CAPTURE;
            remain_d = SHIFT_COUNT_W'(1);
          end
          STEP_UPDATE: begin
            seq_d    = WPORT_UPDATE;
            remain_d = SHIFT_COUNT_W'(2);
          end
          STEP_IDLE: begin
            seq_d = WPORT_IDLE;
          end
          STEP_ATSPEED: begin
            seq_d    = WPORT_ATSPEED;
            remain_d = SHIFT_COUNT_W'(cand_window_i);
          end
          STEP_POLL: begin
            seq_d        = WPORT_CAPTURE;
            remain_d     = SHIFT_COUNT_W'(1);
            poll_d       = 1'b1;
            interval_d   = 1'b0;
            attempt_d    = ATTEMPT_W'(1);
            poll_count_d = cand_count_i;
          end
          STEP_END: begin
            seq_d = WPORT_END;
          end
          STEP_ERROR: begin
            seq_d = WPORT_ABORT;
          end
          default: begin
            seq_d = WPORT_WAIT;
          end
        endcase
      end else if (pending_i) begin
        first_d = (seq_q != WPORT_WAIT);
        seq_d   = WPORT_WAIT;
      end else begin
        seq_d   = WPORT_ABORT;
        cause_d = CAUSE_UNDERRUN;
      end
    end

    // A shift period or launch without its record stops the job; the
    // output stage reports it in the period's first cycle
    if (rec_missing) begin
      seq_d = WPORT_OFF;
    end

    // Start, park and clear
    if (start_i && (seq_q == WPORT_OFF)) begin
      seq_d = WPORT_PRE;
    end
    if (!run_i || job_start_i) begin
      seq_d  = WPORT_OFF;
      poll_d = 1'b0;
    end
  end

  assign stopping = (seq_d == WPORT_END) || (seq_d == WPORT_ABORT) || rec_missing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      seq_q        <= WPORT_OFF;
      phase_q      <= '0;
      low_last_q   <= '0;
      phase_last_q <= DIV_W'(1);
      high_q       <= 1'b0;
      update_q     <= 1'b0;
      first_q      <= 1'b0;
      remain_q     <= '0;
      position_q   <= '0;
      cfg_q        <= '0;
      respond_q    <= 1'b0;
      collect_q    <= 1'b0;
      los_q        <= 1'b0;
      pattern_q    <= '0;
      cause_q      <= CAUSE_DONE;
      poll_q       <= 1'b0;
      interval_q   <= 1'b0;
      part_first_q <= 1'b0;
      attempt_q    <= '0;
      poll_count_q <= '0;
      held_q       <= 1'b0;
      committed_q  <= '0;
    end else begin
      if (job_start_i || !run_i || stopping) begin
        active_q <= 1'b0;
      end else if (start_i) begin
        active_q <= 1'b1;
      end
      seq_q        <= seq_d;
      phase_q      <= phase_d;
      low_last_q   <= low_last_d;
      phase_last_q <= phase_last_d;
      high_q       <= high_d;
      update_q     <= update_d;
      first_q      <= first_d;
      remain_q     <= remain_d;
      position_q   <= position_d;
      cfg_q        <= cfg_d;
      respond_q    <= respond_d;
      collect_q    <= collect_d;
      los_q        <= los_d;
      pattern_q    <= pattern_d;
      cause_q      <= cause_d;
      poll_q       <= poll_d;
      interval_q   <= interval_d;
      part_first_q <= part_first_d;
      attempt_q    <= attempt_d;
      poll_count_q <= poll_count_d;
      held_q       <= hold;

      // Count beats committed and not yet seen by the response queue
      if (job_start_i) begin
        committed_q <= '0;
      end else begin
        committed_q <= committed_q + RSP_FREE_W'(commit) - RSP_FREE_W'(beat_valid_i);
      end
    end
  end

  // Park on run low, before start and from a stop on
  assign park = !run_i || rec_missing
             || (seq_q == WPORT_OFF) || (seq_q == WPORT_END) || (seq_q == WPORT_ABORT);

  // SelectWIR follows the step from its first cycle
  always_comb begin
    select_value_d = select_value_q;
    if (first_q && (wrck_step || timed_step)) begin
      select_value_d = cfg_q.select_wir;
    end
    if (park) begin
      select_value_d = 1'b0;
    end
  end

  // Decompressor control follows the step from its first cycle. A boundary
  // wait drops the follow bits of the step before it: masking the held value
  // with that step's level does so, and gives zero before the first step. A
  // POLL keeps its level through its captures.
  assign follow_step = ((seq_q == WPORT_CAPTURE) && !poll_q) || (seq_q == WPORT_ATSPEED);

  always_comb begin
    dcmp_value_d = dcmp_value_q;
    if (first_q && (wrck_step || timed_step)) begin
      dcmp_value_d = cfg_q.dcmp_level | (follow_step ? cfg_q.dcmp_follow : '0);
    end else if (first_q && (seq_q == WPORT_WAIT)) begin
      dcmp_value_d = dcmp_value_q & cfg_q.dcmp_level;
    end
    if (park || job_abort_i) begin
      dcmp_value_d = '0;
    end
  end

  // Enable the lanes below the port width
  always_comb begin
    for (int unsigned lane = 0; lane < PORT_W; lane++) begin
      lane_enable[lane] = (lane < 32'(cfg_q.width)) && PORT_LANES[lane];
    end
  end

  // Register SelectWIR and the decompressor control, both gated by isolation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_value_q <= 1'b0;
      dcmp_value_q   <= '0;
      dcmp_q         <= '0;
      selectwir_q    <= 1'b0;
    end else begin
      select_value_q <= select_value_d;
      dcmp_value_q <= dcmp_value_d;
      dcmp_q <= isolated_i ? dcmp_value_d : '0;
      selectwir_q <= isolated_i && select_value_d;
    end
  end

  sgi_wport_poll u_poll (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .take_i         (poll_taken),
      .param_i        (poll_param_i),
      .interval_o     (poll_interval),
      .limit_o        (poll_limit),
      .update_o       (poll_update),
      .attempt_i      (poll_attempt),
      .load_i         (poll_load),
      .sample_i       (poll_sample_i),
      .publish_i      (poll_publish),
      .width_i        (cfg_q.width),
      .lanes_i        (lane_enable),
      .parallel_i     (cfg_q.parallel),
      .resp_serial_i  (resp_serial_i),
      .resp_parallel_i(resp_parallel_i),
      .fill_o         (poll_fill),
      .match_o        (poll_match),
      .busy_o         (poll_busy),
      .resp_o         (poll_resp_o)
  );

  assign pop_enable_o   = pop_enable;
  assign take_o         = take;
  assign load_stim_o    = load_stim;
  assign poll_taken_o   = poll_taken;
  assign poll_load_o    = poll_load;
  assign poll_fill_o    = poll_fill;
  assign poll_attempt_o = poll_attempt;
  assign attempt_o      = attempt_q;
  assign selectwir_o    = selectwir_q;
  assign dcmp_o         = dcmp_q;
  assign seq_o          = seq_q;
  assign park_o         = park;
  assign high_o         = high_q;
  assign update_o       = update_q;
  assign los_o          = los_q;
  assign first_o        = first_q;
  assign part_first_o   = part_first_q;
  assign phase_o        = phase_q;
  assign low_end_o      = low_end;
  assign sampled_o      = sampled;
  assign hold_o         = hold;
  assign poll_o         = poll_q;
  assign held_o         = held_q;
  assign rec_missing_o  = rec_missing;
  assign cause_o        = cause_q;
  assign parallel_o     = cfg_q.parallel;
  assign width_o        = cfg_q.width;
  assign lanes_o        = lane_enable;
  assign position_o     = position_q;
  assign pattern_o      = pattern_q;
  assign respond_o      = respond_q;
  assign collect_o      = collect_q;
  assign last_o         = remain_one;

  // Show a POLL's match to the engine's checks
  assign poll_done_o    = poll_decide && poll_match;

  // Decompressor control: gated, and cleared after an abort cycle
  `SGI_ASSERT_KNOWN(dcmp_known_a, {job_abort_i, dcmp_o})
  `SGI_ASSERT(dcmp_isolated_a, (dcmp_o != '0) |-> $past(isolated_i))
  `SGI_ASSERT(dcmp_abort_a, job_abort_i |=> (dcmp_o == '0))

  // POLL: parameters taken as the step begins and decisions on settled
  // compares
  `SGI_ASSERT_KNOWN(poll_taken_known_a, poll_taken_o)
  `SGI_ASSERT(poll_taken_first_a, poll_taken_o |=> first_q && poll_q && (seq_q == WPORT_CAPTURE))
  `SGI_ASSERT(poll_first_taken_a, first_q && poll_q |-> $past(poll_taken_o))
  `SGI_ASSERT(poll_decide_settled_a, poll_decide |-> !poll_busy)
  `SGI_ASSERT(poll_limit_range_a, poll_q |-> (poll_limit != '0) && (attempt_q <= poll_limit))

  // Collect hold: only at k = 0 of a sampled SHIFT period, and never more
  // beats committed than the queue has room for
  `SGI_ASSERT_KNOWN(rsp_free_known_a, rsp_free_i)
  `SGI_ASSERT(hold_at_start_a,
              hold |-> (seq_q == WPORT_SHIFT) && (phase_q == '0) && sampled && !poll_q)
  `SGI_ASSERT(queue_no_overflow_a, run_i |-> committed_q <= rsp_free_i)

endmodule
