// Program fetch path

`include "sgi_assert.svh"

module sgi_fetch
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel set-up, control and progress
    input  chan_cfg_t     [NUM_CHANNELS-1:0] chan_cfg_i,
    input  fetch_ctl_t    [NUM_CHANNELS-1:0] ctl_i,
    output fetch_status_t [NUM_CHANNELS-1:0] status_o,

    // Ring ECC test flips and checked-line events
    input  ecc_inject_t                 ecc_inject_i,
    output logic                        ecc_inject_applied_o,
    output ecc_event_t  [NUM_BANKS-1:0] ecc_event_o,

    // Program lines, one stream per channel
    output logic [NUM_CHANNELS-1:0]                 line_valid_o,
    output logic [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] line_data_o,
    input  logic [NUM_CHANNELS-1:0]                 line_ready_i,

    // AXI4 read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI4 read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i
);

  // Outstanding bursts of one channel: a ring holds RING_LINES /
  // MAX_BURST_BEATS full bursts and at most two short ones, at a 4 KB page
  // and at the program's end
  localparam int unsigned LIST_DEPTH = 2 ** $clog2(RING_LINES / MAX_BURST_BEATS + 2);
  localparam int unsigned LIST_W = $clog2(LIST_DEPTH);
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFF_W;

  // Line buffer: see the fetch path document for its size
  localparam int unsigned BUFFER_LINES = 4;

  logic [NUM_CHANNELS-1:0]                  drop;
  logic [NUM_CHANNELS-1:0]                  req;
  logic [NUM_CHANNELS-1:0]                  req_run;
  logic [NUM_CHANNELS-1:0][LINE_ADDR_W-1:0] req_line;
  logic [NUM_CHANNELS-1:0][     BEAT_W-1:0] req_beats;
  logic [NUM_CHANNELS-1:0][     RING_W-1:0] req_ring;
  logic [NUM_CHANNELS-1:0][     LIST_W-1:0] req_entry;
  logic [NUM_CHANNELS-1:0]                  alloc;
  logic [NUM_CHANNELS-1:0]                  discard_busy;

  logic                                     write;
  logic [      CHAN_W-1:0]                  write_chan;
  logic [      RING_W-1:0]                  write_ring;
  logic [  AXI_DATA_W-1:0]                  write_data;
  logic [LINE_CHECK_W-1:0]                  write_check;
  logic                                     done;
  logic [      CHAN_W-1:0]                  done_chan;
  logic [      LIST_W-1:0]                  done_entry;
  logic [NUM_CHANNELS-1:0]                  error;

  // Discard a channel's slots on every job exit and start
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_drop
    assign drop[c] = ctl_i[c].flush || ctl_i[c].start;
  end

  sgi_axi_rd #(
      .LIST_DEPTH(LIST_DEPTH)
  ) u_axi_rd (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .drop_i          (drop),
      .ecc_inject_i    (ecc_inject_i),
      .inject_applied_o(ecc_inject_applied_o),
      .req_i           (req),
      .req_run_i       (req_run),
      .req_line_i      (req_line),
      .req_beats_i     (req_beats),
      .req_ring_i      (req_ring),
      .req_entry_i     (req_entry),
      .alloc_o         (alloc),
      .discard_busy_o  (discard_busy),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (m_axi_arready_i),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_rvalid_i  (m_axi_rvalid_i),
      .m_axi_rready_o  (m_axi_rready_o),
      .m_axi_rid_i     (m_axi_rid_i),
      .m_axi_rdata_i   (m_axi_rdata_i),
      .m_axi_rresp_i   (m_axi_rresp_i),
      .m_axi_rlast_i   (m_axi_rlast_i),
      .write_o         (write),
      .write_chan_o    (write_chan),
      .write_ring_o    (write_ring),
      .write_data_o    (write_data),
      .write_check_o   (write_check),
      .done_o          (done),
      .done_chan_o     (done_chan),
      .done_entry_o    (done_entry),
      .error_o         (error)
  );

  sgi_prefetch #(
      .LIST_DEPTH  (LIST_DEPTH),
      .BUFFER_LINES(BUFFER_LINES)
  ) u_prefetch (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chan_cfg_i    (chan_cfg_i),
      .ctl_i         (ctl_i),
      .status_o      (status_o),
      .req_o         (req),
      .req_run_o     (req_run),
      .req_line_o    (req_line),
      .req_beats_o   (req_beats),
      .req_ring_o    (req_ring),
      .req_entry_o   (req_entry),
      .alloc_i       (alloc),
      .discard_busy_i(discard_busy),
      .write_i       (write),
      .write_chan_i  (write_chan),
      .write_ring_i  (write_ring),
      .write_data_i  (write_data),
      .write_check_i (write_check),
      .done_i        (done),
      .done_chan_i   (done_chan),
      .done_entry_i  (done_entry),
      .error_i       (error),
      .line_valid_o  (line_valid_o),
      .line_data_o   (line_data_o),
      .line_ready_i  (line_ready_i),
      .ecc_event_o   (ecc_event_o)
  );

  // Control pulses and levels
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_ctl_check
    `SGI_ASSERT_KNOWN(ctl_known_a, ctl_i[c])
    `SGI_ASSERT(ctl_class_a, $onehot0({ctl_i[c].run, ctl_i[c].fill, ctl_i[c].verify}))
    `SGI_ASSERT(ctl_decode_wait_a, ctl_i[c].decode_wait |-> ctl_i[c].fill)
    `SGI_ASSERT(error_once_a, status_o[c].bus_error |=> !status_o[c].bus_error)
    `SGI_ASSERT(ecc_error_once_a, status_o[c].ecc_error |=> !status_o[c].ecc_error)
    `SGI_ASSERT(ecc_pulse_one_a, !(status_o[c].ecc_error && status_o[c].ecc_corrected))
  end

  `SGI_ASSERT_KNOWN(rvalid_known_a, m_axi_rvalid_i)
  `SGI_ASSERT_KNOWN(arready_known_a, m_axi_arready_i)

endmodule
