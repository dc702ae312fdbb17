// Compressed datapath scan core

module sgi_core_comp (
    input  wire       clk_i,
    input  wire [1:0] op_i,
    output wire       zero_o,
    output wire       carry_o,
    output wire       match_o,
    output wire       odd_o
);

  reg  [7:0] acc_q;
  reg  [7:0] operand_q;
  reg  [7:0] rotate_q;
  reg  [7:0] mask_q;
  reg  [7:0] sig_q;
  reg  [7:0] history_q;
  reg  [4:0] count_q;
  reg  [4:0] limit_q;
  reg  [2:0] amount_q;
  reg  [4:0] flag_q;
  reg  [7:0] result;

  wire [7:0] addend = operand_q & mask_q;
  wire [8:0] sum = {1'b0, acc_q} + {1'b0, addend} + {8'b0, flag_q[0]};
  wire [7:0] source = operand_q ^ sig_q;

  // Rotate the source left by the amount
  wire [7:0] rotate_1 = amount_q[0] ? {source[6:0], source[7]} : source;
  wire [7:0] rotate_2 = amount_q[1] ? {rotate_1[5:0], rotate_1[7:6]} : rotate_1;
  wire [7:0] rotated = amount_q[2] ? {rotate_2[3:0], rotate_2[7:4]} : rotate_2;

  // Compare the count with the limit
  wire       equal = count_q == limit_q;
  wire       above = count_q > limit_q;

  // Select the operation
  always @(*) begin
    case (op_i)
      2'd0: result = sum[7:0];
      2'd1: result = acc_q ^ operand_q;
      2'd2: result = rotate_q ^ history_q;
      default: result = (acc_q & mask_q) | rotate_q;
    endcase
  end

  // Update the datapath, counter and signature
  always @(posedge clk_i) begin
    acc_q     <= result;
    operand_q <= {operand_q[6:0], operand_q[7] ^ flag_q[1]} ^ history_q;
    rotate_q  <= rotated;
    mask_q    <= {mask_q[0], mask_q[7:1]} ^ (operand_q & {rotate_q[7:5], count_q});
    sig_q     <= {sig_q[6:0], 1'b0} ^ (sig_q[7] ? 8'h1d : 8'h00) ^ result;
    history_q <= acc_q ^ {history_q[6:0], history_q[7]};
    count_q   <= equal ? {4'b0, op_i[0]} : count_q + 5'd1;
    limit_q   <= limit_q ^ (above ? acc_q[4:0] : mask_q[4:0]);
    amount_q  <= amount_q ^ acc_q[2:0] ^ {2'b0, flag_q[3]};
    flag_q    <= {^result, above, equal, result == 8'd0, sum[8]};
  end

  assign zero_o  = flag_q[1] & (rotate_q[3:0] == 4'd0);
  assign carry_o = flag_q[0] ^ sum[8];
  assign match_o = (sig_q[3:0] == history_q[3:0]) | (flag_q[2] & ~op_i[1]);
  assign odd_o   = flag_q[4] ^ acc_q[7] ^ operand_q[0];

endmodule
