// Fail-log writer testbench

module tb_sgi_faillog;
  import sgi_pkg::*;
  import faillog_tb_pkg::*;

  logic clk;
  int   max_cycles;

  faillog_if vif (.clk_i(clk));

  sgi_faillog dut (
      .clk_i          (clk),
      .rst_ni         (vif.rst_ni),
      .glob_cfg_i     (vif.glob_cfg),
      .chan_cfg_i     (vif.chan_cfg),
      .job_start_i    (vif.job_start),
      .rec_valid_i    (vif.rec_valid),
      .rec_i          (vif.rec),
      .log_status_o   (vif.log_status),
      .wptr_o         (vif.wptr),
      .error_o        (vif.error),
      .m_axi_awvalid_o(vif.awvalid),
      .m_axi_awready_i(vif.awready),
      .m_axi_awid_o   (vif.awid),
      .m_axi_awaddr_o (vif.awaddr),
      .m_axi_awlen_o  (vif.awlen),
      .m_axi_awsize_o (vif.awsize),
      .m_axi_awburst_o(vif.awburst),
      .m_axi_awcache_o(vif.awcache),
      .m_axi_awprot_o (vif.awprot),
      .m_axi_wvalid_o (vif.wvalid),
      .m_axi_wready_i (vif.wready),
      .m_axi_wdata_o  (vif.wdata),
      .m_axi_wstrb_o  (vif.wstrb),
      .m_axi_wlast_o  (vif.wlast),
      .m_axi_bvalid_i (vif.bvalid),
      .m_axi_bready_o (vif.bready),
      .m_axi_bid_i    (vif.bid),
      .m_axi_bresp_i  (vif.bresp)
  );

  faillog_env  env;
  faillog_test test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count the cycles in which a record moves into the record queue as the log is enabled,
  // so that the test knows it reached that case
  initial vif.enable_moves = 0;
  always @(posedge clk) begin
    if (vif.rst_ni && dut.enable_edge && dut.move_any) vif.enable_moves++;
  end

  // Count the cycles that leave out a fail record in front of a DATA record of the same cycle
  initial vif.skipped_pairs = 0;
  always @(posedge clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (vif.rst_ni && dut.skip[c] && vif.rec_valid[c][1]) vif.skipped_pairs++;
    end
  end

  // Step the environment at every falling edge
  always @(negedge clk) begin
    if (env != null) env.step();
  end

  // Stop a test that hangs
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 2000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  function automatic faillog_test make_test(string name, faillog_env env);
    faillog_test       chosen;
    test_calm          calm;
    test_ring_fill     ring_fill;
    test_backpressure  backpressure;
    test_bus_error     bus_error;
    test_disabled      disabled;
    test_reset         reset;
    test_random        random;
    test_data_disabled data_disabled;
    test_cap_dump      cap_dump;
    test_error_dump    error_dump;
    test_drop_data     drop_data;
    test_enable_move   enable_move;
    case (name)
      "calm": begin
        calm   = new(env);
        chosen = calm;
      end
      "ring_fill": begin
        ring_fill = new(env);
        chosen    = ring_fill;
      end
      "backpressure": begin
        backpressure = new(env);
        chosen       = backpressure;
      end
      "bus_error": begin
        bus_error = new(env);
        chosen    = bus_error;
      end
      "disabled": begin
        disabled = new(env);
        chosen   = disabled;
      end
      "reset": begin
        reset  = new(env);
        chosen = reset;
      end
      "random": begin
        random = new(env);
        chosen = random;
      end
      "data_disabled": begin
        data_disabled = new(env);
        chosen        = data_disabled;
      end
      "cap_dump": begin
        cap_dump = new(env);
        chosen   = cap_dump;
      end
      "error_dump": begin
        error_dump = new(env);
        chosen     = error_dump;
      end
      "drop_data": begin
        drop_data = new(env);
        chosen    = drop_data;
      end
      "enable_move": begin
        enable_move = new(env);
        chosen      = enable_move;
      end
      default: chosen = null;
    endcase
    return chosen;
  endfunction

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    vif.rst_ni = 1'b0;
    env = new(vif);
    env.drive_idle();
    env.request_reset(4, 1'b0);
    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", name);
    end else begin
      $display("test %s on %0d channels", name, NUM_CHANNELS);
      repeat (8) @(posedge clk);
      test.body();
      $display("test body done at cycle %0d", env.cycle);
      env.finish();
      env.report();
      if (test.passed()) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED");
        $fatal(1, "%0d checks failed", env.model.errors);
      end
    end
  end

endmodule
