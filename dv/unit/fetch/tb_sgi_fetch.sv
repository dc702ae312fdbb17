// Fetch path testbench

module tb_sgi_fetch;
  import sgi_pkg::*;
  import fetch_tb_pkg::*;

  logic clk;
  int   max_cycles;

  fetch_if vif (.clk_i(clk));

  sgi_fetch dut (
      .clk_i          (clk),
      .rst_ni         (vif.rst_ni),
      .chan_cfg_i     (vif.chan_cfg),
      .ctl_i          (vif.ctl),
      .status_o       (vif.status),
      .ecc_inject_i        ('0),
      .ecc_inject_applied_o(),
      .ecc_event_o         (),
      .line_valid_o   (vif.line_valid),
      .line_data_o    (vif.line_data),
      .line_ready_i   (vif.line_ready),
      .m_axi_arvalid_o(vif.arvalid),
      .m_axi_arready_i(vif.arready),
      .m_axi_arid_o   (vif.arid),
      .m_axi_araddr_o (vif.araddr),
      .m_axi_arlen_o  (vif.arlen),
      .m_axi_arsize_o (vif.arsize),
      .m_axi_arburst_o(vif.arburst),
      .m_axi_arcache_o(vif.arcache),
      .m_axi_arprot_o (vif.arprot),
      .m_axi_rvalid_i (vif.rvalid),
      .m_axi_rready_o (vif.rready),
      .m_axi_rid_i    (vif.rid),
      .m_axi_rdata_i  (vif.rdata),
      .m_axi_rresp_i  (vif.rresp),
      .m_axi_rlast_i  (vif.rlast)
  );

  fetch_env  env;
  fetch_test test;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Step the environment at every falling edge
  always @(negedge clk) begin
    if (env != null) env.step();
  end

  // Stop a test that hangs
  initial begin
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  function automatic fetch_test make_test(string name, fetch_env env);
    fetch_test            chosen;
    test_unaligned_start  unaligned_start;
    test_end_mid_burst    end_mid_burst;
    test_page_split       page_split;
    test_all_channels     all_channels;
    test_flush_pending_ar flush_pending_ar;
    test_flush_in_flight  flush_in_flight;
    test_restart_stale    restart_stale;
    test_rlast_flush_edge rlast_flush_edge;
    test_stale_error      stale_error;
    test_bank_runs        bank_runs;
    test_delivery         delivery;
    test_reset            reset;
    test_random           random;
    test_worst_bank_run   worst_bank_run;
    test_list_overflow    list_overflow;
    test_grant_exit_edge  grant_exit_edge;
    test_pass             pass;
    test_reserve          reserve;
    test_pass_bound       pass_bound;
    case (name)
      "unaligned_start": begin
        unaligned_start = new(env);
        chosen = unaligned_start;
      end
      "end_mid_burst": begin
        end_mid_burst = new(env);
        chosen = end_mid_burst;
      end
      "page_split": begin
        page_split = new(env);
        chosen = page_split;
      end
      "all_channels": begin
        all_channels = new(env);
        chosen = all_channels;
      end
      "flush_pending_ar": begin
        flush_pending_ar = new(env);
        chosen = flush_pending_ar;
      end
      "flush_in_flight": begin
        flush_in_flight = new(env);
        chosen = flush_in_flight;
      end
      "restart_stale": begin
        restart_stale = new(env);
        chosen = restart_stale;
      end
      "rlast_flush_edge": begin
        rlast_flush_edge = new(env);
        chosen = rlast_flush_edge;
      end
      "stale_error": begin
        stale_error = new(env);
        chosen = stale_error;
      end
      "bank_runs": begin
        bank_runs = new(env);
        chosen = bank_runs;
      end
      "delivery": begin
        delivery = new(env, 300);
        chosen   = delivery;
      end
      "delivery_spread": begin
        delivery = new(env, 100);
        chosen   = delivery;
      end
      "reset": begin
        reset  = new(env);
        chosen = reset;
      end
      "random": begin
        random = new(env);
        chosen = random;
      end
      "worst_bank_run": begin
        worst_bank_run = new(env);
        chosen = worst_bank_run;
      end
      "list_overflow": begin
        list_overflow = new(env);
        chosen = list_overflow;
      end
      "grant_exit_edge": begin
        grant_exit_edge = new(env);
        chosen = grant_exit_edge;
      end
      "pass": begin
        pass   = new(env);
        chosen = pass;
      end
      "reserve": begin
        reserve = new(env);
        chosen  = reserve;
      end
      "pass_bound": begin
        pass_bound = new(env);
        chosen     = pass_bound;
      end
      default: chosen = null;
    endcase
    return chosen;
  endfunction

  initial begin
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    vif.rst_ni = 1'b0;
    #1;
    env = new(vif);
    env.drive_idle();
    test = make_test(name, env);
    if (test == null) begin
      $display("TEST FAILED");
      $fatal(1, "unknown test %s", name);
    end else begin
      $display("test %s on %0d channels, %0d slots, rings of %0d lines", name, NUM_CHANNELS,
               NUM_SLOTS, RING_LINES);

      // Leave reset, run the test and let every read return
      repeat (4) @(posedge clk);
      vif.rst_ni = 1'b1;
      @(posedge clk);
      test.body();
      $display("test body done at cycle %0d", env.cycle);
      env.drain();
      env.report();
      if (test.passed()) begin
        $display("TEST PASSED");
        $finish;
      end else begin
        $display("TEST FAILED");
        $fatal(1, "%0d checks failed", env.check.errors);
      end
    end
  end

endmodule
