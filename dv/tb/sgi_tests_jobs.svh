// Scan jobs from START to DONE

class sgi_test_jobs extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "main_path": test_main_path();
      "all_channels": test_all_channels();
      "random_programs": test_random_programs(0);
      "diagnosis": test_random_programs(1);
      default: super.body();
    endcase
  endtask

  task automatic test_main_path();
    int         c = urand(0, NCH - 1);
    sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
    sgi_job     job;
    sgi_job     jobs                            [$];
    sgi_program prog;
    cfg.wbr_access = 1;
    cfg.atspeed_pct = 0;
    cfg.num_patterns = 3;
    cfg.divide = urand(2, 5);
    sgi_report::info(name, $sformatf(
                     "channel %0d, divide %0d, base offset %0d", c, cfg.divide, cfg.base_offset));

    // Good core: PASS
    job = new_job("pass", c, scan_program(c, cfg, "main"), 40'h01_2345_6000, RES_CORE_MODE);
    job.cause_en = 16'h2001;
    env.start_job(job);
    env.wait_job(job, 50000);
    env.check_job(job);
    check_start_timing(job);
    sgi_report::check(job.verdict() == VD_PASS, name, "good core did not pass");
    require(job.pin_cycles_checked > 100, "pins compared against the schedule");
    result($sformatf(
           "first strobe at START_STAMP + %0d (dispatch timer %0d)",
           first_strobe(
               job
           ) - job.dispatch_cycle,
           job.start_stamp
           ));
    jobs.push_back(job);

    // Faulty core: FAIL
    env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1), 1);
    env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1), 0);
    cfg.divide = urand(2, 8);
    cfg.base_offset = 4 * urand(0, 3);
    prog = scan_program(c, cfg, "main_faulty");
    add_failing_fault(c, prog);
    job = new_job("fail", c, prog, 40'h00_8000_0000, RES_CORE_MODE);
    job.cause_en = 16'h2001;
    env.start_job(job);
    env.wait_job(job, 50000);
    env.check_job(job);
    check_start_timing(job);
    require(job.pred.rsp.fail_count > 0, "faulty core fails in the model");
    jobs.push_back(job);

    // Serial scan of the same core
    env.agent[c].wrapper.core.clear_faults();
    cfg.serial_scan = 1;
    cfg.wbr_access = 0;
    cfg.num_patterns = 1;
    job =
        new_job("serial", c, scan_program(c, cfg, "main_serial"), 40'h00_0000_F000, RES_CORE_MODE);
    env.start_job(job);
    env.wait_job(job, 50000);
    env.check_job(job);
    check_start_timing(job);
    require(env.jobs_checked == 3, "three jobs checked");
  endtask

  // Add a stuck-at fault when the random faults of channel c escape the program
  // The two random faults can miss every compared bit, so the first single fault
  // that the model sees fail is added to make the failing job independent of the draw.
  function void add_failing_fault(int c, sgi_program prog);
    sgi_core_base core = env.agent[c].wrapper.core;
    if (predicted_fails(c, prog, -1, 0) > 0) return;
    for (int flat = 0; flat < core.total_bits(); flat++) begin
      for (int value = 0; value < 2; value++) begin
        if (predicted_fails(c, prog, flat, value[0]) > 0) begin
          core.add_fault(flat, value[0]);
          sgi_report::info(name, $sformatf("stuck-at-%0d on core bit %0d added", value, flat));
          return;
        end
      end
    end
  endfunction

  // Failures the model predicts for prog on channel c, with one more fault unless flat is -1
  function int predicted_fails(int c, sgi_program prog, int flat, bit value);
    sgi_wrapper_model  trial = env.agent[c].wrapper.clone();
    sgi_job_prediction pred;
    if (flat >= 0) trial.core.add_fault(flat, value);
    pred = sgi_ref_model::predict(prog.words, prog.length_bytes(), prog.base_offset, c,
                                  RES_CORE_MODE, trial);
    return pred.rsp.fail_count;
  endfunction

  task automatic test_all_channels();
    sgi_job jobs[$];
    for (int c = 0; c < NCH; c++) begin
      sgi_gen_cfg cfg = random_cfg(urand(0, 2));
      sgi_job     job;
      cfg.num_patterns = urand(2, 4);
      cfg.wbr_access   = chance(30);
      if (c % 3 == 0) begin
        env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                            urand(0, 1));
      end
      job = new_job(
          $sformatf(
              "ch%0d", c
          ),
          c,
          scan_program(
              c, cfg, $sformatf("all%0d", c)
          ),
          40'h10_0000_0000 + 40'(c) * 40'h10_0000,
          cfg.mode
      );
      job.cause_en = 16'hFFFF;
      jobs.push_back(job);
      env.setup_job(job);
    end
    env.wr(A_LOG_BASE_LO, 32'h0080_0000);
    env.wr(A_LOG_CTRL, 32'h0000_0C01);
    env.mem.ring_base  = 40'h0080_0000;
    env.mem.ring_bytes = 16 * 4096;
    foreach (jobs[i]) begin
      env.clear_cause(jobs[i].channel);
      env.arm_job(jobs[i]);
    end
    foreach (jobs[i]) begin
      longint last;
      env.write(chan_addr(jobs[i].channel, R_CTRL), CTRL_START, 0, last);
      jobs[i].start_cycle = last;
    end
    finish_jobs(jobs, 400000);
    foreach (jobs[i]) check_start_timing(jobs[i]);
    env.check_log(jobs, 40'h0080_0000, 12, 0, 1);
    require(env.jobs_checked == NCH, "all channels checked");
  endtask

  // Random programs, or diagnosis modes with faulty cores
  task automatic test_random_programs(bit diagnosis);
    sgi_job jobs                       [$];
    int     rounds = diagnosis ? 3 : 4;
    env.wr(A_LOG_BASE_LO, 32'h0100_0000);
    env.wr(A_LOG_CTRL, 32'h0000_0E01);
    env.mem.ring_base  = 40'h0100_0000;
    env.mem.ring_bytes = 16 * (1 << 14);
    for (int c = 0; c < NCH; c++) begin
      env.agent[c].wrapper.add_status_register($urandom() & ~32'h1, $urandom() | 32'h1,
                                               urand(1, 4));
    end
    for (int round = 0; round < rounds; round++) begin
      sgi_job round_jobs                [$];
      int     active = urand(2, 6);
      int     first = urand(0, NCH - 1);
      for (int i = 0; i < active; i++) begin
        int         c = (first + i * 5) % NCH;
        sgi_gen_cfg cfg = random_cfg(diagnosis ? urand(1, 2) : urand(0, 2));
        sgi_job     job;
        cfg.random_steps = 1;
        cfg.fill_stim = 1;
        cfg.num_patterns = urand(2, 6);
        cfg.wbr_access = chance(30);
        cfg.serial_scan = chance(15);
        cfg.dcmp_pct = 40;
        cfg.poll_pct = diagnosis ? 20 : 30;
        cfg.collect_pct = diagnosis ? 40 : 30;
        if (diagnosis) begin
          env.agent[c].wrapper.core.clear_faults();
          repeat (urand(
              1, 3
          )) begin
            env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1
                                                ), urand(0, 1));
          end
          cfg.mask_pct = urand(10, 50);
        end else if (chance(20)) begin
          cfg.bad_check_pct = 30;
        end
        job = new_job(
            $sformatf(
                "r%0d_ch%0d", round, c
            ),
            c,
            scan_program(
                c, cfg, $sformatf("rand%0d_%0d", round, c)
            ),
            40'h20_0000_0000 + 40'(round) * 40'h100_0000 + 40'(c) * 40'h10_0000 + 40'(urand(
                0, 255
            ) * 16),
            cfg.mode
        );
        job.cause_en = 16'(urand(0, 'hFFFF));
        job.weight = urand(1, 20);
        job.prio = urand(0, 15);
        round_jobs.push_back(job);
      end
      foreach (round_jobs[i]) env.start_job(round_jobs[i]);
      finish_jobs(round_jobs, 400000);
      foreach (round_jobs[i]) begin
        check_start_timing(round_jobs[i]);
        jobs.push_back(round_jobs[i]);
      end
    end
    env.check_log(jobs, 40'h0100_0000, 14, 0, 1);
    if (diagnosis) begin
      int failing = 0;
      foreach (jobs[i]) if (jobs[i].pred.rsp.fail_count > 0) failing++;
      result($sformatf("%0d of %0d jobs with faulty cores fail in the model", failing, jobs.size()
             ));
      require(failing > 0, "at least one failing job in diagnosis");
    end
    require(env.jobs_checked == jobs.size(), "every job checked");
  endtask
endclass
