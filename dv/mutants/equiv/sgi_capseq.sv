// Capture sequencer equivalence harness

module sgi_capseq_equiv (
    input wire        clk_i,
    input wire        rst_ni,
    input wire        isolated_i,
    input wire        run_i,
    input wire        self_test_i,
    input wire        start_i,
    input wire [ 1:0] pulses_i,
    input wire [ 7:0] spacing_i,
    input wire        los_i,
    input wire [15:0] window_i,
    input wire        occ_ack_i
);

  wire        gold_req,  gate_req;
  wire [ 1:0] gold_pulses, gate_pulses;
  wire [ 7:0] gold_spacing, gate_spacing;
  wire        gold_los,  gate_los;
  wire        gold_timeout, gate_timeout;
  wire        gold_idle, gate_idle;
  wire        gold_req_q, gate_req_q;
  wire        gold_fall_wait_q, gate_fall_wait_q;
  wire [15:0] gold_window_q, gate_window_q;
  wire        gold_owned_q, gate_owned_q;
  wire        gold_closed_q, gate_closed_q;
  wire        gold_timeout_q, gate_timeout_q;

  sgi_capseq_gold gold (
      .clk_i, .rst_ni, .isolated_i, .run_i, .self_test_i, .start_i, .pulses_i, .spacing_i,
      .los_i, .window_i, .occ_ack_i,
      .occ_req_o(gold_req), .occ_pulses_o(gold_pulses), .occ_spacing_o(gold_spacing),
      .occ_los_o(gold_los), .timeout_o(gold_timeout), .idle_o(gold_idle),
      .req_q(gold_req_q), .fall_wait_q(gold_fall_wait_q), .window_q(gold_window_q),
      .owned_q(gold_owned_q), .closed_q(gold_closed_q), .timeout_q(gold_timeout_q)
  );

  sgi_capseq_gate gate (
      .clk_i, .rst_ni, .isolated_i, .run_i, .self_test_i, .start_i, .pulses_i, .spacing_i,
      .los_i, .window_i, .occ_ack_i,
      .occ_req_o(gate_req), .occ_pulses_o(gate_pulses), .occ_spacing_o(gate_spacing),
      .occ_los_o(gate_los), .timeout_o(gate_timeout), .idle_o(gate_idle),
      .req_q(gate_req_q), .fall_wait_q(gate_fall_wait_q), .window_q(gate_window_q),
      .owned_q(gate_owned_q), .closed_q(gate_closed_q), .timeout_q(gate_timeout_q)
  );

  // Start both copies in reset
  reg started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_ni);
  end

  // Equal ports, and the state the ports depend on
  always @* begin
    if (started) begin
      assert ({gold_req, gold_pulses, gold_spacing, gold_los, gold_timeout, gold_idle} ==
              {gate_req, gate_pulses, gate_spacing, gate_los, gate_timeout, gate_idle});
      assert ({gold_req_q, gold_fall_wait_q, gold_window_q, gold_timeout_q} ==
              {gate_req_q, gate_fall_wait_q, gate_window_q, gate_timeout_q});
    end
  end

  // The window flags are read only through a window that ends, so they may differ
  // only while the window counter is empty
  always @* begin
    if (started && (gold_owned_q != gate_owned_q || gold_closed_q != gate_closed_q)) begin
      assert (gold_window_q == 16'd0);
    end
  end

endmodule
