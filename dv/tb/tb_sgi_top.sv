// Sweetgum-IST top-level testbench

module tb_sgi_top;
  import sgi_pkg::*;
  import sgi_tb_pkg::*;

  logic                                clk;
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

  sgi_apb_if apb (.clk(clk));
  sgi_axi_if axi (.clk(clk));

  // Clock
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  sgi_top dut (
      .clk_i            (clk),
      .rst_ni           (apb.rst_n),
      .psel_i           (apb.psel),
      .penable_i        (apb.penable),
      .pwrite_i         (apb.pwrite),
      .paddr_i          (apb.paddr),
      .pwdata_i         (apb.pwdata),
      .pstrb_i          (apb.pstrb),
      .pprot_i          (apb.pprot),
      .prdata_o         (apb.prdata),
      .pready_o         (apb.pready),
      .pslverr_o        (apb.pslverr),
      .irq_o            (apb.irq),
      .m_axi_arvalid_o  (axi.arvalid),
      .m_axi_arready_i  (axi.arready),
      .m_axi_arid_o     (axi.arid),
      .m_axi_araddr_o   (axi.araddr),
      .m_axi_arlen_o    (axi.arlen),
      .m_axi_arsize_o   (axi.arsize),
      .m_axi_arburst_o  (axi.arburst),
      .m_axi_arcache_o  (axi.arcache),
      .m_axi_arprot_o   (axi.arprot),
      .m_axi_rvalid_i   (axi.rvalid),
      .m_axi_rready_o   (axi.rready),
      .m_axi_rid_i      (axi.rid),
      .m_axi_rdata_i    (axi.rdata),
      .m_axi_rresp_i    (axi.rresp),
      .m_axi_rlast_i    (axi.rlast),
      .m_axi_awvalid_o  (axi.awvalid),
      .m_axi_awready_i  (axi.awready),
      .m_axi_awid_o     (axi.awid),
      .m_axi_awaddr_o   (axi.awaddr),
      .m_axi_awlen_o    (axi.awlen),
      .m_axi_awsize_o   (axi.awsize),
      .m_axi_awburst_o  (axi.awburst),
      .m_axi_awcache_o  (axi.awcache),
      .m_axi_awprot_o   (axi.awprot),
      .m_axi_wvalid_o   (axi.wvalid),
      .m_axi_wready_i   (axi.wready),
      .m_axi_wdata_o    (axi.wdata),
      .m_axi_wstrb_o    (axi.wstrb),
      .m_axi_wlast_o    (axi.wlast),
      .m_axi_bvalid_i   (axi.bvalid),
      .m_axi_bready_o   (axi.bready),
      .m_axi_bid_i      (axi.bid),
      .m_axi_bresp_i    (axi.bresp),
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

  // One interface per channel
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    sgi_wrap_if wrap (.clk(clk));
    assign wrap.wrck        = wrck[c];
    assign wrap.wrstn       = wrstn[c];
    assign wrap.selectwir   = selectwir[c];
    assign wrap.shiftwr     = shiftwr[c];
    assign wrap.capturewr   = capturewr[c];
    assign wrap.updatewr    = updatewr[c];
    assign wrap.wsi         = wsi[c];
    assign wrap.wpi         = wpi[c];
    assign wrap.dcmp        = dcmp[c];
    assign wrap.occ_req     = occ_req[c];
    assign wrap.occ_pulses  = occ_pulses[c];
    assign wrap.occ_spacing = occ_spacing[c];
    assign wrap.occ_los     = occ_los[c];
    assign wrap.quiesce_req = quiesce_req[c];
    assign wrap.isolate_req = isolate_req[c];
    assign wso[c]           = wrap.wso;
    assign wpo[c]           = wrap.wpo;
    assign occ_ack[c]       = wrap.occ_ack;
    assign quiesce_ack[c]   = wrap.quiesce_ack;
    assign isolate_ack[c]   = wrap.isolate_ack;
    initial sgi_tb_pkg::wrap_vifs[c] = wrap;
  end

  // Reach the RAM models of the prefetch banks by bank number. A synthesized
  // netlist keeps no RAM model, so a gate-level run refuses every call.
`ifdef SGI_GATE
`define TB_RAM(b, check, call) \
    b: $error("tb: the netlist has no RAM model to reach");
`define TB_RAM_COUNT(b, check, call) \
    b: begin $error("tb: the netlist has no RAM model to reach"); return 0; end
`else
`define TB_RAM(b, check, call) \
    b: if (check) dut.u_fetch.u_prefetch.g_bank[b].u_bank.u_check_ram.call(row, mask[31:0]); \
       else dut.u_fetch.u_prefetch.g_bank[b].u_bank.u_ram.call(row, mask);
`define TB_RAM_COUNT(b, check, call) \
    b: return check ? dut.u_fetch.u_prefetch.g_bank[b].u_bank.u_check_ram.call \
                    : dut.u_fetch.u_prefetch.g_bank[b].u_bank.u_ram.call;
`endif

  function automatic void ram_flip_stored(int bank, bit check, int row, bit [127:0] mask);
    case (bank)
      `TB_RAM(0, check, flip_stored)
`ifndef SGI_SMALL
      `TB_RAM(1, check, flip_stored)
      `TB_RAM(2, check, flip_stored)
      `TB_RAM(3, check, flip_stored)
`endif
      default: $error("no prefetch bank %0d", bank);
    endcase
  endfunction

  function automatic void ram_flip_next_write(int bank, bit check, int row, bit [127:0] mask);
    case (bank)
      `TB_RAM(0, check, flip_next_write)
`ifndef SGI_SMALL
      `TB_RAM(1, check, flip_next_write)
      `TB_RAM(2, check, flip_next_write)
      `TB_RAM(3, check, flip_next_write)
`endif
      default: $error("no prefetch bank %0d", bank);
    endcase
  endfunction

  function automatic int unsigned ram_read_count(int bank, bit check, int row);
    case (bank)
      `TB_RAM_COUNT(0, check, read_count(row))
`ifndef SGI_SMALL
      `TB_RAM_COUNT(1, check, read_count(row))
      `TB_RAM_COUNT(2, check, read_count(row))
      `TB_RAM_COUNT(3, check, read_count(row))
`endif
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned ram_write_count(int bank, bit check, int row);
    case (bank)
      `TB_RAM_COUNT(0, check, write_count(row))
`ifndef SGI_SMALL
      `TB_RAM_COUNT(1, check, write_count(row))
      `TB_RAM_COUNT(2, check, write_count(row))
      `TB_RAM_COUNT(3, check, write_count(row))
`endif
      default: return 0;
    endcase
  endfunction

  class tb_ram_port extends sgi_ram_port;
    virtual function void flip_stored(int bank, bit check, int row, bit [127:0] mask);
      ram_flip_stored(bank, check, row, mask);
    endfunction

    virtual function void flip_next_write(int bank, bit check, int row, bit [127:0] mask);
      ram_flip_next_write(bank, check, row, mask);
    endfunction

    virtual function int unsigned read_count(int bank, bit check, int row);
      return ram_read_count(bank, check, row);
    endfunction

    virtual function int unsigned write_count(int bank, bit check, int row);
      return ram_write_count(bank, check, row);
    endfunction
  endclass

  initial begin
    static tb_ram_port port = new();
    sgi_tb_pkg::ram_port = port;
  end

  // Reset falls at time 1, so that the asynchronous reset acts before the first edge
  initial begin
    apb.rst_n = 1'b1;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    #1 apb.rst_n = 1'b0;
  end

  // Run the test named by +TEST
  initial begin
    string    name;
    sgi_env   env;
    sgi_test_base tests;
    if (!$value$plusargs("TEST=%s", name)) name = "reg_map";
    #1;
    env = new(apb, axi);
    for (int c = 0; c < NUM_CHANNELS; c++) env.wrap_vif[c] = sgi_tb_pkg::wrap_vifs[c];
    tests = make_test(env, name);
    tests.run();
    $finish;
  end
endmodule
