// Strobe gating proof

module strobe_harness
  import sgi_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [23:0] hs_timeout_i,

    // Set-up bit left free, so the proof also covers a level that moves in mid-job
    input logic self_test_i,

    // Scheduler
    input logic admit_i,
    input logic dispatch_i,
    input logic missed_i,
    input logic host_abort_i,
    input logic verify_i,

    // Fetch, interpreter and response side
    input logic    first_fill_done_i,
    input logic    bus_error_i,
    input logic    ecc_error_i,
    input logic    interp_ready_i,
    input logic    rsp_idle_i,
    input logic    log_pending_i,
    input logic    step_valid_i,
    input step_t   step_i,
    input logic    rec_valid_i,
    input record_t rec_i,
    input logic    pattern_release_i,

    // POLL parameters and the response queue's room, both free
    input poll_param_t                  poll_param_i,
    input logic        [RSP_FREE_W-1:0] rsp_free_i,

    // PRPG register, free
    input prpg_param_t prpg_param_i,

    // Wrapper, clock controller and power and reset manager
    input logic              wso_i,
    input logic [PORT_W-1:0] wpo_i,
    input logic              occ_ack_i,
    input logic              prm_quiesce_ack_i,
    input logic              prm_isolate_ack_i
);

  chan_state_e                 state;
  logic                        isolated;
  logic                        wrstn;
  logic                        run;
  logic                        run_start;
  logic                        job_start;
  logic                        job_exit;
  logic                        job_abort;
  logic                        drain_enter;
  job_end_t                    job_end;
  cause_vec_t                  cause_set;
  logic                        quiesce_req;
  logic                        isolate_req;
  logic                        port_end;
  logic                        prpg_taken;
  logic        [   PRPG_W-1:0] prpg_state;
  logic                        port_abort;
  cause_e                      port_abort_cause;
  logic                        cap_timeout;
  logic                        cap_idle;
  logic                        step_ready;
  logic                        rec_ready;
  logic                        wrck;
  logic                        selectwir;
  logic                        shiftwr;
  logic                        capturewr;
  logic                        updatewr;
  logic                        wsi;
  logic        [   PORT_W-1:0] wpi;
  logic        [   DCMP_W-1:0] dcmp;
  logic                        beat_valid;
  beat_t                       beat;
  logic                        cap_start;
  logic        [          1:0] cap_pulses;
  logic        [          7:0] cap_spacing;
  logic                        cap_los;
  logic        [ WINDOW_W-1:0] cap_window;
  logic        [  COUNT_W-1:0] bwait_count;
  logic                        poll_taken;
  logic        [ATTEMPT_W-1:0] poll_attempts;
  logic        [   POLL_W-1:0] poll_resp;
  logic        [  COUNT_W-1:0] hold_count;
  logic                        occ_req;
  logic        [          1:0] occ_pulses;
  logic        [          7:0] occ_spacing;
  logic                        occ_los;

  // Connected as in the channel
  sgi_iso u_iso (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hs_timeout_i      (hs_timeout_i),
      .self_test_i       (self_test_i),
      .admit_i           (admit_i),
      .dispatch_i        (dispatch_i),
      .missed_i          (missed_i),
      .host_abort_i      (host_abort_i),
      .first_fill_done_i (first_fill_done_i),
      .bus_error_i       (bus_error_i),
      .ecc_error_i       (ecc_error_i),
      .interp_ready_i    (interp_ready_i),
      .port_end_i        (port_end),
      .port_abort_i      (port_abort),
      .port_abort_cause_i(port_abort_cause),
      .cap_timeout_i     (cap_timeout),
      .cap_idle_i        (cap_idle),
      .rsp_idle_i        (rsp_idle_i),
      .verdict_i         (VERDICT_PASS),
      .log_pending_i     (log_pending_i),
      .log_truncated_i   (1'b0),
      .prm_quiesce_req_o (quiesce_req),
      .prm_quiesce_ack_i (prm_quiesce_ack_i),
      .prm_isolate_req_o (isolate_req),
      .prm_isolate_ack_i (prm_isolate_ack_i),
      .state_o           (state),
      .isolated_o        (isolated),
      .wrstn_o           (wrstn),
      .run_o             (run),
      .run_start_o       (run_start),
      .job_start_o       (job_start),
      .job_exit_o        (job_exit),
      .abort_o           (job_abort),
      .drain_enter_o     (drain_enter),
      .job_end_o         (job_end),
      .cause_set_o       (cause_set)
  );

  sgi_wport u_wport (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start),
      .run_i            (run),
      .start_i          (run_start),
      .isolated_i       (isolated),
      .self_test_i      (self_test_i),
      .job_abort_i      (job_abort),
      .step_valid_i     (step_valid_i),
      .step_i           (step_i),
      .step_ready_o     (step_ready),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_ready_o      (rec_ready),
      .pattern_release_i(pattern_release_i),
      .poll_param_i     (poll_param_i),
      .poll_taken_o     (poll_taken),
      .rsp_free_i       (rsp_free_i),
      .prpg_param_i     (prpg_param_i),
      .prpg_taken_o     (prpg_taken),
      .prpg_state_o     (prpg_state),
      .wrck_o           (wrck),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso_i),
      .wpi_o            (wpi),
      .wpo_i            (wpo_i),
      .dcmp_o           (dcmp),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .cap_start_o      (cap_start),
      .cap_pulses_o     (cap_pulses),
      .cap_spacing_o    (cap_spacing),
      .cap_los_o        (cap_los),
      .cap_window_o     (cap_window),
      .end_o            (port_end),
      .abort_o          (port_abort),
      .abort_cause_o    (port_abort_cause),
      .bwait_count_o    (bwait_count),
      .poll_attempts_o  (poll_attempts),
      .poll_resp_o      (poll_resp),
      .hold_count_o     (hold_count)
  );

  sgi_capseq u_capseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .isolated_i   (isolated),
      .run_i        (run),
      .self_test_i  (self_test_i),
      .start_i      (cap_start),
      .pulses_i     (cap_pulses),
      .spacing_i    (cap_spacing),
      .los_i        (cap_los),
      .window_i     (cap_window),
      .occ_req_o    (occ_req),
      .occ_ack_i    (occ_ack_i),
      .occ_pulses_o (occ_pulses),
      .occ_spacing_o(occ_spacing),
      .occ_los_o    (occ_los),
      .timeout_o    (cap_timeout),
      .idle_o       (cap_idle)
  );

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // VERIFY level of the previous cycle
  logic verify_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verify_q <= 1'b0;
    end else begin
      verify_q <= verify_i;
    end
  end

  // Scheduler contract: admission in IDLE and never in VERIFY, dispatch in ARMED, a miss in
  // PREP or ARMED, VERIFY entered from IDLE and left at a free time
  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (!admit_i || (state == CH_IDLE));
      assume (!admit_i || !verify_i);
      assume (!verify_i || verify_q || (state == CH_IDLE));
      assume (!admit_i || !host_abort_i);
      assume (!dispatch_i || (state == CH_ARMED));
      assume (!missed_i || (state == CH_PREP) || (state == CH_ARMED));
    end
  end

  // Isolation requested and acknowledged in the previous cycle
  logic isolation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolation_q <= 1'b0;
    end else begin
      isolation_q <= isolate_req && prm_isolate_ack_i;
    end
  end

  // No strobe without it
  always_comb begin
    if (rst_ni && !first_q) begin
      wrck_gated : assert (!wrck || isolation_q);
      selectwir_gated : assert (!selectwir || isolation_q);
      shiftwr_gated : assert (!shiftwr || isolation_q);
      capturewr_gated : assert (!capturewr || isolation_q);
      updatewr_gated : assert (!updatewr || isolation_q);
      occ_req_gated : assert (!occ_req || isolation_q);
      dcmp_gated : assert ((dcmp == '0) || isolation_q);
    end
  end

  // VERIFY keeps the isolation controller in IDLE, with no strobe and no request to the
  // power and reset manager
  always_comb begin
    if (rst_ni && !first_q) begin
      verify_iso_idle : assert (!verify_i || (state == CH_IDLE));
      verify_quiet : assert (!verify_i || !(quiesce_req || isolate_req || wrck || selectwir ||
                                            shiftwr || capturewr || updatewr || occ_req ||
                                            (dcmp != '0)));
    end
  end

  // Decompressor control low while the wrapper is in reset, which holds from
  // the cycle after every abort cycle
  always_comb begin
    if (rst_ni && !first_q) begin
      dcmp_in_reset : assert (wrstn || (dcmp == '0));
    end
  end

endmodule
