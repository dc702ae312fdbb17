// Top-level tests: shared set-up, helpers and the verdict

class sgi_test_base;
  sgi_env           env;
  string            name;
  sgi_wrapper_model wrappers     [NCH];
  string            missing      [  $];
  string            results      [  $];
  bit               watch_stop;
  int               watch_reads;
  int               start_offsets[  $];

  function new(sgi_env env, string name);
    this.env  = env;
    this.name = name;
  endfunction

  // A test passes only if every check it promises has run
  function void require(bit condition, string what);
    if (!condition) missing.push_back(what);
  endfunction

  function void result(string text);
    results.push_back(text);
    sgi_report::info(name, text);
  endfunction

  // Each group of tests runs the one named by +TEST
  virtual task body();
    sgi_report::fail(name, "unknown test");
  endtask

  task run();
    env.test_name = name;
    for (int c = 0; c < NCH; c++) wrappers[c] = sgi_core_factory::make(c, urand(3, 8), 8, 40);
    env.build_agents(wrappers);
    env.run();
    sgi_report::info(name, "reset");
    env.reset_block(4);
    env.wait_cycles(4);
    body();
    finish();
  endtask

  function void finish();
    foreach (results[i]) $display("RESULT %s: %s", name, results[i]);
    if (env.jobs_checked > 0) env.coverage.report(name);
    if (start_offsets.size() > 0) begin
      int low = start_offsets.min() [0];
      int high = start_offsets.max() [0];
      $display("RESULT %s: first strobe at START_STAMP + %0d to + %0d over %0d jobs (target + 4)",
               name, low, high, start_offsets.size());
    end
    sgi_fill_check::check(name);
    if (env.worst_abort_latency >= 0) begin
      $display("RESULT %s: worst abort latency %0d cycles (requirement 64)", name,
               env.worst_abort_latency);
    end
    $display("%s: %0d checks, %0d errors, %0d jobs checked, %0d APB transfers", name,
             sgi_report::checks, sgi_report::errors, env.jobs_checked, env.apb.transfers);
    foreach (missing[i]) $display("%s: check did not run: %s", name, missing[i]);
    if (sgi_report::errors == 0 && missing.size() == 0 && sgi_report::checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%s failed: %0d errors, %0d required checks missing", name, sgi_report::errors,
             missing.size());
    end
  endfunction

  // Wait for a set of jobs, then check each
  task automatic finish_jobs(sgi_job jobs[$], int max_cycles = 200000);
    foreach (jobs[i]) env.wait_job(jobs[i], max_cycles);
    foreach (jobs[i]) env.check_job(jobs[i]);
  endtask

  function sgi_job new_job(string job_name, int c, sgi_program prog, bit [39:0] base, int mode);
    sgi_job job = new(job_name, c);
    job.prog = prog;
    job.base = {base[39:4], 4'h0} + 40'(prog.base_offset);
    job.prog_len = prog.length_bytes();
    job.mode = mode;
    job.weight = 1;
    return job;
  endfunction

  function sgi_program end_only(int offset = 0);
    sgi_program prog = new("end_only");
    prog.base_offset = offset;
    prog.end_program();
    prog.pack();
    return prog;
  endfunction

  function sgi_gen_cfg random_cfg(int mode = -1);
    sgi_gen_cfg cfg = new();
    if (!cfg.randomize()) sgi_report::fail(name, "generator settings did not randomize");
    if (mode >= 0) cfg.mode = mode;
    return cfg;
  endfunction

  // First strobe of a job on the pins, relative to its dispatch
  function longint first_strobe(sgi_job job);
    for (longint cycle = job.start_cycle; cycle <= env.last_cycle(); cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      if ((f.wrck | f.sel | f.shift | f.capt | f.upd | f.occ_req) === 1'b1) return cycle;
    end
    return -1;
  endfunction

  // The replay checks the start; this keeps the measured offset of each job
  function void check_start_timing(sgi_job job);
    longint strobe = first_strobe(job);
    if (strobe >= 0) start_offsets.push_back(int'(strobe - job.dispatch_cycle));
    require(strobe >= 0, $sformatf("%s: a strobe on the pins", job.name));
  endfunction

  function sgi_program scan_program(int c, sgi_gen_cfg cfg, string prog_name);
    sgi_scan_gen gen = new(env.agent[c].wrapper, cfg, prog_name);
    return gen.build();
  endfunction

  // A short scan program on channel c, not yet packed for a job
  function sgi_program short_scan(int c, int mode, string prog_name, int patterns = 1);
    sgi_gen_cfg cfg = random_cfg(mode);
    cfg.num_patterns = patterns;
    cfg.atspeed_pct  = 0;
    cfg.wbr_access   = 0;
    return scan_program(c, cfg, prog_name);
  endfunction

  // A program long enough to still run after a few thousand cycles
  function sgi_program long_scan(int c, string prog_name, int patterns, int divide);
    sgi_gen_cfg cfg = random_cfg(RES_CORE_MODE);
    cfg.num_patterns = patterns;
    cfg.divide = divide;
    cfg.wbr_access = 0;
    cfg.atspeed_pct = 0;
    return scan_program(c, cfg, prog_name);
  endfunction

  // Timer value now, as the block counts it
  function longint timer_now();
    return env.timer_of(now_cycle());
  endfunction

  function sgi_job timed_job(string job_name, int c, longint start_time, bit periodic,
                             bit [31:0] period);
    sgi_job job = new_job(
        job_name,
        c,
        short_scan(
            c, RES_CORE_MODE, job_name
        ),
        40'h40_0000_0000 + 40'(c) * 40'h10_0000,
        RES_CORE_MODE
    );
    job.start_time = 64'(start_time);
    job.periodic = periodic;
    job.period = period;
    return job;
  endfunction

  // First quiesce request after a cycle
  function longint quiesce_rise(int c, longint from);
    for (longint cycle = from; cycle <= env.last_cycle(); cycle++) begin
      if (env.frame(c, cycle).qreq === 1'b1 && env.frame(c, cycle - 1).qreq !== 1'b1) return cycle;
    end
    return -1;
  endfunction

  // WRSTN asserted after an abort, in cycles
  function int wrstn_latency(int c, longint from);
    for (longint cycle = from; cycle <= env.last_cycle(); cycle++) begin
      if (env.frame(c, cycle).wrstn === 1'b0) return int'(cycle - from);
    end
    return -1;
  endfunction

  function void check_latency(sgi_job job);
    int latency = wrstn_latency(job.channel, job.abort_cycle);
    sgi_report::check(latency >= 0 && latency <= 64, job.name, $sformatf(
                      "WRSTN asserted %0d cycles after the abort, requirement 64", latency));
    if (latency > env.worst_abort_latency) env.worst_abort_latency = latency;
  endfunction

  // Last cycle before the posting cycle
  function longint job_last(sgi_job job);
    return job.post_cycle >= 0 ? job.post_cycle - 1 : env.last_cycle();
  endfunction

  // dcmp_o zero from a cycle to the posting cycle
  function void check_zero_from(sgi_job job, longint from, string what);
    for (longint cycle = from; cycle <= job_last(job); cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      if (f.dcmp !== 4'h0) begin
        sgi_report::fail(job.name, $sformatf(
                         "dcmp_o %h in cycle %0d, %0d cycles after %s in cycle %0d",
                         f.dcmp,
                         cycle,
                         cycle - from + 1,
                         what,
                         from - 1
                         ));
        return;
      end
    end
  endfunction

  // Shift periods of the schedule without waits in the first cycles
  function int ideal_shift_periods(sgi_job job, int window);
    int cycles = 0;
    int count = 0;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (!step.timed()) continue;
      if (step.kind == SK_SHIFT) begin
        for (int p = 0; p < step.count && cycles + (p + 1) * step.divide <= window; p++) count++;
      end
      cycles += step.length();
      if (cycles >= window) break;
    end
    return count;
  endfunction

  // Poll ADMITTED against BUDGET in the background
  task automatic watch_admitted();
    bit [31:0] data;
    while (!watch_stop) begin
      env.read(A_ADMITTED, data);
      watch_reads++;
      sgi_report::check(int'(data) <= env.budget_shadow, name, $sformatf(
                        "ADMITTED %0d above BUDGET %0d", data, env.budget_shadow));
    end
  endtask
endclass
