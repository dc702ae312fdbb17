// Test channel

`include "sgi_assert.svh"

module sgi_chan
  import sgi_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Set-up
    input chan_cfg_t cfg_i,
    input glob_cfg_t glob_cfg_i,

    // Scheduler
    input  logic        admit_i,
    input  logic        dispatch_i,
    input  logic        missed_i,
    input  logic        host_abort_i,
    output chan_state_e state_o,
    output logic        drain_enter_o,

    // Program check
    input  logic verify_i,
    input  logic verify_start_i,
    input  logic verify_exit_i,
    output logic crc_done_o,
    output logic crc_match_o,
    output logic pass_error_o,
    output logic pass_ecc_error_o,

    // Fetch path
    output fetch_ctl_t                     fetch_ctl_o,
    input  fetch_status_t                  fetch_status_i,
    input  logic                           line_valid_i,
    input  logic          [AXI_DATA_W-1:0] line_data_i,
    output logic                           line_ready_o,

    // Fail log, slot 0 first
    output logic        [STAGE_DEPTH-1:0] rec_valid_o,
    output fail_rec_t   [STAGE_DEPTH-1:0] rec_o,
    input  log_status_t                   log_status_i,

    // Results
    output chan_result_t result_o,
    output job_end_t     job_end_o,
    output cause_vec_t   cause_set_o,
    output logic         job_start_o,

    // Wrapper
    output logic              wrck_o,
    output logic              wrstn_o,
    output logic              selectwir_o,
    output logic              shiftwr_o,
    output logic              capturewr_o,
    output logic              updatewr_o,
    output logic              wsi_o,
    input  logic              wso_i,
    output logic [PORT_W-1:0] wpi_o,
    input  logic [PORT_W-1:0] wpo_i,
    output logic [DCMP_W-1:0] dcmp_o,

    // Clock controller
    output logic       occ_req_o,
    input  logic       occ_ack_i,
    output logic [1:0] occ_pulses_o,
    output logic [7:0] occ_spacing_o,
    output logic       occ_los_o,

    // Power and reset manager
    output logic prm_quiesce_req_o,
    input  logic prm_quiesce_ack_i,
    output logic prm_isolate_req_o,
    input  logic prm_isolate_ack_i
);

  // Lifecycle
  logic                         isolated;
  logic                         run;
  logic                         run_start;
  logic                         job_start;
  logic                         job_exit;
  logic                         job_abort;
  logic                         end_seen_q;
  logic                         interp_flush;
  logic                         interp_run_flush;
  logic                         interp_ready;
  logic                         port_end;
  logic                         port_abort;
  cause_e                       port_abort_cause;
  logic                         cap_timeout;
  logic                         cap_idle;
  logic                         rsp_idle;
  verdict_e                     verdict;

  // Interpreter to port engine and response side
  logic                         step_valid;
  step_t                        step;
  logic                         step_ready;
  logic                         rec_valid;
  record_t                      rec;
  logic                         rec_ready;
  logic                         op_valid;
  rsp_op_t                      op;
  logic                         op_ready;
  logic                         pattern_release;
  poll_param_t                  poll_param;
  logic                         poll_taken;
  prpg_param_t                  prpg_param;
  logic                         prpg_taken;

  // Port engine to response side and capture sequencer
  logic                         beat_valid;
  beat_t                        beat;
  logic        [RSP_FREE_W-1:0] rsp_free;
  logic                         cap_start;
  logic        [           1:0] cap_pulses;
  logic        [           7:0] cap_spacing;
  logic                         cap_los;
  logic        [  WINDOW_W-1:0] cap_window;

  // Compare to MISR
  logic                         misr_taps_load;
  logic                         misr_seed_load;
  logic        [    MISR_W-1:0] misr_value;
  logic                         misr_step;
  logic        [    PORT_W-1:0] misr_data;
  logic        [    MISR_W-1:0] misr_sig;

  sgi_iso u_iso (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hs_timeout_i      (glob_cfg_i.hs_timeout),
      .self_test_i       (cfg_i.self_test),
      .admit_i           (admit_i),
      .dispatch_i        (dispatch_i),
      .missed_i          (missed_i),
      .host_abort_i      (host_abort_i),
      .first_fill_done_i (fetch_status_i.first_fill_done),
      .bus_error_i       (fetch_status_i.bus_error),
      .ecc_error_i       (fetch_status_i.ecc_error),
      .interp_ready_i    (interp_ready),
      .port_end_i        (port_end),
      .port_abort_i      (port_abort),
      .port_abort_cause_i(port_abort_cause),
      .cap_timeout_i     (cap_timeout),
      .cap_idle_i        (cap_idle),
      .rsp_idle_i        (rsp_idle),
      .verdict_i         (verdict),
      .log_pending_i     (log_status_i.pending),
      .log_truncated_i   (log_status_i.truncated),
      .prm_quiesce_req_o (prm_quiesce_req_o),
      .prm_quiesce_ack_i (prm_quiesce_ack_i),
      .prm_isolate_req_o (prm_isolate_req_o),
      .prm_isolate_ack_i (prm_isolate_ack_i),
      .state_o           (state_o),
      .isolated_o        (isolated),
      .wrstn_o           (wrstn_o),
      .run_o             (run),
      .run_start_o       (run_start),
      .job_start_o       (job_start),
      .job_exit_o        (job_exit),
      .abort_o           (job_abort),
      .drain_enter_o     (drain_enter_o),
      .job_end_o         (job_end_o),
      .cause_set_o       (cause_set_o)
  );

  // Keep the interpreter's queues after END: the response operations still
  // queued there belong to the job and DRAIN waits for them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_seen_q <= 1'b0;
    end else begin
      end_seen_q <= port_end;
    end
  end

  // Flush the interpreter as a pass ends too, so that a pass cut short never
  // posts its value to CRC_RESULT
  assign interp_run_flush        = job_exit && !end_seen_q;
  assign interp_flush            = interp_run_flush || verify_exit_i;

  assign job_start_o             = job_start;
  assign fetch_ctl_o.start       = job_start || verify_start_i;
  assign fetch_ctl_o.flush       = job_exit || verify_exit_i;
  assign fetch_ctl_o.run         = (state_o == CH_RUN);
  assign fetch_ctl_o.fill        = (state_o == CH_PREP) || (state_o == CH_ARMED);
  assign fetch_ctl_o.verify      = verify_i;
  assign fetch_ctl_o.decode_wait = (state_o == CH_PREP) && !interp_ready;

  // Report read errors and uncorrectable lines of the pass to the scheduler, which ends the job
  assign pass_error_o            = verify_i && fetch_status_i.bus_error;
  assign pass_ecc_error_o        = verify_i && fetch_status_i.ecc_error;

  sgi_interp u_interp (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start),
      .flush_i          (interp_flush),
      .run_flush_i      (interp_run_flush),
      .dispatch_i       (dispatch_i),
      .prog_base_i      (cfg_i.prog_base),
      .prog_len_i       (cfg_i.prog_len),
      .start_level_i    (cfg_i.start_level),
      .crc_en_i         (cfg_i.crc_en),
      .prog_crc_i       (cfg_i.prog_crc),
      .verify_i         (verify_i),
      .verify_start_i   (verify_start_i),
      .crc_done_o       (crc_done_o),
      .crc_match_o      (crc_match_o),
      .crc_value_o      (result_o.crc_result),
      .line_valid_i     (line_valid_i),
      .line_data_i      (line_data_i),
      .line_ready_o     (line_ready_o),
      .committed_i      (fetch_status_i.committed),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_ready_i     (step_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready),
      .pattern_release_o(pattern_release),
      .ready_o          (interp_ready),
      .pc_o             (result_o.pc),
      .poll_param_o     (poll_param),
      .poll_taken_i     (poll_taken),
      .prpg_param_o     (prpg_param),
      .prpg_taken_i     (prpg_taken)
  );

  sgi_wport u_wport (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start),
      .run_i            (run),
      .start_i          (run_start),
      .isolated_i       (isolated),
      .self_test_i      (cfg_i.self_test),
      .job_abort_i      (job_abort),
      .step_valid_i     (step_valid),
      .step_i           (step),
      .step_ready_o     (step_ready),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_ready_o      (rec_ready),
      .pattern_release_i(pattern_release),
      .poll_param_i     (poll_param),
      .poll_taken_o     (poll_taken),
      .rsp_free_i       (rsp_free),
      .prpg_param_i     (prpg_param),
      .prpg_taken_o     (prpg_taken),
      .prpg_state_o     (result_o.prpg),
      .wrck_o           (wrck_o),
      .selectwir_o      (selectwir_o),
      .shiftwr_o        (shiftwr_o),
      .capturewr_o      (capturewr_o),
      .updatewr_o       (updatewr_o),
      .wsi_o            (wsi_o),
      .wso_i            (wso_i),
      .wpi_o            (wpi_o),
      .wpo_i            (wpo_i),
      .dcmp_o           (dcmp_o),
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
      .bwait_count_o    (result_o.bwait_count),
      .poll_attempts_o  (result_o.poll_attempts),
      .poll_resp_o      (result_o.poll_resp),
      .hold_count_o     (result_o.hold_count)
  );

  sgi_capseq u_capseq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .isolated_i   (isolated),
      .run_i        (run),
      .self_test_i  (cfg_i.self_test),
      .start_i      (cap_start),
      .pulses_i     (cap_pulses),
      .spacing_i    (cap_spacing),
      .los_i        (cap_los),
      .window_i     (cap_window),
      .occ_req_o    (occ_req_o),
      .occ_ack_i    (occ_ack_i),
      .occ_pulses_o (occ_pulses_o),
      .occ_spacing_o(occ_spacing_o),
      .occ_los_o    (occ_los_o),
      .timeout_o    (cap_timeout),
      .idle_o       (cap_idle)
  );

  sgi_cmp #(
      .CHANNEL(CHANNEL)
  ) u_cmp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_start_i     (job_start),
      .mode_i          (cfg_i.mode),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .rsp_free_o      (rsp_free),
      .op_valid_i      (op_valid),
      .op_i            (op),
      .op_ready_o      (op_ready),
      .misr_taps_load_o(misr_taps_load),
      .misr_seed_load_o(misr_seed_load),
      .misr_value_o    (misr_value),
      .misr_step_o     (misr_step),
      .misr_data_o     (misr_data),
      .misr_sig_i      (misr_sig),
      .log_staged_i    (log_status_i.staged),
      .rec_valid_o     (rec_valid_o),
      .rec_o           (rec_o),
      .verdict_o       (verdict),
      .fail_count_o    (result_o.fail_count),
      .idle_o          (rsp_idle)
  );

  sgi_misr u_misr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .taps_load_i(misr_taps_load),
      .seed_load_i(misr_seed_load),
      .value_i    (misr_value),
      .step_i     (misr_step),
      .data_i     (misr_data),
      .sig_o      (misr_sig)
  );

  assign result_o.signature = misr_sig;

  // No strobe or decompressor control without an acknowledged isolation in the cycle before
  `SGI_ASSERT(
      strobe_isolated_a,
      (wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o || occ_req_o || (dcmp_o != '0)) |-> $past
      (prm_isolate_req_o && prm_isolate_ack_i))

  // Keep VERIFY off the wrapper and the power and reset manager
  `SGI_ASSERT(
      verify_quiet_a,
      verify_i |-> !(prm_quiesce_req_o || prm_isolate_req_o || wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o || occ_req_o || (dcmp_o != '0)))
  `SGI_ASSERT(verify_iso_idle_a, verify_i |-> (state_o == CH_IDLE))
  `SGI_ASSERT(verify_apart_a, !((verify_start_i || verify_exit_i) && (job_start || job_exit)))

  // Start and flush of the fetch meet only where a pass ends in its entry
  // cycle, which leaves the fetch with no class line until the next start
  `SGI_ASSERT(start_flush_pass_a,
              fetch_ctl_o.start && fetch_ctl_o.flush |-> verify_start_i && verify_exit_i)
  `SGI_ASSERT(entry_exit_idle_a,
              verify_start_i && verify_exit_i |=> (state_o == CH_IDLE) && !verify_i)

  // Keep a self-test job off the power and reset manager, the clock controller and the wrapper
  `SGI_ASSERT(
      self_test_quiet_a,
      cfg_i.self_test && (state_o != CH_IDLE) |-> !(prm_quiesce_req_o || prm_isolate_req_o || occ_req_o || wrck_o || selectwir_o || shiftwr_o || capturewr_o || updatewr_o || (dcmp_o != '0)))
  `SGI_ASSERT(self_test_wrstn_a, cfg_i.self_test && (state_o != CH_IDLE) |-> !wrstn_o)
  `SGI_ASSERT(self_test_no_timeout_a, cfg_i.self_test |-> !cap_timeout)

  // Decompressor control at rest outside RUN and from the first cycle of wrapper reset
  `SGI_ASSERT(dcmp_run_a, !run |-> (dcmp_o == '0))
  `SGI_ASSERT(dcmp_wrstn_a, !wrstn_o |-> (dcmp_o == '0))

  // Fill the record slots from slot 0
  for (genvar slot = 1; slot < STAGE_DEPTH; slot++) begin : g_slot
    `SGI_ASSERT(slot_order_a, rec_valid_o[slot] |-> rec_valid_o[slot-1])
  end

  // Check the queue count and the POLL hand-over
  `SGI_ASSERT(rsp_free_range_a, rsp_free <= RSP_FREE_W'(RSP_QUEUE_DEPTH))
  `SGI_ASSERT(poll_taken_pulse_a, poll_taken |=> !poll_taken)

`ifdef SGI_ASSERTIONS_ON
  // Count the sampled shift cycles of the steps taken and the beats of the job
  localparam int unsigned TallyW = COUNT_W + 16;

  logic [TallyW-1:0] sampled_q;
  logic [TallyW-1:0] beats_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sampled_q <= '0;
      beats_q   <= '0;
    end else if (job_start) begin
      sampled_q <= '0;
      beats_q   <= '0;
    end else begin
      if (step_valid && step_ready && (step.kind == STEP_SHIFT) && (step.respond || step.collect))
      begin
        sampled_q <= sampled_q + TallyW'(step.count);
      end
      if (beat_valid) begin
        beats_q <= beats_q + 1'b1;
      end
    end
  end

  // Accept beats only of sampled SHIFT cycles. The port engine takes its next
  // step early, so a beat sent by a POLL shows up once the beats outrun the
  // sampled cycles taken.
  `SGI_ASSERT(beat_sampled_a, beat_valid |-> (beat.respond || beat.collect))
  `SGI_ASSERT(beat_account_a, beat_valid |-> (beats_q < sampled_q))
`endif

endmodule
