// Logic BIST block expansion

`include "sgi_assert.svh"

module sgi_lbist
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Block parameters, from the first decode cycle of an LBIST
    input logic                     load_i,
    input logic                     collect_i,
    input logic                     at_speed_i,
    input logic [              1:0] pulses_i,
    input logic [              7:0] spacing_i,
    input logic [SHIFT_COUNT_W-1:0] patterns_i,
    input logic [SHIFT_COUNT_W-1:0] length_i,

    // Window word, from the second decode cycle
    input  logic                window_take_i,
    input  logic [WINDOW_W-1:0] window_i,
    output logic                window_wait_o,

    // Set-up of the steps, held by the interpreter through the block
    input port_cfg_t                 port_i,
    input logic      [PATTERN_W-1:0] pattern_i,

    // Steps and record issues
    input  logic  step_room_i,
    input  logic  rec_credit_i,
    output logic  step_push_o,
    output step_t step_o,
    output logic  rec_issue_o,

    // Sequencer
    output logic busy_o,
    output logic done_o,
    output logic error_o
);

  localparam int unsigned MIN_WINDOW = 4;

  typedef enum logic [2:0] {
    LB_IDLE    = 3'd0,
    LB_WINDOW  = 3'd1,
    LB_SHIFT   = 3'd2,
    LB_RECORDS = 3'd3,
    LB_CAPTURE = 3'd4,
    LB_ERROR   = 3'd5
  } phase_e;

  phase_e                     phase_q;
  phase_e                     phase_d;
  logic                       collect_q;
  logic                       at_speed_q;
  logic   [              1:0] pulses_q;
  logic   [              7:0] spacing_q;
  logic   [     WINDOW_W-1:0] window_q;
  logic   [SHIFT_COUNT_W-1:0] patterns_left_q;
  logic   [SHIFT_COUNT_W-1:0] length_q;
  logic   [SHIFT_COUNT_W-1:0] records_left_q;
  logic                       first_q;
  logic                       unload_q;

  logic                       window_bad;
  logic                       single;
  logic                       records_last;
  logic                       shift_fire;
  logic                       record_fire;
  logic                       capture_fire;
  logic                       error_fire;
  logic                       shift_end;

  // Decide the entry of this cycle
  // The step of a SHIFT goes with its first record, so it needs room in
  // both queues at once. Nothing leaves in the cycle of a clear.
  assign window_bad   = at_speed_q && (window_i < WINDOW_W'(MIN_WINDOW));
  assign single       = (length_q == SHIFT_COUNT_W'(1));
  assign records_last = (records_left_q == SHIFT_COUNT_W'(1));
  assign shift_fire   = (phase_q == LB_SHIFT) && step_room_i && rec_credit_i && !clear_i;
  assign record_fire  = (phase_q == LB_RECORDS) && rec_credit_i && !clear_i;
  assign capture_fire = (phase_q == LB_CAPTURE) && step_room_i && !clear_i;
  assign error_fire   = (phase_q == LB_ERROR) && step_room_i && !clear_i;
  assign shift_end    = (shift_fire && single) || (record_fire && records_last);

  always_comb begin
    phase_d = phase_q;
    unique case (phase_q)
      LB_WINDOW: begin
        if (window_take_i) begin
          phase_d = window_bad ? LB_ERROR : LB_SHIFT;
        end
      end
      LB_SHIFT: begin
        if (shift_fire && !single) begin
          phase_d = LB_RECORDS;
        end
      end
      LB_CAPTURE: begin
        if (capture_fire) begin
          phase_d = LB_SHIFT;
        end
      end
      LB_ERROR: begin
        if (error_fire) begin
          phase_d = LB_IDLE;
        end
      end
      default: begin
        phase_d = phase_q;
      end
    endcase
    if (shift_end) begin
      phase_d = unload_q ? LB_IDLE : LB_CAPTURE;
    end
    if (load_i) begin
      phase_d = LB_WINDOW;
    end
    if (clear_i) begin
      phase_d = LB_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= LB_IDLE;
    end else begin
      phase_q <= phase_d;
    end
  end

  // Take the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      collect_q  <= 1'b0;
      at_speed_q <= 1'b0;
      pulses_q   <= '0;
      spacing_q  <= '0;
      length_q   <= '0;
      window_q   <= '0;
    end else begin
      if (load_i) begin
        collect_q  <= collect_i;
        at_speed_q <= at_speed_i;
        pulses_q   <= pulses_i;
        spacing_q  <= spacing_i;
        length_q   <= length_i;
      end
      if (window_take_i) begin
        window_q <= window_i;
      end
    end
  end

  // Count the patterns and the records of each SHIFT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      patterns_left_q <= '0;
      records_left_q  <= '0;
      first_q         <= 1'b0;
      unload_q        <= 1'b0;
    end else if (clear_i) begin
      patterns_left_q <= '0;
      records_left_q  <= '0;
      first_q         <= 1'b0;
      unload_q        <= 1'b0;
    end else begin
      if (load_i) begin
        patterns_left_q <= patterns_i;
        first_q         <= 1'b1;
        unload_q        <= 1'b0;
      end
      if (shift_fire) begin
        records_left_q <= length_q - 1'b1;
        first_q        <= 1'b0;
      end else if (record_fire) begin
        records_left_q <= records_left_q - 1'b1;
      end
      if (capture_fire) begin
        patterns_left_q <= patterns_left_q - 1'b1;
        if (patterns_left_q == SHIFT_COUNT_W'(1)) begin
          unload_q <= 1'b1;
        end
      end
    end
  end

  // Build the step
  always_comb begin
    step_o         = '0;
    step_o.port    = port_i;
    step_o.pattern = pattern_i;
    step_o.error   = CAUSE_DONE;
    unique case (phase_q)
      LB_CAPTURE: begin
        if (at_speed_q) begin
          step_o.kind    = STEP_ATSPEED;
          step_o.pulses  = pulses_q;
          step_o.spacing = spacing_q;
          step_o.window  = window_q;
        end else begin
          step_o.kind = STEP_CAPTURE;
        end
      end
      LB_ERROR: begin
        step_o.kind  = STEP_ERROR;
        step_o.error = CAUSE_ILLEGAL_INSTR;
      end
      default: begin
        step_o.kind    = STEP_SHIFT;
        step_o.count   = length_q;
        step_o.respond = !first_q;
        step_o.collect = !first_q && collect_q;
        step_o.prpg    = 1'b1;
      end
    endcase
  end

  assign step_push_o   = shift_fire || capture_fire || error_fire;
  assign rec_issue_o   = shift_fire || record_fire;
  assign window_wait_o = (phase_q == LB_WINDOW);
  assign busy_o        = (phase_q != LB_IDLE);
  assign done_o        = shift_end && unload_q;
  assign error_o       = error_fire;

  `SGI_ASSERT_KNOWN(control_known_a, {load_i, window_take_i, clear_i, step_room_i, rec_credit_i})
  `SGI_ASSERT(load_idle_a, load_i |-> (phase_q == LB_IDLE) || clear_i)
  `SGI_ASSERT(load_legal_a, load_i |-> (patterns_i != '0) && (length_i != '0))
  `SGI_ASSERT(window_in_turn_a, window_take_i |-> (phase_q == LB_WINDOW))
  `SGI_ASSERT(one_entry_a, $onehot0({shift_fire, record_fire, capture_fire, error_fire}))
  `SGI_ASSERT(records_left_a, (phase_q == LB_RECORDS) |-> (records_left_q != '0))
  `SGI_ASSERT(patterns_left_a, (phase_q == LB_CAPTURE) |-> (patterns_left_q != '0) && !unload_q)
  `SGI_ASSERT(step_known_a, step_push_o |-> !$isunknown(step_o))

  // Whole blocks
`ifdef SGI_ASSERTIONS_ON
  logic [31:0] block_patterns_q;
  logic [31:0] block_steps_q;
  logic [31:0] block_captures_q;
  logic [31:0] shift_records_q;

  // Count the entries of the block apart from the expansion's own counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_patterns_q <= '0;
      block_steps_q    <= '0;
      block_captures_q <= '0;
      shift_records_q  <= '0;
    end else if (load_i) begin
      block_patterns_q <= 32'(patterns_i);
      block_steps_q    <= '0;
      block_captures_q <= '0;
      shift_records_q  <= '0;
    end else begin
      block_steps_q    <= block_steps_q + 32'(step_push_o);
      block_captures_q <= block_captures_q + 32'(capture_fire);
      if (shift_fire) begin
        shift_records_q <= 32'd1;
      end else if (record_fire) begin
        shift_records_q <= shift_records_q + 1'b1;
      end
    end
  end
`endif

  `SGI_ASSERT(block_steps_a,
              done_o |-> (block_steps_q + 32'(step_push_o) == 2 * block_patterns_q + 1))
  `SGI_ASSERT(block_captures_a, done_o |-> (block_captures_q == block_patterns_q))
  `SGI_ASSERT(shift_records_a, capture_fire |-> (shift_records_q == 32'(length_q)))
  `SGI_ASSERT(unload_records_a,
              done_o |-> (shift_fire ? 32'd1 : shift_records_q + 1'b1) == 32'(length_q))
  `SGI_ASSERT(capture_after_records_a, $rose(phase_q == LB_CAPTURE) |-> $past(shift_end))
  `SGI_ASSERT(first_samples_nothing_a, shift_fire && first_q |-> !step_o.respond && !step_o.collect)

  `SGI_COVER(single_block_c, done_o && single && (block_patterns_q == 32'd1))
  `SGI_COVER(shift_held_c, (phase_q == LB_SHIFT) && step_room_i && !rec_credit_i)
  `SGI_COVER(capture_held_c, (phase_q == LB_CAPTURE) && !step_room_i)
  `SGI_COVER(at_speed_c, capture_fire && at_speed_q)
  `SGI_COVER(window_error_c, error_fire)
  `SGI_COVER(clear_in_block_c, clear_i && busy_o)

endmodule
