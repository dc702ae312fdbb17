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

  // Power accounting
  logic [    BUDGET_W-1:0] admitted_q;
  logic [    BUDGET_W-1:0] admitted_d;
  logic [NUM_CHANNELS-1:0] held_q;
  logic [    WEIGHT_W-1:0] held_weight_q  [NUM_CHANNELS];
  logic [    WEIGHT_W-1:0] admit_weight;
  logic [    BUDGET_W-1:0] release_sum;

  // Start-time units
  logic [NUM_CHANNELS-1:0] idle;
  logic [NUM_CHANNELS-1:0] release_occ;
  logic [NUM_CHANNELS-1:0] entry;
  logic [NUM_CHANNELS-1:0] own_due;
  logic [NUM_CHANNELS-1:0] busy_missed;

  // Index of pair (i, j), i < j, in the order vector
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    return i * NUM_CHANNELS - (i * (i + 1)) / 2 + (j - i - 1);
  endfunction

  // Run the timer with short carry chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_lo_q     <= '0;
      timer_hi_q     <= '0;
      timer_hi_inc_q <= 33'd1;
      next_lo_q      <= 32'd1;
      lo_wrap_q      <= 1'b0;
    end else begin
      timer_lo_q <= next_lo_q;
      next_lo_q  <= next_lo_q + 32'd1;
      lo_wrap_q  <= (next_lo_q == '1);
      if (lo_wrap_q) begin
        timer_hi_q     <= timer_hi_inc_q[31:0];
        timer_hi_inc_q <= timer_hi_inc_q + 33'd1;
      end
    end
  end

  assign next_hi = lo_wrap_q ? timer_hi_inc_q[31:0] : timer_hi_q;
  assign timer_o = {timer_hi_q, timer_lo_q};

  // Per-channel start times
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_time
    assign idle[c]        = !in_wait_q[c] && (iso_state_i[c] == CH_IDLE);
    assign release_occ[c] = leave[c] || drain_enter_i[c];

    sgi_sched_time u_time (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .timer_lo_i        (timer_lo_q),
        .timer_hi_i        (timer_hi_q),
        .timer_hi_inc_i    (timer_hi_inc_q),
        .next_lo_i         (next_lo_q),
        .next_hi_i         (next_hi),
        .prep_lead_i       (glob_cfg_i.prep_lead),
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

  assign in_wait_d = (in_wait_q & ~leave & ~admit) | enter;

  // Age new entries behind the set, same-cycle entries by channel number
  always_comb begin
    order_d = order_q;
    for (int unsigned i = 0; i < NUM_CHANNELS; i++) begin
      for (int unsigned j = i + 1; j < NUM_CHANNELS; j++) begin
        if (enter[j]) begin
          order_d[pair_index(i, j)] = 1'b1;
        end else if (enter[i]) begin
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
      end_o[c].valid   = leave[c];
      end_o[c].verdict = VERDICT_NONE;
      if (abort_wait[c]) begin
        end_o[c].outcome = OUT_ABORTED;
        end_o[c].cause   = CAUSE_HOST_ABORT;
      end else if (miss_wait[c]) begin
        end_o[c].outcome = OUT_MISSED;
        end_o[c].cause   = CAUSE_START_MISSED;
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
    `SGI_ASSERT(end_from_wait_a, end_o[c].valid |-> in_wait_q[c])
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
  always @(posedge clk_i) begin
    if (rst_ni) begin
      budget_invariant_p : assert (admitted_q <= glob_cfg_i.budget);
      held_sum_p : assert (SumW'(admitted_q) == held_sum);
    end
  end
`endif

endmodule
