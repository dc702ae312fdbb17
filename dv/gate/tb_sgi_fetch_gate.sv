// Fetch path reset from unknown state

module tb_sgi_fetch_gate;
  import sgi_pkg::*;

  localparam int ClkPeriod = 10;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 64;

  logic                                             clk;
  logic                                             rst_n;

  chan_cfg_t     [NUM_CHANNELS-1:0]                 chan_cfg;
  fetch_ctl_t    [NUM_CHANNELS-1:0]                 ctl;
  fetch_status_t [NUM_CHANNELS-1:0]                 status;
  logic          [NUM_CHANNELS-1:0]                 line_valid;
  logic          [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] line_data;
  logic          [NUM_CHANNELS-1:0]                 line_ready;

  logic                                             arvalid;
  logic                                             arready;
  logic          [    AXI_ID_W-1:0]                 arid;
  logic          [  AXI_ADDR_W-1:0]                 araddr;
  logic          [             7:0]                 arlen;
  logic          [             2:0]                 arsize;
  logic          [             1:0]                 arburst;
  logic          [             3:0]                 arcache;
  logic          [             2:0]                 arprot;
  logic                                             rvalid;
  logic                                             rready;
  logic          [    AXI_ID_W-1:0]                 rid;
  logic          [  AXI_DATA_W-1:0]                 rdata;
  logic          [             1:0]                 rresp;
  logic                                             rlast;

  ecc_inject_t                                      ecc_inject;
  logic                                             inject_applied;
  ecc_event_t    [   NUM_BANKS-1:0]                 ecc_event;
  logic          [   NUM_BANKS-1:0]                 event_flags;

  int                                               errors;
  int                                               checks;

  sgi_fetch dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .chan_cfg_i          (chan_cfg),
      .ctl_i               (ctl),
      .status_o            (status),
      .line_valid_o        (line_valid),
      .line_data_o         (line_data),
      .line_ready_i        (line_ready),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready),
      .m_axi_rid_i         (rid),
      .m_axi_rdata_i       (rdata),
      .m_axi_rresp_i       (rresp),
      .m_axi_rlast_i       (rlast),
      .ecc_inject_i        (ecc_inject),
      .ecc_inject_applied_o(inject_applied),
      .ecc_event_o         (ecc_event)
  );

  // Event flags are controls, rows and syndromes are read only beside them
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      event_flags[b] = ecc_event[b].corrected || ecc_event[b].uncorrectable;
    end
  end

  `include "gate_checks.svh"

  // Fail on a valid or ready that is not low in reset
  task automatic check_low(string name, logic [63:0] value);
    checks++;
    if (value !== '0) begin
      errors++;
      $error("gate: %s is %0b in reset", name, value);
    end
  endtask

  // Check every control output
  task automatic check_controls();
    check_control("status_o", 512'(status));
    check_control("line_valid_o", 512'(line_valid));
    check_control("m_axi_arvalid_o", 512'(arvalid));
    check_control("m_axi_rready_o", 512'(rready));
    check_control("ecc_inject_applied_o", 512'(inject_applied));
    check_control("ecc_event_o flags", 512'(event_flags));
  endtask

  // Count unknown bits of the outputs that are read only beside a valid
  function automatic int unknown_data_bits();
    logic [NUM_CHANNELS*AXI_DATA_W+AXI_ID_W+AXI_ADDR_W+8+3+2+4+3-1:0] data;
    int count;
    data  = {line_data, arid, araddr, arlen, arsize, arburst, arcache, arprot};
    count = 0;
    foreach (data[i]) if ($isunknown(data[i])) count++;
    return count;
  endfunction

  initial begin
    // Hold every input idle and the reset asserted from time 0
    rst_n      = 1'b0;
    chan_cfg   = '0;
    ctl        = '0;
    line_ready = '0;
    arready    = 1'b0;
    rvalid     = 1'b0;
    rid        = '0;
    rdata      = '0;
    rresp      = '0;
    rlast      = 1'b0;
    ecc_inject = '0;
    errors     = 0;
    checks     = 0;
    $display("gate: reset asserted, every register starts unknown");

    // Check the outputs in reset
    repeat (ResetCycles) @(negedge clk);
    check_controls();
    check_low("line_valid_o", 64'(line_valid));
    check_low("m_axi_arvalid_o", 64'(arvalid));
    check_low("m_axi_rready_o", 64'(rready));
    check_low("ecc_inject_applied_o", 64'(inject_applied));
    check_low("ecc_event_o flags", 64'(event_flags));
    $display("gate: %0d unknown or active control values in reset", errors);

    release_and_check();
  end
endmodule
