// Prefetch RAM bank

`include "sgi_assert.svh"

module sgi_prefetch_bank
  import sgi_pkg::*;
#(
    localparam int unsigned BANK_BITS = $clog2(NUM_BANKS),
    localparam int unsigned INDEX_W   = RING_W - BANK_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat write, which takes the bank for its cycle
    input logic                    write_i,
    input logic [  BANK_ROW_W-1:0] write_row_i,
    input logic [  AXI_DATA_W-1:0] write_data_i,
    input logic [LINE_CHECK_W-1:0] write_check_i,

    // Line reads of the channels
    input  logic [NUM_CHANNELS-1:0]              read_req_i,
    input  logic [NUM_CHANNELS-1:0][INDEX_W-1:0] read_index_i,
    output logic [NUM_CHANNELS-1:0]              read_gnt_o,

    // Checked line from the registered read data, two cycles after the grant
    output logic [  AXI_DATA_W-1:0] data_o,
    output logic                    corrected_o,
    output logic                    uncorrectable_o,
    output logic [LINE_CHECK_W-1:0] syndrome_o,
    output logic [  BANK_ROW_W-1:0] row_o
);

  logic [NUM_CHANNELS-1:0] read_req;
  logic [NUM_CHANNELS-1:0] read_gnt;
  logic                    read;
  logic [      CHAN_W-1:0] read_chan;
  logic [     INDEX_W-1:0] read_index;
  logic [  BANK_ROW_W-1:0] read_row;
  logic [  BANK_ROW_W-1:0] ram_addr;
  logic [  AXI_DATA_W-1:0] ram_data;
  logic [ CHECK_RAM_W-1:0] ram_check;
  logic                    read_q;
  logic [  BANK_ROW_W-1:0] read_row_q;
  logic [  AXI_DATA_W-1:0] data_q;
  logic [LINE_CHECK_W-1:0] check_q;
  logic [  BANK_ROW_W-1:0] row_q;
  logic [  ECC_HALVES-1:0] half_corrected;
  logic [  ECC_HALVES-1:0] half_uncorrectable;

  // Check that a channel's stripe is a power-of-two block of rows
  if (BANK_ROWS != (NUM_CHANNELS << INDEX_W)) begin : g_rows_check
    $error("sgi_prefetch_bank needs power-of-two channels, ring lines and banks");
  end

  // Serve reads only in cycles without a write
  assign read_req = write_i ? '0 : read_req_i;

  sgi_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (read_req),
      .gnt_o    (read_gnt),
      .advance_i(read)
  );

  assign read       = (read_gnt != '0);
  assign read_gnt_o = read_gnt;

  // Form the row of the granted channel
  always_comb begin
    read_chan  = '0;
    read_index = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      read_chan |= read_gnt[c] ? CHAN_W'(c) : '0;
      read_index |= read_gnt[c] ? read_index_i[c] : '0;
    end
  end

  assign read_row = BANK_ROW_W'((BANK_ROW_W'(read_chan) << INDEX_W) | BANK_ROW_W'(read_index));
  assign ram_addr = write_i ? write_row_i : read_row;

  sgi_ram_1rw #(
      .DEPTH(BANK_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (write_i || read),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(write_data_i),
      .rdata_o(ram_data)
  );

  // Check bits share the data RAM's row and cycles
  sgi_ram_1rw #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CHECK_RAM_W)
  ) u_check_ram (
      .clk_i  (clk_i),
      .en_i   (write_i || read),
      .we_i   (write_i),
      .addr_i (ram_addr),
      .wdata_i(CHECK_RAM_W'(write_check_i)),
      .rdata_o(ram_check)
  );

  // Register the read data to keep the macro's access time in its own cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_row_q <= '0;
    end else begin
      read_q     <= read;
      read_row_q <= read_row;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      data_q  <= ram_data;
      check_q <= ram_check[LINE_CHECK_W-1:0];
      row_q   <= read_row_q;
    end
  end

  // Decode each half of the line
  for (genvar h = 0; h < ECC_HALVES; h++) begin : g_half
    sgi_ecc_dec u_dec (
        .data_i         (data_q[h*ECC_DATA_W+:ECC_DATA_W]),
        .check_i        (check_q[h*ECC_CHECK_W+:ECC_CHECK_W]),
        .data_o         (data_o[h*ECC_DATA_W+:ECC_DATA_W]),
        .syndrome_o     (syndrome_o[h*ECC_CHECK_W+:ECC_CHECK_W]),
        .corrected_o    (half_corrected[h]),
        .uncorrectable_o(half_uncorrectable[h])
    );
  end

  assign uncorrectable_o = (half_uncorrectable != '0);
  assign corrected_o     = (half_corrected != '0) && !uncorrectable_o;
  assign row_o           = row_q;

  `SGI_ASSERT(one_access_a, !(write_i && read))
  `SGI_ASSERT(read_data_known_a, read_q |-> !$isunknown({ram_data, ram_check[LINE_CHECK_W-1:0]}))

endmodule
