// Gate-level scan cores with kyupy results

// Scan core whose capture is kyupy's table of captured states, one row per
// loaded pattern. A state that kyupy did not simulate is an error.
class sgi_core_table extends sgi_core_base;
  string             name;
  bit        [127:0] captured[bit [127:0]];
  static int         lookups;
  static int         misses;

  function new(string name);
    this.name = name;
  endfunction

  function bit [127:0] flat_state();
    bit [127:0] state = 0;
    for (int j = 0; j < total_bits(); j++) state[j] = get_flat(j);
    return state;
  endfunction

  virtual function void capture_function();
    bit [127:0] state = flat_state();
    lookups++;
    if (!captured.exists(state)) begin
      misses++;
      sgi_report::fail(name, $sformatf("capture of state %h, which kyupy did not simulate", state));
      return;
    end
    for (int j = 0; j < total_bits(); j++) set_flat(j, captured[state][j]);
  endfunction

  virtual function sgi_core_base clone();
    sgi_core_table other = new(name);
    copy_into(other);
    other.captured = captured;
    return other;
  endfunction
endclass

// Results that kyupy and the MISR formula predict for one program and core
class sgi_core_result;
  int         verdict;
  int         fail_count;
  bit [ 63:0] sig;
  int         num_records;
  bit [127:0] records     [$];
  // Logic BIST: PRPG state at the end and the failing blocks of a pattern-mode program
  bit [ 63:0] prpg;
  bit         has_blocks;
  int         blocks      [$];
endclass

// Programs of a case file: the three resolutions, then the decompressor bypass and the
// compressed core program without its DCMP, both in core resolution
localparam int CASE_PROG_BYPASS = 3;
localparam int CASE_PROG_NO_UPDATE = 4;
localparam int CASE_PROGRAMS = 5;

// One core of the case files: wrapper, kyupy table, programs and results
class sgi_core_case;
  string                  name;
  string                  path;
  int                     wir_len;
  bit             [ 31:0] op_bypass;
  bit             [ 31:0] op_extest;
  bit             [ 31:0] op_intest_serial;
  bit             [ 31:0] op_intest_parallel;
  bit                     compressed;
  bit             [ 31:0] op_intest_compressed;
  int                     init_cycles;
  int                     chain_len           [$];
  int                     pattern_index       [$];
  bit             [127:0] loads               [$];
  bit             [127:0] good                [$];
  // States that only the program without DCMP loads, with their good capture
  bit             [127:0] extra_loads         [$];
  bit             [127:0] extra_good          [$];
  int                     fault_ids           [$];
  bit                     fault_detected[int];
  int                     fault_patterns[int];
  string                  fault_site[int];
  string                  fault_modes[int];
  bit             [127:0] faulty[int][int];
  bit             [ 31:0] words               [CASE_PROGRAMS][$];
  int                     base_offset         [CASE_PROGRAMS];
  int                     num_words           [CASE_PROGRAMS];
  sgi_core_result         results             [CASE_PROGRAMS][int];
  int                     problems;
  local int               current_program     = -1;

  function new(string path);
    this.path = path;
  endfunction

  protected function void problem(string text);
    problems++;
    sgi_report::fail(path, text);
  endfunction

  // Words of a line, split at blanks
  static function void split(string line, ref string tokens[$]);
    int start;
    bit blank;
    tokens.delete();
    start = -1;
    for (int i = 0; i <= line.len(); i++) begin
      blank = i == line.len() || line[i] inside {8'h20, 8'h09, 8'h0a, 8'h0d};
      if (blank && start >= 0) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) start = i;
    end
  endfunction

  protected function int dec(string token);
    int value;
    if ($sscanf(token, "%d", value) != 1) problem($sformatf("%s is not a number", token));
    return value;
  endfunction

  protected function bit [127:0] hex(string token);
    bit [127:0] value;
    if ($sscanf(token, "%h", value) != 1) problem($sformatf("%s is not a hex number", token));
    return value;
  endfunction

  // Read the case file; every line must parse
  function void load();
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
        "extra": begin
          ok = tokens.size() == 3;
          if (ok) begin
            extra_loads.push_back(hex(tokens[1]));
            extra_good.push_back(hex(tokens[2]));
          end
        end
        "chains": begin
          ok = tokens.size() >= 2 && tokens.size() == dec(tokens[1]) + 2;
          for (int i = 2; ok && i < tokens.size(); i++) chain_len.push_back(dec(tokens[i]));
        end
        "pattern": begin
          ok = tokens.size() == 5;
          if (ok) begin
            if (dec(tokens[1]) != loads.size()) problem({"pattern out of order: ", tokens[1]});
            pattern_index.push_back(dec(tokens[2]));
            loads.push_back(hex(tokens[3]));
            good.push_back(hex(tokens[4]));
          end
        end
        "fault": begin
          ok = tokens.size() == 6;
          if (ok) begin
            int id = dec(tokens[1]);
            fault_ids.push_back(id);
            fault_detected[id] = dec(tokens[2]) != 0;
            fault_patterns[id] = dec(tokens[3]);
            fault_modes[id] = tokens[4];
            fault_site[id] = tokens[5];
            for (int i = 0; i < tokens[4].len(); i++) ok &= tokens[4][i] inside {"0", "1", "2"};
          end
        end
        "capture": begin
          ok = tokens.size() == 4;
          if (ok) faulty[dec(tokens[1])][dec(tokens[2])] = hex(tokens[3]);
        end
        "program": begin
          ok = tokens.size() == 4;
          if (ok) begin
            current_program = dec(tokens[1]);
            ok = current_program inside {[0 : CASE_PROGRAMS - 1]};
          end
          if (ok) begin
            base_offset[current_program] = dec(tokens[2]);
            num_words[current_program] = dec(tokens[3]);
            last = null;
          end
        end
        "words": begin
          ok = tokens.size() >= 2 && current_program >= 0;
          for (int i = 1; ok && i < tokens.size(); i++) begin
            words[current_program].push_back(32'(hex(tokens[i])));
          end
        end
        "expect": begin
          int number = -1;
          ok = tokens.size() == 7;
          if (ok) begin
            number = dec(tokens[1]);
            ok = number inside {[0 : CASE_PROGRAMS - 1]};
          end
          if (ok) begin
            last = new();
            last.verdict = dec(tokens[3]);
            last.fail_count = dec(tokens[4]);
            last.sig = 64'(hex(tokens[5]));
            last.num_records = dec(tokens[6]);
            results[number][dec(tokens[2])] = last;
          end
        end
        "record": begin
          ok = tokens.size() == 2 && last != null;
          if (ok) last.records.push_back(hex(tokens[1]));
        end
        default: ok = 0;
      endcase
      if (!ok) problem({"line not understood: ", line});
    end
    $fclose(fd);
    check_complete();
  endfunction

  local function void check_complete();
    int total = 0;
    foreach (fault_ids[i]) begin
      int id = fault_ids[i];
      int indices[$];
      failing_patterns(id, indices);
      if (indices.size() != fault_patterns[id] || fault_detected[id] != (indices.size() > 0)) begin
        problem($sformatf(
                "fault %0d: %0d captures changed, the fault line says %0d",
                id,
                indices.size(),
                fault_patterns[id]
                ));
      end
    end
    foreach (chain_len[i]) total += chain_len[i];
    if (name == "") problem("no core line");
    if (chain_len.size() == 0 || chain_len.size() > TB_MAX_PORT_W) problem("no usable chains");
    if (total == 0 || total > 128) problem($sformatf("%0d wrapper cells", total));
    if (loads.size() == 0) problem("no patterns");
    check_compressed();
    for (int m = 0; m < 3; m++) begin
      if (num_words[m] == 0 || words[m].size() != num_words[m]) begin
        problem($sformatf(
                "program of mode %0d has %0d of %0d words", m, words[m].size(), num_words[m]));
      end
      if (!results[m].exists(0)) problem($sformatf("no fault-free results for mode %0d", m));
      foreach (fault_ids[i]) begin
        int id = fault_ids[i];
        bit given = results[m].exists(id);
        if (given != runs_in(id, m)) begin
          problem($sformatf(
                  "fault %0d: results for mode %0d %s, the fault line lists modes %s",
                  id,
                  m,
                  given ? "given" : "missing",
                  fault_modes[id]
                  ));
        end
      end
    end
    for (int m = 0; m < CASE_PROGRAMS; m++) begin
      foreach (results[m][id]) begin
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
  endfunction

  // Bypass and no-DCMP programs of a compressed core, good core only
  local function void check_compressed();
    foreach (extra_loads[i]) begin
      foreach (loads[p]) begin
        if (loads[p] == extra_loads[i] && good[p] != extra_good[i]) begin
          problem($sformatf("extra state %h has two good captures", extra_loads[i]));
        end
      end
    end
    if (!compressed) begin
      if (extra_loads.size() > 0) problem("extra states without a compress line");
      for (int m = CASE_PROG_BYPASS; m < CASE_PROGRAMS; m++) begin
        if (num_words[m] != 0 || results[m].num() != 0) begin
          problem($sformatf("program %0d without a compress line", m));
        end
      end
      return;
    end
    if (chain_len.size() != 4) begin
      problem($sformatf("%0d chains behind the codec, not 4", chain_len.size()));
    end
    for (int m = CASE_PROG_BYPASS; m < CASE_PROGRAMS; m++) begin
      if (num_words[m] == 0 || words[m].size() != num_words[m]) begin
        problem($sformatf(
                "program %0d has %0d of %0d words", m, words[m].size(), num_words[m]));
      end
      if (!results[m].exists(0)) problem($sformatf("no fault-free results for program %0d", m));
      if (results[m].num() != 1) problem($sformatf("program %0d has faulty-core results", m));
    end
  endfunction

  // Resolution of a program
  static function int program_mode(int number);
    return number < CASE_PROG_BYPASS ? number : RES_CORE_MODE;
  endfunction

  // Resolution of a program of this case file
  virtual function int mode_of(int number);
    return program_mode(number);
  endfunction

  // Port width of a program; response lanes at or above it are not specified
  virtual function int port_width(int number);
    if (compressed && number != CASE_PROG_BYPASS) return sgi_codec_model::LANES;
    return chain_len.size();
  endfunction

  // Resolution modes that the case file gives results of for a fault
  function bit runs_in(int fault, int mode);
    string digit = $sformatf("%0d", mode);
    if (!fault_modes.exists(fault)) return 0;
    for (int i = 0; i < fault_modes[fault].len(); i++) begin
      if (fault_modes[fault].substr(i, i) == digit) return 1;
    end
    return 0;
  endfunction

  function bit runs_in_all(int fault);
    return runs_in(fault, RES_CORE_MODE) && runs_in(fault, RES_PATTERN_MODE) &&
        runs_in(fault, RES_BIT_MODE);
  endfunction

  // Wrapper in front of the core, good (fault 0) or with one fault
  virtual function sgi_wrapper_model make_wrapper(int fault, int channel);
    sgi_core_table core = new($sformatf("ch%0d.%s", channel, name));
    core.set_lengths(chain_len);
    foreach (loads[p]) begin
      bit has_fault = faulty.exists(fault) && faulty[fault].exists(p);
      core.captured[loads[p]] = has_fault ? faulty[fault][p] : good[p];
    end
    if (fault == 0) foreach (extra_loads[i]) core.captured[extra_loads[i]] = extra_good[i];
    return wrap(core, channel);
  endfunction

  // The case file's wrapper around a table core
  protected function sgi_wrapper_model wrap(sgi_core_table core, int channel);
    sgi_wrapper_model wrapper;
    wrapper = new($sformatf("wrapper%0d", channel), core, wir_len, 0);
    wrapper.op_bypass = op_bypass;
    wrapper.op_extest = op_extest;
    wrapper.op_intest_serial = op_intest_serial;
    wrapper.op_intest_parallel = op_intest_parallel;
    if (compressed) begin
      wrapper.codec = new();
      wrapper.op_intest_compressed = op_intest_compressed;
    end
    wrapper.wrapper_reset();
    return wrapper;
  endfunction

  // PATTERN indices that the fail log of a program must name for a fault
  virtual function void logged_patterns(int number, int fault, ref int indices[$]);
    failing_patterns(fault, indices);
  endfunction

  // PATTERN indices whose capture the fault changes, in program order
  function void failing_patterns(int fault, ref int indices[$]);
    indices.delete();
    foreach (loads[p]) begin
      if (faulty.exists(fault) && faulty[fault].exists(p)) indices.push_back(pattern_index[p]);
    end
  endfunction

  function string chain_text();
    string text = "";
    foreach (chain_len[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", chain_len[i])};
    return text;
  endfunction

  function sgi_program make_program(int number);
    sgi_program prog = new($sformatf("%s_%0d", name, number));
    prog.base_offset = base_offset[number];
    prog.raw_words(words[number]);
    prog.pack();
    return prog;
  endfunction
endclass

// One job of a core, a program and a fault (0 for the good core)
class sgi_core_run;
  sgi_core_case case_data;
  int           program_number;
  int           mode;
  int           fault;
  sgi_job       job;
  bit           matched;
  // The log held every record of the job
  bit           complete;

  function new(sgi_core_case case_data, int number, int fault);
    this.case_data = case_data;
    this.program_number = number;
    this.mode = case_data.mode_of(number);
    this.fault = fault;
  endfunction

  function sgi_core_result expected();
    return case_data.results[program_number][fault];
  endfunction
endclass

class sgi_test_cores extends sgi_test_base;
  localparam bit [39:0] LOG_BASE = 40'h0300_0000;
  localparam int LOG_SIZE_LOG2 = 12;
  localparam int MAX_REPEATS = 64;
  // Faults drawn for bit mode alone in each case file
  localparam int BIT_SAMPLE = 25;

  sgi_core_case cases           [$];
  int           records_checked;
  int           runs_checked;
  int           rounds;
  // Cycles that each job of a round may take
  int           job_cycles      = 100000;
  // Accept records dropped as the fail log allows, and leave the run incomplete
  bit           allow_drops;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "cores_pass": test_pass();
      "cores_faulty": test_faulty();
      "cores_bit_faults": test_bit_faults();
      "comp_bypass": test_comp_bypass();
      "comp_no_update": test_comp_no_update();
      default: super.body();
    endcase
  endtask

  virtual function string program_name(int number);
    case (number)
      RES_CORE_MODE: return "core";
      RES_PATTERN_MODE: return "pattern";
      RES_BIT_MODE: return "bit";
      CASE_PROG_BYPASS: return "bypass";
      default: return "no_update";
    endcase
  endfunction

  // The case folder, looked up from the run folder towards the repository
  function string find_cases(string index = "cores.txt");
    string dir = "dv/tests/cases";
    string prefix = "";
    void'($value$plusargs("CASES=%s", dir));
    for (int up = 0; up <= 6; up++) begin
      int fd = $fopen({prefix, dir, "/", index}, "r");
      if (fd != 0) begin
        $fclose(fd);
        return {prefix, dir};
      end
      prefix = {prefix, "../"};
    end
    sgi_report::fail(name, $sformatf("no %s/%s above the run folder", dir, index));
    return "";
  endfunction

  function void load_cases();
    string dir = find_cases();
    string line;
    int    fd;
    if (dir == "") return;
    fd = $fopen({dir, "/cores.txt"}, "r");
    while ($fgets(
        line, fd
    ) > 0) begin
      string tokens[$];
      sgi_core_case::split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (tokens.size() != 2 || tokens[0] != "case") begin
        sgi_report::fail(name, $sformatf("cores.txt: line not understood: %s", line));
        continue;
      end
      begin
        sgi_core_case case_data = new({dir, "/", tokens[1]});
        case_data.load();
        sgi_report::check(case_data.problems == 0, name, $sformatf("%s did not load", tokens[1]));
        if (case_data.problems == 0) cases.push_back(case_data);
        sgi_report::info(name, $sformatf(
                         "%s: chains of %s cells, %0d patterns, %0d faults",
                         case_data.name,
                         case_data.chain_text(),
                         case_data.loads.size(),
                         case_data.fault_ids.size()
                         ));
        if (case_data.compressed) begin
          sgi_report::info(name, $sformatf(
                           "%s: compressed INTEST opcode %0h, %0d initialization cycles",
                           case_data.name,
                           case_data.op_intest_compressed,
                           case_data.init_cycles
                           ));
        end
      end
    end
    $fclose(fd);
    require(cases.size() > 0, "gate-level cores loaded");
  endfunction

  task automatic setup_log();
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'h1 | (32'(LOG_SIZE_LOG2) << 8));
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (1 << LOG_SIZE_LOG2);
  endtask

  // Run jobs side by side, one channel each, then check them against kyupy
  task automatic run_all(sgi_core_run runs[$], int per_round = NCH);
    for (int first = 0; first < runs.size(); first += per_round) begin
      sgi_core_run round_runs[$];
      for (int i = first; i < runs.size() && i < first + per_round; i++) begin
        round_runs.push_back(runs[i]);
      end
      run_round(round_runs);
    end
  endtask

  task automatic run_round(sgi_core_run runs[$]);
    sgi_job        jobs                              [$];
    bit     [31:0] wptr_before;
    bit     [31:0] wptr;
    int            round_errors = sgi_report::errors;
    bit            round_clean;
    rounds++;
    env.read(A_LOG_WPTR, wptr_before);
    foreach (runs[i]) begin
      sgi_core_run run = runs[i];
      int c = i;
      string job_name = $sformatf(
          "%s_%s_f%0d", run.case_data.name, program_name(run.program_number), run.fault);
      env.agent[c].wrapper = run.case_data.make_wrapper(run.fault, c);
      run.job = new_job(
          job_name,
          c,
          run.case_data.make_program(
              run.program_number
          ),
          40'h30_0000_0000 + 40'(rounds) * 40'h100_0000 + 40'(c) * 40'h10_0000,
          run.mode
      );
      run.job.cause_en = 16'h2001;
      jobs.push_back(run.job);
    end
    sgi_report::info(name, $sformatf("round %0d: %0d jobs", rounds, jobs.size()));
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, job_cycles);
    read_more(runs);
    foreach (jobs[i]) check_start_timing(jobs[i]);

    // Log against the reference model, then every run against kyupy
    // An error before the checks of each run counts against every run of the round
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, wptr_before, 1);
    env.read(A_LOG_WPTR, wptr);
    round_clean = sgi_report::errors == round_errors;
    foreach (runs[i]) begin
      int run_errors = sgi_report::errors;
      check_run(runs[i], i, wptr_before, wptr);
      runs[i].matched = round_clean && sgi_report::errors == run_errors;
    end
    env.wr(A_LOG_RPTR, wptr);
  endtask

  // Registers that a derived test checks beside the results, read before the next round starts
  virtual task automatic read_more(sgi_core_run runs[$]);
  endtask

  // Fail records of one channel between two log counts
  function void channel_records(int c, bit [31:0] from, bit [31:0] to, ref bit [127:0] records[$]);
    longint ring_records = longint'(1) << LOG_SIZE_LOG2;
    for (bit [31:0] n = from; n != to; n++) begin
      bit [127:0] record = env.mem.read_line(LOG_BASE + 40'(16 * (longint'(n) % ring_records)));
      if (int'(record[27:24]) == c) records.push_back(record);
    end
  endfunction

  function bit same_list(int a[$], int b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  virtual function void check_run(sgi_core_run run, int c, bit [31:0] from, bit [31:0] to);
    sgi_core_result         expected = run.expected();
    sgi_job                 job = run.job;
    string                  who = job.name;
    bit             [127:0] seen                                   [$];
    int                     width = run.case_data.port_width(run.program_number);

    // Outcome and registers
    sgi_report::check(job.outcome() == OC_DONE, who, $sformatf(
                      "OUTCOME %s, expected DONE", outcome_name(job.outcome())));
    sgi_report::check(job.verdict() == expected.verdict, who, $sformatf(
                      "VERDICT %0d, kyupy predicts %0d", job.verdict(), expected.verdict));
    sgi_report::check(job.sig == expected.sig, who, $sformatf(
                      "SIG %h, kyupy predicts %h", job.sig, expected.sig));
    sgi_report::check(job.fail_count == 32'(expected.fail_count), who, $sformatf(
                      "FAIL_COUNT %0d, kyupy predicts %0d", job.fail_count, expected.fail_count));
    if (!allow_drops) begin
      sgi_report::check(job.overflow_count == 0, who, $sformatf(
                        "OVERFLOW_COUNT %0d, the log must hold every record", job.overflow_count));
    end
    run.complete = job.overflow_count == 0;

    // Fail records in log order, each with its channel; dropped ones leave a prefix
    channel_records(c, from, to, seen);
    sgi_report::check(seen.size() + int'(job.overflow_count) == expected.records.size(), who,
                      $sformatf(
                      "%0d fail records in the log and %0d dropped, kyupy predicts %0d",
                      seen.size(),
                      job.overflow_count,
                      expected.records.size()
                      ));
    for (int i = 0; i < seen.size() && i < expected.records.size(); i++) begin
      bit [127:0] want = expected.records[i];
      bit [127:0] care = {128{1'b1}};
      want[27:24] = 4'(c);
      // Response lanes at or above the port width are not specified
      if (want[31:28] == 2) care[127:96] = low_mask(width);
      sgi_report::check((seen[i] & care) == (want & care), who, $sformatf(
                        "fail record %0d: %h, kyupy predicts %h", i, seen[i], want));
      records_checked++;
    end

    // Failing patterns in the log against the captures kyupy changed
    if (run.mode != RES_CORE_MODE && run.complete) begin
      int want[$];
      int got [$];
      run.case_data.logged_patterns(run.program_number, run.fault, want);
      foreach (seen[i]) begin
        int index = int'(seen[i][23:0]);
        if (!(index inside {got})) got.push_back(index);
      end
      sgi_report::check(same_list(got, want), who, $sformatf(
                        "failing patterns %p in the log, kyupy predicts %p", got, want
                        ));
    end

    // The reference model agrees with kyupy, so both checks hold the same program
    sgi_report::check(
        job.pred.rsp.sig == expected.sig && job.pred.rsp.fail_count ==
                          expected.fail_count && job.pred.rsp.records.size() ==
                          expected.records.size(),
        who, "reference model and kyupy disagree on the results");
    runs_checked++;
  endfunction

  function void check_tables();
    require(sgi_core_table::lookups > 0, "captures looked up in the kyupy tables");
    sgi_report::check(sgi_core_table::misses == 0, name, $sformatf(
                      "%0d captures of states that kyupy did not simulate", sgi_core_table::misses
                      ));
  endfunction

  // Every good core in every resolution: PASS with the kyupy signature
  task automatic test_pass();
    sgi_core_run runs[$];
    load_cases();
    setup_log();
    foreach (cases[k]) begin
      for (int mode = 0; mode < 3; mode++) begin
        sgi_core_run run = new(cases[k], mode, 0);
        runs.push_back(run);
      end
    end
    run_all(runs);
    foreach (runs[i]) begin
      sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                        "good gate-level core did not pass");
    end
    foreach (cases[k]) begin
      result($sformatf(
             "%s: PASS with the kyupy signature in core, pattern and bit mode", cases[k].name));
    end
    check_tables();
    require(runs.size() > 0 && runs_checked == runs.size(), "every good-core job checked");
    require(env.jobs_checked == runs.size(), "every job checked against the reference model");
  endtask

  // Every kept fault of every core in every resolution
  task automatic test_faulty();
    sgi_core_run runs       [$];
    int          detected;
    int          undetected;
    load_cases();
    setup_log();
    foreach (cases[k]) begin
      bit core_detected = 0;
      bit core_undetected = 0;
      foreach (cases[k].fault_ids[i]) begin
        int fault = cases[k].fault_ids[i];
        if (!cases[k].runs_in_all(fault)) continue;
        if (cases[k].fault_detected[fault]) core_detected = 1;
        else core_undetected = 1;
        for (int mode = 0; mode < 3; mode++) begin
          sgi_core_run run = new(cases[k], mode, fault);
          runs.push_back(run);
        end
      end
      require(core_detected, $sformatf("%s: a fault that kyupy detects", cases[k].name));
      require(core_undetected, $sformatf("%s: a fault that kyupy does not detect", cases[k].name));
    end
    run_all(runs);

    // Detected faults fail and undetected ones pass
    foreach (runs[i]) begin
      sgi_core_run run = runs[i];
      bit          is_detected = run.case_data.fault_detected[run.fault];
      sgi_report::check(run.job.verdict() == (is_detected ? VD_FAIL : VD_PASS), run.job.name,
                        $sformatf(
                        "VERDICT %0d for a fault that kyupy %s (%s)",
                        run.job.verdict(),
                        is_detected ? "detects" : "does not detect",
                        run.case_data.fault_site[run.fault]
                        ));
      if (run.mode == RES_PATTERN_MODE) begin
        if (is_detected) detected++;
        else undetected++;
      end
    end
    foreach (cases[k]) begin
      int count = 0;
      foreach (cases[k].fault_ids[i]) count += cases[k].runs_in_all(cases[k].fault_ids[i]);
      result($sformatf(
             "%s: %0d faults at the failing patterns and bits kyupy predicts", cases[k].name, count
             ));
    end
    result($sformatf(
           "%0d detected faults reported, %0d undetected faults passed, %0d fail records",
           detected,
           undetected,
           records_checked
           ));
    check_tables();
    require(detected > 0 && undetected > 0, "detected and undetected faults run");
    require(records_checked > 0, "fail records compared with kyupy");
    require(runs.size() > 0 && runs_checked == runs.size(), "every faulty-core job checked");
    require(env.jobs_checked == runs.size(), "every job checked against the reference model");
  endtask

  // Faults listed for bit mode alone, after the good cores. +SLICE and
  // +SLICES split the list across simulations, taking every SLICES-th fault.
  task automatic test_bit_faults();
    sgi_core_run runs         [$];
    int          slice = 0;
    int          slices = 1;
    int          position = 0;
    int          planned      [string];
    int          matched      [string];
    sgi_core_run final_runs   [$];
    int          repeated = 0;
    int          jobs_run;
    void'($value$plusargs("SLICE=%d", slice));
    void'($value$plusargs("SLICES=%d", slices));
    if (slices < 1 || slice < 0 || slice >= slices) begin
      sgi_report::fail(name, $sformatf("slice %0d of %0d", slice, slices));
      return;
    end
    load_cases();
    setup_log();

    // Pick the good cores and this slice of the faults
    foreach (cases[k]) begin
      sgi_core_run run = new(cases[k], RES_BIT_MODE, 0);
      runs.push_back(run);
    end
    foreach (cases[k]) begin
      planned[cases[k].name] = 0;
      matched[cases[k].name] = 0;
      foreach (cases[k].fault_ids[i]) begin
        int fault = cases[k].fault_ids[i];
        if (cases[k].fault_modes[fault] != "2") continue;
        if (position++ % slices != slice) continue;
        require(cases[k].fault_detected[fault], $sformatf(
                "%s: fault %0d of the bit-mode list is detected", cases[k].name, fault));
        begin
          sgi_core_run run = new(cases[k], RES_BIT_MODE, fault);
          runs.push_back(run);
        end
        planned[cases[k].name]++;
      end
      require(planned[cases[k].name] > 0, $sformatf(
              "%s: bit-mode faults in slice %0d of %0d", cases[k].name, slice, slices));
      if (slices == 1) begin
        require(planned[cases[k].name] >= BIT_SAMPLE, $sformatf(
                "%s: at least %0d bit-mode faults", cases[k].name, BIT_SAMPLE));
      end
    end
    sgi_report::info(name, $sformatf(
                     "slice %0d of %0d: %0d jobs, %0d of them faulty",
                     slice,
                     slices,
                     runs.size(),
                     runs.size() - cases.size()
                     ));

    // Allow each round of sixteen jobs 10,000 cycles, and as much again for runs repeated alone
    if (env.watchdog_limit < 10000 * (runs.size() / NCH + 2) + 5000 * MAX_REPEATS) begin
      env.watchdog_limit = 10000 * (runs.size() / NCH + 2) + 5000 * MAX_REPEATS;
    end
    allow_drops = 1;
    final_runs  = runs;
    run_all(runs);

    // Run a job again, four and then one at a time, when the log dropped records of it
    for (int pass = 0; pass < 2; pass++) begin
      sgi_core_run again[$];
      int          where[$];
      foreach (final_runs[i]) begin
        sgi_core_run run;
        if (final_runs[i].complete) continue;
        if (repeated == MAX_REPEATS) break;
        run = new(final_runs[i].case_data, RES_BIT_MODE, final_runs[i].fault);
        where.push_back(i);
        again.push_back(run);
        repeated++;
      end
      if (again.size() == 0) break;
      sgi_report::info(name, $sformatf(
                       "%0d jobs whose log dropped records run again, %0d at a time",
                       again.size(),
                       pass == 0 ? NCH / 4 : 1
                       ));
      run_all(again, pass == 0 ? NCH / 4 : 1);
      foreach (again[i]) begin
        again[i].matched &= final_runs[where[i]].matched;
        final_runs[where[i]] = again[i];
        jobs_run++;
      end
    end

    // Good cores pass, every fault fails where kyupy says
    foreach (final_runs[i]) begin
      sgi_core_run run = final_runs[i];
      sgi_report::check(run.complete, run.job.name, $sformatf(
                        "the log dropped %0d records of the job's last run", run.job.overflow_count
                        ));
      if (run.fault == 0) begin
        sgi_report::check(run.job.verdict() == VD_PASS, run.job.name,
                          "good gate-level core did not pass");
        continue;
      end
      sgi_report::check(run.job.verdict() == VD_FAIL, run.job.name, $sformatf(
                        "VERDICT %0d for a fault that kyupy detects (%s)",
                        run.job.verdict(),
                        run.case_data.fault_site[run.fault]
                        ));
      if (run.matched && run.job.verdict() == VD_FAIL) matched[run.case_data.name]++;
      else begin
        sgi_report::info(
            run.job.name, $sformatf(
            "fault %0d (%s) does not match kyupy", run.fault, run.case_data.fault_site[run.fault]));
      end
    end
    foreach (cases[k]) begin
      result($sformatf(
             "%s: %0d of %0d faults matched kyupy in bit mode",
             cases[k].name,
             matched[cases[k].name],
             planned[cases[k].name]
             ));
    end
    result($sformatf(
           "%0d fail records compared with kyupy, %0d jobs run again after the log dropped records",
           records_checked,
           repeated
           ));
    check_tables();
    jobs_run += runs.size();
    require(records_checked > 0, "fail records compared with kyupy");
    require(runs_checked == jobs_run, "every job checked");
    require(env.jobs_checked == jobs_run, "every job checked against the reference model");
  endtask

  function void compressed_cases(ref sgi_core_case found[$]);
    found.delete();
    foreach (cases[k]) if (cases[k].compressed) found.push_back(cases[k]);
    require(found.size() > 0, "a compressed core in the case files");
  endfunction

  // Parallel INTEST around the decompressor: PASS with the predicted signature
  task automatic test_comp_bypass();
    sgi_core_case comp[$];
    sgi_core_run  runs[$];
    load_cases();
    setup_log();
    compressed_cases(comp);
    foreach (comp[k]) begin
      sgi_core_run run = new(comp[k], CASE_PROG_BYPASS, 0);
      require(run.expected().verdict == VD_PASS, $sformatf(
              "%s: the case file predicts PASS for the bypass program", comp[k].name));
      runs.push_back(run);
    end
    run_all(runs);
    foreach (runs[i]) begin
      sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].job.name,
                        "good compressed core did not pass through the decompressor bypass");
      result($sformatf(
             "%s: bypass program PASS with signature %h",
             runs[i].case_data.name,
             runs[i].job.sig
             ));
    end
    check_tables();
    require(runs.size() > 0 && runs_checked == runs.size(), "every bypass job checked");
    require(env.jobs_checked == runs.size(), "every job checked against the reference model");
  endtask

  // The compressed program with and without its DCMP, side by side on the good core.
  // Without ENABLE and UPDATE the decompressor loads a state that kyupy gives as extra.
  task automatic test_comp_no_update();
    sgi_core_case comp[$];
    sgi_core_run  runs[$];
    load_cases();
    setup_log();
    compressed_cases(comp);
    foreach (comp[k]) begin
      sgi_core_run with_dcmp = new(comp[k], RES_CORE_MODE, 0);
      sgi_core_run without = new(comp[k], CASE_PROG_NO_UPDATE, 0);
      require(with_dcmp.expected().verdict == VD_PASS, $sformatf(
              "%s: the case file predicts PASS for the compressed program", comp[k].name));
      require(without.expected().verdict == VD_FAIL && without.expected().fail_count > 0,
              $sformatf("%s: the case file predicts FAIL without DCMP", comp[k].name));
      require(comp[k].extra_loads.size() > 0, $sformatf(
              "%s: extra states for the program without DCMP", comp[k].name));
      runs.push_back(with_dcmp);
      runs.push_back(without);
    end
    run_all(runs);
    foreach (runs[i]) begin
      int want = runs[i].program_number == CASE_PROG_NO_UPDATE ? VD_FAIL : VD_PASS;
      sgi_report::check(runs[i].job.verdict() == want, runs[i].job.name, $sformatf(
                        "VERDICT %0d, expected %0d", runs[i].job.verdict(), want));
      result($sformatf(
             "%s: %s program VERDICT %0d, FAIL_COUNT %0d, signature %h",
             runs[i].case_data.name,
             program_name(runs[i].program_number),
             runs[i].job.verdict(),
             runs[i].job.fail_count,
             runs[i].job.sig
             ));
    end
    check_tables();
    require(runs.size() > 0 && runs_checked == runs.size(), "every compressed job checked");
    require(env.jobs_checked == runs.size(), "every job checked against the reference model");
  endtask
endclass
