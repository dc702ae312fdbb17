// Power budget proof

module budget_harness
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Host
    input logic                  psel_i,
    input logic                  penable_i,
    input logic                  pwrite_i,
    input logic [APB_ADDR_W-1:0] paddr_i,
    input logic [APB_DATA_W-1:0] pwdata_i,
    input logic [           3:0] pstrb_i,

    // Free lifecycle events of each channel
    input logic [NUM_CHANNELS-1:0] armed_i,
    input logic [NUM_CHANNELS-1:0] exit_i,
    input logic [NUM_CHANNELS-1:0] drained_i,
    input logic [NUM_CHANNELS-1:0] released_i,

    // Free results of the program check
    input logic [NUM_CHANNELS-1:0] crc_done_i,
    input logic [NUM_CHANNELS-1:0] crc_match_i,
    input logic [NUM_CHANNELS-1:0] pass_error_i,
    input logic [NUM_CHANNELS-1:0] pass_ecc_error_i
);

  glob_cfg_t                                   glob_cfg;
  chan_cfg_t   [NUM_CHANNELS-1:0]              chan_cfg;
  logic                                        budget_write;
  logic        [NUM_CHANNELS-1:0]              start_time_write;
  logic        [NUM_CHANNELS-1:0]              host_start;
  logic        [NUM_CHANNELS-1:0]              host_abort;
  logic        [     TIMER_W-1:0]              timer;
  logic        [    BUDGET_W-1:0]              admitted;
  logic        [NUM_CHANNELS-1:0]              admit;
  logic        [NUM_CHANNELS-1:0]              dispatch;
  logic        [NUM_CHANNELS-1:0]              missed;
  logic        [NUM_CHANNELS-1:0]              in_wait;
  logic        [NUM_CHANNELS-1:0]              in_verify;
  logic        [NUM_CHANNELS-1:0]              verify_start;
  logic        [NUM_CHANNELS-1:0]              verify_exit;
  logic        [NUM_CHANNELS-1:0]              timed_clear;
  logic        [NUM_CHANNELS-1:0][TIMER_W-1:0] start_time_live;
  logic        [NUM_CHANNELS-1:0][COUNT_W-1:0] missed_count;
  job_end_t    [NUM_CHANNELS-1:0]              sched_end;
  cause_vec_t  [NUM_CHANNELS-1:0]              sched_cause;
  chan_state_e [NUM_CHANNELS-1:0]              iso_state;
  chan_state_e [NUM_CHANNELS-1:0]              chan_state;
  logic        [NUM_CHANNELS-1:0]              drain_enter;
  logic        [  APB_DATA_W-1:0]              prdata;
  logic                                        pready;
  logic                                        pslverr;
  logic                                        irq;

  sgi_regs u_regs (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .psel_i            (psel_i),
      .penable_i         (penable_i),
      .pwrite_i          (pwrite_i),
      .paddr_i           (paddr_i),
      .pwdata_i          (pwdata_i),
      .pstrb_i           (pstrb_i),
      .pprot_i           (3'b000),
      .prdata_o          (prdata),
      .pready_o          (pready),
      .pslverr_o         (pslverr),
      .irq_o             (irq),
      .glob_cfg_o        (glob_cfg),
      .chan_cfg_o        (chan_cfg),
      .budget_write_o    (budget_write),
      .start_time_write_o(start_time_write),
      .start_o           (host_start),
      .abort_o           (host_abort),
      .timer_i           (timer),
      .admitted_i        (admitted),
      .chan_state_i      (chan_state),
      .in_verify_i       (in_verify),
      .start_time_i      (start_time_live),
      .missed_count_i    (missed_count),
      .timed_clear_i     (timed_clear),
      .dispatch_i        (dispatch),
      .sched_end_i       (sched_end),
      .sched_cause_i     (sched_cause),
      .chan_end_i        ('0),
      .cause_set_i       ('0),
      .result_i          ('0),
      .log_status_i      ('0),
      .log_wptr_i        ('0),
      .log_error_i       (1'b0),
      .ecc_event_i         ('0),
      .ecc_inject_applied_i(1'b0),
      .ecc_corrected_i     ('0)
  );

  sgi_sched u_sched (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .glob_cfg_i        (glob_cfg),
      .chan_cfg_i        (chan_cfg),
      .budget_write_i    (budget_write),
      .start_time_write_i(start_time_write),
      .start_i           (host_start),
      .abort_i           (host_abort),
      .iso_state_i       (iso_state),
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
      .crc_done_i        (crc_done_i),
      .crc_match_i       (crc_match_i),
      .pass_error_i      (pass_error_i),
      .pass_ecc_error_i  (pass_ecc_error_i),
      .in_verify_o       (in_verify),
      .verify_start_o    (verify_start),
      .verify_exit_o     (verify_exit)
  );

  // Channel lifecycle as the isolation controller contract gives it, at free times
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    chan_state_e state_q;
    logic        drain_q;
    logic        leave;

    assign leave = exit_i[c] || missed[c] || host_abort[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q <= CH_IDLE;
        drain_q <= 1'b0;
      end else begin
        drain_q <= (state_q == CH_DRAIN);
        unique case (state_q)
          CH_IDLE: begin
            if (admit[c]) state_q <= CH_PREP;
          end
          CH_PREP: begin
            if (leave) state_q <= CH_DRAIN;
            else if (armed_i[c]) state_q <= CH_ARMED;
          end
          CH_ARMED: begin
            if (leave) state_q <= CH_DRAIN;
            else if (dispatch[c]) state_q <= CH_RUN;
          end
          CH_RUN: begin
            if (exit_i[c] || host_abort[c]) state_q <= CH_DRAIN;
          end
          CH_DRAIN: begin
            if (drained_i[c]) state_q <= CH_RELEASE;
          end
          default: begin
            if (released_i[c]) state_q <= CH_IDLE;
          end
        endcase
      end
    end

    // Weight goes back in the first cycle of DRAIN
    assign iso_state[c]   = state_q;
    assign drain_enter[c] = (state_q == CH_DRAIN) && !drain_q;
    assign chan_state[c]  = in_wait[c] ? CH_WAIT : state_q;
  end

  // Start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // Admitted weight never exceeds the budget
  always_comb begin
    if (rst_ni && !first_q) begin
      admitted_in_budget : assert (admitted <= glob_cfg.budget);
    end
  end

endmodule
