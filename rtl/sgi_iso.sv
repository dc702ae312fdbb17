// Isolation and abort controller

`include "sgi_assert.svh"

module sgi_iso
  import sgi_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic [23:0] hs_timeout_i,
    input logic        self_test_i,

    // Scheduler
    input logic admit_i,
    input logic dispatch_i,
    input logic missed_i,
    input logic host_abort_i,

    // Fetch and interpreter
    input logic first_fill_done_i,
    input logic bus_error_i,
    input logic ecc_error_i,
    input logic interp_ready_i,

    // Port engine and capture sequencer
    input logic   port_end_i,
    input logic   port_abort_i,
    input cause_e port_abort_cause_i,
    input logic   cap_timeout_i,
    input logic   cap_idle_i,

    // Response side and fail log
    input logic     rsp_idle_i,
    input verdict_e verdict_i,
    input logic     log_pending_i,
    input logic     log_truncated_i,

    // Power and reset manager
    output logic prm_quiesce_req_o,
    input  logic prm_quiesce_ack_i,
    output logic prm_isolate_req_o,
    input  logic prm_isolate_ack_i,

    // Lifecycle
    output chan_state_e state_o,
    output logic        isolated_o,
    output logic        wrstn_o,
    output logic        run_o,
    output logic        run_start_o,
    output logic        job_start_o,
    output logic        job_exit_o,
    output logic        abort_o,
    output logic        drain_enter_o,
    output job_end_t    job_end_o,
    output cause_vec_t  cause_set_o
);

  localparam int unsigned TIMEOUT_W = 24;

  // Lifecycle states
  typedef enum logic [2:0] {
    ISO_IDLE            = 3'd0,
    ISO_PREP            = 3'd1,
    ISO_ARMED           = 3'd2,
    ISO_RUN             = 3'd3,
    ISO_DRAIN           = 3'd4,
    ISO_RELEASE_ISOLATE = 3'd5,
    ISO_RELEASE_QUIESCE = 3'd6
  } iso_state_e;

  iso_state_e                  state_q;
  iso_state_e                  state_d;
  chan_state_e                 state_out_q;
  chan_state_e                 state_out_d;

  // Handshake bookkeeping
  logic                        quiesce_req_q;
  logic                        quiesce_req_d;
  logic                        quiesce_acked_q;
  logic                        quiesce_seen;
  logic                        quiesce_acked;
  logic                        quiesce_lost;
  logic                        quiesce_released;
  logic                        isolate_req_q;
  logic                        isolate_req_d;
  logic                        isolate_acked_q;
  logic                        isolate_seen;
  logic                        isolate_acked;
  logic                        isolate_lost;
  logic                        isolate_released;
  logic                        isolated_q;
  logic                        wrstn_q;

  // Wait timer
  logic        [TIMEOUT_W-1:0] wait_count_q;
  logic                        wait_expired;
  logic                        wait_load;
  logic                        release_posted_q;
  logic                        release_timeout;
  logic                        quiesce_timeout;
  logic                        isolate_timeout;

  // Exits
  logic                        live;
  logic                        admit;
  cause_vec_t                  abort_vec;
  logic                        abort;
  cause_e                      abort_cause;
  logic                        finish;
  logic                        job_exit;
  logic                        drain_ready;
  logic                        drain_ready_q;
  logic                        drain_done;
  logic                        release_done;

  // Results
  outcome_e                    outcome_q;
  cause_e                      cause_q;
  verdict_e                    verdict_q;
  logic                        end_valid_q;
  logic                        run_q;
  logic                        run_start_q;
  logic                        job_start_q;
  logic                        job_exit_q;
  logic                        release_post_q;

  // Log flags go to the register file with the job end, not through here
  logic                        unused_log_truncated;
  assign unused_log_truncated = log_truncated_i;

  assign live = (state_q == ISO_PREP) || (state_q == ISO_ARMED) || (state_q == ISO_RUN);
  assign admit = (state_q == ISO_IDLE) && admit_i;

  // Take an acknowledge seen under its request. The request rose only after a low
  // acknowledge, so a high one here has risen with or after it.
  assign quiesce_seen = quiesce_req_q && prm_quiesce_ack_i;
  assign isolate_seen = isolate_req_q && prm_isolate_ack_i;
  assign quiesce_acked = quiesce_acked_q || quiesce_seen;
  assign isolate_acked = isolate_acked_q || isolate_seen;

  // Detect lost isolation
  assign quiesce_lost = quiesce_req_q && quiesce_acked_q && !prm_quiesce_ack_i;
  assign isolate_lost = isolate_req_q && isolate_acked_q && !prm_isolate_ack_i;

  // Detect released requests
  assign quiesce_released = !quiesce_req_q && (!quiesce_acked_q || !prm_quiesce_ack_i);
  assign isolate_released = !isolate_req_q && (!isolate_acked_q || !prm_isolate_ack_i);

  // Time the PREP handshakes
  assign wait_expired = (wait_count_q == '0);
  assign quiesce_timeout = (state_q == ISO_PREP) && !self_test_i && !quiesce_acked_q
                           && wait_expired;
  assign isolate_timeout = (state_q == ISO_PREP) && quiesce_acked_q && !isolate_acked_q
                           && wait_expired;

  // Map a cause to its bit
  function automatic cause_vec_t cause_bit(cause_e cause);
    return cause_vec_t'(1) << cause;
  endfunction

  // Causes that the port engine raises
  function automatic logic port_cause(cause_e cause);
    return cause inside {CAUSE_ILLEGAL_INSTR, CAUSE_LENGTH_ERROR, CAUSE_UNDERRUN,
                         CAUSE_POLL_TIMEOUT, CAUSE_CRC_ERROR};
  endfunction

  // Collect abort causes
  always_comb begin
    abort_vec = '0;
    if (port_abort_i) begin
      abort_vec |= cause_bit(port_abort_cause_i);
    end
    if (host_abort_i) begin
      abort_vec |= cause_bit(CAUSE_HOST_ABORT);
    end
    if (missed_i) begin
      abort_vec |= cause_bit(CAUSE_START_MISSED);
    end
    if (bus_error_i) begin
      abort_vec |= cause_bit(CAUSE_BUS_ERROR);
    end
    if (ecc_error_i) begin
      abort_vec |= cause_bit(CAUSE_ECC_ERROR);
    end
    if (cap_timeout_i) begin
      abort_vec |= cause_bit(CAUSE_CAPTURE_TIMEOUT);
    end
    if (quiesce_timeout) begin
      abort_vec |= cause_bit(CAUSE_QUIESCE_TIMEOUT);
    end
    if (isolate_timeout) begin
      abort_vec |= cause_bit(CAUSE_ISOLATE_TIMEOUT);
    end
    if (quiesce_lost || isolate_lost) begin
      abort_vec |= cause_bit(CAUSE_ISOLATION_LOST);
    end
  end

  // Pick the lowest cause code of the cycle
  always_comb begin
    abort_cause = CAUSE_DONE;
    for (int i = NUM_CAUSES - 1; i > 0; i--) begin
      if (abort_vec[i]) begin
        abort_cause = cause_e'(i);
      end
    end
  end

  // Exit on an abort or END
  assign abort    = live && (abort_vec != '0);
  assign finish   = (state_q == ISO_RUN) && port_end_i;
  assign job_exit = abort || finish;

  // Leave DRAIN after two idle cycles. One idle cycle between two units' hand-overs must not
  // end DRAIN.
  assign drain_ready  = cap_idle_i && rsp_idle_i && !log_pending_i;
  assign drain_done   = (state_q == ISO_DRAIN) && drain_ready && drain_ready_q;
  assign release_done = (state_q == ISO_RELEASE_QUIESCE) && quiesce_released;

  // Step the lifecycle
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ISO_IDLE: begin
        if (admit_i) begin
          state_d = ISO_PREP;
        end
      end
      ISO_PREP: begin
        if (job_exit) begin
          state_d = ISO_DRAIN;
        end else if ((isolated_q || self_test_i) && first_fill_done_i && interp_ready_i) begin
          state_d = ISO_ARMED;
        end
      end
      ISO_ARMED: begin
        if (job_exit) begin
          state_d = ISO_DRAIN;
        end else if (dispatch_i) begin
          state_d = ISO_RUN;
        end
      end
      ISO_RUN: begin
        if (job_exit) begin
          state_d = ISO_DRAIN;
        end
      end
      // A self-test job has no request to drop, so its RELEASE is the one cycle of the
      // quiesce release. Checking the isolate request as well keeps the release order even if
      // the set-up bit were to change in mid-job.
      ISO_DRAIN: begin
        if (drain_done) begin
          state_d = (self_test_i && !isolate_req_q) ? ISO_RELEASE_QUIESCE : ISO_RELEASE_ISOLATE;
        end
      end
      ISO_RELEASE_ISOLATE: begin
        if (isolate_released) begin
          state_d = ISO_RELEASE_QUIESCE;
        end
      end
      ISO_RELEASE_QUIESCE: begin
        if (quiesce_released) begin
          state_d = ISO_IDLE;
        end
      end
      default: begin
        state_d = ISO_IDLE;
      end
    endcase
  end

  // Map to the channel states
  always_comb begin
    unique case (state_d)
      ISO_PREP:            state_out_d = CH_PREP;
      ISO_ARMED:           state_out_d = CH_ARMED;
      ISO_RUN:             state_out_d = CH_RUN;
      ISO_DRAIN:           state_out_d = CH_DRAIN;
      ISO_RELEASE_ISOLATE: state_out_d = CH_RELEASE;
      ISO_RELEASE_QUIESCE: state_out_d = CH_RELEASE;
      default:             state_out_d = CH_IDLE;
    endcase
  end

  // Raise and drop the quiesce request
  always_comb begin
    if (quiesce_req_q) begin
      quiesce_req_d = !(quiesce_acked && (((state_q == ISO_RELEASE_ISOLATE) && isolate_released)
                                          || (state_q == ISO_RELEASE_QUIESCE)));
    end else begin
      quiesce_req_d = (admit || ((state_q == ISO_PREP) && !job_exit)) && !self_test_i
                      && !prm_quiesce_ack_i;
    end
  end

  // Raise and drop the isolate request
  always_comb begin
    if (isolate_req_q) begin
      isolate_req_d = !(isolate_acked && (drain_done || (state_q == ISO_RELEASE_ISOLATE)));
    end else begin
      isolate_req_d = (state_q == ISO_PREP) && !job_exit && quiesce_acked && !prm_isolate_ack_i;
    end
  end

  // Start each wait with a fresh count
  assign wait_load = admit || job_exit || drain_done
                     || ((state_q == ISO_PREP) && quiesce_seen && !quiesce_acked_q)
                     || ((state_q == ISO_RELEASE_ISOLATE) && isolate_released);

  // Post RELEASE_TIMEOUT once per wait. The RELEASE cycle of a self-test job is no wait.
  assign release_timeout = ((state_q == ISO_DRAIN) || (((state_q == ISO_RELEASE_ISOLATE)
                            || (state_q == ISO_RELEASE_QUIESCE)) && !self_test_i))
                           && wait_expired && !release_posted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q     <= '0;
      release_posted_q <= 1'b0;
    end else begin
      if (wait_load) begin
        wait_count_q <= hs_timeout_i;
      end else if (!wait_expired) begin
        wait_count_q <= wait_count_q - 1'b1;
      end
      release_posted_q <= !wait_load && (release_posted_q || release_timeout);
    end
  end

  // Update lifecycle and handshake state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= ISO_IDLE;
      state_out_q     <= CH_IDLE;
      quiesce_req_q   <= 1'b0;
      quiesce_acked_q <= 1'b0;
      isolate_req_q   <= 1'b0;
      isolate_acked_q <= 1'b0;
      drain_ready_q   <= 1'b0;
    end else begin
      state_q         <= state_d;
      state_out_q     <= state_out_d;
      quiesce_req_q   <= quiesce_req_d;
      quiesce_acked_q <= !admit && quiesce_acked;
      isolate_req_q   <= isolate_req_d;
      isolate_acked_q <= !admit && isolate_acked;
      drain_ready_q   <= (state_q == ISO_DRAIN) && drain_ready;
    end
  end

  // Register isolation and wrapper reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolated_q <= 1'b0;
      wrstn_q    <= 1'b0;
    end else begin
      isolated_q <= isolate_req_q && prm_isolate_ack_i;
      wrstn_q    <= isolate_req_q && prm_isolate_ack_i && live && !job_exit;
    end
  end

  // Register pulses and run level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q          <= 1'b0;
      run_start_q    <= 1'b0;
      job_start_q    <= 1'b0;
      job_exit_q     <= 1'b0;
      release_post_q <= 1'b0;
    end else begin
      run_q          <= (state_d == ISO_RUN);
      run_start_q    <= (state_q == ISO_ARMED) && dispatch_i && !job_exit;
      job_start_q    <= admit;
      job_exit_q     <= job_exit;
      release_post_q <= release_timeout;
    end
  end

  // Record the outcome and report it. An abort in the cycle of END wins because it is tested
  // first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outcome_q   <= OUT_NONE;
      cause_q     <= CAUSE_DONE;
      verdict_q   <= VERDICT_NONE;
      end_valid_q <= 1'b0;
    end else begin
      if (abort) begin
        outcome_q <= (abort_cause == CAUSE_START_MISSED) ? OUT_MISSED : OUT_ABORTED;
        cause_q   <= abort_cause;
      end else if (finish) begin
        outcome_q <= OUT_DONE;
        cause_q   <= CAUSE_DONE;
      end
      if (release_done) begin
        verdict_q <= (outcome_q == OUT_DONE) ? verdict_i : VERDICT_NONE;
      end
      end_valid_q <= release_done;
    end
  end

  assign prm_quiesce_req_o = quiesce_req_q;
  assign prm_isolate_req_o = isolate_req_q;
  assign state_o           = state_out_q;
  // Strobe flops take this as their enable, so it must fall in the very
  // cycle a lost acknowledge is seen
  assign isolated_o        = isolated_q && isolate_req_q && prm_isolate_ack_i;
  assign wrstn_o           = wrstn_q;
  assign run_o             = run_q;
  assign run_start_o       = run_start_q;
  assign job_start_o       = job_start_q;
  assign job_exit_o        = job_exit_q;
  // The abort cycle itself, unregistered, so that the port engine clears its
  // decompressor control on the edge that ends it
  assign abort_o           = abort;
  assign drain_enter_o     = job_exit_q;

  always_comb begin
    job_end_o         = '0;
    job_end_o.valid   = end_valid_q;
    job_end_o.outcome = outcome_q;
    job_end_o.verdict = verdict_q;
    job_end_o.cause   = cause_q;
  end

  assign cause_set_o = release_post_q ? cause_bit(CAUSE_RELEASE_TIMEOUT) : '0;

  // Check inputs
  `SGI_ASSERT_KNOWN(sched_known_a, {admit_i, dispatch_i, missed_i, host_abort_i})
  `SGI_ASSERT_KNOWN(unit_known_a, {
                    bus_error_i, ecc_error_i, port_end_i, port_abort_i, cap_timeout_i})
  `SGI_ASSERT_KNOWN(ack_known_a, {prm_quiesce_ack_i, prm_isolate_ack_i})
  `SGI_ASSERT(admit_idle_a, admit_i |-> state_o == CH_IDLE)
  `SGI_ASSERT(admit_no_abort_a, admit_i |-> !host_abort_i)
  `SGI_ASSERT(dispatch_armed_a, dispatch_i |-> state_o == CH_ARMED)
  `SGI_ASSERT(missed_prep_armed_a, missed_i |-> state_o inside {CH_PREP, CH_ARMED})
  `SGI_ASSERT(port_cause_a, port_abort_i |-> port_cause(port_abort_cause_i))

  // Check the PRM handshakes
  `SGI_ASSERT(quiesce_rise_a, $rose(prm_quiesce_req_o) |-> $past(!prm_quiesce_ack_i))
  `SGI_ASSERT(isolate_rise_a, $rose(prm_isolate_req_o) |-> $past(!prm_isolate_ack_i))
  `SGI_ASSERT(quiesce_rise_prep_a, $rose(prm_quiesce_req_o) |-> state_o == CH_PREP)
  `SGI_ASSERT(isolate_rise_prep_a, $rose(prm_isolate_req_o) |-> state_o == CH_PREP)
  `SGI_ASSERT(isolate_after_quiesce_a, prm_isolate_req_o |-> prm_quiesce_req_o)
  `SGI_ASSERT(quiesce_fall_acked_a, $fell(prm_quiesce_req_o) |-> quiesce_acked_q)
  `SGI_ASSERT(isolate_fall_acked_a, $fell(prm_isolate_req_o) |-> isolate_acked_q)
  `SGI_ASSERT(quiesce_fall_release_a, $fell(prm_quiesce_req_o) |-> state_o == CH_RELEASE)
  `SGI_ASSERT(isolate_fall_release_a, $fell(prm_isolate_req_o) |-> state_o == CH_RELEASE)
  `SGI_ASSERT(quiesce_after_isolate_a, $fell(prm_quiesce_req_o) |-> !prm_isolate_req_o)
  `SGI_ASSERT(idle_no_request_a, state_o == CH_IDLE |-> !prm_quiesce_req_o && !prm_isolate_req_o)

  // Check isolation, wrapper reset and run
  `SGI_ASSERT(isolated_a, isolated_o |-> $past(prm_isolate_req_o && prm_isolate_ack_i))
  `SGI_ASSERT(wrstn_isolated_a, wrstn_o |-> $past(prm_isolate_req_o && prm_isolate_ack_i))
  `SGI_ASSERT(wrstn_state_a, wrstn_o |-> state_o inside {CH_PREP, CH_ARMED, CH_RUN})
  `SGI_ASSERT(run_state_a, run_o == (state_o == CH_RUN))
  `SGI_ASSERT(run_wrstn_a, run_o && !self_test_i |-> wrstn_o)
  `SGI_ASSERT(armed_wrstn_a, state_o == CH_ARMED && !self_test_i |-> wrstn_o)

  // Check that a self-test job holds its set-up, makes no PRM request, keeps the wrapper in
  // reset and releases in one cycle
  `SGI_ASSERT(self_test_stable_a, state_o != CH_IDLE |-> $stable(self_test_i))
  `SGI_ASSERT(
      self_test_quiet_a,
      self_test_i && state_o != CH_IDLE |-> !prm_quiesce_req_o && !prm_isolate_req_o && !wrstn_o && !isolated_o)
  `SGI_ASSERT(self_test_release_a, self_test_i && state_o == CH_RELEASE |=> state_o == CH_IDLE)
  `SGI_ASSERT(self_test_causes_a,
              self_test_i |-> !(quiesce_timeout || isolate_timeout || quiesce_lost || isolate_lost))

  // Check exits and state order
  `SGI_ASSERT(abort_latency_a, abort |=> state_o == CH_DRAIN && !wrstn_o && !run_o && job_exit_o)
  `SGI_ASSERT(exit_pulse_a, job_exit_o |-> state_o == CH_DRAIN && $past(state_o) != CH_DRAIN)
  `SGI_ASSERT(drain_entry_a, $rose(state_o == CH_DRAIN) |-> job_exit_o)
  `SGI_ASSERT(job_start_a, job_start_o == (state_o == CH_PREP && $past(state_o) == CH_IDLE))
  `SGI_ASSERT(run_start_a, run_start_o == (state_o == CH_RUN && $past(state_o) == CH_ARMED))
  `SGI_ASSERT(end_pulse_a, job_end_o.valid |-> state_o == CH_IDLE && $past(state_o) == CH_RELEASE)
  `SGI_ASSERT(
      end_verdict_a,
      job_end_o.valid && job_end_o.outcome != OUT_DONE |-> job_end_o.verdict == VERDICT_NONE)
  `SGI_ASSERT(idle_a, $past(state_o) == CH_IDLE |-> state_o inside {CH_IDLE, CH_PREP})
  `SGI_ASSERT(prep_a, $past(state_o) == CH_PREP |-> state_o inside {CH_PREP, CH_ARMED, CH_DRAIN})
  `SGI_ASSERT(armed_a, $past(state_o) == CH_ARMED |-> state_o inside {CH_ARMED, CH_RUN, CH_DRAIN})
  `SGI_ASSERT(run_a, $past(state_o) == CH_RUN |-> state_o inside {CH_RUN, CH_DRAIN})
  `SGI_ASSERT(drain_a, $past(state_o) == CH_DRAIN |-> state_o inside {CH_DRAIN, CH_RELEASE})
  `SGI_ASSERT(release_a, $past(state_o) == CH_RELEASE |-> state_o inside {CH_RELEASE, CH_IDLE})
  `SGI_ASSERT(cause_set_only_release_a, (cause_set_o & ~cause_bit(CAUSE_RELEASE_TIMEOUT)) == '0)

`ifdef FORMAL
  // Prove the isolation flop that gates the strobes
  logic formal_past_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      formal_past_valid_q <= 1'b0;
    end else begin
      formal_past_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && formal_past_valid_q) begin
      isolated_follows_ack_f :
      assert (!isolated_o || ($past(prm_isolate_req_o) && $past(prm_isolate_ack_i)));
      wrstn_isolated_f : assert (!wrstn_o || isolated_q);
    end
  end
`endif

endmodule
