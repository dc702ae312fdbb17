// First timed step beyond the lines of one ring

typedef enum int {
  FIRST_CAPTURE,
  FIRST_SHIFT,
  FIRST_IDLE,
  FIRST_POLL
} tb_first_step_e;

// One job: SELECT 0 words in front of the first timed step, which starts a program line
typedef struct {
  int             prefix_lines;
  bit             whole;
  tb_first_step_e kind;
  bit             pattern;
  bit             slow_memory;
  bit             long_ack;
  int             offset;
  bit             failing;
} tb_fill_case_t;

class sgi_test_fill_decode extends sgi_test_review;
  localparam int SHIFT_WIDTH = TB_MAX_PORT_W < 4 ? TB_MAX_PORT_W : 4;
  localparam int SHIFT_COUNT = 12;
  localparam int LONG_ACK = 600;
  localparam bit [39:0] LOG_RING = 40'h0090_0000;
  localparam int LOG_SIZE_LOG2 = 12;
  // The small build answers reads in two cycles. Its ring of eight lines in bursts of four
  // completes a first fill ahead of the decode only with reads that fast.
  localparam int FAST_LATENCY = TB_RING_LINES == 8 ? 2 : 40;

  // Figures over the jobs
  int         prep_cycles     [$];
  int         bursts_checked;
  longint     closest_return  = -1;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "fill_decode_beyond": run_cases(0);
      "fill_decode_timed": run_cases(1);
      default: super.body();
    endcase
  endtask

  // Prefixes of the jobs with a tail behind the first step; the first ends at one ring
  function int prefix_of(int index);
    if (TB_RING_LINES == 8) begin
      case (index)
        0: return 8;
        1: return 9;
        2: return 12;
        3: return 19;
        default: return 38;
      endcase
    end
    case (index)
      0: return 64;
      1: return 70;
      2: return 100;
      3: return 150;
      default: return 300;
    endcase
  endfunction

  // Prefix of the programs that end behind the first step
  function int whole_prefix();
    return TB_RING_LINES == 8 ? 17 : 130;
  endfunction

  function string kind_name(tb_first_step_e kind);
    case (kind)
      FIRST_CAPTURE: return "CAPTURE";
      FIRST_SHIFT: return "SHIFT";
      FIRST_IDLE: return "IDLE";
      default: return "POLL";
    endcase
  endfunction

  // Six prefixes by four first steps; each kind takes six of the eight settings of PATTERN,
  // memory and acknowledge, so that every setting meets every kind
  function void plan_cases(ref tb_fill_case_t plan[$]);
    for (int p = 0; p < 6; p++) begin
      for (int k = 0; k < 4; k++) begin
        tb_fill_case_t one;
        int            setting = (6 * k + p) % 8;
        one.whole = p == 5;
        one.prefix_lines = one.whole ? whole_prefix() : prefix_of(p);
        one.kind = tb_first_step_e'(k);
        one.pattern = setting[0];
        one.slow_memory = setting[1];
        one.long_ack = setting[2];
        one.offset = (p + k) % 3 == 2 && p != 0 ? 8 : 0;
        one.failing = one.kind == FIRST_SHIFT && p % 2 == 1;
        plan.push_back(one);
      end
    end
  endfunction

  // Streamed expected data is compared in bit resolution only
  function int mode_of(tb_fill_case_t one);
    return one.kind == FIRST_SHIFT ? RES_BIT_MODE : RES_CORE_MODE;
  endfunction

  function string describe(tb_fill_case_t one);
    return $sformatf(
        "%0d-line prefix%s, %s%s, offset %0d, %s memory, quiesce ack %s",
        one.prefix_lines,
        one.whole ? " (whole program)" : "",
        one.pattern ? "PATTERN, " : "",
        one.kind == FIRST_SHIFT ? "SHIFT in bit mode" : kind_name(one.kind),
        one.offset,
        one.slow_memory ? "100-300" : $sformatf("%0d-cycle", FAST_LATENCY),
        one.long_ack ? "600" : "1-8"
    );
  endfunction

  // The first timed step is the first word of line prefix_lines
  function sgi_program build_program(int c, tb_fill_case_t one, string prog_name);
    sgi_program prog = new(prog_name);
    sgi_instr   shift_instr;
    sgi_instr   poll_instr;
    int         first_word = 4 * one.prefix_lines - one.offset / 4;
    int         selects = first_word - (one.pattern ? 2 : 0);
    int         tail_lines = TB_RING_LINES == 8 ? 6 : 20;
    prog.base_offset = one.offset;
    if (one.kind == FIRST_SHIFT) begin
      prog.port(SHIFT_WIDTH, 1, 2);
      selects--;
    end
    repeat (selects) prog.select(0);
    if (one.pattern) prog.pattern(0);

    // First step
    case (one.kind)
      FIRST_CAPTURE: prog.capture();
      FIRST_SHIFT: begin
        shift_instr = prog.shift(SHIFT_COUNT, 0, 1, 0, 1);
        foreach (shift_instr.stim[i]) shift_instr.stim[i] = $urandom() & low_mask(SHIFT_WIDTH);
        prog.capture();
      end
      FIRST_IDLE: begin
        prog.idle(urand(20, 60));
        prog.capture();
      end
      default: poll_instr = prog.poll(urand(2, 6), 8, 3, $urandom(), 0, 32'hFFFF_FFFF);
    endcase

    // Tail behind a long IDLE, so that its lines can come after the dispatch
    if (!one.whole) begin
      prog.idle(TB_RING_LINES == 8 ? 800 : 300);
      repeat (4 * tail_lines) prog.select(0);
      if (one.pattern) prog.pattern(1);
      prog.capture();
    end
    prog.end_program();
    prog.pack();

    // Take the expected data from the model, and spoil one bit of a failing case
    if (one.kind == FIRST_SHIFT) begin
      sgi_job_prediction good = sgi_ref_model::predict(
          prog.words, prog.length_bytes(), prog.base_offset, c, mode_of(one),
          env.agent[c].wrapper.clone());
      foreach (shift_instr.expv[i]) shift_instr.expv[i] = good.responses[i];
      if (one.failing) shift_instr.expv[SHIFT_COUNT/2] ^= 32'h1 << urand(0, SHIFT_WIDTH - 1);
      prog.pack();
    end

    // Compare every response bit of the POLL with the model's first attempt
    if (one.kind == FIRST_POLL) begin
      sgi_job_prediction good = sgi_ref_model::predict(
          prog.words, prog.length_bytes(), prog.base_offset, c, mode_of(one),
          env.agent[c].wrapper.clone());
      require(good.has_poll && good.poll_attempts == 1, "a POLL response from the model");
      poll_instr.ext[3] = good.poll_resp;
      poll_instr.ext[4] = ~low_mask(poll_instr.count * prog.cur_width);
      prog.pack();
    end
    require(prog.line_of_word(first_word) == one.prefix_lines &&
            (one.offset / 4 + first_word) % 4 == 0, "the first step at the start of its line");
    return prog;
  endfunction

  // Cycles from the dispatch to the first strobe: T_START and the IDLE steps in front
  function int strobe_offset(sgi_job job);
    int offset = 4;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (!step.timed()) continue;
      if (step.kind != SK_IDLE) break;
      offset += step.length();
    end
    return offset;
  endfunction

  // Bursts of the job accepted before its dispatch, each with its last beat before it
  function void check_bursts_returned(sgi_job job, output int bursts);
    bit     [35:0] first = job.base[39:4];
    bit     [35:0] last = first + 36'(job.prog.num_lines() - 1);
    int            beats       [int];
    longint        last_beat   [int];
    bursts = 0;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle) continue;
      beats[beat.burst] = beats.exists(beat.burst) ? beats[beat.burst] + 1 : 1;
      if (!last_beat.exists(beat.burst) || beat.cycle > last_beat[beat.burst]) begin
        last_beat[beat.burst] = beat.cycle;
      end
    end
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      int     seen = beats.exists(i) ? beats[i] : 0;
      if (ar.cycle <= job.start_cycle || ar.cycle >= job.dispatch_cycle) continue;
      if (ar.addr[39:4] < first || ar.addr[39:4] > last) continue;
      bursts++;
      if (seen <= ar.len || last_beat[i] >= job.dispatch_cycle) begin
        sgi_report::fail(job.name, $sformatf(
                         "burst of lines %0d to %0d accepted in cycle %0d has %0d of %0d beats back before the dispatch in cycle %0d",
                         ar.addr[39:4] - first, ar.addr[39:4] - first + 36'(ar.len), ar.cycle,
                         beats_before(i, job.dispatch_cycle), ar.len + 1, job.dispatch_cycle));
      end else begin
        longint margin = job.dispatch_cycle - last_beat[i];
        if (closest_return < 0 || margin < closest_return) closest_return = margin;
      end
    end
    bursts_checked += bursts;
  endfunction

  function int beats_before(int burst, longint cycle);
    int count = 0;
    foreach (env.mem.r_log[i]) begin
      if (env.mem.r_log[i].burst == burst && env.mem.r_log[i].cycle < cycle) count++;
    end
    return count;
  endfunction

  function void set_memory(bit slow);
    env.mem.lat_min = slow ? 100 : FAST_LATENCY;
    env.mem.lat_max = slow ? 300 : FAST_LATENCY;
    env.mem.arready_pct = slow ? 80 : 100;
    env.mem.rgap_pct = slow ? 5 : 0;
    env.mem.interleave_pct = slow ? 40 : 0;
  endfunction

  function void set_acks(int c, bit long_ack);
    env.agent[c].quiesce.rise_min = long_ack ? LONG_ACK : 1;
    env.agent[c].quiesce.rise_max = long_ack ? LONG_ACK : 8;
    env.agent[c].isolate.rise_min = long_ack ? 3 : 1;
    env.agent[c].isolate.rise_max = long_ack ? 3 : 8;
  endfunction

  // Lead that covers the quiesce acknowledge or the fill, whichever is longer, with a quarter
  // again as margin; the fill is taken at four cycles a line or one ring per read latency
  function int lead_of(tb_fill_case_t one, sgi_program prog);
    int lines = prog.num_lines();
    int latency = one.slow_memory ? 300 : FAST_LATENCY;
    int per_ring = latency > 4 * TB_RING_LINES ? latency : 4 * TB_RING_LINES;
    int fill = lines * per_ring / TB_RING_LINES + latency;
    int acks = one.long_ack ? LONG_ACK + 100 : 100;
    return 5 * (fill > acks ? fill : acks) / 4 + 100;
  endfunction

  // Jobs at once, one per channel. First fills share FILL_SLOTS read IDs, so with the slow
  // memory and in the small build the jobs run one at a time.
  function int batch_size(bit slow);
    return slow || NCH < 4 ? 1 : 4;
  endfunction

  task automatic run_cases(bit timed);
    tb_fill_case_t plan    [$];
    int            order   [$];
    int            passed = 0;
    env.watchdog_limit = 400_000;
    plan_cases(plan);
    sgi_report::info(name, $sformatf("%0d jobs planned, ring of %0d lines", plan.size(),
                                     TB_RING_LINES));
    env.wr(A_LOG_BASE_LO, LOG_RING[31:0]);
    env.wr(A_LOG_CTRL, 32'h0000_0001 | (32'(LOG_SIZE_LOG2) << 8));
    env.mem.ring_base  = LOG_RING;
    env.mem.ring_bytes = 16 * (1 << LOG_SIZE_LOG2);

    // Group the jobs by memory setting, then run them a batch at a time
    foreach (plan[n]) if (!plan[n].slow_memory) order.push_back(n);
    foreach (plan[n]) if (plan[n].slow_memory) order.push_back(n);
    while (order.size() > 0) begin
      int batch[$];
      bit slow = plan[order[0]].slow_memory;
      while (order.size() > 0 && batch.size() < batch_size(slow) &&
             plan[order[0]].slow_memory == slow) begin
        batch.push_back(order.pop_front());
      end
      run_batch(plan, batch, timed, passed);
    end

    // Figures
    require(prep_cycles.size() == plan.size(), "every job dispatched");
    result($sformatf("%0d of %0d jobs as the model gives, with the first step beyond the ring",
                     passed, plan.size()));
    if (prep_cycles.size() > 0) begin
      result($sformatf("dispatch %0d to %0d cycles after the %s write", prep_cycles.min() [0],
                       prep_cycles.max() [0], timed ? "TIMED_EN" : "START"));
    end
    result($sformatf(
           "%0d bursts asked for before the dispatch, the last beat of each at least %0d cycles before it",
           bursts_checked, closest_return));
  endtask

  task automatic run_batch(tb_fill_case_t plan[$], int batch[$], bit timed, ref int passed);
    sgi_job    jobs    [$];
    sgi_job    checked [$];
    int        limits  [$];
    int        lead = 0;
    bit [31:0] wptr;
    set_memory(plan[batch[0]].slow_memory);
    env.read(A_LOG_WPTR, wptr);

    // Build each program for a fresh wrapper
    foreach (batch[b]) begin
      tb_fill_case_t one = plan[batch[b]];
      int            n = batch[b];
      string         label = $sformatf("job%0d", n);
      sgi_program    prog;
      sgi_job        job;
      sgi_budget_top budget;
      void'(fresh_wrapper(b, 1, 8, n + 3));
      prog = build_program(b, one, label);
      budget = sgi_budget_top::of_program(prog);
      sgi_report::check(budget.budget.in_budget(), label, $sformatf(
                        "program beyond the decode budget with all lines in hand (late %0d, %0d wait cycles, underrun %0b)",
                        budget.budget.late, budget.total_wait, budget.budget.underrun));
      set_acks(b, one.long_ack);
      job = new_job(label, b, prog, 40'h5C_0000_0000 + 40'(n) * 40'h10_0000, mode_of(one));
      job.start_level = TB_START_LEVEL_MAX;
      job.cause_en = 16'hFFFF;
      if (lead_of(one, prog) > lead) lead = lead_of(one, prog);
      jobs.push_back(job);
    end

    // Start them queued, or timed with one PREP_LEAD for the batch
    if (timed) env.wr(A_PREP_LEAD, 32'(lead));
    foreach (jobs[b]) begin
      if (timed) begin
        jobs[b].start_in = lead + 20;
        env.arm_timed(jobs[b]);
      end else env.start_job(jobs[b]);
      limits.push_back(lead + 8 * jobs[b].prog.num_lines() + 4000);
    end
    foreach (jobs[b]) env.wait_job(jobs[b], limits[b]);

    // Check each job, then the fail records of those that ended
    foreach (jobs[b]) begin
      bit clean;
      check_one(plan[batch[b]], jobs[b], timed, limits[b], clean);
      if (clean) passed++;
      if (jobs[b].post_cycle >= 0) checked.push_back(jobs[b]);
    end
    env.check_log(checked, LOG_RING, LOG_SIZE_LOG2, wptr, 1);
  endtask

  // A job that did not end is aborted, so that the next batch can run
  task automatic check_one(tb_fill_case_t one, sgi_job job, bit timed, int limit,
                           output bit clean);
    int     c = job.channel;
    int     errors_before = sgi_report::errors;
    int     state;
    int     bursts = 0;
    longint strobe;
    clean = 0;
    env.chan_state(c, state);
    if (state != ST_IDLE) begin
      sgi_report::fail(job.name, $sformatf("%s: still in %s %0d cycles after the %s write",
                                           describe(one), state_name(state), limit,
                                           timed ? "TIMED_EN" : "START"));
      sgi_report::info(name, $sformatf("%s: %s: aborted in %s", job.name, describe(one),
                                       state_name(state)));
      env.abort_job(job);
      env.wait_state(c, ST_IDLE, 5000);
      env.last_post[c] = now_cycle();
      return;
    end

    // Outcome and results against the model
    env.check_job(job);
    sgi_report::check(job.pred.cause == CA_DONE && job.cause() == CA_DONE, job.name, $sformatf(
                      "%s: STATUS.CAUSE %s, the model gives %s", describe(one),
                      cause_name(job.cause()), cause_name(job.pred.cause)));

    // Start time, first strobe and the reads before the dispatch
    require(job.dispatched, $sformatf("%s: a dispatch", job.name));
    if (job.dispatched) begin
      if (timed) begin
        sgi_report::check(job.start_stamp == job.start_time, job.name, $sformatf(
                          "START_STAMP %0d, START_TIME %0d", job.start_stamp, job.start_time));
      end
      strobe = first_strobe(job);
      sgi_report::check(strobe == job.dispatch_cycle + strobe_offset(job), job.name, $sformatf(
                        "first strobe in cycle %0d, START_STAMP + %0d, expected START_STAMP + %0d",
                        strobe, strobe - job.dispatch_cycle, strobe_offset(job)));
      check_bursts_returned(job, bursts);
      require(bursts > 0, $sformatf("%s: bursts before the dispatch", job.name));
      prep_cycles.push_back(int'(job.dispatch_cycle - job.start_cycle));
      if (strobe >= 0 && strobe_offset(job) == 4) begin
        start_offsets.push_back(int'(strobe - job.dispatch_cycle));
      end
    end
    clean = sgi_report::errors == errors_before;
    sgi_report::info(name, $sformatf(
                     "%s: %s: %s %s, %0d lines, dispatch %0d cycles after the %s write, %0d bursts before it",
                     job.name, describe(one), outcome_name(job.outcome()),
                     job.verdict() == VD_PASS ? "PASS" :
                         (job.verdict() == VD_FAIL ? "FAIL" : "no verdict"),
                     job.prog.num_lines(), job.dispatch_cycle - job.start_cycle,
                     timed ? "TIMED_EN" : "START", bursts));
  endtask
endclass
