// Fetch path testbench classes

package fetch_tb_pkg;
  import sgi_pkg::*;
  import ecc_model_pkg::*;

  localparam int unsigned PAGE_LINES = 4096 / LINE_BYTES;
  localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFF_W;

  // Lines of the line buffer in front of each channel, from the fetch path
  // document; the first fill check counts them apart from the ring
  localparam int unsigned BUFFER_LINES = 4;

  // Entries of each channel's in-order list, from the fetch path document
`ifdef SGI_SMALL
  localparam int unsigned LIST_DEPTH = 4;
`else
  localparam int unsigned LIST_DEPTH = 8;
`endif

  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [AXI_DATA_W-1:0] line_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;

  // Memory contents: each line holds its own address and a hash of it, so
  // a line of another program or another place is never taken for it
  function automatic line_t line_value(line_addr_t line);
    logic [63:0] hash;
    hash = 64'(line) * 64'h9E37_79B9_7F4A_7C15;
    hash = hash ^ (hash >> 29);
    hash = hash * 64'hBF58_476D_1CE4_E5B9;
    hash = hash ^ (hash >> 32);
    return {hash, 28'hF37_CA11, line};
  endfunction

  `include "fetch_job.svh"
  `include "fetch_mem.svh"
  `include "fetch_consumer.svh"
  `include "fetch_checker.svh"
  `include "fetch_ecc.svh"
  `include "fetch_env.svh"
  `include "fetch_tests.svh"
  `include "fetch_ecc_tests.svh"

endpackage
