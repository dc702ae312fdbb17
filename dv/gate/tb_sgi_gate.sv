// Reset from unknown state

module tb_sgi_gate;
  import sgi_pkg::*;

  localparam int ClkPeriod = 10;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 64;

  logic                                clk;
  logic                                rst_n;

  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic [  APB_ADDR_W-1:0]             paddr;
  logic [  APB_DATA_W-1:0]             pwdata;
  logic [             3:0]             pstrb;
  logic [             2:0]             pprot;
  logic [  APB_DATA_W-1:0]             prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                irq;

  logic                                arvalid;
  logic                                arready;
  logic [    AXI_ID_W-1:0]             arid;
  logic [  AXI_ADDR_W-1:0]             araddr;
  logic [             7:0]             arlen;
  logic [             2:0]             arsize;
  logic [             1:0]             arburst;
  logic [             3:0]             arcache;
  logic [             2:0]             arprot;
  logic                                rvalid;
  logic                                rready;
  logic [    AXI_ID_W-1:0]             rid;
  logic [  AXI_DATA_W-1:0]             rdata;
  logic [             1:0]             rresp;
  logic                                rlast;
  logic                                awvalid;
  logic                                awready;
  logic [    AXI_ID_W-1:0]             awid;
  logic [  AXI_ADDR_W-1:0]             awaddr;
  logic [             7:0]             awlen;
  logic [             2:0]             awsize;
  logic [             1:0]             awburst;
  logic [             3:0]             awcache;
  logic [             2:0]             awprot;
  logic                                wvalid;
  logic                                wready;
  logic [  AXI_DATA_W-1:0]             wdata;
  logic [AXI_DATA_W/8-1:0]             wstrb;
  logic                                wlast;
  logic                                bvalid;
  logic                                bready;
  logic [    AXI_ID_W-1:0]             bid;
  logic [             1:0]             bresp;

  logic [NUM_CHANNELS-1:0]             wrck;
  logic [NUM_CHANNELS-1:0]             wrstn;
  logic [NUM_CHANNELS-1:0]             selectwir;
  logic [NUM_CHANNELS-1:0]             shiftwr;
  logic [NUM_CHANNELS-1:0]             capturewr;
  logic [NUM_CHANNELS-1:0]             updatewr;
  logic [NUM_CHANNELS-1:0]             wsi;
  logic [NUM_CHANNELS-1:0]             wso;
  logic [NUM_CHANNELS-1:0][PORT_W-1:0] wpi;
  logic [NUM_CHANNELS-1:0][PORT_W-1:0] wpo;
  logic [NUM_CHANNELS-1:0][DCMP_W-1:0] dcmp;
  logic [NUM_CHANNELS-1:0]             occ_req;
  logic [NUM_CHANNELS-1:0]             occ_ack;
  logic [NUM_CHANNELS-1:0][       1:0] occ_pulses;
  logic [NUM_CHANNELS-1:0][       7:0] occ_spacing;
  logic [NUM_CHANNELS-1:0]             occ_los;
  logic [NUM_CHANNELS-1:0]             quiesce_req;
  logic [NUM_CHANNELS-1:0]             quiesce_ack;
  logic [NUM_CHANNELS-1:0]             isolate_req;
  logic [NUM_CHANNELS-1:0]             isolate_ack;

  int                                  errors;
  int                                  checks;

  sgi_top dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (pprot),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .irq_o            (irq),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .wrck_o           (wrck),
      .wrstn_o          (wrstn),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso),
      .wpi_o            (wpi),
      .wpo_i            (wpo),
      .dcmp_o           (dcmp),
      .occ_req_o        (occ_req),
      .occ_ack_i        (occ_ack),
      .occ_pulses_o     (occ_pulses),
      .occ_spacing_o    (occ_spacing),
      .occ_los_o        (occ_los),
      .prm_quiesce_req_o(quiesce_req),
      .prm_quiesce_ack_i(quiesce_ack),
      .prm_isolate_req_o(isolate_req),
      .prm_isolate_ack_i(isolate_ack)
  );

  `include "gate_checks.svh"

  // Check every control output
  task automatic check_controls();
    check_control("pready_o", 64'(pready));
    check_control("irq_o", 64'(irq));
    check_control("m_axi_arvalid_o", 64'(arvalid));
    check_control("m_axi_rready_o", 64'(rready));
    check_control("m_axi_awvalid_o", 64'(awvalid));
    check_control("m_axi_wvalid_o", 64'(wvalid));
    check_control("m_axi_bready_o", 64'(bready));
    check_control("wrck_o", 64'(wrck));
    check_control("wrstn_o", 64'(wrstn));
    check_control("selectwir_o", 64'(selectwir));
    check_control("shiftwr_o", 64'(shiftwr));
    check_control("capturewr_o", 64'(capturewr));
    check_control("updatewr_o", 64'(updatewr));
    check_control("dcmp_o", 64'(dcmp));
    check_control("occ_req_o", 64'(occ_req));
    check_control("prm_quiesce_req_o", 64'(quiesce_req));
    check_control("prm_isolate_req_o", 64'(isolate_req));
  endtask

  // Count unknown bits of the outputs that are read only beside a valid or a strobe
  function automatic int unknown_data_bits();
    logic [2047:0] data;
    int count;
    data = {
      prdata,
      pslverr,
      arid,
      araddr,
      arlen,
      arsize,
      arburst,
      arcache,
      arprot,
      awid,
      awaddr,
      awlen,
      awsize,
      awburst,
      awcache,
      awprot,
      wdata,
      wstrb,
      wlast,
      wsi,
      wpi,
      occ_pulses,
      occ_spacing,
      occ_los
    };
    count = 0;
    foreach (data[i]) if ($isunknown(data[i])) count++;
    return count;
  endfunction

  initial begin
    // Hold every input idle and the reset asserted from time 0
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    pprot       = '0;
    arready     = 1'b0;
    rvalid      = 1'b0;
    rid         = '0;
    rdata       = '0;
    rresp       = '0;
    rlast       = 1'b0;
    awready     = 1'b0;
    wready      = 1'b0;
    bvalid      = 1'b0;
    bid         = '0;
    bresp       = '0;
    wso         = '0;
    wpo         = '0;
    occ_ack     = '0;
    quiesce_ack = '0;
    isolate_ack = '0;
    errors      = 0;
    checks      = 0;
    $display("gate: reset asserted, every register starts unknown");

    // Check the outputs in reset
    repeat (ResetCycles) @(negedge clk);
    check_controls();
    $display("gate: %0d unknown control values in reset", errors);

    release_and_check();
  end
endmodule
