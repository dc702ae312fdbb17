// Decompressor and compactor of the compressed core

module sgi_core_comp_codec (
    input  wire       clk_i,
    input  wire [2:0] chan_i,
    input  wire       update_i,
    input  wire       enable_i,
    input  wire       shift_i,
    input  wire       capture_i,
    output wire [3:0] phase_o,
    input  wire [3:0] scan_i,
    output wire [2:0] compact_o
);

  reg [11:0] state_q;

  // Step the generator with the three injectors
  wire [11:0] state_next = {
    state_q[10] ^ state_q[11],
    state_q[9],
    state_q[8],
    state_q[7] ^ chan_i[2],
    state_q[6],
    state_q[5] ^ state_q[11],
    state_q[4],
    state_q[3] ^ state_q[11] ^ chan_i[1],
    state_q[2],
    state_q[1],
    state_q[0],
    state_q[11] ^ chan_i[0]
  };

  // Clear on an update capture, step on an enabled shift
  always @(posedge clk_i) begin
    if (capture_i && update_i) state_q <= 12'd0;
    else if (shift_i && enable_i) state_q <= state_next;
  end

  // Spread the state over the chain inputs
  assign phase_o[0]   = state_q[0] ^ state_q[5] ^ state_q[9];
  assign phase_o[1]   = state_q[1] ^ state_q[6] ^ state_q[11];
  assign phase_o[2]   = state_q[2] ^ state_q[7] ^ state_q[10];
  assign phase_o[3]   = state_q[3] ^ state_q[4] ^ state_q[8];

  // Fold chain 3 into the three outputs
  assign compact_o[0] = scan_i[0] ^ scan_i[3];
  assign compact_o[1] = scan_i[1] ^ scan_i[3];
  assign compact_o[2] = scan_i[2] ^ scan_i[3];

endmodule
