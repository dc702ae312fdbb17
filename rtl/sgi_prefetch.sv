// Prefetch buffer

`include "sgi_assert.svh"

module sgi_prefetch
  import sgi_pkg::*;
#(
    parameter int unsigned LIST_DEPTH = 8,
    parameter int unsigned BUFFER_LINES = 4,
    localparam int unsigned LIST_W = $clog2(LIST_DEPTH),
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFF_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel set-up and control
    input  chan_cfg_t     [NUM_CHANNELS-1:0] chan_cfg_i,
    input  fetch_ctl_t    [NUM_CHANNELS-1:0] ctl_i,
    output fetch_status_t [NUM_CHANNELS-1:0] status_o,

    // Burst requests to the read manager
    output logic [NUM_CHANNELS-1:0]                  req_o,
    output logic [NUM_CHANNELS-1:0]                  req_run_o,
    output logic [NUM_CHANNELS-1:0][LINE_ADDR_W-1:0] req_line_o,
    output logic [NUM_CHANNELS-1:0][     BEAT_W-1:0] req_beats_o,
    output logic [NUM_CHANNELS-1:0][     RING_W-1:0] req_ring_o,
    output logic [NUM_CHANNELS-1:0][     LIST_W-1:0] req_entry_o,
    input  logic [NUM_CHANNELS-1:0]                  alloc_i,
    input  logic [NUM_CHANNELS-1:0]                  discard_busy_i,

    // Returns from the read manager
    input logic                    write_i,
    input logic [      CHAN_W-1:0] write_chan_i,
    input logic [      RING_W-1:0] write_ring_i,
    input logic [  AXI_DATA_W-1:0] write_data_i,
    input logic [LINE_CHECK_W-1:0] write_check_i,
    input logic                    done_i,
    input logic [      CHAN_W-1:0] done_chan_i,
    input logic [      LIST_W-1:0] done_entry_i,
    input logic [NUM_CHANNELS-1:0] error_i,

    // Program lines
    output logic [NUM_CHANNELS-1:0]                 line_valid_o,
    output logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] line_data_o,
    input  logic [NUM_CHANNELS-1:0]                 line_ready_i,

    // Checked lines taken from each bank
    output ecc_event_t [NUM_BANKS-1:0] ecc_event_o
);

  localparam int unsigned BANK_BITS = $clog2(NUM_BANKS);
  localparam int unsigned INDEX_W = RING_W - BANK_BITS;

  logic       [NUM_CHANNELS-1:0]                   read_req;
  logic       [NUM_CHANNELS-1:0][  BANK_SEL_W-1:0] read_bank;
  logic       [NUM_CHANNELS-1:0][     INDEX_W-1:0] read_index;
  logic       [NUM_CHANNELS-1:0]                   read_gnt;
  logic       [   NUM_BANKS-1:0][NUM_CHANNELS-1:0] bank_req;
  logic       [   NUM_BANKS-1:0][NUM_CHANNELS-1:0] bank_gnt;
  logic       [   NUM_BANKS-1:0][  AXI_DATA_W-1:0] bank_data;
  logic       [   NUM_BANKS-1:0]                   bank_corrected;
  logic       [   NUM_BANKS-1:0]                   bank_uncorrectable;
  logic       [   NUM_BANKS-1:0][LINE_CHECK_W-1:0] bank_syndrome;
  logic       [   NUM_BANKS-1:0][  BANK_ROW_W-1:0] bank_row;
  logic       [NUM_CHANNELS-1:0]                   take;
  logic       [NUM_CHANNELS-1:0][  BANK_SEL_W-1:0] take_bank;
  logic       [   NUM_BANKS-1:0]                   bank_taken;
  ecc_event_t [   NUM_BANKS-1:0]                   ecc_event_q;
  logic       [  BANK_SEL_W-1:0]                   write_bank;
  logic       [  BANK_ROW_W-1:0]                   write_row;

  // Place the beat: line i of channel c is row c * RING_LINES / NUM_BANKS
  // + i / NUM_BANKS of bank i mod NUM_BANKS
  assign write_bank = BANK_SEL_W'(write_ring_i & RING_W'(NUM_BANKS - 1));
  assign write_row  = BANK_ROW_W'((BANK_ROW_W'(write_chan_i) << INDEX_W)
                                  | BANK_ROW_W'(write_ring_i >> BANK_BITS));

  // Route read requests to their banks and grants back
  always_comb begin
    read_gnt = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bank_req[b][c] = read_req[c] && (read_bank[c] == BANK_SEL_W'(b));
      end
      read_gnt |= bank_gnt[b];
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    sgi_prefetch_bank u_bank (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_i        (write_i && (write_bank == BANK_SEL_W'(b))),
        .write_row_i    (write_row),
        .write_data_i   (write_data_i),
        .write_check_i  (write_check_i),
        .read_req_i     (bank_req[b]),
        .read_index_i   (read_index),
        .read_gnt_o     (bank_gnt[b]),
        .data_o         (bank_data[b]),
        .corrected_o    (bank_corrected[b]),
        .uncorrectable_o(bank_uncorrectable[b]),
        .syndrome_o     (bank_syndrome[b]),
        .row_o          (bank_row[b])
    );
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    sgi_prefetch_chan #(
        .LIST_DEPTH  (LIST_DEPTH),
        .BUFFER_LINES(BUFFER_LINES)
    ) u_chan (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .prog_base_i         (chan_cfg_i[c].prog_base),
        .prog_len_i          (chan_cfg_i[c].prog_len),
        .start_i             (ctl_i[c].start),
        .flush_i             (ctl_i[c].flush),
        .run_i               (ctl_i[c].run),
        .fill_i              (ctl_i[c].fill),
        .verify_i            (ctl_i[c].verify),
        .decode_wait_i       (ctl_i[c].decode_wait),
        .req_o               (req_o[c]),
        .req_run_o           (req_run_o[c]),
        .req_line_o          (req_line_o[c]),
        .req_beats_o         (req_beats_o[c]),
        .req_ring_o          (req_ring_o[c]),
        .req_entry_o         (req_entry_o[c]),
        .alloc_i             (alloc_i[c]),
        .discard_busy_i      (discard_busy_i[c]),
        .write_i             (write_i && (write_chan_i == CHAN_W'(c))),
        .write_ring_i        (write_ring_i),
        .done_i              (done_i && (done_chan_i == CHAN_W'(c))),
        .done_entry_i        (done_entry_i),
        .error_i             (error_i[c]),
        .read_req_o          (read_req[c]),
        .read_bank_o         (read_bank[c]),
        .read_index_o        (read_index[c]),
        .read_gnt_i          (read_gnt[c]),
        .bank_data_i         (bank_data),
        .bank_corrected_i    (bank_corrected),
        .bank_uncorrectable_i(bank_uncorrectable),
        .take_o              (take[c]),
        .take_bank_o         (take_bank[c]),
        .line_valid_o        (line_valid_o[c]),
        .line_data_o         (line_data_o[c]),
        .line_ready_i        (line_ready_i[c]),
        .status_o            (status_o[c])
    );
  end

  // Report the line taken from each bank, a cycle later
  always_comb begin
    bank_taken = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      bank_taken |= take[c] ? NUM_BANKS'(1) << take_bank[c] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_event_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        ecc_event_q[b] <= '0;
        if (bank_taken[b] && (bank_corrected[b] || bank_uncorrectable[b])) begin
          ecc_event_q[b] <= '{
              corrected: bank_corrected[b],
              uncorrectable: bank_uncorrectable[b],
              row: bank_row[b],
              syndrome: bank_syndrome[b]
          };
        end
      end
    end
  end

  assign ecc_event_o = ecc_event_q;

`ifdef SGI_ASSERTIONS_ON
  logic [NUM_BANKS-1:0] bank_takers_ok;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      int unsigned takers;
      takers = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        takers += (take[c] && 32'(take_bank[c]) == b) ? 1 : 0;
      end
      bank_takers_ok[b] = (takers <= 1);
    end
  end
`endif

  // One channel takes from a bank per cycle
  `SGI_ASSERT(bank_one_taker_a, bank_takers_ok == '1)

  `SGI_ASSERT(write_chan_range_a, write_i |-> 32'(write_chan_i) < NUM_CHANNELS)
  `SGI_ASSERT(done_chan_range_a, done_i |-> 32'(done_chan_i) < NUM_CHANNELS)

endmodule
