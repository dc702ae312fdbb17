// CRC and match counter scan core

module sgi_core_crc (
    input  wire [3:0] data_i,
    input  wire       clk_i,
    input  wire       en_i,
    output wire       match_o,
    output wire [1:0] crc_o
);

  reg     [15:0] crc_q;
  reg     [ 3:0] hold_q;
  reg     [ 4:0] count_q;
  reg            match_q;
  reg     [15:0] crc_next;
  integer        i;

  wire    [ 7:0] data_byte = {hold_q, data_i};

  // Fold in one byte, CRC-16 polynomial 0x1021
  always @(*) begin
    crc_next = crc_q;
    for (i = 7; i >= 0; i = i - 1) begin
      if (crc_next[15] ^ data_byte[i]) crc_next = {crc_next[14:0], 1'b0} ^ 16'h1021;
      else crc_next = {crc_next[14:0], 1'b0};
    end
  end

  // Update the checksum, count and match
  always @(posedge clk_i) begin
    crc_q   <= en_i ? crc_next : {crc_q[7:0], crc_q[15:8]} ^ {11'b0, count_q};
    hold_q  <= data_i ^ crc_q[3:0];
    count_q <= count_q + {4'b0, en_i};
    match_q <= (crc_next[7:0] == crc_q[15:8]) | (crc_q[7:0] == {count_q, data_i[2:0]});
  end

  assign match_o = match_q & en_i;
  assign crc_o   = crc_q[15:14] ^ count_q[1:0];

endmodule
