// Channel reset from unknown state

module tb_sgi_chan_gate;
  import sgi_pkg::*;

  localparam int ClkPeriod = 10;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 64;

  logic                            clk;
  logic                            rst_n;

  chan_cfg_t                       cfg;
  glob_cfg_t                       glob_cfg;
  logic                            admit;
  logic                            dispatch;
  logic                            missed;
  logic                            host_abort;
  logic          [            2:0] state;
  logic                            drain_enter;
  logic                            verify;
  logic                            verify_start;
  logic                            verify_exit;
  logic                            crc_done;
  logic                            crc_match;
  logic                            pass_error;
  logic                            pass_ecc_error;

  fetch_ctl_t                      fetch_ctl;
  fetch_status_t                   fetch_status;
  logic                            line_valid;
  logic          [ AXI_DATA_W-1:0] line_data;
  logic                            line_ready;

  logic          [STAGE_DEPTH-1:0] rec_valid;
  fail_rec_t     [STAGE_DEPTH-1:0] rec;
  log_status_t                     log_status;

  chan_result_t                    result;
  job_end_t                        job_end;
  cause_vec_t                      cause_set;
  logic                            job_start;

  logic                            wrck;
  logic                            wrstn;
  logic                            selectwir;
  logic                            shiftwr;
  logic                            capturewr;
  logic                            updatewr;
  logic                            wsi;
  logic                            wso;
  logic          [     PORT_W-1:0] wpi;
  logic          [     PORT_W-1:0] wpo;
  logic          [     DCMP_W-1:0] dcmp;

  logic                            occ_req;
  logic                            occ_ack;
  logic          [            1:0] occ_pulses;
  logic          [            7:0] occ_spacing;
  logic                            occ_los;
  logic                            quiesce_req;
  logic                            quiesce_ack;
  logic                            isolate_req;
  logic                            isolate_ack;

  int                              errors;
  int                              checks;

  sgi_chan dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .cfg_i            (cfg),
      .glob_cfg_i       (glob_cfg),
      .admit_i          (admit),
      .dispatch_i       (dispatch),
      .missed_i         (missed),
      .host_abort_i     (host_abort),
      .state_o          (state),
      .drain_enter_o    (drain_enter),
      .verify_i         (verify),
      .verify_start_i   (verify_start),
      .verify_exit_i    (verify_exit),
      .crc_done_o       (crc_done),
      .crc_match_o      (crc_match),
      .pass_error_o     (pass_error),
      .pass_ecc_error_o (pass_ecc_error),
      .fetch_ctl_o      (fetch_ctl),
      .fetch_status_i   (fetch_status),
      .line_valid_i     (line_valid),
      .line_data_i      (line_data),
      .line_ready_o     (line_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .log_status_i     (log_status),
      .result_o         (result),
      .job_end_o        (job_end),
      .cause_set_o      (cause_set),
      .job_start_o      (job_start),
      .wrck_o           (wrck),
      .wrstn_o          (wrstn),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso),
      .wpi_o            (wpi),
      .wpo_i            (wpo),
      .dcmp_o           (dcmp),
      .occ_req_o        (occ_req),
      .occ_ack_i        (occ_ack),
      .occ_pulses_o     (occ_pulses),
      .occ_spacing_o    (occ_spacing),
      .occ_los_o        (occ_los),
      .prm_quiesce_req_o(quiesce_req),
      .prm_quiesce_ack_i(quiesce_ack),
      .prm_isolate_req_o(isolate_req),
      .prm_isolate_ack_i(isolate_ack)
  );

  `include "gate_checks.svh"

  // Fail on an output that does not hold its reset value in reset
  task automatic check_reset_value(string name, logic [63:0] value, logic [63:0] expected);
    checks++;
    if (value !== expected) begin
      errors++;
      $error("gate: %s is %0b in reset, expected %0b", name, value, expected);
    end
  endtask

  // Check every control output
  task automatic check_controls();
    check_control("state_o", 64'(state));
    check_control("drain_enter_o", 64'(drain_enter));
    check_control("crc_done_o", 64'(crc_done));
    check_control("pass_error_o", 64'(pass_error));
    check_control("pass_ecc_error_o", 64'(pass_ecc_error));
    check_control("fetch_ctl_o", 64'(fetch_ctl));
    check_control("line_ready_o", 64'(line_ready));
    check_control("rec_valid_o", 64'(rec_valid));
    check_control("job_end_o.valid", 64'(job_end.valid));
    check_control("cause_set_o", 64'(cause_set));
    check_control("job_start_o", 64'(job_start));
    check_control("wrck_o", 64'(wrck));
    check_control("wrstn_o", 64'(wrstn));
    check_control("selectwir_o", 64'(selectwir));
    check_control("shiftwr_o", 64'(shiftwr));
    check_control("capturewr_o", 64'(capturewr));
    check_control("updatewr_o", 64'(updatewr));
    check_control("dcmp_o", 64'(dcmp));
    check_control("occ_req_o", 64'(occ_req));
    check_control("prm_quiesce_req_o", 64'(quiesce_req));
    check_control("prm_isolate_req_o", 64'(isolate_req));
  endtask

  // Count unknown bits of the outputs that are read only beside a valid or a strobe
  function automatic int unknown_data_bits();
    logic [$bits(rec)+$bits(result)+$bits(job_end)+PORT_W+12-1:0] data;
    int count;
    data  = {rec, result, job_end, wsi, wpi, occ_pulses, occ_spacing, occ_los};
    count = 0;
    foreach (data[i]) if ($isunknown(data[i])) count++;
    return count;
  endfunction

  initial begin
    // Hold every input idle and the reset asserted from time 0
    rst_n        = 1'b0;
    cfg          = '0;
    glob_cfg     = '0;
    admit        = 1'b0;
    dispatch     = 1'b0;
    missed       = 1'b0;
    host_abort   = 1'b0;
    verify       = 1'b0;
    verify_start = 1'b0;
    verify_exit  = 1'b0;
    fetch_status = '0;
    line_valid   = 1'b0;
    line_data    = '0;
    log_status   = '0;
    wso          = 1'b0;
    wpo          = '0;
    occ_ack      = 1'b0;
    quiesce_ack  = 1'b0;
    isolate_ack  = 1'b0;
    errors       = 0;
    checks       = 0;
    $display("gate: reset asserted, every register starts unknown");

    // Check the outputs in reset: idle, wrapper reset asserted, no request
    repeat (ResetCycles) @(negedge clk);
    check_controls();
    check_reset_value("state_o", 64'(state), 64'(CH_IDLE));
    check_reset_value("wrstn_o", 64'(wrstn), 64'(1'b0));
    check_reset_value("rec_valid_o", 64'(rec_valid), 64'(1'b0));
    check_reset_value("occ_req_o", 64'(occ_req), 64'(1'b0));
    check_reset_value("prm_quiesce_req_o", 64'(quiesce_req), 64'(1'b0));
    check_reset_value("prm_isolate_req_o", 64'(isolate_req), 64'(1'b0));
    $display("gate: %0d unknown or wrong control values in reset", errors);

    release_and_check();
  end
endmodule
