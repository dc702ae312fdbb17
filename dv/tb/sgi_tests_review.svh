// Review cases and coverage gaps

class sgi_test_review extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "r2_stale_reads": test_stale_reads();
      "r2_abort_timed": test_abort_timed();
      "r2_los": test_los();
      "r2_fill_starve": test_fill_starve();
      "r2_underrun": test_underrun();
      "r2_occ_late_fall": test_occ_late_fall();
      "abort_drain": test_abort_drain();
      "cause_collision": test_cause_collision();
      "never_answers": test_never_answers();
      default: super.body();
    endcase
  endtask

  // Helpers

  // Replace a channel's wrapper by one with equal chains
  function sgi_wrapper_model fresh_wrapper(int c, int chains, int length, int salt);
    sgi_core_behav    core = new(salt);
    sgi_wrapper_model wrapper;
    int               lengths          [$];
    repeat (chains) lengths.push_back(length);
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("wrapper%0d", c), core, 4, 8);
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    env.agent[c].wrapper = wrapper;
    return wrapper;
  endfunction

  // Read bursts of an address range accepted by a cycle and not complete by it
  function int reads_in_flight(bit [39:0] low, bit [39:0] high, longint cycle);
    int beats[int];
    int count = 0;
    foreach (env.mem.r_log[i]) begin
      int burst = env.mem.r_log[i].burst;
      if (env.mem.r_log[i].cycle > cycle) continue;
      if (beats.exists(burst)) beats[burst]++;
      else beats[burst] = 1;
    end
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      int     seen = beats.exists(i) ? beats[i] : 0;
      if (ar.addr < low || ar.addr >= high || ar.cycle > cycle) continue;
      if (seen <= ar.len) count++;
    end
    return count;
  endfunction

  function longint last_beat_in(bit [39:0] low, bit [39:0] high);
    longint latest = -1;
    foreach (env.mem.r_log[i]) begin
      bit [39:0] addr = {env.mem.r_log[i].line, 4'h0};
      if (addr >= low && addr < high && env.mem.r_log[i].cycle > latest) begin
        latest = env.mem.r_log[i].cycle;
      end
    end
    return latest;
  endfunction

  function longint first_ar_in(bit [39:0] low, bit [39:0] high, longint from);
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle >= from && ar.addr >= low && ar.addr < high) return ar.cycle;
    end
    return -1;
  endfunction

  // A new job fetches only after the discarded reads of the old one returned
  function void check_fetch_order(string what, bit [39:0] old_base, bit [39:0] new_base,
                                  longint from);
    longint old_last = last_beat_in(old_base, old_base + 40'h10_0000);
    longint new_first = first_ar_in(new_base, new_base + 40'h10_0000, from);
    sgi_report::check(new_first >= 0 && new_first > old_last, name, $sformatf(
                      "%s: first read of the new job in cycle %0d, last discarded beat in cycle %0d",
                      what,
                      new_first,
                      old_last
                      ));
  endfunction

  function bit pins_match(tb_frame_t f, tb_expect_t e);
    if (f.wrstn !== 1'b1 || f.wrck !== e.wrck || f.shift !== e.shift || f.capt !== e.capt) return 0;
    if (f.upd !== e.upd || f.sel !== e.sel || f.occ_req !== 1'b0) return 0;
    if (e.wsi_care && f.wsi !== e.wsi) return 0;
    if (((f.wpi ^ e.wpi) & e.wpi_care) != 0 || $isunknown(f.wpi & e.wpi_care)) return 0;
    return 1;
  endfunction

  // First cycle from the first step on whose pins leave the schedule, or -1.
  // Only for programs without at-speed steps and without boundary waits.
  function longint first_deviation(sgi_job job, longint first, output int at_step,
                                   output int at_cycle);
    int            c = job.channel;
    longint        cycle = first;
    bit            held_wsi = 0;
    bit            wsi_care = 1;
    bit     [31:0] held_wpi = 0;
    bit     [31:0] wpi_care = 32'hFFFF_FFFF;
    at_step  = -1;
    at_cycle = -1;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (step.kind == SK_END || step.kind == SK_ERROR) break;
      if (!step.timed()) continue;
      for (int j = 0; j < step.length(); j++) begin
        tb_expect_t e = '{default: 0};
        e.wsi = held_wsi;
        e.wsi_care = wsi_care;
        e.wpi = held_wpi;
        e.wpi_care = wpi_care;
        sgi_replay::step_frame(step, j, e);
        if (!pins_match(env.frame(c, cycle), e)) begin
          at_step  = i;
          at_cycle = j;
          return cycle;
        end
        cycle++;
      end
      if (step.kind == SK_SHIFT) begin
        if (step.par) begin
          held_wpi = step.stim[step.count-1] & low_mask(step.width);
          wpi_care = low_mask(step.width);
        end else begin
          held_wsi = step.stim[step.count-1][0];
          wsi_care = 1;
        end
      end
    end
    return -1;
  endfunction

  // First rise of the OCC request after a cycle
  function longint occ_rise(int c, longint from, longint to);
    for (longint cycle = from; cycle <= to; cycle++) begin
      if (env.frame(c, cycle).occ_req === 1'b1 && env.frame(c, cycle - 1).occ_req !== 1'b1) begin
        return cycle;
      end
    end
    return -1;
  endfunction

  // No request, isolation, wrapper release or strobe on a channel in a cycle range
  function void check_untouched(int c, longint from, longint to, string what);
    for (longint cycle = from; cycle <= to; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      if ({f.qreq, f.ireq, f.wrstn, f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req} !== '0) begin
        sgi_report::fail(name, $sformatf(
                         "%s: ch%0d request, WRSTN or strobe high in cycle %0d (qreq %b ireq %b wrstn %b)",
                         what,
                         c,
                         cycle,
                         f.qreq,
                         f.ireq,
                         f.wrstn
                         ));
        return;
      end
    end
  endfunction

  function int sum_shift_cycles(sgi_job job);
    int total = 0;
    foreach (job.pred.steps[i]) begin
      if (i > job.pred.last_step) break;
      if (job.pred.steps[i].kind == SK_SHIFT) total += job.pred.steps[i].count;
    end
    return total;
  endfunction

  // Program of the delivery target: 16 chains of 64, 16 lanes at divide 2
  function sgi_program delivery_program(int c, int patterns);
    sgi_gen_cfg cfg = new();
    void'(fresh_wrapper(c, 16, 64, c + 11));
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
    cfg.num_patterns = patterns;
    cfg.overlap = 1;
    return scan_program(c, cfg, $sformatf("delivery%0d", c));
  endfunction

  // Reads of stale data: a missed first fill and prefetch past END
  task automatic test_stale_reads();
    int        c = urand(0, NCH - 1);
    bit [39:0] base_missed = 40'hD0_0000_0000;
    bit [39:0] base_after_miss = 40'hD0_0100_0000;
    bit [39:0] base_early = 40'hD0_0200_0000;
    bit [39:0] base_after_end = 40'hD0_0300_0000;
    env.mem.lat_min = 280;
    env.mem.lat_max = 300;
    void'(fresh_wrapper(c, 16, 40, 53));
    sgi_report::info(name, $sformatf("channel %0d, read latency 280 to 300", c));

    // Timed job missed in PREP while its first fill is outstanding
    begin
      sgi_job missed = new_job(
          "missed_in_prep", c, long_scan(c, "first_fill", 20, 2), base_missed, RES_CORE_MODE
      );
      sgi_job next = new_job(
          "after_miss",
          c,
          short_scan(
              c, RES_CORE_MODE, "after_miss", 2
          ),
          base_after_miss,
          RES_CORE_MODE
      );
      longint miss_cycle;
      int at_miss;
      int at_start;
      require(missed.prog.num_lines() > TB_RING_LINES, "missed program longer than the ring");
      env.wr(A_PREP_LEAD, 150);
      missed.start_in = 40;
      missed.expect_cause = CA_START_MISSED;
      missed.expect_outcome = OC_MISSED;
      env.arm_timed(missed);
      env.wait_job(missed, 5000);
      env.check_job(missed);
      miss_cycle = env.cycle_of(longint'(missed.start_time));
      at_miss = reads_in_flight(base_missed, base_missed + 40'h10_0000, miss_cycle);
      sgi_report::check(
          at_miss <= sgi_pkg::FILL_SLOTS, name, $sformatf(
          "%0d first-fill bursts outstanding in PREP, FILL_SLOTS %0d", at_miss, sgi_pkg::FILL_SLOTS
          ));
      require(at_miss >= 4, "four first-fill bursts outstanding when the start was missed");

      // New base and START at once
      env.start_job(next);
      at_start = reads_in_flight(base_missed, base_missed + 40'h10_0000, next.start_cycle);
      require(at_start > 0, "discarded reads still in flight at the new START");
      env.wait_job(next, 30000);
      env.check_job(next);
      check_fetch_order("after the miss", base_missed, base_after_miss, next.start_cycle);
      result($sformatf(
             "missed in PREP with %0d bursts outstanding, %0d still in flight at the new START",
             at_miss,
             at_start
             ));
      env.wr(A_PREP_LEAD, 'h1000);
    end

    // END long before PROG_LEN with prefetched bursts in flight
    begin
      sgi_program early = delivery_program(c, 20);
      sgi_program filler = long_scan(c, "filler", 6, 2);
      sgi_instr   pad = new();
      sgi_job     job;
      sgi_job     next;
      int         lines_to_end = early.num_lines();
      int         at_end;
      int         at_start;
      repeat (8) foreach (filler.words[i]) pad.raw.push_back(filler.words[i]);
      early.instrs.push_back(pad);
      early.pack();
      job = new_job("early_end", c, early, base_early, RES_CORE_MODE);
      sgi_report::info(name, $sformatf("END in line %0d of %0d", lines_to_end, early.num_lines()));
      env.start_job(job);
      env.wait_job(job, 50000);
      env.check_job(job);
      at_end = reads_in_flight(base_early, base_early + 40'h10_0000, job.end_cycle);
      require(job.end_cycle > 0 && at_end > 0, "prefetched reads in flight when END executed");
      next = new_job(
          "after_end",
          c,
          short_scan(
              c, RES_CORE_MODE, "after_end", 2
          ),
          base_after_end,
          RES_CORE_MODE
      );
      env.start_job(next);
      at_start = reads_in_flight(base_early, base_early + 40'h10_0000, next.start_cycle);
      env.wait_job(next, 30000);
      env.check_job(next);
      check_fetch_order("after END", base_early, base_after_end, next.start_cycle);
      result($sformatf(
             "END in line %0d of %0d with %0d bursts in flight, %0d still in flight at the restart",
             lines_to_end,
             early.num_lines(),
             at_end,
             at_start
             ));
    end
    require(env.jobs_checked == 4, "four jobs checked");
  endtask

  // Timed jobs aborted in WAIT, and a periodic job aborted by a timeout
  task automatic test_abort_timed();
    int            c = urand(0, NCH - 1);
    int            h = (c + 5) % NCH;
    bit     [31:0] data;
    bit     [31:0] lo;
    bit     [31:0] hi;
    longint        lead = 1000;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.wr(A_BUDGET, 100);
    env.budget_shadow = 100;
    env.wr(A_PREP_LEAD, 32'(lead));
    sgi_report::info(name, $sformatf("channel %0d, budget held by ch%0d", c, h));

    // One-shot, then periodic: entered WAIT with the budget full, aborted there
    for (int k = 0; k < 2; k++) begin
      bit periodic = k == 1;
      bit [31:0] period = periodic ? 32'd1500 : 32'd0;
      sgi_job hold = new_job(
          $sformatf(
              "budget_holder%0d", k
          ),
          h,
          end_only(),
          40'hE0_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      sgi_job job;
      longint start_time;
      longint watch_end;
      hold.weight = 100;
      env.agent[h].quiesce.rise_min = 3000;
      env.agent[h].quiesce.rise_max = 3000;
      env.start_job(hold);
      env.wait_state(h, ST_PREP, 200);
      job = timed_job(
          periodic ? "periodic_abort_in_wait" : "oneshot_abort_in_wait",
          c,
          timer_now() + 1800,
          periodic,
          period
      );
      start_time = longint'(job.start_time);
      job.weight = 10;
      job.expect_cause = CA_HOST_ABORT;
      env.arm_timed(job);
      env.wait_state(c, ST_WAIT, 2000);
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[2] == periodic, name, $sformatf(
                        "%s: TIMED_EN %0b in WAIT", job.name, data[2]));
      env.abort_job(job);
      env.wait_job(job, 500);
      env.check_job(job);
      sgi_report::check(job.end_stamp == 64'(env.timer_of(job.abort_cycle)), name, $sformatf(
                        "%s: abort in WAIT posted at timer %0d, expected the abort cycle %0d",
                        job.name,
                        job.end_stamp,
                        env.timer_of(
                            job.abort_cycle
                        )
                        ));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[2] == 0, name, $sformatf("%s: TIMED_EN set after ABORT", job.name));
      if (periodic) begin
        env.chan_rd(c, R_START_TIME_LO, lo);
        env.chan_rd(c, R_START_TIME_HI, hi);
        sgi_report::check({hi, lo} == 64'(start_time) + 64'(period), name, $sformatf(
                          "%s: START_TIME %0d after the abort, expected %0d",
                          job.name,
                          {
                            hi, lo
                          },
                          start_time + period
                          ));
      end

      // Free the budget and watch past the start times
      env.wait_job(hold, 8000);
      env.check_job(hold);
      env.agent[h].quiesce.rise_min = 1;
      env.agent[h].quiesce.rise_max = 8;
      watch_end = env.cycle_of(start_time + 3 * period + 600);
      if (watch_end < now_cycle() + 600) watch_end = now_cycle() + 600;
      env.wait_until_cycle(watch_end);
      check_untouched(c, job.abort_cycle + 2, watch_end, job.name);
      env.chan_rd(c, R_STATUS, data);
      sgi_report::check(
          data[2:0] == ST_IDLE && data[5:4] == OC_ABORTED && data[12:8] == CA_HOST_ABORT, name,
          $sformatf("%s: STATUS %h after the start time", job.name, data));
      env.chan_rd(c, R_END_STAMP_LO, lo);
      sgi_report::check(lo == job.end_stamp[31:0], name, $sformatf(
                        "%s: END_STAMP moved to %0d", job.name, lo));
      env.chan_rd(c, R_CAUSE, data);
      sgi_report::check(
          data == 32'h2, name, $sformatf(
          "%s: CAUSE %h after the start time, expected HOST_ABORT only", job.name, data));
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data == 0, name, $sformatf("%s: MISSED_COUNT %0d", job.name, data));
      if (periodic) begin
        env.chan_rd(c, R_START_TIME_LO, lo);
        env.chan_rd(c, R_START_TIME_HI, hi);
        sgi_report::check({hi, lo} == 64'(start_time) + 64'(period), name, $sformatf(
                          "%s: START_TIME %0d with TIMED_EN clear, expected %0d",
                          job.name,
                          {
                            hi, lo
                          },
                          start_time + period
                          ));
      end
      env.last_post[c] = watch_end;
    end

    // Periodic job aborted by a quiesce timeout before its start time
    env.wr(A_HS_TIMEOUT, 300);
    begin
      longint period = 6000;
      sgi_job job = timed_job("periodic_quiesce_timeout", c, timer_now() + 1500, 1, 32'(period));
      sgi_job next;
      longint first_time = longint'(job.start_time);
      longint next_entry = env.cycle_of(first_time + period - lead);
      longint rise;
      job.weight = 10;
      job.expect_cause = CA_QUIESCE_TIMEOUT;
      job.allow_extra = 16'h0400;
      env.agent[c].quiesce.rise_min = 700;
      env.agent[c].quiesce.rise_max = 700;
      env.arm_timed(job);
      env.wait_job(job, 5000);
      env.agent[c].quiesce.rise_min = 1;
      env.agent[c].quiesce.rise_max = 8;
      env.check_job(job);
      require(job.post_cycle > 0 && job.post_cycle < env.cycle_of(first_time),
              "quiesce timeout ended before the start time");
      env.chan_rd(c, R_START_TIME_LO, lo);
      env.chan_rd(c, R_START_TIME_HI, hi);
      sgi_report::check(
          {hi, lo} == 64'(first_time + period), name, $sformatf(
          "START_TIME %0d after the aborted occurrence, expected %0d", {hi, lo}, first_time + period
          ));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[3:2] == 2'b11, name, $sformatf(
                        "CTRL %h after a timeout abort, TIMED_EN and PERIODIC expected", data));
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data == 0, name, $sformatf("MISSED_COUNT %0d after a timeout abort", data));

      // The next occurrence comes from the advanced start time only
      next = new_job("periodic_next", c, job.prog, job.base, RES_CORE_MODE);
      next.weight = 10;
      env.clear_cause(c);
      next.start_cycle = now_cycle();
      env.arm_job(next);
      env.wait_job(next, 20000);
      env.check_job(next);
      rise = quiesce_rise(c, job.post_cycle);
      sgi_report::check(
          rise > next_entry, name, $sformatf(
          "quiesce request in cycle %0d, WAIT entry due in cycle %0d", rise, next_entry));
      sgi_report::check(
          next.start_stamp == 64'(first_time + period), name, $sformatf(
          "next occurrence START_STAMP %0d, expected %0d", next.start_stamp, first_time + period));
      env.chan_wr(c, R_CTRL, CTRL_ABORT);
      result($sformatf(
             "timeout abort posted %0d cycles before its start time; next occurrence at START_TIME + PERIOD",
             env.cycle_of(
                 first_time
             ) - job.post_cycle
             ));
    end
    env.wr(A_HS_TIMEOUT, 'h4000);
    env.wr(A_BUDGET, 'hFFF);
    env.budget_shadow = 'hFFF;
    require(env.jobs_checked == 6, "six jobs checked");
  endtask

  // Program with one LOS capture of two pulses, with or without the unload
  function sgi_program los_program(int c, bit par, int divide, int window, bit unload,
                                   string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    int               depth;
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    if (par) begin
      gen.load_wir(wrapper.op_intest_parallel);
      gen.set_port(wrapper.core.num_chains(), 1, divide);
      depth = wrapper.core.max_len();
    end else begin
      gen.load_wir(wrapper.op_intest_serial);
      gen.set_port(1, 0, divide);
      depth = wrapper.core.total_bits();
    end
    gen.prog.pattern(1);
    void'(gen.add_shift(depth, 0, 0, 0, 0));
    gen.prog.atspeed(2, 1, 8'(urand(1, 255)), window, $urandom());
    if (unload) begin
      void'(gen.add_shift(depth, 1, 0, 0, 1, 32'h0));
      void'(gen.prog.check());
    end
    return gen.finish_program();
  endfunction

  // Launch-off-shift with two pulses
  task automatic test_los();
    int c = urand(0, NCH - 1);
    int windows = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    void'(fresh_wrapper(c, 13, 20, 77));
    sgi_report::info(name, $sformatf("channel %0d, 13 chains of 20", c));
    for (int k = 0; k < 3; k++) begin
      bit par = k != 1;
      bit unload = k != 2;
      int window = urand(24, 48);
      string job_name = $sformatf(
          "los_%s%s", par ? "parallel" : "serial", unload ? "" : "_no_unload"
      );
      sgi_program prog = los_program(c, par, k == 0 ? 2 : 3, window, unload, job_name);
      sgi_job job = new_job(
          job_name, c, prog, 40'hF0_0000_0000 + 40'(k) * 40'h10_0000, RES_CORE_MODE
      );
      sgi_step los_step;
      sgi_wrapper_model model;
      int pulses_before = env.agent[c].occ_pulses_applied;
      longint start;
      int edges;
      int mismatch = 0;
      int diff = 0;
      env.start_job(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      check_start_timing(job);
      foreach (job.pred.steps[i]) begin
        if (job.pred.steps[i].kind == SK_ATSPEED) los_step = job.pred.steps[i];
      end
      if (los_step == null) begin
        sgi_report::fail(name, "model has no at-speed step");
        continue;
      end

      // The window: ShiftWR, WRCK low and the launch record throughout
      start = occ_rise(c, job.dispatch_cycle, job.post_cycle);
      require(start >= 0, $sformatf("%s: OCC request raised", job_name));
      if (start >= 0) begin
        for (int j = 0; j < los_step.count; j++) begin
          tb_frame_t f = env.frame(c, start + j);
          bit ok = f.shift === 1'b1 && f.wrck === 1'b0 && f.capt === 1'b0 && f.upd === 1'b0 &&
              f.wrstn === 1'b1;
          if (los_step.par) ok &= f.wpi === (los_step.launch & low_mask(los_step.width));
          else ok &= f.wsi === los_step.launch[0];
          if (f.occ_req === 1'b1) begin
            ok &= f.los === 1'b1 && f.pulses === 2'd1 && f.spacing === los_step.spacing;
          end
          if (!ok && mismatch++ == 0) begin
            sgi_report::fail(job_name, $sformatf(
                             "window cycle %0d: shift %b wrck %b capt %b wsi %b wpi %h occ %b los %b pulses %0d spacing %0d, launch %h",
                             j,
                             f.shift,
                             f.wrck,
                             f.capt,
                             f.wsi,
                             f.wpi,
                             f.occ_req,
                             f.los,
                             f.pulses,
                             f.spacing,
                             los_step.launch
                             ));
          end
        end
        sgi_report::check(mismatch == 0, name, $sformatf(
                          "%s: %0d window cycles off", job_name, mismatch));
        windows++;
      end

      // Bits into the chains: the shift cycles and one launch
      edges = env.replayer.count_shift_periods(c, job.dispatch_cycle, job.post_cycle);
      sgi_report::check(edges == sum_shift_cycles(job), name, $sformatf(
                        "%s: %0d WRCK shift edges, program has %0d shift cycles",
                        job_name,
                        edges,
                        sum_shift_cycles(
                            job
                        )
                        ));
      sgi_report::check(
          env.agent[c].occ_pulses_applied == pulses_before + 1, name, $sformatf(
          "%s: %0d at-speed handshakes", job_name, env.agent[c].occ_pulses_applied - pulses_before
          ));
      model = job.wrapper_at_start.clone();
      void'(sgi_ref_model::predict(
          prog.words, job.prog_len, prog.base_offset, c, RES_CORE_MODE, model
      ));
      for (int chain = 0; chain < model.core.num_chains(); chain++) begin
        for (int b = 0; b < model.core.chain_len[chain]; b++) begin
          if (env.agent[c].wrapper.core.chain[chain][b] != model.core.chain[chain][b]) diff++;
        end
      end
      sgi_report::check(diff == 0, name, $sformatf(
                        "%s: %0d chain bits differ from the model after the job", job_name, diff));
      result($sformatf(
             "%s: window %0d, %0d WRCK shift edges, %0d launch, %0d chain bits off the model",
             job_name,
             los_step.count,
             edges,
             env.agent[c].occ_pulses_applied - pulses_before,
             diff
             ));
    end
    require(windows == 3, "three LOS windows checked");
    require(env.jobs_checked == 3, "three jobs checked");
  endtask

  // Eight channels at the delivery target while eight more make their first fills
  task automatic test_fill_starve();
    sgi_job running                             [$];
    sgi_job joining                             [$];
    longint join_cycle;
    longint last_dispatch = -1;
    longint first_end = 64'h7FFF_FFFF_FFFF_FFFF;
    int     worst = 100;
    int     most_fill_ids = 0;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.watchdog_limit = 400000;
    for (int c = 0; c < 8; c++) begin
      running.push_back(new_job(
                        $sformatf(
                            "running%0d", c
                        ),
                        c,
                        delivery_program(
                            c, 175
                        ),
                        40'hB4_0000_0000 + 40'(c) * 40'h100_0000,
                        RES_CORE_MODE
                        ));
    end
    for (int c = 8; c < NCH; c++) begin
      sgi_program prog;
      int patterns = 16;
      do begin
        prog = long_scan(c, $sformatf("joining%0d", c), patterns, 16);
        patterns += 8;
      end while (prog.num_lines() < 2 * TB_RING_LINES && patterns < 80);
      require(prog.num_lines() > TB_RING_LINES, $sformatf("ch%0d program longer than its ring", c));
      joining.push_back(new_job(
                        $sformatf(
                            "joining%0d", c
                        ),
                        c,
                        prog,
                        40'hB8_0000_0000 + 40'(c) * 40'h100_0000,
                        RES_CORE_MODE
                        ));
    end
    foreach (running[i]) env.setup_job(running[i]);
    foreach (joining[i]) env.setup_job(joining[i]);
    for (int c = 0; c < NCH; c++) env.clear_cause(c);

    // Start the eight, then admit the others together once they run
    foreach (running[i]) begin
      longint last;
      env.arm_job(running[i]);
      env.write(chan_addr(running[i].channel, R_CTRL), CTRL_START, 0, last);
      running[i].start_cycle = last;
    end
    foreach (running[i]) env.wait_state(running[i].channel, ST_RUN, 5000);
    env.wait_cycles(2000);
    join_cycle = now_cycle();
    sgi_report::info(name, "eight channels run; admitting eight more");
    foreach (joining[i]) begin
      longint last;
      env.arm_job(joining[i]);
      env.write(chan_addr(joining[i].channel, R_CTRL), CTRL_START, 0, last);
      joining[i].start_cycle = last;
    end
    finish_jobs(running, 200000);
    finish_jobs(joining, 200000);

    // Delivery of the running channels
    foreach (running[i]) begin
      sgi_job job = running[i];
      int seen = env.replayer.count_shift_periods(
          job.channel, job.first_step_cycle, job.first_step_cycle + 20000
      );
      int ideal = ideal_shift_periods(job, 20000);
      int percent = ideal > 0 ? (100 * seen) / ideal : 0;
      sgi_report::check(job.cause() == CA_DONE, job.name, "running job did not finish with DONE");
      sgi_report::check(ideal > 0 && 100 * seen >= 95 * ideal, job.name, $sformatf(
                        "%0d of %0d programmed shift cycles in 20,000 cycles", seen, ideal));
      if (percent < worst) worst = percent;
      if (job.end_cycle >= 0 && job.end_cycle < first_end) first_end = job.end_cycle;
      result($sformatf(
             "%s: %0d of %0d shift cycles in 20,000 cycles, %0d boundary wait cycles",
             job.name,
             seen,
             ideal,
             job.waits_seen
             ));
    end
    foreach (joining[i]) begin
      if (joining[i].dispatch_cycle > last_dispatch) last_dispatch = joining[i].dispatch_cycle;
    end
    require(last_dispatch > join_cycle && last_dispatch < first_end,
            "first fills of the joining channels done while the eight were running");

    // Read IDs held by channels in PREP or ARMED
    begin
      longint last_beat[int];
      longint from     [$];
      longint to       [$];
      longint prep_end [$];
      foreach (env.mem.r_log[i]) begin
        int burst = env.mem.r_log[i].burst;
        if (!last_beat.exists(burst) || env.mem.r_log[i].cycle > last_beat[burst]) begin
          last_beat[burst] = env.mem.r_log[i].cycle;
        end
      end
      foreach (env.mem.ar_log[a]) begin
        tb_ar_t ar = env.mem.ar_log[a];
        foreach (joining[j]) begin
          bit [39:0] low = {joining[j].base[39:20], 20'h0};
          if (ar.addr >= low && ar.addr < low + 40'h10_0000) begin
            from.push_back(ar.cycle);
            to.push_back(last_beat.exists(a) ? last_beat[a] : env.last_cycle());
            prep_end.push_back(joining[j].dispatch_cycle);
          end
        end
      end
      for (longint cycle = join_cycle; cycle <= last_dispatch; cycle++) begin
        int held = 0;
        foreach (from[i]) if (from[i] <= cycle && cycle <= to[i] && cycle < prep_end[i]) held++;
        if (held > most_fill_ids) most_fill_ids = held;
      end
      sgi_report::check(most_fill_ids <= sgi_pkg::FILL_SLOTS, name, $sformatf(
                        "channels in PREP or ARMED held %0d read IDs, FILL_SLOTS %0d",
                        most_fill_ids,
                        sgi_pkg::FILL_SLOTS
                        ));
    end
    result($sformatf(
           "worst running channel %0d%% of the programmed rate while eight first fills ran (target 95%%), at most %0d fill bursts outstanding",
           worst,
           most_fill_ids
           ));
    require(env.jobs_checked == NCH, "sixteen jobs checked");
  endtask

  // Bit mode streamed beyond the delivery figures: underrun, then the same at divide 6
  task automatic test_underrun();
    int               c = urand(0, NCH - 1);
    int               count = 2000;
    sgi_wrapper_model wrapper = fresh_wrapper(c, 16, 64, 91);
    sgi_gen_cfg       cfg = random_cfg(RES_BIT_MODE);
    sgi_scan_gen      gen;
    sgi_program       prog;
    sgi_job           fast;
    sgi_job           slow;
    int               long_step = -1;
    env.mem.lat_min = 300;
    env.mem.lat_max = 300;
    cfg.beyond_delivery = 1;
    sgi_report::info(name, $sformatf("channel %0d, 16 lanes, 48 streamed bits per shift cycle", c));
    gen = new(wrapper, cfg, "underrun");
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.set_port(16, 1, 2);
    gen.prog.pattern(1);
    void'(gen.add_shift(64, 0, 0, 0, 0));
    void'(gen.add_shift(count, 0, 1, 2, 1));
    void'(gen.prog.check());
    prog = gen.finish_program();

    // Divide 2: the pattern outruns memory
    fast = new_job("bits_divide2", c, prog, 40'hF8_0000_0000, RES_BIT_MODE);
    fast.expect_cause = CA_UNDERRUN;
    fast.skip_pins = 1;
    env.start_job(fast);
    env.wait_job(fast, 40000);
    env.underrun_expected[c] = 1;
    env.check_job(fast);
    foreach (fast.pred.steps[i]) begin
      if (fast.pred.steps[i].kind == SK_SHIFT && fast.pred.steps[i].count == count) long_step = i;
    end
    begin
      longint strobe = first_strobe(fast);
      longint stop;
      longint parked = -1;
      int     at_step;
      int     at_cycle;
      require(strobe >= 0 && fast.dispatched, "underrun job dispatched");
      sgi_report::check(
          strobe == fast.dispatch_cycle + 4, name, $sformatf(
          "first strobe at START_STAMP + %0d, expected + 4", strobe - fast.dispatch_cycle));
      stop = first_deviation(fast, strobe, at_step, at_cycle);
      require(stop >= 0, "schedule stopped by the underrun");
      if (stop >= 0) begin
        int divide = fast.pred.steps[long_step].divide;
        sgi_report::check(at_step == long_step, name, $sformatf(
                          "schedule left in step %0d cycle %0d, expected inside the long SHIFT (step %0d)",
                          at_step,
                          at_cycle,
                          long_step
                          ));
        for (longint cycle = stop; cycle < fast.post_cycle; cycle++) begin
          tb_frame_t f = env.frame(c, cycle);
          bit quiet = {f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.wrstn, f.wsi, f.wpi} === '0;
          if (quiet && parked < 0) parked = cycle;
          if (cycle >= stop + 4 && !quiet) begin
            sgi_report::fail(name, $sformatf(
                             "cycle %0d: wrapper not parked and reset %0d cycles after the underrun",
                             cycle,
                             cycle - stop
                             ));
            break;
          end
        end
        sgi_report::check(parked >= 0 && parked <= stop + 4, name, $sformatf(
                          "wrapper parked and reset %0d cycles after the underrun", parked - stop));
        sgi_report::check(env.replayer.count_shift_periods(c, stop + 1, fast.post_cycle) == 0, name,
                          "WRCK shift edge after the underrun");
        result($sformatf(
               "divide 2: UNDERRUN in shift cycle %0d of %0d, pins parked %0d cycles later",
               at_cycle / divide,
               count,
               parked - stop
               ));
      end
    end
    sgi_report::check(fast.verdict() == VD_NONE, name, "verdict posted for an underrun");

    // Divide 6: the same program within the delivery figures
    foreach (prog.instrs[i]) begin
      if (prog.instrs[i].opcode == OPC_PORT && prog.instrs[i].operand[5]) begin
        prog.instrs[i].operand[11:8] = 4'd5;
      end
    end
    prog.pack();
    slow = new_job("bits_divide6", c, prog, 40'hF8_1000_0000, RES_BIT_MODE);
    env.start_job(slow);
    env.wait_job(slow, 60000);
    env.check_job(slow);
    sgi_report::check(slow.cause() == CA_DONE && slow.verdict() == VD_PASS, name, $sformatf(
                      "divide 6: cause %s verdict %0d, expected DONE and PASS",
                      cause_name(
                          slow.cause()
                      ),
                      slow.verdict()
                      ));
    result($sformatf(
           "divide 6: DONE, verdict %0d, UNDERRUN_COUNT %0d", slow.verdict(), slow.underrun_count));
    require(long_step >= 0 && env.jobs_checked == 2, "two underrun jobs checked");
  endtask

  // Two at-speed captures back to back
  function sgi_program capture_pair(int c, int first_window, int second_window, string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.set_port(wrapper.core.num_chains(), 1, 2);
    gen.prog.pattern(1);
    void'(gen.add_shift(wrapper.core.max_len(), 0, 0, 0, 0));
    gen.prog.atspeed(2, 0, 8'h21, first_window);
    gen.prog.atspeed(1, 0, 8'h05, second_window);
    void'(gen.add_shift(wrapper.core.max_len(), 1, 0, 0, 1, 32'h0));
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // OCC acknowledge falling just inside, just outside and long after the window
  task automatic test_occ_late_fall();
    int c = urand(0, NCH - 1);
    int rise = 3;
    int first_window = 20;
    int falls[$] = '{13, 14, 15, 16, 17, 60};
    int tight_in_time = 0;
    int tight_late = 0;
    int long_late = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.agent[c].occ.rise_min = rise;
    env.agent[c].occ.rise_max = rise;
    sgi_report::info(name, $sformatf("channel %0d, first window %0d cycles", c, first_window));
    foreach (falls[k]) begin
      string job_name = $sformatf("occ_fall%0d", falls[k]);
      sgi_job job = new_job(
          job_name,
          c,
          capture_pair(
              c, first_window, 48, job_name
          ),
          40'hF4_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      longint start;
      longint ack_high = -1;
      longint ack_low = -1;
      longint last;
      bit closed;
      env.agent[c].occ.fall_min = falls[k];
      env.agent[c].occ.fall_max = falls[k];
      env.start_job(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      start = occ_rise(c, job.dispatch_cycle, job.post_cycle);
      require(start >= 0, $sformatf("%s: first OCC request", job_name));
      if (start < 0) continue;
      last = start + first_window - 1;
      for (longint cycle = start; cycle <= job.post_cycle; cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        if (ack_high < 0 && f.occ_ack === 1'b1) ack_high = cycle;
        else if (ack_high >= 0 && f.occ_ack === 1'b0) begin
          ack_low = cycle;
          break;
        end
      end
      require(ack_high >= start && ack_high <= last, $sformatf(
              "%s: acknowledge rose inside the window", job_name));
      closed = ack_low >= 0 && ack_low <= last;
      sgi_report::check(job.cause() == (closed ? CA_DONE : CA_CAPTURE_TIMEOUT), name, $sformatf(
                        "%s: acknowledge low from cycle %0d, window %0d to %0d: cause %s",
                        job_name,
                        ack_low,
                        start,
                        last,
                        cause_name(
                            job.cause()
                        )
                        ));
      if (closed) begin
        sgi_report::check(
            env.frame(c, last).occ_req === 1'b0 && env.frame(c, last + 1).occ_req === 1'b1, name,
            $sformatf("%s: second request not raised in its first cycle %0d", job_name, last + 1));
        if (ack_low == last) tight_in_time++;
      end else begin
        for (longint cycle = last + 1; cycle <= job.post_cycle; cycle++) begin
          if (env.frame(c, cycle).occ_req === 1'b1) begin
            sgi_report::fail(
                name, $sformatf(
                "%s: OCC request in cycle %0d after the capture timeout", job_name, cycle));
            break;
          end
        end
        sgi_report::check(job.post_cycle > ack_low && ack_low > 0, name, $sformatf(
                          "%s: outcome posted in cycle %0d before the handshake closed in %0d",
                          job_name,
                          job.post_cycle,
                          ack_low
                          ));
        if (ack_low == last + 1) tight_late++;
        if (ack_low > last + 10) long_late++;
      end
      result($sformatf(
             "%s: acknowledge high %0d, low %0d, window end %0d: %s",
             job_name,
             ack_high - start,
             ack_low - start,
             last - start,
             cause_name(
                 job.cause()
             )
             ));
    end
    env.agent[c].occ.rise_min = 2;
    env.agent[c].occ.rise_max = 6;
    env.agent[c].occ.fall_min = 1;
    env.agent[c].occ.fall_max = 3;
    require(tight_in_time > 0, "acknowledge low in the last cycle of the window");
    require(tight_late > 0, "acknowledge low in the first cycle after the window");
    require(long_late > 0, "acknowledge falling long after the window");
    require(env.jobs_checked == falls.size(), "every job checked");
  endtask

  // Bit-mode job of a faulty core, so that DRAIN waits for its fail records
  function sgi_job failing_job(string job_name, int c, bit [39:0] base);
    sgi_gen_cfg cfg = random_cfg(RES_BIT_MODE);
    cfg.num_patterns = 3;
    cfg.atspeed_pct  = 0;
    cfg.wbr_access   = 0;
    env.agent[c].wrapper.core.clear_faults();
    repeat (4) begin
      env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                          urand(0, 1));
    end
    return new_job(job_name, c, scan_program(c, cfg, job_name), base, RES_BIT_MODE);
  endfunction

  // ABORT in DRAIN after END
  task automatic test_abort_drain();
    int            c = urand(0, NCH - 1);
    sgi_job        jobs                  [$];
    bit     [31:0] data;
    bit     [31:0] lo;
    bit     [31:0] hi;
    int            drains = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.mem.bdelay_min = 1500;
    env.mem.bdelay_max = 1500;
    env.wr(A_LOG_BASE_LO, 32'h0300_0000);
    env.wr(A_LOG_CTRL, 32'h0000_0A01);
    env.mem.ring_base  = 40'h0300_0000;
    env.mem.ring_bytes = 16 * 1024;
    sgi_report::info(name, $sformatf("channel %0d, B responses after 1500 cycles", c));
    for (int k = 0; k < 2; k++) begin
      bit     periodic = k == 1;
      sgi_job job;
      longint period = 8000;
      longint start_time;
      int     state;
      for (int attempt = 0; attempt < 8; attempt++) begin
        sgi_job_prediction trial;
        job = failing_job(
            periodic ? "periodic_drain_abort" : "drain_abort",
            c,
            40'hF6_0000_0000 + 40'(k) * 40'h10_0000
        );
        trial = sgi_ref_model::predict(
            job.prog.words,
            job.prog_len,
            job.prog.base_offset,
            c,
            RES_BIT_MODE,
            env.agent[c].wrapper.clone()
        );
        if (trial.rsp.records.size() > 0) break;
      end
      if (periodic) begin
        env.wr(A_PREP_LEAD, 500);
        job.start_time = 64'(timer_now() + 1000);
        job.periodic = 1;
        job.period = 32'(period);
        start_time = longint'(job.start_time);
        env.arm_timed(job);
      end else env.start_job(job);
      env.wait_state(c, ST_DRAIN, 50000);
      env.chan_rd(c, R_STATUS, data);
      sgi_report::check(data[2:0] == ST_DRAIN && data[5:4] == OC_NONE, name, $sformatf(
                        "%s: STATUS %h before the ABORT", job.name, data));
      env.abort_job(job);
      env.chan_state(c, state);
      sgi_report::check(state == ST_DRAIN, name, $sformatf(
                        "%s: STATE %s right after the ABORT", job.name, state_name(state)));
      if (state == ST_DRAIN) drains++;
      env.wait_job(job, 20000);
      env.check_job(job);
      result($sformatf(
             "%s: ABORT %0d cycles after END, outcome posted %0d cycles after the ABORT: %s, %0d fail records",
             job.name,
             job.abort_cycle - job.end_cycle,
             job.post_cycle - job.abort_cycle,
             outcome_name(
                 job.outcome()
             ),
             job.pred.rsp.records.size()
             ));
      sgi_report::check(job.cause() == CA_DONE && job.cause_reg[CA_HOST_ABORT] == 0, name,
                        $sformatf("%s: ABORT in DRAIN changed the outcome", job.name));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[2] == 0, name, $sformatf("%s: TIMED_EN set after ABORT", job.name));
      require(job.pred.rsp.records.size() > 0, $sformatf("%s: fail records to wait for", job.name));
      jobs.push_back(job);
      if (periodic) begin
        longint watch_end = env.cycle_of(start_time + 2 * period + 500);
        env.chan_rd(c, R_START_TIME_LO, lo);
        env.chan_rd(c, R_START_TIME_HI, hi);
        sgi_report::check(
            {hi, lo} == 64'(start_time + period), name, $sformatf(
            "START_TIME %0d, expected %0d (one advance at dispatch)", {hi, lo}, start_time + period
            ));
        env.wait_until_cycle(watch_end);
        check_untouched(c, job.post_cycle, watch_end, job.name);
        env.chan_rd(c, R_END_STAMP_LO, lo);
        sgi_report::check(lo == job.end_stamp[31:0], name, "a later occurrence ran");
        env.chan_rd(c, R_MISSED_COUNT, data);
        sgi_report::check(data == 0, name, $sformatf("MISSED_COUNT %0d", data));
        env.chan_rd(c, R_CAUSE, data);
        sgi_report::check(data[CA_START_MISSED] == 0, name, "START_MISSED after the ABORT");
        env.last_post[c] = watch_end;
        env.wr(A_PREP_LEAD, 'h1000);
      end
    end
    env.check_log(jobs, 40'h0300_0000, 10, 0, 1);
    env.mem.bdelay_min = 2;
    env.mem.bdelay_max = 20;
    require(drains == 2, "ABORT written while the channel was in DRAIN");
    require(env.jobs_checked == 2, "two jobs checked");
  endtask

  // Timed start without clearing CAUSE first
  task automatic arm_timed_keep_cause(sgi_job job);
    longint last;
    job.timed = 1;
    env.setup_job(job);
    env.arm_job(job);
    env.write(chan_addr(job.channel, R_CTRL), CTRL_TIMED_EN | (job.periodic ? CTRL_PERIODIC : 0), 0,
              last);
    job.start_cycle = last;
  endtask

  // W1C of a CAUSE bit against its posting, and a BUDGET write against an admission
  task automatic test_cause_collision();
    int            c = urand(0, NCH - 1);
    int            h = (c + 7) % NCH;
    int            offsets               [$] = '{-1, 0, 1, 0, -2, 2};
    longint        delta = 0;
    int            met = 0;
    int            set_again = 0;
    int            after = 0;
    bit     [31:0] data;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.wr(A_BUDGET, 100);
    env.budget_shadow = 100;
    env.wr(A_PREP_LEAD, 2000);
    sgi_report::info(name, $sformatf("channel %0d, budget held by ch%0d", c, h));

    // START_MISSED posted from WAIT; the first trial has no W1C
    for (int k = -1; k < offsets.size(); k++) begin
      sgi_job hold = new_job(
          $sformatf("holder%0d", k + 1), h, end_only(), 40'hE8_0000_0000, RES_CORE_MODE
      );
      sgi_job job;
      longint target = -1;
      longint last = -1;
      bit [31:0] cause;
      bit was_set;
      hold.weight = 100;
      env.agent[h].quiesce.rise_min = 900;
      env.agent[h].quiesce.rise_max = 900;
      env.start_job(hold);
      env.wait_state(h, ST_PREP, 200);
      job = timed_job($sformatf("missed%0d", k + 1), c, timer_now() + 400, 0, 0);
      job.weight = 10;
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      job.skip_results = 1;
      arm_timed_keep_cause(job);
      env.chan_rd(c, R_CAUSE, cause);
      was_set = cause[CA_START_MISSED];
      if (k >= 0) begin
        target = longint'(job.start_time) + delta + offsets[k];
        env.wait_until_cycle(env.cycle_of(target) - 3);
        env.write(chan_addr(c, R_CAUSE), 32'h4, 0, last);
      end
      env.wait_job(job, 3000);
      env.chan_rd(c, R_CAUSE, cause);
      env.check_job(job);
      if (k < 0) begin
        delta = longint'(job.end_stamp) - longint'(job.start_time);
        sgi_report::check(delta == 0, name, $sformatf(
                          "START_MISSED from WAIT posted at START_TIME + %0d, expected + 0", delta
                          ));
      end else begin
        longint when = env.timer_of(last);
        bit     expected = when <= longint'(job.end_stamp);
        if (when != target) begin
          sgi_report::info(name, $sformatf("W1C landed at timer %0d, aimed at %0d", when, target));
        end
        sgi_report::check(cause[CA_START_MISSED] == expected, name, $sformatf(
                          "W1C at posting + %0d: CAUSE.START_MISSED %0b, expected %0b",
                          when - longint'(job.end_stamp),
                          cause[CA_START_MISSED],
                          expected
                          ));
        result($sformatf(
               "W1C at posting %s%0d, bit %0b before: CAUSE.START_MISSED %0b",
               when < longint'(job.end_stamp) ? "- " : "+ ",
               when < longint'(job.end_stamp) ? longint'(job.end_stamp) - when :
                                                 when - longint'(job.end_stamp),
               was_set,
               cause[CA_START_MISSED]
               ));
        if (when == longint'(job.end_stamp)) met++;
        if (when == longint'(job.end_stamp) && was_set) set_again++;
        if (when == longint'(job.end_stamp) + 1) after++;
      end
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data == 0, name, $sformatf("MISSED_COUNT %0d after a miss in WAIT", data));
      env.wait_job(hold, 3000);
      env.check_job(hold);
    end
    env.agent[h].quiesce.rise_min = 1;
    env.agent[h].quiesce.rise_max = 8;
    require(met > 0, "W1C in the posting cycle of START_MISSED");
    require(set_again > 0, "W1C of a set bit in the cycle it is set again");
    require(after > 0, "W1C in the cycle after the posting");

    // BUDGET write swept across the cycle in which the head is admitted
    begin
      longint rel         [$];
      longint offs        [$];
      longint base_rel;
      int     delayed = 0;
      int     other = 0;
      env.wr(A_PREP_LEAD, 300);
      for (int o = 0; o <= 10; o++) begin
        sgi_job hold = new_job(
            $sformatf("timed_holder%0d", o), h, end_only(), 40'hE9_0000_0000, RES_CORE_MODE
        );
        sgi_job head = new_job(
            $sformatf("head%0d", o), c, end_only(), 40'hEA_0000_0000, RES_CORE_MODE
        );
        longint last;
        longint miss_cycle;
        bit [31:0] admitted;
        hold.weight = 100;
        hold.start_time = 64'(timer_now() + 600);
        hold.expect_cause = CA_START_MISSED;
        hold.expect_outcome = OC_MISSED;
        head.weight = 100;
        env.agent[h].quiesce.rise_min = 900;
        env.agent[h].quiesce.rise_max = 900;
        env.arm_timed(hold);
        env.wait_state(h, ST_PREP, 600);
        env.start_job(head);
        env.read(A_ADMITTED, admitted);
        sgi_report::check(admitted == 100, name, $sformatf(
                          "ADMITTED %0d while the holder is in PREP", admitted));
        miss_cycle = env.cycle_of(longint'(hold.start_time));
        env.wait_until_cycle(miss_cycle + o - 3);
        env.write(A_BUDGET, 100, 0, last);
        env.read(A_ADMITTED, admitted);
        sgi_report::check(admitted <= 100, name, $sformatf("ADMITTED %0d above BUDGET", admitted));
        env.wait_job(head, 3000);
        env.check_job(head);
        env.wait_job(hold, 3000);
        env.check_job(hold);
        rel.push_back(quiesce_rise(c, head.start_cycle) - miss_cycle);
        offs.push_back(last - miss_cycle);
      end
      base_rel = rel.min() [0];
      foreach (rel[i]) begin
        if (rel[i] == base_rel + 1) delayed++;
        else if (rel[i] != base_rel) other++;
        sgi_report::info(
            name, $sformatf(
            "BUDGET write at start time + %0d: head quiesce request at + %0d", offs[i], rel[i]));
      end
      sgi_report::check(
          delayed <= 1 && other == 0, name, $sformatf(
          "%0d BUDGET writes delayed the admission by one cycle and %0d otherwise", delayed, other
          ));
      require(delayed == 1, "BUDGET write in the cycle of an admission");
      foreach (rel[i]) begin
        if (rel[i] == base_rel + 1) begin
          result($sformatf(
                 "BUDGET write at start time + %0d held the admission back one cycle", offs[i]));
        end
      end
    end
    env.agent[h].quiesce.rise_min = 1;
    env.agent[h].quiesce.rise_max = 8;
    env.wr(A_PREP_LEAD, 'h1000);
    env.wr(A_BUDGET, 'hFFF);
    env.budget_shadow = 'hFFF;
    require(env.jobs_checked == 2 * (offsets.size() + 1) + 22, "every job checked");
  endtask

  // A PRM that never acknowledges the quiesce request of one channel
  task automatic test_never_answers();
    int            c = urand(0, NCH - 1);
    sgi_job        stuck;
    sgi_job        others                [$];
    bit     [31:0] data;
    longint        checked_until;
    int            overlaps = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    env.wr(A_HS_TIMEOUT, 300);
    env.wr(A_BUDGET, 100);
    env.budget_shadow = 100;
    sgi_report::info(name, $sformatf("channel %0d never acknowledges, HS_TIMEOUT 300", c));
    env.agent[c].quiesce.never = 1;
    stuck = new_job("never_answers", c, short_scan(c, RES_CORE_MODE, "stuck"), 40'hEC_0000_0000,
                    RES_CORE_MODE);
    stuck.weight = 60;
    stuck.cause_en = 16'h0400;
    stuck.expect_cause = CA_QUIESCE_TIMEOUT;
    stuck.allow_extra = 16'h0400;
    env.start_job(stuck);

    // After the timeout, before the release wait runs out
    env.wait_until_cycle(stuck.start_cycle + 450);
    env.chan_rd(c, R_STATUS, data);
    sgi_report::check(data[2:0] == ST_RELEASE && data[5:4] == OC_NONE, name, $sformatf(
                      "STATUS %h after the quiesce timeout, expected RELEASE without outcome", data
                      ));
    env.chan_rd(c, R_CAUSE, data);
    sgi_report::check(data == 0, name, $sformatf("CAUSE %h before the release wait ran out", data));
    env.read(A_ADMITTED, data);
    sgi_report::check(data == 0, name, $sformatf("ADMITTED %0d with the channel held", data));

    // Other channels run meanwhile, two at a time within the budget
    for (int i = 0; i < 4; i++) begin
      int o = (c + 1 + 3 * i) % NCH;
      sgi_job job = new_job(
          $sformatf(
              "other_ch%0d", o
          ),
          o,
          short_scan(
              o, RES_CORE_MODE, $sformatf("other%0d", o), 2
          ),
          40'hED_0000_0000 + 40'(i) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.weight = 50;
      env.start_job(job);
      others.push_back(job);
    end
    finish_jobs(others, 60000);
    foreach (others[i]) begin
      for (int j = i + 1; j < others.size(); j++) begin
        longint a = quiesce_rise(others[i].channel, others[i].start_cycle);
        longint b = quiesce_rise(others[j].channel, others[j].start_cycle);
        if (a >= 0 && b >= 0 && a < others[j].post_cycle && b < others[i].post_cycle) overlaps++;
      end
    end
    require(overlaps > 0, "two other jobs of weight 50 admitted at once");

    // Still held, with RELEASE_TIMEOUT posted
    env.wait_until_cycle(stuck.start_cycle + 1000);
    env.chan_rd(c, R_STATUS, data);
    sgi_report::check(data[2:0] == ST_RELEASE && data[5:4] == OC_NONE, name, $sformatf(
                      "STATUS %h while the PRM never answers", data));
    env.chan_rd(c, R_CAUSE, data);
    sgi_report::check(data == 32'h0400, name, $sformatf(
                      "CAUSE %h while held, expected RELEASE_TIMEOUT only", data));
    env.read(A_IRQ_STATUS, data);
    sgi_report::check(data[c] == 1, name, $sformatf("IRQ_STATUS %h, channel %0d not set", data, c));
    sgi_report::check(env.apb_vif.irq === 1'b1, name, "irq_o low with RELEASE_TIMEOUT enabled");
    checked_until = now_cycle() - 1;
    begin
      longint raised = quiesce_rise(c, stuck.start_cycle);
      require(raised >= 0, "quiesce request raised");
      for (longint cycle = stuck.start_cycle; cycle <= checked_until; cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        if ({f.ireq, f.wrstn, f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req} !== '0 ||
            (raised >= 0 && cycle >= raised && f.qreq !== 1'b1)) begin
          sgi_report::fail(name, $sformatf(
                           "cycle %0d: qreq %b ireq %b wrstn %b on the held channel",
                           cycle,
                           f.qreq,
                           f.ireq,
                           f.wrstn
                           ));
          break;
        end
      end
    end

    // The acknowledge comes at last and the job ends
    env.agent[c].quiesce.never = 0;
    env.wait_job(stuck, 3000);
    env.check_job(stuck);
    sgi_report::check(stuck.cause_reg[CA_RELEASE_TIMEOUT] == 1, name,
                      "RELEASE_TIMEOUT not in CAUSE after the job");
    env.wr(A_HS_TIMEOUT, 'h4000);
    env.wr(A_BUDGET, 'hFFF);
    env.budget_shadow = 'hFFF;
    result($sformatf(
           "held in RELEASE for %0d cycles with RELEASE_TIMEOUT; %0d other jobs ran to DONE",
           checked_until - stuck.start_cycle,
           others.size()
           ));
    require(env.jobs_checked == 5, "five jobs checked");
  endtask
endclass
