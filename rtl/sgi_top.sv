// Sweetgum-IST top level

module sgi_top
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
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o,

    // AXI4 manager, read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI4 manager, read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    // AXI4 manager, write address
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,

    // AXI4 manager, write data
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,

    // AXI4 manager, write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i,

    // IEEE 1500 wrappers, one per channel
    output logic [NUM_CHANNELS-1:0]             wrck_o,
    output logic [NUM_CHANNELS-1:0]             wrstn_o,
    output logic [NUM_CHANNELS-1:0]             selectwir_o,
    output logic [NUM_CHANNELS-1:0]             shiftwr_o,
    output logic [NUM_CHANNELS-1:0]             capturewr_o,
    output logic [NUM_CHANNELS-1:0]             updatewr_o,
    output logic [NUM_CHANNELS-1:0]             wsi_o,
    input  logic [NUM_CHANNELS-1:0]             wso_i,
    output logic [NUM_CHANNELS-1:0][PORT_W-1:0] wpi_o,
    input  logic [NUM_CHANNELS-1:0][PORT_W-1:0] wpo_i,
    output logic [NUM_CHANNELS-1:0][DCMP_W-1:0] dcmp_o,

    // On-chip clock controller, one handshake per channel
    output logic [NUM_CHANNELS-1:0]      occ_req_o,
    input  logic [NUM_CHANNELS-1:0]      occ_ack_i,
    output logic [NUM_CHANNELS-1:0][1:0] occ_pulses_o,
    output logic [NUM_CHANNELS-1:0][7:0] occ_spacing_o,
    output logic [NUM_CHANNELS-1:0]      occ_los_o,

    // Power and reset manager, one pair of handshakes per channel
    output logic [NUM_CHANNELS-1:0] prm_quiesce_req_o,
    input  logic [NUM_CHANNELS-1:0] prm_quiesce_ack_i,
    output logic [NUM_CHANNELS-1:0] prm_isolate_req_o,
    input  logic [NUM_CHANNELS-1:0] prm_isolate_ack_i
);

  logic                                              rst_n;

  glob_cfg_t                                         glob_cfg;
  chan_cfg_t     [NUM_CHANNELS-1:0]                  chan_cfg;
  logic                                              budget_write;
  logic          [NUM_CHANNELS-1:0]                  start_time_write;
  logic          [NUM_CHANNELS-1:0]                  host_start;
  logic          [NUM_CHANNELS-1:0]                  host_abort;

  logic          [     TIMER_W-1:0]                  timer;
  logic          [    BUDGET_W-1:0]                  admitted;
  logic          [NUM_CHANNELS-1:0]                  admit;
  logic          [NUM_CHANNELS-1:0]                  dispatch;
  logic          [NUM_CHANNELS-1:0]                  missed;
  logic          [NUM_CHANNELS-1:0]                  in_wait;
  logic          [NUM_CHANNELS-1:0]                  in_verify;
  logic          [NUM_CHANNELS-1:0]                  verify_start;
  logic          [NUM_CHANNELS-1:0]                  verify_exit;
  logic          [NUM_CHANNELS-1:0]                  crc_done;
  logic          [NUM_CHANNELS-1:0]                  crc_match;
  logic          [NUM_CHANNELS-1:0]                  pass_error;
  logic          [NUM_CHANNELS-1:0]                  pass_ecc_error;
  logic          [NUM_CHANNELS-1:0]                  timed_clear;
  logic          [NUM_CHANNELS-1:0][    TIMER_W-1:0] start_time_live;
  logic          [NUM_CHANNELS-1:0][    COUNT_W-1:0] missed_count;
  job_end_t      [NUM_CHANNELS-1:0]                  sched_end;
  cause_vec_t    [NUM_CHANNELS-1:0]                  sched_cause;

  chan_state_e   [NUM_CHANNELS-1:0]                  iso_state;
  chan_state_e   [NUM_CHANNELS-1:0]                  chan_state;
  chan_state_e   [NUM_CHANNELS-1:0]                  sched_state;
  logic          [NUM_CHANNELS-1:0]                  drain_enter;
  logic          [NUM_CHANNELS-1:0]                  job_start;
  job_end_t      [NUM_CHANNELS-1:0]                  chan_end;
  cause_vec_t    [NUM_CHANNELS-1:0]                  cause_set;
  chan_result_t  [NUM_CHANNELS-1:0]                  result;

  fetch_ctl_t    [NUM_CHANNELS-1:0]                  fetch_ctl;
  fetch_status_t [NUM_CHANNELS-1:0]                  fetch_status;
  logic          [NUM_CHANNELS-1:0]                  line_valid;
  logic          [NUM_CHANNELS-1:0][ AXI_DATA_W-1:0] line_data;
  logic          [NUM_CHANNELS-1:0]                  line_ready;
  logic          [NUM_CHANNELS-1:0]                  ecc_corrected;
  ecc_event_t    [   NUM_BANKS-1:0]                  ecc_event;
  logic                                              ecc_inject_applied;

  logic          [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec_valid;
  fail_rec_t     [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec;
  log_status_t   [NUM_CHANNELS-1:0]                  log_status;
  logic          [            31:0]                  log_wptr;
  logic                                              log_error;

  // Reset release
  sgi_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Host target
  sgi_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .glob_cfg_o          (glob_cfg),
      .chan_cfg_o          (chan_cfg),
      .budget_write_o      (budget_write),
      .start_time_write_o  (start_time_write),
      .start_o             (host_start),
      .abort_o             (host_abort),
      .timer_i             (timer),
      .admitted_i          (admitted),
      .chan_state_i        (chan_state),
      .in_verify_i         (in_verify),
      .start_time_i        (start_time_live),
      .missed_count_i      (missed_count),
      .timed_clear_i       (timed_clear),
      .dispatch_i          (dispatch),
      .sched_end_i         (sched_end),
      .sched_cause_i       (sched_cause),
      .chan_end_i          (chan_end),
      .cause_set_i         (cause_set),
      .result_i            (result),
      .log_status_i        (log_status),
      .log_wptr_i          (log_wptr),
      .log_error_i         (log_error),
      .ecc_event_i         (ecc_event),
      .ecc_inject_applied_i(ecc_inject_applied),
      .ecc_corrected_i     (ecc_corrected)
  );

  // Job scheduler
  sgi_sched u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .glob_cfg_i        (glob_cfg),
      .chan_cfg_i        (chan_cfg),
      .budget_write_i    (budget_write),
      .start_time_write_i(start_time_write),
      .start_i           (host_start),
      .abort_i           (host_abort),
      .iso_state_i       (sched_state),
      .drain_enter_i     (drain_enter),
      .timer_o           (timer),
      .admitted_o        (admitted),
      .admit_o           (admit),
      .dispatch_o        (dispatch),
      .missed_o          (missed),
      .in_wait_o         (in_wait),
      .timed_clear_o     (timed_clear),
      .start_time_o      (start_time_live),
      .missed_count_o    (missed_count),
      .end_o             (sched_end),
      .cause_set_o       (sched_cause),
      .crc_done_i        (crc_done),
      .crc_match_i       (crc_match),
      .pass_error_i      (pass_error),
      .pass_ecc_error_i  (pass_ecc_error),
      .in_verify_o       (in_verify),
      .verify_start_o    (verify_start),
      .verify_exit_o     (verify_exit)
  );

  // Fetch path
  sgi_fetch u_fetch (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .chan_cfg_i          (chan_cfg),
      .ctl_i               (fetch_ctl),
      .status_o            (fetch_status),
      .ecc_inject_i        (glob_cfg.ecc_inject),
      .ecc_inject_applied_o(ecc_inject_applied),
      .ecc_event_o         (ecc_event),
      .line_valid_o        (line_valid),
      .line_data_o         (line_data),
      .line_ready_i        (line_ready),
      .m_axi_arvalid_o     (m_axi_arvalid_o),
      .m_axi_arready_i     (m_axi_arready_i),
      .m_axi_arid_o        (m_axi_arid_o),
      .m_axi_araddr_o      (m_axi_araddr_o),
      .m_axi_arlen_o       (m_axi_arlen_o),
      .m_axi_arsize_o      (m_axi_arsize_o),
      .m_axi_arburst_o     (m_axi_arburst_o),
      .m_axi_arcache_o     (m_axi_arcache_o),
      .m_axi_arprot_o      (m_axi_arprot_o),
      .m_axi_rvalid_i      (m_axi_rvalid_i),
      .m_axi_rready_o      (m_axi_rready_o),
      .m_axi_rid_i         (m_axi_rid_i),
      .m_axi_rdata_i       (m_axi_rdata_i),
      .m_axi_rresp_i       (m_axi_rresp_i),
      .m_axi_rlast_i       (m_axi_rlast_i)
  );

  // Channels
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    // Show IDLE only once the outcome is posted, so that STATUS never reads
    // IDLE without it and no start meets the posting.
    assign sched_state[c] = chan_end[c].valid ? CH_RELEASE : iso_state[c];
    assign chan_state[c] = in_wait[c] ? CH_WAIT : sched_state[c];
    assign ecc_corrected[c] = fetch_status[c].ecc_corrected;

    sgi_chan #(
        .CHANNEL(c)
    ) u_chan (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .cfg_i            (chan_cfg[c]),
        .glob_cfg_i       (glob_cfg),
        .admit_i          (admit[c]),
        .dispatch_i       (dispatch[c]),
        .missed_i         (missed[c]),
        .host_abort_i     (host_abort[c]),
        .state_o          (iso_state[c]),
        .drain_enter_o    (drain_enter[c]),
        .verify_i         (in_verify[c]),
        .verify_start_i   (verify_start[c]),
        .verify_exit_i    (verify_exit[c]),
        .crc_done_o       (crc_done[c]),
        .crc_match_o      (crc_match[c]),
        .pass_error_o     (pass_error[c]),
        .pass_ecc_error_o (pass_ecc_error[c]),
        .fetch_ctl_o      (fetch_ctl[c]),
        .fetch_status_i   (fetch_status[c]),
        .line_valid_i     (line_valid[c]),
        .line_data_i      (line_data[c]),
        .line_ready_o     (line_ready[c]),
        .rec_valid_o      (rec_valid[c]),
        .rec_o            (rec[c]),
        .log_status_i     (log_status[c]),
        .result_o         (result[c]),
        .job_end_o        (chan_end[c]),
        .cause_set_o      (cause_set[c]),
        .job_start_o      (job_start[c]),
        .wrck_o           (wrck_o[c]),
        .wrstn_o          (wrstn_o[c]),
        .selectwir_o      (selectwir_o[c]),
        .shiftwr_o        (shiftwr_o[c]),
        .capturewr_o      (capturewr_o[c]),
        .updatewr_o       (updatewr_o[c]),
        .wsi_o            (wsi_o[c]),
        .wso_i            (wso_i[c]),
        .wpi_o            (wpi_o[c]),
        .wpo_i            (wpo_i[c]),
        .dcmp_o           (dcmp_o[c]),
        .occ_req_o        (occ_req_o[c]),
        .occ_ack_i        (occ_ack_i[c]),
        .occ_pulses_o     (occ_pulses_o[c]),
        .occ_spacing_o    (occ_spacing_o[c]),
        .occ_los_o        (occ_los_o[c]),
        .prm_quiesce_req_o(prm_quiesce_req_o[c]),
        .prm_quiesce_ack_i(prm_quiesce_ack_i[c]),
        .prm_isolate_req_o(prm_isolate_req_o[c]),
        .prm_isolate_ack_i(prm_isolate_ack_i[c])
    );
  end

  // Fail log
  sgi_faillog u_faillog (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .glob_cfg_i     (glob_cfg),
      .chan_cfg_i     (chan_cfg),
      .job_start_i    (job_start),
      .rec_valid_i    (rec_valid),
      .rec_i          (rec),
      .log_status_o   (log_status),
      .wptr_o         (log_wptr),
      .error_o        (log_error),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

endmodule
