// Multiply-accumulate scan core

module sgi_core_mac (
    input  wire clk_i,
    input  wire clear_i,
    input  wire negate_i,
    output wire sign_o,
    output wire overflow_o
);

  reg  [ 3:0] x_q;
  reg  [ 3:0] y_q;
  reg  [ 9:0] acc_q;
  reg         overflow_q;

  wire [ 7:0] product = x_q * y_q;
  wire [10:0] addend = negate_i ? -{3'b0, product} : {3'b0, product};
  wire [10:0] sum = {1'b0, acc_q} + addend;

  // Accumulate and rotate the operands
  always @(posedge clk_i) begin
    acc_q      <= clear_i ? {2'b0, product} : sum[9:0];
    overflow_q <= overflow_q ^ sum[10];
    x_q        <= acc_q[3:0] ^ y_q;
    y_q        <= {y_q[2:0], x_q[3]} ^ acc_q[9:6];
  end

  assign sign_o     = acc_q[9];
  assign overflow_o = overflow_q & ~clear_i;

endmodule
