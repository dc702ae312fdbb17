// Simulation model of the ASAP7 fakeram7_256x32 macro

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned WORDS = 256;

  logic [31:0] words[WORDS];

  // Read data holds only after a read, and an unknown control spoils every word
  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b1 && !$isunknown(addr_in)) begin
      words[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in === 1'b1 && we_in === 1'b0 && !$isunknown(addr_in)) begin
      rd_out <= words[addr_in];
    end else begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        words[i] <= 'x;
      end
      rd_out <= 'x;
    end
  end

endmodule
