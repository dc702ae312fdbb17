// Consecutive pattern boundaries

// One program of the lone boundary sweep
class sgi_lone_shape;
  int    drain;
  int    lead;
  int    lead_kind;
  int    runs     [$];
  int    gap;
  int    gap_kind;
  int    offset;
  string label;

  function new(int drain, int lead, int lead_kind, int runs[$], int gap, int gap_kind,
               int offset);
    this.drain     = drain;
    this.lead      = lead;
    this.lead_kind = lead_kind;
    this.runs      = runs;
    this.gap       = gap;
    this.gap_kind  = gap_kind;
    this.offset    = offset;
    label = $sformatf("drain %0d, lead %0d x kind %0d, runs %s, gap %0d x kind %0d, offset %0d",
                      drain, lead, lead_kind, runs_text(), gap, gap_kind, offset);
  endfunction

  // Eight runs of two with a one-cycle SHIFT after each, the shapes of lone_long
  function bit past_record_lead();
    int smallest[$] = runs.min();
    return runs.size() == 8 && smallest[0] == 2 && gap == 1 && gap_kind == 2;
  endfunction

  function string runs_text();
    string text = "";
    foreach (runs[r]) text = {text, $sformatf("%0d", runs[r])};
    return text;
  endfunction
endclass

class sgi_test_boundary extends sgi_test_base;
  localparam int RUN_LENGTHS[3] = '{2, 3, 8};
  localparam bit [39:0] LOG_BASE = 40'h0300_0000;
  localparam int LOG_SIZE_LOG2 = 10;

  // Index of the last PATTERN of each run, per job
  int run_last_index[string][$];
  // Runs placed exactly at the decode budget's limit, and runs placed past it
  int runs_at_limit;
  int runs_past_limit;
  // Jobs whose waits depend on when the decode behind the first timed step started, and the
  // jobs among them whose waits differed from those of the latest start
  int open_jobs;
  int early_jobs;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "boundary_runs": test_boundary_runs();
      "lone_bounds": test_lone_bounds(0);
      "lone_long": test_lone_bounds(1);
      "boundary_late_pattern": test_late_pattern();
      "boundary_record_edge": test_record_edge();
      "boundary_run_gaps": test_run_gaps();
      "long_runs": test_long_runs();
      default: super.body();
    endcase
  endtask

  function string lead_name(int lead);
    case (lead)
      0: return "idle1";
      1: return "capture_d2";
      default: return "shift1";
    endcase
  endfunction

  function string mode_name(int mode);
    case (mode)
      RES_CORE_MODE: return "core";
      RES_PATTERN_MODE: return "pattern";
      default: return "bit";
    endcase
  endfunction

  // Fresh wrapper with short chains, so that the whole program fits in the ring
  function void fresh_core(int c, int chains, int length);
    sgi_core_behav    core = new(c * 5 + 3);
    sgi_wrapper_model wrapper;
    int               lengths[$];
    repeat (chains) lengths.push_back(length + urand(0, 2));
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("runs%0d", c), core, 4, 8);
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    env.agent[c].wrapper = wrapper;
  endfunction

  // Put count SELECT 0 words, which change nothing on the pins, in front of a run's first PATTERN
  function void set_padding(sgi_program prog, sgi_instr first_pattern, ref sgi_instr pads[$],
                            input int count);
    foreach (pads[k]) begin
      foreach (prog.instrs[i]) begin
        if (prog.instrs[i] == pads[k]) begin
          prog.instrs.delete(i);
          break;
        end
      end
    end
    pads.delete();
    repeat (count) begin
      int       at = 0;
      sgi_instr pad;
      foreach (prog.instrs[i]) if (prog.instrs[i] == first_pattern) at = i;
      prog.select(0);
      pad = prog.instrs.pop_back();
      prog.instrs.insert(at, pad);
      pads.push_back(pad);
    end
    prog.pack();
  endfunction

  // Pad the decode of each run against the decode budget: well inside it, exactly at its
  // limit, or a few cycles past it, so that the run waits at its boundary
  function void pad_runs(sgi_program prog, sgi_instr firsts[$], int job_number, string prog_name);
    foreach (firsts[r]) begin
      sgi_instr      pads[$];
      int            pattern = 10 * (r + 1) + 1;
      int            target = (job_number + r) % 3;
      int            limit = -1;
      int            count;
      sgi_budget_top budget;

      // Find the most padding that keeps the run from waiting
      for (int k = 0; k <= 80; k++) begin
        set_padding(prog, firsts[r], pads, k);
        budget = sgi_budget_top::of_program(prog);
        if (budget.wait_at_pattern(pattern) > 0) break;
        limit = k;
      end
      case (target)
        0: count = limit - int'(urand(2, 6));
        1: count = limit;
        default: count = limit + int'(urand(1, 3));
      endcase
      if (count < 0) count = 0;
      set_padding(prog, firsts[r], pads, count);
      budget = sgi_budget_top::of_program(prog);
      if (limit >= 0 && count == limit) runs_at_limit++;
      if (count > limit) runs_past_limit++;
      sgi_report::info(prog_name, $sformatf(
                       "run %0d: %0d words of padding, %0d at the limit, %0d wait cycles",
                       r,
                       count,
                       limit,
                       budget.wait_at_pattern(pattern)
                       ));
    end
  endfunction

  // Runs of 2, 3 and 8 PATTERNs, each behind three one-cycle steps of one kind
  function sgi_program runs_program(int c, int mode, int lead, int job_number, string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(mode);
    sgi_scan_gen      gen;
    sgi_instr         unloads[$];
    sgi_instr         checks[$];
    sgi_instr         firsts[$];
    sgi_program       prog;
    int               depth = wrapper.core.max_len();
    int               index = 0;
    cfg.base_offset = 4 * urand(1, 3);
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.set_port(wrapper.core.num_chains(), 1, 2);
    foreach (RUN_LENGTHS[r]) begin
      index = 10 * (r + 1);
      gen.prog.pattern(index);
      void'(gen.add_shift(depth, 0, 0, 0, 0));

      // Capture at speed, in a window that also pays for decoding the run
      gen.prog.atspeed(urand(1, 4), 0, 8'(urand(0, 255)), 32);

      // Lead in with three steps of one cycle or one WRCK period at divide 2
      repeat (3) begin
        case (lead)
          0: gen.prog.idle(1);
          1: gen.prog.capture();
          default: begin
            sgi_instr instr = gen.prog.shift(1, 0, 0, 0, 0);
            instr.stim[0] = $urandom() & low_mask(gen.width);
          end
        endcase
      end

      // Add the run, then unload the pattern that follows it
      for (int k = 0; k < RUN_LENGTHS[r]; k++) begin
        gen.prog.pattern(++index);
        if (k == 0) firsts.push_back(gen.prog.instrs[$]);
      end
      unloads.push_back(gen.add_shift(depth, 1, mode == RES_BIT_MODE, 0, 1, $urandom()));
      if (mode == RES_PATTERN_MODE) checks.push_back(gen.prog.check());
      run_last_index[prog_name].push_back(index);
    end
    if (mode != RES_PATTERN_MODE) void'(gen.prog.check());
    prog = gen.finish_program();

    // Corrupt expected data and signatures in the patterns after the runs
    if (mode == RES_BIT_MODE) begin
      foreach (unloads[u]) begin
        sgi_instr instr = unloads[u];
        instr.expv[0] ^= 32'h1 << urand(0, instr.width - 1);
        instr.expv[instr.count-1] ^= 32'h1 << urand(0, instr.width - 1);
      end
    end
    foreach (checks[k]) checks[k].ext[0] ^= 32'h1 << urand(0, 31);
    pad_runs(prog, firsts, job_number, prog_name);
    return prog;
  endfunction

  task automatic test_boundary_runs();
    sgi_job jobs[$];
    int     c = 0;
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'(LOG_SIZE_LOG2) << 8 | 32'h1);
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (longint'(1) << LOG_SIZE_LOG2);

    // Build one job per resolution and lead-in kind
    for (int mode = RES_CORE_MODE; mode <= RES_BIT_MODE; mode++) begin
      for (int lead = 0; lead < 3; lead++) begin
        string      job_name = $sformatf("%s_%s", mode_name(mode), lead_name(lead));
        sgi_program prog;
        sgi_job     job;
        fresh_core(c, urand(3, 8), urand(6, 10));
        prog = runs_program(c, mode, lead, c, job_name);
        job = new_job(job_name, c, prog, 40'h50_0000_0000 + 40'(c) * 40'h10_0000, mode);
        job.cause_en = 16'hFFFF;
        sgi_report::info(name, $sformatf(
                         "%s on channel %0d: %0d lines, base offset %0d",
                         job_name,
                         c,
                         prog.num_lines(),
                         prog.base_offset
                         ));
        jobs.push_back(job);
        c++;
      end
    end
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, 100000);
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, 0, 1);

    // Check the boundaries, waits and fail records of each job
    foreach (jobs[i]) begin
      sgi_job        job = jobs[i];
      int            patterns = 0;
      int            last_of_run[$] = run_last_index[job.name];
      sgi_budget_top budget = env.replayer.plan_of(job);
      int            least;
      int            most;
      check_start_timing(job);
      require(budget != null, $sformatf("%s: held to the decode budget", job.name));
      if (budget == null) continue;
      least = budget.least_total();
      most  = budget.most_total();
      if (budget.open()) begin
        open_jobs++;
        if (job.waits_seen != budget.total_wait) early_jobs++;
      end
      require(job.pred.num_lines <= TB_RING_LINES, $sformatf(
              "%s: whole program in the ring", job.name));
      require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
      foreach (job.pred.steps[s]) begin
        int run = 0;
        if (job.pred.steps[s].kind != SK_BOUNDARY) continue;
        patterns++;
        if (s > 0 && job.pred.steps[s-1].kind == SK_BOUNDARY) continue;

        // Print the cycle each run is due in, for the wait cases
        for (int j = s; j < job.pred.steps.size() && job.pred.steps[j].kind == SK_BOUNDARY; j++)
          run++;
        if (run > 1) begin
          longint due = job.first_step_cycle;
          for (int j = 0; j < s; j++) if (job.pred.steps[j].timed()) due += job.pred.steps[j].length();
          sgi_report::info(job.name, $sformatf(
                           "run of %0d PATTERNs from pattern %0d due in cycle %0d (START_STAMP + %0d) without waits",
                           run,
                           job.pred.steps[s].pattern,
                           due,
                           due - job.dispatch_cycle
                           ));
        end
      end
      sgi_report::check(!budget.budget.underrun, job.name, "the decode budget gives an UNDERRUN");
      sgi_report::check(job.cause() == CA_DONE, job.name, "job did not end DONE");
      sgi_report::check(job.boundary_count == patterns, job.name, $sformatf(
                        "%0d boundaries replayed, program has %0d", job.boundary_count, patterns));
      sgi_report::check(job.bwait_count >= 32'(least) && job.bwait_count <= 32'(most), job.name,
                        $sformatf("BWAIT_COUNT %0d, the decode budget gives %0d to %0d",
                                  job.bwait_count, least, most));
      sgi_report::check(job.waits_seen >= least && job.waits_seen <= most, job.name, $sformatf(
                        "%0d boundary wait cycles on the pins, the decode budget gives %0d to %0d",
                        job.waits_seen,
                        least,
                        most
                        ));
      sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                        "%0d cycles off the model's schedule", job.pin_mismatches));

      // Check that every run left records with the index of its last PATTERN
      if (job.mode != RES_CORE_MODE) begin
        foreach (last_of_run[r]) begin
          int carried = 0;
          foreach (job.pred.rsp.records[k]) begin
            if (int'(job.pred.rsp.records[k][23:0]) == last_of_run[r]) carried++;
          end
          sgi_report::check(carried > 0, job.name, $sformatf(
                            "no fail record predicted for pattern %0d after a run", last_of_run[r]));
        end
        foreach (job.pred.rsp.records[k]) begin
          sgi_report::check(int'(job.pred.rsp.records[k][23:0]) inside {last_of_run}, job.name,
                            $sformatf("record %0d names pattern %0d, not the last of a run", k,
                                      job.pred.rsp.records[k][23:0]));
        end
        sgi_report::check(job.logged == job.pred.rsp.records.size(), job.name, $sformatf(
                          "%0d of %0d records logged", job.logged, job.pred.rsp.records.size()));
      end
      result($sformatf(
             "%s: %0d boundaries, %0d wait cycles at %0d of them, BWAIT_COUNT %0d, %0d records logged",
             job.name,
             patterns,
             job.waits_seen,
             budget.waiting_boundaries,
             job.bwait_count,
             job.logged
             ));
    end
    result($sformatf("%0d runs at the decode budget's limit, %0d past it; %s", runs_at_limit,
                     runs_past_limit, open_text()));
    require(runs_at_limit > 0, "a run exactly at the decode budget's limit");
    require(runs_past_limit > 0, "a run past the decode budget's limit");
    require(env.jobs_checked == 9, "nine jobs checked");
  endtask

  // One-cycle step at divide 2: IDLE 1, CAPTURE or a SHIFT of one cycle
  function void lone_short(sgi_program prog, int kind);
    case (kind)
      0: prog.idle(1);
      1: prog.capture();
      default: begin
        sgi_instr instr = prog.shift(1, 0, 0, 0, 1);
        instr.stim[0] = $urandom() & low_mask(prog.cur_width);
      end
    endcase
  endfunction

  // SHIFT of the given cycles with streamed stimulus, or an IDLE for a negative length
  function void lone_drain(sgi_program prog, int length);
    sgi_instr instr;
    if (length < 0) begin
      prog.idle(-length);
      return;
    end
    instr = prog.shift(length, 0, 0, 0, 1);
    foreach (instr.stim[i]) instr.stim[i] = $urandom() & low_mask(prog.cur_width);
  endfunction

  // Parallel scan of 32 lanes at divide 2 that drains the step queue with one long step,
  // then reaches runs of one or two PATTERNs through one-cycle steps
  function sgi_program lone_program(int c, sgi_lone_shape shape, string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    int               index = 10;
    cfg.base_offset = shape.offset;
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);

    // Pay for decoding the port change ahead of the first PATTERN
    gen.prog.idle(8);
    gen.set_port(32, 1, 2);
    gen.prog.pattern(1);
    if (shape.drain != 0) lone_drain(gen.prog, shape.drain);
    for (int k = 0; k < shape.lead; k++) lone_short(gen.prog, shape.lead_kind);

    // Add the runs, each followed by its gap
    foreach (shape.runs[r]) begin
      for (int p = 0; p < shape.runs[r]; p++) gen.prog.pattern(index + p);
      for (int k = 0; k < shape.gap; k++) lone_short(gen.prog, (shape.gap_kind + k) % 3);
      index += 10;
    end
    gen.prog.idle(1);
    gen.prog.capture();
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // A SHIFT of 24 fill cycles, then SELECT 0 words that put the decode of a PATTERN lead
  // cycles before the SHIFT ends, then one step right behind the PATTERN: IDLE 1, CAPTURE or
  // a fill SHIFT of four cycles
  function sgi_program late_pattern_program(int c, int divide, int lead, int kind,
                                            string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    cfg.base_offset = 4 * urand(0, 3);
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.prog.idle(8);
    gen.set_port(wrapper.core.num_chains(), 1, divide);
    gen.prog.pattern(1);
    void'(gen.prog.shift(24, 1, 0, 0, 0, $urandom()));

    // Behind a long SHIFT the next decode comes 10D - 1 cycles before its end
    repeat (10 * divide - 1 - lead) gen.prog.select(0);
    gen.prog.pattern(2);
    case (kind)
      0: gen.prog.idle(1);
      1: gen.prog.capture();
      default: void'(gen.prog.shift(4, 1, 0, 0, 1, $urandom()));
    endcase
    gen.prog.idle(8);
    gen.prog.capture();
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // PATTERNs decoded from one cycle after to three cycles before the end of the step in front
  // of them, each with a late step behind. A PATTERN pushed three or more cycles before the
  // step behind it is due waits at its boundary, and one pushed later ends the job in UNDERRUN.
  task automatic test_late_pattern();
    string      kinds[3] = '{"IDLE 1", "CAPTURE", "SHIFT 4"};
    sgi_program programs[$];
    string      labels[$];
    int         waits[$];
    int         batches = 0;
    int         total = 0;
    int         matched = 0;
    int         underruns = 0;
    int         batch_matched;
    for (int divide = 2; divide <= 3; divide++) begin
      for (int lead = -1; lead <= 3; lead++) begin
        for (int kind = 0; kind < 3; kind++) begin
          string         label = $sformatf("D %0d, PATTERN decoded %0d cycles before the end, %s",
                                           divide, lead, kinds[kind]);
          sgi_program    prog = late_pattern_program(programs.size(), divide, lead, kind, label);
          sgi_budget_top budget = sgi_budget_top::of_program(prog);
          bit            in_time = lead >= 3;
          if ($test$plusargs("SHOW_BUDGET")) budget.budget.show(label);
          if (budget.budget.underrun) begin
            underruns++;
            sgi_report::info(name, $sformatf(
                             "%s: the decode budget gives an UNDERRUN in cycle %0d of the run",
                             label, budget.underrun_offset));
          end else begin
            sgi_report::info(name, $sformatf(
                             "%s: the decode budget gives %0d wait cycles", label, budget.total_wait));
          end

          // Check the budget against the three-cycle rule for the push of a PATTERN
          sgi_report::check(budget.budget.underrun == !in_time, label, $sformatf(
                            "the decode budget gives %s, the PATTERN is pushed %0d cycles before the step behind it is due",
                            budget.budget.underrun ? "an UNDERRUN" : "no UNDERRUN",
                            lead
                            ));
          if (in_time) begin
            sgi_report::check(budget.waiting_boundaries == 1 && budget.early_total == budget.total_wait,
                              label, "the decode budget gives no single boundary wait");
          end else begin
            sgi_report::check(budget.total_wait == 0 && budget.underrun_step() >= 0 &&
                              budget.steps[budget.underrun_step()].kind != SK_END, label,
                              "the decode budget gives an UNDERRUN after a wait or at END");
          end
          programs.push_back(prog);
          labels.push_back(label);
          waits.push_back(budget.total_wait);
          if (programs.size() == NCH || (divide == 3 && lead == 3 && kind == 2)) begin
            lone_batch(programs, labels, waits, batches++, batch_matched);
            total += programs.size();
            matched += batch_matched;
            programs.delete();
            labels.delete();
            waits.delete();
          end
        end
      end
    end
    result($sformatf(
           "%0d of %0d programs ran as the decode budget gives, %0d of them ending in UNDERRUN; %s",
           matched,
           total,
           underruns,
           open_text()
           ));
    require(underruns == 24, "UNDERRUN for the 24 programs whose PATTERN is pushed late");
    require(env.jobs_checked == total && total == 30, "every program checked");
  endtask

  // A SHIFT of 24 fill cycles, a short step, a PATTERN, SELECT 0 words and a step behind the
  // PATTERN: a fill SHIFT of four cycles or a CAPTURE
  function sgi_program edge_program(int c, int divide, int lead, bit shift_behind, int pads,
                                    string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    cfg.base_offset = 4 * urand(0, 3);
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.prog.idle(8);
    gen.set_port(wrapper.core.num_chains(), 1, divide);
    gen.prog.pattern(1);
    void'(gen.prog.shift(24, 1, 0, 0, 0, $urandom()));
    case (lead)
      0: gen.prog.idle(1);
      1: gen.prog.idle(2);
      2: gen.prog.capture();
      default: void'(gen.prog.shift(1, 1, 0, 0, 0, $urandom()));
    endcase
    gen.prog.pattern(2);
    repeat (pads) gen.prog.select(0);
    if (shift_behind) void'(gen.prog.shift(4, 1, 0, 0, 1, $urandom()));
    else gen.prog.capture();
    gen.prog.idle(8);
    gen.prog.capture();
    void'(gen.prog.check());
    return gen.finish_program();
  endfunction

  // The step behind a PATTERN one cycle inside, at and one cycle past the decode budget's
  // limit, behind each kind of short step
  task automatic test_record_edge();
    string      leads[4] = '{"IDLE 1", "IDLE 2", "CAPTURE", "SHIFT 1"};
    sgi_program programs[$];
    string      labels[$];
    int         waits[$];
    int         batches = 0;
    int         total = 0;
    int         matched = 0;
    int         batch_matched;
    for (int divide = 2; divide <= 3; divide++) begin
      for (int lead = 0; lead < 4; lead++) begin
        for (int behind = 0; behind < 2; behind++) begin
          int limit = -1;

          // Find the most padding without a wait
          for (int pads = 0; pads <= 40; pads++) begin
            sgi_program    probe = edge_program(programs.size(), divide, lead, behind, pads,
                                                "probe");
            sgi_budget_top budget = sgi_budget_top::of_program(probe);
            if (budget.total_wait > 0) break;
            limit = pads;
          end
          require(limit > 0, $sformatf("D %0d behind %s: a padding limit", divide,
                                       leads[lead]));
          for (int pads = limit - 1; pads <= limit + 1; pads++) begin
            string         label = $sformatf("D %0d, %s, PATTERN, %0d pads (limit %0d), %s",
                                             divide, leads[lead], pads, limit,
                                             behind ? "SHIFT 4" : "CAPTURE");
            sgi_program    prog = edge_program(programs.size(), divide, lead, behind, pads,
                                               label);
            sgi_budget_top budget = sgi_budget_top::of_program(prog);
            if ($test$plusargs("SHOW_BUDGET")) budget.budget.show(label);
            sgi_report::info(name, $sformatf(
                             "%s: the decode budget gives %0d wait cycles", label, budget.total_wait));
            sgi_report::check(!budget.budget.underrun, label, "the decode budget gives an UNDERRUN");
            programs.push_back(prog);
            labels.push_back(label);
            waits.push_back(budget.total_wait);
            if (programs.size() == NCH) begin
              lone_batch(programs, labels, waits, batches++, batch_matched);
              total += programs.size();
              matched += batch_matched;
              programs.delete();
              labels.delete();
              waits.delete();
            end
          end
        end
      end
    end
    result($sformatf("%0d of %0d programs ran with the boundary waits of the decode budget; %s",
                     matched, total, open_text()));
    require(env.jobs_checked == total && total == 48, "every program checked");
  endtask

  // Lone programs whose last run is padded to the decode budget's limit and one word past it,
  // with one to eight runs of two PATTERNs behind a long SHIFT and one or two one-cycle steps
  // after each run
  task automatic test_run_gaps();
    int         drains[3] = '{10, 16, 24};
    sgi_program programs[$];
    string      labels[$];
    int         waits[$];
    int         batches = 0;
    int         total = 0;
    int         matched = 0;
    int         batch_matched;
    foreach (drains[d]) begin
      for (int runs = 1; runs <= 8; runs++) begin
        for (int gap = 1; gap <= 2; gap++) begin
          for (int extra = 0; extra <= 1; extra++) begin
            int            lengths[$];
            int            last = 10 * runs;
            int            limit = -1;
            sgi_lone_shape shape;
            sgi_program    prog;
            sgi_instr      first;
            sgi_instr      pads[$];
            sgi_budget_top budget;
            repeat (runs) lengths.push_back(2);
            shape = new(drains[d], 2, 1, lengths, gap, 2, 8);
            prog  = lone_program(programs.size(), shape, "gaps");
            foreach (prog.instrs[i]) begin
              if (prog.instrs[i].opcode == OPC_PATTERN && int'(prog.instrs[i].operand) == last) begin
                first = prog.instrs[i];
              end
            end

            // Find the most padding in front of the last run without a wait
            for (int k = 0; k <= 60; k++) begin
              set_padding(prog, first, pads, k);
              budget = sgi_budget_top::of_program(prog);
              if (budget.total_wait > 0 || budget.budget.underrun) break;
              limit = k;
            end
            require(limit >= 0, $sformatf("%s: a padding limit", shape.label));
            set_padding(prog, first, pads, limit + extra);
            budget = sgi_budget_top::of_program(prog);
            programs.push_back(prog);
            labels.push_back($sformatf("%s, %0d pads, limit %0d", shape.label, limit + extra, limit));
            waits.push_back(budget.total_wait);
            if (programs.size() == NCH) begin
              lone_batch(programs, labels, waits, batches++, batch_matched);
              total += programs.size();
              matched += batch_matched;
              programs.delete();
              labels.delete();
              waits.delete();
            end
          end
        end
      end
    end
    result($sformatf("%0d of %0d programs ran with the boundary waits of the decode budget; %s",
                     matched, total, open_text()));
    require(env.jobs_checked == total && total == 96, "every program checked");
  endtask

  // Run one batch of jobs, one per channel, and check the waits and the schedule of each. A
  // program that the decode budget ends in UNDERRUN is expected to end so, without a verdict.
  task automatic lone_batch(sgi_program programs[$], string labels[$], int waits[$], int batch,
                            output int matched);
    sgi_job jobs[$];
    matched = 0;
    foreach (programs[i]) begin
      sgi_job        job = new_job(labels[i], i, programs[i],
                                   40'h60_0000_0000 + 40'(batch) * 40'h100_0000 + 40'(i) * 40'h10_0000,
                                   RES_CORE_MODE);
      sgi_budget_top budget = sgi_budget_top::of_program(programs[i]);
      if (budget.budget.underrun) begin
        job.expect_cause = CA_UNDERRUN;
        env.underrun_expected[i]++;
      end
      jobs.push_back(job);
    end
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, 20000);
    foreach (jobs[i]) begin
      sgi_job        job = jobs[i];
      sgi_budget_top plan = env.replayer.plan_of(job);
      bit            underrun = job.expect_cause == CA_UNDERRUN;
      int            patterns = 0;
      int            least;
      int            most;
      bit            ok;
      check_start_timing(job);
      require(job.pred.num_lines <= TB_RING_LINES, $sformatf(
              "%s: whole program in the ring", job.name));
      require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
      require(plan != null, $sformatf("%s: held to the decode budget", job.name));
      if (plan == null) continue;

      // Count the boundaries the schedule reaches
      foreach (job.pred.steps[s]) begin
        if (underrun && s >= plan.underrun_step()) break;
        if (job.pred.steps[s].kind == SK_BOUNDARY) patterns++;
      end
      if (underrun) begin
        for (int s = plan.underrun_step() - 1;
             s >= 0 && job.pred.steps[s].kind inside {SK_BOUNDARY, SK_MISR, SK_CHECK}; s--) begin
          if (job.pred.steps[s].kind == SK_BOUNDARY) patterns--;
        end
      end

      // Waits between those of the earliest and the latest start of the decode behind the
      // first timed step; the latest is the one the program was chosen by
      least = plan.least_total();
      most  = plan.most_total();
      sgi_report::check(plan.total_wait == waits[i], job.name, $sformatf(
                        "the decode budget gives %0d wait cycles for the job, %0d for the program",
                        plan.total_wait,
                        waits[i]
                        ));
      if (plan.open()) begin
        open_jobs++;
        if (job.waits_seen != plan.total_wait) early_jobs++;
        sgi_report::info(job.name, $sformatf(
                         "the decode budget gives %0d wait cycles with the latest start and %0d with the earliest, %0d seen",
                         plan.total_wait,
                         plan.early_total,
                         job.waits_seen
                         ));
      end
      if (underrun) begin
        sgi_report::check(job.cause() == CA_UNDERRUN && job.verdict() == VD_NONE, job.name,
                          $sformatf("STATUS %h, expected ABORTED by UNDERRUN without a verdict",
                                    job.status));
        sgi_report::check(job.end_cycle - job.first_step_cycle == plan.underrun_offset, job.name,
                          $sformatf(
                          "UNDERRUN in cycle %0d of the run, the decode budget gives %0d",
                          job.end_cycle - job.first_step_cycle,
                          plan.underrun_offset
                          ));
      end else begin
        sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_PASS, job.name, $sformatf(
                          "STATUS %h, expected DONE with PASS", job.status));
      end
      sgi_report::check(job.boundary_count == patterns, job.name, $sformatf(
                        "%0d boundaries replayed, the schedule reaches %0d", job.boundary_count,
                        patterns));
      sgi_report::check(job.bwait_count >= 32'(least) && job.bwait_count <= 32'(most), job.name,
                        $sformatf("BWAIT_COUNT %0d, the decode budget gives %0d to %0d",
                                  job.bwait_count, least, most));
      sgi_report::check(job.waits_seen >= least && job.waits_seen <= most, job.name, $sformatf(
                        "%0d boundary wait cycles on the pins, the decode budget gives %0d to %0d",
                        job.waits_seen,
                        least,
                        most
                        ));
      sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                        "%0d cycles off the model's schedule", job.pin_mismatches));
      if (most > 0) begin
        sgi_report::info(job.name, $sformatf(
                         "%0d wait cycles, BWAIT_COUNT %0d", job.waits_seen, job.bwait_count));
      end
      ok = job.cause() == (underrun ? CA_UNDERRUN : CA_DONE) && job.bwait_count == 32'(job.waits_seen) &&
          job.waits_seen >= least && job.waits_seen <= most && job.pin_mismatches == 0 &&
          job.boundary_count == patterns;
      if (underrun) ok &= job.end_cycle - job.first_step_cycle == plan.underrun_offset;
      if (ok) matched++;
    end
    sgi_report::info(name, $sformatf("batch %0d: %0d jobs checked, %0d in all", batch, jobs.size(),
                                     env.jobs_checked));
  endtask

  // Jobs whose waits depend on the start of the decode behind the first timed step
  function string open_text();
    return $sformatf("%0d jobs with waits that depend on the start of the decode behind the first step, %0d of them below the latest start's",
                     open_jobs, early_jobs);
  endfunction

  task automatic test_lone_bounds(bit long_runs);
    int            drains[12] = '{0, 2, 4, 8, 12, 16, 24, 32, 40, 48, -20, -60};
    int            shapes[7][8] = '{
        '{1, 1, 1, 1, 0, 0, 0, 0},
        '{2, 2, 2, 2, 0, 0, 0, 0},
        '{1, 2, 1, 2, 0, 0, 0, 0},
        '{2, 1, 2, 1, 0, 0, 0, 0},
        '{1, 1, 1, 1, 1, 1, 1, 1},
        '{2, 2, 2, 2, 2, 2, 2, 2},
        '{2, 1, 2, 1, 2, 1, 2, 1}
    };
    sgi_lone_shape plan[$];
    sgi_lone_shape shape;
    sgi_program    programs[$];
    string         labels[$];
    int            waits[$];
    int            skipped = 0;
    int            waiting = 0;
    int            wait_total = 0;
    int            record_waits = 0;
    int            batches = 0;
    int            total = 0;
    int            exact = 0;
    int            matched = 0;
    int            batch_matched;

    // Sweep the long step, the run shape and the gaps, with the lead-in varied along
    foreach (drains[d]) begin
      foreach (shapes[s]) begin
        for (int gap = 1; gap <= 2; gap++) begin
          for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
            int runs[$];
            int pick = d + 2 * s + gap + gap_kind;
            foreach (shapes[s][r]) if (shapes[s][r] > 0) runs.push_back(shapes[s][r]);
            shape = new(drains[d], pick % 4, (pick / 4) % 3, runs, gap, gap_kind,
                        4 * ((d + gap) % 4));
            plan.push_back(shape);
          end
        end
      end
    end

    // Eight runs straight behind the long step, one one-cycle step apart, in finer steps
    for (int drain = 16; drain <= 56; drain += 4) begin
      for (int s = 4; s < 7; s++) begin
        for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
          int runs[$];
          foreach (shapes[s][r]) runs.push_back(shapes[s][r]);
          shape = new(drain, 0, 0, runs, 1, gap_kind, 4 * ((drain / 4 + gap_kind) % 4));
          plan.push_back(shape);
        end
      end
    end

    // Run the channel path program with the last PATTERN of each run in front of an IDLE 1,
    // or with a SHIFT of one cycle there
    for (int drain = 24; drain <= 48; drain += 8) begin
      shape = new(drain, 0, 0, '{2, 2, 2, 2, 2, 2, 2, 2}, 1, long_runs ? 2 : 0, 0);
      plan.push_back(shape);
    end

    sgi_report::info(name, $sformatf("%0d programs planned", plan.size()));

    // Build each program for the wrapper state it starts from and judge it by the decode
    // budget. lone_long takes the record-lead shapes and every program that waits, lone_bounds
    // the rest. Sixteen run at a time.
    foreach (plan[n]) begin
      sgi_program    prog = lone_program(programs.size(), plan[n], $sformatf("lone%0d", n));
      sgi_budget_top budget = sgi_budget_top::of_program(prog);
      bit            unit_shape = n >= plan.size() - 4;
      bit            waits_here = budget.total_wait > 0 || budget.budget.underrun;
      if ($test$plusargs("SHOW_BUDGET")) budget.budget.show(plan[n].label);
      if ((plan[n].past_record_lead() || waits_here) != long_runs) begin
        require(!unit_shape || long_runs, $sformatf("%s: within the decode budget", plan[n].label));
        skipped++;
      end else begin
        sgi_report::check(!budget.budget.underrun, plan[n].label, $sformatf(
                          "the decode budget gives an UNDERRUN at item %0d", budget.budget.underrun_item
                          ));
        programs.push_back(prog);
        labels.push_back(plan[n].label);
        waits.push_back(budget.total_wait);
        if (unit_shape) exact++;
        if (budget.total_wait > 0) begin
          waiting++;
          wait_total += budget.total_wait;
          record_waits += budget.record_waits;
          sgi_report::info(name, $sformatf(
                           "%s: %0d wait cycles at %0d boundaries, %0d behind a SHIFT",
                           plan[n].label,
                           budget.total_wait,
                           budget.waiting_boundaries,
                           budget.record_waits
                           ));
        end
      end
      if (programs.size() == NCH || (n == plan.size() - 1 && programs.size() > 0)) begin
        lone_batch(programs, labels, waits, batches++, batch_matched);
        total += programs.size();
        matched += batch_matched;
        programs.delete();
        labels.delete();
        waits.delete();
      end
    end
    if (long_runs) begin
      result($sformatf(
             "%0d programs in %0d batches, %0d as the decode budget gives, %0d of them wait %0d cycles in all, %0d boundaries wait for the first record of a SHIFT, %0d left to lone_bounds; %s",
             total,
             batches,
             matched,
             waiting,
             wait_total,
             record_waits,
             skipped,
             open_text()
             ));
      require(waiting > 0 && record_waits > 0, "boundary waits for the first record of a SHIFT");
    end else begin
      result($sformatf(
             "%0d programs within the decode budget in %0d batches, %0d without a wait as expected, %0d left to lone_long; %s",
             total,
             batches,
             matched,
             skipped,
             open_text()
             ));
    end
    require(exact == 4, "the four programs with eight runs of two behind the long SHIFT run");
    require(env.jobs_checked == total, "every program checked");
  endtask
  // A long IDLE that the fetch of every run finishes behind, lead CAPTUREs, the runs with a
  // CAPTURE after each, twelve CAPTUREs that fill the step queue, and an IDLE 1 with SELECT 0
  // words put in front of it up to the decode budget's limit
  function sgi_program long_runs_program(int c, int runs[$], int lead, string prog_name,
                                         output int limit);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_gen_cfg       cfg = random_cfg(RES_CORE_MODE);
    sgi_scan_gen      gen;
    sgi_program       prog;
    sgi_instr         behind;
    sgi_instr         pads[$];
    sgi_budget_top    budget;
    int               total = runs.sum();
    int               fetch = (TB_RING_LINES < 64) ? 40 : 12;
    cfg.base_offset = 4 * (c % 4);
    gen = new(wrapper, cfg, prog_name);
    gen.begin_program();
    gen.load_wir(wrapper.op_intest_parallel);
    gen.prog.idle(8);
    gen.set_port(TB_MAX_PORT_W, 1, 2);
    gen.prog.pattern(1);
    gen.prog.idle(fetch * total + 2000);
    repeat (lead) gen.prog.capture();
    foreach (runs[r]) begin
      for (int p = 0; p < runs[r]; p++) gen.prog.pattern(10000 * (r + 1) + p);
      gen.prog.capture();
    end
    repeat (12) gen.prog.capture();
    gen.prog.idle(1);
    behind = gen.prog.instrs[$];
    gen.prog.idle(20);
    void'(gen.prog.check());
    prog = gen.finish_program();

    // Find the most SELECT words that keep every step in time
    limit = -1;
    for (int k = 0; k <= 60; k++) begin
      set_padding(prog, behind, pads, k);
      budget = sgi_budget_top::of_program(prog);
      if (budget.budget.late != 0 || budget.budget.underrun || budget.total_wait != 0) break;
      limit = k;
    end
    set_padding(prog, behind, pads, limit < 0 ? 0 : limit);
    return prog;
  endfunction

  // Runs of 256 to 1300 PATTERNs with no step between them, in programs longer than the ring,
  // each held exactly at the decode budget's limit. Every job must end DONE with no boundary
  // wait, which the replay does not check for programs longer than the ring.
  task automatic test_long_runs();
    int         lengths[7][$] = '{'{256}, '{300}, '{511}, '{1000}, '{1300}, '{300, 2, 600, 256},
                                  '{1000, 511, 3}};
    int         leads[3] = '{0, 1, 3};
    int         shapes = 0;
    int         clean = 0;
    int         batches = 0;
    sgi_job     jobs[$];
    sgi_program prog;
    string      label;
    int         limit;

    // The IDLE in front of the runs is long in the small build, whose ring refills slowly
    env.watchdog_limit = 1000000;
    while (shapes < 21) begin
      jobs.delete();
      for (int c = 0; c < NCH && shapes < 21; c++) begin
        int runs[$] = lengths[shapes % 7];
        int lead = leads[shapes / 7];
        label = $sformatf("long%0d", shapes);
        prog = long_runs_program(c, runs, lead, label, limit);
        sgi_report::check(limit >= 0, label, "a program within the decode budget");
        sgi_report::info(label, $sformatf("runs %p, %0d CAPTUREs in front, %0d SELECT words at the limit, %0d lines",
                                          runs, lead, limit, prog.length_bytes() / 16));
        jobs.push_back(new_job(label, c, prog, 40'h60_0000_0000 + 40'(batches) * 40'h100_0000 +
                               40'(c) * 40'h10_0000, RES_CORE_MODE));
        shapes++;
      end
      foreach (jobs[i]) env.start_job(jobs[i]);
      finish_jobs(jobs, 400000);
      foreach (jobs[i]) begin
        sgi_job job = jobs[i];
        bit     ok;
        check_start_timing(job);
        require(job.pin_cycles_checked > 0, $sformatf("%s: pins compared", job.name));
        sgi_report::check(job.pred.num_lines > TB_RING_LINES, job.name, "program longer than the ring");
        sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_PASS, job.name, $sformatf(
                          "STATUS %h, expected DONE with PASS", job.status));
        sgi_report::check(job.bwait_count == 0 && job.waits_seen == 0, job.name, $sformatf(
                          "BWAIT_COUNT %0d, %0d wait cycles on the pins, the decode budget gives none",
                          job.bwait_count, job.waits_seen));
        sgi_report::check(job.pin_mismatches == 0, job.name, $sformatf(
                          "%0d cycles off the model's schedule", job.pin_mismatches));
        ok = job.cause() == CA_DONE && job.verdict() == VD_PASS && job.bwait_count == 0 &&
            job.waits_seen == 0 && job.pin_mismatches == 0;
        if (ok) clean++;
      end
      sgi_report::info(name, $sformatf("batch %0d: %0d jobs checked, %0d in all", batches,
                                       jobs.size(), env.jobs_checked));
      batches++;
    end
    result($sformatf("%0d programs with runs of 256 to 1300 PATTERNs at the decode budget's limit in %0d batches, %0d DONE with no boundary wait",
                     shapes, batches, clean));
    require(env.jobs_checked == shapes, "every program checked");
  endtask
endclass
