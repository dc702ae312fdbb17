// Stimulus order checker

`include "sgi_assert.svh"

module sgi_order_check
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control
    input logic job_start_i,
    input logic run_i,
    input logic isolated_i,

    // Steps and shift records as the port engine takes them
    input logic    step_valid_i,
    input step_t   step_i,
    input logic    step_ready_o,
    input logic    rec_valid_i,
    input record_t rec_i,
    input logic    rec_ready_o,

    // Wrapper and capture outputs
    input logic              wrck_o,
    input logic              shiftwr_o,
    input logic              wsi_o,
    input logic [PORT_W-1:0] wpi_o,
    input logic              cap_start_o,
    input logic              cap_los_o,
    input logic              end_o,

    // Output cycle of a POLL, whose shift periods drive the fill
    input logic poll_out_i,

    // PRPG register as the port engine takes it
    input prpg_param_t prpg_param_i,
    input logic        prpg_taken_o
);

  `include "prpg_lanes.svh"

  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  // A step that takes records: a SHIFT, or an at-speed capture with LOS
  typedef struct packed {
    logic                     los;
    logic                     prpg;
    logic                     parallel;
    logic [WIDTH_W-1:0]       width;
    logic [SHIFT_COUNT_W-1:0] left;
  } taker_t;

  // Points where a record reaches the chain
  logic wrck_q;
  logic los_next_q;
  logic run_q;
  logic shift_point;
  logic los_point;
  logic point;
  logic due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrck_q     <= 1'b0;
      los_next_q <= 1'b0;
      run_q      <= 1'b0;
    end else begin
      wrck_q     <= wrck_o;
      los_next_q <= cap_start_o && cap_los_o;
      run_q      <= run_i;
    end
  end

  assign shift_point = wrck_o && !wrck_q && shiftwr_o && !poll_out_i;
  assign los_point   = los_next_q && run_q;
  assign point       = shift_point || los_point;

  // Stop judging a job once it runs without isolation, because its strobes are
  // then gated while the port engine still takes records, and it is aborted.
  logic lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= 1'b0;
    end else if (job_start_i) begin
      lost_q <= 1'b0;
    end else if (run_i && !isolated_i) begin
      lost_q <= 1'b1;
    end
  end

  assign due = point && !lost_q;

  // Steps and records taken and not yet at a point
  taker_t              taker_q       [DEPTH];
  logic   [ PTR_W-1:0] taker_head_q;
  logic   [ PTR_W-1:0] taker_tail_q;
  logic   [FILL_W-1:0] taker_count_q;
  logic   [PORT_W-1:0] stim_q        [DEPTH];
  logic   [ PTR_W-1:0] stim_head_q;
  logic   [ PTR_W-1:0] stim_tail_q;
  logic   [FILL_W-1:0] stim_count_q;

  logic                taker_push;
  taker_t              taker_new;
  logic                taker_pop;
  logic                stim_push;
  logic                stim_pop;
  logic                have_taker;
  logic                have_stim;
  taker_t              taker;
  logic   [PORT_W-1:0] stim;
  logic   [PORT_W-1:0] lanes;

  assign have_taker = (taker_count_q != '0);
  assign have_stim  = (stim_count_q != '0);
  assign taker      = taker_q[taker_head_q];
  assign stim       = stim_q[stim_head_q];
  assign lanes      = ~({PORT_W{1'b1}} << taker.width);

  always_comb begin
    taker_new          = '0;
    taker_new.los      = (step_i.kind == STEP_ATSPEED);
    taker_new.prpg     = step_i.prpg && (step_i.kind == STEP_SHIFT);
    taker_new.parallel = step_i.port.parallel;
    taker_new.width    = step_i.port.width;
    taker_new.left     = (step_i.kind == STEP_SHIFT) ? step_i.count : SHIFT_COUNT_W'(1);
  end

  // A full queue takes nothing more, and its bound assertion has already failed
  assign taker_push = step_valid_i && step_ready_o && (taker_count_q != FILL_W'(DEPTH))
                   && ((step_i.kind == STEP_SHIFT) || ((step_i.kind == STEP_ATSPEED) && step_i.los));
  assign taker_pop = point && have_taker && (taker.left == SHIFT_COUNT_W'(1));
  assign stim_push = rec_valid_i && rec_ready_o && (stim_count_q != FILL_W'(DEPTH));
  assign stim_pop = point && have_stim;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taker_head_q  <= '0;
      taker_tail_q  <= '0;
      taker_count_q <= '0;
      stim_head_q   <= '0;
      stim_tail_q   <= '0;
      stim_count_q  <= '0;
    end else if (job_start_i) begin
      taker_head_q  <= '0;
      taker_tail_q  <= '0;
      taker_count_q <= '0;
      stim_head_q   <= '0;
      stim_tail_q   <= '0;
      stim_count_q  <= '0;
    end else begin
      if (taker_push) begin
        taker_tail_q <= taker_tail_q + 1'b1;
      end
      if (taker_pop) begin
        taker_head_q <= taker_head_q + 1'b1;
      end
      taker_count_q <= taker_count_q + FILL_W'(taker_push) - FILL_W'(taker_pop);

      if (stim_push) begin
        stim_tail_q <= stim_tail_q + 1'b1;
      end
      if (stim_pop) begin
        stim_head_q <= stim_head_q + 1'b1;
      end
      stim_count_q <= stim_count_q + FILL_W'(stim_push) - FILL_W'(stim_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (point && have_taker && !taker_pop) begin
      taker_q[taker_head_q].left <= taker.left - 1'b1;
    end
    if (taker_push) begin
      taker_q[taker_tail_q] <= taker_new;
    end
    if (stim_push) begin
      stim_q[stim_tail_q] <= rec_i.stim;
    end
  end

  // Follow the PRPG sequence: loaded where the register is taken, stepped at
  // each point of a PRPG SHIFT, so that each state is used once and in order
  logic [PRPG_W-1:0] prpg_taps_q;
  logic [PRPG_W-1:0] prpg_state_q;
  logic [PORT_W-1:0] prpg_stim;
  logic              prpg_point;

  assign prpg_point = due && have_taker && taker.prpg;
  assign prpg_stim  = PORT_W'(prpg_lanes(prpg_state_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_taps_q  <= '0;
      prpg_state_q <= '0;
    end else if (job_start_i) begin
      prpg_taps_q  <= '0;
      prpg_state_q <= '0;
    end else if (prpg_taken_o) begin
      prpg_taps_q  <= prpg_param_i.taps;
      prpg_state_q <= prpg_param_i.seed;
    end else if (prpg_point) begin
      prpg_state_q <= prpg_next(prpg_state_q, prpg_taps_q);
    end
  end

  // Every point uses a step and a record taken before it, and few wait
  `SGI_ASSERT(point_has_step_a, due |-> have_taker)
  `SGI_ASSERT(point_has_record_a, due |-> have_stim)
  `SGI_ASSERT(records_bounded_a, !lost_q |-> stim_count_q <= FILL_W'(2))
  `SGI_ASSERT(steps_bounded_a, !lost_q |-> taker_count_q < FILL_W'(DEPTH))

  // Each point is of the kind its step asks for
  `SGI_ASSERT(point_kind_a,
              due && have_taker |-> !(shift_point && los_point) && (los_point == taker.los))
  `SGI_ASSERT(launch_shift_a, due && los_point |-> shiftwr_o)

  // The record's stimulus is on its lanes, and the lanes at or above W are low
  `SGI_ASSERT(record_lanes_a, due && have_taker && have_stim && !taker.prpg |-> (stim & ~lanes) == '0)
  `SGI_ASSERT(serial_bit_a,
              due && have_taker && have_stim && !taker.parallel && !taker.prpg |-> wsi_o == stim[0])
  `SGI_ASSERT(parallel_lanes_a, due && have_taker && have_stim && taker.parallel && !taker.prpg
                                |-> wpi_o == (stim & lanes))

  // A PRPG SHIFT drives the phase shifter's lanes of the state in turn instead
  `SGI_ASSERT(prpg_serial_bit_a, prpg_point && !taker.parallel |-> wsi_o == prpg_stim[0])
  `SGI_ASSERT(prpg_parallel_lanes_a, prpg_point && taker.parallel |-> wpi_o == (prpg_stim & lanes))
  `SGI_ASSERT(prpg_taken_apart_a, prpg_taken_o |-> !prpg_point)

  // The stimulus was already there in the low WRCK cycle before the rise
  `SGI_ASSERT(held_to_rise_a, due && shift_point |-> $stable(wsi_o) && $stable(wpi_o))

  // Nothing taken is left behind at END
  `SGI_ASSERT(none_left_at_end_a, !lost_q && end_o |-> !have_taker && !have_stim)

endmodule

bind sgi_wport sgi_order_check u_order_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .job_start_i (job_start_i),
    .run_i       (run_i),
    .isolated_i  (isolated_i),
    .step_valid_i(step_valid_i),
    .step_i      (step_i),
    .step_ready_o(step_ready_o),
    .rec_valid_i (rec_valid_i),
    .rec_i       (rec_i),
    .rec_ready_o (rec_ready_o),
    .wrck_o      (wrck_o),
    .shiftwr_o   (shiftwr_o),
    .wsi_o       (wsi_o),
    .wpi_o       (wpi_o),
    .cap_start_o (cap_start_o),
    .cap_los_o   (cap_los_o),
    .end_o       (end_o),
    .poll_out_i  (poll_out_q),
    .prpg_param_i(prpg_param_i),
    .prpg_taken_o(prpg_taken_o)
);
