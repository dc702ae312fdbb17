// Stimulus PRPG and phase shifter

`include "sgi_assert.svh"

module sgi_prpg
  import sgi_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clear_i,
    input  logic                          load_i,
    input  prpg_param_t                   param_i,
    input  logic                          step_i,
    output logic        [PHASE_LANES-1:0] lanes_o,
    output logic        [     PRPG_W-1:0] state_o
);

  logic [PRPG_W-1:0] taps_q;
  logic [PRPG_W-1:0] state_q;
  logic [PRPG_W-1:0] taps;
  logic [PRPG_W-1:0] state;
  logic [PRPG_W-1:0] state_next;

  // Take the new taps and seed in the cycle they are loaded, so that a
  // period starting in that cycle uses the seed itself
  assign taps = load_i ? param_i.taps : taps_q;
  assign state = load_i ? param_i.seed : state_q;

  // Shift, fold the top bit back through the taps
  assign state_next = {state[PRPG_W-2:0], 1'b0} ^ (state[PRPG_W-1] ? taps : '0);

  // Spread the state over the lanes
  always_comb begin
    for (int unsigned lane = 0; lane < PHASE_LANES; lane++) begin
      lanes_o[lane] = state[PHASE_TABLE[lane][2]] ^ state[PHASE_TABLE[lane][1]]
                    ^ state[PHASE_TABLE[lane][0]];
    end
  end

  // Clear, load or step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taps_q  <= '0;
      state_q <= '0;
    end else if (clear_i) begin
      taps_q  <= '0;
      state_q <= '0;
    end else begin
      taps_q <= taps;
      if (step_i) begin
        state_q <= state_next;
      end else if (load_i) begin
        state_q <= param_i.seed;
      end
    end
  end

  assign state_o = state_q;

  // Check the controls
  `SGI_ASSERT_KNOWN(controls_known_a, {clear_i, load_i, step_i})
  `SGI_ASSERT(load_value_known_a, load_i |-> !$isunknown(param_i))
  `SGI_ASSERT(clear_alone_a, clear_i |-> !(load_i || step_i))
  `SGI_COVER(load_step_c, load_i && step_i)

endmodule
