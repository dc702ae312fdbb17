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
      .m_axi_rlast_i  (vif.rlast),
      .ecc_inject_i        (vif.ecc_inject),
      .ecc_inject_applied_o(vif.ecc_inject_applied),
      .ecc_event_o         (vif.ecc_event)
  );

  // Watch the channels' burst requests for the decode wait check
  assign vif.burst_req = dut.req;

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

  // Record every enabled bank cycle at its clock edge, and pass the test's
  // flips to the RAM models half a cycle ahead of the edge they act on. At
  // most one request per RAM and kind is served in a cycle.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_ram
    always @(posedge clk) begin
      ram_access_t access;
      if ((env != null) && ((dut.u_prefetch.g_bank[b].u_bank.u_ram.en_i === 1'b1)
                            || (dut.u_prefetch.g_bank[b].u_bank.u_check_ram.en_i === 1'b1))) begin
        access.cycle = env.cycle;
        access.bank  = b;
        access.write = (dut.u_prefetch.g_bank[b].u_bank.u_ram.we_i === 1'b1);
        access.row   = int'(dut.u_prefetch.g_bank[b].u_bank.u_ram.addr_i);
        access.data  = dut.u_prefetch.g_bank[b].u_bank.u_ram.wdata_i;
        access.check = dut.u_prefetch.g_bank[b].u_bank.u_check_ram.wdata_i;
        access.ports_match =
            (dut.u_prefetch.g_bank[b].u_bank.u_ram.en_i === dut.u_prefetch.g_bank[b].u_bank.u_check_ram.en_i)
            && (dut.u_prefetch.g_bank[b].u_bank.u_ram.we_i === dut.u_prefetch.g_bank[b].u_bank.u_check_ram.we_i)
            && (dut.u_prefetch.g_bank[b].u_bank.u_ram.addr_i
                === dut.u_prefetch.g_bank[b].u_bank.u_check_ram.addr_i);
        ram_accesses.push_back(access);
      end
    end

    always @(negedge clk) begin
      bit        served[2][2];
      ram_flip_t flip;
      #1;
      served = '{default: 1'b0};
      for (int i = 0; (env != null) && (i < ram_requests.size());) begin
        flip = ram_requests[i];
        if ((flip.bank != b) || served[flip.check_ram][int'(flip.kind)]) begin
          i++;
          continue;
        end
        case ({flip.check_ram, flip.kind == FLIP_NEXT_WRITE})
          2'b00: dut.u_prefetch.g_bank[b].u_bank.u_ram.flip_stored(flip.row, flip.mask);
          2'b01: dut.u_prefetch.g_bank[b].u_bank.u_ram.flip_next_write(flip.row, flip.mask);
          2'b10: dut.u_prefetch.g_bank[b].u_bank.u_check_ram.flip_stored(flip.row, flip.mask[CHECK_RAM_W-1:0]);
          default: dut.u_prefetch.g_bank[b].u_bank.u_check_ram.flip_next_write(flip.row, flip.mask[CHECK_RAM_W-1:0]);
        endcase
        served[flip.check_ram][int'(flip.kind)] = 1'b1;
        flip.cycle = env.cycle;
        ram_flips.push_back(flip);
        ram_requests.delete(i);
      end
    end
  end

  // Compare the RAM models' own counts with the cycles seen at their ports
  event counts_due;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_count
    int unsigned reads [BANK_ROWS];
    int unsigned writes[BANK_ROWS];

    always @(posedge clk) begin
      if (dut.u_prefetch.g_bank[b].u_bank.u_ram.en_i === 1'b1) begin
        if (dut.u_prefetch.g_bank[b].u_bank.u_ram.we_i === 1'b1) begin
          writes[dut.u_prefetch.g_bank[b].u_bank.u_ram.addr_i]++;
        end else begin
          reads[dut.u_prefetch.g_bank[b].u_bank.u_ram.addr_i]++;
        end
      end
    end

    always @(counts_due) begin
      for (int row = 0; row < BANK_ROWS; row++) begin
        if ((dut.u_prefetch.g_bank[b].u_bank.u_ram.read_count(row) != reads[row])
            || (dut.u_prefetch.g_bank[b].u_bank.u_ram.write_count(row) != writes[row])
            || (dut.u_prefetch.g_bank[b].u_bank.u_check_ram.read_count(row) != reads[row])
            || (dut.u_prefetch.g_bank[b].u_bank.u_check_ram.write_count(row) != writes[row])) begin
          env.check.fail($sformatf("bank %0d row %0d: RAM models count %0d and %0d reads, %0d and %0d writes, the ports showed %0d and %0d",
                         b, row, dut.u_prefetch.g_bank[b].u_bank.u_ram.read_count(row),
                         dut.u_prefetch.g_bank[b].u_bank.u_check_ram.read_count(row),
                         dut.u_prefetch.g_bank[b].u_bank.u_ram.write_count(row),
                         dut.u_prefetch.g_bank[b].u_bank.u_check_ram.write_count(row), reads[row],
                         writes[row]));
        end
      end
    end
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
    test_filled_decode_ahead filled_decode_ahead;
    test_fill_decode_wait fill_decode_wait;
    test_ecc_single       ecc_single;
    test_ecc_banks        ecc_banks;
    test_ecc_double       ecc_double;
    test_ecc_inject       ecc_inject;
    test_ecc_inject_rewrite ecc_inject_rewrite;
    test_ecc_inject_error ecc_inject_error;
    test_ecc_commit       ecc_commit;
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
      "filled_decode_ahead": begin
        filled_decode_ahead = new(env);
        chosen              = filled_decode_ahead;
      end
      "fill_decode_wait": begin
        fill_decode_wait = new(env);
        chosen           = fill_decode_wait;
      end
      "ecc_single": begin
        ecc_single = new(env);
        chosen     = ecc_single;
      end
      "ecc_banks": begin
        ecc_banks = new(env);
        chosen    = ecc_banks;
      end
      "ecc_double": begin
        ecc_double = new(env);
        chosen     = ecc_double;
      end
      "ecc_inject": begin
        ecc_inject = new(env);
        chosen     = ecc_inject;
      end
      "ecc_inject_rewrite": begin
        ecc_inject_rewrite = new(env);
        chosen             = ecc_inject_rewrite;
      end
      "ecc_inject_error": begin
        ecc_inject_error = new(env);
        chosen           = ecc_inject_error;
      end
      "ecc_commit": begin
        ecc_commit = new(env);
        chosen     = ecc_commit;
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
      -> counts_due;
      #1;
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
