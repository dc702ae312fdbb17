// Response MISR

`include "sgi_assert.svh"

module sgi_misr
  import sgi_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              taps_load_i,
    input  logic              seed_load_i,
    input  logic [MISR_W-1:0] value_i,
    input  logic              step_i,
    input  logic [PORT_W-1:0] data_i,
    output logic [MISR_W-1:0] sig_o
);

  logic [MISR_W-1:0] taps_q;
  logic [MISR_W-1:0] sig_q;
  logic [MISR_W-1:0] feedback;
  logic [MISR_W-1:0] sig_next;

  // Shift, fold the top bit back through the taps, add the data
  assign feedback = sig_q[MISR_W-1] ? taps_q : '0;
  assign sig_next = {sig_q[MISR_W-2:0], 1'b0} ^ feedback ^ {{(MISR_W - PORT_W) {1'b0}}, data_i};

  // Load the taps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q <= '0;
    end else if (taps_load_i) begin
      taps_q <= value_i;
    end
  end

  // Seed or step the signature
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sig_q <= '0;
    end else if (seed_load_i) begin
      sig_q <= value_i;
    end else if (step_i) begin
      sig_q <= sig_next;
    end
  end

  assign sig_o = sig_q;

  // Check the controls
  `SGI_ASSERT_KNOWN(controls_known_a, {taps_load_i, seed_load_i, step_i})
  `SGI_ASSERT(load_value_known_a, (taps_load_i || seed_load_i) |-> !$isunknown(value_i))
  `SGI_ASSERT(step_data_known_a, step_i |-> !$isunknown(data_i))
  `SGI_ASSERT(step_alone_a, step_i |-> !(taps_load_i || seed_load_i))

endmodule
