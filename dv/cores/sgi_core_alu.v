// Accumulator ALU scan core

module sgi_core_alu (
    input  wire       clk_i,
    input  wire [1:0] op_i,
    input  wire       carry_i,
    output wire       zero_o,
    output wire       carry_o
);

  reg  [7:0] a_q;
  reg  [7:0] b_q;
  reg  [7:0] acc_q;
  reg  [1:0] flag_q;
  reg  [7:0] result;

  wire [8:0] sum = {1'b0, a_q} + {1'b0, b_q} + {8'b0, carry_i};
  wire [8:0] diff = {1'b0, acc_q} - {1'b0, a_q};

  // Select the operation
  always @(*) begin
    case (op_i)
      2'd0: result = sum[7:0];
      2'd1: result = diff[7:0];
      2'd2: result = a_q ^ b_q;
      default: result = (a_q & b_q) | {acc_q[6:0], acc_q[7]};
    endcase
  end

  // Update the operands and flags
  always @(posedge clk_i) begin
    acc_q  <= result;
    a_q    <= acc_q ^ {b_q[3:0], b_q[7:4]};
    b_q    <= {b_q[6:0], b_q[7] ^ flag_q[1]} ^ {4'b0, a_q[7:4]};
    flag_q <= {sum[8] | diff[8], result == 8'd0};
  end

  assign zero_o  = flag_q[0] & (acc_q[3:0] == 4'd0);
  assign carry_o = flag_q[1] ^ diff[8];

endmodule
