// Logic BIST of the gate-level scan cores

// Programs of a logic BIST case file
localparam int LBIST_CORE = 0;
localparam int LBIST_LOC = 1;
localparam int LBIST_PATTERN = 2;
localparam int LBIST_BIT = 3;
localparam int LBIST_BIT_BOUNDS = 4;
localparam int LBIST_PROGRAMS = 5;

// One core of the logic BIST case files. Its table holds the good capture
// of every state that the programs load, and each fault's captures where
// they differ or where only the faulty core reaches the state.
class sgi_lbist_case extends sgi_core_case;
  int             port_w;
  int             divide;
  bit             has_program   [LBIST_PROGRAMS];
  int             modes         [LBIST_PROGRAMS];
  int             patterns      [LBIST_PROGRAMS];
  int             shift_length  [LBIST_PROGRAMS];
  int             blocks        [LBIST_PROGRAMS];
  int             mask_mode     [LBIST_PROGRAMS];
  int             pulses        [LBIST_PROGRAMS];
  bit     [ 63:0] prpg_start    [LBIST_PROGRAMS];
  // Bit-mode re-runs: the program and the PATTERN index of the block they run again,
  // and the unsampled shift cycles ahead of the block
  int             rerun_source;
  int             rerun_block;
  int             rerun_lead;
  int             reruns;
  bit     [127:0] good_capture  [bit [127:0]];
  bit     [127:0] fault_capture [int][bit [127:0]];
  // Core-mode coverage of the case file: K, L, faults, detected, stored-pattern detected,
  // both, aliased
  int             figures       [7];
  bit             has_coverage;
  local int       current       = -1;

  function new(string path);
    super.new(path);
  endfunction

  // Read the case file; every line must parse
  function void load_lbist();
    int             fd;
    string          line;
    string          tokens[$];
    sgi_core_result last;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      problem("cannot open the case file");
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      bit ok;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      case (tokens[0])
        "core": begin
          ok   = tokens.size() == 2;
          name = tokens[1];
        end
        "wir": begin
          ok = tokens.size() == 6;
          if (ok) begin
            wir_len            = dec(tokens[1]);
            op_bypass          = 32'(hex(tokens[2]));
            op_extest          = 32'(hex(tokens[3]));
            op_intest_serial   = 32'(hex(tokens[4]));
            op_intest_parallel = 32'(hex(tokens[5]));
          end
        end
        "compress": begin
          ok = tokens.size() == 3;
          if (ok) begin
            compressed           = 1;
            op_intest_compressed = 32'(hex(tokens[1]));
            init_cycles          = dec(tokens[2]);
          end
        end
        "chains": begin
          ok = tokens.size() >= 2 && tokens.size() == dec(tokens[1]) + 2;
          for (int i = 2; ok && i < tokens.size(); i++) chain_len.push_back(dec(tokens[i]));
        end
        "port": begin
          ok = tokens.size() == 3;
          if (ok) begin
            port_w = dec(tokens[1]);
            divide = dec(tokens[2]);
          end
        end
        "coverage": begin
          ok = tokens.size() == 8;
          for (int i = 0; ok && i < 7; i++) figures[i] = dec(tokens[i+1]);
          has_coverage = ok;
        end
        "state": begin
          ok = tokens.size() == 3;
          if (ok) good_capture[hex(tokens[1])] = hex(tokens[2]);
        end
        "fault": begin
          ok = tokens.size() == 3;
          if (ok) begin
            int id = dec(tokens[1]);
            fault_ids.push_back(id);
            fault_site[id] = tokens[2];
          end
        end
        "capture": begin
          ok = tokens.size() == 4;
          if (ok) fault_capture[dec(tokens[1])][hex(tokens[2])] = hex(tokens[3]);
        end
        "program": begin
          ok = tokens.size() == 5;
          if (ok) begin
            current = dec(tokens[1]);
            ok = current inside {[0 : LBIST_PROGRAMS - 1]};
          end
          if (ok) begin
            has_program[current] = 1;
            modes[current] = dec(tokens[2]);
            base_offset[current] = dec(tokens[3]);
            num_words[current] = dec(tokens[4]);
            last = null;
          end
        end
        "lbist": begin
          int number = tokens.size() == 8 ? dec(tokens[1]) : -1;
          ok = number inside {[0 : LBIST_PROGRAMS - 1]};
          if (ok) begin
            patterns[number] = dec(tokens[2]);
            shift_length[number] = dec(tokens[3]);
            blocks[number] = dec(tokens[4]);
            mask_mode[number] = dec(tokens[5]);
            pulses[number] = dec(tokens[6]);
            prpg_start[number] = 64'(hex(tokens[7]));
          end
        end
        "rerun": begin
          ok = tokens.size() == 5 && dec(tokens[1]) inside {LBIST_BIT, LBIST_BIT_BOUNDS};
          if (ok && reruns > 0) begin
            ok = rerun_source == dec(tokens[2]) && rerun_block == dec(tokens[3]) &&
                rerun_lead == dec(tokens[4]);
          end
          if (ok) begin
            rerun_source = dec(tokens[2]);
            rerun_block  = dec(tokens[3]);
            rerun_lead   = dec(tokens[4]);
            reruns++;
          end
        end
        "words": begin
          ok = tokens.size() >= 2 && current >= 0;
          for (int i = 1; ok && i < tokens.size(); i++) words[current].push_back(32'(hex(tokens[i])));
        end
        "expect": begin
          int number = tokens.size() == 8 ? dec(tokens[1]) : -1;
          ok = number inside {[0 : LBIST_PROGRAMS - 1]};
          if (ok) begin
            last = new();
            last.verdict = dec(tokens[3]);
            last.fail_count = dec(tokens[4]);
            last.sig = 64'(hex(tokens[5]));
            last.prpg = 64'(hex(tokens[6]));
            last.num_records = dec(tokens[7]);
            results[number][dec(tokens[2])] = last;
          end
        end
        "record": begin
          ok = tokens.size() == 2 && last != null;
          if (ok) last.records.push_back(hex(tokens[1]));
        end
        "blocks": begin
          ok = tokens.size() >= 3 && dec(tokens[1]) inside {[0 : LBIST_PROGRAMS - 1]};
          if (ok) ok = results[dec(tokens[1])].exists(dec(tokens[2]));
          if (ok) begin
            sgi_core_result target = results[dec(tokens[1])][dec(tokens[2])];
            target.has_blocks = 1;
            for (int i = 3; i < tokens.size(); i++) target.blocks.push_back(dec(tokens[i]));
          end
        end
        default: ok = 0;
      endcase
      if (!ok) problem({"line not understood: ", line});
    end
    $fclose(fd);
    check_lbist();
  endfunction

  local function void check_lbist();
    int total = 0;
    foreach (chain_len[i]) total += chain_len[i];
    if (name == "") problem("no core line");
    if (chain_len.size() == 0) problem("no chains");
    if (total == 0 || total > 128) problem($sformatf("%0d wrapper cells", total));
    if (port_w < 1 || port_w > TB_MAX_PORT_W || divide < 2) begin
      problem($sformatf("port of %0d lanes at D = %0d", port_w, divide));
    end
    if (good_capture.num() == 0) problem("no captured states");
    if (!has_program[LBIST_CORE]) problem("no core-mode program");
    if (!has_coverage) problem("no coverage line");
    if (reruns > 0 && !has_program[rerun_source]) problem("re-run of a missing program");
    for (int m = 0; m < LBIST_PROGRAMS; m++) begin
      if (!has_program[m]) continue;
      if (words[m].size() != num_words[m] || num_words[m] == 0) begin
        problem($sformatf("program %0d has %0d of %0d words", m, words[m].size(), num_words[m]));
      end
      if (!results[m].exists(0)) problem($sformatf("no good-core results for program %0d", m));
      if (modes[m] == RES_PATTERN_MODE && results[m].exists(0) && !results[m][0].has_blocks) begin
        problem($sformatf("no failing blocks for pattern-mode program %0d", m));
      end
      foreach (results[m][id]) begin
        if (id != 0 && !fault_site.exists(id)) problem($sformatf("results of unknown fault %0d", id));
        if (results[m][id].records.size() != results[m][id].num_records) begin
          problem($sformatf(
                  "program %0d fault %0d: %0d of %0d records",
                  m,
                  id,
                  results[m][id].records.size(),
                  results[m][id].num_records
                  ));
        end
      end
    end
    foreach (fault_capture[id]) begin
      if (!fault_site.exists(id)) problem($sformatf("captures of unknown fault %0d", id));
    end
  endfunction

  virtual function int mode_of(int number);
    return modes[number];
  endfunction

  virtual function int port_width(int number);
    return port_w;
  endfunction

  virtual function sgi_wrapper_model make_wrapper(int fault, int channel);
    sgi_core_table core = new($sformatf("ch%0d.%s", channel, name));
    core.set_lengths(chain_len);
    core.captured = good_capture;
    if (fault_capture.exists(fault)) begin
      foreach (fault_capture[fault][state]) core.captured[state] = fault_capture[fault][state];
    end
    return wrap(core, channel);
  endfunction

  // Pattern mode names the failing blocks. The bit-mode re-run names its block when the
  // pattern-mode program fails that block.
  virtual function void logged_patterns(int number, int fault, ref int indices[$]);
    indices.delete();
    if (modes[number] == RES_PATTERN_MODE) indices = results[number][fault].blocks;
    else if (number inside {LBIST_BIT, LBIST_BIT_BOUNDS} && results[rerun_source].exists(fault)) begin
      if (rerun_block inside {results[rerun_source][fault].blocks}) indices.push_back(rerun_block);
    end
  endfunction

  // Cycles of a program's blocks without the set-up, as the LBIST formula gives them
  function longint block_cycles(int number);
    longint capture = pulses[number] > 0 ? 64 : divide;
    return longint'(blocks[number]) * ((longint'(patterns[number]) + 1) * shift_length[number] *
                                       divide + longint'(patterns[number]) * capture);
  endfunction

  // Faults that the good core's signature does not see in a program
  function bit detected(int number, int fault);
    return results[number][fault].verdict == VD_FAIL;
  endfunction
endclass

class sgi_lbist_run extends sgi_core_run;
  bit [63:0] prpg_seen;

  function new(sgi_lbist_case case_data, int number, int fault);
    super.new(case_data, number, fault);
  endfunction
endclass

class sgi_test_cores_lbist extends sgi_test_cores;
  localparam bit [7:0] R_PRPG_LO = 8'h80;
  localparam bit [7:0] R_PRPG_HI = 8'h84;
  localparam bit [63:0] PRPG_TAPS = 64'h1B;

  sgi_lbist_case lbist_cases[$];

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "cores_lbist_core": test_core();
      "cores_lbist_pattern": test_pattern();
      "cores_lbist_bit": test_bit();
      "cores_lbist_faulty": test_faulty();
      "cores_lbist_faults": test_all_faults();
      default: super.body();
    endcase
  endtask

  virtual function string program_name(int number);
    case (number)
      LBIST_CORE: return "lbist_core";
      LBIST_LOC: return "lbist_loc";
      LBIST_PATTERN: return "lbist_pattern";
      LBIST_BIT: return "lbist_bit";
      default: return "lbist_bit_bounds";
    endcase
  endfunction

  function void load_lbist_cases();
    string dir = find_cases("lbist.txt");
    string line;
    int    fd;
    if (dir == "") return;
    fd = $fopen({dir, "/lbist.txt"}, "r");
    while ($fgets(
        line, fd
    ) > 0) begin
      string tokens[$];
      sgi_core_case::split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens.size() != 2 || tokens[0] != "case") begin
        sgi_report::fail(name, $sformatf("lbist.txt: line not understood: %s", line));
        continue;
      end
      begin
        sgi_lbist_case case_data = new({dir, "/", tokens[1]});
        case_data.load_lbist();
        sgi_report::check(case_data.problems == 0, name, $sformatf("%s did not load", tokens[1]));
        if (case_data.problems > 0) continue;
        lbist_cases.push_back(case_data);
        sgi_report::info(name, $sformatf(
                         "%s: chains of %s cells, %0d lanes at D = %0d, %0d states, %0d faults",
                         case_data.name,
                         case_data.chain_text(),
                         case_data.port_w,
                         case_data.divide,
                         case_data.good_capture.num(),
                         case_data.fault_ids.size()
                         ));
      end
    end
    $fclose(fd);
    require(lbist_cases.size() > 0, "logic BIST cases loaded");
  endfunction

  // Let each round last as long as its longest job, and the test as long as its rounds
  function void plan_cycles(sgi_core_run runs[$], int per_round = NCH);
    longint longest = 0;
    longint total = 0;
    foreach (runs[i]) begin
      sgi_lbist_case case_data;
      longint cycles;
      void'($cast(case_data, runs[i].case_data));
      cycles = case_data.block_cycles(runs[i].program_number) + 20000;
      if (cycles > longest) longest = cycles;
      if (i % per_round == per_round - 1 || i == runs.size() - 1) begin
        total += longest;
        if (longest > job_cycles) job_cycles = int'(longest);
        longest = 0;
      end
    end
    if (env.watchdog_limit < total + 20000) env.watchdog_limit = total + 20000;
  endfunction

  // The PRPG holds its state after the job, so read it before the next round admits a job
  virtual task automatic read_more(sgi_core_run runs[$]);
    foreach (runs[i]) begin
      sgi_lbist_run run;
      bit [31:0]    low;
      bit [31:0]    high;
      if (!$cast(run, runs[i])) continue;
      env.chan_rd(i, R_PRPG_LO, low);
      env.chan_rd(i, R_PRPG_HI, high);
      run.prpg_seen = {high, low};
    end
  endtask

  virtual function void check_run(sgi_core_run run, int c, bit [31:0] from, bit [31:0] to);
    sgi_lbist_run   lbist;
    sgi_core_result expected = run.expected();
    bit     [127:0] care = {128{1'b1}};
    super.check_run(run, c, from, to);
    if (!$cast(lbist, run)) return;
    sgi_report::check(lbist.prpg_seen == expected.prpg, run.job.name, $sformatf(
                      "PRPG state %h after the job, the generator steps it to %h",
                      lbist.prpg_seen,
                      expected.prpg
                      ));

    // The reference model's PRPG state and records against the generator's, the records
    // one by one, but for the
    // channel, which the generator leaves zero
    sgi_report::check(run.job.pred.prpg_known && run.job.pred.prpg_final == expected.prpg,
                      run.job.name, $sformatf(
                      "the reference model predicts PRPG state %h, the generator %h",
                      run.job.pred.prpg_final,
                      expected.prpg
                      ));
    care[127:96] = low_mask(run.case_data.port_width(run.program_number));
    care[27:24]  = 4'h0;
    for (int i = 0; i < expected.records.size() && i < run.job.pred.rsp.records.size(); i++) begin
      sgi_report::check((run.job.pred.rsp.records[i] & care) == (expected.records[i] & care),
                        run.job.name, $sformatf(
                        "record %0d: the reference model predicts %h, the generator %h",
                        i,
                        run.job.pred.rsp.records[i],
                        expected.records[i]
                        ));
    end
  endfunction

  function sgi_lbist_run new_run(sgi_lbist_case case_data, int number, int fault);
    sgi_lbist_run run = new(case_data, number, fault);
    require(case_data.has_program[number] && case_data.results[number].exists(fault), $sformatf(
            "%s: program %s for fault %0d in the case file", case_data.name, program_name(number),
            fault));
    return run;
  endfunction

  // Runs of the stored-pattern runner, with the cycles planned from the blocks
  task automatic run_lbist_all(sgi_lbist_run runs[$], int per_round = NCH);
    sgi_core_run plain[$];
    foreach (runs[i]) plain.push_back(runs[i]);
    plan_cycles(plain, per_round);
    run_all(plain, per_round);
  endtask

  function void check_lbist_tables(int expected_runs);
    check_tables();
    require(expected_runs > 0 && runs_checked == expected_runs, "every logic BIST job checked");
    require(env.jobs_checked == expected_runs, "every job checked against the reference model");
  endfunction

  // The good cores in core mode, with a WRCK capture and with the masked LOC block
  task automatic test_core();
    sgi_lbist_run runs[$];
    load_lbist_cases();
    setup_log();
    foreach (lbist_cases[k]) begin
      runs.push_back(new_run(lbist_cases[k], LBIST_CORE, 0));
      if (lbist_cases[k].has_program[LBIST_LOC]) runs.push_back(new_run(lbist_cases[k], LBIST_LOC, 0));
    end
    run_lbist_all(runs);
    foreach (runs[i]) begin
      sgi_lbist_case case_data;
      int            number = runs[i].program_number;
      void'($cast(case_data, runs[i].case_data));
      sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                        "good gate-level core did not pass its logic BIST block");
      result($sformatf(
             "%s: %s block of %0d patterns of %0d shifts, %0d pulses, MASK mode %0d: VERDICT %0d, signature %h, %s",
             case_data.name,
             program_name(number),
             case_data.patterns[number],
             case_data.shift_length[number],
             case_data.pulses[number],
             case_data.mask_mode[number],
             runs[i].job.verdict(),
             runs[i].job.sig,
             runs[i].matched ? "as the generator predicts" : "not as the generator predicts"
             ));
    end
    check_lbist_tables(runs.size());
  endtask

  // The good cores in pattern mode: every block's CHECK matches and the log stays empty
  task automatic test_pattern();
    sgi_lbist_run runs[$];
    load_lbist_cases();
    setup_log();
    foreach (lbist_cases[k]) begin
      require(lbist_cases[k].has_program[LBIST_PATTERN], $sformatf(
              "%s: a pattern-mode program", lbist_cases[k].name));
      if (lbist_cases[k].has_program[LBIST_PATTERN]) begin
        runs.push_back(new_run(lbist_cases[k], LBIST_PATTERN, 0));
      end
    end
    run_lbist_all(runs);
    foreach (runs[i]) begin
      sgi_lbist_case case_data;
      void'($cast(case_data, runs[i].case_data));
      sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                        "good gate-level core did not pass its pattern-mode blocks");
      result($sformatf(
             "%s: %0d blocks of %0d patterns, VERDICT %0d, PRPG at %h after the last, %s",
             case_data.name,
             case_data.blocks[LBIST_PATTERN],
             case_data.patterns[LBIST_PATTERN],
             runs[i].job.verdict(),
             runs[i].prpg_seen,
             runs[i].matched ? "as the generator predicts" : "not as the generator predicts"
             ));
    end
    check_lbist_tables(runs.size());
  endtask

  // PRPG state after a number of steps from a state
  function bit [63:0] prpg_after(bit [63:0] state, bit [63:0] taps, longint steps);
    for (longint i = 0; i < steps; i++) state = {state[62:0], 1'b0} ^ (state[63] ? taps : 64'h0);
    return state;
  endfunction

  // A failing block again in bit mode, for the good core and every kept fault, without
  // and with a pattern boundary in front of every pattern
  task automatic test_bit();
    sgi_lbist_run runs    [$];
    int           failing = 0;
    int           programs[$] = '{LBIST_BIT, LBIST_BIT_BOUNDS};

    // Shorten the read latency on the small build. Its ring of eight lines holds about
    // 180 cycles of a re-run, so at the default latency of 100 to 300 cycles the lines
    // arrive too late, with or without the boundaries, and the job ends with UNDERRUN.
    if (TB_RING_LINES < 64) begin
      env.mem.lat_min = 10;
      env.mem.lat_max = 30;
    end
    load_lbist_cases();
    setup_log();
    foreach (lbist_cases[k]) begin
      sgi_lbist_case case_data = lbist_cases[k];
      int            source = case_data.rerun_source;
      longint        steps;
      bit     [63:0] start;
      require(case_data.has_program[LBIST_BIT] && case_data.has_program[LBIST_BIT_BOUNDS],
              $sformatf("%s: the bit-mode re-runs", case_data.name));
      if (!case_data.has_program[LBIST_BIT] || !case_data.has_program[LBIST_BIT_BOUNDS]) continue;

      // The re-run starts where the pattern-mode program starts the block, less the
      // repeated unload of a compressed core
      steps = longint'(case_data.rerun_block - 1) * (case_data.patterns[source] + 1) *
          case_data.shift_length[source] - case_data.rerun_lead;
      start = prpg_after(case_data.prpg_start[source], PRPG_TAPS, steps);
      foreach (programs[n]) begin
        sgi_report::check(start == case_data.prpg_start[programs[n]], name, $sformatf(
                          "%s: block %0d starts at PRPG state %h, program %0d re-runs it from %h",
                          case_data.name,
                          case_data.rerun_block,
                          start,
                          programs[n],
                          case_data.prpg_start[programs[n]]
                          ));
        runs.push_back(new_run(case_data, programs[n], 0));
        foreach (case_data.fault_ids[i]) begin
          runs.push_back(new_run(case_data, programs[n], case_data.fault_ids[i]));
        end
      end
    end
    run_lbist_all(runs);

    // Faults that fail the block give BIT records and end with the block's pattern-mode signature
    foreach (runs[i]) begin
      sgi_lbist_case  case_data;
      sgi_core_result in_pattern;
      int             fault = runs[i].fault;
      void'($cast(case_data, runs[i].case_data));
      in_pattern = case_data.results[case_data.rerun_source][fault];
      if (fault == 0) begin
        sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                          "good gate-level core did not pass the re-run");
        continue;
      end
      if (case_data.rerun_block inside {in_pattern.blocks}) begin
        bit [63:0] block_sig = 0;
        foreach (in_pattern.records[r]) begin
          if (int'(in_pattern.records[r][23:0]) == case_data.rerun_block) begin
            block_sig = in_pattern.records[r][127:64];
          end
        end
        failing++;
        sgi_report::check(runs[i].job.verdict() == VD_FAIL && runs[i].job.sig == block_sig,
                          runs[i].job.name, $sformatf(
                          "SIG %h after the re-run, the pattern-mode record of block %0d holds %h",
                          runs[i].job.sig,
                          case_data.rerun_block,
                          block_sig
                          ));
        result($sformatf(
               "%s: %s: fault %0d (%s) fails %0d shift cycles of block %0d, %s",
               case_data.name,
               program_name(runs[i].program_number),
               fault,
               case_data.fault_site[fault],
               runs[i].expected().records.size(),
               case_data.rerun_block,
               runs[i].matched ? "as the generator predicts" : "not as the generator predicts"
               ));
      end else begin
        sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                          "a fault that passes the block in pattern mode failed its re-run");
      end
    end
    require(failing >= lbist_cases.size(), "a failing block re-run for every core");
    require(records_checked > 0, "BIT records compared with the generator");
    check_lbist_tables(runs.size());
  endtask

  // Kept faults in core mode, at speed and in pattern mode. A fault that the generator
  // detects changes the signature and names exactly its failing blocks.
  task automatic test_faulty();
    sgi_lbist_run runs     [$];
    int           detected;
    int           passed;
    int           matched  [string];
    int           planned  [string];
    load_lbist_cases();
    setup_log();
    foreach (lbist_cases[k]) begin
      sgi_lbist_case case_data = lbist_cases[k];
      int            core_detected = 0;
      foreach (case_data.fault_ids[i]) begin
        int fault = case_data.fault_ids[i];
        for (int number = LBIST_CORE; number <= LBIST_PATTERN; number++) begin
          if (!case_data.has_program[number]) continue;
          runs.push_back(new_run(case_data, number, fault));
        end
        core_detected += case_data.detected(LBIST_CORE, fault);
      end
      require(core_detected >= 2, $sformatf(
              "%s: faults that change the core-mode signature", case_data.name));
    end
    run_lbist_all(runs);

    foreach (runs[i]) begin
      sgi_lbist_case  case_data;
      sgi_core_result good;
      sgi_core_result expected = runs[i].expected();
      int             number = runs[i].program_number;
      void'($cast(case_data, runs[i].case_data));
      good = case_data.results[number][0];
      planned[case_data.name]++;
      if (runs[i].matched) matched[case_data.name]++;
      if (expected.verdict == VD_FAIL) begin
        detected++;
        if (runs[i].mode == RES_CORE_MODE) begin
          sgi_report::check(runs[i].job.sig != good.sig, runs[i].job.name, $sformatf(
                            "fault %0d (%s) left the good signature %h",
                            runs[i].fault,
                            case_data.fault_site[runs[i].fault],
                            good.sig
                            ));
        end else begin
          sgi_report::check(expected.blocks.size() > 0, runs[i].job.name,
                            "the generator fails no block of a failing job");
        end
      end else begin
        passed++;
        sgi_report::check(runs[i].job.verdict() == VD_PASS && runs[i].job.sig == good.sig,
                          runs[i].job.name, $sformatf(
                          "fault %0d (%s) did not pass as the generator predicts",
                          runs[i].fault,
                          case_data.fault_site[runs[i].fault]
                          ));
      end
    end
    foreach (planned[core]) begin
      result($sformatf("%s: %0d of %0d faulty jobs matched the generator's signatures and blocks",
                       core, matched.exists(core) ? matched[core] : 0, planned[core]));
    end
    result($sformatf("%0d faulty jobs failed, %0d passed as predicted, %0d PATTERN records", detected,
                     passed, records_checked));
    require(detected > 0 && records_checked > 0, "failing blocks compared with the generator");
    check_lbist_tables(runs.size());
  endtask

  // Every fault of the core-mode block, outside CI. +SLICE and +SLICES split the faults
  // across simulations, taking every SLICES-th fault.
  task automatic test_all_faults();
    sgi_lbist_run runs   [$];
    int           slice = 0;
    int           slices = 1;
    int           position = 0;
    int           planned[string];
    int           matched[string];
    void'($value$plusargs("SLICE=%d", slice));
    void'($value$plusargs("SLICES=%d", slices));
    if (slices < 1 || slice < 0 || slice >= slices) begin
      sgi_report::fail(name, $sformatf("slice %0d of %0d", slice, slices));
      return;
    end
    load_lbist_cases();
    setup_log();
    foreach (lbist_cases[k]) runs.push_back(new_run(lbist_cases[k], LBIST_CORE, 0));
    foreach (lbist_cases[k]) begin
      sgi_lbist_case case_data = lbist_cases[k];
      planned[case_data.name] = 0;
      matched[case_data.name] = 0;
      foreach (case_data.fault_ids[i]) begin
        if (position++ % slices != slice) continue;
        runs.push_back(new_run(case_data, LBIST_CORE, case_data.fault_ids[i]));
        planned[case_data.name]++;
      end
    end
    sgi_report::info(name, $sformatf("slice %0d of %0d: %0d jobs", slice, slices, runs.size()));
    run_lbist_all(runs);

    foreach (runs[i]) begin
      sgi_lbist_case case_data;
      bit            fails;
      void'($cast(case_data, runs[i].case_data));
      if (runs[i].fault == 0) begin
        sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                          "good gate-level core did not pass its logic BIST block");
        continue;
      end
      fails = runs[i].expected().verdict == VD_FAIL;
      if (runs[i].matched && runs[i].job.verdict() == (fails ? VD_FAIL : VD_PASS)) begin
        matched[case_data.name]++;
      end else begin
        sgi_report::info(runs[i].job.name, $sformatf(
                         "fault %0d (%s) does not match the generator",
                         runs[i].fault,
                         case_data.fault_site[runs[i].fault]
                         ));
      end
    end
    foreach (lbist_cases[k]) begin
      string core = lbist_cases[k].name;
      result($sformatf("%s: %0d of %0d faults matched the generator's signature", core,
                       matched[core], planned[core]));
    end
    check_lbist_tables(runs.size());
  endtask
endclass
