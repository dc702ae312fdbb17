// CRC passes under load

class sgi_test_crc_load extends sgi_test_review;
  localparam int BURST_LINES = sgi_pkg::MAX_BURST_BEATS;

  // Passes seen in VERIFY beside a channel in RUN
  int     verify_beside_run;
  bit     watch_pair_stop;

  // Verifying channels beside the delivery figures
  bit     delivered;
  int     passes     [NCH];
  sgi_job finals     [$];

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    check_crc_function();
    case (name)
      "crc_budget": test_budget();
      "crc_reserve": test_reserve();
      "crc_delivery": test_delivery_beside_passes();
      default: sgi_report::fail(name, "unknown test");
    endcase
  endtask

  // Helpers

  // CRC-32 of IEEE 802.3 over the first bytes of a little-endian word image
  function automatic bit [31:0] image_crc(bit [31:0] words[$], int length);
    bit [31:0] crc = '1;
    for (int i = 0; i < length; i++) begin
      crc ^= 32'(8'(words[i/4] >> (8 * (i % 4))));
      repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // Check values of the standard and of the specification's example
  function void check_crc_function();
    bit [31:0] digits [$] = '{32'h3433_3231, 32'h3837_3635, 32'h0000_0039};
    bit [31:0] example[$] = '{32'h0100_0100, 32'h3F00_0000};
    sgi_report::check(image_crc(digits, 9) == 32'hCBF4_3926, name,
                      "testbench CRC-32 of \"123456789\" is not CBF43926");
    sgi_report::check(image_crc(example, 8) == 32'h4853_D050, name,
                      "testbench CRC-32 of PORT and END is not 4853D050");
  endfunction

  function bit [31:0] job_crc(sgi_job job);
    return image_crc(job.prog.words, job.prog_len);
  endfunction

  // T_VERIFY of the specification, from the first cycle in VERIFY to the result
  function automatic longint pass_bound(bit [39:0] base, int length, int latency, int sharers);
    longint first_line = longint'(base >> 4);
    longint last_line = longint'((base + 40'(length) - 1) >> 4);
    longint bursts = 0;
    longint reserve = sgi_pkg::FILL_SLOTS;
    longint turn = latency + 9 + TB_RING_LINES + TB_NUM_SLOTS + NCH;
    longint ring_bursts = TB_RING_LINES / BURST_LINES;
    longint ring_period = (turn + ring_bursts - 1) / ring_bursts;
    longint share_period = (sharers * (latency + 7) + reserve - 1) / reserve;
    longint period = ring_period > share_period ? ring_period : share_period;
    longint first_wait = ((sharers - 1 + reserve - 1) / reserve) * (latency + 7);

    // Count bursts page by page
    for (longint line = first_line; line <= last_line; ) begin
      longint page_end = ((line >> 8) + 1) << 8;
      longint lines = (last_line + 1 < page_end ? last_line + 1 : page_end) - line;
      bursts += (lines + BURST_LINES - 1) / BURST_LINES;
      line += lines;
    end
    return 8 + first_wait + (bursts - 1) * period + bursts + turn;
  endfunction

  // Longest time from AR to RLAST over a set of bursts
  function automatic int worst_latency(int indices[$], ref longint last[int]);
    int worst = 0;
    foreach (indices[i]) begin
      int index = indices[i];
      if (last.exists(index) && int'(last[index] - env.mem.ar_log[index].cycle) > worst)
        worst = int'(last[index] - env.mem.ar_log[index].cycle);
    end
    return worst;
  endfunction

  // First cycle after the dispatch with WRSTN asserted
  function longint wrstn_fall(sgi_job job);
    for (longint cycle = job.dispatch_cycle; cycle <= env.last_cycle(); cycle++) begin
      if (env.frame(job.channel, cycle).wrstn === 1'b0) return cycle;
    end
    return -1;
  endfunction

  // Cycles of the timed steps the model predicts for a program
  function int run_cycles(int c, sgi_program prog, int mode);
    sgi_job_prediction prediction = sgi_ref_model::predict(
        prog.words, prog.length_bytes(), prog.base_offset, c, mode, env.agent[c].wrapper.clone()
    );
    int total = 0;
    foreach (prediction.steps[i]) if (prediction.steps[i].timed()) total += prediction.steps[i].length();
    return total;
  endfunction

  // Program of 32 lanes at divide 2, twice the delivery target's rate
  function sgi_program heavy_program(int c, int patterns);
    sgi_gen_cfg cfg = new();
    void'(fresh_wrapper(c, 32, 32, c + 61));
    if (!cfg.randomize()) sgi_report::fail(name, "heavy settings did not randomize");

    // Fix the settings after the draw, as for the delivery programs
    cfg.mode = 0;
    cfg.divide = 2;
    cfg.extra_lanes = 0;
    cfg.wbr_access = 0;
    cfg.atspeed_pct = 0;
    cfg.mask_pct = 0;
    cfg.num_patterns = patterns;
    cfg.overlap = 1;
    return scan_program(c, cfg, $sformatf("heavy%0d", c));
  endfunction

  // Set-up, CRC registers and the arming CTRL write of a job with CRC_EN
  task automatic arm_checked(sgi_job job, bit [31:0] expected_crc, int verify_lead,
                             bit [31:0] ctrl);
    int     c = job.channel;
    longint last;
    job.crc_en = 1;
    job.prog_crc = expected_crc;
    job.verify_lead = 32'(verify_lead);
    if (ctrl != CTRL_START) job.timed = 1;
    env.setup_job(job);
    env.clear_cause(c);
    env.arm_job(job);
    env.write(chan_addr(c, R_CTRL), ctrl, 0, last);
    job.start_cycle = last;
    job.wait_cycle  = last + 1;
  endtask

  // Read bursts of one channel's address region
  function void region_bursts(bit [39:0] low, bit [39:0] high, longint from, longint to,
                              ref int indices[$]);
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.addr >= low && ar.addr < high && ar.cycle >= from && ar.cycle <= to)
        indices.push_back(i);
    end
  endfunction

  // Cycle of the last beat of every read burst
  function void last_beats(ref longint last[int]);
    foreach (env.mem.r_log[i]) begin
      int burst = env.mem.r_log[i].burst;
      if (!last.exists(burst) || env.mem.r_log[i].cycle > last[burst])
        last[burst] = env.mem.r_log[i].cycle;
    end
  endfunction

  // Model check of a job with CRC_EN, and CRC_RESULT against the testbench's own CRC
  task automatic check_checked(sgi_job job);
    bit [31:0] expected = job_crc(job);
    env.check_job(job);
    sgi_report::check(job.crc_result == expected, job.name, $sformatf(
                      "CRC_RESULT %h, testbench CRC-32 %h", job.crc_result, expected));
  endtask

  // Sample one channel in VERIFY beside another in RUN, and ADMITTED against BUDGET
  task automatic watch_pair(int verifying, int running);
    int        first;
    int        middle;
    int        last;
    bit [31:0] admitted;
    while (!watch_pair_stop) begin
      env.chan_state(verifying, first);
      env.chan_state(running, middle);
      env.read(A_ADMITTED, admitted);
      env.chan_state(verifying, last);
      watch_reads++;
      sgi_report::check(int'(admitted) <= env.budget_shadow, name, $sformatf(
                        "ADMITTED %0d above BUDGET %0d", admitted, env.budget_shadow));
      if (first == ST_VERIFY && last == ST_VERIFY && middle == ST_RUN) verify_beside_run++;
      env.wait_cycles(20);
    end
  endtask

  // Budget 10, two periodic jobs of weight 8, one verifying while the other runs
  task automatic test_budget();
    int         a = urand(0, NCH - 1);
    int         b = (a + urand(1, NCH - 1)) % NCH;
    int         lead = 1500;
    int         latency = 300;
    int         occurrences = 3;
    int         patterns;
    int         run_a;
    int         run_b;
    int         verify_lead;
    longint     b_first;
    longint     a_offset;
    longint     period;
    bit  [31:0] crc;
    bit  [31:0] data;
    bit  [31:0] low;
    bit  [31:0] high;
    sgi_program prog_a;
    sgi_program prog_b;
    sgi_job     job_a;
    sgi_job     job_b;
    longint     last_beat[int];
    longint     b_dispatch;
    longint     b_post;
    env.mem.lat_min = 100;
    env.mem.lat_max = latency;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.power_check = 1;
    env.budget_shadow = 10;
    env.wr(A_BUDGET, 10);
    env.wr(A_PREP_LEAD, 32'(lead));

    // Programs: A eight rings long, B running through A's pass
    void'(fresh_wrapper(a, 16, 64, a + 71));
    void'(fresh_wrapper(b, 16, 64, b + 73));
    patterns = 8;
    do begin
      prog_a = long_scan(a, "verified", patterns, 2);
      patterns += 4;
    end while (prog_a.num_lines() < 8 * TB_RING_LINES && patterns < 200);
    require(prog_a.num_lines() >= 8 * TB_RING_LINES, "program A eight rings long");
    job_a = new_job("verified0", a, prog_a, 40'hC4_0000_0000 + 40'(a) * 40'h100_0000, RES_CORE_MODE);

    // Size VERIFY_LEAD for the latency plus every slot's beats queued ahead on R
    verify_lead = int'(pass_bound(job_a.base, job_a.prog_len, latency + BURST_LINES * TB_NUM_SLOTS, 1));
    patterns = 4;
    do begin
      prog_b = long_scan(b, "plain", patterns, 8);
      run_b = run_cycles(b, prog_b, RES_CORE_MODE);
      patterns += 2;
    end while (run_b < verify_lead + 2000 && patterns < 200);
    require(run_b >= verify_lead + 2000, "B runs through A's whole VERIFY_LEAD");
    run_a = run_cycles(a, prog_a, RES_CORE_MODE);

    // B at b_first + k * period, A's WAIT entry 600 cycles after B's predicted end
    a_offset = longint'(run_b) + 600 + lead;
    period = a_offset + run_a + 1000 + lead;
    b_first = timer_now() + 3000;
    sgi_report::info(name, $sformatf(
                     "A ch%0d: %0d lines, run %0d cycles, VERIFY_LEAD %0d; B ch%0d: run %0d cycles; period %0d",
                     a, prog_a.num_lines(), run_a, verify_lead, b, run_b, period));

    job_b = new_job("plain0", b, prog_b, 40'hC4_0000_0000 + 40'(b) * 40'h100_0000, RES_CORE_MODE);
    job_a.weight = 8;
    job_b.weight = 8;
    job_a.periodic = 1;
    job_b.periodic = 1;
    job_a.period = 32'(period);
    job_b.period = 32'(period);
    job_b.start_time = 64'(b_first);
    job_a.start_time = 64'(b_first + a_offset);
    crc = job_crc(job_a);
    env.arm_timed(job_b);
    arm_checked(job_a, crc, verify_lead, CTRL_TIMED_EN | CTRL_PERIODIC);
    fork
      watch_pair(a, b);
    join_none

    for (int k = 0; k < occurrences; k++) begin
      longint b_start = b_first + k * period;
      longint a_start = b_first + a_offset + k * period;
      longint verify_from = env.cycle_of(a_start - lead - verify_lead);
      longint wait_from = env.cycle_of(a_start - lead);
      int     pass_bursts[$];
      int     pass_lines = 0;
      longint pass_end = -1;
      longint rise;
      longint bound;
      int     measured;
      int     beside_before = verify_beside_run;

      // B's occurrence
      env.wait_job(job_b, int'(period) + 10000);
      env.check_job(job_b);
      b_dispatch = job_b.dispatch_cycle;
      b_post = job_b.post_cycle;
      sgi_report::check(job_b.start_stamp == 64'(b_start), job_b.name, $sformatf(
                        "START_STAMP %0d, expected %0d", job_b.start_stamp, b_start));
      if (k < occurrences - 1) begin
        sgi_job next = new_job($sformatf("plain%0d", k + 1), b, prog_b, job_b.base, RES_CORE_MODE);
        next.weight = 8;
        next.start_cycle = now_cycle();
        env.arm_job(next);
        job_b = next;
      end else begin
        env.chan_wr(b, R_CTRL, 0);
      end

      // A's occurrence: pass inside B's run, dispatch at its start time
      env.wait_job(job_a, int'(period) + 10000);
      check_checked(job_a);
      sgi_report::check(job_a.start_stamp == 64'(a_start), job_a.name, $sformatf(
                        "START_STAMP %0d, expected %0d", job_a.start_stamp, a_start));
      region_bursts(job_a.base & ~40'hFF_FFFF, (job_a.base & ~40'hFF_FFFF) + 40'h100_0000,
                    job_a.start_cycle, wait_from, pass_bursts);
      last_beats(last_beat);
      foreach (pass_bursts[i]) begin
        tb_ar_t ar = env.mem.ar_log[pass_bursts[i]];
        pass_lines += ar.len + 1;
        if (last_beat.exists(pass_bursts[i]) && last_beat[pass_bursts[i]] > pass_end)
          pass_end = last_beat[pass_bursts[i]];
        sgi_report::check(ar.cycle >= verify_from, job_a.name, $sformatf(
                          "read of %h in cycle %0d, before VERIFY entry at timer %0d (cycle %0d)",
                          ar.addr, ar.cycle, a_start - lead - verify_lead, verify_from));
      end
      measured = worst_latency(pass_bursts, last_beat);
      bound = pass_bound(job_a.base, job_a.prog_len, measured, 1);
      sgi_report::check(pass_end - verify_from <= bound, job_a.name, $sformatf(
                        "pass's last beat %0d cycles after VERIFY entry, bound %0d at latency %0d",
                        pass_end - verify_from, bound, measured));
      sgi_report::check(pass_lines >= prog_a.num_lines() && pass_end >= 0 && pass_end < wait_from,
                        job_a.name, $sformatf(
                        "pass read %0d of %0d lines, last beat in cycle %0d, WAIT entry in cycle %0d",
                        pass_lines, prog_a.num_lines(), pass_end, wait_from));
      rise = quiesce_rise(a, job_a.start_cycle);
      sgi_report::check(rise >= wait_from, job_a.name, $sformatf(
                        "quiesce request in cycle %0d, before WAIT entry in cycle %0d", rise,
                        wait_from));
      env.check_quiet(a, job_a.start_cycle + 1, wait_from - 1);
      require(b_dispatch < verify_from && b_post > pass_end, $sformatf(
              "B in RUN through A's pass, occurrence %0d", k));
      require(verify_beside_run > beside_before, $sformatf(
              "A seen in VERIFY while B ran, occurrence %0d", k));
      result($sformatf(
             "occurrence %0d: A's pass of %0d lines from cycle %0d to %0d (bound %0d at latency %0d), WAIT at %0d, B in RUN from %0d to %0d",
             k, pass_lines, verify_from, pass_end, verify_from + bound, measured, wait_from,
             b_dispatch, b_post));
      if (k < occurrences - 1) begin
        sgi_job next = new_job($sformatf("verified%0d", k + 1), a, prog_a, job_a.base,
                               RES_CORE_MODE);
        next.weight = 8;
        next.crc_en = 1;
        next.prog_crc = crc;
        next.verify_lead = 32'(verify_lead);
        next.start_cycle = now_cycle();
        env.arm_job(next);
        job_a = next;
      end
    end
    watch_pair_stop = 1;
    env.chan_wr(a, R_CTRL, 0);
    env.chan_rd(a, R_MISSED_COUNT, data);
    sgi_report::check(data == 0, name, $sformatf("ch%0d MISSED_COUNT %0d", a, data));
    env.chan_rd(b, R_MISSED_COUNT, data);
    sgi_report::check(data == 0, name, $sformatf("ch%0d MISSED_COUNT %0d", b, data));
    env.chan_rd(a, R_START_TIME_LO, low);
    env.chan_rd(a, R_START_TIME_HI, high);
    sgi_report::check({high, low} == 64'(b_first + a_offset + occurrences * period), name,
                      $sformatf("A's START_TIME %0d after %0d occurrences", {high, low},
                                occurrences));
    result($sformatf(
           "%0d periods of %0d cycles: A verified and ran, B ran, every one; widest released weight %0d of BUDGET 10, %0d pin checks, %0d samples with A in VERIFY beside B in RUN",
           occurrences, period, env.max_wrstn_weight, env.power_checks, verify_beside_run));
    require(env.jobs_checked == 2 * occurrences, "every occurrence of A and B checked");
    require(env.power_checks > 1000, "released weights checked on the pins");
    require(watch_reads > 100, "STATUS and ADMITTED sampled through the periods");
  endtask

  // Twelve channels in RUN above the bus rate beside one first fill and one pass
  task automatic test_reserve();
    int         latency = 300;
    int         fill_channel = 12;
    int         pass_channel = 13;
    sgi_job     running[$];
    sgi_job     fill_job;
    sgi_job     pass_job;
    sgi_program prog;
    int         patterns;
    bit  [31:0] crc;
    longint     join_cycle;
    longint     last_beat[int];
    longint     fill_end = -1;
    longint     pass_end = -1;
    longint     refetch = -1;
    longint     window_end;
    longint     fill_bound;
    longint     pass_bound_cycles;
    int         run_held_most = 0;
    int         reserve_held_most = 0;
    longint     from[$];
    longint     to[$];
    bit         by_run[$];
    int         reserve_bursts[$];
    int         latency_seen;
    int         underruns = 0;
    int         in_run_throughout = 0;
    longint     run_full_cycles = 0;
    longint     run_exit[12];
    env.mem.lat_min = 100;
    env.mem.lat_max = latency;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.watchdog_limit = 400000;
    require(NCH >= 14, "fourteen channels in the build");

    // Twelve delivery programs, a long fill and a long pass
    for (int c = 0; c < 12; c++) begin
      running.push_back(new_job($sformatf("running%0d", c), c, heavy_program(c, 60),
                                40'hC8_0000_0000 + 40'(c) * 40'h100_0000, RES_CORE_MODE));
    end
    void'(fresh_wrapper(fill_channel, 16, 64, 91));
    void'(fresh_wrapper(pass_channel, 16, 64, 93));
    patterns = 8;
    do begin
      prog = long_scan(fill_channel, "first_fill", patterns, 2);
      patterns += 4;
    end while (prog.num_lines() < 2 * TB_RING_LINES && patterns < 200);
    fill_job = new_job("first_fill", fill_channel, prog,
                       40'hC8_0000_0000 + 40'(fill_channel) * 40'h100_0000, RES_CORE_MODE);
    patterns = 8;
    do begin
      prog = long_scan(pass_channel, "pass", patterns, 2);
      patterns += 4;
    end while (prog.num_lines() < 8 * TB_RING_LINES && patterns < 200);
    pass_job = new_job("pass", pass_channel, prog,
                       40'hC8_0000_0000 + 40'(pass_channel) * 40'h100_0000, RES_CORE_MODE);
    require(fill_job.prog.num_lines() > TB_RING_LINES, "fill program longer than its ring");
    require(pass_job.prog.num_lines() >= 8 * TB_RING_LINES, "pass program eight rings long");
    crc = job_crc(pass_job);

    // Start the twelve, then the fill and the pass together once they run
    foreach (running[i]) env.setup_job(running[i]);
    foreach (running[i]) env.clear_cause(running[i].channel);
    foreach (running[i]) begin
      longint last;
      env.arm_job(running[i]);
      env.write(chan_addr(running[i].channel, R_CTRL), CTRL_START, 0, last);
      running[i].start_cycle = last;
    end
    foreach (running[i]) env.wait_state(running[i].channel, ST_RUN, 5000);
    env.wait_cycles(1000);
    env.setup_job(fill_job);
    env.clear_cause(fill_channel);
    arm_checked(pass_job, crc, 0, CTRL_START);
    env.arm_job(fill_job);
    begin
      longint last;
      env.write(chan_addr(fill_channel, R_CTRL), CTRL_START, 0, last);
      fill_job.start_cycle = last;
    end
    join_cycle = pass_job.start_cycle;
    sgi_report::info(name, $sformatf(
                     "twelve channels run; first fill of %0d lines and pass of %0d lines start",
                     fill_job.prog.num_lines(), pass_job.prog.num_lines()));
    // Above the bus rate a running job can end with UNDERRUN, which the model does not
    // time, so such a job is checked for its outcome only.
    foreach (running[i]) env.wait_job(running[i], 300000);
    foreach (running[i]) begin
      bit [31:0] status;
      env.chan_rd(running[i].channel, R_STATUS, status);
      if (int'(status[12:8]) == CA_UNDERRUN) begin
        running[i].expect_cause = CA_UNDERRUN;
        running[i].expect_outcome = OC_ABORTED;
        running[i].skip_pins = 1;
        running[i].skip_results = 1;
        underruns++;
      end
      env.check_job(running[i]);
      run_exit[i] = running[i].skip_pins ? wrstn_fall(running[i]) : running[i].end_cycle;
    end
    env.wait_job(fill_job, 300000);
    env.check_job(fill_job);
    env.wait_job(pass_job, 300000);
    check_checked(pass_job);

    // End of the first fill and of the pass, from the read log
    last_beats(last_beat);
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      int     owner = int'((ar.addr - 40'hC8_0000_0000) >> 24);
      longint ends = last_beat.exists(i) ? last_beat[i] : env.last_cycle();
      if (ar.addr < 40'hC8_0000_0000 || owner >= NCH || ar.cycle <= join_cycle) continue;
      if (owner == fill_channel && ar.cycle < fill_job.dispatch_cycle) begin
        reserve_bursts.push_back(i);
        if (ends > fill_end) fill_end = ends;
      end
      if (owner == pass_channel && refetch < 0) begin
        if (ar.addr == (pass_job.base & ~40'hF) && pass_end >= 0) refetch = ar.cycle;
        else begin
          reserve_bursts.push_back(i);
          if (ends > pass_end) pass_end = ends;
        end
      end
    end
    window_end = fill_end > refetch ? fill_end : refetch;
    latency_seen = worst_latency(reserve_bursts, last_beat);
    fill_bound = pass_bound(fill_job.base & ~40'hF, TB_RING_LINES * 16, latency_seen, 2);
    pass_bound_cycles = pass_bound(pass_job.base, pass_job.prog_len, latency_seen, 2);

    // The result is not on the pins. The refetch AR follows it by WAIT entry, admission
    // into PREP and the four cycles from a job's start to its first AR, so 8 cycles are
    // allowed for that path. A first fill is a pass over one ring that needs no ring
    // turn, and it is counted from its PREP entry two cycles after the START write.
    sgi_report::check(fill_end >= 0 && fill_end - (fill_job.start_cycle + 2) <= fill_bound,
                      fill_job.name, $sformatf("first fill took %0d cycles, bound %0d",
                                               fill_end - (fill_job.start_cycle + 2), fill_bound));
    sgi_report::check(refetch >= 0 && refetch - (pass_job.start_cycle + 1) - 8 <= pass_bound_cycles,
                      pass_job.name, $sformatf(
                      "pass took %0d cycles to the refetch from PROG_BASE, T_VERIFY %0d plus 8",
                      refetch - (pass_job.start_cycle + 1), pass_bound_cycles));
    foreach (running[i]) begin
      require(run_exit[i] > join_cycle, $sformatf(
              "%s in RUN when the fill and the pass began", running[i].name));
      if (run_exit[i] > window_end) in_run_throughout++;
    end

    // Read IDs held from AR to RLAST by RUN and by the fill and the pass
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      int     owner = int'((ar.addr - 40'hC8_0000_0000) >> 24);
      bit     in_run;
      longint dispatch;
      if (ar.addr < 40'hC8_0000_0000 || owner > pass_channel) continue;
      if (!last_beat.exists(i) || last_beat[i] < join_cycle || ar.cycle > window_end) continue;
      dispatch = owner < 12 ? running[owner].dispatch_cycle :
          (owner == fill_channel ? fill_job.dispatch_cycle : pass_job.dispatch_cycle);
      // A burst granted in ARMED can reach the bus up to two cycles after the dispatch
      if (ar.cycle > dispatch + 2) in_run = 1;
      else if (ar.cycle < dispatch) in_run = 0;
      else continue;
      from.push_back(ar.cycle);
      to.push_back(last_beat[i]);
      by_run.push_back(in_run);
    end
    for (longint cycle = join_cycle; cycle <= window_end; cycle++) begin
      int run_held = 0;
      int reserve_held = 0;
      foreach (from[i]) begin
        if (from[i] <= cycle && cycle <= to[i]) begin
          if (by_run[i]) run_held++;
          else reserve_held++;
        end
      end
      if (run_held == TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS) run_full_cycles++;
      if (run_held > run_held_most) run_held_most = run_held;
      if (reserve_held > reserve_held_most) reserve_held_most = reserve_held;
    end
    sgi_report::check(run_held_most <= TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS, name, $sformatf(
                      "channels in RUN held %0d read IDs, NUM_SLOTS - FILL_SLOTS %0d",
                      run_held_most, TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS));
    sgi_report::check(reserve_held_most <= sgi_pkg::FILL_SLOTS, name, $sformatf(
                      "the fill and the pass held %0d read IDs, FILL_SLOTS %0d",
                      reserve_held_most, sgi_pkg::FILL_SLOTS));
    require(run_held_most >= TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS,
            "channels in RUN used every unreserved read ID");
    result($sformatf(
           "first fill %0d cycles (bound %0d), pass of %0d lines %0d cycles to the refetch (T_VERIFY %0d + 8), at most %0d cycles from AR to RLAST",
           fill_end - (fill_job.start_cycle + 2), fill_bound, pass_job.prog.num_lines(),
           refetch - (pass_job.start_cycle + 1), pass_bound_cycles, latency_seen));
    result($sformatf(
           "read IDs held at most: %0d by twelve channels in RUN, %0d by the fill and the pass; RUN held all %0d unreserved IDs in %0d of %0d cycles",
           run_held_most, reserve_held_most, TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS, run_full_cycles,
           window_end - join_cycle + 1));
    result($sformatf(
           "%0d of twelve running channels in RUN through the fill and the pass, %0d ended with UNDERRUN above the bus rate",
           in_run_throughout, underruns));
    require(env.jobs_checked == 14, "fourteen jobs checked");
  endtask

  // The eight channels of the delivery figures beside four channels verifying
  task automatic test_delivery_beside_passes();
    sgi_job jobs[$];
    int     worst_percent = 100;
    longint window_end = 0;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.watchdog_limit = 400000;
    require(NCH >= 12, "twelve channels in the build");
    for (int c = 0; c < 8; c++) begin
      jobs.push_back(new_job($sformatf("delivery%0d", c), c, delivery_program(c, 175),
                             40'hB0_0000_0000 + 40'(c) * 40'h100_0000, RES_CORE_MODE));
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

    // Four channels verify with a wrong PROG_CRC until the window closes, then once right
    for (int n = 0; n < 4; n++) begin
      automatic int c = 8 + n;
      fork
        begin
          sgi_program prog;
          int         patterns = 8;
          bit [31:0]  crc;
          void'(fresh_wrapper(c, 16, 64, c + 41));
          do begin
            prog = long_scan(c, $sformatf("verifier%0d", c), patterns, 2);
            patterns += 4;
          end while (prog.num_lines() < 4 * TB_RING_LINES && patterns < 200);
          require(prog.num_lines() >= 4 * TB_RING_LINES, $sformatf(
                  "ch%0d program four rings long", c));
          while (!delivered) begin
            sgi_job job = new_job($sformatf("verifier%0d_%0d", c, passes[c]), c, prog,
                                  40'hBC_0000_0000 + 40'(c) * 40'h100_0000, RES_CORE_MODE);
            crc = job_crc(job);
            arm_checked(job, crc ^ 32'h8000_0001, 0, CTRL_START);
            env.wait_job(job, 100000);
            check_checked(job);
            sgi_report::check(job.cause() == CA_CRC_ERROR && !job.dispatched, job.name,
                              "a pass against a wrong PROG_CRC did not end with CRC_ERROR");
            passes[c]++;
          end
          begin
            sgi_job job = new_job($sformatf("verifier%0d_run", c), c, prog,
                                  40'hBC_0000_0000 + 40'(c) * 40'h100_0000, RES_CORE_MODE);
            arm_checked(job, job_crc(job), 0, CTRL_START);
            finals.push_back(job);
          end
        end
      join_none
    end

    foreach (jobs[i]) env.wait_state(jobs[i].channel, ST_RUN, 20000);
    env.wait_cycles(21000);
    delivered = 1;
    finish_jobs(jobs, 300000);
    while (finals.size() < 4) env.wait_cycles(16);
    foreach (finals[i]) env.wait_job(finals[i], 100000);
    foreach (finals[i]) check_checked(finals[i]);
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      int seen = env.replayer.count_shift_periods(job.channel, job.first_step_cycle,
                                                  job.first_step_cycle + 20000);
      int ideal = ideal_shift_periods(job, 20000);
      int percent = ideal > 0 ? (100 * seen) / ideal : 0;
      sgi_report::check(job.cause() == CA_DONE, job.name, "delivery job did not finish");
      sgi_report::check(ideal > 0 && 100 * seen >= 95 * ideal, job.name, $sformatf(
                        "%0d of %0d programmed shift cycles in 20,000 cycles", seen, ideal));
      if (percent < worst_percent) worst_percent = percent;
      if (job.first_step_cycle + 20000 > window_end) window_end = job.first_step_cycle + 20000;
      result($sformatf(
             "%s: %0d of %0d shift cycles delivered in 20,000 cycles (%0d.%0d%%), %0d boundary wait cycles",
             job.name, seen, ideal, ideal > 0 ? (1000 * seen / ideal) / 10 : 0,
             ideal > 0 ? (1000 * seen / ideal) % 10 : 0, job.waits_seen));
    end
    for (int c = 8; c < 12; c++) begin
      require(passes[c] >= 2, $sformatf("ch%0d verified twice beside the delivery", c));
      result($sformatf("ch%0d: %0d passes ended CRC_ERROR, then one matched and ran", c, passes[c]));
    end
    result($sformatf(
           "delivery beside four verifying channels: worst channel %0d%% of the programmed rate (target 95%%)",
           worst_percent));
    require(env.jobs_checked == 12 + passes.sum(), "every delivery job, pass and verified run checked");
  endtask
endclass
