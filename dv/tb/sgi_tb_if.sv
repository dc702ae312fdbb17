// Testbench interfaces

interface sgi_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [12:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  logic        rst_n;
endinterface

interface sgi_axi_if (
    input logic clk
);
  logic         arvalid;
  logic         arready;
  logic [  3:0] arid;
  logic [ 39:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic [  3:0] arcache;
  logic [  2:0] arprot;
  logic         rvalid;
  logic         rready;
  logic [  3:0] rid;
  logic [127:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;
  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 39:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
endinterface

// One channel: wrapper pins, OCC and PRM handshakes
interface sgi_wrap_if (
    input logic clk
);
  logic        wrck;
  logic        wrstn;
  logic        selectwir;
  logic        shiftwr;
  logic        capturewr;
  logic        updatewr;
  logic        wsi;
  logic        wso;
  logic [31:0] wpi;
  logic [31:0] wpo;
  logic [ 3:0] dcmp;
  logic        occ_req;
  logic        occ_ack;
  logic [ 1:0] occ_pulses;
  logic [ 7:0] occ_spacing;
  logic        occ_los;
  logic        quiesce_req;
  logic        quiesce_ack;
  logic        isolate_req;
  logic        isolate_ack;
endinterface
