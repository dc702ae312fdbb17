// Random programs whose decode runs far ahead of the dispatch

class sgi_test_fill_random extends sgi_test_boundary_refill;
  localparam bit [39:0] FILL_LOG_BASE = 40'h0300_0000;
  localparam int ROUNDS = TB_RING_LINES < 64 ? 8 : 3;
  localparam int MAX_JOBS = NCH < 5 ? NCH : 5;

  // Words of a pattern under START_LEVEL, with one line spare for the padding
  localparam int PATTERN_WORDS = 4 * (TB_START_LEVEL_MAX - 1);
  // Most untimed words in front of the generated program
  localparam int PROLOGUE_WORDS = TB_RING_LINES < 64 ? 320 : 768;
  // Longest acknowledge delay of a queued job, about the time that its decode runs ahead
  localparam int LONG_ACK = TB_RING_LINES < 64 ? 300 : 1500;
  // Fast memory: the reserve's bursts then bring lines faster than the decode takes them
  localparam int FAST_LATENCY = TB_RING_LINES < 64 ? 3 : 30;
  localparam int FAST_ARREADY = TB_RING_LINES < 64 ? 90 : 70;
  localparam int LONG_TIMED_ACK = TB_RING_LINES < 64 ? 300 : 600;

  int       untimed_words;
  // PATTERNs and words of the untimed run in front of the generated program
  sgi_instr long_patterns[$];
  int       prologue_words;
  int       timed_jobs;
  int       queued_jobs;
  int       armed_polls;
  int       armed_reads;
  int       shared_jobs;
  int       poll_round = -1;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "fill_random": test_random_fill();
      default: super.body();
    endcase
  endtask

  // State that the untimed instructions in front of an instruction have set
  function void state_at(sgi_program prog, int index, output bit [23:0] port, output bit sel,
                         output bit [31:0] mask, output bit [23:0] dcmp);
    port = 24'h100;
    sel  = 0;
    mask = 0;
    dcmp = 0;
    for (int i = 0; i < index; i++) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() != 0) continue;
      case (instr.opcode)
        OPC_PORT: port = instr.operand;
        OPC_SELECT: sel = instr.operand[0];
        OPC_MASK: mask = instr.ext[0];
        OPC_DCMP: dcmp = instr.operand;
        default: ;
      endcase
    end
  endfunction

  // Untimed instructions that set again what is already set, so that the responses and the
  // signatures of the generated program stay as they are. Returns the decode cycles.
  function int untimed_run(sgi_program prog, int index, int words, bit masks,
                           ref sgi_instr run[$]);
    bit [23:0] port;
    bit        sel;
    bit [31:0] mask;
    bit [23:0] dcmp;
    int        used = 0;
    state_at(prog, index, port, sel, mask, dcmp);
    while (used < words) begin
      int kind = urand(0, masks ? 9 : 8);
      if (kind == 9 && used + 2 > words) kind = 0;
      case (kind)
        0, 1, 2, 3: prog.select(sel);
        4, 5, 6: prog.port(int'(port[4:0]) + 1, port[5], int'(port[11:8]) + 1);
        9: prog.mask(mask);
        default: prog.dcmp(dcmp[3:0], dcmp[11:8]);
      endcase
      run.push_back(prog.instrs.pop_back());
      used += kind == 9 ? 2 : 1;
    end
    untimed_words += used;
    return run.size();
  endfunction

  function void insert_all(sgi_program prog, int index, sgi_instr run[$]);
    for (int i = run.size() - 1; i >= 0; i--) prog.instrs.insert(index, run[i]);
  endfunction

  // An IDLE that pays for the decode of the untimed instructions behind it
  function sgi_instr idle_for(sgi_program prog, int decode_cycles);
    prog.idle(decode_cycles + urand(12, 200));
    return prog.instrs.pop_back();
  endfunction

  // An IDLE and a run of PATTERNs with untimed instructions between them, in front of the
  // first generated PATTERN, so that the decode crosses many lines for each entry of its step
  // queue. The IDLE pays for the decode of the run. No step lies inside the run, so a line
  // that comes late holds the step behind the run at its boundary and never underruns, and
  // these PATTERNs can span more lines than START_LEVEL. The run holds no MASK, which decodes
  // two words in a cycle, so that the decode takes the lines no faster than a fast memory
  // brings them and the first fill completes while the decode still runs.
  function void add_prologue(sgi_program prog, int words, int patterns);
    sgi_instr run[$];
    int       index = 0;
    int       cycles = 0;
    while (index < prog.instrs.size() && (prog.instrs[index].raw.size() != 0 ||
                                          prog.instrs[index].opcode != OPC_PATTERN)) begin
      index++;
    end
    for (int n = 0; n < patterns; n++) begin
      int share = n < patterns - 1 ? urand(1, words - (patterns - 1 - n)) : words;
      prog.pattern(urand(0, 'hFFFF));
      run.push_back(prog.instrs.pop_back());
      long_patterns.push_back(run[$]);
      cycles = untimed_run(prog, index, share, 0, run);
      words -= share;
    end
    run.push_front(idle_for(prog, cycles));
    insert_all(prog, index, run);
  endfunction

  // Every PATTERN with a step inside its lines fits under START_LEVEL
  function int widest_pattern(sgi_program prog);
    int widest = 1;
    foreach (prog.instrs[i]) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() != 0 || instr.opcode != OPC_PATTERN || instr inside {long_patterns})
        continue;
      if (int'(instr.ext[0]) > widest) widest = int'(instr.ext[0]);
    end
    return widest;
  endfunction

  // Untimed runs at the start of some of the generated patterns, as far as START_LEVEL allows
  function void widen_patterns(sgi_program prog, int percent);
    prog.pack();
    for (int i = 0; i < prog.instrs.size(); i++) begin
      sgi_instr instr = prog.instrs[i];
      sgi_instr run[$];
      int       room;
      if (instr.raw.size() != 0 || instr.opcode != OPC_PATTERN || instr inside {long_patterns} ||
          !chance(percent)) begin
        continue;
      end
      room = PATTERN_WORDS - 4 * int'(instr.ext[0]) - 4;
      if (room < 4) continue;
      void'(untimed_run(prog, i + 1, urand(2, room - 1), 1, run));
      run.insert(0, idle_for(prog, run.size()));
      insert_all(prog, i + 1, run);
      i += run.size();
    end
  endfunction

  // Program longer than the ring, within the decode budget with every pattern under START_LEVEL
  function sgi_program fill_program(int c, string prog_name, output int mode);
    sgi_program prog;
    int         rejected = 0;
    for (int attempt = 0; attempt < 40; attempt++) begin
      int            lanes = urand(1, TB_MAX_PORT_W < 8 ? TB_MAX_PORT_W : 8);
      int            chains = lanes > 1 ? urand(1, lanes) : 1;
      sgi_gen_cfg    cfg = random_cfg(urand(0, 2));
      sgi_budget_top budget;
      if (TB_RING_LINES < 64) fresh_core(c, chains, 2, 4, 89 * c + attempt);
      else fresh_core(c, chains, 4, 12, 89 * c + attempt);
      if (chance(25)) begin
        env.agent[c].wrapper.core.add_fault(
            urand(0, env.agent[c].wrapper.core.total_bits() - 1), urand(0, 1));
      end
      cfg.serial_scan = lanes == 1 && chance(50);
      cfg.extra_lanes = lanes - chains;
      cfg.wbr_access = chance(20);
      cfg.random_steps = chance(60);
      cfg.num_patterns = urand(2, 5);
      cfg.dcmp_pct = chance(50) ? 40 : 0;
      if (chance(20)) cfg.bad_check_pct = 30;
      prog = scan_program(c, cfg, prog_name);
      long_patterns.delete();
      prologue_words = urand(PROLOGUE_WORDS / 2, PROLOGUE_WORDS);
      add_prologue(prog, prologue_words, urand(1, 4));
      widen_patterns(prog, 50);
      pad_patterns(prog);
      budget = sgi_budget_top::of_program(prog);
      mode = cfg.mode;
      if (prog.num_lines() > TB_RING_LINES + BURST_LINES &&
          widest_pattern(prog) <= TB_START_LEVEL_MAX &&
          budget.budget.in_budget()) begin
        return prog;
      end
      rejected++;
    end
    sgi_report::fail(prog_name, $sformatf("no program within the budget in %0d draws", rejected));
    return prog;
  endfunction

  // Read STATUS of the armed timed jobs of a round until each has dispatched, so that ARMED
  // is seen
  task automatic poll_armed(sgi_job jobs[$], int round);
    while (poll_round == round) begin
      foreach (jobs[i]) begin
        int state;
        if (!jobs[i].timed || jobs[i].start_cycle < 0 ||
            env.timer_of(now_cycle()) > longint'(jobs[i].start_time)) begin
          continue;
        end
        env.chan_state(jobs[i].channel, state);
        armed_polls++;
        if (state == ST_ARMED) armed_reads++;
      end
      env.wait_cycles(urand(4, 40));
    end
  endtask

  task automatic test_random_fill();
    sgi_job jobs[$];
    env.watchdog_limit = 600000;
    env.wr(A_LOG_BASE_LO, FILL_LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'(LOG_SIZE_LOG2) << 8 | 32'h1);
    env.mem.ring_base  = FILL_LOG_BASE;
    env.mem.ring_bytes = 16 * (longint'(1) << LOG_SIZE_LOG2);
    for (int round = 0; round < ROUNDS; round++) begin
      sgi_job batch[$];
      int     channels[$];
      int     count = urand(2, MAX_JOBS);
      int     lead = urand(1800, 3500);
      longint bursts = 0;
      longint fill_bound;
      bit     fast = round % 2 == 0;
      bit     share = !fast && chance(50);

      // Memory timing of the round. A fast memory fills the ring while the decode still has
      // untimed words ahead, so the first fill completes long before the dispatch.
      if (fast) begin
        env.mem.lat_min = urand(2, FAST_LATENCY);
        env.mem.lat_max = env.mem.lat_min + urand(0, FAST_LATENCY);
        env.mem.arready_pct = urand(FAST_ARREADY, 100);
        env.mem.rgap_pct = urand(0, 3);
      end else begin
        env.mem.lat_min = urand(40, 150);
        env.mem.lat_max = env.mem.lat_min + urand(0, 250);
        env.mem.arready_pct = urand(40, 100);
        env.mem.rgap_pct = urand(0, 15);
      end
      env.mem.interleave_pct = urand(0, 80);
      for (int c = 0; c < NCH; c++) channels.push_back(c);
      channels.shuffle();

      // Programs and acknowledge delays. In some slow rounds the second job runs the first
      // job's image at its address, with a copy of its wrapper, so that the reads of two
      // channels share their lines.
      for (int n = 0; n < count; n++) begin
        int         c = channels[n];
        string      label = $sformatf("r%0d_ch%0d", round, c);
        int         mode;
        sgi_program prog;
        sgi_job     job;
        int         quiesce;
        int         isolate;
        if (n == 1 && share) begin
          sgi_job leader = batch[0];
          env.agent[c].wrapper = env.agent[leader.channel].wrapper.clone();
          job = new_job(label, c, leader.prog, leader.base, leader.mode);
          job.start_level = leader.start_level;
          label = {label, " (image of ", leader.name, ")"};
          shared_jobs++;
        end else begin
          prog = fill_program(c, label, mode);
          job = new_job(label, c, prog, 40'h31_0000_0000 + 40'(round) * 40'h100_0000 +
                        40'(c) * 40'h10_0000 + 40'(urand(0, 255) * 16), mode);
          job.start_level = urand(widest_pattern(prog), TB_START_LEVEL_MAX);
        end
        job.cause_en = tb_cause_vec_t'(urand(0, 'hFFFF));
        // A fast round has mostly timed jobs with quick acknowledges, which enter ARMED while
        // the decode still runs
        job.timed = chance(fast ? 70 : 30);
        if (job.timed) begin
          quiesce = chance(fast ? 10 : 30) ? urand(40, LONG_TIMED_ACK) : urand(1, 40);
          isolate = chance(fast ? 10 : 30) ? urand(40, LONG_TIMED_ACK) : urand(1, 40);
          timed_jobs++;
        end else begin
          // Mostly while the decode still runs through the untimed words, at about a word a
          // cycle, sometimes long after
          quiesce = chance(70) ? urand(prologue_words / 4, prologue_words) : urand(1, LONG_ACK);
          isolate = chance(30) ? urand(LONG_ACK / 20, LONG_ACK / 2) : urand(1, 20);
          queued_jobs++;
        end
        env.agent[c].quiesce.rise_plan.push_back(quiesce);
        env.agent[c].isolate.rise_plan.push_back(isolate);
        bursts += (job.prog.num_lines() + BURST_LINES - 1) / BURST_LINES;
        sgi_report::info(label, $sformatf(
                         "%s, mode %0d, %0d lines, START_LEVEL %0d, acknowledges after %0d and %0d",
                         job.timed ? "timed" : "queued", job.mode, job.prog.num_lines(),
                         job.start_level,
                         quiesce, isolate));
        batch.push_back(job);
      end

      // PREP lasts until the decode stops, when the memory is slower than the decode, so the
      // lead covers every burst of the round through the reserve at this latency, and leaves a
      // while in ARMED
      fill_bound = bursts * (env.mem.lat_max + BURST_LINES + 16) * 100 / env.mem.arready_pct /
          sgi_pkg::FILL_SLOTS;
      if (lead < fill_bound + 2 * LONG_TIMED_ACK + 800) lead = fill_bound + 2 * LONG_TIMED_ACK + 800;
      env.wr(A_PREP_LEAD, 32'(lead));
      foreach (batch[i]) if (batch[i].timed) batch[i].start_in = lead + urand(0, 400);
      sgi_report::info(name, $sformatf(
                       "round %0d: %0d jobs, read latency %0d to %0d, ARREADY %0d%%, PREP_LEAD %0d",
                       round, count, env.mem.lat_min, env.mem.lat_max, env.mem.arready_pct, lead));

      // Watch the timed jobs while they wait, and start the round at random gaps
      poll_round = round;
      fork
        poll_armed(batch, round);
      join_none
      foreach (batch[i]) begin
        if (batch[i].timed) env.arm_timed(batch[i]);
        else env.start_job(batch[i]);
        env.wait_cycles(urand(0, 600));
      end
      finish_jobs(batch, 400000);
      poll_round = -1;
      foreach (batch[i]) begin
        sgi_job job = batch[i];
        require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
        if (job.timed) begin
          sgi_report::check(job.start_stamp == job.start_time, job.name, $sformatf(
                            "START_STAMP %0d, START_TIME %0d", job.start_stamp, job.start_time));
        end
        result($sformatf("%s: %s, %0d lines, %0d boundaries, %0d wait cycles, %s",
                         job.name, job.timed ? "timed" : "queued", job.pred.num_lines,
                         job.boundary_count, job.waits_seen, cause_name(job.cause())));
        jobs.push_back(job);
      end
      env.wait_cycles(50);
    end
    env.check_log(jobs, FILL_LOG_BASE, LOG_SIZE_LOG2, 0, 1);
    result($sformatf("%0d jobs (%0d timed, %0d queued, %0d on another job's image), %0d untimed words added, %0d STATUS reads of timed jobs, %0d in ARMED",
                     jobs.size(), timed_jobs, queued_jobs, shared_jobs, untimed_words,
                     armed_polls, armed_reads));
    require(env.jobs_checked == jobs.size(), "every job checked");
    require(timed_jobs > 0 && queued_jobs > 0, "timed and queued jobs");
    require(armed_reads > 0, "a timed job seen in ARMED");
  endtask
endclass
