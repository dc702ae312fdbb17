// Fail-log testbench interface

interface faillog_if (
    input logic clk_i
);
  import sgi_pkg::*;

  logic                                            rst_ni;
  glob_cfg_t                                       glob_cfg;
  chan_cfg_t   [NUM_CHANNELS-1:0]                  chan_cfg;
  logic        [NUM_CHANNELS-1:0]                  job_start;
  logic        [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec_valid;
  fail_rec_t   [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec;
  log_status_t [NUM_CHANNELS-1:0]                  log_status;
  logic        [            31:0]                  wptr;
  logic                                            error;

  logic                                            awvalid;
  logic                                            awready;
  logic        [    AXI_ID_W-1:0]                  awid;
  logic        [  AXI_ADDR_W-1:0]                  awaddr;
  logic        [             7:0]                  awlen;
  logic        [             2:0]                  awsize;
  logic        [             1:0]                  awburst;
  logic        [             3:0]                  awcache;
  logic        [             2:0]                  awprot;
  logic                                            wvalid;
  logic                                            wready;
  logic        [  AXI_DATA_W-1:0]                  wdata;
  logic        [AXI_DATA_W/8-1:0]                  wstrb;
  logic                                            wlast;
  logic                                            bvalid;
  logic                                            bready;
  logic        [    AXI_ID_W-1:0]                  bid;
  logic        [             1:0]                  bresp;

  // Cycles in which a staged record moved as the log was enabled
  int unsigned                                     enable_moves;

  // Cycles in which a fail record was left out and a DATA record of the same cycle took its slot
  int unsigned                                     skipped_pairs;
endinterface
