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
  localparam int unsigned MAX_FLOP_BITS = 4096;

  if (DEPTH == 256 && WIDTH == 128) begin : gen_macro

    fakeram_256x128 u_macro (
        .clk    (clk_i),
        .ce_in  (en_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );

  end else if (DEPTH == 256 && WIDTH == 32) begin : gen_check_macro

    fakeram7_256x32 u_macro (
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
  logic        [ WIDTH-1:0] storage_q   [DEPTH];
  int unsigned              reads_q     [DEPTH];
  int unsigned              writes_q    [DEPTH];

  // Fault requests of the testbench. The functions below only record them,
  // and the clocked block applies them, so that the storage keeps one driver.
  logic        [ WIDTH-1:0] flip_sum    [DEPTH];
  logic        [ WIDTH-1:0] flip_done_q [DEPTH];
  int unsigned              flip_calls;
  int unsigned              flip_seen_q;
  logic        [ WIDTH-1:0] next_mask;
  logic        [ADDR_W-1:0] next_addr;
  int unsigned              next_calls;
  int unsigned              next_seen_q;

  // XOR a mask into a stored word at the next rising edge
  function automatic void flip_stored(input logic [ADDR_W-1:0] addr, input logic [WIDTH-1:0] mask);
    flip_sum[addr] = flip_sum[addr] ^ mask;
    flip_calls     = flip_calls + 1;
  endfunction

  // XOR a mask into the next write of a row, replacing a pending one
  function automatic void flip_next_write(input logic [ADDR_W-1:0] addr,
                                          input logic [WIDTH-1:0] mask);
    next_addr  = addr;
    next_mask  = mask;
    next_calls = next_calls + 1;
  endfunction

  function automatic int unsigned read_count(input logic [ADDR_W-1:0] addr);
    return reads_q[addr];
  endfunction

  function automatic int unsigned write_count(input logic [ADDR_W-1:0] addr);
    return writes_q[addr];
  endfunction

  // Clear the counts and requests, leaving the storage undefined. The
  // clocked block is a plain always because Verilator refuses an always_ff
  // register that an initial block also sets.
  initial begin
    flip_calls  = 0;
    flip_seen_q = 0;
    next_calls  = 0;
    next_seen_q = 0;
    next_addr   = '0;
    next_mask   = '0;
    for (int a = 0; a < DEPTH; a++) begin
      reads_q[a]     = 0;
      writes_q[a]    = 0;
      flip_sum[a]    = '0;
      flip_done_q[a] = '0;
    end
  end

  // Read data is defined only in the cycle after a read, so every other
  // cycle shows x here to catch a reader that relies on the macro holding it.
  always @(posedge clk_i) begin
    // Apply pending flips, losing those of a row written at this edge
    if (flip_seen_q != flip_calls) begin
      for (int a = 0; a < DEPTH; a++) begin
        if (flip_sum[a] != flip_done_q[a] && !(en_i && we_i && 32'(addr_i) == a)) begin
          storage_q[a] <= storage_q[a] ^ flip_sum[a] ^ flip_done_q[a];
        end
        flip_done_q[a] <= flip_sum[a];
      end
      flip_seen_q <= flip_calls;
    end

    // Write, with a pending write fault of the row
    if (en_i && we_i) begin
      if (next_seen_q != next_calls && addr_i == next_addr) begin
        storage_q[addr_i] <= wdata_i ^ next_mask;
        next_seen_q       <= next_calls;
      end else begin
        storage_q[addr_i] <= wdata_i;
      end
      writes_q[addr_i] <= writes_q[addr_i] + 1;
    end
    if (en_i && !we_i) begin
      rdata_o         <= storage_q[addr_i];
      reads_q[addr_i] <= reads_q[addr_i] + 1;
    end else begin
      rdata_o <= 'x;
    end
  end

  `SGI_ASSERT_ALWAYS(control_known_a, en_i |-> !$isunknown({we_i, addr_i}))
  `SGI_ASSERT_ALWAYS(addr_range_a, en_i |-> 32'(addr_i) < DEPTH)
  `SGI_ASSERT_ALWAYS(wdata_known_a, en_i && we_i |-> !$isunknown(wdata_i))
`endif

endmodule
