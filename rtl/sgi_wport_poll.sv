// Port engine POLL datapath

`include "sgi_assert.svh"

module sgi_wport_poll
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    // Parameters, copied when the step begins
    input  logic                         take_i,
    input  poll_param_t                  param_i,
    output logic        [INTERVAL_W-1:0] interval_o,
    output logic        [ ATTEMPT_W-1:0] limit_o,
    output logic                         update_o,

    // Attempt control from the sequencer
    input logic               attempt_i,
    input logic               load_i,
    input logic               sample_i,
    input logic               publish_i,
    input logic [WIDTH_W-1:0] width_i,
    input logic [ PORT_W-1:0] lanes_i,
    input logic               parallel_i,

    // Responses from the wrapper, or the driven lanes in self-test
    input logic              resp_serial_i,
    input logic [PORT_W-1:0] resp_parallel_i,

    output logic [PORT_W-1:0] fill_o,
    output logic              match_o,
    output logic              busy_o,
    output logic [POLL_W-1:0] resp_o
);

  localparam int unsigned BASE_W = $clog2(POLL_W) + 1;

  poll_param_t              param_q;
  logic        [POLL_W-1:0] fill_q;
  logic        [POLL_W-1:0] fill_next;
  logic        [PORT_W-1:0] resp_q;
  logic                     resp_valid_q;
  logic                     insert_valid_q;
  logic        [BASE_W-1:0] base_q;
  logic        [  BASE_W:0] base_sum;
  logic        [POLL_W-1:0] result_q;
  logic        [POLL_W-1:0] result_d;
  logic                     match_q;
  logic        [POLL_W-1:0] resp_out_q;

  // Keep the step's own copy of the parameters
  always_ff @(posedge clk_i) begin
    if (take_i) begin
      param_q <= param_i;
    end
  end

  // Rotate the fill by one period's lanes, so lane l of period p drives
  // FILL[(p * W + l) mod 32]
  assign fill_next = POLL_W'({fill_q, fill_q} >> width_i[$clog2(POLL_W)-1:0]);

  always_ff @(posedge clk_i) begin
    if (attempt_i) begin
      fill_q <= param_q.fill;
    end else if (load_i) begin
      fill_q <= fill_next;
    end
  end

  // Register the sampled lanes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_valid_q   <= 1'b0;
      insert_valid_q <= 1'b0;
    end else begin
      resp_valid_q   <= sample_i;
      insert_valid_q <= resp_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sample_i) begin
      resp_q <= parallel_i ? (resp_parallel_i & lanes_i) : PORT_W'(resp_serial_i);
    end
  end

  // Insert the registered lanes at shift bit p * W; bits from 32 up are dropped
  assign base_sum = {1'b0, base_q} + (BASE_W + 1)'(width_i);

  always_comb begin
    result_d = result_q;
    if (attempt_i) begin
      result_d = '0;
    end else if (resp_valid_q && !base_q[BASE_W-1]) begin
      result_d = result_q | (POLL_W'(resp_q) << base_q[BASE_W-2:0]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q   <= '0;
      result_q <= '0;
    end else begin
      result_q <= result_d;
      if (attempt_i) begin
        base_q <= '0;
      end else if (resp_valid_q && !base_q[BASE_W-1]) begin
        base_q <= (base_sum >= (BASE_W + 1)'(POLL_W)) ? BASE_W'(POLL_W) : base_sum[BASE_W-1:0];
      end
    end
  end

  // Compare the finished bits with EXPECT under MASK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q <= 1'b0;
    end else begin
      match_q <= (((result_q ^ param_q.expect_bits) & ~param_q.mask) == '0);
    end
  end

  // Show the attempt's response from the first cycle of its gap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_out_q <= '0;
    end else if (job_start_i) begin
      resp_out_q <= '0;
    end else if (publish_i) begin
      resp_out_q <= result_d;
    end
  end

  assign interval_o = param_q.interval;
  assign limit_o    = param_q.limit;
  assign update_o   = param_q.update;
  assign fill_o     = PORT_W'(fill_q);
  assign match_o    = match_q;
  assign busy_o     = sample_i || resp_valid_q || insert_valid_q;
  assign resp_o     = resp_out_q;

  `SGI_ASSERT(base_range_a, base_q <= BASE_W'(POLL_W))
  `SGI_ASSERT(publish_after_sample_a, publish_i |-> !sample_i)

endmodule
