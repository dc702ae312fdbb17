// Aborts, handshakes, resets, fail log and delivery

class sgi_test_aborts extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "abort_states": test_abort_states();
      "abort_reads": test_abort_reads();
      "handshakes": test_handshakes();
      "reset_traffic": test_reset_traffic();
      "random_state": test_random_state();
      "log_overflow": test_log_overflow();
      "delivery": test_delivery();
      "boundary_waits": test_boundary_waits();
      default: super.body();
    endcase
  endtask

  // DCMP ahead of the first step, so that an abort must also clear dcmp_o
  function sgi_program leveled(sgi_program prog, bit [3:0] level, bit [3:0] follow);
    prog.insert_dcmp(0, level, follow);
    prog.pack();
    return prog;
  endfunction

  task automatic test_abort_states();
    int c = urand(0, NCH - 1);
    int h = (c + 3) % NCH;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;

    // WAIT: the budget is held by another channel
    begin
      sgi_job hold = new_job("hold", h, end_only(), 40'h60_0000_0000, RES_CORE_MODE);
      sgi_job job = new_job("abort_wait", c, end_only(), 40'h60_0010_0000, RES_CORE_MODE);
      hold.weight = 'hFFF & 'hFF;
      env.wr(A_BUDGET, 'hFF);
      env.agent[h].quiesce.rise_min = 600;
      env.agent[h].quiesce.rise_max = 600;
      job.weight = 10;
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(hold);
      env.wait_state(h, ST_PREP, 200);
      env.start_job(job);
      env.wait_state(c, ST_WAIT, 100);
      env.abort_job(job);
      env.wait_job(job, 500);
      env.check_job(job);
      sgi_report::check(job.end_stamp == 64'(env.timer_of(job.abort_cycle)), name, $sformatf(
                        "abort in WAIT posted at timer %0d, expected %0d",
                        job.end_stamp,
                        env.timer_of(
                            job.abort_cycle
                        )
                        ));
      sgi_report::check(quiesce_rise(c, job.start_cycle) < 0, name,
                        "job aborted in WAIT was admitted");
      env.wait_job(hold, 5000);
      env.check_job(hold);
      env.agent[h].quiesce.rise_min = 1;
      env.agent[h].quiesce.rise_max = 8;
      env.wr(A_BUDGET, 'hFFF);
    end

    // PREP: the quiesce acknowledge is slow
    begin
      sgi_job job = new_job("abort_prep", c, end_only(), 40'h60_0020_0000, RES_CORE_MODE);
      env.agent[c].quiesce.rise_min = 400;
      env.agent[c].quiesce.rise_max = 400;
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(job);
      env.wait_state(c, ST_PREP, 200);
      env.wait_cycles(urand(10, 100));
      env.abort_job(job);
      env.wait_job(job, 3000);
      env.check_job(job);
      env.agent[c].quiesce.rise_min = 1;
      env.agent[c].quiesce.rise_max = 8;
    end

    // ARMED: a timed job waiting for its start time
    begin
      sgi_job job = timed_job("abort_armed", c, timer_now() + 3000, 0, 0);
      env.wr(A_PREP_LEAD, 2800);
      job.expect_cause = CA_HOST_ABORT;
      env.arm_timed(job);
      env.wait_state(c, ST_ARMED, 3000);
      env.wait_cycles(urand(5, 50));
      env.abort_job(job);
      env.wait_job(job, 3000);
      env.check_job(job);
      check_latency(job);
      env.wr(A_PREP_LEAD, 'h1000);
    end

    // RUN: at random points of a long program
    for (int k = 0; k < 4; k++) begin
      sgi_job job = new_job(
          $sformatf(
              "abort_run%0d", k
          ),
          c,
          leveled(
              long_scan(c, "long", 6, urand(2, 8)), 4'(k + 1), 4'b1000
          ),
          40'h60_1000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(job);
      env.wait_state(c, ST_RUN, 5000);
      env.wait_cycles(urand(1, 300));
      env.abort_job(job);
      env.wait_job(job, 3000);
      env.check_job(job);
      check_latency(job);
    end

    // RUN with an at-speed request waiting for its acknowledge
    begin
      sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
      sgi_job     job;
      longint     raised = -1;
      cfg.atspeed_pct = 100;
      cfg.num_patterns = 3;
      cfg.wbr_access = 0;
      env.agent[c].occ.rise_min = 15;
      env.agent[c].occ.rise_max = 15;
      job = new_job("abort_atspeed", c, leveled(scan_program(c, cfg, "atspeed"), 4'b0001, 4'b1110),
                    40'h60_2000_0000, RES_CORE_MODE);
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(job);
      while (raised < 0 && now_cycle() < job.start_cycle + 20000) begin
        // Mid-cycle, the frame of the cycle before is always in the trace
        @(negedge env.apb_vif.clk);
        if (env.frame(c, now_cycle() - 1).occ_req === 1'b1) raised = now_cycle() - 1;
      end
      env.abort_job(job);
      env.wait_job(job, 3000);
      env.check_job(job);
      check_latency(job);
      require(raised >= 0, "abort while an at-speed request is high");
      env.agent[c].occ.rise_min = 2;
      env.agent[c].occ.rise_max = 6;
    end

    // RELEASE: a slow isolate acknowledge keeps the channel there; the outcome stays
    begin
      sgi_job job = new_job(
          "abort_release", c, short_scan(c, RES_CORE_MODE, "rel"), 40'h60_3000_0000, RES_CORE_MODE
      );
      env.agent[c].isolate.fall_min = 500;
      env.agent[c].isolate.fall_max = 500;
      env.start_job(job);
      env.wait_state(c, ST_RELEASE, 20000);
      env.abort_job(job);
      env.wait_job(job, 3000);
      env.check_job(job);
      env.agent[c].isolate.fall_min = 1;
      env.agent[c].isolate.fall_max = 8;
    end

    // An ABORT after an ILLEGAL_INSTR abort keeps the first cause
    begin
      sgi_program prog = short_scan(c, RES_CORE_MODE, "illegal_then_abort");
      sgi_instr   raw = new();
      sgi_job     job;
      raw.raw.push_back(32'h1700_0000);
      prog.instrs.insert(prog.instrs.size() - 2, raw);
      prog.pack();
      job = new_job("abort_after_illegal", c, prog, 40'h60_4000_0000, RES_CORE_MODE);
      env.agent[c].isolate.fall_min = 500;
      env.agent[c].isolate.fall_max = 500;
      env.start_job(job);
      env.wait_state(c, ST_RELEASE, 20000);
      env.abort_job(job);
      job.abort_cycle = -1;
      env.wait_job(job, 3000);
      env.check_job(job);
      env.agent[c].isolate.fall_min = 1;
      env.agent[c].isolate.fall_max = 8;
    end
    require(env.jobs_checked == 11, "eleven abort jobs checked");
  endtask

  // Abort while reads are in flight, then restart with another program
  task automatic test_abort_reads();
    int restarts = 0;
    int outstanding_at_abort = 0;
    env.mem.lat_min = 250;
    env.mem.lat_max = 300;
    for (int k = 0; k < 6; k++) begin
      int c = urand(0, NCH - 1);
      bit [39:0] base1 = 40'h70_0000_0000 + 40'(k) * 40'h100_0000;
      bit [39:0] base2 = base1 + 40'h80_0000;
      sgi_job first = new_job(
          $sformatf("aborted%0d", k), c, long_scan(c, "big", 12, 2), base1, RES_CORE_MODE
      );
      sgi_job second;
      longint last_old_beat = -1;
      longint first_new_ar = -1;
      first.expect_cause = CA_HOST_ABORT;
      env.start_job(first);
      if (k % 2 == 0) env.wait_cycles(urand(5, 150));
      else begin
        env.wait_state(c, ST_RUN, 20000);
        env.wait_cycles(urand(1, 200));
      end
      if (env.mem.outstanding_reads() > 0) outstanding_at_abort++;
      env.abort_job(first);
      env.wait_job(first, 5000);
      env.check_job(first);

      // Restart at once: stale data must never reach the new job
      second = new_job(
          $sformatf(
              "restart%0d", k
          ),
          c,
          short_scan(
              c, RES_CORE_MODE, "second", 2
          ),
          base2,
          RES_CORE_MODE
      );
      env.start_job(second);
      env.wait_job(second, 30000);
      env.check_job(second);
      restarts++;
      foreach (env.mem.r_log[i]) begin
        bit [39:0] addr = {env.mem.r_log[i].line, 4'h0};
        if (addr >= base1 && addr < base1 + 40'h10_0000) last_old_beat = env.mem.r_log[i].cycle;
      end
      foreach (env.mem.ar_log[i]) begin
        bit [39:0] addr = env.mem.ar_log[i].addr;
        if (first_new_ar < 0 && addr >= base2 && addr < base2 + 40'h10_0000) begin
          first_new_ar = env.mem.ar_log[i].cycle;
        end
      end
      sgi_report::check(first_new_ar > last_old_beat, name, $sformatf(
                        "new job fetched in cycle %0d before the discarded reads returned (%0d)",
                        first_new_ar,
                        last_old_beat
                        ));
    end
    result($sformatf(
           "%0d aborts with reads outstanding, %0d restarts checked", outstanding_at_abort, restarts
           ));
    require(outstanding_at_abort >= 3, "aborts with reads in flight");
  endtask

  task automatic test_handshakes();
    int c = urand(0, NCH - 1);
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.wr(A_HS_TIMEOUT, 300);

    // Quiesce acknowledge after the timeout: taken late and dropped in RELEASE
    begin
      sgi_job job = new_job("quiesce_timeout", c, end_only(), 40'h80_0000_0000, RES_CORE_MODE);
      env.agent[c].quiesce.rise_min = 700;
      env.agent[c].quiesce.rise_max = 700;
      job.expect_cause = CA_QUIESCE_TIMEOUT;
      job.allow_extra = 16'h0400;
      env.start_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      env.agent[c].quiesce.rise_min = 1;
      env.agent[c].quiesce.rise_max = 8;
    end

    // Isolate acknowledge late
    begin
      sgi_job job = new_job("isolate_timeout", c, end_only(), 40'h80_0010_0000, RES_CORE_MODE);
      env.agent[c].isolate.rise_min = 700;
      env.agent[c].isolate.rise_max = 700;
      job.expect_cause = CA_ISOLATE_TIMEOUT;
      job.allow_extra = 16'h0400;
      env.start_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      env.agent[c].isolate.rise_min = 1;
      env.agent[c].isolate.rise_max = 8;
    end

    // Isolation lost in RUN: strobes gated at once
    for (int k = 0; k < 2; k++) begin
      sgi_job job = new_job(
          $sformatf(
              "isolation_lost%0d", k
          ),
          c,
          leveled(
              long_scan(c, "lost", 6, 4), 4'(k + 5), 4'b0011
          ),
          40'h80_1000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.expect_cause = CA_ISOLATION_LOST;
      env.start_job(job);
      env.wait_state(c, ST_RUN, 5000);
      if (k == 0) env.agent[c].isolate.drop_at = now_cycle() + urand(1, 100);
      else env.agent[c].quiesce.drop_at = now_cycle() + urand(1, 100);
      env.wait_job(job, 5000);
      env.check_job(job);
      env.agent[c].isolate.never = 0;
      env.agent[c].quiesce.never = 0;
      if (job.end_cycle >= 0) begin
        job.abort_cycle = job.end_cycle;
        check_latency(job);
      end
    end

    // OCC acknowledge after the window: CAPTURE_TIMEOUT, DRAIN waits for it
    begin
      sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
      sgi_job     job;
      cfg.atspeed_pct = 100;
      cfg.random_steps = 1;
      cfg.idle_pct = 100;
      cfg.num_patterns = 2;
      cfg.wbr_access = 0;
      env.agent[c].occ.rise_min = 90;
      env.agent[c].occ.rise_max = 90;
      job = new_job("capture_timeout", c, scan_program(c, cfg, "late_occ"), 40'h80_2000_0000,
                    RES_CORE_MODE);
      job.expect_cause = CA_CAPTURE_TIMEOUT;
      env.start_job(job);
      env.wait_job(job, 10000);
      env.check_job(job);
      env.agent[c].occ.rise_min = 2;
      env.agent[c].occ.rise_max = 6;
    end

    // OCC acknowledge left high: the next at-speed step cannot raise its request
    begin
      sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
      sgi_job     job;
      cfg.atspeed_pct = 100;
      cfg.random_steps = 1;
      cfg.idle_pct = 100;
      cfg.num_patterns = 3;
      cfg.wbr_access = 0;
      env.agent[c].occ.hold_high = 1;
      job = new_job("occ_ack_high", c, scan_program(c, cfg, "stuck_occ"), 40'h80_3000_0000,
                    RES_CORE_MODE);
      job.expect_cause = CA_CAPTURE_TIMEOUT;
      job.allow_extra = 16'h0400;
      env.start_job(job);
      // The handshake never closes, so DRAIN waits until the OCC lets go
      env.wait_state(c, ST_DRAIN, 10000);
      env.wait_cycles(200);
      // An ABORT in DRAIN keeps the first cause
      env.abort_job(job);
      env.wait_cycles(200);
      begin
        int state;
        env.chan_state(c, state);
        sgi_report::check(
            state == ST_DRAIN, name, $sformatf(
            "channel left DRAIN (%s) before the at-speed handshake closed", state_name(state)));
      end
      env.agent[c].occ.hold_high = 0;
      env.wait_job(job, 10000);
      env.check_job(job);
      env.wait_cycles(20);
    end
    env.wr(A_HS_TIMEOUT, 'h4000);
    require(env.jobs_checked == 6, "six handshake jobs checked");
  endtask

  // Reset in mid-traffic, then transfers in the first cycles after it
  task automatic test_reset_traffic();
    sgi_job        jobs         [$];
    bit     [31:0] data;
    bit            err;
    longint        last;
    int            held_channel;
    env.mem.lat_min = 50;
    env.mem.lat_max = 200;
    for (int i = 0; i < 4; i++) begin
      int c = i * 4 + urand(0, 3);
      sgi_job job = new_job(
          $sformatf(
              "before_reset%0d", i
          ),
          c,
          leveled(
              long_scan(c, "pre", 6, 3), 4'(i + 1), 4'b1000
          ),
          40'h90_0000_0000 + 40'(i) * 40'h10_0000,
          RES_CORE_MODE
      );
      env.start_job(job);
      jobs.push_back(job);
      env.agent[c].isolate.hold_high = chance(50);
    end
    held_channel = jobs[0].channel;
    env.wait_state(held_channel, ST_RUN, 5000);
    env.wait_cycles(urand(1, 500));
    env.agent[held_channel].quiesce.hold_high = 1;
    sgi_report::info(name, $sformatf(
                     "reset in mid-traffic, dcmp_o of ch%0d %h", held_channel, env.frame(
                     held_channel, now_cycle() - 1).dcmp));
    require(env.frame(held_channel, now_cycle() - 1).dcmp != 0,
            "dcmp_o levels set on the pins as the reset comes");
    env.reset_block(3);

    // Setup phase while the block is still in reset
    env.apb.transfer(1'b0, A_ID, 0, 4'h0, data, err, last);
    sgi_report::check(data == TB_ID_VALUE && !err, name, $sformatf(
                      "ID read across reset release: %h err %0b", data, err));
    sgi_report::check(last >= env.out_of_reset_cycle, name, "transfer completed inside reset");
    env.expect_reg(A_BUDGET, 'hFFF, "BUDGET after reset");
    for (int c = 0; c < NCH; c++) env.expect_reg(chan_addr(c, R_STATUS), 0, "STATUS after reset");
    for (int c = 0; c < NCH; c++) env.last_post[c] = -1;

    // A quiesce acknowledge left high across the reset holds the request back
    begin
      sgi_job held = new_job(
          "held_back", held_channel, end_only(), 40'h92_0000_0000, RES_CORE_MODE
      );
      env.wr(A_HS_TIMEOUT, 300);
      held.expect_cause = CA_QUIESCE_TIMEOUT;
      held.allow_extra  = 16'h0400;
      env.start_job(held);
      env.wait_job(held, 3000);
      env.check_job(held);
      sgi_report::check(quiesce_rise(held_channel, held.start_cycle) < 0, name,
                        "quiesce request raised while its acknowledge was still high");
      env.agent[held_channel].quiesce.hold_high = 0;
      env.wr(A_HS_TIMEOUT, 'h4000);
    end
    env.wait_cycles(50);
    for (int c = 0; c < NCH; c++) env.agent[c].isolate.hold_high = 0;

    // Second reset: START as the first transfer after it
    begin
      sgi_program empty = new("empty");
      sgi_job     job = new_job("start_after_reset", 5, empty, 40'h0, RES_CORE_MODE);
      env.wait_cycles(20);
      env.reset_block(3);
      @(negedge env.apb_vif.clk);
      job.prog.base_offset = 0;
      job.prog_len = 0;
      job.wrapper_at_start = env.agent[5 % NCH].wrapper.clone();
      env.write(chan_addr(5, R_CTRL), CTRL_START, 0, last);
      job.start_cycle = last;
      sgi_report::info(
          name, $sformatf(
          "START set up in cycle %0d, first cycle after reset %0d", last - 2, env.out_of_reset_cycle
          ));
      sgi_report::check(last - 2 == env.out_of_reset_cycle, name,
                        "START not set up in the first cycle after reset");
      env.wait_job(job, 5000);
      env.check_job(job);
      sgi_report::check(job.cause() == CA_LENGTH_ERROR, name,
                        "START with PROG_LEN 0 after reset did not end with LENGTH_ERROR");
    end

    // Traffic after reset runs normally
    jobs.delete();
    for (int i = 0; i < 4; i++) begin
      int c = i * 4 + urand(0, 3);
      sgi_job job = new_job(
          $sformatf(
              "after_reset%0d", i
          ),
          c,
          short_scan(
              c, urand(0, 1), "post", 2
          ),
          40'h91_0000_0000 + 40'(i) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.mode = RES_CORE_MODE;
      env.start_job(job);
      jobs.push_back(job);
    end
    finish_jobs(jobs, 50000);
    require(env.jobs_checked == 6, "jobs after reset checked");
  endtask

  // Main path, started from a random register state
  task automatic test_random_state();
    int         c = urand(0, NCH - 1);
    sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
    sgi_job     job;
    cfg.wbr_access = 1;
    cfg.num_patterns = 2;
    job = new_job("random_state", c, scan_program(c, cfg, "rs"), 40'h0A_0000_0000, RES_CORE_MODE);
    env.expect_reg(A_ID, TB_ID_VALUE, "ID");
    env.expect_reg(A_ADMITTED, 0, "ADMITTED after reset");
    for (int k = 0; k < NCH; k++) env.expect_reg(chan_addr(k, R_STATUS), 0, "STATUS after reset");
    env.start_job(job);
    env.wait_job(job, 50000);
    env.check_job(job);
    check_start_timing(job);
    require(env.jobs_checked == 1 && job.pin_cycles_checked > 0, "job checked");
  endtask

  // Fail-log overflow with a back-pressured write channel
  task automatic test_log_overflow();
    sgi_job    jobs[$];
    bit [31:0] data;
    bit [31:0] wptr;
    env.mem.awready_pct = 15;
    env.mem.wready_pct = 20;
    env.mem.bdelay_min = 20;
    env.mem.bdelay_max = 120;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.wr(A_LOG_BASE_LO, 32'h0200_0000);
    env.wr(A_LOG_CTRL, 32'h0000_0601);
    env.mem.ring_base  = 40'h0200_0000;
    env.mem.ring_bytes = 16 * 64;
    for (int i = 0; i < 4; i++) begin
      int         c = i * 3;
      sgi_gen_cfg cfg = random_cfg(RES_BIT_MODE);
      sgi_job     job;
      cfg.num_patterns = 3;
      cfg.mask_pct = 20;
      cfg.divide = 2;
      env.agent[c].wrapper.core.clear_faults();
      repeat (6) begin
        env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                            urand(0, 1));
      end
      job = new_job(
          $sformatf(
              "overflow%0d", i
          ),
          c,
          scan_program(
              c, cfg, "bits"
          ),
          40'hA0_0000_0000 + 40'(i) * 40'h10_0000,
          RES_BIT_MODE
      );
      job.log_cap = i == 0 ? 5 : 'hFFFF;
      job.cause_en = 16'hC000;
      env.start_job(job);
      jobs.push_back(job);
    end
    finish_jobs(jobs, 100000);
    env.check_log(jobs, 40'h0200_0000, 6, 0, 1);
    begin
      int predicted = 0;
      int dropped = 0;
      foreach (jobs[i]) begin
        predicted += jobs[i].pred.rsp.records.size();
        dropped += int'(jobs[i].overflow_count);
      end
      result($sformatf(
             "%0d fail records predicted, %0d dropped with a 64-record ring", predicted, dropped));
      require(dropped > 0, "records dropped");
    end

    // A write error stops the log; W1C restarts it
    env.read(A_LOG_WPTR, wptr);
    env.wr(A_LOG_RPTR, wptr);
    env.mem.awready_pct = 80;
    env.mem.wready_pct = 80;
    env.mem.wr_err_burst[env.mem.aw_count] = 2'b10;
    begin
      sgi_job job;
      sgi_gen_cfg cfg = random_cfg(RES_BIT_MODE);
      int c = 1;
      cfg.num_patterns = 3;
      env.agent[c].wrapper.core.clear_faults();
      repeat (6) begin
        env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                            urand(0, 1));
      end
      job = new_job("log_error", c, scan_program(c, cfg, "err"), 40'hA1_0000_0000, RES_BIT_MODE);
      job.allow_extra = 16'h8000;
      job.skip_results = 1;
      env.start_job(job);
      env.wait_job(job, 50000);
      env.check_job(job);
      env.read(A_LOG_STATUS, data);
      if (job.pred.rsp.records.size() > 0) begin
        sgi_report::check(data[0] == 1, name, "LOG_STATUS.ERROR not set after a SLVERR response");
        sgi_report::check(job.cause_reg[CA_LOG_ERROR] == 1 || job.overflow_count == 0, name,
                          "LOG_ERROR not posted for a job that lost records to the stopped log");
      end
      sgi_report::check(env.mem.outstanding_writes() == 0, name,
                        "writes outstanding after the job");
      env.wr(A_LOG_STATUS, 1);
      env.expect_reg(A_LOG_STATUS, 0, "LOG_STATUS after W1C with no write outstanding");
      env.read(A_LOG_STATUS, data);
      if (data[0]) begin
        env.wait_cycles(200);
        env.wr(A_LOG_STATUS, 1);
        env.read(A_LOG_STATUS, data);
        result($sformatf("LOG_STATUS.ERROR after a second W1C 200 cycles later: %0d", data[0]));
      end
      result($sformatf(
             "log error: %0d records predicted, OVERFLOW_COUNT %0d, LOG_ERROR %0b",
             job.pred.rsp.records.size(),
             job.overflow_count,
             job.cause_reg[CA_LOG_ERROR]
             ));
    end
    require(env.jobs_checked == 5, "five log jobs checked");
    overflow_under_backpressure();
  endtask

  // Bit-mode records faster than a back-pressured write channel takes them, in a ring
  // large enough that the drops come from the full record path, not from the ring or the cap
  task automatic overflow_under_backpressure();
    sgi_job    jobs[$];
    bit [31:0] data;
    int        dropped = 0;
    env.read(A_LOG_STATUS, data);
    require(data[0] == 0, "log restarted before the back-pressure jobs");
    env.mem.awready_pct = 5;
    env.mem.wready_pct  = 10;
    env.mem.bdelay_min  = 20;
    env.mem.bdelay_max  = 60;
    env.wr(A_LOG_CTRL, 32'h0000_0A00);
    env.wr(A_LOG_BASE_LO, 32'h0210_0000);
    env.wr(A_LOG_CTRL, 32'h0000_0A01);
    env.wr(A_LOG_RPTR, 0);
    env.mem.ring_base  = 40'h0210_0000;
    env.mem.ring_bytes = 16 * 1024;
    for (int i = 0; i < 3; i++) begin
      int           c = 4 * i + 2;
      sgi_gen_cfg   cfg = random_cfg(RES_BIT_MODE);
      sgi_core_base core = env.agent[c].wrapper.core;
      sgi_job       job;
      cfg.num_patterns = 4;
      cfg.mask_pct = 0;
      cfg.atspeed_pct = 0;
      cfg.divide = 2;
      cfg.overlap = 0;
      core.clear_faults();
      for (int j = 0; j < core.total_bits(); j += 3) core.add_fault(j, urand(0, 1));
      job = new_job($sformatf("backpressure%0d", i), c, scan_program(c, cfg, "flood"),
                    40'hA2_0000_0000 + 40'(i) * 40'h10_0000, RES_BIT_MODE);
      job.cause_en = 16'hC000;
      jobs.push_back(job);
      env.start_job(job);
    end
    finish_jobs(jobs, 100000);
    env.check_log(jobs, 40'h0210_0000, 10, 0, 1);
    foreach (jobs[i]) begin
      int predicted = jobs[i].pred.rsp.records.size();
      dropped += int'(jobs[i].overflow_count);
      sgi_report::check(predicted - int'(jobs[i].overflow_count) < jobs[i].log_cap, jobs[i].name,
                        "records reached LOG_CAP");
      result($sformatf(
             "%s: %0d records predicted, %0d logged, OVERFLOW_COUNT %0d with AW and W mostly stalled",
             jobs[i].name,
             predicted,
             jobs[i].logged,
             jobs[i].overflow_count
             ));
    end
    require(dropped > 0, "records dropped under write back-pressure");
    env.mem.awready_pct = 80;
    env.mem.wready_pct  = 80;
  endtask

  // Eight channels, 16 lanes at divide 2, memory latency 100 to 300
  task automatic test_delivery();
    sgi_job jobs                [$];
    int     worst_percent = 100;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    for (int c = 0; c < 8; c++) begin
      sgi_core_behav    core = new(c + 11);
      sgi_wrapper_model wrapper;
      sgi_gen_cfg       cfg = new();
      sgi_program       prog;
      int               lengths            [$];
      repeat (16) lengths.push_back(64);
      core.set_lengths(lengths);
      wrapper = new($sformatf("delivery%0d", c), core, 4, 8);
      wrapper.random_opcodes();
      wrapper.wrapper_reset();
      env.agent[c].wrapper = wrapper;
      if (!cfg.randomize()) sgi_report::fail(name, "delivery settings did not randomize");

      // Fix the delivery settings after the draw
      // The simulators differ in solving the divide distribution together with an
      // inline divide, so the fixed values are assigned after randomize().
      cfg.mode = 0;
      cfg.divide = 2;
      cfg.extra_lanes = 0;
      cfg.wbr_access = 0;
      cfg.atspeed_pct = 0;
      cfg.mask_pct = 0;
      cfg.num_patterns = 175;
      cfg.overlap = 1;
      prog = scan_program(c, cfg, $sformatf("delivery%0d", c));
      jobs.push_back(new_job(
                     $sformatf(
                         "delivery%0d", c
                     ),
                     c,
                     prog,
                     40'hB0_0000_0000 + 40'(c) * 40'h100_0000,
                     RES_CORE_MODE
                     ));
    end
    foreach (jobs[i]) env.setup_job(jobs[i]);
    foreach (jobs[i]) begin
      env.clear_cause(jobs[i].channel);
      env.arm_job(jobs[i]);
    end
    foreach (jobs[i]) begin
      longint last;
      env.write(chan_addr(jobs[i].channel, R_CTRL), CTRL_START, 0, last);
      jobs[i].start_cycle = last;
    end
    env.watchdog_limit = 400000;
    finish_jobs(jobs, 200000);
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      int seen = env.replayer.count_shift_periods(
          job.channel, job.first_step_cycle, job.first_step_cycle + 20000
      );
      int ideal = ideal_shift_periods(job, 20000);
      int percent = ideal > 0 ? (100 * seen) / ideal : 0;
      sgi_report::check(job.cause() == CA_DONE, job.name, "delivery job did not finish");
      sgi_report::check(100 * seen >= 95 * ideal, job.name, $sformatf(
                        "%0d of %0d programmed shift cycles in 20,000 cycles", seen, ideal));
      if (percent < worst_percent) worst_percent = percent;
      result($sformatf(
             "%s: %0d of %0d shift cycles delivered in 20,000 cycles (%0d.%0d%%), %0d boundary wait cycles",
             job.name,
             seen,
             ideal,
             (1000 * seen / ideal) / 10,
             (1000 * seen / ideal) % 10,
             job.waits_seen
             ));
    end
    result($sformatf(
           "delivery: worst channel %0d%% of the programmed rate (target 95%%)", worst_percent));
    require(env.jobs_checked == 8, "eight delivery jobs checked");
  endtask

  // Patterns streamed faster than memory delivers: they wait at their boundaries
  task automatic test_boundary_waits();
    sgi_job jobs      [$];
    int     waits = 0;
    env.mem.lat_min = 250;
    env.mem.lat_max = 300;
    for (int i = 0; i < 2; i++) begin
      int               c = 5 * i + 2;
      sgi_core_behav    core = new(c + 31);
      sgi_wrapper_model wrapper;
      sgi_gen_cfg       cfg = random_cfg(RES_BIT_MODE);
      sgi_scan_gen      gen;
      sgi_job           job;
      int               lengths                        [$];
      repeat (32) lengths.push_back(urand(30, 40));
      core.set_lengths(lengths);
      wrapper = new($sformatf("fast%0d", c), core, 4, 8);
      wrapper.random_opcodes();
      wrapper.wrapper_reset();
      wrapper.core.add_fault(urand(0, core.total_bits() - 1), 1);
      env.agent[c].wrapper = wrapper;
      cfg.beyond_delivery = 1;
      gen = new(wrapper, cfg, "fast");
      gen.begin_program();
      gen.load_wir(wrapper.op_intest_parallel);
      gen.set_port(32, 1, 2);
      for (int p = 0; p < 12; p++) begin
        gen.prog.pattern(p + 1);
        void'(gen.add_shift(40, 0, p > 0, 2, p > 0));
        gen.add_capture();
      end
      void'(gen.add_shift(40, 1, 1, 2, 1));
      job = new_job(
          $sformatf(
              "fast_ch%0d", c
          ),
          c,
          gen.finish_program(),
          40'hC0_0000_0000 + 40'(i) * 40'h100_0000,
          RES_BIT_MODE
      );
      job.start_level = TB_START_LEVEL_MAX;
      jobs.push_back(job);
      env.start_job(job);
    end
    finish_jobs(jobs, 100000);
    foreach (jobs[i]) begin
      waits += jobs[i].waits_seen;
      result($sformatf(
             "%s: %0d lines, %0d pattern boundaries, %0d wait cycles, BWAIT_COUNT %0d",
             jobs[i].name,
             jobs[i].pred.num_lines,
             jobs[i].boundary_count,
             jobs[i].waits_seen,
             jobs[i].bwait_count
             ));
    end
    require(waits > 0, "pattern boundaries waited for memory");
  endtask
endclass
