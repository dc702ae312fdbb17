// Job scheduler

`include "sgi_assert.svh"

module sgi_sched
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Set-up from the register file, of which a few fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input glob_cfg_t                    glob_cfg_i,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                         budget_write_i,
    input logic      [NUM_CHANNELS-1:0] start_time_write_i,
    input logic      [NUM_CHANNELS-1:0] start_i,
    input logic      [NUM_CHANNELS-1:0] abort_i,

    // Channel lifecycle
    input chan_state_e [NUM_CHANNELS-1:0] iso_state_i,
    input logic        [NUM_CHANNELS-1:0] drain_enter_i,

    // Program check
    input  logic [NUM_CHANNELS-1:0] crc_done_i,
    input  logic [NUM_CHANNELS-1:0] crc_match_i,
    input  logic [NUM_CHANNELS-1:0] pass_error_i,
    input  logic [NUM_CHANNELS-1:0] pass_ecc_error_i,
    output logic [NUM_CHANNELS-1:0] in_verify_o,
    output logic [NUM_CHANNELS-1:0] verify_start_o,
    output logic [NUM_CHANNELS-1:0] verify_exit_o,

    output logic       [     TIMER_W-1:0]              timer_o,
    output logic       [    BUDGET_W-1:0]              admitted_o,
    output logic       [NUM_CHANNELS-1:0]              admit_o,
    output logic       [NUM_CHANNELS-1:0]              dispatch_o,
    output logic       [NUM_CHANNELS-1:0]              missed_o,
    output logic       [NUM_CHANNELS-1:0]              in_wait_o,
    output logic       [NUM_CHANNELS-1:0]              timed_clear_o,
    output logic       [NUM_CHANNELS-1:0][TIMER_W-1:0] start_time_o,
    output logic       [NUM_CHANNELS-1:0][COUNT_W-1:0] missed_count_o,
    output job_end_t   [NUM_CHANNELS-1:0]              end_o,
    output cause_vec_t [NUM_CHANNELS-1:0]              cause_set_o
);

  localparam int unsigned NumPairs = NUM_CHANNELS * (NUM_CHANNELS - 1) / 2;
  localparam int unsigned SumW = BUDGET_W + 1;

  // Timer
  logic [            31:0] timer_lo_q;
  logic [            31:0] timer_hi_q;
  logic [            32:0] timer_hi_inc_q;
  logic [            33:0] timer_hi_inc2_q;
  logic [            31:0] next_lo_q;
  logic                    lo_wrap_q;
  logic [            31:0] next_hi;

  // Waiting set
  logic [NUM_CHANNELS-1:0] in_wait_q;
  logic [NUM_CHANNELS-1:0] in_wait_d;
  logic [    NumPairs-1:0] order_q;
  logic [    NumPairs-1:0] order_d;
  logic [NUM_CHANNELS-1:0] head;
  logic [NUM_CHANNELS-1:0] enter;
  logic [NUM_CHANNELS-1:0] leave;
  logic [NUM_CHANNELS-1:0] abort_wait;
  logic [NUM_CHANNELS-1:0] miss_wait;
  logic [NUM_CHANNELS-1:0] drop;
  logic [NUM_CHANNELS-1:0] admit;
  logic [NUM_CHANNELS-1:0] fits;
  logic [NUM_CHANNELS-1:0] over;

  // Program check
  logic [NUM_CHANNELS-1:0] in_verify_q;
  logic [NUM_CHANNELS-1:0] verified_q;
  logic [NUM_CHANNELS-1:0] mismatch_q;
  logic [NUM_CHANNELS-1:0] verify_start_q;
  logic [NUM_CHANNELS-1:0] enter_verify;
  logic [NUM_CHANNELS-1:0] enter_wait;
  logic [NUM_CHANNELS-1:0] match;
  logic [NUM_CHANNELS-1:0] abort_verify;
  logic [NUM_CHANNELS-1:0] miss_verify;
  logic [NUM_CHANNELS-1:0] error_verify;
  logic [NUM_CHANNELS-1:0] ecc_verify;
  logic [NUM_CHANNELS-1:0] crc_error;
  logic [NUM_CHANNELS-1:0] fail_verify;
  logic [NUM_CHANNELS-1:0] pass_verify;

  // Power accounting
  logic [    BUDGET_W-1:0] admitted_q;
  logic [    BUDGET_W-1:0] admitted_d;
  logic [NUM_CHANNELS-1:0] held_q;
  logic [    WEIGHT_W-1:0] held_weight_q   [NUM_CHANNELS];
  logic [    WEIGHT_W-1:0] admit_weight;
  logic [    BUDGET_W-1:0] release_sum;

  // Start-time units
  logic [NUM_CHANNELS-1:0] idle;
  logic [NUM_CHANNELS-1:0] release_occ;
  logic [NUM_CHANNELS-1:0] entry;
  logic [NUM_CHANNELS-1:0] own_due;
  logic [NUM_CHANNELS-1:0] busy_missed;
  logic [NUM_CHANNELS-1:0] owned;
  logic [NUM_CHANNELS-1:0] lead_reached;

  // Index of pair (i, j), i < j, in the order vector
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * NUM_CHANNELS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Run the timer with short carry chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_lo_q      <= '0;
      timer_hi_q      <= '0;
      timer_hi_inc_q  <= 33'd1;
      timer_hi_inc2_q <= 34'd2;
      next_lo_q       <= 32'd1;
      lo_wrap_q       <= 1'b0;
    end else begin
      timer_lo_q <= next_lo_q;
      next_lo_q  <= next_lo_q + 32'd1;
      lo_wrap_q  <= (next_lo_q == '1);
      if (lo_wrap_q) begin
        timer_hi_q      <= timer_hi_inc_q[31:0];
        timer_hi_inc_q  <= timer_hi_inc_q + 33'd1;
        timer_hi_inc2_q <= timer_hi_inc2_q + 34'd1;
      end
    end
  end

  assign next_hi = lo_wrap_q ? timer_hi_inc_q[31:0] : timer_hi_q;
  assign timer_o = {timer_hi_q, timer_lo_q};

  // Per-channel start times
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_time
    assign idle[c] = !in_wait_q[c] && !in_verify_q[c] && (iso_state_i[c] == CH_IDLE);
    assign release_occ[c] = leave[c] || fail_verify[c] || drain_enter_i[c];

    sgi_sched_time u_time (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .timer_lo_i        (timer_lo_q),
        .timer_hi_i        (timer_hi_q),
        .timer_hi_inc_i    (timer_hi_inc_q),
        .timer_hi_inc2_i   (timer_hi_inc2_q),
        .next_lo_i         (next_lo_q),
        .next_hi_i         (next_hi),
        .prep_lead_i       (glob_cfg_i.prep_lead),
        .crc_en_i          (chan_cfg_i[c].crc_en),
        .verify_lead_i     (chan_cfg_i[c].verify_lead),
        .timed_en_i        (chan_cfg_i[c].timed_en),
        .periodic_i        (chan_cfg_i[c].periodic),
        .period_i          (chan_cfg_i[c].period),
        .start_time_i      (chan_cfg_i[c].start_time),
        .start_time_write_i(start_time_write_i[c]),
        .idle_i            (idle[c]),
        .iso_state_i       (iso_state_i[c]),
        .start_i           (start_i[c]),
        .abort_i           (abort_i[c]),
        .release_i         (release_occ[c]),
        .entry_o           (entry[c]),
        .own_due_o         (own_due[c]),
        .owned_o           (owned[c]),
        .lead_reached_o    (lead_reached[c]),
        .dispatch_o        (dispatch_o[c]),
        .missed_o          (missed_o[c]),
        .busy_missed_o     (busy_missed[c]),
        .timed_clear_o     (timed_clear_o[c]),
        .start_time_o      (start_time_o[c]),
        .missed_count_o    (missed_count_o[c])
    );
  end

  // Compare every pair of jobs on priority, then age
  logic [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] beats;

  for (genvar i = 0; i < NUM_CHANNELS; i++) begin : g_row
    for (genvar j = 0; j < NUM_CHANNELS; j++) begin : g_col
      if (i == j) begin : g_self
        assign beats[i][j] = 1'b1;
      end else begin : g_other
        logic older;
        if (i < j) begin : g_lower
          assign older = order_q[pair_index(i, j)];
        end else begin : g_upper
          assign older = !order_q[pair_index(j, i)];
        end
        assign beats[i][j] =
            (chan_cfg_i[i].priority_level > chan_cfg_i[j].priority_level) ||
            ((chan_cfg_i[i].priority_level == chan_cfg_i[j].priority_level) && older);
      end
    end

    // Head beats every other waiting job
    assign head[i] = in_wait_q[i] && ((beats[i] | ~in_wait_q) == '1);
  end

  // Resolve the waiting set: aborts, misses and drops come before admission
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      fits[c]       = (SumW'(admitted_q) + SumW'(chan_cfg_i[c].weight)) <= SumW'(glob_cfg_i.budget);
      over[c]       = SumW'(chan_cfg_i[c].weight) > SumW'(glob_cfg_i.budget);

      abort_wait[c] = in_wait_q[c] && abort_i[c];
      miss_wait[c]  = in_wait_q[c] && own_due[c] && !abort_i[c];
      drop[c]       = head[c] && !abort_i[c] && !own_due[c] && over[c];
      admit[c]      = head[c] && !abort_i[c] && !own_due[c] && !budget_write_i && fits[c];

      leave[c]      = abort_wait[c] || miss_wait[c] || drop[c];
      enter[c]      = start_i[c] || entry[c];
    end
  end

  // Resolve the program check: every exit wins over a match
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      abort_verify[c] = in_verify_q[c] && abort_i[c];
      miss_verify[c] = in_verify_q[c] && own_due[c];
      error_verify[c] = in_verify_q[c] && pass_error_i[c];
      ecc_verify[c] = in_verify_q[c] && pass_ecc_error_i[c];
      crc_error[c] = in_verify_q[c] && mismatch_q[c];
      fail_verify[c] = abort_verify[c] || miss_verify[c] || error_verify[c] || ecc_verify[c] ||
                       crc_error[c];

      match[c] = in_verify_q[c] && crc_done_i[c] && crc_match_i[c];
      pass_verify[c]  = (match[c] || verified_q[c]) && !fail_verify[c] &&
                        (!owned[c] || lead_reached[c]);

      enter_verify[c] = enter[c] && chan_cfg_i[c].crc_en;
      enter_wait[c] = (enter[c] && !chan_cfg_i[c].crc_en) || pass_verify[c];
    end
  end

  assign in_wait_d = (in_wait_q & ~leave & ~admit) | enter_wait;

  // Age new entries behind the set, same-cycle entries by channel number
  always_comb begin
    order_d = order_q;
    for (int unsigned i = 0; i < NUM_CHANNELS; i++) begin
      for (int unsigned j = i + 1; j < NUM_CHANNELS; j++) begin
        if (enter_wait[j]) begin
          order_d[pair_index(i, j)] = 1'b1;
        end else if (enter_wait[i]) begin
          order_d[pair_index(i, j)] = 1'b0;
        end
      end
    end
  end

  // Sum the weights admitted and released this cycle
  // Masked terms rather than muxed ones let synthesis build one adder tree.
  always_comb begin
    admit_weight = '0;
    release_sum  = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      admit_weight = admit_weight | (chan_cfg_i[c].weight & {WEIGHT_W{admit[c]}});
      release_sum  = release_sum +
                     BUDGET_W'(held_weight_q[c] & {WEIGHT_W{drain_enter_i[c] && held_q[c]}});
    end
  end

  assign admitted_d = admitted_q + BUDGET_W'(admit_weight) - release_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wait_q  <= '0;
      order_q    <= '0;
      admitted_q <= '0;
      held_q     <= '0;
    end else begin
      in_wait_q  <= in_wait_d;
      order_q    <= order_d;
      admitted_q <= admitted_d;
      held_q     <= (held_q & ~drain_enter_i) | admit;
    end
  end

  // Hold a checked job until its own lead, and post a mismatch a cycle after
  // the result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_verify_q    <= '0;
      verified_q     <= '0;
      mismatch_q     <= '0;
      verify_start_q <= '0;
    end else begin
      in_verify_q    <= (in_verify_q & ~fail_verify & ~pass_verify) | enter_verify;
      verified_q     <= (verified_q | match) & in_verify_q & ~fail_verify & ~pass_verify;
      mismatch_q     <= in_verify_q & crc_done_i & ~crc_match_i & ~fail_verify;
      verify_start_q <= enter_verify;
    end
  end

  // Keep each admitted weight for its release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        held_weight_q[c] <= '0;
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (admit[c]) begin
          held_weight_q[c] <= chan_cfg_i[c].weight;
        end
      end
    end
  end

  // Report jobs that leave the set without admission
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      end_o[c]         = '0;
      end_o[c].valid   = leave[c] || fail_verify[c];
      end_o[c].verdict = VERDICT_NONE;
      if (abort_wait[c] || abort_verify[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_HOST_ABORT;
      end else if (miss_wait[c] || miss_verify[c]) begin
        end_o[c].outcome = OUT_MISSED;
        end_o[c].cause   = CAUSE_START_MISSED;
      end else if (error_verify[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_BUS_ERROR;
      end else if (crc_error[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_CRC_ERROR;
      end else if (ecc_verify[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_ECC_ERROR;
      end else if (drop[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_WEIGHT_ERROR;
      end else begin
        end_o[c].outcome = OUT_NONE;
        end_o[c].cause   = CAUSE_DONE;
      end

      cause_set_o[c] = cause_vec_t'(busy_missed[c]) << CAUSE_START_MISSED;
    end
  end

  assign admitted_o = admitted_q;
  assign admit_o    = admit;
  assign in_wait_o  = in_wait_q;

  assign in_verify_o    = in_verify_q;
  assign verify_start_o = verify_start_q;
  assign verify_exit_o  = in_verify_q & (fail_verify | pass_verify);

  // Checks
  `SGI_ASSERT(admitted_in_budget_a, admitted_q <= glob_cfg_i.budget)
  `SGI_ASSERT(admit_onehot_a, $onehot0(admit))
  `SGI_ASSERT(no_admit_on_budget_write_a, budget_write_i |-> admit == '0)
  `SGI_ASSERT(head_onehot_a, $onehot0(head))
  `SGI_ASSERT(head_waits_a, (head & ~in_wait_q) == '0)
  `SGI_ASSERT(head_exists_a, (in_wait_q != '0) |-> (head != '0))
  `SGI_ASSERT(start_idle_a, (start_i & ~idle) == '0)
  `SGI_ASSERT(drain_held_a, (drain_enter_i & ~held_q) == '0)
  `SGI_ASSERT(no_budget_overflow_a,
              (SumW'(admitted_q) + SumW'(admit_weight)) <= SumW'(glob_cfg_i.budget))
  `SGI_ASSERT_KNOWN(admit_known_a, admit)
  `SGI_ASSERT_KNOWN(in_wait_known_a, in_wait_q)

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    `SGI_ASSERT(dispatch_armed_a, dispatch_o[c] |-> iso_state_i[c] == CH_ARMED)
    `SGI_ASSERT(wait_iso_idle_a, in_wait_q[c] |-> iso_state_i[c] == CH_IDLE)
    `SGI_ASSERT(held_active_a,
                held_q[c] |-> (iso_state_i[c] == CH_PREP) || (iso_state_i[c] == CH_ARMED) ||
                              (iso_state_i[c] == CH_RUN) || (iso_state_i[c] == CH_DRAIN))
    `SGI_ASSERT(held_to_drain_a, held_q[c] && (iso_state_i[c] == CH_DRAIN) |-> drain_enter_i[c])
    `SGI_ASSERT(end_from_wait_a, end_o[c].valid |-> in_wait_q[c] || in_verify_q[c])

    // A checked job holds no weight and meets no admission
    `SGI_ASSERT(verify_not_waiting_a, !(in_verify_q[c] && in_wait_q[c]))
    `SGI_ASSERT(verify_iso_idle_a, in_verify_q[c] |-> iso_state_i[c] == CH_IDLE)
    `SGI_ASSERT(verify_no_weight_a, in_verify_q[c] |-> !held_q[c])
    `SGI_ASSERT(verify_no_admit_a, in_verify_q[c] |-> !admit[c] && !head[c])
    `SGI_ASSERT(verify_start_first_a,
                verify_start_o[c] |-> in_verify_q[c] && $past(!in_verify_q[c]))
    `SGI_ASSERT(verified_in_verify_a, (verified_q[c] || mismatch_q[c]) |-> in_verify_q[c])

    // An uncorrectable line never reaches the CRC unit, so its pass cannot end with a result
    `SGI_ASSERT(ecc_error_no_result_a, in_verify_q[c] && pass_ecc_error_i[c] |-> !crc_done_i[c])
  end

  // Sum of held weights, for the proof
  logic [SumW-1:0] held_sum;
  always_comb begin
    held_sum = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (held_q[c]) begin
        held_sum = held_sum + SumW'(held_weight_q[c]);
      end
    end
  end

  `SGI_ASSERT(admitted_is_held_sum_a, SumW'(admitted_q) == held_sum)

`ifdef FORMAL
  // Budget bound and the facts that make it inductive
  always_comb begin
    if (rst_ni) begin
      budget_invariant_p : assert (admitted_q <= glob_cfg_i.budget);
      held_sum_p : assert (SumW'(admitted_q) == held_sum);
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_formal
    always_comb begin
      if (rst_ni) begin
        wait_iso_idle_p : assert (!in_wait_q[c] || (iso_state_i[c] == CH_IDLE));
        verify_iso_idle_p : assert (!in_verify_q[c] || (iso_state_i[c] == CH_IDLE));
        verify_not_waiting_p : assert (!(in_verify_q[c] && in_wait_q[c]));
        verified_in_verify_p : assert (!verified_q[c] || in_verify_q[c]);
        held_active_p :
        assert (!held_q[c] || (iso_state_i[c] == CH_PREP) || (iso_state_i[c] == CH_ARMED) ||
                (iso_state_i[c] == CH_RUN) || ((iso_state_i[c] == CH_DRAIN) && drain_enter_i[c]));
      end
    end
  end
`endif

endmodule
