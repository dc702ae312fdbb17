// Boundary waits for ring refills

// One directed program: what lies behind the late PATTERN and which of its lines come late
class sgi_refill_shape;
  // 0: the SHIFT behind the PATTERN has records in the late lines; 1: the steps behind the
  // PATTERN are in them
  int    form;
  int    width;
  int    divide;
  int    count;
  // SELECT 0 words in front of the SHIFT of form 0
  int    pad;
  // First late line, counted from the line of the late PATTERN
  int    late;
  int    delay;
  // 0: no CHECK, 1: a CHECK of the good signature, 2: a CHECK that fails
  int    check;
  string label;

  function new(int form, int width, int divide, int count, int pad, int late, int delay,
               int check);
    this.form   = form;
    this.width  = width;
    this.divide = divide;
    this.count  = count;
    this.pad    = pad;
    this.late   = late;
    this.delay  = delay;
    this.check  = check;
    label = $sformatf("%s W %0d D %0d N %0d, pad %0d, late from line B+%0d by %0d, check %0d",
                      form == 0 ? "records" : "steps", width, divide, count, pad, late, delay,
                      check);
  endfunction
endclass

class sgi_test_boundary_refill extends sgi_test_base;
  localparam int FAST_LATENCY = 20;
  localparam int BURST_LINES = TB_RING_LINES < 64 ? 4 : 16;
  // Line of the late PATTERN and the spacing of the PATTERNs in front of it
  localparam int LATE_PATTERN_LINE = TB_RING_LINES < 64 ? 30 : 94;
  localparam int PATTERN_SPACING = TB_RING_LINES < 64 ? 2 : 31;
  localparam int LATE_PATTERN = 1000;
  localparam int BATCH = NCH < 4 ? NCH : 4;
  localparam bit [39:0] LOG_BASE = 40'h0200_0000;
  localparam int LOG_SIZE_LOG2 = 12;

  // Cases that waited at the late PATTERN, and the random jobs that waited at all
  int waited_cases;
  int waiting_jobs;
  int late_bursts;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.mem.lat_min     = FAST_LATENCY;
    env.mem.lat_max     = FAST_LATENCY;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct    = 0;
    case (name)
      "refill_records": test_directed(0);
      "refill_steps": test_directed(1);
      "refill_random": test_random();
      default: super.body();
    endcase
  endtask

  // Fresh wrapper with chains of the given lengths
  function void fresh_core(int c, int chains, int low, int high, int salt);
    sgi_core_behav    core = new(salt);
    sgi_wrapper_model wrapper;
    int               lengths[$];
    repeat (chains) lengths.push_back(urand(low, high));
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("refill%0d", c), core, 4, 8);
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    env.agent[c].wrapper = wrapper;
  endfunction

  function int words_of(sgi_program prog);
    int total = 0;
    foreach (prog.instrs[i]) total += prog.instrs[i].num_words();
    return total;
  endfunction

  // The directed shapes of this build
  function void plan_shapes(int form, ref sgi_refill_shape plan[$]);
    int delays[3] = '{2000, 3000, 4000};
    sgi_refill_shape shape;
    if (form == 0) begin
      if (TB_RING_LINES < 64) begin
        // Records of 8 bits: the first late one is record 8, record 0, or the SHIFT itself
        foreach (delays[d]) begin
          shape = new(0, 4, 2, 12, 0, 2, delays[d], d);
          plan.push_back(shape);
          shape = new(0, 4, 2, 12, 2, 2, delays[d], 0);
          plan.push_back(shape);
          shape = new(0, 4, 2, 12, 0, 1, delays[d], 1);
          plan.push_back(shape);
        end
        return;
      end

      // The worked case first: W 32, record 0 in hand and records 1 to 5 late
      shape = new(0, 32, 2, 6, 0, 2, 4000, 0);
      plan.push_back(shape);
      foreach (delays[d]) begin
        // Late from record 1, from the line of the SHIFT, from record 3 and from record 5
        shape = new(0, 32, 2, 6, 0, 2, delays[d], (d + 1) % 3);
        plan.push_back(shape);
        shape = new(0, 32, 2, 6, 0, 1, delays[d], 0);
        plan.push_back(shape);
        shape = new(0, 32, 2, 6, 0, 3, delays[d], 1);
        plan.push_back(shape);
        shape = new(0, 32, 2, 6, 0, 4, delays[d], 2);
        plan.push_back(shape);

        // Record 0 split over the boundary of the late burst, or wholly behind it
        shape = new(0, 32, 2, 6, 1, 2, delays[d], 0);
        plan.push_back(shape);
        shape = new(0, 32, 2, 6, 2, 2, delays[d], 1);
        plan.push_back(shape);

        // Narrower records: record 1 split (W 24), record 2 first late (W 16)
        shape = new(0, 24, 2, 6, 0, 2, delays[d], 0);
        plan.push_back(shape);
        shape = new(0, 16, 2, 6, 0, 2, delays[d], 2);
        plan.push_back(shape);
      end
      return;
    end

    // DCMP, SELECT, PORT and CAPTURE behind the PATTERN, then a SHIFT, late from either line
    for (int divide = 2; divide <= 3; divide++) begin
      foreach (delays[d]) begin
        for (int late = 1; late <= 2; late++) begin
          shape = new(1, TB_RING_LINES < 64 ? 4 : 8, divide, 6, 0, late, delays[d], (d + late) % 3);
          plan.push_back(shape);
        end
      end
    end
  endfunction

  // IDLE 6 words with a PATTERN every PATTERN_SPACING lines, the late PATTERN in the last two
  // words of its line, then the shape's steps
  function sgi_program directed_program(int c, sgi_refill_shape shape, string prog_name,
                                        output int late_line, output sgi_instr shift_instr);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    sgi_instr         check_instr;
    sgi_program       prog;
    int               late_word = 4 * LATE_PATTERN_LINE + 2;
    int               pattern_line;
    int               index = 1;
    int               words;
    cfg.base_offset = 0;
    cfg.beyond_delivery = 1;
    cfg.dcmp_pct = 0;
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.set_port(shape.form == 0 ? shape.width : TB_MAX_PORT_W, 1, 2);

    // Fill up to the late PATTERN
    words = words_of(gen.prog);
    gen.prog.pattern(index++);
    pattern_line = words / 4;
    words += 2;
    while (words < late_word) begin
      if (words / 4 >= pattern_line + PATTERN_SPACING && words % 4 != 3 &&
          words + 2 <= late_word - 4) begin
        gen.prog.pattern(index++);
        pattern_line = words / 4;
        words += 2;
      end else begin
        gen.prog.idle(6);
        words++;
      end
    end
    gen.prog.pattern(LATE_PATTERN);

    // Steps behind it
    if (shape.form == 1) begin
      gen.prog.dcmp(4'(urand(0, 15)), 4'(urand(1, 15)));
      gen.prog.select(0);
      gen.set_port(shape.width, 1, shape.divide);
      gen.prog.capture();
    end else begin
      repeat (shape.pad) gen.prog.select(0);
    end
    shift_instr = gen.prog.shift(shape.count, 0, 1, 0, 1);
    foreach (shift_instr.stim[i]) shift_instr.stim[i] = $urandom() & low_mask(shape.width);
    gen.prog.capture();
    if (shape.check > 0) check_instr = gen.prog.check();
    prog = gen.finish_program();
    if (shape.check == 2) begin
      check_instr.ext[0] ^= 32'h1 << urand(0, 31);
      prog.pack();
    end
    late_line = LATE_PATTERN_LINE + shape.late;
    return prog;
  endfunction

  // Base of a job whose late line starts a burst: on a 4 KB page, or cut there by the page end
  function bit [39:0] place_job(int slot, int late_line);
    int lines_in = late_line % BURST_LINES == 0 ? 0 : 256 - late_line;
    return 40'h70_0000_0000 + 40'(slot) * 40'h10_0000 + 40'(lines_in) * 16;
  endfunction

  // Last beat of a job on R for lines at or above a line
  function longint last_beat(sgi_job job, bit [35:0] first);
    longint latest = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle || beat.line < first) continue;
      if (beat.line > job.base[39:4] + 36'(job.pred.num_lines - 1)) continue;
      if (beat.cycle > latest) latest = beat.cycle;
    end
    return latest;
  endfunction

  // Cycle in which the block's read of a line was accepted on AR
  function longint request_of(sgi_job job, bit [35:0] line);
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle <= job.start_cycle) continue;
      if (ar.addr[39:4] <= line && ar.addr[39:4] + 36'(ar.len) >= line) return ar.cycle;
    end
    return -1;
  endfunction

  // First cycle from a step's start in which no strobe of a SHIFT or CAPTURE is high
  function longint strobes_stop(int c, longint from, int cycles);
    for (longint cycle = from; cycle < from + cycles; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      if (f.shift !== 1'b1 && f.capt !== 1'b1) return cycle;
    end
    return -1;
  endfunction

  task automatic test_directed(int form);
    sgi_refill_shape plan[$];
    sgi_refill_shape batch_shapes[$];
    sgi_late_range   ranges[$];
    int              late_lines[$];
    sgi_job          jobs[$];
    int              total = 0;
    int              clean = 0;
    int              batches = 0;
    env.watchdog_limit = 400000;
    plan_shapes(form, plan);
    sgi_report::info(name, $sformatf("%0d cases planned", plan.size()));

    // Four jobs at a time at most, so that the late bursts hold few read IDs
    foreach (plan[n]) begin
      int            c = batch_shapes.size();
      int            late_line;
      sgi_program    prog;
      sgi_job        job;
      sgi_budget_top budget;
      sgi_instr      shift_instr;
      int            data;
      string         label = $sformatf("case%0d", n);
      fresh_core(c, TB_MAX_PORT_W, 6, 10, n + 7);
      prog = directed_program(c, plan[n], label, late_line, shift_instr);
      data = shift_instr.word_index + 2;
      budget = sgi_budget_top::of_program(prog);
      sgi_report::check(budget.budget.in_budget(), label, $sformatf(
                        "%s: beyond the decode budget with all lines in hand (late %0d, %0d wait cycles, underrun %0b)",
                        plan[n].label, budget.budget.late, budget.total_wait,
                        budget.budget.underrun));
      job = new_job(label, c, prog, place_job(batches * BATCH + c, late_line), RES_CORE_MODE);
      job.start_level = TB_START_LEVEL_MAX;
      job.cause_en = 16'hFFFF;
      ranges.push_back(env.mem.add_late_range(job.base[39:4] + 36'(late_line),
                                              job.base[39:4] + 36'(prog.num_lines() - 1),
                                              plan[n].delay));
      sgi_report::info(label, $sformatf(
                       "%s: %0d lines, late lines %0d to %0d, base %h, SHIFT in line %0d, record 0 from line %0d to %0d, record 1 to line %0d",
                       plan[n].label, prog.num_lines(), late_line, prog.num_lines() - 1, job.base,
                       prog.line_of_word(shift_instr.word_index), prog.line_of_word(data),
                       prog.line_of_word(data + (shift_instr.streamed_bits() - 1) / 32),
                       prog.line_of_word(data + (2 * shift_instr.streamed_bits() - 1) / 32)));
      jobs.push_back(job);
      batch_shapes.push_back(plan[n]);
      late_lines.push_back(late_line);
      if (jobs.size() == BATCH || n == plan.size() - 1) begin
        foreach (jobs[i]) env.start_job(jobs[i]);
        finish_jobs(jobs, 400000);
        foreach (jobs[i]) begin
          if (check_directed(jobs[i], batch_shapes[i], ranges[i], late_lines[i])) clean++;
          total++;
        end
        jobs.delete();
        batch_shapes.delete();
        ranges.delete();
        late_lines.delete();
        batches++;
      end
    end
    result($sformatf("%0d of %0d cases DONE without UNDERRUN and with the wait bounded by the release, %0d waited at the late PATTERN",
                     clean, total, waited_cases));
    require(waited_cases > 0, "a case that waited at the late PATTERN");
    require(env.jobs_checked == total, "every case checked");
  endtask

  // Check the wait at the late PATTERN against the release that its last line allows. A beat
  // on R in cycle b is written in cycle b + 2 and its burst commits in cycle b + 3, so C holds
  // the late lines from cycle b + 4, the first cycle in which the PATTERN can be released.
  // Without a wait the step behind the PATTERN would begin in the cycle the schedule gives
  // from the first step, so every boundary wait cycle of the job lies in front of it.
  function bit check_directed(sgi_job job, sgi_refill_shape shape, sgi_late_range range,
                              int late_line);
    int     c = job.channel;
    int     boundary = -1;
    int     behind = -1;
    int     shift_step = -1;
    int     rise = int'(job.underrun_count) - env.underrun_expected[c];
    longint beat;
    longint released;
    longint due;
    longint begins;
    int     wait_total;
    int     periods;
    bit     ok;
    check_start_timing(job);
    require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
    sgi_report::check(range.bursts == 1, job.name, $sformatf(
                      "%0d read bursts touched the late lines, expected one", range.bursts));
    sgi_report::check(job.pred.num_lines > TB_RING_LINES, job.name, "program longer than the ring");

    // Find the late PATTERN, the step behind it and the SHIFT, and the cycle that step is due
    due = job.first_step_cycle;
    foreach (job.pred.steps[s]) begin
      sgi_step step = job.pred.steps[s];
      if (step.kind == SK_BOUNDARY && step.pattern == LATE_PATTERN) boundary = s;
      if (!step.timed()) continue;
      if (boundary < 0) due += step.length();
      else if (behind < 0) behind = s;
      if (boundary >= 0 && step.kind == SK_SHIFT && shift_step < 0) shift_step = s;
    end
    if (boundary < 0 || behind < 0 || shift_step < 0) begin
      sgi_report::fail(job.name, "late PATTERN or its steps not found in the model's schedule");
      return 0;
    end

    // Outcome; UNDERRUN_COUNT counts the channel's jobs, so later jobs are judged on its rise
    sgi_report::check(job.cause() == CA_DONE && rise == 0, job.name, $sformatf(
                      "STATUS %h (cause %s), UNDERRUN_COUNT up by %0d, expected DONE without UNDERRUN",
                      job.status, cause_name(job.cause()), rise));
    env.underrun_expected[c] = int'(job.underrun_count);
    sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                      "%0d cycles off the model's schedule", job.pin_mismatches));
    beat = last_beat(job, range.first);
    begins = job.pred.steps[behind].begin_cycle;
    if (beat < 0 || begins < 0) begin
      sgi_report::fail(job.name, "late burst or the step behind the late PATTERN not seen");
      return 0;
    end
    released = beat + 4;
    wait_total = int'(begins - due);

    // Bound the wait by the release and count it all in front of the step behind
    sgi_report::check(begins >= released + 4, job.name, $sformatf(
                      "step behind the late PATTERN began in cycle %0d, %0d cycles after the first cycle %0d in which its lines were committed (last beat %0d), four at the least",
                      begins, begins - released, released, beat));
    sgi_report::check(job.bwait_count == 32'(wait_total) && job.waits_seen == wait_total,
                      job.name, $sformatf(
                      "BWAIT_COUNT %0d, %0d wait cycles on the pins, the step behind the late PATTERN began %0d cycles after it was due",
                      job.bwait_count, job.waits_seen, wait_total));

    // Every shift period of the SHIFT behind, on the pins
    periods = env.replayer.count_shift_periods(
        c, job.pred.steps[shift_step].begin_cycle,
        job.pred.steps[shift_step].begin_cycle + job.pred.steps[shift_step].length());
    sgi_report::check(periods == shape.count, job.name, $sformatf(
                      "%0d shift periods of the SHIFT behind the late PATTERN, expected %0d",
                      periods, shape.count));
    if (job.cause() == CA_UNDERRUN) begin
      longint stop = strobes_stop(c, begins, 64);
      sgi_report::info(job.name, $sformatf(
                       "UNDERRUN: step behind began in cycle %0d (release + %0d), strobes low from cycle %0d (release + %0d)",
                       begins, begins - released, stop, stop - released));
    end
    if (wait_total > 0) waited_cases++;
    ok = job.cause() == CA_DONE && rise == 0 && job.pin_mismatches == 0 &&
        begins >= released + 4 && job.bwait_count == 32'(wait_total) &&
        job.waits_seen == wait_total && periods == shape.count;
    result($sformatf(
           "%s %s: dispatch %0d, burst of line %0d asked for in cycle %0d, last beat %0d, release %0d, step behind due %0d and begun at release + %0d, BWAIT_COUNT %0d, %s, verdict %0d, %s",
           job.name, shape.label, job.dispatch_cycle, late_line, request_of(job, range.first),
           beat, released, due, begins - released, job.bwait_count, cause_name(job.cause()),
           job.verdict(), ok ? "as expected" : "FAILED"));
    return ok;
  endfunction

  // Each PATTERN's lines fit under START_LEVEL, so every line a pattern needs is in the ring
  // when it is released
  function bit patterns_fit(sgi_program prog);
    foreach (prog.instrs[i]) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() == 0 && instr.opcode == OPC_PATTERN &&
          int'(instr.ext[0]) > TB_START_LEVEL_MAX) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // Move every PATTERN off the last word of a line with a SELECT 0 in front of it. The line
  // count word of such a PATTERN lies beyond the lines of the pattern in front, so no release
  // covers it, and a late refill of that line leaves the PATTERN undecoded when its boundary is
  // due, which ends the job with UNDERRUN as specified.
  function void pad_patterns(sgi_program prog);
    prog.pack();
    for (int i = 0; i < prog.instrs.size(); i++) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() == 0 && instr.opcode == OPC_PATTERN &&
          (prog.base_offset / 4 + instr.word_index) % 4 == 3) begin
        sgi_instr pad;
        prog.select(0);
        pad = prog.instrs.pop_back();
        prog.instrs.insert(i, pad);
        prog.pack();
        i++;
      end
    end
  endfunction

  // Scan program at divide 2 on up to the widest port, longer than the ring, within the decode
  // budget with all lines in hand and with every pattern under START_LEVEL
  function sgi_program random_program(int c, string prog_name, ref int rejected,
                                      output int mode);
    sgi_program prog;
    for (int attempt = 0; attempt < 60; attempt++) begin
      int            lanes = urand(1, TB_MAX_PORT_W);
      int            chains = lanes > 1 ? urand(1, lanes) : 1;
      sgi_gen_cfg    cfg = random_cfg(urand(0, 2));
      sgi_budget_top budget;
      if (TB_RING_LINES < 64) fresh_core(c, chains, 2, 4, 97 * c + attempt);
      else fresh_core(c, chains, 4, 16, 97 * c + attempt);
      if (chance(30)) begin
        env.agent[c].wrapper.core.add_fault(
            urand(0, env.agent[c].wrapper.core.total_bits() - 1), urand(0, 1));
      end
      cfg.divide = 2;
      cfg.beyond_delivery = 1;
      cfg.serial_scan = lanes == 1 && chance(50);
      cfg.extra_lanes = lanes - chains;
      cfg.wbr_access = chance(20);
      cfg.random_steps = chance(50);
      cfg.num_patterns = TB_RING_LINES < 64 ? urand(6, 14) : urand(16, 40);
      if (chance(20)) cfg.bad_check_pct = 30;
      prog = scan_program(c, cfg, prog_name);
      pad_patterns(prog);
      budget = sgi_budget_top::of_program(prog);
      mode = cfg.mode;
      if (prog.num_lines() > TB_RING_LINES + BURST_LINES && patterns_fit(prog) &&
          budget.budget.in_budget()) begin
        return prog;
      end
      rejected++;
    end
    sgi_report::fail(prog_name, "no program within the decode budget in 60 draws");
    return prog;
  endfunction

  // Where an UNDERRUN fell against the late lines: WRSTN falls at most four cycles after the
  // abort cycle, and a late line is committed from the fourth cycle after the last beat of its
  // burst
  function void show_underrun(sgi_job job, sgi_late_range ranges[$]);
    string  text = "";
    longint fall = -1;
    for (longint cycle = job.dispatch_cycle; cycle <= job_last(job); cycle++) begin
      if (env.frame(job.channel, cycle).wrstn === 1'b0 &&
          env.frame(job.channel, cycle - 1).wrstn === 1'b1) begin
        fall = cycle;
        break;
      end
    end
    foreach (ranges[i]) begin
      int     burst = -1;
      longint beat = -1;
      foreach (env.mem.r_log[k]) begin
        if (env.mem.r_log[k].cycle > job.start_cycle && env.mem.r_log[k].line == ranges[i].first)
          burst = env.mem.r_log[k].burst;
      end
      foreach (env.mem.r_log[k]) if (env.mem.r_log[k].burst == burst) beat = env.mem.r_log[k].cycle;
      if (beat < 0) text = {text, $sformatf(" line %0d not read;", ranges[i].first - job.base[39:4])};
      else text = {text, $sformatf(" line %0d committed from cycle %0d, WRSTN low %0d cycles later;",
                                   ranges[i].first - job.base[39:4], beat + 4, fall - beat - 4)};
    end
    // The latest burst of the job that had committed by then
    begin
      bit [35:0] first = job.base[39:4];
      bit [35:0] last = first + 36'(job.pred.num_lines - 1);
      longint    latest = -1;
      foreach (env.mem.r_log[k]) begin
        tb_rbeat_t beat = env.mem.r_log[k];
        if (beat.cycle <= job.start_cycle || beat.line < first || beat.line > last) continue;
        if (beat.cycle + 4 <= fall && beat.cycle > latest) latest = beat.cycle;
      end
      text = {text, $sformatf(" latest line of the job committed from cycle %0d, %0d cycles before",
                              latest + 4, fall - latest - 4)};
    end
    sgi_report::info(job.name, $sformatf("UNDERRUN, WRSTN low from cycle %0d;%s", fall, text));
  endfunction

  // Lines that hold the second record of the first SHIFT behind a PATTERN but not its first
  function void second_record_lines(sgi_program prog, ref int lines[$]);
    sgi_decoder decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    foreach (decoder.steps[s]) begin
      sgi_step step;
      int      bits;
      int      data;
      int      first_line;
      int      second_line;
      if (decoder.steps[s].kind != SK_BOUNDARY) continue;
      for (int n = s + 1; n < decoder.steps.size(); n++) begin
        if (decoder.steps[n].timed()) begin
          step = decoder.steps[n];
          break;
        end
      end
      if (step == null || step.kind != SK_SHIFT || step.block >= 0 || step.count < 2) continue;
      bits = step.width * ((step.stim_fill || step.prpg ? 0 : 1) + (step.exp_en ? 1 : 0) +
                           (step.mask_mode == 2 ? 1 : 0));
      if (bits == 0) continue;
      data = step.word_index + 2 + (step.stim_fill ? 1 : 0);
      first_line = prog.line_of_word(data + (bits - 1) / 32);
      second_line = prog.line_of_word(data + (2 * bits - 1) / 32);
      if (second_line > first_line && second_line >= TB_RING_LINES) lines.push_back(second_line);
    end
  endfunction

  task automatic test_random();
    sgi_late_range job_ranges[string][$];
    sgi_job jobs[$];
    sgi_job batch[$];
    int     rejected = 0;
    int     rounds = TB_RING_LINES < 64 ? 8 : 3;
    int     waits_total = 0;
    env.watchdog_limit = 400000;
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'(LOG_SIZE_LOG2) << 8 | 32'h1);
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (longint'(1) << LOG_SIZE_LOG2);
    env.mem.lat_max    = 3 * FAST_LATENCY;
    for (int round = 0; round < rounds; round++) begin
      batch.delete();
      for (int c = 0; c < NCH; c++) begin
        string      label = $sformatf("r%0d_ch%0d", round, c);
        int         mode;
        int         starts[$];
        sgi_program prog = random_program(c, label, rejected, mode);
        sgi_job     job;
        string      lates = "";
        int         splits[$];
        int         lines_in = urand(0, 255);
        int         target = -1;

        // Start a burst at a line that holds a second record but not the first, for half of
        // the jobs, by the 4 KB boundary in front of it
        second_record_lines(prog, splits);
        if (splits.size() > 0 && chance(50)) begin
          target = splits[urand(0, splits.size() - 1)];
          if (target % BURST_LINES == 0) lines_in = 0;
          else if (target < 256) lines_in = 256 - target;
          else target = -1;
        end
        job = new_job(label, c, prog, 40'h30_0000_0000 + 40'(round) * 40'h100_0000 +
                      40'(c) * 40'h10_0000 + 40'(lines_in * 16), mode);
        job.start_level = TB_START_LEVEL_MAX;
        job.cause_en = 16'(urand(0, 'hFFFF));

        // Delay one to three refill bursts by hundreds to thousands of cycles, half of them
        // at the line behind a PATTERN, where the steps of a pattern begin
        starts.delete();
        foreach (prog.instrs[i]) begin
          sgi_instr instr = prog.instrs[i];
          int       line;
          if (instr.raw.size() != 0 || instr.opcode != OPC_PATTERN) continue;
          line = prog.line_of_word(instr.word_index) + 1;
          if (line >= TB_RING_LINES && line < prog.num_lines()) starts.push_back(line);
        end
        repeat (urand(1, 3)) begin
          int line = urand(TB_RING_LINES, prog.num_lines() - 1);
          int delay = urand(200, 3000);
          if (starts.size() > 0 && chance(50)) line = starts[urand(0, starts.size() - 1)];
          if (target >= 0) begin
            line = target;
            target = -1;
          end
          job_ranges[label].push_back(env.mem.add_late_range(
                                      job.base[39:4] + 36'(line), job.base[39:4] + 36'(line),
                                      delay));
          lates = {lates, $sformatf(" line %0d by %0d", line, delay)};
        end
        sgi_report::info(label, $sformatf("mode %0d, %0d lines, late:%s", job.mode,
                                          prog.num_lines(), lates));
        batch.push_back(job);
      end
      foreach (batch[i]) env.start_job(batch[i]);
      finish_jobs(batch, 1000000);
      foreach (batch[i]) begin
        sgi_job job = batch[i];
        int     rise = int'(job.underrun_count) - env.underrun_expected[job.channel];
        check_start_timing(job);
        require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
        sgi_report::check(job.cause() == CA_DONE && rise == 0, job.name, $sformatf(
                          "STATUS %h (cause %s), UNDERRUN_COUNT up by %0d, expected DONE without UNDERRUN",
                          job.status, cause_name(job.cause()), rise));
        env.underrun_expected[job.channel] = int'(job.underrun_count);
        if (job.cause() == CA_UNDERRUN) show_underrun(job, job_ranges[job.name]);
        if (job.waits_seen > 0) waiting_jobs++;
        waits_total += job.waits_seen;
        result($sformatf("%s: %0d lines, mode %0d, %0d boundaries, %0d wait cycles, BWAIT_COUNT %0d, %s",
                         job.name, job.pred.num_lines, job.mode, job.boundary_count,
                         job.waits_seen, job.bwait_count, cause_name(job.cause())));
        jobs.push_back(job);
      end
    end
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, 0, 1);
    foreach (env.mem.late_ranges[i]) if (env.mem.late_ranges[i].bursts > 0) late_bursts++;
    result($sformatf("%0d jobs, %0d of them waited at boundaries (%0d cycles in all), %0d late lines read, %0d programs drawn again",
                     jobs.size(), waiting_jobs, waits_total, late_bursts, rejected));
    require(waiting_jobs > 0, "a random job that waited at a boundary for a refill");
    require(env.jobs_checked == jobs.size(), "every job checked");
  endtask
endclass
