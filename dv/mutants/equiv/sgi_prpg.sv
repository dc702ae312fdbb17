// PRPG equivalence harness

module sgi_prpg_equiv (
    input wire         clk_i,
    input wire         rst_ni,
    input wire         clear_i,
    input wire         load_i,
    input wire [127:0] param_i,
    input wire         step_i
);

  wire [31:0] gold_lanes, gate_lanes;
  wire [63:0] gold_state, gate_state;
  wire [63:0] gold_taps_q, gate_taps_q;
  wire [63:0] gold_state_q, gate_state_q;

  sgi_prpg_gold gold (
      .clk_i, .rst_ni, .clear_i, .load_i, .param_i, .step_i,
      .lanes_o(gold_lanes), .state_o(gold_state),
      .taps_q(gold_taps_q), .state_q(gold_state_q)
  );

  sgi_prpg_gate gate (
      .clk_i, .rst_ni, .clear_i, .load_i, .param_i, .step_i,
      .lanes_o(gate_lanes), .state_o(gate_state),
      .taps_q(gate_taps_q), .state_q(gate_state_q)
  );

  // Start both copies in reset
  reg started = 1'b0;

  always @(posedge clk_i) started <= 1'b1;

  always @* begin
    if (!started) assume (!rst_ni);
  end

  // Equal ports and state
  always @* begin
    if (started) begin
      assert ({gold_lanes, gold_state} == {gate_lanes, gate_state});
      assert (gold_state_q == gate_state_q);
    end
  end

  // The taps act only through a set top bit of the state, and a state of zero
  // stays zero until a load takes new taps, so the taps may differ only then
  always @* begin
    if (started && gold_taps_q != gate_taps_q) begin
      assert (gold_state_q == 64'd0);
    end
  end

endmodule
