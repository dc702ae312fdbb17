// One-port RAM

`include "sgi_assert.svh"

module sgi_ram_1rw #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 128;
  localparam int unsigned MAX_FLOP_BITS = 4096;

  if (DEPTH == MACRO_DEPTH && WIDTH == MACRO_WIDTH) begin : gen_macro

    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else begin : gen_flops

    logic [WIDTH-1:0] storage_q[DEPTH];

    // Refuse arrays that the PDK holds as macros
    if (DEPTH * WIDTH > MAX_FLOP_BITS) begin : gen_size_check
      $error("sgi_ram_1rw has no macro for this size");
    end

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          storage_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= storage_q[addr_i];
        end
      end
    end

  end
`else
  logic [WIDTH-1:0] storage_q[DEPTH];

  // Read data is defined only in the cycle after a read, so every other
  // cycle shows x here to catch a reader that relies on the macro holding it.
  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      storage_q[addr_i] <= wdata_i;
    end
    if (en_i && !we_i) begin
      rdata_o <= storage_q[addr_i];
    end else begin
      rdata_o <= 'x;
    end
  end

  `SGI_ASSERT_ALWAYS(control_known_a, en_i |-> !$isunknown({we_i, addr_i}))
  `SGI_ASSERT_ALWAYS(addr_range_a, en_i |-> 32'(addr_i) < DEPTH)
  `SGI_ASSERT_ALWAYS(wdata_known_a, en_i && we_i |-> !$isunknown(wdata_i))
`endif

endmodule
