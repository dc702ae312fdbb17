// Job exits at entry, by abort and at a window's end

class sgi_test_exits extends sgi_test_lbist;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "periodic_abort": test_periodic_abort();
      "crc_entry_exit": test_crc_entry_exit();
      "lbist_window_sweep": test_window_sweep();
      default: sgi_report::fail(name, "unknown test");
    endcase
  endtask

  // Helpers

  task automatic read_start_time(int c, output longint value);
    bit [31:0] lo;
    bit [31:0] hi;
    env.chan_rd(c, R_START_TIME_LO, lo);
    env.chan_rd(c, R_START_TIME_HI, hi);
    value = longint'({hi, lo});
  endtask

  task automatic expect_start_time(int c, longint expected, string what);
    longint seen;
    read_start_time(c, seen);
    sgi_report::check(seen == expected, name, $sformatf(
                      "%s: START_TIME %0d, expected %0d", what, seen, expected));
  endtask

  task automatic expect_missed_count(int c, int expected, string what);
    bit [31:0] data;
    env.chan_rd(c, R_MISSED_COUNT, data);
    sgi_report::check(data == 32'(expected), name, $sformatf(
                      "%s: MISSED_COUNT %0d, expected %0d", what, data, expected));
  endtask

  // CTRL write whose last access cycle is a given cycle
  task automatic ctrl_ending_at(int c, bit [31:0] value, longint cycle, output longint last);
    longint    issued = now_cycle();
    bit [31:0] scratch;
    env.read_at(A_ID, scratch, last);
    env.wait_until_cycle(cycle - (last - issued));
    env.write(chan_addr(c, R_CTRL), value, 0, last);
  endtask

  task automatic abort_with(sgi_job job, bit [31:0] value);
    longint last;
    env.write(chan_addr(job.channel, R_CTRL), value, 0, last);
    job.abort_cycle = last;
    env.agent[job.channel].relaxed = 1;
  endtask

  // The next occurrence of a periodic job: same program and set-up, started by the scheduler
  function sgi_job next_occurrence(sgi_job job, string job_name);
    sgi_job next = new_job(job_name, job.channel, job.prog, job.base, job.mode);
    next.base        = job.base;
    next.prog_len    = job.prog_len;
    next.crc_en      = job.crc_en;
    next.prog_crc    = job.prog_crc;
    next.verify_lead = job.verify_lead;
    next.weight      = job.weight;
    next.cause_en    = job.cause_en;
    next.timed       = 1;
    next.periodic    = 1;
    next.period      = job.period;
    return next;
  endfunction

  // Short scan job with a matching PROG_CRC
  function sgi_job checked_job(string job_name, int c, bit [39:0] base);
    sgi_job job = new_job(job_name, c, short_scan(c, RES_CORE_MODE, job_name), base,
                          RES_CORE_MODE);
    job.set_crc();
    job.cause_en = ALL_CAUSES;
    return job;
  endfunction

  // An occurrence due at a start time: stop later occurrences once it has dispatched, then
  // check that it ran at that time with its first strobe T_START cycles later
  task automatic run_occurrence(sgi_job job, longint due, longint from);
    longint strobe;
    env.arm_job(job);
    job.start_cycle = from;
    env.wait_until_cycle(env.cycle_of(due) + 8);
    env.chan_wr(job.channel, R_CTRL, 0);
    expect_start_time(job.channel, due + longint'(job.period),
                      $sformatf("%s after its dispatch", job.name));
    env.wait_job(job, 20000);
    env.check_job(job);
    sgi_report::check(job.start_stamp == 64'(due), job.name, $sformatf(
                      "START_STAMP %0d, expected START_TIME %0d", job.start_stamp, due));
    strobe = first_strobe(job);
    sgi_report::check(strobe >= 0 && strobe - job.dispatch_cycle == 4, job.name, $sformatf(
                      "first strobe at START_STAMP + %0d, expected + 4",
                      strobe - job.dispatch_cycle));
  endtask

  // Periodic occurrences aborted in each state before dispatch

  task automatic test_periodic_abort();
    int            c = urand(0, NCH - 1);
    int            h = (c + 1) % NCH;
    int            states [4] = '{ST_WAIT, ST_PREP, ST_ARMED, ST_VERIFY};
    bit     [31:0] values [2] = '{CTRL_ABORT, CTRL_ABORT | CTRL_PERIODIC};
    int            planned = 0;
    env.watchdog_limit = 400000;
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    env.wr(A_PREP_LEAD, 400);
    env.wr(A_BUDGET, 100);
    env.budget_shadow = 100;
    sgi_report::info(name, $sformatf("channel %0d, budget holder on ch%0d", c, h));
    foreach (states[s]) begin
      foreach (values[v]) begin
        // Re-arm behind the start time in half of the cases outside VERIFY
        bit rearm_past = states[s] != ST_VERIFY && (s + v) % 2 == 0;
        int jobs;
        abort_occurrence(c, h, states[s], values[v], rearm_past, jobs);
        planned += jobs;
      end
    end
    env.wr(A_BUDGET, 'hFFF);
    env.budget_shadow = 'hFFF;
    require(env.jobs_checked == planned, $sformatf("%0d jobs checked", planned));
  endtask

  task automatic abort_occurrence(int c, int h, int state, bit [31:0] value, bit rearm_past,
                                  output int jobs);
    longint        period = longint'(urand(1000, 1500));
    bit            crc = state == ST_VERIFY;
    string         state_label = state_name(state);
    string         label = $sformatf("%s_ctrl%0h", state_label.tolower(), value);
    sgi_job        job = timed_job(label, c, 0, 1, 32'(period));
    sgi_job        hold;
    longint        start_time;
    longint        due;
    longint        advanced;
    bit     [31:0] data;
    jobs = 0;
    job.weight = 10;
    job.expect_cause = CA_HOST_ABORT;
    job.abort_state = state;
    if (crc) begin
      job.set_crc();
      job.verify_lead = 1000;
    end
    sgi_report::info(name, $sformatf("%s: PERIOD %0d, re-armed %s", label, period,
                                     rearm_past ? "behind its start time" : "ahead of it"));

    // Hold the budget for WAIT, or the quiesce acknowledge for PREP
    if (state == ST_WAIT) begin
      hold = new_job({label, "_holder"}, h, end_only(), 40'hE4_0000_0000 + 40'(value) * 40'h10_0000,
                     RES_CORE_MODE);
      hold.weight = 100;
      env.agent[h].quiesce.rise_min = 1000;
      env.agent[h].quiesce.rise_max = 1000;
      env.start_job(hold);
      env.wait_state(h, ST_PREP, 200);
    end
    if (state == ST_PREP) begin
      env.agent[c].quiesce.rise_min = 300;
      env.agent[c].quiesce.rise_max = 300;
    end

    // Arm, and abort in the state
    job.start_time = 64'(timer_now() + (crc ? 1800 : 800));
    start_time = longint'(job.start_time);
    due = start_time + period;
    env.arm_timed(job);
    env.wait_state(c, state, crc ? 2500 : 1500);
    case (state)
      ST_VERIFY: env.wait_cycles(600);
      ST_PREP:   env.wait_cycles(urand(10, 100));
      ST_ARMED:  env.wait_cycles(urand(5, 50));
      default:   ;
    endcase
    env.chan_rd(c, R_STATUS, data);
    sgi_report::check(data[2:0] == 3'(state), label, $sformatf(
                      "STATE %s just before the ABORT, expected %s", state_name(int'(data[2:0])),
                      state_name(state)));
    abort_with(job, value);
    sgi_report::info(label, $sformatf("CTRL = 0x%0h in cycle %0d, %0d cycles before START_TIME",
                                      value, job.abort_cycle,
                                      env.cycle_of(start_time) - job.abort_cycle));

    // Check the aborted occurrence
    env.wait_job(job, 5000);
    env.check_job(job);
    jobs++;
    if (state inside {ST_WAIT, ST_VERIFY}) begin
      sgi_report::check(job.end_stamp == 64'(env.timer_of(job.abort_cycle)), label, $sformatf(
                        "END_STAMP %0d, expected the abort cycle %0d", job.end_stamp,
                        env.timer_of(job.abort_cycle)));
    end
    env.chan_rd(c, R_CTRL, data);
    sgi_report::check(data == (value & CTRL_PERIODIC), label, $sformatf(
                      "CTRL %h after the abort, expected %h", data, value & CTRL_PERIODIC));
    read_start_time(c, advanced);
    sgi_report::check(advanced == due, label, $sformatf(
                      "START_TIME %0d after the abort, expected %0d", advanced, due));
    expect_missed_count(c, 0, $sformatf("%s after the abort", label));
    if (state == ST_WAIT) begin
      env.wait_job(hold, 5000);
      env.check_job(hold);
      jobs++;
      env.agent[h].quiesce.rise_min = 1;
      env.agent[h].quiesce.rise_max = 8;
    end
    env.agent[c].quiesce.rise_min = 1;
    env.agent[c].quiesce.rise_max = 8;

    // Re-arm with the advanced start time
    if (rearm_past) begin
      int     skipped = urand(0, 2);
      longint rearm_at = due + skipped * period + period / 4;
      longint next_due = due + (skipped + 1) * period;
      sgi_job missed = next_occurrence(job, {label, "_missed"});
      sgi_job next = next_occurrence(job, {label, "_on_time"});
      longint last;
      missed.expect_cause = CA_START_MISSED;
      missed.expect_outcome = OC_MISSED;
      env.wait_until_cycle(env.cycle_of(rearm_at));
      env.clear_cause(c);
      env.arm_job(missed);
      env.write(chan_addr(c, R_CTRL), CTRL_TIMED_EN | CTRL_PERIODIC, 0, last);
      missed.start_cycle = last;
      sgi_report::info(label, $sformatf("re-armed %0d cycles after the advanced START_TIME",
                                        env.timer_of(last) - due));
      env.wait_job(missed, 3000);
      env.check_job(missed);
      jobs++;
      expect_missed_count(c, skipped, $sformatf("%s re-armed %0d periods late", label, skipped));
      expect_start_time(c, next_due, $sformatf("%s after the missed occurrence", label));
      env.clear_cause(c);
      run_occurrence(next, next_due, last + 1);
      jobs++;
      env.chan_wr(c, R_MISSED_COUNT, 0);
    end else begin
      sgi_job next = next_occurrence(job, {label, "_next"});
      longint last;
      env.clear_cause(c);
      env.write(chan_addr(c, R_CTRL), CTRL_TIMED_EN | CTRL_PERIODIC, 0, last);
      run_occurrence(next, due, last);
      jobs++;
      expect_missed_count(c, 0, $sformatf("%s after the next occurrence", label));
    end
    result($sformatf("%s: START_TIME moved by %0d after the abort (PERIOD %0d)", label,
                     advanced - start_time, period));
  endtask

  // CRC jobs that leave VERIFY in their first cycle

  task automatic test_crc_entry_exit();
    int            c = urand(0, NCH - 1);
    int            offsets[$] = '{-30, 0, 1, 2, 3, 4, 5};
    bit     [39:0] base = 40'hD0_0000_0000 + 40'(c) * 40'h10_0000;
    bit     [31:0] data;
    int            planned = 0;
    env.watchdog_limit = 400000;
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    sgi_report::info(name, $sformatf("channel %0d", c));

    // START with ABORT on an idle channel
    begin
      sgi_job    job = checked_job("start_abort", c, base);
      bit [31:0] crc_before;
      longint    last;
      env.setup_job(job);
      env.clear_cause(c);
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      env.arm_job(job);
      env.write(chan_addr(c, R_CTRL), CTRL_START | CTRL_ABORT, 0, last);
      job.start_cycle = last;
      job.abort_cycle = last;
      job.expect_cause = CA_HOST_ABORT;
      job.pass_result = 0;
      env.agent[c].relaxed = 1;
      env.wait_job(job, 1000);
      env.check_job(job);
      planned++;
      sgi_report::check(job.end_stamp == 64'(env.timer_of(last + 1)), job.name, $sformatf(
                        "END_STAMP %0d, expected %0d, the first cycle in VERIFY", job.end_stamp,
                        env.timer_of(last + 1)));
      sgi_report::check(job.crc_result == crc_before, job.name, $sformatf(
                        "CRC_RESULT %h, expected %h kept", job.crc_result, crc_before));
      after_exit(c, base, "start_abort", planned);
    end

    // Timed entries that reach START_TIME in their first VERIFY cycle
    env.wr(A_PREP_LEAD, 0);
    foreach (offsets[k]) begin
      string     label = offsets[k] < 0 ? "timed_passed" : $sformatf("timed_in%0d", offsets[k]);
      sgi_job    job = checked_job(label, c, base);
      bit [31:0] crc_before;
      longint    start_time;
      longint    target;
      longint    last;
      longint    rule;
      job.timed = 1;
      job.verify_lead = 0;
      job.start_time = 64'(timer_now() + 300);
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      job.pass_result = 0;
      start_time = longint'(job.start_time);
      env.setup_job(job);
      env.clear_cause(c);
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      env.arm_job(job);

      // TIMED_EN takes effect in the cycle after the write, offsets[k] cycles before START_TIME
      target = env.cycle_of(start_time) - offsets[k] - 1;
      ctrl_ending_at(c, CTRL_TIMED_EN, target, last);
      job.start_cycle = last;
      require(last == target, $sformatf("%s: TIMED_EN write placed", label));
      rule = env.timer_of(last + 1) > start_time ? env.timer_of(last + 1) : start_time;
      sgi_report::info(label, $sformatf("TIMED_EN from timer %0d, START_TIME %0d",
                                        env.timer_of(last + 1), start_time));
      env.wait_job(job, 2000);
      env.check_job(job);
      planned++;
      sgi_report::check(job.end_stamp == 64'(rule + 1), label, $sformatf(
                        "END_STAMP %0d, expected %0d, the cycle after the entry rule held",
                        job.end_stamp, rule + 1));
      sgi_report::check(job.crc_result == crc_before, label, $sformatf(
                        "CRC_RESULT %h, expected %h kept", job.crc_result, crc_before));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data == 0, label, $sformatf("CTRL %h after a one-shot entry", data));
      expect_missed_count(c, 0, label);
      after_exit(c, base, label, planned);
    end

    // Periodic job re-armed with its start time passed
    begin
      longint period = longint'(urand(1000, 1500));
      longint lead = 300;
      int     skipped = urand(0, 2);
      sgi_job job = checked_job("periodic_first", c, base);
      sgi_job missed;
      sgi_job next;
      longint due;
      longint rearm_at;
      longint next_due;
      longint last;
      env.wr(A_PREP_LEAD, 32'(lead));
      job.timed = 1;
      job.periodic = 1;
      job.period = 32'(period);
      job.verify_lead = 400;
      job.start_time = 64'(timer_now() + 1500);
      env.arm_timed(job);
      run_occurrence(job, longint'(job.start_time), job.start_cycle);
      planned++;
      due = longint'(job.start_time) + period;
      rearm_at = due + skipped * period + period / 10;
      next_due = due + (skipped + 1) * period;
      missed = next_occurrence(job, "periodic_missed");
      missed.expect_cause = CA_START_MISSED;
      missed.expect_outcome = OC_MISSED;
      missed.pass_result = 0;
      next = next_occurrence(job, "periodic_on_time");
      env.wait_until_cycle(env.cycle_of(rearm_at));
      env.clear_cause(c);
      env.arm_job(missed);
      env.write(chan_addr(c, R_CTRL), CTRL_TIMED_EN | CTRL_PERIODIC, 0, last);
      missed.start_cycle = last;
      sgi_report::info(name, $sformatf("periodic CRC job re-armed %0d cycles after START_TIME",
                                       env.timer_of(last) - due));
      env.wait_job(missed, 3000);
      env.check_job(missed);
      planned++;
      sgi_report::check(missed.end_stamp == 64'(env.timer_of(last + 2)), missed.name, $sformatf(
                        "END_STAMP %0d, expected %0d, the first cycle in VERIFY", missed.end_stamp,
                        env.timer_of(last + 2)));
      expect_missed_count(c, skipped, $sformatf("re-armed %0d periods late", skipped));
      expect_start_time(c, next_due, "after the missed occurrence");
      env.clear_cause(c);
      run_occurrence(next, next_due, last + 1);
      planned++;
      env.chan_wr(c, R_MISSED_COUNT, 0);
    end
    env.wr(A_PREP_LEAD, 'h1000);
    require(env.jobs_checked == planned, $sformatf("%0d jobs checked", planned));
  endtask

  // A queued CRC job on the channel runs normally after an exit
  task automatic after_exit(int c, bit [39:0] base, string label, ref int planned);
    sgi_job job = checked_job({label, "_then"}, c, base + 40'h8_0000);
    env.start_job(job);
    env.wait_job(job, 20000);
    env.check_job(job);
    planned++;
    sgi_report::check(job.outcome() == OC_DONE, job.name, $sformatf(
                      "OUTCOME %s of the job after the exit, expected DONE",
                      outcome_name(job.outcome())));
  endtask

  // LBIST blocks of LOC captures in a 6-cycle window, with a SHIFT behind them

  // The window closes when the acknowledge falls by its cycle 5. The acknowledge rises at
  // cycle max(delay, last pulse + 1), the request drops a cycle later, and the acknowledge
  // falls a given number of cycles after that.
  function bit window_closes(int delay, int fall, int pulses, bit [7:0] spacing);
    int last_pulse = 1 + (pulses - 1) * (int'(spacing) + 1) / 64;
    int rise = delay > last_pulse + 1 ? delay : last_pulse + 1;
    return rise + 1 + fall <= 5;
  endfunction

  // A SHIFT whose streamed data runs past PROG_LEN: its length check finds a misfit, and the
  // job ends with LENGTH_ERROR
  task automatic run_misfit(int c, int n);
    sgi_program prog = new($sformatf("misfit%0d", n));
    sgi_instr   load;
    sgi_job     job;
    prog.port(1, 0, 2);
    load = prog.shift(urand(2, 40), 0, 0, 0, 0);
    foreach (load.stim[i]) load.stim[i] = $urandom() & 1;
    prog.end_program();
    prog.pack();
    job = new_job($sformatf("misfit%0d", n), c, prog, 40'hDC_0000_0000 + 40'(n) * 40'h1_0000,
                  RES_CORE_MODE);
    job.prog_len = 12;
    job.expect_cause = CA_LENGTH_ERROR;
    env.start_job(job);
    env.wait_job(job, 5000);
    env.check_job(job);
  endtask

  // Pad with PORT words, which take no run time, until the next instruction starts a line
  function void pad_to_line(sgi_program prog, int width, int divide);
    prog.pack();
    while ((prog.base_offset / 4 + prog.words.size()) % 4 != 0) begin
      prog.port(width, 1, divide);
      prog.pack();
    end
  endfunction

  // First cycle with ShiftWR high from a cycle on, or -1
  task automatic wait_first_shift(int c, longint from, output longint first);
    longint cycle = from;
    longint limit = now_cycle() + 20000;
    first = -1;
    while (now_cycle() < limit) begin
      env.wait_cycles(1);
      for (; cycle < now_cycle() - 1; cycle++) begin
        if (env.frame(c, cycle).shift === 1'b1) begin
          first = cycle;
          return;
        end
      end
    end
  endtask

  // Program: a run of IDLE steps that keeps the first fill short, MASK words that carry the
  // block's lines past the first fill, then at a boundary the block, a SHIFT of 30 streamed
  // periods starting a line, a CAPTURE and a SHIFT long enough for the fast length check
  function sgi_program window_program(int n, sgi_wrapper_model wrapper, int width, int divide,
                                      int patterns, int length, int mask_mode, int pulses,
                                      bit [7:0] spacing, output int shift_line);
    sgi_program prog = new_program($sformatf("window%0d", n));
    sgi_instr   data;
    int         tail = (150 * 32 + width - 1) / width;
    prog.port(width, 1, divide);
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
    repeat (10) prog.idle(urand(30, 40));
    repeat (2 * TB_RING_LINES + 16) prog.mask($urandom() & low_mask(width));
    prog.pattern(1);
    void'(prog.lbist(patterns, length, mask_mode, 0, 1, pulses, spacing, 6));
    pad_to_line(prog, width, divide);
    shift_line = prog.line_of_word(prog.words.size());
    data = prog.shift(30, 0, 0, 0, 1);
    foreach (data.stim[i]) data.stim[i] = $urandom() & low_mask(width);
    prog.capture();
    data = prog.shift(tail, 0, 0, 0, 1);
    foreach (data.stim[i]) data.stim[i] = $urandom() & low_mask(width);
    prog.end_program();
    void'(complete(prog, wrapper, RES_CORE_MODE));
    return prog;
  endfunction

  task automatic test_window_sweep();
    int           c = urand(0, NCH - 1);
    int           width = narrower(13, TB_MAX_PORT_W);
    int           runs = 96;
    int           holds = 0;
    int           timeouts = 0;
    int           done = 0;
    int           predicted = 0;
    int           late_steps[int];
    sgi_occ_model occ = env.agent[c].occ;
    env.watchdog_limit = 2000000;
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;

    // Keep each read burst's beats back to back, so that the line held back commits a fixed
    // number of cycles after it returns
    env.mem.rgap_pct = 0;
    env.mem.interleave_pct = 0;
    sgi_report::info(name, $sformatf("channel %0d, W = %0d", c, width));
    for (int n = 0; n <= runs; n++) begin
      // Kinds: planned delays, planned delays with the SHIFT's line held into the late window
      // (half of the jobs), and delays drawn by the model. The last job has a prompt OCC.
      int               kind = n == runs || n % 4 == 0 ? 0 : n % 4 == 3 ? 2 : 1;
      bit               planned = kind != 2;
      bit               hold = kind == 1;
      int               offset = holds % 12 - (sgi_pkg::MAX_BURST_BEATS + 10);
      int               divide = urand(2, 4);
      int               patterns = urand(hold ? 3 : 1, 6);
      int               length = urand(hold ? 4 : 1, 8);
      int               pulses = urand(1, 4);
      bit        [ 7:0] spacing = 8'(urand(0, 20));
      int               fall = n == runs ? 1 : urand(1, 2);
      int               late_at = n == runs ? patterns : hold ? urand(2, patterns - 1) :
          urand(0, patterns);
      int               mask_modes[3] = '{0, 1, 3};
      int               mask_mode = mask_modes[urand(0, 2)];
      sgi_wrapper_model wrapper = own_wrapper(c, width, 4, 12);
      int               shift_line;
      sgi_program       prog;
      sgi_job           job;
      bit        [35:0] held_line;
      string            how = "";
      longint           rise = -1;
      int               expect_late = -1;
      bit               late;
      prog = window_program(n, wrapper, width, divide, patterns, length, mask_mode, pulses,
                            spacing, shift_line);

      // Place the SHIFT's line first in a 4 KB page, so that no read burst holds it together
      // with the lines in front of it
      job = new_job($sformatf("window%0d", n), c, prog,
                    40'hD8_0000_1000 + 40'(n) * 40'h1_0000 - 40'(16 * shift_line), RES_CORE_MODE);
      job.cause_en = ALL_CAUSES;
      job.start_level = 1;
      held_line = job.base[39:4] + 36'(shift_line);

      // Plan the delays: windows that close up to capture late_at, and a late one there
      occ.rise_plan.delete();
      occ.fall_min = planned ? fall : 1;
      occ.fall_max = planned ? fall : 3;
      occ.rise_min = 1;
      occ.rise_max = 6;
      if (planned) begin
        for (int k = 0; k < patterns; k++) begin
          int delay = k < late_at ? urand(1, 3 - fall + 1) : urand(4 - fall + 1, 6);
          occ.rise_plan.push_back(delay);
          how = {how, $sformatf(" %0d", delay)};
          if (expect_late < 0 && !window_closes(delay, fall, pulses, spacing)) expect_late = k;
        end
        how = $sformatf("acknowledge delays%s, falls after %0d", how, fall);
      end else how = "acknowledge 1 to 6, falls after 1 to 3";
      if (hold) how = $sformatf("%s, SHIFT line held to cycle %0d of the late window", how, offset);
      sgi_report::info(job.name, $sformatf(
                       "K %0d, L %0d, D %0d, %0d pulses spacing %0d, MASK mode %0d, %s", patterns,
                       length, divide, pulses, spacing, mask_mode, how));

      // A misfit in front leaves the interpreter's length check result low
      run_misfit(c, n);
      if (hold) env.mem.rd_hold_line[held_line] = 64'h7FFF_FFFF_FFFF_FFFF;
      env.start_job(job);

      // Time the release from the first cycle of the block, which takes no wait inside
      if (hold) begin
        longint first;
        wait_first_shift(c, job.start_cycle, first);
        require(first >= 0, $sformatf("%s: the block on the pins", job.name));
        rise = first >= 0 ? first + (late_at + 1) * length * divide + late_at * 6 : now_cycle();
        env.mem.rd_hold_line[held_line] = rise + offset;
        holds++;
      end
      env.wait_job(job, 40000);
      env.check_job(job);
      if (hold && rise >= 0) begin
        longint returned = -1;
        sgi_report::check(env.frame(c, rise).occ_req === 1'b1 &&
                          env.frame(c, rise - 1).occ_req !== 1'b1, job.name, $sformatf(
                          "OCC request does not rise in cycle %0d, %0d cycles into the block",
                          rise, rise - job.dispatch_cycle));
        foreach (env.mem.r_log[i]) begin
          if (env.mem.r_log[i].line == held_line) returned = env.mem.r_log[i].cycle;
        end
        sgi_report::info(job.name, $sformatf(
                         "SHIFT line returned in window cycle %0d, WRSTN low from window cycle %0d",
                         returned - rise, wrstn_latency(c, rise)));
      end
      env.mem.rd_hold_line.delete();
      occ.rise_plan.delete();
      late = job.cause() == CA_CAPTURE_TIMEOUT;
      if (late) timeouts++;
      else if (job.cause() == CA_DONE) done++;
      sgi_report::check(job.cause() inside {CA_DONE, CA_CAPTURE_TIMEOUT}, job.name, $sformatf(
                        "cause %s, expected DONE or CAPTURE_TIMEOUT", cause_name(job.cause())));

      // Outcome and timed-out capture from the planned delays
      if (planned) begin
        predicted++;
        sgi_report::check(late == (expect_late >= 0), job.name, $sformatf(
                          "%s, expected %s", cause_name(job.cause()),
                          expect_late >= 0 ? $sformatf("CAPTURE_TIMEOUT at capture %0d", expect_late) :
                          "DONE"));
        if (late && expect_late >= 0) begin
          sgi_report::check(job.abort_step >= 0 && job.pred.steps[job.abort_step].block == 0 &&
                            job.pred.steps[job.abort_step].block_step == 2 * expect_late + 1,
                            job.name, $sformatf("timeout not at capture %0d of the block",
                                                expect_late));
        end
      end
      if (late && job.abort_step >= 0) begin
        int step = job.pred.steps[job.abort_step].block_step;
        late_steps[2 * patterns - step] = 1;
        result($sformatf("%s: CAPTURE_TIMEOUT at block step %0d of %0d", job.name, step,
                         2 * patterns + 1));
      end else begin
        result($sformatf("%s: %s", job.name, cause_name(job.cause())));
      end
    end
    occ.rise_min = 2;
    occ.rise_max = 6;
    occ.fall_min = 1;
    occ.fall_max = 3;
    sgi_report::check(timeouts > 0 && done > 0, name, $sformatf(
                      "%0d jobs ended CAPTURE_TIMEOUT and %0d DONE, both expected", timeouts, done));
    sgi_report::check(late_steps.exists(1), name, "no timeout at the last capture of a block");
    require(predicted == runs - runs / 4 + 1, "outcome predicted for every planned OCC timing");
    require(holds == runs / 2, "a held SHIFT line in half of the jobs");
    require(env.jobs_checked == 2 * runs + 1 + 1, $sformatf("%0d jobs checked", 2 * runs + 2));
    result($sformatf("%0d jobs: %0d CAPTURE_TIMEOUT, %0d DONE", runs + 1, timeouts, done));
  endtask
endclass
