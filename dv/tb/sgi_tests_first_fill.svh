// First fill bursts against the dispatch

class sgi_test_first_fill extends sgi_test_base;
  localparam bit SMALL = TB_RING_LINES < 64;
  localparam int LATENCY = SMALL ? 2 : 40;
  localparam int ISOLATE_DELAY = 3;
  localparam int QUICK_QUIESCE = 4;
  localparam int T_START = 4;
  localparam int START_LEVEL = TB_START_LEVEL_MAX;
  // SELECT 0 words behind the IDLE, a count that puts PATTERN 1 at the start of a line
  localparam int SELECT_WORDS = SMALL ? 306 : 762;
  localparam int IDLE_CYCLES = SMALL ? 600 : 968;
  localparam int PROG_WORDS = SELECT_WORDS + 11;
  localparam int PROG_LINES = (PROG_WORDS + 3) / 4;
  localparam int BURST_LINES = sgi_pkg::MAX_BURST_BEATS;
  localparam int FILL_SLOTS = sgi_pkg::FILL_SLOTS;
  localparam int RUN_SLOTS = sgi_pkg::NUM_SLOTS - sgi_pkg::FILL_SLOTS;
  localparam int FIRST_DELAY = SMALL ? 150 : 600;
  localparam int SWEEP_FIRST = SMALL ? 20 : 150;
  localparam int SWEEP_LAST = SMALL ? 340 : 750;
  localparam int SWEEP_STEP = SMALL ? 7 : 30;
  localparam int PREP_LEAD = 1000;

  sgi_program prog;
  // Cycles from the TIMED_EN write to START_TIME
  int         start_after      [$]    = '{1100, 700, 1600};
  int         cases;
  int         clean;
  // Jobs that asked for more lines than the ring holds before their dispatch
  int         jobs_reading_ahead;
  int         bursts_before;
  int         bursts_after;

  // STATUS samples from the start to RUN
  longint     sample_cycle     [$];
  int         sample_state     [$];
  bit         sampling;
  bit         sampler_busy;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "fill_hold_prep":  test_prep();
      "fill_hold_armed": test_armed();
      default:           super.body();
    endcase
  endtask

  // PORT W 4 parallel D 2, SELECT 1, PATTERN 0, CAPTURE, a long IDLE, many SELECT 0 words,
  // PATTERN 1, SELECT 1, CAPTURE and END
  function sgi_program fill_program();
    sgi_program built = new(SMALL ? "fill_small" : "fill_full");
    built.base_offset = 0;
    built.port(4, 1, 2);
    built.select(1);
    built.pattern(0);
    built.capture();
    built.idle(IDLE_CYCLES);
    repeat (SELECT_WORDS) built.select(0);
    built.pattern(1);
    built.select(1);
    built.capture();
    built.end_program();
    built.pack();
    return built;
  endfunction

  function void check_program(sgi_program built);
    int counts[$];
    foreach (built.instrs[i]) begin
      if (built.instrs[i].opcode == OPC_PATTERN) counts.push_back(int'(built.instrs[i].ext[0]));
    end
    sgi_report::check(built.length_bytes() == 4 * PROG_WORDS && built.num_lines() == PROG_LINES,
                      name, $sformatf("PROG_LEN %0d in %0d lines, expected %0d in %0d",
                                      built.length_bytes(), built.num_lines(), 4 * PROG_WORDS,
                                      PROG_LINES));
    sgi_report::check(counts.size() == 2 && counts[0] == PROG_LINES - 1 && counts[1] == 2, name,
                      $sformatf("L_p %p, expected '{%0d, 2}", counts, PROG_LINES - 1));
    sgi_report::info(name, $sformatf(
                     "program %s: %0d words in %0d lines, ring %0d lines, bursts of %0d lines, START_LEVEL %0d",
                     built.name, built.length_bytes() / 4, built.num_lines(), TB_RING_LINES,
                     BURST_LINES, START_LEVEL));
  endfunction

  // In-order reads, first beat LATENCY cycles after the address, one beat per cycle
  function void set_up_memory();
    env.mem.lat_min        = LATENCY;
    env.mem.lat_max        = LATENCY;
    env.mem.arready_pct    = 100;
    env.mem.rgap_pct       = 0;
    env.mem.interleave_pct = 0;
    env.mem.in_order       = 1;
    env.agent[0].isolate.rise_min = ISOLATE_DELAY;
    env.agent[0].isolate.rise_max = ISOLATE_DELAY;
  endfunction

  task automatic test_prep();
    int delays[$];
    set_up_memory();
    prog = fill_program();
    check_program(prog);
    delays.push_back(FIRST_DELAY);
    for (int delay = SWEEP_FIRST; delay <= SWEEP_LAST; delay += SWEEP_STEP) begin
      delays.push_back(delay);
    end
    sgi_report::info(name, $sformatf(
                     "queued jobs, quiesce acknowledge %0d cycles after its request, then %0d to %0d in steps of %0d",
                     FIRST_DELAY, SWEEP_FIRST, SWEEP_LAST, SWEEP_STEP));
    foreach (delays[i]) run_case($sformatf("q%0d_%0d", i, delays[i]), delays[i], -1);
    summary(delays.size());
  endtask

  task automatic test_armed();
    set_up_memory();
    prog = fill_program();
    check_program(prog);
    env.wr(A_PREP_LEAD, PREP_LEAD);
    sgi_report::info(name, $sformatf("timed jobs, PREP_LEAD %0d, START_TIME %p cycles after arming",
                                     PREP_LEAD, start_after));
    foreach (start_after[i]) begin
      run_case($sformatf("t%0d_%0d", i, start_after[i]), QUICK_QUIESCE, start_after[i]);
    end
    env.wr(A_PREP_LEAD, 32'h1000);
    summary(start_after.size());
  endtask

  function void summary(int jobs);
    result($sformatf(
           "%0d of %0d jobs met every check, %0d read more lines than the ring before dispatch, %0d bursts asked before dispatch and %0d after",
           clean, jobs, jobs_reading_ahead, bursts_before, bursts_after));
    require(env.jobs_checked == jobs, "every job checked");
    require(jobs_reading_ahead > 0, "a job that read more lines than the ring before its dispatch");
  endfunction

  // Poll STATUS until the channel is past ARMED
  task automatic sample_states(int c);
    while (sampling) begin
      bit     [31:0] data;
      longint        last;
      env.read_at(chan_addr(c, R_STATUS), data, last);
      // The value read is that of the first access-phase cycle, the one before last
      sample_cycle.push_back(last - 1);
      sample_state.push_back(int'(data[2:0]));
      if (int'(data[2:0]) inside {ST_RUN, ST_DRAIN, ST_RELEASE}) break;
    end
    sampler_busy = 0;
  endtask

  // One job on channel 0: queued when start_in is negative, else timed
  task automatic run_case(string label, int quiesce_delay, int start_in);
    sgi_job    job;
    bit [39:0] base = 40'h70_0000_0000 + 40'(cases) * 40'h1000;
    int        errors_before = sgi_report::errors;
    cases++;
    job = new_job(label, 0, prog, base, RES_CORE_MODE);
    job.start_level = START_LEVEL;
    job.cause_en = tb_cause_vec_t'(ALL_CAUSES);
    env.agent[0].quiesce.rise_min = quiesce_delay;
    env.agent[0].quiesce.rise_max = quiesce_delay;
    sample_cycle.delete();
    sample_state.delete();
    sampling = 1;
    sampler_busy = 1;
    if (start_in < 0) env.start_job(job);
    else begin
      job.start_in = start_in;
      env.arm_timed(job);
    end
    fork
      sample_states(job.channel);
    join_none
    finish_jobs('{job}, 20000);
    sampling = 0;
    wait (!sampler_busy);
    if (check_case(job, errors_before)) clean++;
  endtask

  function bit check_case(sgi_job job, int errors_before);
    int            c = job.channel;
    bit     [35:0] first_line = job.base[39:4];
    longint        dispatch = job.dispatch_cycle;
    longint        strobe = first_strobe(job);
    longint        q_rise = quiesce_rise(c, job.start_cycle);
    longint        q_ack = -1;
    longint        armed_from = -1;
    longint        prep_last = -1;
    longint        last_return = -1;
    int            rise = int'(job.underrun_count) - env.underrun_expected[c];
    int            index[$];
    int            beat_count[int];
    longint        beat_last[int];
    int            next_line = 0;
    int            asked_before = 0;
    int            lines_before = 0;
    int            asked_after = 0;
    int            order_errors = 0;
    int            fill_peak = 0;
    int            run_peak = 0;
    int            exp_verdict = job.pred.rsp.fail_count != 0 ? VD_FAIL : VD_PASS;
    sgi_budget_top plan = sgi_budget_top::of_job(job);
    bit            ok;
    env.underrun_expected[c] = int'(job.underrun_count);

    // Find the quiesce acknowledge
    for (longint cycle = q_rise; q_rise >= 0 && cycle <= dispatch; cycle++) begin
      if (env.frame(c, cycle).qack === 1'b1) begin
        q_ack = cycle;
        break;
      end
    end

    // The ARMED entry lies after the last STATUS read in PREP and no later than the first read
    // in ARMED. The AR check below starts at that first read, so the few cycles of ARMED before
    // it go unchecked.
    foreach (sample_cycle[i]) begin
      if (sample_cycle[i] > dispatch) break;
      if (sample_state[i] == ST_ARMED && armed_from < 0) armed_from = sample_cycle[i];
      if (sample_state[i] inside {ST_WAIT, ST_PREP}) prep_last = sample_cycle[i];
    end
    if (job.timed) begin
      require(armed_from >= 0 && armed_from < dispatch,
              $sformatf("%s: STATUS read in ARMED before the dispatch", job.name));
    end else begin
      // A queued job dispatches in its first cycle in ARMED
      sgi_report::check(armed_from < 0 || armed_from == dispatch, job.name, $sformatf(
                        "STATUS read ARMED in cycle %0d, %0d cycles before the dispatch of a queued job",
                        armed_from, dispatch - armed_from));
    end
    if (armed_from < 0) armed_from = dispatch;

    // Collect the job's bursts and beats
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle > job.start_cycle && (job.post_cycle < 0 || ar.cycle <= job.post_cycle)) begin
        index.push_back(i);
      end
    end
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle) continue;
      if (!beat_count.exists(beat.burst)) begin
        beat_count[beat.burst] = 0;
        beat_last[beat.burst]  = -1;
      end
      beat_count[beat.burst]++;
      if (beat.cycle > beat_last[beat.burst]) beat_last[beat.burst] = beat.cycle;
    end

    foreach (index[k]) begin
      tb_ar_t ar = env.mem.ar_log[index[k]];
      int     lines = ar.len + 1;
      int     offset = int'(ar.addr[39:4]) - int'(first_line);
      int     expected = burst_lines(offset, ar.addr);
      longint done = beat_count.exists(index[k]) && beat_count[index[k]] == lines ?
          beat_last[index[k]] : -1;
      int     held = 0;

      // Check lines and burst sizes
      if (offset != next_line || lines != expected) begin
        order_errors++;
        sgi_report::fail(job.name, $sformatf(
                         "burst %0d in cycle %0d reads lines %0d to %0d, expected %0d lines from line %0d",
                         k, ar.cycle, offset, offset + lines - 1, expected, next_line));
      end
      next_line = offset + lines;
      sgi_report::check(done >= 0, job.name, $sformatf(
                        "burst %0d (lines %0d to %0d) returned %0d of its %0d beats", k, offset,
                        offset + lines - 1, beat_count.exists(index[k]) ? beat_count[index[k]] : 0,
                        lines));

      // Check the return before dispatch
      if (ar.cycle < dispatch) begin
        asked_before++;
        lines_before += lines;
        if (done > last_return) last_return = done;
        if (done < 0 || done >= dispatch) begin
          sgi_report::fail(job.name, $sformatf(
                           "burst %0d (lines %0d to %0d) asked in cycle %0d (+%0d) returned its last beat in cycle %0d, at or after the dispatch in cycle %0d",
                           k, offset, offset + lines - 1, ar.cycle, ar.cycle - job.start_cycle,
                           done, dispatch));
        end
      end else asked_after++;

      // Check for a burst in ARMED
      if (ar.cycle >= armed_from && ar.cycle <= dispatch) begin
        sgi_report::fail(job.name, $sformatf(
                         "burst %0d (lines %0d to %0d) asked in cycle %0d (+%0d) while ARMED (from cycle %0d at the latest to the dispatch in %0d)",
                         k, offset, offset + lines - 1, ar.cycle, ar.cycle - job.start_cycle,
                         armed_from, dispatch));
      end

      // Count the bursts outstanding here. Each holds its read ID from before its AR to its
      // RLAST, so the count is a lower bound of the IDs held.
      foreach (index[j]) begin
        tb_ar_t other = env.mem.ar_log[index[j]];
        longint other_done = beat_last.exists(index[j]) ? beat_last[index[j]] : -1;
        if (other.cycle <= ar.cycle && (other_done < 0 || other_done > ar.cycle)) held++;
      end
      if (ar.cycle < dispatch && held > fill_peak) fill_peak = held;
      if (ar.cycle > dispatch && held > run_peak) run_peak = held;
    end
    sgi_report::check(next_line == PROG_LINES && order_errors == 0, job.name, $sformatf(
                      "bursts read up to line %0d, expected every line of %0d once and in order",
                      next_line, PROG_LINES));
    sgi_report::check(fill_peak <= FILL_SLOTS, job.name, $sformatf(
                      "%0d bursts outstanding before the dispatch, FILL_SLOTS %0d", fill_peak,
                      FILL_SLOTS));
    sgi_report::check(run_peak <= RUN_SLOTS, job.name, $sformatf(
                      "%0d bursts outstanding in RUN, NUM_SLOTS - FILL_SLOTS %0d", run_peak,
                      RUN_SLOTS));

    // Check start, outcome and waits. The budget walk takes every line in hand, which the
    // long IDLE in front of PATTERN 1 leaves time for.
    sgi_report::check(strobe == dispatch + T_START, job.name, $sformatf(
                      "first strobe in cycle %0d, expected START_STAMP + %0d = %0d", strobe,
                      T_START, dispatch + T_START));
    if (job.timed) begin
      sgi_report::check(job.start_stamp == job.start_time, job.name, $sformatf(
                        "START_STAMP %0d, START_TIME %0d", job.start_stamp, job.start_time));
    end
    sgi_report::check(job.outcome() == OC_DONE && job.cause() == CA_DONE && rise == 0, job.name,
                      $sformatf("STATUS %h (cause %s), UNDERRUN_COUNT up by %0d, expected DONE",
                                job.status, cause_name(job.cause()), rise));
    sgi_report::check(job.verdict() == exp_verdict && job.sig == job.pred.rsp.sig, job.name,
                      $sformatf("VERDICT %0d SIG %h, the reference model gives %0d and %h",
                                job.verdict(), job.sig, exp_verdict, job.pred.rsp.sig));
    sgi_report::check(int'(job.bwait_count) >= plan.least_total() &&
                      int'(job.bwait_count) <= plan.most_total() &&
                      job.waits_seen == int'(job.bwait_count), job.name, $sformatf(
                      "BWAIT_COUNT %0d and %0d wait cycles on the pins, the decode budget gives %0d to %0d",
                      job.bwait_count, job.waits_seen, plan.least_total(), plan.most_total()));
    require(plan.underrun_step() < 0, $sformatf("%s: no underrun in the decode budget", job.name));
    check_start_timing(job);
    require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));

    if (lines_before > TB_RING_LINES) jobs_reading_ahead++;
    bursts_before += asked_before;
    bursts_after += asked_after;
    ok = sgi_report::errors == errors_before;
    result($sformatf(
           "%s: quiesce ack after %0d, %sdispatch +%0d, ARMED entered in +%0d to +%0d, %0d bursts before dispatch with the last beat at +%0d, %0d after, at most %0d outstanding before and %0d in RUN, %s, BWAIT_COUNT %0d, %s",
           job.name, q_ack >= 0 && q_rise >= 0 ? q_ack - q_rise : -1, job.timed ? "timed " : "",
           dispatch - job.start_cycle, prep_last + 1 - job.start_cycle,
           armed_from - job.start_cycle, asked_before, last_return - job.start_cycle, asked_after,
           fill_peak, run_peak, cause_name(job.cause()), job.bwait_count,
           ok ? "as expected" : "FAILED"));
    return ok;
  endfunction

  // Lines of the burst at a line of the program: MAX_BURST_BEATS, the lines left, or the lines
  // up to the next 4 KB boundary, whichever is smallest
  function int burst_lines(int offset, bit [39:0] addr);
    int lines = BURST_LINES;
    int to_page = 256 - int'(addr[11:4]);
    if (PROG_LINES - offset < lines) lines = PROG_LINES - offset;
    if (to_page < lines) lines = to_page;
    return lines;
  endfunction
endclass
