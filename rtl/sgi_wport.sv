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

  localparam logic [PORT_W-1:0] PORT_LANES = PORT_W'((64'd1 << MAX_PORT_W) - 64'd1);

  // Step intake
  logic                           prestart_q;
  logic                           go;
  logic                           pending;
  logic                           record_gate;
  logic                           rec_valid;
  record_t                        rec;
  step_kind_e                     cand_kind;
  port_cfg_t                      cand_port;
  logic       [SHIFT_COUNT_W-1:0] cand_count;
  logic                           cand_respond;
  logic                           cand_collect;
  logic                           cand_los;
  logic       [     WINDOW_W-1:0] cand_window;
  logic       [    PATTERN_W-1:0] cand_pattern;
  cause_e                         cand_error;
  logic                           cand_prpg;
  logic                           cand_prpg_load;

  // Sequencer
  logic                           pop_enable;
  logic                           take;
  logic                           load_stim;
  logic                           poll_taken;
  logic                           poll_load;
  logic       [       PORT_W-1:0] poll_fill;
  logic                           poll_attempt;
  logic       [    ATTEMPT_W-1:0] attempt;
  logic                           poll_done;
  wport_seq_e                     seq_state;
  logic                           park;
  logic                           high;
  logic                           update;
  logic                           los;
  logic                           first;
  logic                           part_first;
  logic       [        DIV_W-1:0] phase;
  logic                           low_end;
  logic                           sampled;
  logic                           hold;
  logic                           poll;
  logic                           held;
  logic                           rec_missing;
  cause_e                         cause;
  logic                           parallel;
  logic       [      WIDTH_W-1:0] width;
  logic       [       PORT_W-1:0] lanes;
  logic       [SHIFT_COUNT_W-1:0] position;
  logic       [    PATTERN_W-1:0] pattern;
  logic                           respond;
  logic                           collect;
  logic                           last;
  logic                           wrck_step;
  logic                           timed_step;

  // Output stage
  logic                           wrck_q;
  logic                           shiftwr_q;
  logic                           capturewr_q;
  logic                           updatewr_q;
  logic                           wsi_q;
  logic       [       PORT_W-1:0] wpi_q;
  logic                           sample_q;
  logic                           wait_q;
  logic                           end_q;
  logic                           abort_q;
  cause_e                         abort_cause_q;
  logic                           phase_start_q;
  logic                           free_q;
  logic                           poll_sample_q;
  logic                           poll_out_q;
  logic                           held_out_q;
  logic                           resp_serial;
  logic       [       PORT_W-1:0] resp_parallel;
  logic       [       PORT_W-1:0] sample_lanes;

  // Period record kept for the response beat
  logic       [       PORT_W-1:0] period_expect_q;
  logic       [       PORT_W-1:0] period_mask_q;
  logic                           period_expect_valid_q;
  logic       [SHIFT_COUNT_W-1:0] period_position_q;
  logic       [    PATTERN_W-1:0] period_pattern_q;
  logic                           period_parallel_q;
  logic       [       PORT_W-1:0] period_lanes_q;
  logic                           period_respond_q;
  logic                           period_collect_q;
  logic                           period_last_q;
  logic       [      WIDTH_W-1:0] period_width_q;

  // PRPG stimulus
  logic                           prpg_q;
  logic                           prpg_load_q;
  logic                           prpg_taken_q;
  logic                           prpg_load;
  logic                           prpg_step;
  logic       [  PHASE_LANES-1:0] prpg_lanes;
  logic       [       PORT_W-1:0] stim;

  // Beat and counters
  logic                           beat_valid_q;
  logic                           aborted_q;
  beat_t                          beat_q;
  logic       [      COUNT_W-1:0] bwait_q;
  logic       [    ATTEMPT_W-1:0] poll_attempts_q;
  logic       [      COUNT_W-1:0] hold_count_q;

  // Take boundaries also between job start and run start, so that a program
  // opening with empty patterns starts on time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prestart_q <= 1'b0;
    end else if (job_start_i) begin
      prestart_q <= 1'b1;
    end else if (start_i) begin
      prestart_q <= 1'b0;
    end
  end

  sgi_wport_intake u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start_i),
      .step_valid_i     (step_valid_i),
      .step_i           (step_i),
      .step_ready_o     (step_ready_o),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_ready_o      (rec_ready_o),
      .pattern_release_i(pattern_release_i),
      .pop_enable_i     (pop_enable),
      .prestart_i       (prestart_q),
      .take_i           (take),
      .load_stim_i      (load_stim),
      .go_o             (go),
      .pending_o        (pending),
      .record_gate_o    (record_gate),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .cand_kind_o      (cand_kind),
      .cand_port_o      (cand_port),
      .cand_count_o     (cand_count),
      .cand_respond_o   (cand_respond),
      .cand_collect_o   (cand_collect),
      .cand_los_o       (cand_los),
      .cand_window_o    (cand_window),
      .cand_pattern_o   (cand_pattern),
      .cand_error_o     (cand_error),
      .cand_prpg_o      (cand_prpg),
      .cand_prpg_load_o (cand_prpg_load),
      .cap_start_o      (cap_start_o),
      .cap_pulses_o     (cap_pulses_o),
      .cap_spacing_o    (cap_spacing_o),
      .cap_los_o        (cap_los_o),
      .cap_window_o     (cap_window_o)
  );

  sgi_wport_seq u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_start_i    (job_start_i),
      .run_i          (run_i),
      .start_i        (start_i),
      .isolated_i     (isolated_i),
      .job_abort_i    (job_abort_i),
      .pop_enable_o   (pop_enable),
      .take_o         (take),
      .go_i           (go),
      .pending_i      (pending),
      .rec_valid_i    (rec_valid),
      .load_stim_o    (load_stim),
      .cand_kind_i    (cand_kind),
      .cand_port_i    (cand_port),
      .cand_count_i   (cand_count),
      .cand_respond_i (cand_respond),
      .cand_collect_i (cand_collect),
      .cand_los_i     (cand_los),
      .cand_window_i  (cand_window),
      .cand_pattern_i (cand_pattern),
      .cand_error_i   (cand_error),
      .poll_param_i   (poll_param_i),
      .poll_taken_o   (poll_taken),
      .poll_load_o    (poll_load),
      .poll_fill_o    (poll_fill),
      .poll_sample_i  (poll_sample_q),
      .resp_serial_i  (resp_serial),
      .resp_parallel_i(resp_parallel),
      .poll_attempt_o (poll_attempt),
      .attempt_o      (attempt),
      .poll_done_o    (poll_done),
      .poll_resp_o    (poll_resp_o),
      .rsp_free_i     (rsp_free_i),
      .beat_valid_i   (beat_valid_q),
      .selectwir_o    (selectwir_o),
      .dcmp_o         (dcmp_o),
      .seq_o          (seq_state),
      .park_o         (park),
      .high_o         (high),
      .update_o       (update),
      .los_o          (los),
      .first_o        (first),
      .part_first_o   (part_first),
      .phase_o        (phase),
      .low_end_o      (low_end),
      .sampled_o      (sampled),
      .hold_o         (hold),
      .poll_o         (poll),
      .held_o         (held),
      .rec_missing_o  (rec_missing),
      .cause_o        (cause),
      .parallel_o     (parallel),
      .width_o        (width),
      .lanes_o        (lanes),
      .position_o     (position),
      .pattern_o      (pattern),
      .respond_o      (respond),
      .collect_o      (collect),
      .last_o         (last)
  );

  // Decode the sequencer position
  assign wrck_step = (seq_state == WPORT_SHIFT) || (seq_state == WPORT_CAPTURE) || (seq_state == WPORT_UPDATE);
  assign timed_step = (seq_state == WPORT_IDLE) || (seq_state == WPORT_ATSPEED);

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
        prpg_q <= cand_prpg && (cand_kind == STEP_SHIFT);
      end
      prpg_load_q  <= go && cand_prpg_load;
      prpg_taken_q <= prpg_load;
    end
  end

  // Step the PRPG once per shift period, where its stimulus is launched
  assign prpg_load = prpg_load_q && run_i;
  assign prpg_step = load_stim && (seq_state == WPORT_SHIFT) && prpg_q;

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
  assign stim = ((seq_state == WPORT_SHIFT) && prpg_q) ? (PORT_W'(prpg_lanes) & lanes) : rec.stim;

  // Register the other wrapper outputs and the events; strobes also need
  // isolation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrck_q        <= 1'b0;
      shiftwr_q     <= 1'b0;
      capturewr_q   <= 1'b0;
      updatewr_q    <= 1'b0;
      wsi_q         <= 1'b0;
      wpi_q         <= '0;
      sample_q      <= 1'b0;
      wait_q        <= 1'b0;
      end_q         <= 1'b0;
      abort_q       <= 1'b0;
      abort_cause_q <= CAUSE_DONE;
      phase_start_q <= 1'b0;
      free_q        <= 1'b0;
      poll_sample_q <= 1'b0;
      poll_out_q    <= 1'b0;
      held_out_q    <= 1'b0;
    end else begin
      wrck_q <= !park && isolated_i && wrck_step && high;
      shiftwr_q      <= !park && isolated_i
                     && ((seq_state == WPORT_SHIFT) || ((seq_state == WPORT_ATSPEED) && los));
      capturewr_q    <= !park && isolated_i
                     && ((seq_state == WPORT_CAPTURE) || ((seq_state == WPORT_ATSPEED) && !los));
      updatewr_q <= !park && isolated_i && (seq_state == WPORT_UPDATE) && update;

      // Data lanes
      if (park) begin
        wsi_q <= 1'b0;
        wpi_q <= '0;
      end else if (load_stim) begin
        if (parallel) begin
          wpi_q <= stim & PORT_LANES;
        end else begin
          wsi_q <= stim[0];
        end
      end else if (poll_load) begin
        if (parallel) begin
          wpi_q <= poll_fill & lanes;
        end else begin
          wsi_q <= poll_fill[0];
        end
      end

      sample_q <= !park && !job_abort_i && !aborted_q && (seq_state == WPORT_SHIFT) && low_end
                  && sampled && !hold;
      poll_sample_q <= !park && (seq_state == WPORT_SHIFT) && low_end && poll;
      poll_out_q <= !park && poll && (wrck_step || (seq_state == WPORT_GAP));
      held_out_q <= !park && held;
      wait_q <= !park && (seq_state == WPORT_WAIT);
      end_q <= run_i && (seq_state == WPORT_END);
      abort_q <= run_i && ((seq_state == WPORT_ABORT) || rec_missing);
      abort_cause_q <= rec_missing ? CAUSE_UNDERRUN : cause;
      phase_start_q <= first || part_first || (wrck_step && (phase == '0));
      free_q        <= !park && isolated_i
                    && (wrck_step || timed_step || (seq_state == WPORT_WAIT) || (seq_state == WPORT_GAP));
    end
  end

  // Keep the period's record for its response
  always_ff @(posedge clk_i) begin
    if (load_stim && (seq_state == WPORT_SHIFT)) begin
      period_expect_q       <= rec.expect_bits;
      period_mask_q         <= rec.mask;
      period_expect_valid_q <= rec.expect_valid;
      period_position_q     <= position;
      period_pattern_q      <= pattern;
      period_parallel_q     <= parallel;
      period_lanes_q        <= lanes;
      period_respond_q      <= respond;
      period_collect_q      <= collect;
      period_last_q         <= last;
      period_width_q        <= width;
    end
  end

  // Loop the driven lanes back in a self-test job. The data outputs carry no
  // isolation gating, so the registered WSI and WPI are the stimulus of the
  // period up to the sample edge.
  assign resp_serial = self_test_i ? wsi_q : wso_i;
  assign resp_parallel = self_test_i ? wpi_q : wpo_i;
  assign sample_lanes = period_parallel_q ? (resp_parallel & period_lanes_q) : PORT_W'(resp_serial);

  // Note an abort cycle until the next job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q <= 1'b0;
    end else if (job_start_i) begin
      aborted_q <= 1'b0;
    end else if (job_abort_i) begin
      aborted_q <= 1'b1;
    end
  end

  // Sample the response on the edge on which WRCK rises. A response sampled
  // in or after an abort cycle is dropped, because it belongs to a step past
  // the abort point (the step behind a timed-out capture begins in the
  // abort cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
    end else begin
      beat_valid_q <= sample_q && !job_abort_i;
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
        poll_attempts_q <= attempt;
      end
    end
  end

  assign wrck_o          = wrck_q;
  assign shiftwr_o       = shiftwr_q;
  assign capturewr_o     = capturewr_q;
  assign updatewr_o      = updatewr_q;
  assign wsi_o           = wsi_q;
  assign wpi_o           = wpi_q;
  assign beat_valid_o    = beat_valid_q;
  assign beat_o          = beat_q;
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
      step_first_q <= first;
    end
  end

  // A step behind a boundary that was held for its first record
  logic gated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gated_q <= 1'b0;
    end else begin
      gated_q <= go && record_gate;
    end
  end

  // Keep the stimulus of each period and POLL shift for the self-test checks
  logic [PORT_W-1:0] loop_stim_q;
  logic [PORT_W-1:0] loop_expect;
  logic [PORT_W-1:0] poll_stim_q;
  logic [PORT_W-1:0] poll_loop;
  logic              loop_free_q;

  always_ff @(posedge clk_i) begin
    if (load_stim && (seq_state == WPORT_SHIFT)) begin
      loop_stim_q <= stim;
    end
    if (poll_load) begin
      poll_stim_q <= parallel ? (poll_fill & lanes) : PORT_W'(poll_fill[0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loop_free_q <= 1'b0;
    end else begin
      loop_free_q <= !park && self_test_i
                  && (wrck_step || timed_step || (seq_state == WPORT_WAIT) || (seq_state == WPORT_GAP));
    end
  end

  assign loop_expect = period_parallel_q ? (loop_stim_q & period_lanes_q) : PORT_W'(loop_stim_q[0]);
  assign poll_loop = parallel ? (resp_parallel & lanes) : PORT_W'(resp_serial);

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
      end else if (poll_done) begin
        poll_matched_q <= 1'b1;
      end
      poll_matched_out_q <= poll_matched_q;
    end
  end
`endif

  // Queue handshakes
  `SGI_ASSERT_KNOWN(control_known_a, {job_start_i, run_i, start_i, isolated_i, pattern_release_i})
  `SGI_ASSERT(no_pop_parked_a, !run_i |-> !rec_ready_o && (!step_ready_o || prestart_q))
  `SGI_ASSERT(prestart_pop_a, !run_i && step_ready_o |-> step_i.kind == STEP_BOUNDARY)

  // A step held at a boundary for its first record begins with that record
  // in place, so it never underruns on it
  `SGI_ASSERT(gated_step_record_a, gated_q && run_i |-> rec_valid && !rec_missing)
  `SGI_ASSERT(
      gated_step_first_a,
      gated_q && run_i |-> first && ((seq_state == WPORT_SHIFT) || ((seq_state == WPORT_ATSPEED) && los)))

  // Wrapper outputs
  `SGI_ASSERT_KNOWN(strobes_known_a, {wrck_o, selectwir_o, shiftwr_o, capturewr_o, updatewr_o})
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

  // Decompressor control changes only where a step or boundary wait begins,
  // with WRCK and UpdateWR low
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

  // POLL: no capture after the match and no beat
  `SGI_ASSERT(poll_no_capture_after_match_a,
              poll && (seq_state == WPORT_CAPTURE) |-> !poll_matched_q)
  `SGI_ASSERT(poll_no_capture_edge_a, poll_out_q && capturewr_o && $rose(wrck_o)
                                      |-> !poll_matched_out_q)
  `SGI_ASSERT(poll_no_beat_a, beat_valid_o |-> !$past(poll_out_q))
  `SGI_ASSERT(poll_no_sample_a, !(sample_q && poll_sample_q))
  `SGI_COVER(poll_timeout_c, abort_o && (abort_cause_o == CAUSE_POLL_TIMEOUT))

  // Collect hold: a held cycle repeats the cycle at k = 0 of its SHIFT
  // period. An abort cycle inside a hold clears dcmp_o in the next cycle, one
  // cycle before the strobes park, so that cycle is let pass for dcmp_o alone.
  `SGI_ASSERT(held_repeats_a, free_q && $past(free_q)
                              && held_out_q |-> !wrck_o && shiftwr_o && $stable
                              ({selectwir_o, shiftwr_o, capturewr_o, updatewr_o, wsi_o, wpi_o})
                              && ($stable(dcmp_o) || ((dcmp_o == '0) && $past(job_abort_i))))
  `SGI_COVER(hold_c, held_out_q)

  // PRPG: stepped only where a period of a PRPG SHIFT is launched, never in a
  // held repeat, and loaded in the first sequencer cycle of a step
  `SGI_ASSERT_KNOWN(prpg_taken_known_a, prpg_taken_o)
  `SGI_ASSERT(prpg_step_launch_a,
              prpg_step |-> (seq_state == WPORT_SHIFT) && (phase == '0) && !held && !poll)
  `SGI_ASSERT(prpg_load_first_a, prpg_load |-> first && (seq_state != WPORT_WAIT))
  `SGI_ASSERT(prpg_taken_after_load_a, prpg_taken_o |-> $past(prpg_load))
  `SGI_COVER(prpg_load_step_c, prpg_load && prpg_step)
  `SGI_COVER(prpg_held_c, held && prpg_q)

  // Check the loopback and the quiet pins in self-test. The level is a
  // set-up bit, so one cycle of it in the past covers the output flops.
  `SGI_ASSERT_KNOWN(self_test_known_a, self_test_i)
  `SGI_ASSERT(loop_beat_a,
              sample_q && self_test_i && !job_abort_i |=> beat_valid_o && (beat_o.resp == $past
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
