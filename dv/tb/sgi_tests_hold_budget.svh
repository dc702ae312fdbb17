// Release holds of programs within the decode budget

class sgi_test_hold_budget extends sgi_test_base;
  // Cycles from the last beat of a line's burst to the first cycle in which the interpreter
  // holds the line, as a bound
  localparam int HAND_OVER = 10;
  localparam int FAST_LATENCY = 20;
  localparam int BURST_LINES = TB_RING_LINES < 64 ? 4 : 16;
  localparam int START_LEVEL = TB_RING_LINES < 64 ? 4 : 16;
  // SELECT 0 words in front of the SELECT 1, so that the PRPG of the worked program begins in
  // the last line of the first burst
  localparam int PAD_WORDS = TB_RING_LINES < 64 ? 0 : 48;
  localparam int QUIESCE_DELAY = 60;
  localparam int ISOLATE_DELAY = 3;
  localparam int SWEEP_POINTS = 41;
  localparam int SWEEP_BEFORE = 15;
  localparam int T_START = 4;
  localparam int LATE_PATTERN = 1;
  localparam bit [39:0] LOG_BASE = 40'h0400_0000;
  localparam int LOG_SIZE_LOG2 = 12;

  // Cases and jobs that waited at a boundary, the jobs that read their last line after the
  // PRM handshakes, and the cases and jobs that met every check
  int late_cases;
  int fill_last;
  int clean;
  // Random jobs with every line in time for the account, and the others with their waits
  int in_time_jobs;
  int late_lines_jobs;
  int late_lines_waits;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "hold_worked": test_worked();
      "hold_random": test_random(0);
      "hold_shapes": test_random(1);
      default: super.body();
    endcase
  endtask

  // Give each PATTERN the line count of the specification: the lines from its own up to the
  // line of the next PATTERN's line-count word, or of END
  function void set_line_counts(sgi_program prog);
    foreach (prog.instrs[i]) begin
      sgi_instr instr = prog.instrs[i];
      int       last_line = prog.line_of_word(prog.words.size() - 1);
      if (instr.raw.size() != 0 || instr.opcode != OPC_PATTERN) continue;
      for (int j = i + 1; j < prog.instrs.size(); j++) begin
        sgi_instr next = prog.instrs[j];
        if (next.raw.size() != 0) continue;
        if (next.opcode == OPC_PATTERN) begin
          last_line = prog.line_of_word(next.word_index + 1);
          break;
        end
        if (next.opcode == OPC_END) begin
          last_line = prog.line_of_word(next.word_index);
          break;
        end
      end
      instr.ext[0] = 32'(last_line - prog.line_of_word(instr.word_index) + 1);
      prog.words[instr.word_index+1] = instr.ext[0];
    end
  endfunction

  // Walk the program with the latest start and every line in hand, nothing else
  function sgi_budget latest_walk(sgi_program prog);
    sgi_budget_top top = new();
    sgi_decoder    decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    top.build(prog.words, prog.length_bytes(), decoder.steps);
    top.budget.run_latest();
    return top.budget;
  endfunction

  function void fresh_core(int c, int chains, int low, int high, int salt);
    sgi_core_behav    core = new(salt);
    sgi_wrapper_model wrapper;
    int               lengths[$];
    repeat (chains) lengths.push_back(urand(low, high));
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("hold%0d", c), core, 4, 8);
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    env.agent[c].wrapper = wrapper;
  endfunction

  // Last beat on R of the job's lines from first to last, or -1
  function longint last_beat(sgi_job job, bit [35:0] first, bit [35:0] last);
    longint latest = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle || beat.line < first || beat.line > last) continue;
      if (beat.cycle > latest) latest = beat.cycle;
    end
    return latest;
  endfunction

  // Whether every word of the job was in the interpreter by the cycle in which the account
  // with the latest start decodes it, as Delivery figures asks of a program that never waits.
  // A beat on R in cycle b is written in b + 2 and its burst commits in b + 3, behind every
  // earlier burst of the job. A committed line can be read from the next cycle, returns two
  // cycles after its grant and is taken into the interpreter from the channel's line buffer,
  // which holds it from b + 8 at the earliest. The test allows HAND_OVER cycles in all, for reads
  // of the other channel and writes of the bank, and takes every word of a SHIFT to be needed
  // at its decode, so a job it counts as in time is one for certain.
  function bit lines_in_time(sgi_job job, output string late);
    sgi_budget_top top = new();
    bit [35:0]     first = job.base[39:4];
    longint        burst_end[int];
    longint        line_end[int];
    longint        held[int];
    longint        ready = -1;
    int            offset = int'(job.base[3:2]);
    top.build(job.prog.words, job.prog_len, job.pred.steps);
    top.budget.run_latest();
    late = "";

    // Last beat of each burst, and of the burst of each line
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle || beat.line < first ||
          beat.line >= first + 36'(job.pred.num_lines)) continue;
      if (!burst_end.exists(beat.burst) || beat.cycle > burst_end[beat.burst]) begin
        burst_end[beat.burst] = beat.cycle;
      end
    end
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle || beat.line < first ||
          beat.line >= first + 36'(job.pred.num_lines)) continue;
      line_end[int'(beat.line - first)] = burst_end[beat.burst];
    end

    // Commits in program order: a line is held no earlier than every line in front of it
    for (int l = 0; l < job.pred.num_lines; l++) begin
      if (!line_end.exists(l)) begin
        late = $sformatf("line %0d not seen on R", l);
        return 0;
      end
      if (line_end[l] > ready) ready = line_end[l];
      held[l] = ready + HAND_OVER;
    end

    // Every item the account decodes from its first step on
    foreach (top.budget.items[i]) begin
      longint due_at;
      if (i >= top.budget.decoded.size() || top.budget.decoded[i] == SGI_BUDGET_NONE) continue;
      if (top.budget.decoded[i] < top.budget.first_decode) continue;
      due_at = job.dispatch_cycle + longint'(top.budget.decoded[i] - top.budget.dispatch_at);
      for (int w = top.item_word[i]; w < top.item_word[i] + top.item_words[i]; w++) begin
        int l = (offset + w) / 4;
        if (l < job.pred.num_lines && held[l] > due_at) begin
          late = $sformatf("line %0d held from %0d at the latest, item %0d decoded in %0d", l,
                           held[l], i, due_at);
          return 0;
        end
      end
    end
    return 1;
  endfunction

  // Lines of the job seen on R
  function int lines_read(sgi_job job, bit [35:0] first, bit [35:0] last);
    bit seen[bit [35:0]];
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= job.start_cycle || beat.line < first || beat.line > last) continue;
      seen[beat.line] = 1;
    end
    return seen.num();
  endfunction

  // First cycle from a given one in which a WRCK capture period begins on the pins: CaptureWR
  // high with WRCK low, after a cycle that was not the same
  function longint capture_from(int c, longint from, int window);
    for (longint cycle = from; cycle < from + window; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      tb_frame_t prior = env.frame(c, cycle - 1);
      if (f.capt === 1'b1 && f.wrck === 1'b0 && !(prior.capt === 1'b1 && prior.wrck === 1'b0))
        return cycle;
    end
    return -1;
  endfunction

  // The worked program: PORT W 4 parallel D 3, MISR, SELECT 1, PATTERN 0, CAPTURE, PATTERN 1,
  // PRPG, three PORTs, CAPTURE and END, with the PRPG's last word in the first line of the
  // second burst
  function sgi_program worked_program(string label);
    sgi_program prog = new(label);
    bit [63:0]  prpg_seed = {$urandom(), $urandom()} | 64'h1;
    prog.base_offset = 0;
    prog.port(4, 1, 3);
    prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
    repeat (PAD_WORDS) prog.select(0);
    prog.select(1);
    prog.pattern(0);
    prog.capture();
    prog.pattern(LATE_PATTERN);
    prog.prpg(PRPG_TAPS, prpg_seed);
    repeat (3) prog.port(4, 1, 3);
    prog.capture();
    prog.end_program();
    prog.pack();
    set_line_counts(prog);
    return prog;
  endfunction

  // Check the worked program's layout and its walk before any job runs
  function void check_worked_program(sgi_program prog);
    sgi_budget budget = latest_walk(prog);
    int        pattern_counts[$];
    int        prpg_last = -1;
    foreach (prog.instrs[i]) begin
      if (prog.instrs[i].opcode == OPC_PATTERN) pattern_counts.push_back(int'(prog.instrs[i].ext[0]));
      if (prog.instrs[i].opcode == OPC_PRPG) prpg_last = prog.instrs[i].word_index + 4;
    end
    sgi_report::check(prog.length_bytes() == 88 + 4 * PAD_WORDS, name, $sformatf(
                      "PROG_LEN %0d, expected %0d", prog.length_bytes(), 88 + 4 * PAD_WORDS));
    sgi_report::check(prog.num_lines() == BURST_LINES + 2, name, $sformatf(
                      "%0d lines, expected %0d", prog.num_lines(), BURST_LINES + 2));
    sgi_report::check(prpg_last >= 0 && prog.line_of_word(prpg_last) == BURST_LINES &&
                      prog.line_of_word(prpg_last - 1) == BURST_LINES - 1, name, $sformatf(
                      "last PRPG word %0d in line %0d, expected the first word of line %0d",
                      prpg_last, prog.line_of_word(prpg_last), BURST_LINES));
    sgi_report::check(pattern_counts.size() == 2 && pattern_counts[0] == 2 &&
                      pattern_counts[1] == 4, name, $sformatf(
                      "L_p %p, expected '{2, 4}", pattern_counts));
    sgi_report::check(budget.in_budget(), name, $sformatf(
                      "beyond the decode budget with the latest start and all lines in hand (late %0d, %0d wait cycles, underrun %0b)",
                      budget.late, budget.total_wait, budget.underrun));
    require(budget.in_budget(), "the worked program within the decode budget");
    sgi_report::info(name, $sformatf(
                     "worked program: %0d bytes in %0d lines, within the decode budget with the latest start, %0d spare cycles at the least",
                     prog.length_bytes(), prog.num_lines(), budget.slack));
  endfunction

  task automatic test_worked();
    sgi_program prog;
    int         aligned;
    int         first;
    env.watchdog_limit  = 400000;
    env.mem.lat_min     = FAST_LATENCY;
    env.mem.lat_max     = FAST_LATENCY;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct    = 0;
    env.mem.interleave_pct = 0;
    env.agent[0].quiesce.rise_min = QUIESCE_DELAY;
    env.agent[0].quiesce.rise_max = QUIESCE_DELAY;
    env.agent[0].isolate.rise_min = ISOLATE_DELAY;
    env.agent[0].isolate.rise_max = ISOLATE_DELAY;

    // Build and walk the program once
    prog = worked_program(TB_RING_LINES < 64 ? "worked_small" : "worked_full");
    check_worked_program(prog);
    sgi_report::info(name, $sformatf("reads answered after %0d cycles",
                                     FAST_LATENCY));

    // Run the second burst without extra latency first. The sweep then starts SWEEP_BEFORE
    // cycles short of the extra latency that brings the last beat to that job's dispatch
    // cycle, so that the last commit moves from ahead of the dispatch to the end of a fill
    // that sets it.
    run_case(prog, 0, 0, aligned);
    first = aligned > SWEEP_BEFORE ? aligned - SWEEP_BEFORE : 0;
    sgi_report::info(name, $sformatf("sweep of %0d to %0d extra cycles", first,
                                     first + SWEEP_POINTS - 1));
    for (int n = 0; n < SWEEP_POINTS; n++) begin
      int unused;
      run_case(prog, n + 1, first + n, unused);
    end
    result($sformatf("%0d of %0d cases on time and DONE, %0d with the CAPTURE behind PATTERN %0d late",
                     clean, SWEEP_POINTS + 1, late_cases, LATE_PATTERN));
    require(env.jobs_checked == SWEEP_POINTS + 1, "every case checked");
  endtask

  // One job on channel 0 with the second burst late by extra cycles; gives back the extra
  // latency that would bring its last beat to the dispatch cycle
  task automatic run_case(sgi_program prog, int number, int extra, output int aligned);
    string         label = $sformatf("case%0d", number);
    sgi_job        job;
    sgi_late_range range;
    bit     [39:0] base = 40'h60_0000_0000 + 40'(number) * 40'h1000;
    longint        beat;
    job = new_job(label, 0, prog, base, RES_CORE_MODE);
    job.start_level = START_LEVEL;
    job.cause_en = tb_cause_vec_t'(ALL_CAUSES);
    range = env.mem.add_late_range(job.base[39:4] + 36'(BURST_LINES),
                                   job.base[39:4] + 36'(prog.num_lines() - 1),
                                   FAST_LATENCY + extra);
    env.start_job(job);
    finish_jobs('{job}, 20000);
    if (check_worked(job, range, extra)) clean++;
    beat = last_beat(job, range.first, range.last);
    aligned = extra + int'(job.dispatch_cycle - beat);
  endtask

  function bit check_worked(sgi_job job, sgi_late_range range, int extra);
    int     c = job.channel;
    int     rise = int'(job.underrun_count) - env.underrun_expected[c];
    int     first = -1;
    int     behind = -1;
    int     boundary = -1;
    longint beat;
    longint due;
    longint starts;
    longint begins;
    bit     ok;
    check_start_timing(job);
    require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
    env.underrun_expected[c] = int'(job.underrun_count);

    // The two CAPTUREs and the PATTERN between them, from the model
    foreach (job.pred.steps[s]) begin
      sgi_step step = job.pred.steps[s];
      if (step.kind == SK_BOUNDARY && step.pattern == LATE_PATTERN) boundary = s;
      if (!step.timed()) continue;
      if (first < 0) first = s;
      else if (behind < 0) behind = s;
    end
    if (first < 0 || behind < 0 || boundary < first || boundary > behind ||
        job.pred.steps[first].kind != SK_CAPTURE || job.pred.steps[behind].kind != SK_CAPTURE) begin
      sgi_report::fail(job.name, "the model's schedule is not CAPTURE, PATTERN 1, CAPTURE");
      return 0;
    end

    // Cycles: the second burst's last beat, and the CAPTUREs as due and as seen
    beat   = last_beat(job, range.first, range.last);
    due    = job.dispatch_cycle + T_START + job.pred.steps[first].length();
    starts = capture_from(c, job.dispatch_cycle, 64);
    begins = starts < 0 ? -1 : capture_from(c, starts + 1, 4000);
    sgi_report::check(range.bursts == 1 && beat >= 0, job.name, $sformatf(
                      "%0d bursts read the lines of the second burst, last beat %0d, expected one",
                      range.bursts, beat));
    sgi_report::check(job.dispatch_cycle > beat, job.name, $sformatf(
                      "dispatch in cycle %0d, not after the last beat %0d of lines %0d and %0d",
                      job.dispatch_cycle, beat, BURST_LINES, BURST_LINES + 1));
    sgi_report::check(starts == job.dispatch_cycle + T_START, job.name, $sformatf(
                      "first CAPTURE began in cycle %0d, expected START_STAMP + %0d = %0d", starts,
                      T_START, job.dispatch_cycle + T_START));
    sgi_report::check(begins == due, job.name, $sformatf(
                      "CAPTURE behind PATTERN %0d began in cycle %0d, %0d cycles after it was due in cycle %0d",
                      LATE_PATTERN, begins, begins - due, due));
    sgi_report::check(job.bwait_count == 0 && job.waits_seen == 0, job.name, $sformatf(
                      "BWAIT_COUNT %0d and %0d wait cycles on the pins, expected none",
                      job.bwait_count, job.waits_seen));
    sgi_report::check(job.cause() == CA_DONE && rise == 0, job.name, $sformatf(
                      "STATUS %h (cause %s), UNDERRUN_COUNT up by %0d, expected DONE",
                      job.status, cause_name(job.cause()), rise));
    sgi_report::check(job.sig == job.pred.rsp.sig, job.name, $sformatf(
                      "SIG %h, the reference model gives %h", job.sig, job.pred.rsp.sig));
    sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                      "%0d cycles off the model's schedule", job.pin_mismatches));
    if (begins != due) late_cases++;
    ok = beat >= 0 && range.bursts == 1 && job.dispatch_cycle > beat &&
        starts == job.dispatch_cycle + T_START && begins == due && job.bwait_count == 0 &&
        job.waits_seen == 0 && job.cause() == CA_DONE && rise == 0 &&
        job.sig == job.pred.rsp.sig && job.pin_mismatches == 0;
    result($sformatf(
           "%s: program %s, second burst latency %0d (+%0d), dispatch %0d, r %0d, due %0d, begin %0d, BWAIT_COUNT %0d, %s, %s",
           job.name, job.prog.name, FAST_LATENCY + extra, extra, job.dispatch_cycle, beat,
           due, begins, job.bwait_count, cause_name(job.cause()), ok ? "as expected" : "FAILED"));
    return ok;
  endfunction

  // Scan program from the generators that fits the ring and is within the decode budget with
  // the latest start. With quick set its first step runs at divide 2, and the chains of the
  // small build have four cells.
  function sgi_program fitting_program(int c, string label, bit quick, ref int rejected,
                                       output int mode);
    sgi_program prog;
    for (int attempt = 0; attempt < 200; attempt++) begin
      int         lanes = urand(1, TB_MAX_PORT_W);
      int         chains = lanes > 1 ? urand(1, lanes) : 1;
      sgi_gen_cfg cfg = random_cfg(urand(0, 2));
      sgi_budget  budget;
      if (TB_RING_LINES < 64) fresh_core(c, chains, quick ? 4 : 2, 4, 131 * c + attempt);
      else fresh_core(c, chains, 4, 16, 131 * c + attempt);
      if (chance(30)) begin
        env.agent[c].wrapper.core.add_fault(
            urand(0, env.agent[c].wrapper.core.total_bits() - 1), urand(0, 1));
      end
      // Draw the offset here, because the coverage build's solver gives only 0 and 4
      cfg.base_offset  = 4 * urand(0, 3);
      cfg.serial_scan  = lanes == 1 && chance(50);
      cfg.extra_lanes  = lanes - chains;
      cfg.wbr_access   = TB_RING_LINES >= 64 && chance(20);
      cfg.random_steps = chance(50);
      cfg.num_patterns = TB_RING_LINES < 64 ? urand(1, 2) : urand(2, 8);
      if (quick || chance(50)) cfg.divide = 2;
      if (chance(20)) cfg.bad_check_pct = 30;
      prog = scan_program(c, cfg, label);
      set_line_counts(prog);
      mode = cfg.mode;
      if (prog.num_lines() <= TB_RING_LINES && (!quick || first_divide(prog) == 2)) begin
        budget = latest_walk(prog);
        if (budget.in_budget()) return prog;
      end
      rejected++;
    end
    sgi_report::fail(label, "no program that fits the ring within the decode budget in 200 draws");
    return prog;
  endfunction

  // Instruction without run time, drawn
  function void add_untimed(sgi_program prog, bit misr);
    case (urand(0, misr ? 5 : 4))
      0: prog.select(1'(urand(0, 1)));
      1: prog.dcmp(4'(urand(0, 15)), chance(50) ? 4'(urand(0, 15)) : 4'h0);
      2: prog.mask($urandom() & low_mask(prog.cur_width));
      3: begin
        int width = urand(1, TB_MAX_PORT_W);
        prog.port(width, width > 1 || chance(50), urand(2, 4));
      end
      4: prog.prpg(chance(70) ? PRPG_TAPS : ({$urandom(), $urandom()} | 64'h1),
                   {$urandom(), $urandom()} | 64'h1);
      default: void'(prog.check({$urandom(), $urandom()}));
    endcase
  endfunction

  // Step of a few cycles, drawn
  function void add_short(sgi_program prog);
    case (urand(0, 4))
      0: prog.capture();
      1: prog.update();
      2: prog.idle(urand(1, 8));
      3: void'(prog.shift(urand(1, 4), 1, 0, 0, 1'(urand(0, 1)), $urandom()));
      default: begin
        sgi_instr instr = prog.shift(urand(1, 4), 0, 0, 0, 1'(urand(0, 1)));
        foreach (instr.stim[i]) instr.stim[i] = $urandom() & low_mask(prog.cur_width);
      end
    endcase
  endfunction

  // Program of the worked program's kind, drawn: short steps and PATTERNs with instructions
  // without run time between them, that fits the ring and is within the decode budget with
  // the latest start
  function sgi_program shape_program(string label, ref int rejected);
    sgi_program prog;
    for (int attempt = 0; attempt < 200; attempt++) begin
      int width = urand(1, TB_MAX_PORT_W);
      bit misr = chance(70);
      int index = urand(0, 100);
      prog = new(label);
      prog.base_offset = 4 * urand(0, 3);
      prog.port(width, width > 1 || chance(50), urand(2, 4));
      if (misr) prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
      repeat (urand(0, TB_RING_LINES < 64 ? 4 : 60)) add_untimed(prog, misr);
      if (chance(30)) prog.pattern(index++);
      add_short(prog);
      repeat (urand(1, 3)) begin
        prog.pattern(index++);
        repeat (urand(0, 8)) add_untimed(prog, misr);
        repeat (urand(1, 3)) add_short(prog);
      end
      if (misr && chance(50)) void'(prog.check({$urandom(), $urandom()}));
      prog.end_program();
      prog.pack();
      set_line_counts(prog);
      if (prog.num_lines() >= 2 && prog.num_lines() <= TB_RING_LINES &&
          latest_walk(prog).in_budget()) begin
        return prog;
      end
      rejected++;
    end
    sgi_report::fail(label, "no drawn program within the decode budget in 200 draws");
    return prog;
  endfunction

  // Divide of the first step that takes run time
  function int first_divide(sgi_program prog);
    sgi_decoder decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    foreach (decoder.steps[s]) if (decoder.steps[s].timed()) return decoder.steps[s].divide;
    return -1;
  endfunction

  // Line of the first word behind the first step that takes run time
  function int line_behind_first_step(sgi_program prog);
    sgi_decoder decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    foreach (decoder.steps[s]) begin
      sgi_step step = decoder.steps[s];
      int      next = step.word_index + sgi_budget_top::step_words(step);
      if (!step.timed()) continue;
      if (next >= prog.words.size()) break;
      return prog.line_of_word(next);
    end
    return prog.num_lines() - 1;
  endfunction

  task automatic test_random(bit shapes);
    sgi_job jobs[$];
    int     rejected = 0;
    int     rounds = TB_RING_LINES < 64 ? 200 : 12;
    env.watchdog_limit = 1000000;
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'(LOG_SIZE_LOG2) << 8 | 32'h1);
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (longint'(1) << LOG_SIZE_LOG2);
    sgi_report::info(name, $sformatf("%0d rounds of %0d jobs", rounds, NCH));
    for (int round = 0; round < rounds; round++) begin
      sgi_job batch[$];
      string  lates[NCH];
      string  timing;

      // Read timing of the round
      env.mem.lat_min     = urand(4, 40);
      env.mem.lat_max     = env.mem.lat_min + urand(0, 160);
      env.mem.arready_pct = urand(50, 100);
      env.mem.rgap_pct    = urand(0, 10);
      timing = $sformatf("latency %0d to %0d, ARREADY %0d%%, R gaps %0d%%", env.mem.lat_min,
                         env.mem.lat_max, env.mem.arready_pct, env.mem.rgap_pct);
      for (int c = 0; c < NCH; c++) begin
        string      label = $sformatf("r%0d_ch%0d", round, c);
        int         mode = RES_CORE_MODE;
        sgi_program prog;
        sgi_job     job;
        int         target;
        int         lines_in = urand(0, 255);
        bit         aimed = chance(75);
        if (shapes) begin
          fresh_core(c, urand(1, TB_MAX_PORT_W), 2, 6, 131 * c + round);
          prog = shape_program(label, rejected);
        end else prog = fitting_program(c, label, aimed, rejected, mode);

        // Aim three jobs in four at a release due soon after the last commit: the line behind
        // the first step comes late, so that the interpreter waits there at the front of its
        // lines with a PATTERN still to decode, and the handshakes are short. A 4 KB boundary
        // in front of the late line makes it start a burst, for the aimed jobs and for half of
        // the others.
        target = aimed ? line_behind_first_step(prog) : urand(1, prog.num_lines() - 1);
        if (aimed || chance(50)) lines_in = target % BURST_LINES == 0 ? 0 : 256 - target;
        job = new_job(label, c, prog, 40'h38_0000_0000 + 40'(round) * 40'h100_0000 +
                      40'(c) * 40'h10_0000 + 40'(lines_in * 16), mode);
        job.start_level = urand(1, TB_START_LEVEL_MAX);
        job.cause_en = tb_cause_vec_t'(urand(0, 'hFFFF));
        job.waits_judged_by_test = 1;

        // PRM handshakes
        env.agent[c].quiesce.rise_min = aimed ? urand(1, 40) : urand(1, 200);
        env.agent[c].quiesce.rise_max = env.agent[c].quiesce.rise_min;
        env.agent[c].isolate.rise_min = urand(1, 8);
        env.agent[c].isolate.rise_max = env.agent[c].isolate.rise_min;

        // Delay one or two bursts by up to a few hundred cycles, or for an aimed job the
        // target line alone, past every other line and the handshakes
        lates[c] = "";
        repeat (aimed ? 1 : urand(1, 2)) begin
          int line = lates[c] == "" ? target : urand(0, prog.num_lines() - 1);
          int delay = env.mem.lat_min + urand(0, 300);
          if (aimed) begin
            delay = env.agent[c].quiesce.rise_min + 20;
            if (delay < env.mem.lat_max) delay = env.mem.lat_max;
            delay += urand(1, 100);
          end
          void'(env.mem.add_late_range(job.base[39:4] + 36'(line), job.base[39:4] + 36'(line),
                                       delay));
          lates[c] = {lates[c], $sformatf(" line %0d at %0d", line, delay)};
        end
        sgi_report::info(label, $sformatf(
                         "mode %0d, %0d lines, %s, base %h, START_LEVEL %0d, quiesce %0d, isolate %0d, %s, late:%s",
                         mode, prog.num_lines(), aimed ? "aimed" : "not aimed", job.base, job.start_level,
                         env.agent[c].quiesce.rise_min, env.agent[c].isolate.rise_min, timing,
                         lates[c]));
        batch.push_back(job);
      end
      foreach (batch[i]) env.start_job(batch[i]);
      finish_jobs(batch, 200000);
      foreach (batch[i]) begin
        if (check_random(batch[i], lates[batch[i].channel], timing)) clean++;
        jobs.push_back(batch[i]);
      end
    end
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, 0, 1);
    result($sformatf(
           "%0d of %0d jobs as expected, %0d waited at a boundary, %0d with every line in time and no wait expected, %0d with a line that may have come late (%0d wait cycles), %0d read their last line after the PRM handshakes, %0d programs drawn again",
           clean, jobs.size(), late_cases, in_time_jobs, late_lines_jobs, late_lines_waits,
           fill_last, rejected));
    require(env.jobs_checked == jobs.size(), "every job checked");
    require(in_time_jobs >= jobs.size() / 4, "a quarter of the jobs with every line in time");
    require(fill_last > 0, "a job whose first fill ended after its PRM handshakes");
  endtask

  function bit check_random(sgi_job job, string lates, string timing);
    int        c = job.channel;
    int        rise = int'(job.underrun_count) - env.underrun_expected[c];
    bit [35:0] first_line = job.base[39:4];
    bit [35:0] last_line = first_line + 36'(job.pred.num_lines - 1);
    int        lines = lines_read(job, first_line, last_line);
    longint    beat = last_beat(job, first_line, last_line);
    longint    due = -1;
    longint    begins = -1;
    longint    cursor = job.first_step_cycle;
    bit        started = 0;
    bit        boundary = 0;
    bit        ok;
    bit        in_time;
    string     late;
    foreach (job.pred.steps[s]) begin
      if (!job.pred.steps[s].timed()) continue;
      if (job.pred.steps[s].kind != SK_IDLE) check_start_timing(job);
      break;
    end
    in_time = lines_in_time(job, late);
    require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
    env.underrun_expected[c] = int'(job.underrun_count);

    // The step behind the first PATTERN after the first step, as due and as replayed
    foreach (job.pred.steps[s]) begin
      sgi_step step = job.pred.steps[s];
      if (step.kind == SK_BOUNDARY && started) boundary = 1;
      if (!step.timed()) continue;
      if (boundary) begin
        due = cursor;
        begins = step.begin_cycle;
        break;
      end
      cursor += step.length();
      started = 1;
    end

    // The whole program committed before dispatch, with the fill ending after the handshakes
    sgi_report::check(job.pred.num_lines <= TB_RING_LINES, job.name, "program longer than the ring");
    sgi_report::check(lines == job.pred.num_lines && beat >= 0 && beat < job.dispatch_cycle,
                      job.name, $sformatf(
                      "%0d of %0d lines read, last beat %0d, dispatch %0d", lines,
                      job.pred.num_lines, beat, job.dispatch_cycle));
    if (beat > env.agent[c].isolate.last_ack_cycle) fill_last++;

    // Outcome and pins
    sgi_report::check(job.cause() == CA_DONE && rise == 0, job.name, $sformatf(
                      "STATUS %h (cause %s), UNDERRUN_COUNT up by %0d, expected DONE",
                      job.status, cause_name(job.cause()), rise));
    // No wait where every line was in the interpreter in time for the account; elsewhere a
    // wait is allowed, and only the outcome and the pins are judged
    sgi_report::check(job.bwait_count == 32'(job.waits_seen), job.name, $sformatf(
                      "BWAIT_COUNT %0d and %0d wait cycles on the pins", job.bwait_count,
                      job.waits_seen));
    if (in_time) begin
      sgi_report::check(job.bwait_count == 0 && job.waits_seen == 0, job.name, $sformatf(
                        "BWAIT_COUNT %0d and %0d wait cycles on the pins, expected none",
                        job.bwait_count, job.waits_seen));
      sgi_report::check(due >= 0 && begins == due, job.name, $sformatf(
                        "step behind the first PATTERN began in cycle %0d, due in %0d", begins,
                        due));
      in_time_jobs++;
    end else begin
      late_lines_jobs++;
      late_lines_waits += int'(job.bwait_count);
    end
    sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                      "%0d cycles off the model's schedule", job.pin_mismatches));
    if (job.bwait_count != 0 || job.waits_seen != 0) late_cases++;
    ok = job.cause() == CA_DONE && rise == 0 && job.bwait_count == 32'(job.waits_seen) &&
        job.pin_mismatches == 0 && lines == job.pred.num_lines && beat < job.dispatch_cycle &&
        (!in_time || (job.bwait_count == 0 && due >= 0 && begins == due));
    result($sformatf(
           "%s: program %0d lines mode %0d, %s, late:%s, dispatch %0d, r %0d, due %0d, begin %0d, BWAIT_COUNT %0d, lines %s, %s, %s",
           job.name, job.pred.num_lines, job.mode, timing, lates, job.dispatch_cycle,
           beat, due, begins, job.bwait_count, in_time ? "in time" : {"late (", late, ")"},
           cause_name(job.cause()), ok ? "as expected" : "FAILED"));
    return ok;
  endfunction
endclass
