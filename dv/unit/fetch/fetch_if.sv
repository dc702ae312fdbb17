// Fetch path testbench interface

interface fetch_if (
    input logic clk_i
);
  import sgi_pkg::*;

  logic                                             rst_ni;

  // Channel side
  chan_cfg_t     [NUM_CHANNELS-1:0]                 chan_cfg;
  fetch_ctl_t    [NUM_CHANNELS-1:0]                 ctl;
  fetch_status_t [NUM_CHANNELS-1:0]                 status;
  logic          [NUM_CHANNELS-1:0]                 line_valid;
  logic          [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] line_data;
  logic          [NUM_CHANNELS-1:0]                 line_ready;

  // Burst requests to the read manager, watched only
  logic          [NUM_CHANNELS-1:0]                 burst_req;

  // Ring ECC
  ecc_inject_t                                      ecc_inject;
  logic                                             ecc_inject_applied;
  ecc_event_t    [   NUM_BANKS-1:0]                 ecc_event;

  // AXI4 read address
  logic                                             arvalid;
  logic                                             arready;
  logic          [    AXI_ID_W-1:0]                 arid;
  logic          [  AXI_ADDR_W-1:0]                 araddr;
  logic          [             7:0]                 arlen;
  logic          [             2:0]                 arsize;
  logic          [             1:0]                 arburst;
  logic          [             3:0]                 arcache;
  logic          [             2:0]                 arprot;

  // AXI4 read data
  logic                                             rvalid;
  logic                                             rready;
  logic          [    AXI_ID_W-1:0]                 rid;
  logic          [  AXI_DATA_W-1:0]                 rdata;
  logic          [             1:0]                 rresp;
  logic                                             rlast;

endinterface
