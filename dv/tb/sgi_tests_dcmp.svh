// Decompressor control tests

class sgi_test_dcmp extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "dcmp_follow": test_follow();
      "dcmp_first_step": test_first_step();
      "dcmp_boundary": test_boundary();
      "dcmp_illegal": test_illegal();
      "dcmp_abort": test_abort();
      "dcmp_isolation": test_isolation();
      "dcmp_boundary_wait": test_boundary_wait();
      default: super.body();
    endcase
  endtask

  // Helpers

  function sgi_scan_gen new_gen(int c, string prog_name);
    sgi_gen_cfg  cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen gen;
    cfg.base_offset = 0;
    gen = new(env.agent[c].wrapper, cfg, prog_name);
    gen.begin_program();
    return gen;
  endfunction

  // Parallel INTEST of the core behind channel c at a divide
  function void parallel_port(sgi_scan_gen gen, int divide);
    gen.load_wir(gen.wrapper.op_intest_parallel);
    gen.set_port(gen.wrapper.core.num_chains(), 1, divide);
  endfunction

  // Three patterns, captured by a WRCK CAPTURE, an LOC and an LOS capture
  function sgi_program follow_program(int c, int divide, bit [3:0] level, bit [3:0] follow,
                                      string prog_name);
    sgi_scan_gen gen = new_gen(c, prog_name);
    int          depth = gen.wrapper.core.max_len();
    gen.prog.dcmp(level, follow);
    parallel_port(gen, divide);
    for (int kind = 0; kind < 3; kind++) begin
      gen.prog.pattern(kind + 1);
      void'(gen.add_shift(depth, 0, 0, 0, kind > 0));
      if (kind == 0) gen.add_capture();
      else gen.add_atspeed(kind == 2);
    end
    void'(gen.add_shift(depth, 1, 0, 0, 1));
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // A compressed load long enough to be interrupted, then a capture and an unload
  function sgi_program long_load(int c, int divide, bit [3:0] level, bit [3:0] follow,
                                 string prog_name);
    sgi_scan_gen gen = new_gen(c, prog_name);
    gen.prog.dcmp(level, follow);
    parallel_port(gen, divide);
    gen.prog.pattern(1);
    void'(gen.add_shift(400, 0, 0, 0, 0));
    gen.add_capture();
    void'(gen.add_shift(gen.wrapper.core.max_len(), 1, 0, 0, 1));
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // Compare dcmp_o of the pins at each capture edge, OCC request and shift edge
  function void check_capture_edges(sgi_job job, bit [3:0] level, bit [3:0] follow,
                                    int captures, int requests);
    int seen_captures = 0;
    int seen_requests = 0;
    int shift_edges = 0;
    for (longint cycle = job.first_step_cycle; cycle <= job_last(job); cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      tb_frame_t p = env.frame(job.channel, cycle - 1);
      bit        rise = f.wrck === 1'b1 && p.wrck === 1'b0;
      if (f.wrstn !== 1'b1) break;
      if (rise && f.capt === 1'b1 && f.sel === 1'b0) begin
        seen_captures++;
        sgi_report::check(f.dcmp === (level | follow), job.name, $sformatf(
                          "cycle %0d: dcmp_o %h at the capture edge, expected %h",
                          cycle,
                          f.dcmp,
                          level | follow
                          ));
      end
      if (f.occ_req === 1'b1 && p.occ_req !== 1'b1) begin
        seen_requests++;
        sgi_report::check(f.dcmp === (level | follow), job.name, $sformatf(
                          "cycle %0d: dcmp_o %h as the OCC request rises, expected %h",
                          cycle,
                          f.dcmp,
                          level | follow
                          ));
      end
      if (rise && f.shift === 1'b1 && f.sel === 1'b0) begin
        shift_edges++;
        if (f.dcmp !== level) begin
          sgi_report::fail(job.name, $sformatf(
                           "cycle %0d: dcmp_o %h at a shift edge, expected the level %h",
                           cycle,
                           f.dcmp,
                           level
                           ));
        end
      end
    end
    sgi_report::check(seen_captures == captures && seen_requests == requests, job.name,
                      $sformatf(
                      "%0d capture edges and %0d OCC requests on the pins, expected %0d and %0d",
                      seen_captures,
                      seen_requests,
                      captures,
                      requests
                      ));
    require(shift_edges > 0, $sformatf("%s: shift edges compared", job.name));
  endfunction

  // Wait mid-cycle until channel c shifts with the given dcmp_o, for at most a number of cycles
  task automatic wait_for_load(int c, bit [3:0] level, int periods, int max_cycles,
                               output longint seen);
    int     count = 0;
    longint limit = now_cycle() + max_cycles;
    seen = -1;
    while (now_cycle() < limit) begin
      tb_frame_t f;
      @(negedge env.apb_vif.clk);
      f = env.frame(c, now_cycle() - 1);
      if (f.shift === 1'b1 && f.sel === 1'b0 && f.wrck === 1'b1 && f.dcmp === level &&
          env.frame(c, now_cycle() - 2).wrck === 1'b0) begin
        count++;
      end
      if (count >= periods) begin
        seen = now_cycle() - 1;
        return;
      end
    end
  endtask

  // Capture-follow over a WRCK capture, LOC and LOS at the fastest and the slowest divide
  task automatic test_follow();
    sgi_job          jobs   [$];
    int              divides[2] = '{2, 16};
    bit        [3:0] levels [2] = '{4'b0010, 4'b1100};
    bit        [3:0] follows[2] = '{4'b0001, 4'b0110};
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    foreach (divides[i]) begin
      int     c = 3 + 6 * i;
      sgi_job job = new_job(
          $sformatf("follow_d%0d", divides[i]),
          c,
          follow_program(c, divides[i], levels[i], follows[i], "follow"),
          40'h50_0000_0000 + 40'(i) * 40'h10_0000,
          RES_CORE_MODE
      );
      sgi_report::info(name, $sformatf(
                       "%s on ch%0d: LEVEL %b FOLLOW %b", job.name, c, levels[i], follows[i]));
      env.start_job(job);
      jobs.push_back(job);
    end
    finish_jobs(jobs, 100000);
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      check_start_timing(job);
      check_capture_edges(job, levels[i], follows[i], 1, 2);
      sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_PASS, job.name,
                        "job did not pass");
      sgi_report::check(job.pin_mismatches == 0, job.name, "pins off the schedule");
      require(job.follow_seen == 3'b111, $sformatf(
              "%s: capture-follow seen on CAPTURE, LOC and LOS (seen %b)",
              job.name,
              job.follow_seen
              ));
      result($sformatf(
             "%s: %0d cycles compared, capture-follow seen on CAPTURE, LOC, LOS: %b",
             job.name,
             job.pin_cycles_checked,
             job.follow_seen
             ));
    end
  endtask

  // DCMP ahead of the first step, and a following job that starts from zero
  task automatic test_first_step();
    int         c = urand(0, NCH - 1);
    sgi_job     jobs       [$];
    bit   [3:0] expected[3];
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;

    // First step a CAPTURE with capture-follow
    begin
      sgi_scan_gen gen = new_gen(c, "first_capture");
      gen.prog.dcmp(4'b0101, 4'b1010);
      gen.add_capture();
      gen.add_idle(6);
      parallel_port(gen, 3);
      gen.prog.pattern(1);
      void'(gen.add_shift(gen.wrapper.core.max_len(), 0, 0, 0, 0));
      gen.add_capture();
      void'(gen.add_shift(gen.wrapper.core.max_len(), 1, 0, 0, 1));
      void'(gen.prog.check());
      jobs.push_back(new_job("first_capture", c, gen.finish_program(), 40'h51_0000_0000,
                             RES_CORE_MODE));
      expected[0] = 4'b1111;
    end

    // First step the WIR load, at the level alone
    begin
      sgi_scan_gen gen = new_gen(c, "first_shift");
      gen.prog.dcmp(4'b1001, 4'b0110);
      parallel_port(gen, 2);
      gen.prog.pattern(1);
      void'(gen.add_shift(gen.wrapper.core.max_len(), 0, 0, 0, 0));
      gen.add_capture();
      void'(gen.add_shift(gen.wrapper.core.max_len(), 1, 0, 0, 1));
      void'(gen.prog.check());
      jobs.push_back(new_job("first_shift", c, gen.finish_program(), 40'h51_0010_0000,
                             RES_CORE_MODE));
      expected[1] = 4'b1001;
    end

    // No DCMP: LEVEL and FOLLOW start at zero again
    jobs.push_back(new_job("no_dcmp", c, short_scan(c, RES_CORE_MODE, "no_dcmp", 2),
                           40'h51_0020_0000, RES_CORE_MODE));
    expected[2] = 4'b0000;

    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      longint first;
      env.start_job(job);
      env.wait_job(job, 50000);
      env.check_job(job);
      check_start_timing(job);
      first = job.dispatch_cycle + 4;
      sgi_report::check(job.cause() == CA_DONE && job.pin_mismatches == 0, job.name,
                        "job did not run to DONE on the schedule");
      for (longint cycle = job.start_cycle; cycle < first; cycle++) begin
        if (env.frame(c, cycle).dcmp !== 4'h0) begin
          sgi_report::fail(job.name, $sformatf(
                           "dcmp_o %h in cycle %0d, before the first step in cycle %0d",
                           env.frame(c, cycle).dcmp,
                           cycle,
                           first
                           ));
          break;
        end
      end
      sgi_report::check(env.frame(c, first).dcmp === expected[i], job.name, $sformatf(
                        "dcmp_o %h in the first cycle of the first step, expected %h",
                        env.frame(c, first).dcmp,
                        expected[i]
                        ));
      if (expected[i] == 0) begin
        check_zero_from(job, job.start_cycle, "the START write");
      end
      result($sformatf(
             "%s: dcmp_o %h from START_STAMP + 4, zero before",
             job.name,
             env.frame(c, first).dcmp
             ));
    end
    require(env.jobs_checked == 3, "three first-step jobs checked");
  endtask

  // Captures followed by boundary waits: the follow bits drop in the wait, the level holds
  task automatic test_boundary();
    sgi_job           jobs  [$];
    bit         [3:0] level = 4'b1001;
    bit         [3:0] follow = 4'b0110;
    int               after_capture = 0;
    int               wait_cycles = 0;
    env.mem.lat_min = 250;
    env.mem.lat_max = 300;
    for (int i = 0; i < 2; i++) begin
      int               c = 5 * i + 4;
      sgi_core_behav    core = new(c + 41);
      sgi_wrapper_model wrapper;
      sgi_scan_gen      gen;
      sgi_job           job;
      int               lengths[$];
      repeat (32) lengths.push_back(urand(30, 40));
      core.set_lengths(lengths);
      wrapper = new($sformatf("fast%0d", c), core, 4, 8);
      wrapper.random_opcodes();
      wrapper.wrapper_reset();
      env.agent[c].wrapper = wrapper;
      gen = new_gen(c, "fast");
      gen.cfg.beyond_delivery = 1;
      gen.prog.dcmp(level, follow);
      gen.load_wir(wrapper.op_intest_parallel);
      gen.set_port(32, 1, 2);
      for (int p = 0; p < 12; p++) begin
        gen.prog.pattern(p + 1);
        void'(gen.add_shift(40, 0, p > 0, 2, p > 0));
        gen.add_capture();
      end
      void'(gen.add_shift(40, 1, 1, 2, 1));
      job = new_job($sformatf("wait_ch%0d", c), c, gen.finish_program(),
                    40'h52_0000_0000 + 40'(i) * 40'h100_0000, RES_BIT_MODE);
      job.start_level = TB_START_LEVEL_MAX;
      jobs.push_back(job);
      env.start_job(job);
    end
    finish_jobs(jobs, 100000);

    // After the first capture every cycle is a shift, a capture or a wait
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      bit     started = 0;
      bit     in_capture = 0;
      for (longint cycle = job.first_step_cycle; cycle < job.end_cycle; cycle++) begin
        tb_frame_t f = env.frame(job.channel, cycle);
        bit        waiting = f.shift === 1'b0 && f.capt === 1'b0 && f.upd === 1'b0 &&
            f.wrck === 1'b0;
        if (f.capt === 1'b1) started = 1;
        if (!started) continue;
        if (waiting) begin
          wait_cycles++;
          if (in_capture) after_capture++;
          if (f.dcmp !== level) begin
            sgi_report::fail(job.name, $sformatf(
                             "cycle %0d: dcmp_o %h in a boundary wait, expected the level %h",
                             cycle,
                             f.dcmp,
                             level
                             ));
            break;
          end
        end
        in_capture = f.capt === 1'b1;
      end
      check_capture_edges(job, level, follow, 12, 0);
      result($sformatf(
             "%s: %0d boundary wait cycles, BWAIT_COUNT %0d", job.name, job.waits_seen,
             job.bwait_count));
    end
    result($sformatf("%0d wait cycles after the first capture, %0d waits right behind a capture",
                     wait_cycles, after_capture));
    require(after_capture > 0, "a boundary wait right behind a capture");
  endtask

  // A long SHIFT, then a DCMP, a PATTERN and enough SELECT 0 words that the step behind the
  // PATTERN is late by the given cycles. With capture_first a CAPTURE runs between the SHIFT
  // and the DCMP and a SHIFT follows the PATTERN, otherwise a CAPTURE follows it. The SHIFT
  // behind the PATTERN shifts a fill value, so that it never takes the length check near the
  // program end, and the padding follows the PATTERN, so that the boundary is decoded early.
  function sgi_program late_program(int c, int divide, bit capture_first, bit [3:0] levels[2],
                                    bit [3:0] follows[2], int late, string prog_name);
    sgi_scan_gen gen = new_gen(c, prog_name);
    int          depth = gen.wrapper.core.max_len();
    int          limit = capture_first ? 11 * divide - 7 : 10 * divide - 4;
    gen.prog.dcmp(levels[0], follows[0]);
    parallel_port(gen, divide);
    gen.prog.pattern(1);
    void'(gen.add_shift(24, 0, 0, 0, 0));
    if (capture_first) gen.add_capture();

    // Untimed decode in front of the step behind: the DCMP, the PATTERN and the padding
    gen.prog.dcmp(levels[1], follows[1]);
    gen.prog.pattern(2);
    repeat (limit + late - 2) gen.prog.select(0);
    if (capture_first) void'(gen.add_shift(depth, 1, 0, 0, 0, $urandom()));
    else gen.add_capture();

    // Give the unload time to decode behind a late CAPTURE
    gen.add_idle(8);
    void'(gen.add_shift(depth, 1, 0, 0, 1));
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // Boundary waits behind a DCMP placed between a step and the PATTERN: the wait keeps the
  // LEVEL of the step before it, and the new value starts with the step behind the boundary
  task automatic test_boundary_wait();
    sgi_job                jobs    [$];
    sgi_budget_top         budgets [$];
    int                    lates   [$];
    int                    divides [2] = '{2, 5};
    bit            [3:0]   levels  [4][2] = '{
        '{4'b0101, 4'b1010},
        '{4'b0011, 4'b1100},
        '{4'b1001, 4'b0110},
        '{4'b0000, 4'b1111}
    };
    bit            [3:0]   follows [4][2] = '{
        '{4'b0010, 4'b0101},
        '{4'b1000, 4'b0010},
        '{4'b0110, 4'b1001},
        '{4'b1111, 4'b0000}
    };
    int                    waited = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;

    // One job per divide and shape, each late by one to four cycles
    foreach (divides[v]) begin
      for (int shape = 0; shape < 2; shape++) begin
        int            n = 2 * v + shape;
        int            c = 3 * n + 1;
        int            late = urand(1, 4);
        string         job_name = $sformatf("d%0d_%s", divides[v], shape ? "capture_shift" :
                                            "shift_capture");
        sgi_program    prog = late_program(c, divides[v], shape, levels[n], follows[n], late,
                                           job_name);
        sgi_budget_top budget = sgi_budget_top::of_program(prog);
        sgi_job        job = new_job(job_name, c, prog, 40'h56_0000_0000 + 40'(n) * 40'h10_0000,
                                     RES_CORE_MODE);
        sgi_report::info(name, $sformatf(
                         "%s on ch%0d: late by %0d, the decode budget gives %0d wait cycles",
                         job_name,
                         c,
                         late,
                         budget.total_wait
                         ));
        if ($test$plusargs("SHOW_BUDGET")) budget.budget.show(job_name);
        sgi_report::check(budget.total_wait == late && budget.waiting_boundaries == 1 &&
                          !budget.open(), job_name, $sformatf(
                          "the decode budget gives %0d wait cycles at %0d boundaries (%0d with the earliest start), the closed form %0d at one",
                          budget.total_wait,
                          budget.waiting_boundaries,
                          budget.early_total,
                          late
                          ));
        jobs.push_back(job);
        budgets.push_back(budget);
        lates.push_back(late);
        env.start_job(job);
      end
    end
    finish_jobs(jobs, 100000);

    // Find the wait on the pins from the schedule and check dcmp_o around it
    foreach (jobs[i]) begin
      sgi_job    job = jobs[i];
      bit [3:0]  earlier = levels[i][0] | (i % 2 == 1 ? follows[i][0] : 4'h0);
      bit [3:0]  later = levels[i][1] | (i % 2 == 0 ? follows[i][1] : 4'h0);
      longint    wait_at = job.first_step_cycle;
      int        boundaries = 0;
      int        seen = 0;
      check_start_timing(job);
      require(job.pred.num_lines <= TB_RING_LINES, $sformatf(
              "%s: whole program in the ring", job.name));
      sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_PASS, job.name, $sformatf(
                        "STATUS %h, expected DONE with PASS", job.status));
      sgi_report::check(job.bwait_count == 32'(lates[i]), job.name, $sformatf(
                        "BWAIT_COUNT %0d, expected %0d", job.bwait_count, lates[i]));
      sgi_report::check(job.waits_seen == lates[i], job.name, $sformatf(
                        "%0d boundary wait cycles on the pins, expected %0d", job.waits_seen,
                        lates[i]));
      sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                        "%0d cycles off the model's schedule", job.pin_mismatches));

      // The wait follows the timed steps in front of the second PATTERN
      foreach (job.pred.steps[s]) begin
        sgi_step step = job.pred.steps[s];
        if (step.kind == SK_BOUNDARY && ++boundaries == 2) break;
        if (step.timed()) wait_at += step.length();
      end
      sgi_report::check(env.frame(job.channel, wait_at - 1).dcmp === earlier, job.name, $sformatf(
                        "dcmp_o %h in the last cycle %0d before the wait, expected %h",
                        env.frame(job.channel, wait_at - 1).dcmp,
                        wait_at - 1,
                        earlier
                        ));
      for (int k = 0; k < lates[i]; k++) begin
        tb_frame_t f = env.frame(job.channel, wait_at + k);
        if (f.wrck === 1'b0 && f.shift === 1'b0 && f.capt === 1'b0 && f.upd === 1'b0 &&
            f.dcmp === levels[i][0]) begin
          seen++;
        end
      end
      sgi_report::check(seen == lates[i], job.name, $sformatf(
                        "%0d of %0d wait cycles from cycle %0d with WRCK low and dcmp_o at the level %h",
                        seen,
                        lates[i],
                        wait_at,
                        levels[i][0]
                        ));
      sgi_report::check(env.frame(job.channel, wait_at + lates[i]).dcmp === later, job.name,
                        $sformatf(
                        "dcmp_o %h in the first cycle %0d of the step behind the boundary, expected %h",
                        env.frame(job.channel, wait_at + lates[i]).dcmp,
                        wait_at + lates[i],
                        later
                        ));
      waited += seen;
      result($sformatf(
             "%s: %0d wait cycles from cycle %0d, BWAIT_COUNT %0d, dcmp_o %h before it, %h in it, %h behind it",
             job.name,
             seen,
             wait_at,
             job.bwait_count,
             earlier,
             levels[i][0],
             later
             ));
    end
    require(waited > 0, "boundary waits behind a DCMP on the pins");
    require(env.jobs_checked == 4, "four jobs checked");
  endtask

  // DCMP with a reserved operand bit: ILLEGAL_INSTR where it would have run
  task automatic test_illegal();
    sgi_job        jobs    [$];
    int            offsets [$];
    bit     [23:0] operands[$];
    operands = '{24'h00_0010, 24'h00_0083, 24'h00_1000, 24'h80_0F0F, 24'h00_4203, 24'h01_0000};
    foreach (operands[i]) begin
      int          c = (2 * i + 1) % NCH;
      sgi_scan_gen gen = new_gen(c, $sformatf("illegal%0d", i));
      sgi_instr    bad = new();
      sgi_program  prog;
      int          place;
      int          at;
      sgi_job      job;
      bad.raw.push_back({OPC_DCMP, operands[i]});
      if (i == 0) begin
        // Ahead of every step
        place = gen.prog.instrs.size();
        parallel_port(gen, 2);
        void'(gen.add_shift(8, 0, 0, 0, 0));
      end else begin
        // Right behind a capture with capture-follow, or in front of it
        gen.prog.dcmp(4'(i), 4'(15 - i));
        parallel_port(gen, 2 + i);
        gen.prog.pattern(1);
        void'(gen.add_shift(gen.wrapper.core.max_len(), 0, 0, 0, 0));
        if (i % 2 == 1) begin
          gen.add_capture();
          place = gen.prog.instrs.size();
        end else begin
          place = gen.prog.instrs.size();
          gen.add_capture();
        end
        void'(gen.add_shift(gen.wrapper.core.max_len(), 1, 0, 0, 1));
      end
      void'(gen.prog.check());

      // Expected data come from the program without the bad word
      prog = gen.finish_program();
      prog.instrs.insert(place, bad);
      prog.pack();
      at = bad.word_index;
      job = new_job($sformatf("illegal%0d", i), c, prog, 40'h53_0000_0000 + 40'(i) * 40'h10_0000,
                    RES_CORE_MODE);
      sgi_report::info(name, $sformatf(
                       "%s on ch%0d: DCMP operand %h at offset %h", job.name, c, operands[i], 4 * at
                       ));
      jobs.push_back(job);
      offsets.push_back(4 * at);
      env.start_job(job);
    end
    finish_jobs(jobs, 100000);
    foreach (jobs[i]) begin
      bit [31:0] pc;
      env.chan_rd(jobs[i].channel, R_PC, pc);
      sgi_report::check(jobs[i].cause() == CA_ILLEGAL_INSTR, jobs[i].name, $sformatf(
                        "cause %s, expected ILLEGAL_INSTR", cause_name(jobs[i].cause())));
      sgi_report::check(pc == 32'(offsets[i]), jobs[i].name, $sformatf(
                        "PC %h after the abort, expected the DCMP at %h", pc, offsets[i]));
      if (jobs[i].end_cycle >= 0) check_zero_from(jobs[i], jobs[i].end_cycle + 1, "the abort point");
    end
    require(env.jobs_checked == operands.size(), "every illegal DCMP job checked");
  endtask

  // ABORT written in the middle of a compressed load
  task automatic test_abort();
    bit [3:0] levels [3] = '{4'b1111, 4'b0110, 4'b1001};
    bit [3:0] follows[3] = '{4'b0000, 4'b1001, 4'b0110};
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    for (int k = 0; k < 3; k++) begin
      int     c = 4 * k + 2;
      int     divide = k == 0 ? 2 : 3 + 4 * k;
      longint seen;
      sgi_job job = new_job(
          $sformatf("abort_load%0d", k),
          c,
          long_load(c, divide, levels[k], follows[k], "load"),
          40'h54_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(job);
      wait_for_load(c, levels[k], urand(10, 60), 20000, seen);
      require(seen >= 0, $sformatf("%s: compressed load seen on the pins", job.name));
      env.abort_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      check_latency(job);
      begin
        tb_frame_t at = env.frame(c, job.abort_cycle);
        tb_frame_t next = env.frame(c, job.abort_cycle + 1);
        int        wrstn = wrstn_latency(c, job.abort_cycle);
        sgi_report::check(at.shift === 1'b1 && at.dcmp === levels[k], job.name, $sformatf(
                          "abort cycle %0d not inside the load (ShiftWR %b, dcmp_o %h)",
                          job.abort_cycle,
                          at.shift,
                          at.dcmp
                          ));
        sgi_report::check(next.dcmp === 4'h0 && next.wrstn === 1'b0, job.name, $sformatf(
                          "cycle after the abort cycle: dcmp_o %h WRSTN %b, expected 0 and 0",
                          next.dcmp,
                          next.wrstn
                          ));
        check_zero_from(job, job.abort_cycle + 1, "the abort cycle");
        result($sformatf(
               "%s: D = %0d, abort cycle %0d in the load, dcmp_o %h then %h, WRSTN low after %0d cycles",
               job.name,
               divide,
               job.abort_cycle,
               at.dcmp,
               next.dcmp,
               wrstn
               ));
      end
    end
    require(env.jobs_checked == 3, "three aborted loads checked");
  endtask

  // Isolate or quiesce acknowledge dropped during a compressed load
  task automatic test_isolation();
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    for (int k = 0; k < 2; k++) begin
      int          c = 7 + k;
      bit    [3:0] level = k == 0 ? 4'b1011 : 4'b0111;
      longint      seen;
      longint      lost = -1;
      sgi_hs_model partner = k == 0 ? env.agent[c].isolate : env.agent[c].quiesce;
      sgi_job      job = new_job(
          $sformatf("lost_%s", k == 0 ? "isolate" : "quiesce"),
          c,
          long_load(c, 4, level, 4'b1111, "lost"),
          40'h55_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.expect_cause = CA_ISOLATION_LOST;
      env.start_job(job);
      wait_for_load(c, level, urand(5, 40), 20000, seen);
      require(seen >= 0, $sformatf("%s: compressed load seen on the pins", job.name));
      partner.drop_at = now_cycle() + urand(1, 8);
      env.wait_job(job, 5000);
      env.check_job(job);
      partner.never = 0;

      // The acknowledge falls while its request is high
      for (longint cycle = seen; cycle <= job_last(job); cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        bit        dropped = k == 0 ? (f.ireq === 1'b1 && f.iack === 1'b0) :
            (f.qreq === 1'b1 && f.qack === 1'b0);
        if (dropped) begin
          lost = cycle;
          break;
        end
      end
      require(lost >= 0, $sformatf("%s: acknowledge dropped on the pins", job.name));
      if (lost >= 0) begin
        tb_frame_t at = env.frame(c, lost);
        sgi_report::check(at.dcmp === level && at.shift === 1'b1, job.name, $sformatf(
                          "acknowledge fell in cycle %0d outside the load (ShiftWR %b, dcmp_o %h)",
                          lost,
                          at.shift,
                          at.dcmp
                          ));
        check_zero_from(job, lost + 1, "the acknowledge fell");
        job.abort_cycle = lost;
        check_latency(job);
        result($sformatf(
               "%s: acknowledge low in cycle %0d, dcmp_o %h then %h, WRSTN low after %0d cycles",
               job.name,
               lost,
               at.dcmp,
               env.frame(c, lost + 1).dcmp,
               wrstn_latency(c, lost)
               ));
      end
    end
    require(env.jobs_checked == 2, "two isolation jobs checked");
  endtask
endclass
