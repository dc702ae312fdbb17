// Wrapper port engine

`include "sgi_assert.svh"

module sgi_wport
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control
    input logic job_start_i,
    input logic run_i,
    input logic start_i,
    input logic isolated_i,
    input logic self_test_i,
    input logic job_abort_i,

    // Steps and shift records from the interpreter
    input  logic    step_valid_i,
    input  step_t   step_i,
    output logic    step_ready_o,
    input  logic    rec_valid_i,
    input  record_t rec_i,
    output logic    rec_ready_o,
    input  logic    pattern_release_i,

    // POLL parameters and the response queue's room
    input  poll_param_t                  poll_param_i,
    output logic                         poll_taken_o,
    input  logic        [RSP_FREE_W-1:0] rsp_free_i,

    // PRPG register and state
    input  prpg_param_t              prpg_param_i,
    output logic                     prpg_taken_o,
    output logic        [PRPG_W-1:0] prpg_state_o,

    // Wrapper
    output logic              wrck_o,
    output logic              selectwir_o,
    output logic              shiftwr_o,
    output logic              capturewr_o,
    output logic              updatewr_o,
    output logic              wsi_o,
    input  logic              wso_i,
    output logic [PORT_W-1:0] wpi_o,
    input  logic [PORT_W-1:0] wpo_i,
    output logic [DCMP_W-1:0] dcmp_o,

    // Sampled responses
    output logic  beat_valid_o,
    output beat_t beat_o,

    // At-speed capture
    output logic                cap_start_o,
    output logic [         1:0] cap_pulses_o,
    output logic [         7:0] cap_spacing_o,
    output logic                cap_los_o,
    output logic [WINDOW_W-1:0] cap_window_o,

    // Job events
    output logic                   end_o,
    output logic                   abort_o,
    output cause_e                 abort_cause_o,
    output logic   [  COUNT_W-1:0] bwait_count_o,
    output logic   [ATTEMPT_W-1:0] poll_attempts_o,
    output logic   [   POLL_W-1:0] poll_resp_o,
    output logic   [  COUNT_W-1:0] hold_count_o
);

  // Credits never exceed the boundaries decoded and not yet passed: at most a
  // full run in each of the eight step queue entries and in the interpreter's
  // held run, the pending count, and two runs for the held step.
  localparam int unsigned CREDIT_W = BOUND_W + 4;
  localparam int unsigned NEEDS_W = BOUND_W + 1;
  localparam logic [PORT_W-1:0] PORT_LANES = PORT_W'((64'd1 << MAX_PORT_W) - 64'd1);

  // Sequencer states; the sequencer runs one cycle ahead of the outputs
  typedef enum logic [3:0] {
    SEQ_OFF     = 4'd0,
    SEQ_PRE     = 4'd1,
    SEQ_SHIFT   = 4'd2,
    SEQ_CAPTURE = 4'd3,
    SEQ_UPDATE  = 4'd4,
    SEQ_IDLE    = 4'd5,
    SEQ_ATSPEED = 4'd6,
    SEQ_WAIT    = 4'd7,
    SEQ_END     = 4'd8,
    SEQ_ABORT   = 4'd9,
    SEQ_GAP     = 4'd10
  } seq_e;

  // Intake
  logic                          active_q;
  logic                          prestart_q;
  logic      [     CREDIT_W-1:0] credit_q;
  logic      [     CREDIT_W-1:0] credit_d;
  logic      [      BOUND_W-1:0] pend_q;
  logic                          pend_seen_q;
  logic                          next_valid_q;
  step_t                         next_step_q;
  logic      [      NEEDS_W-1:0] next_needs_q;
  logic                          next_record_gate_q;
  logic                          rec_valid_q;
  record_t                       rec_q;
  logic                          pop_enable;
  logic                          head_bound;
  logic                          head_real;
  logic                          pop_bound;
  logic                          pop_real;
  logic      [      NEEDS_W-1:0] head_needs;
  logic                          bound_fits;
  logic                          head_record_gate;
  logic                          settle;

  // Step selection
  logic                          cand_valid;
  step_t                         cand_step;
  logic      [      NEEDS_W-1:0] cand_needs;
  logic                          cand_record_gate;
  logic                          record_at_hand;
  logic                          take;
  logic                          go;
  logic                          go_next;
  logic                          go_head;

  // Sequencer
  seq_e                          seq_q;
  seq_e                          seq_d;
  logic      [        DIV_W-1:0] phase_q;
  logic      [        DIV_W-1:0] phase_d;
  logic      [        DIV_W-1:0] low_last_q;
  logic      [        DIV_W-1:0] low_last_d;
  logic      [        DIV_W-1:0] phase_last_q;
  logic      [        DIV_W-1:0] phase_last_d;
  logic                          high_q;
  logic                          high_d;
  logic                          update_q;
  logic                          update_d;
  logic                          first_q;
  logic                          first_d;
  logic      [SHIFT_COUNT_W-1:0] remain_q;
  logic      [SHIFT_COUNT_W-1:0] remain_d;
  logic      [SHIFT_COUNT_W-1:0] position_q;
  logic      [SHIFT_COUNT_W-1:0] position_d;
  port_cfg_t                     cfg_q;
  port_cfg_t                     cfg_d;
  logic                          respond_q;
  logic                          respond_d;
  logic                          collect_q;
  logic                          collect_d;
  logic                          los_q;
  logic                          los_d;
  logic      [    PATTERN_W-1:0] pattern_q;
  logic      [    PATTERN_W-1:0] pattern_d;
  cause_e                        cause_q;
  cause_e                        cause_d;
  logic      [        DIV_W-1:0] cand_div_last;
  logic                          wrck_step;
  logic                          timed_step;
  logic                          period_end;
  logic                          low_end;
  logic                          remain_one;
  logic                          step_done;
  logic                          need_rec;
  logic                          rec_missing;
  logic                          load_stim;
  logic                          stopping;

  // POLL attempts and the collect hold
  logic                          poll_q;
  logic                          poll_d;
  logic                          interval_q;
  logic                          interval_d;
  logic                          part_first_q;
  logic                          part_first_d;
  logic      [    ATTEMPT_W-1:0] attempt_q;
  logic      [    ATTEMPT_W-1:0] attempt_d;
  logic      [SHIFT_COUNT_W-1:0] poll_count_q;
  logic      [SHIFT_COUNT_W-1:0] poll_count_d;
  logic                          poll_taken;
  logic                          poll_part_end;
  logic                          poll_decide;
  logic                          poll_attempt;
  logic                          poll_load;
  logic                          poll_publish;
  logic      [   INTERVAL_W-1:0] poll_interval;
  logic      [    ATTEMPT_W-1:0] poll_limit;
  logic                          poll_update;
  logic      [       PORT_W-1:0] poll_fill;
  logic                          poll_match;
  logic                          poll_busy;
  logic                          sampled;
  logic                          hold;
  logic                          held_q;
  logic                          commit;
  logic      [   RSP_FREE_W-1:0] committed_q;

  // Output stage
  logic                          park;
  logic                          select_value_q;
  logic                          select_value_d;
  logic                          follow_step;
  logic      [       DCMP_W-1:0] dcmp_value_q;
  logic      [       DCMP_W-1:0] dcmp_value_d;
  logic      [       DCMP_W-1:0] dcmp_q;
  logic                          wrck_q;
  logic                          selectwir_q;
  logic                          shiftwr_q;
  logic                          capturewr_q;
  logic                          updatewr_q;
  logic                          wsi_q;
  logic      [       PORT_W-1:0] wpi_q;
  logic                          sample_q;
  logic                          wait_q;
  logic                          end_q;
  logic                          abort_q;
  cause_e                        abort_cause_q;
  logic                          phase_start_q;
  logic                          free_q;
  logic                          poll_sample_q;
  logic                          poll_out_q;
  logic                          held_out_q;
  logic      [       PORT_W-1:0] lane_enable;
  logic                          resp_serial;
  logic      [       PORT_W-1:0] resp_parallel;
  logic      [       PORT_W-1:0] sample_lanes;

  // Period record kept for the response beat
  logic      [       PORT_W-1:0] period_expect_q;
  logic      [       PORT_W-1:0] period_mask_q;
  logic                          period_expect_valid_q;
  logic      [SHIFT_COUNT_W-1:0] period_position_q;
  logic      [    PATTERN_W-1:0] period_pattern_q;
  logic                          period_parallel_q;
  logic      [       PORT_W-1:0] period_lanes_q;
  logic                          period_respond_q;
  logic                          period_collect_q;
  logic                          period_last_q;
  logic      [      WIDTH_W-1:0] period_width_q;

  // PRPG stimulus
  logic                          prpg_q;
  logic                          prpg_load_q;
  logic                          prpg_taken_q;
  logic                          prpg_load;
  logic                          prpg_step;
  logic      [  PHASE_LANES-1:0] prpg_lanes;
  logic      [       PORT_W-1:0] stim;

  // Beat, capture start and counters
  logic                          beat_valid_q;
  beat_t                         beat_q;
  logic                          cap_go;
  logic                          cap_start_q;
  logic      [              1:0] cap_pulses_q;
  logic      [              7:0] cap_spacing_q;
  logic                          cap_los_q;
  logic      [     WINDOW_W-1:0] cap_window_q;
  logic      [      COUNT_W-1:0] bwait_q;
  logic      [    ATTEMPT_W-1:0] poll_attempts_q;
  logic      [      COUNT_W-1:0] hold_count_q;

  // Classify the queue head. Boundaries are also taken between job start and
  // run start, so that a program opening with empty patterns starts on time.
  assign pop_enable = run_i && (active_q || start_i);
  assign head_bound = step_valid_i && (step_i.kind == STEP_BOUNDARY);
  assign head_real = step_valid_i && (step_i.kind != STEP_BOUNDARY);

  // Add the boundaries folded into the head to those already popped
  assign head_needs = NEEDS_W'(pend_q) + NEEDS_W'(step_i.bounds);
  assign bound_fits = !head_needs[BOUND_W];

  // Hold a SHIFT or LOS capture behind a boundary at the boundary until its
  // first record is at hand. Without a boundary in front a late record
  // underruns instead, because only a boundary may move the schedule.
  assign head_record_gate = (pend_seen_q || (step_i.bounds != '0))
                         && ((step_i.kind == STEP_SHIFT)
                             || ((step_i.kind == STEP_ATSPEED) && step_i.los));

  // Decode the sequencer position
  assign wrck_step = (seq_q == SEQ_SHIFT) || (seq_q == SEQ_CAPTURE) || (seq_q == SEQ_UPDATE);
  assign timed_step = (seq_q == SEQ_IDLE) || (seq_q == SEQ_ATSPEED);
  assign period_end = (phase_q == phase_last_q);
  assign low_end = (phase_q == low_last_q);
  assign remain_one = (remain_q == SHIFT_COUNT_W'(1));

  // Decide a POLL attempt in the cycle that describes the last cycle of its
  // gap, from the registered compare
  assign poll_part_end = poll_q && (wrck_step ? (period_end && remain_one)
                                              : ((seq_q == SEQ_GAP) && remain_one));
  assign poll_decide = poll_q && (seq_q == SEQ_GAP) && !interval_q && remain_one;

  always_comb begin
    step_done = 1'b0;
    if (wrck_step) begin
      step_done = period_end && remain_one && !poll_q;
    end else if (timed_step) begin
      step_done = remain_one;
    end else if (seq_q == SEQ_GAP) begin
      step_done = poll_decide && poll_match;
    end else if ((seq_q == SEQ_PRE) || (seq_q == SEQ_WAIT)) begin
      step_done = 1'b1;
    end
  end

  // Hold a sampled period at k = 0 while the response queue cannot take its
  // beat on top of those committed. A beat counts until the cycle after it is
  // presented, because rsp_free_i does not show the push of its own cycle.
  assign sampled = (respond_q || collect_q) && !poll_q;
  assign hold = run_i && (seq_q == SEQ_SHIFT) && sampled && (phase_q == '0)
             && ((RSP_FREE_W + 1)'(committed_q) + 1'b1 > (RSP_FREE_W + 1)'(rsp_free_i));

  // Ask for the record of a shift period or of an LOS launch, once per period
  assign need_rec = run_i
                 && (((seq_q == SEQ_SHIFT) && (phase_q == '0) && !poll_q && !held_q)
                     || ((seq_q == SEQ_ATSPEED) && first_q && los_q));
  assign rec_missing = need_rec && !rec_valid_q;
  assign load_stim = need_rec && rec_valid_q;
  assign commit = (seq_q == SEQ_SHIFT) && sampled && (phase_q == '0) && run_i && !hold
               && !rec_missing;

  // Drive the fill in every POLL shift period
  assign poll_load = run_i && poll_q && (seq_q == SEQ_SHIFT) && (phase_q == '0);
  assign poll_attempt = poll_q && (seq_q == SEQ_CAPTURE) && (first_q || part_first_q);
  assign poll_publish = poll_q && (seq_q == SEQ_GAP) && !interval_q && part_first_q;

  // Pick the next step: the held step, or the queue head when nothing is held
  assign cand_valid = next_valid_q || head_real;
  assign cand_step = next_valid_q ? next_step_q : step_i;
  assign cand_needs = next_valid_q ? next_needs_q : head_needs;
  assign cand_record_gate = next_valid_q ? next_record_gate_q : head_record_gate;
  assign record_at_hand = rec_valid_q || rec_valid_i;
  assign take = active_q && run_i && step_done;

  // Select the held step from registers alone, so that the pops and the
  // holding register never wait for the sum and compare of the queue head
  assign go_next = take && next_valid_q && (credit_q >= CREDIT_W'(next_needs_q))
                && (!next_record_gate_q || record_at_hand);
  assign go_head = take && !next_valid_q && head_real && (credit_q >= CREDIT_W'(head_needs))
                && (!head_record_gate || record_at_hand);
  assign go = go_next || go_head;
  assign poll_taken = go && (cand_step.kind == STEP_POLL);

  // Pop boundaries at once; pop a real step when it has a place
  assign pop_bound = (pop_enable || prestart_q) && head_bound && bound_fits;
  assign pop_real = pop_enable && head_real && (!next_valid_q || go_next);
  assign step_ready_o = pop_bound || pop_real;
  assign rec_ready_o = pop_enable && rec_valid_i && (!rec_valid_q || load_stim);

  // Pay popped boundaries as soon as their credits are in, while no step is
  // held and the head is not a real step. A run longer than the pending count
  // holds can then never stall the queue.
  assign settle = !next_valid_q && !head_real && !pop_bound && (pend_q != '0)
               && (credit_q >= CREDIT_W'(pend_q));

  // Count release credits against the boundaries passed
  always_comb begin
    credit_d = credit_q + CREDIT_W'(pattern_release_i);
    if (go) begin
      credit_d = credit_d - CREDIT_W'(cand_needs);
    end else if (settle) begin
      credit_d = credit_d - CREDIT_W'(pend_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q           <= '0;
      pend_q             <= '0;
      pend_seen_q        <= 1'b0;
      next_valid_q       <= 1'b0;
      next_needs_q       <= '0;
      next_record_gate_q <= 1'b0;
      rec_valid_q        <= 1'b0;
    end else if (job_start_i) begin
      credit_q           <= '0;
      pend_q             <= '0;
      pend_seen_q        <= 1'b0;
      next_valid_q       <= 1'b0;
      next_needs_q       <= '0;
      next_record_gate_q <= 1'b0;
      rec_valid_q        <= 1'b0;
    end else begin
      credit_q <= credit_d;

      // Hold one step ahead, with the boundaries in front of it
      if (pop_real) begin
        pend_q      <= '0;
        pend_seen_q <= 1'b0;
      end else if (pop_bound) begin
        pend_q      <= head_needs[BOUND_W-1:0];
        pend_seen_q <= 1'b1;
      end else if (settle) begin
        pend_q <= '0;
      end
      if (pop_real && !go_head) begin
        next_valid_q <= 1'b1;
      end else if (go_next) begin
        next_valid_q <= 1'b0;
      end
      if (pop_real) begin
        next_needs_q       <= head_needs;
        next_record_gate_q <= head_record_gate;
      end

      // Hold one record ahead
      if (rec_ready_o) begin
        rec_valid_q <= 1'b1;
      end else if (load_stim) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // Load the holding register on every pop of a real step. A step that
  // begins at once leaves it unused, because next_valid_q stays clear.
  always_ff @(posedge clk_i) begin
    if (pop_real) begin
      next_step_q <= step_i;
    end
    if (rec_ready_o) begin
      rec_q <= rec_i;
    end
  end

  // Derive the divide limits of the next step
  assign cand_div_last = cand_step.port.div - 1'b1;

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
        update_d   = (seq_q == SEQ_UPDATE) && (low_end ? !remain_one : update_q);
        remain_d   = period_end ? remain_q - 1'b1 : remain_q;
        position_d = period_end ? position_q + 1'b1 : position_q;
      end
    end else if (timed_step || (seq_q == SEQ_GAP)) begin
      remain_d = remain_q - 1'b1;
    end else if ((seq_q == SEQ_END) || (seq_q == SEQ_ABORT)) begin
      seq_d = SEQ_OFF;
    end

    // Step through the parts of a POLL attempt: capture, shift, update, gap,
    // then the interval and the next attempt, or the timeout
    if (poll_part_end && !step_done) begin
      part_first_d = 1'b1;
      phase_d      = '0;
      high_d       = 1'b0;
      update_d     = 1'b0;
      unique case (seq_q)
        SEQ_CAPTURE: begin
          seq_d    = SEQ_SHIFT;
          remain_d = poll_count_q;
        end
        SEQ_SHIFT: begin
          seq_d    = poll_update ? SEQ_UPDATE : SEQ_GAP;
          remain_d = poll_update ? SHIFT_COUNT_W'(2) : SHIFT_COUNT_W'(G_POLL);
        end
        SEQ_UPDATE: begin
          seq_d    = SEQ_GAP;
          remain_d = SHIFT_COUNT_W'(G_POLL);
        end
        default: begin
          if (!interval_q && (attempt_q == poll_limit)) begin
            seq_d   = SEQ_ABORT;
            cause_d = CAUSE_POLL_TIMEOUT;
          end else if (!interval_q && (poll_interval != '0)) begin
            interval_d = 1'b1;
            remain_d   = SHIFT_COUNT_W'(poll_interval);
          end else begin
            seq_d      = SEQ_CAPTURE;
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
      if (go) begin
        first_d      = 1'b1;
        phase_d      = '0;
        high_d       = 1'b0;
        update_d     = 1'b0;
        position_d   = '0;
        phase_last_d = cand_div_last;
        low_last_d   = cand_div_last >> 1;
        cfg_d        = cand_step.port;
        respond_d    = cand_step.respond;
        collect_d    = cand_step.collect;
        los_d        = cand_step.los;
        pattern_d    = cand_step.pattern;
        cause_d      = cand_step.error;
        remain_d     = cand_step.count;
        unique case (cand_step.kind)
          STEP_SHIFT: begin
            seq_d = SEQ_SHIFT;
          end
          STEP_CAPTURE: begin
            seq_d    = SEQ_CAPTURE;
            remain_d = SHIFT_COUNT_W'(1);
          end
          STEP_UPDATE: begin
            seq_d    = SEQ_UPDATE;
            remain_d = SHIFT_COUNT_W'(2);
          end
          STEP_IDLE: begin
            seq_d = SEQ_IDLE;
          end
          STEP_ATSPEED: begin
            seq_d    = SEQ_ATSPEED;
            remain_d = SHIFT_COUNT_W'(cand_step.window);
          end
          STEP_POLL: begin
            seq_d        = SEQ_CAPTURE;
            remain_d     = SHIFT_COUNT_W'(1);
            poll_d       = 1'b1;
            interval_d   = 1'b0;
            attempt_d    = ATTEMPT_W'(1);
            poll_count_d = cand_step.count;
          end
          STEP_END: begin
            seq_d = SEQ_END;
          end
          STEP_ERROR: begin
            seq_d = SEQ_ABORT;
          end
          default: begin
            seq_d = SEQ_WAIT;
          end
        endcase
      end else if (cand_valid || pend_seen_q || head_bound) begin
        first_d = (seq_q != SEQ_WAIT);
        seq_d   = SEQ_WAIT;
      end else begin
        seq_d   = SEQ_ABORT;
        cause_d = CAUSE_UNDERRUN;
      end
    end

    // A shift period or launch without its record stops the job; the
    // output stage reports it in the period's first cycle
    if (rec_missing) begin
      seq_d = SEQ_OFF;
    end

    // Start, park and clear
    if (start_i && (seq_q == SEQ_OFF)) begin
      seq_d = SEQ_PRE;
    end
    if (!run_i || job_start_i) begin
      seq_d  = SEQ_OFF;
      poll_d = 1'b0;
    end
  end

  assign stopping = (seq_d == SEQ_END) || (seq_d == SEQ_ABORT) || rec_missing;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prestart_q <= 1'b0;
    end else if (job_start_i) begin
      prestart_q <= 1'b1;
    end else if (start_i) begin
      prestart_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      seq_q        <= SEQ_OFF;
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
        committed_q <= committed_q + RSP_FREE_W'(commit) - RSP_FREE_W'(beat_valid_q);
      end
    end
  end

  // Park on run low, before start and from a stop on
  assign park = !run_i || rec_missing
             || (seq_q == SEQ_OFF) || (seq_q == SEQ_END) || (seq_q == SEQ_ABORT);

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
  assign follow_step = ((seq_q == SEQ_CAPTURE) && !poll_q) || (seq_q == SEQ_ATSPEED);

  always_comb begin
    dcmp_value_d = dcmp_value_q;
    if (first_q && (wrck_step || timed_step)) begin
      dcmp_value_d = cfg_q.dcmp_level | (follow_step ? cfg_q.dcmp_follow : '0);
    end else if (first_q && (seq_q == SEQ_WAIT)) begin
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

  // Note the PRPG fields of a step as it begins. The register is loaded at
  // the edge before the step's first output cycle, the edge that launches
  // its first shift period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_q       <= 1'b0;
      prpg_load_q  <= 1'b0;
      prpg_taken_q <= 1'b0;
    end else begin
      if (go) begin
        prpg_q <= cand_step.prpg && (cand_step.kind == STEP_SHIFT);
      end
      prpg_load_q  <= go && cand_step.prpg_load;
      prpg_taken_q <= prpg_load;
    end
  end

  // Step the PRPG once per shift period, where its stimulus is launched
  assign prpg_load = prpg_load_q && run_i;
  assign prpg_step = load_stim && (seq_q == SEQ_SHIFT) && prpg_q;

  sgi_prpg u_prpg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(job_start_i),
      .load_i (prpg_load),
      .param_i(prpg_param_i),
      .step_i (prpg_step),
      .lanes_o(prpg_lanes),
      .state_o(prpg_state_o)
  );

  // Take the stimulus from the phase shifter or from the record
  assign stim = ((seq_q == SEQ_SHIFT) && prpg_q) ? (PORT_W'(prpg_lanes) & lane_enable) : rec_q.stim;

  // Register every wrapper output; strobes also need isolation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_value_q <= 1'b0;
      dcmp_value_q   <= '0;
      dcmp_q         <= '0;
      wrck_q         <= 1'b0;
      selectwir_q    <= 1'b0;
      shiftwr_q      <= 1'b0;
      capturewr_q    <= 1'b0;
      updatewr_q     <= 1'b0;
      wsi_q          <= 1'b0;
      wpi_q          <= '0;
      sample_q       <= 1'b0;
      wait_q         <= 1'b0;
      end_q          <= 1'b0;
      abort_q        <= 1'b0;
      abort_cause_q  <= CAUSE_DONE;
      phase_start_q  <= 1'b0;
      free_q         <= 1'b0;
      poll_sample_q  <= 1'b0;
      poll_out_q     <= 1'b0;
      held_out_q     <= 1'b0;
    end else begin
      select_value_q <= select_value_d;
      dcmp_value_q <= dcmp_value_d;
      dcmp_q <= isolated_i ? dcmp_value_d : '0;
      wrck_q <= !park && isolated_i && wrck_step && high_q;
      selectwir_q <= isolated_i && select_value_d;
      shiftwr_q      <= !park && isolated_i
                     && ((seq_q == SEQ_SHIFT) || ((seq_q == SEQ_ATSPEED) && los_q));
      capturewr_q    <= !park && isolated_i
                     && ((seq_q == SEQ_CAPTURE) || ((seq_q == SEQ_ATSPEED) && !los_q));
      updatewr_q <= !park && isolated_i && (seq_q == SEQ_UPDATE) && update_q;

      // Data lanes
      if (park) begin
        wsi_q <= 1'b0;
        wpi_q <= '0;
      end else if (load_stim) begin
        if (cfg_q.parallel) begin
          wpi_q <= stim & PORT_LANES;
        end else begin
          wsi_q <= stim[0];
        end
      end else if (poll_load) begin
        if (cfg_q.parallel) begin
          wpi_q <= poll_fill & lane_enable;
        end else begin
          wsi_q <= poll_fill[0];
        end
      end

      sample_q <= !park && (seq_q == SEQ_SHIFT) && low_end && sampled && !hold;
      poll_sample_q <= !park && (seq_q == SEQ_SHIFT) && low_end && poll_q;
      poll_out_q <= !park && poll_q && (wrck_step || (seq_q == SEQ_GAP));
      held_out_q <= !park && held_q;
      wait_q <= !park && (seq_q == SEQ_WAIT);
      end_q <= run_i && (seq_q == SEQ_END);
      abort_q <= run_i && ((seq_q == SEQ_ABORT) || rec_missing);
      abort_cause_q <= rec_missing ? CAUSE_UNDERRUN : cause_q;
      phase_start_q <= first_q || part_first_q || (wrck_step && (phase_q == '0));
      free_q        <= !park && isolated_i
                    && (wrck_step || timed_step || (seq_q == SEQ_WAIT) || (seq_q == SEQ_GAP));
    end
  end

  // Keep the period's record for its response
  always_ff @(posedge clk_i) begin
    if (load_stim && (seq_q == SEQ_SHIFT)) begin
      period_expect_q       <= rec_q.expect_bits;
      period_mask_q         <= rec_q.mask;
      period_expect_valid_q <= rec_q.expect_valid;
      period_position_q     <= position_q;
      period_pattern_q      <= pattern_q;
      period_parallel_q     <= cfg_q.parallel;
      period_lanes_q        <= lane_enable;
      period_respond_q      <= respond_q;
      period_collect_q      <= collect_q;
      period_last_q         <= remain_one;
      period_width_q        <= cfg_q.width;
    end
  end

  // Loop the driven lanes back in a self-test job. The data outputs carry no
  // isolation gating, so the registered WSI and WPI are the stimulus of the
  // period up to the sample edge.
  assign resp_serial = self_test_i ? wsi_q : wso_i;
  assign resp_parallel = self_test_i ? wpi_q : wpo_i;
  assign sample_lanes = period_parallel_q ? (resp_parallel & period_lanes_q) : PORT_W'(resp_serial);

  // Sample the response on the edge on which WRCK rises
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= sample_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_q) begin
      beat_q.resp         <= sample_lanes;
      beat_q.expect_bits  <= period_expect_q;
      beat_q.mask         <= period_mask_q;
      beat_q.expect_valid <= period_expect_valid_q;
      beat_q.pattern      <= period_pattern_q;
      beat_q.position     <= period_position_q;
      beat_q.respond      <= period_respond_q;
      beat_q.collect      <= period_collect_q;
      beat_q.last         <= period_last_q;
      beat_q.width        <= period_width_q;
    end
  end

  // Announce an at-speed step the cycle before it begins. An LOS step whose
  // launch record is not at hand now will underrun, so it raises no request.
  assign cap_go = go && (cand_step.kind == STEP_ATSPEED)
               && (!cand_step.los || rec_valid_q || rec_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_start_q   <= 1'b0;
      cap_pulses_q  <= '0;
      cap_spacing_q <= '0;
      cap_los_q     <= 1'b0;
      cap_window_q  <= '0;
    end else begin
      cap_start_q <= cap_go;
      if (cap_go) begin
        cap_pulses_q  <= cand_step.pulses;
        cap_spacing_q <= cand_step.spacing;
        cap_los_q     <= cand_step.los;
        cap_window_q  <= cand_step.window;
      end
    end
  end

  // Count boundary wait cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bwait_q <= '0;
    end else if (job_start_i) begin
      bwait_q <= '0;
    end else if (wait_q) begin
      bwait_q <= bwait_q + 1'b1;
    end
  end

  // Count held cycles and show each POLL attempt from its first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_count_q    <= '0;
      poll_attempts_q <= '0;
    end else if (job_start_i) begin
      hold_count_q    <= '0;
      poll_attempts_q <= '0;
    end else begin
      if (held_out_q) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
      if (poll_attempt) begin
        poll_attempts_q <= attempt_q;
      end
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
      .sample_i       (poll_sample_q),
      .publish_i      (poll_publish),
      .width_i        (cfg_q.width),
      .lanes_i        (lane_enable),
      .parallel_i     (cfg_q.parallel),
      .resp_serial_i  (resp_serial),
      .resp_parallel_i(resp_parallel),
      .fill_o         (poll_fill),
      .match_o        (poll_match),
      .busy_o         (poll_busy),
      .resp_o         (poll_resp_o)
  );

  assign dcmp_o          = dcmp_q;
  assign wrck_o          = wrck_q;
  assign selectwir_o     = selectwir_q;
  assign shiftwr_o       = shiftwr_q;
  assign capturewr_o     = capturewr_q;
  assign updatewr_o      = updatewr_q;
  assign wsi_o           = wsi_q;
  assign wpi_o           = wpi_q;
  assign beat_valid_o    = beat_valid_q;
  assign beat_o          = beat_q;
  assign cap_start_o     = cap_start_q;
  assign cap_pulses_o    = cap_pulses_q;
  assign cap_spacing_o   = cap_spacing_q;
  assign cap_los_o       = cap_los_q;
  assign cap_window_o    = cap_window_q;
  assign end_o           = end_q;
  assign abort_o         = abort_q;
  assign abort_cause_o   = abort_cause_q;
  assign bwait_count_o   = bwait_q;
  assign poll_taken_o    = poll_taken;
  assign prpg_taken_o    = prpg_taken_q;
  assign poll_attempts_o = poll_attempts_q;
  assign hold_count_o    = hold_count_q;

`ifdef SGI_ASSERTIONS_ON
  // First output cycle of each step and boundary wait
  logic step_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_first_q <= 1'b0;
    end else begin
      step_first_q <= first_q;
    end
  end

  // A step behind a boundary that was held for its first record
  logic gated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_q <= 1'b0;
    end else begin
      gated_q <= go && cand_record_gate;
    end
  end

  // Keep the stimulus of each period and POLL shift for the self-test checks
  logic [PORT_W-1:0] loop_stim_q;
  logic [PORT_W-1:0] loop_expect;
  logic [PORT_W-1:0] poll_stim_q;
  logic [PORT_W-1:0] poll_loop;
  logic              loop_free_q;

  always_ff @(posedge clk_i) begin
    if (load_stim && (seq_q == SEQ_SHIFT)) begin
      loop_stim_q <= stim;
    end
    if (poll_load) begin
      poll_stim_q <= cfg_q.parallel ? (poll_fill & lane_enable) : PORT_W'(poll_fill[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_free_q <= 1'b0;
    end else begin
      loop_free_q <= !park && self_test_i
                  && (wrck_step || timed_step || (seq_q == SEQ_WAIT) || (seq_q == SEQ_GAP));
    end
  end

  assign loop_expect = period_parallel_q ? (loop_stim_q & period_lanes_q) : PORT_W'(loop_stim_q[0]);
  assign poll_loop = cfg_q.parallel ? (resp_parallel & lane_enable) : PORT_W'(resp_serial);

  // A POLL has matched, in the sequencer and on the outputs
  logic poll_matched_q;
  logic poll_matched_out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_matched_q     <= 1'b0;
      poll_matched_out_q <= 1'b0;
    end else begin
      if (poll_taken || job_start_i) begin
        poll_matched_q <= 1'b0;
      end else if (poll_decide && poll_match) begin
        poll_matched_q <= 1'b1;
      end
      poll_matched_out_q <= poll_matched_q;
    end
  end
`endif

  // Queue handshakes
  `SGI_ASSERT_KNOWN(step_valid_known_a, step_valid_i)
  `SGI_ASSERT_KNOWN(rec_valid_known_a, rec_valid_i)
  `SGI_ASSERT_KNOWN(control_known_a, {job_start_i, run_i, start_i, isolated_i, pattern_release_i})
  `SGI_ASSERT(step_pop_valid_a, step_ready_o |-> step_valid_i)
  `SGI_ASSERT(rec_pop_valid_a, rec_ready_o |-> rec_valid_i)
  `SGI_ASSERT(step_known_a, step_valid_i |-> !$isunknown({step_i.kind, step_i.bounds}))
  `SGI_ASSERT(no_pop_parked_a, !run_i |-> !rec_ready_o && (!step_ready_o || prestart_q))
  `SGI_ASSERT(prestart_pop_a, !run_i && step_ready_o |-> step_i.kind == STEP_BOUNDARY)
  `SGI_ASSERT(credit_no_wrap_a, credit_q != '1)
  `SGI_ASSERT(next_real_a, next_valid_q |-> next_step_q.kind != STEP_BOUNDARY)

  // Folded boundaries and their credits
  `SGI_ASSERT(boundary_count_a, head_bound |-> step_i.bounds != '0)
  `SGI_ASSERT(pend_seen_a, (pend_q != '0) |-> pend_seen_q)
  `SGI_ASSERT(held_needs_a, next_valid_q |-> 32'(next_needs_q) <= 2 * ((1 << BOUND_W) - 1))
  `SGI_ASSERT(cand_needs_a, cand_valid |-> cand_needs >= NEEDS_W'(cand_step.bounds))
  `SGI_COVER(folded_go_c, go_head && (step_i.bounds > BOUND_W'(1)))
  `SGI_COVER(settle_c, settle)

  // A step held at a boundary for its first record is a SHIFT or an LOS
  // capture, and it begins with that record in place, so it never underruns
  // on it
  `SGI_ASSERT(
      record_gate_kind_a,
      cand_valid && cand_record_gate |-> (cand_step.kind == STEP_SHIFT) || ((cand_step.kind == STEP_ATSPEED) && cand_step.los))
  `SGI_ASSERT(gated_step_record_a, gated_q && run_i |-> rec_valid_q && !rec_missing)
  `SGI_ASSERT(
      gated_step_first_a,
      gated_q && run_i |-> first_q && ((seq_q == SEQ_SHIFT) || ((seq_q == SEQ_ATSPEED) && los_q)))
  `SGI_COVER(
      record_wait_c,
      take && cand_valid && cand_record_gate && !record_at_hand && (credit_q >= CREDIT_W'(cand_needs)))

  // Boundary entries at the queue head
  // An entry is refused only when its count does not fit on top of a pending
  // count, and it is taken in the cycle after that count settles, so entries
  // cannot pile up in the step queue once their credits are in.
  `SGI_ASSERT(bound_head_pop_a,
              (pop_enable || prestart_q) && head_bound && bound_fits |-> step_ready_o)
  `SGI_ASSERT(bound_refused_a, head_bound && !bound_fits |-> pend_q != '0)
  `SGI_ASSERT(
      bound_settle_a,
      (pop_enable || prestart_q) && head_bound && !bound_fits && !next_valid_q && (credit_q >= CREDIT_W'(pend_q)) |-> settle)
  `SGI_ASSERT(
      bound_after_settle_a,
      settle && !job_start_i |=> (pend_q == '0) && (!head_bound || (bound_fits && (step_ready_o || !(pop_enable || prestart_q)))))

  // Step fields the interpreter guarantees
  `SGI_ASSERT(
      step_div_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_CAPTURE, STEP_UPDATE, STEP_POLL}) |-> (step_i.port.div >= DIV_W'(2)) && (step_i.port.div <= DIV_W'(16)))
  `SGI_ASSERT(
      step_width_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_POLL}) |-> (step_i.port.width >= WIDTH_W'(1)) && (32'(step_i.port.width) <= MAX_PORT_W) && (step_i.port.parallel || (step_i.port.width == WIDTH_W'(1))))
  `SGI_ASSERT(
      step_count_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_IDLE, STEP_POLL}) |-> step_i.count != '0)
  `SGI_ASSERT(step_window_range_a,
              head_real && (step_i.kind == STEP_ATSPEED) |-> step_i.window >= WINDOW_W'(4))
  `SGI_ASSERT(step_prpg_shift_a, head_real && step_i.prpg |-> step_i.kind == STEP_SHIFT)

  // Wrapper outputs
  `SGI_ASSERT_KNOWN(strobes_known_a, {wrck_o, selectwir_o, shiftwr_o, capturewr_o, updatewr_o})
  `SGI_ASSERT_KNOWN(dcmp_known_a, {job_abort_i, dcmp_o})
  `SGI_ASSERT_KNOWN(data_known_a, {wsi_o, wpi_o})
  `SGI_ASSERT(strobe_isolated_a,
              (wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o) |-> $past
              (isolated_i))
  `SGI_ASSERT(
      park_on_run_low_a,
      !run_i |=> !(wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o) && !wsi_o && (wpi_o == '0) && (dcmp_o == '0))
  `SGI_ASSERT(
      park_on_stop_a,
      end_o || abort_o |-> !(wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o) && !wsi_o && (wpi_o == '0) && (dcmp_o == '0))
  `SGI_ASSERT(unused_lanes_low_a, (wpi_o & ~PORT_LANES) == '0)

  // Decompressor control: gated, cleared after an abort cycle, and changed
  // only where a step or boundary wait begins, with WRCK and UpdateWR low
  `SGI_ASSERT(dcmp_isolated_a, (dcmp_o != '0) |-> $past(isolated_i))
  `SGI_ASSERT(dcmp_abort_a, job_abort_i |=> (dcmp_o == '0))
  `SGI_ASSERT(dcmp_on_step_start_a,
              $changed(dcmp_o)
              |-> (step_first_q && !wrck_o && !updatewr_o) || ((dcmp_o == '0) && $past
              (park || job_abort_i || !isolated_i)) || $past(!isolated_i, 2))
  `SGI_COVER(dcmp_follow_c, step_first_q && capturewr_o && (dcmp_o != '0))

  // Phases: data and SelectWIR where WRCK falls, UpdateWR where it rises
  `SGI_ASSERT(data_on_fall_a, free_q && $past(free_q) && $changed
                              ({wsi_o, wpi_o, shiftwr_o, capturewr_o, selectwir_o})
                              |-> phase_start_q && !wrck_o)
  `SGI_ASSERT(update_on_rise_a, free_q && $past(free_q) && $changed(updatewr_o) |-> $rose(wrck_o))
  `SGI_ASSERT(update_one_fall_a, free_q && $past(free_q) && $rose(wrck_o) && $past(updatewr_o)
                                 |-> !updatewr_o)
  `SGI_ASSERT(select_stable_in_update_a, free_q && $past(free_q) && $changed(selectwir_o)
                                         |-> !updatewr_o && !$past(updatewr_o))

  // Responses and events
  `SGI_ASSERT(beat_lanes_a, beat_valid_o |-> (beat_o.resp & ~PORT_LANES) == '0)
  `SGI_ASSERT(end_not_abort_a, !(end_o && abort_o))
  `SGI_ASSERT(cap_start_pulse_a, cap_start_o |=> !cap_start_o)

  // POLL: parameters taken as the step begins, decisions on settled compares,
  // no capture after the match and no beat
  `SGI_ASSERT_KNOWN(poll_taken_known_a, poll_taken_o)
  `SGI_ASSERT(poll_taken_first_a, poll_taken_o |=> first_q && poll_q && (seq_q == SEQ_CAPTURE))
  `SGI_ASSERT(poll_first_taken_a, first_q && poll_q |-> $past(poll_taken_o))
  `SGI_ASSERT(poll_decide_settled_a, poll_decide |-> !poll_busy)
  `SGI_ASSERT(poll_limit_range_a, poll_q |-> (poll_limit != '0) && (attempt_q <= poll_limit))
  `SGI_ASSERT(poll_no_capture_after_match_a, poll_q && (seq_q == SEQ_CAPTURE) |-> !poll_matched_q)
  `SGI_ASSERT(poll_no_capture_edge_a, poll_out_q && capturewr_o && $rose(wrck_o)
                                      |-> !poll_matched_out_q)
  `SGI_ASSERT(poll_no_beat_a, beat_valid_o |-> !$past(poll_out_q))
  `SGI_ASSERT(poll_no_sample_a, !(sample_q && poll_sample_q))
  `SGI_COVER(poll_timeout_c, abort_o && (abort_cause_o == CAUSE_POLL_TIMEOUT))

  // Collect hold: only at k = 0 of a sampled SHIFT period, repeating that
  // cycle, and never more beats committed than the queue has room for
  `SGI_ASSERT_KNOWN(rsp_free_known_a, rsp_free_i)
  `SGI_ASSERT(hold_at_start_a,
              hold |-> (seq_q == SEQ_SHIFT) && (phase_q == '0) && sampled && !poll_q)
  // An abort cycle inside a hold clears dcmp_o in the next cycle, one cycle
  // before the strobes park, so that cycle is let pass for dcmp_o alone.
  `SGI_ASSERT(held_repeats_a, free_q && $past(free_q)
                              && held_out_q |-> !wrck_o && shiftwr_o && $stable
                              ({selectwir_o, shiftwr_o, capturewr_o, updatewr_o, wsi_o, wpi_o})
                              && ($stable(dcmp_o) || ((dcmp_o == '0) && $past(job_abort_i))))
  `SGI_ASSERT(queue_no_overflow_a, run_i |-> committed_q <= rsp_free_i)
  `SGI_COVER(hold_c, held_out_q)

  // PRPG: stepped only where a period of a PRPG SHIFT is launched, never in a
  // held repeat, and loaded in the first sequencer cycle of a step
  `SGI_ASSERT_KNOWN(prpg_taken_known_a, prpg_taken_o)
  `SGI_ASSERT(prpg_step_launch_a,
              prpg_step |-> (seq_q == SEQ_SHIFT) && (phase_q == '0) && !held_q && !poll_q)
  `SGI_ASSERT(prpg_load_first_a, prpg_load |-> first_q && (seq_q != SEQ_WAIT))
  `SGI_ASSERT(prpg_taken_after_load_a, prpg_taken_o |-> $past(prpg_load))
  `SGI_COVER(prpg_load_step_c, prpg_load && prpg_step)
  `SGI_COVER(prpg_held_c, held_q && prpg_q)

  // Check the loopback and the quiet pins in self-test. The level is a
  // set-up bit, so one cycle of it in the past covers the output flops.
  `SGI_ASSERT_KNOWN(self_test_known_a, self_test_i)
  `SGI_ASSERT(loop_beat_a, sample_q && self_test_i |=> beat_valid_o && (beat_o.resp == $past
                           (loop_expect)))
  `SGI_ASSERT(loop_poll_a, poll_sample_q && self_test_i |-> poll_loop == poll_stim_q)
  `SGI_ASSERT(loop_no_isolation_a, self_test_i |-> !isolated_i)
  `SGI_ASSERT(
      loop_pins_low_a,
      self_test_i && $past(self_test_i)
      |-> !(wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o) && (dcmp_o == '0))
  `SGI_ASSERT(loop_data_on_fall_a, loop_free_q && $past(loop_free_q) && $changed({wsi_o, wpi_o})
                                   |-> phase_start_q)
  `SGI_ASSERT(loop_held_a, loop_free_q && $past(loop_free_q) && held_out_q |-> $stable
                           ({wsi_o, wpi_o}))
  `SGI_COVER(loop_beat_c, beat_valid_o && self_test_i && period_parallel_q)
  `SGI_COVER(loop_poll_c, poll_sample_q && self_test_i)

`ifdef FORMAL
  // No strobe without isolation in the cycle before
  logic isolated_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolated_seen_q <= 1'b0;
    end else begin
      isolated_seen_q <= isolated_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      strobe_isolated_f :
      assert (!(wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o)
              || isolated_seen_q);
      dcmp_isolated_f : assert ((dcmp_o == '0) || isolated_seen_q);
    end
  end
`endif

endmodule
