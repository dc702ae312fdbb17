// Memory BIST dispatch tests

// An MBIST program with the cycle offsets of its steps, counted from the first cycle of the
// first step. The POLL is the only step whose length depends on the engine, and nothing
// holds or waits before the collecting SHIFT, so every offset is exact up to that SHIFT.
class sgi_bist_plan;
  sgi_program        prog;
  tb_march_e         algorithm;
  bit         [31:0] op_control;
  bit         [31:0] op_status;
  int                divide          = 2;
  int                width           = 1;
  // Run time of the timed steps before and after the POLL
  longint            before_poll;
  longint            after_poll;
  bit                polled;
  // Cycles of the update edges that load MBIST_CONTROL into the WIR and that apply the
  // start command. The engine is clocked from the first on.
  longint            control_loaded  = -1;
  longint            engine_start    = -1;

  // POLL
  int                poll_count;
  int                poll_interval;
  int                poll_limit;
  bit                poll_update;
  int                poll_width;
  int                poll_divide;
  bit         [31:0] poll_expect;
  bit         [31:0] poll_mask;

  // Status judge: acceptance value and the status bits it compares
  bit                judge_misr;
  int                judge_width;
  int                judge_cycles;
  bit         [31:0] accept_value;
  bit         [31:0] accept_care;
  bit         [63:0] misr_taps       = 64'h0000_0000_0000_001B;
  bit         [63:0] misr_seed       = 64'h0000_0000_0000_0001;
  bit         [63:0] check_value;

  // Collecting SHIFT, its first cycle counted after the POLL
  int                collect_width;
  int                collect_cycles;
  int                collect_divide;
  longint            collect_offset  = -1;

  function new(string name, sgi_bist_wrapper wrapper, tb_march_e algorithm);
    prog = new(name);
    prog.base_offset = 4 * urand(0, 3);
    this.algorithm = algorithm;
    op_control = wrapper.op_control;
    op_status = wrapper.op_status;
  endfunction

  local function void timed(longint cycles);
    if (polled) after_poll += cycles;
    else before_poll += cycles;
  endfunction

  local function longint now_offset();
    return polled ? after_poll : before_poll;
  endfunction

  function void port(int lanes, int wrck_divide);
    prog.port(lanes, lanes > 1, wrck_divide);
    width  = lanes;
    divide = wrck_divide;
  endfunction

  // Serial SHIFT of a value, bit 0 first
  local function void shift_value(int bits, bit [31:0] value);
    sgi_instr instr = prog.shift(bits, 0, 0, 0, 0);
    for (int p = 0; p < bits; p++) instr.stim[p] = 32'(value[p]);
    timed(bits * divide);
  endfunction

  function void load_wir(bit [31:0] opcode);
    if (width != 1) port(1, divide);
    prog.select(1);
    shift_value(sgi_bist_wrapper::WIR_BITS, opcode);
    prog.update();
    timed(2 * divide);
    prog.select(0);
  endfunction

  function void start_engine();
    load_wir(op_control);
    // Update edge of that WIR load, D cycles into its UPDATE
    control_loaded = before_poll - divide;
    shift_value(8, 32'h1 | (32'(algorithm) << 1));
    prog.update();
    engine_start = before_poll + divide;
    timed(2 * divide);
  endfunction

  function void poll(bit [31:0] status_opcode, int lanes, int count, int interval, int limit,
                     bit update = 0);
    load_wir(status_opcode);
    if (lanes != width) port(lanes, divide);
    poll_count = count;
    poll_interval = interval;
    poll_limit = limit;
    poll_update = update;
    poll_width = width;
    poll_divide = divide;
    poll_expect = 32'h4;
    poll_mask = ~32'h4;
    void'(prog.poll(count, interval, limit, 32'h0, poll_expect, poll_mask, update));
    polled = 1;
  endfunction

  // Status bits compared with the acceptance value, in bit mode or by MISR and CHECK
  function void judge(bit misr, int lanes, bit [31:0] value, bit [31:0] care);
    sgi_instr instr;
    judge_misr   = misr;
    accept_value = value;
    accept_care  = care;
    if (lanes != width) port(lanes, divide);
    judge_width  = lanes;
    judge_cycles = 32 / lanes;
    if (misr) prog.misr(misr_taps, misr_seed);
    prog.capture();
    timed(divide);
    instr = prog.shift(judge_cycles, 1, !misr, 2, 1, 32'h0);
    for (int p = 0; p < judge_cycles; p++) begin
      instr.expv[p]  = (value >> (p * lanes)) & low_mask(lanes);
      instr.maskv[p] = (~care >> (p * lanes)) & low_mask(lanes);
    end
    timed(judge_cycles * divide);
    if (misr) begin
      check_value = judge_signature(value);
      void'(prog.check(check_value));
    end
  endfunction

  // MISR over the judged cycles of a status value, masked bits entering as zero
  function bit [63:0] judge_signature(bit [31:0] status);
    bit [63:0] sig = misr_seed;
    for (int p = 0; p < judge_cycles; p++) begin
      bit [31:0] response = (status >> (p * judge_width)) & low_mask(judge_width);
      bit [31:0] mask = (~accept_care >> (p * judge_width)) & low_mask(judge_width);
      sig = (sig << 1) ^ (sig[63] ? misr_taps : 64'h0) ^ {32'h0, response & ~mask};
    end
    return sig;
  endfunction

  function void collect(bit [31:0] repair_opcode, int lanes, int bits);
    load_wir(repair_opcode);
    if (lanes != width) port(lanes, divide);
    prog.capture();
    timed(divide);
    collect_width  = lanes;
    collect_cycles = bits / lanes;
    collect_divide = divide;
    collect_offset = now_offset();
    void'(prog.shift(collect_cycles, 1, 0, 0, 0, 32'h0, 1));
    timed(collect_cycles * divide);
  endfunction

  function void finish();
    prog.end_program();
    prog.pack();
  endfunction

  // POLL timing
  function int attempt_length();
    return poll_divide * (1 + poll_count + 2 * poll_update) + 4;
  endfunction

  function longint attempt_first(int attempt);
    return before_poll + longint'(attempt - 1) * (attempt_length() + poll_interval);
  endfunction

  // Cycle of the attempt's WRCK capture edge
  function longint capture_edge(int attempt);
    return attempt_first(attempt) + wrck_low(poll_divide);
  endfunction

  function longint poll_length(int attempts);
    return longint'(attempts) * attempt_length() + longint'(attempts - 1) * poll_interval;
  endfunction
endclass

// An MBIST job and what the engine model predicts for it
class sgi_bist_run;
  string                   name;
  sgi_job                  job;
  sgi_bist_plan            plan;
  sgi_bist_wrapper         wrapper;
  // Predictions from the engine as the job found it
  int                      attempts;
  bit                      timeout;
  bit              [ 31:0] poll_resp;
  bit              [ 31:0] status;
  int                      fails;
  bit              [ 63:0] sig;
  bit                      repair            [$];
  bit              [127:0] records           [$];
  int                      record_width      [$];
  // Seen
  int                      held_on_pins           = -1;
  bit              [ 31:0] poll_attempts_reg;
  bit              [ 31:0] poll_resp_reg;
  bit              [ 31:0] hold_count_reg;
  bit                      repair_exact;
  // Collected with LOG_CTRL.EN clear: every DATA record counted as dropped
  bit                      log_off;

  function new(string name, sgi_job job, sgi_bist_plan plan, sgi_bist_wrapper wrapper);
    this.name = name;
    this.job = job;
    this.plan = plan;
    this.wrapper = wrapper;
  endfunction

  function void predict();
    sgi_bist_wrapper at_start;
    sgi_bist_engine  engine;
    sgi_bist_engine  seen;
    longint          need;
    if (!$cast(at_start, job.wrapper_at_start)) begin
      sgi_report::fail(name, "the job's wrapper has no BIST engine");
      return;
    end
    engine = at_start.engine.clone();
    need   = engine.run_length(plan.algorithm);

    // Let a run left over from an aborted job go on until the start command, because the
    // cells it writes meet the transition faults of the new run
    engine.advance(plan.engine_start - plan.control_loaded);

    // First attempt whose capture finds DONE; the engine is clocked from the start command on
    timeout  = 1;
    attempts = plan.poll_limit;
    for (int a = 1; a <= plan.poll_limit; a++) begin
      if (!engine.hang && plan.capture_edge(a) - plan.engine_start >= need) begin
        timeout  = 0;
        attempts = a;
        break;
      end
    end
    seen = engine.run_alone(plan.algorithm, plan.capture_edge(attempts) - plan.engine_start);
    poll_resp = seen.status() & low_mask(plan.poll_count * plan.poll_width);
    records.delete();
    record_width.delete();
    repair.delete();
    if (timeout) return;

    // Judge of the final status, then the repair register in DATA records
    status = seen.status();
    repair = seen.repair;
    fails = 0;
    sig = plan.judge_signature(status);
    if (plan.judge_misr) fails = sig != plan.check_value;
    else begin
      for (int p = 0; p < plan.judge_cycles; p++) begin
        bit [31:0] response = (status >> (p * plan.judge_width)) & low_mask(plan.judge_width);
        bit [31:0] expected = (plan.accept_value >> (p * plan.judge_width)) & low_mask(
            plan.judge_width
        );
        bit [31:0] care = (plan.accept_care >> (p * plan.judge_width)) & low_mask(plan.judge_width);
        bit [31:0] failing = (response ^ expected) & care;
        if (failing != 0) begin
          bit [127:0] rec = 0;
          fails++;
          rec[27:24]  = 4'(job.channel);
          rec[31:28]  = 4'd2;
          rec[55:32]  = 24'(p);
          rec[95:64]  = failing;
          rec[127:96] = response;
          records.push_back(rec);
          record_width.push_back(plan.judge_width);
        end
      end
    end
    for (int first = 0; first < repair.size(); first += 64) begin
      bit [127:0] rec = 0;
      int         count = repair.size() - first < 64 ? repair.size() - first : 64;
      rec[27:24] = 4'(job.channel);
      rec[31:28] = 4'd3;
      rec[55:32] = 24'(first / plan.collect_width);
      rec[63:56] = 8'(count);
      for (int i = 0; i < count; i++) rec[64+i] = repair[first+i];
      records.push_back(rec);
      record_width.push_back(32);
    end
  endfunction

  function int verdict();
    return fails > 0 ? VD_FAIL : VD_PASS;
  endfunction

  function int data_records();
    int count = 0;
    foreach (records[i]) count += records[i][31:28] == 3;
    return count;
  endfunction

  // First cycle of the POLL step on the pins
  function longint poll_first();
    return job.dispatch_cycle + 4 + plan.before_poll;
  endfunction

  function longint poll_end();
    return poll_first() + plan.poll_length(attempts);
  endfunction
endclass

class sgi_test_bist extends sgi_test_base;
  localparam bit [39:0] LOG_BASE = 40'h0500_0000;
  localparam int LOG_SIZE_LOG2 = 12;
  // Status bits of the judge: BUSY, FAIL, DONE, REPAIRABLE
  localparam bit [31:0] JUDGE_CARE = 32'hF;
  localparam bit [31:0] ACCEPT_CLEAN = 32'h4;
  localparam bit [31:0] ACCEPT_REPAIRED = 32'hE;

  int rounds;
  int runs_checked;
  int records_checked;
  int repairs_exact;
  int total_held;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "bist_pass": test_pass();
      "bist_repair": test_repair();
      "bist_unrepairable": test_unrepairable();
      "bist_timeout": test_timeout();
      "bist_abort_poll": test_abort_poll();
      "bist_collect_load": test_collect_load();
      "bist_beside_scan": test_beside_scan();
      "bist_model": test_model();
      "bist_log_off": test_log_off();
      "bist_dump_after_drop": test_dump_after_drop();
      default: super.body();
    endcase
  endtask

  // Engines

  function sgi_bist_engine make_engine(int memories, int rows, int cols, int field_bits);
    sgi_bist_engine engine = new(field_bits);
    repeat (memories) begin
      sgi_bist_memory memory = new(rows, cols, 2, 2);
      engine.add_memory(memory);
    end
    return engine;
  endfunction

  // 256-bit repair register on the serial port
  function sgi_bist_wrapper serial_engine(int c);
    sgi_bist_wrapper wrapper = new($sformatf("bist%0d", c), make_engine(8, 8, 16, 32), 1);
    return wrapper;
  endfunction

  // 264-bit repair register on 24 lanes: the last shift cycle closes two DATA records
  function sgi_bist_wrapper split_engine(int c);
    sgi_bist_wrapper wrapper = new($sformatf("bist%0d", c), make_engine(6, 16, 8, 44), 24);
    return wrapper;
  endfunction

  // 480-bit repair register on 24 lanes
  function sgi_bist_wrapper wide_engine(int c);
    sgi_bist_wrapper wrapper = new($sformatf("bist%0d", c), make_engine(12, 16, 8, 40), 24);
    return wrapper;
  endfunction

  // 4,096-bit repair register on 32 lanes
  function sgi_bist_wrapper large_engine(int c);
    sgi_bist_wrapper wrapper = new($sformatf("bist%0d", c), make_engine(64, 4, 8, 64), 32);
    return wrapper;
  endfunction

  function tb_cell_fault_e random_kind();
    return tb_cell_fault_e'(urand(0, 3));
  endfunction

  // Faults that the spares cover: whole rows, whole columns or single cells
  function void add_repairable(sgi_bist_wrapper wrapper, int memories);
    sgi_bist_engine engine = wrapper.engine;
    int             tries = 0;
    int             picked                  [$];
    while (picked.size() < memories &&
    tries++
    < 1000) begin
      int             m = urand(0, engine.memories.size() - 1);
      sgi_bist_memory memory = engine.memories[m];
      if (m inside {picked}) continue;
      picked.push_back(m);
      case (urand(
          0, 2
      ))
        0: begin
          int row = urand(0, memory.rows - 1);
          for (int c = 0; c < memory.cols; c += urand(1, 3))
          memory.add_fault(row, c, random_kind());
        end
        1: begin
          int col = urand(0, memory.cols - 1);
          for (int r = 0; r < memory.rows; r += urand(1, 2)) memory.add_fault(r, col, CELL_STUCK1);
          memory.add_fault(urand(0, memory.rows - 1), urand(0, memory.cols - 1), CELL_STUCK0);
        end
        default: begin
          repeat (urand(1, 4)) begin
              memory.add_fault(urand(0, memory.rows - 1), urand(0, memory.cols - 1), random_kind());
              end
        end
      endcase
    end
  endfunction

  // Five faults on distinct rows and columns, one more than two spare rows and two spare
  // columns can cover
  function void add_unrepairable(sgi_bist_wrapper wrapper);
    sgi_bist_memory memory = wrapper.engine.memories[urand(0, wrapper.engine.memories.size()-1)];
    int rows[$];
    int cols[$];
    for (int i = 0; i < memory.rows; i++) rows.push_back(i);
    for (int i = 0; i < memory.cols; i++) cols.push_back(i);
    rows.shuffle();
    cols.shuffle();
    for (int i = 0; i < 5; i++) begin
      memory.add_fault(rows[i], cols[i], i % 2 == 0 ? CELL_STUCK0 : CELL_STUCK1);
    end
  endfunction

  // Programs

  // Start, POLL, judge and collect, as the engine integration describes
  function sgi_bist_plan standard_plan(string plan_name, sgi_bist_wrapper wrapper,
                                       tb_march_e algorithm, bit wide_status, int interval,
                                       int limit, bit [31:0] accept, bit misr = 0, bit update = 0,
                                       int poll_count = -1);
    sgi_bist_plan plan = new(plan_name, wrapper, algorithm);
    bit           wide_repair = wrapper.repair_lanes > 1;
    plan.port(1, 2);
    plan.start_engine();
    if (wide_status) plan.poll(wrapper.op_status_wide, 32, 1, interval, limit, update);
    else begin
      if (poll_count < 0) poll_count = urand(0, 1) ? 3 : 32;
      plan.poll(wrapper.op_status, 1, poll_count, interval, limit, update);
    end
    if (wide_status) plan.judge(misr, 32, accept, JUDGE_CARE);
    else plan.judge(misr, 1, accept, JUDGE_CARE);
    plan.collect(wide_repair ? wrapper.op_repair_wide : wrapper.op_repair, wrapper.repair_lanes,
                 wrapper.engine.repair_length());
    plan.finish();
    return plan;
  endfunction

  function sgi_bist_run new_run(string run_name, int c, sgi_bist_wrapper wrapper,
                                sgi_bist_plan plan);
    sgi_bist_run run;
    sgi_job job = new_job(
        run_name,
        c,
        plan.prog,
        40'h60_0000_0000 + 40'(rounds) * 40'h100_0000 + 40'(c) * 40'h10_0000,
        plan.judge_misr ? RES_CORE_MODE : RES_BIT_MODE
    );
    job.cause_en = 16'h2001;
    env.agent[c].wrapper = wrapper;
    run = new(run_name, job, plan, wrapper);
    return run;
  endfunction

  task automatic setup_log();
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, 32'h1 | (32'(LOG_SIZE_LOG2) << 8));
    env.wr(A_LOG_RPTR, 0);
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (1 << LOG_SIZE_LOG2);
  endtask

  // Runs

  // Start MBIST runs and other jobs together, then check everything against the models
  task automatic run_round(sgi_bist_run runs[$], sgi_job others[$] = '{});
    sgi_job        jobs        [$];
    bit     [31:0] wptr_before;
    bit     [31:0] wptr;
    rounds++;
    env.read(A_LOG_WPTR, wptr_before);
    foreach (runs[i]) jobs.push_back(runs[i].job);
    foreach (others[i]) jobs.push_back(others[i]);
    sgi_report::info(name, $sformatf(
                     "round %0d: %0d MBIST jobs, %0d other jobs", rounds, runs.size(), others.size()
                     ));
    foreach (runs[i]) begin
      if (runs[i].job.timed) env.arm_timed(runs[i].job);
      else env.start_job(runs[i].job);
      runs[i].predict();
      sgi_report::info(runs[i].name, $sformatf(
                       "ch%0d: engine run %0d cycles, %0s after attempt %0d, status %h, %0d repair bits",
                       runs[i].job.channel,
                       runs[i].wrapper.engine.run_length(
                           runs[i].plan.algorithm
                       ),
                       runs[i].timeout ? "POLL_TIMEOUT" : "DONE",
                       runs[i].attempts,
                       runs[i].status,
                       runs[i].repair.size()
                       ));
    end
    foreach (others[i]) begin
      if (others[i].timed) env.arm_timed(others[i]);
      else env.start_job(others[i]);
    end
    finish_jobs(jobs, 150000);
    foreach (runs[i]) check_run(runs[i]);
    check_log(runs, others, wptr_before);
    env.read(A_LOG_WPTR, wptr);
    env.wr(A_LOG_RPTR, wptr);
  endtask

  task automatic read_poll_registers(sgi_bist_run run);
    int c = run.job.channel;
    env.chan_rd(c, R_POLL_ATTEMPTS, run.poll_attempts_reg);
    env.chan_rd(c, R_POLL_RESP, run.poll_resp_reg);
    env.chan_rd(c, R_HOLD_COUNT, run.hold_count_reg);
  endtask

  // Registers, outcome and pins of one finished run against the engine model
  task automatic check_run(sgi_bist_run run);
    sgi_job job = run.job;
    string  who = run.name;
    read_poll_registers(run);
    sgi_report::check(
        run.poll_attempts_reg == 32'(run.attempts), who, $sformatf(
        "POLL_ATTEMPTS %0d, the engine model gives %0d", run.poll_attempts_reg, run.attempts));
    sgi_report::check(run.poll_resp_reg == run.poll_resp, who, $sformatf(
                      "POLL_RESP %h, the engine model gives %h", run.poll_resp_reg, run.poll_resp));
    check_models(run);
    if (run.timeout) begin
      check_timeout(run);
      runs_checked++;
      return;
    end
    sgi_report::check(
        job.outcome() == OC_DONE && job.cause() == CA_DONE, who, $sformatf(
        "OUTCOME %s with %s, expected DONE", outcome_name(job.outcome()), cause_name(job.cause())));
    sgi_report::check(
        job.verdict() == run.verdict(), who, $sformatf(
        "VERDICT %0d, the status judge of the engine model gives %0d", job.verdict(), run.verdict()
        ));
    sgi_report::check(job.fail_count == 32'(run.fails), who, $sformatf(
                      "FAIL_COUNT %0d, expected %0d", job.fail_count, run.fails));
    if (run.plan.judge_misr) begin
      sgi_report::check(job.sig == run.sig, who, $sformatf(
                        "SIG %h, the engine model's status gives %h", job.sig, run.sig));
    end
    if (run.log_off) begin
      sgi_report::check(
          job.overflow_count == 32'(run.data_records()) && job.truncated() &&
                            job.cause_reg[CA_LOG_TRUNCATED],
          who, $sformatf(
          "log off: OVERFLOW_COUNT %0d TRUNCATED %0b CAUSE %h, expected the %0d DATA records counted and LOG_TRUNCATED",
          job.overflow_count,
          job.truncated(),
          job.cause_reg,
          run.data_records()
          ));
    end else begin
      sgi_report::check(
          job.overflow_count == 0 && !job.truncated() && !job.cause_reg[CA_LOG_TRUNCATED], who,
          $sformatf(
          "OVERFLOW_COUNT %0d TRUNCATED %0b: a DATA record was lost",
          job.overflow_count,
          job.truncated()
          ));
    end
    check_poll_pins(run);
    check_hold(run);

    // The pin-level engine ran once from the start command, was captured while busy, and
    // ended with the results of an uninterrupted run
    sgi_report::check(run.wrapper.engine.done && run.wrapper.engine.status() == run.status, who,
                      $sformatf(
                      "engine on the pins: DONE %0b, status %h, the uninterrupted run gives %h",
                      run.wrapper.engine.done,
                      run.wrapper.engine.status(),
                      run.status
                      ));
    sgi_report::check(same_bits(run.wrapper.engine.repair, run.repair), who,
                      "repair register on the pins differs from the uninterrupted run");
    require(run.wrapper.busy_captures > 0 || run.attempts == 1, $sformatf(
            "%s: status captured while the engine ran", who));
    runs_checked++;
  endtask

  // The scoreboard's reference model, running the same wrapper, agrees with this prediction
  function void check_models(sgi_bist_run run);
    sgi_job_prediction pred = run.job.pred;
    bit                same = pred.poll_attempts == run.attempts &&
        pred.poll_resp == run.poll_resp && pred.rsp.records.size() == run.records.size();
    for (int i = 0; same && i < run.records.size(); i++) begin
      bit [127:0] care = {128{1'b1}};
      if (run.records[i][31:28] == 2) care[127:96] = low_mask(run.record_width[i]);
      same = (pred.rsp.records[i] & care) == (run.records[i] & care);
    end
    sgi_report::check(same, run.name, $sformatf(
                      "reference model and engine model disagree: %0d and %0d attempts, POLL_RESP %h and %h, %0d and %0d records",
                      pred.poll_attempts,
                      run.attempts,
                      pred.poll_resp,
                      run.poll_resp,
                      pred.rsp.records.size(),
                      run.records.size()
                      ));
  endfunction

  // Capture of the first attempt and of the judge after the POLL, at the spec's cycles
  function void check_poll_pins(sgi_bist_run run);
    longint    first = run.poll_first();
    longint    after = run.poll_end();
    tb_frame_t f = env.frame(run.job.channel, first);
    tb_frame_t g = env.frame(run.job.channel, after);
    tb_frame_t gap = env.frame(run.job.channel, after - 1);
    sgi_report::check(
        f.capt === 1'b1 && f.sel === 1'b0 && env.frame(run.job.channel, first - 1).capt !== 1'b1,
        run.name, $sformatf(
        "POLL capture does not begin in cycle %0d (CaptureWR %b SelectWIR %b)", first, f.capt, f.sel
        ));
    sgi_report::check(g.capt === 1'b1 && {gap.wrck, gap.shift, gap.capt, gap.upd} === 4'b0,
                      run.name, $sformatf(
                      "judge capture not in cycle %0d after %0d attempts of %0d cycles and interval %0d (CaptureWR %b, gap WRCK %b)",
                      after,
                      run.attempts,
                      run.plan.attempt_length(),
                      run.plan.poll_interval,
                      g.capt,
                      gap.wrck
                      ));
  endfunction

  // Held cycles of the collecting SHIFT: extra WRCK-low cycles at the start of a period
  function int held_cycles(int c, longint first, int periods, int divide, output bit ok);
    int     rises = 0;
    int     lows = 0;
    longint cycle = first;
    ok = env.frame(c, first - 1).shift !== 1'b1;
    while (rises < periods && cycle <= env.last_cycle()) begin
      tb_frame_t f = env.frame(c, cycle);
      tb_frame_t p = env.frame(c, cycle - 1);
      if (f.shift !== 1'b1 || f.wrstn !== 1'b1) begin
        ok = 0;
        break;
      end
      if (f.wrck === 1'b0) lows++;
      else if (p.wrck === 1'b0) rises++;
      cycle++;
    end
    if (rises < periods) ok = 0;
    return lows - periods * wrck_low(divide);
  endfunction

  function void check_hold(sgi_bist_run run);
    bit ok;
    int held = held_cycles(
        run.job.channel,
        run.poll_end() + run.plan.collect_offset,
        run.plan.collect_cycles,
        run.plan.collect_divide,
        ok
    );
    sgi_report::check(ok, run.name, $sformatf(
                      "collecting SHIFT of %0d periods not found from cycle %0d",
                      run.plan.collect_cycles,
                      run.poll_end() + run.plan.collect_offset
                      ));
    if (!ok) return;
    run.held_on_pins = held;
    total_held += held;
    sgi_report::check(run.hold_count_reg == 32'(held), run.name, $sformatf(
                      "HOLD_COUNT %0d, held cycles on the pins %0d", run.hold_count_reg, held));
  endfunction

  function void check_timeout(sgi_bist_run run);
    sgi_job    job = run.job;
    longint    abort_at = run.poll_end();
    int        latency = wrstn_latency(job.channel, abort_at);
    tb_frame_t f = env.frame(job.channel, abort_at);
    sgi_report::check(
        job.outcome() == OC_ABORTED && job.cause() == CA_POLL_TIMEOUT && job.verdict() == VD_NONE,
        run.name, $sformatf(
        "OUTCOME %s with %s, VERDICT %0d, expected ABORTED with POLL_TIMEOUT",
        outcome_name(
            job.outcome()
        ),
        cause_name(
            job.cause()
        ),
        job.verdict()
        ));
    sgi_report::check(job.cause_reg[CA_POLL_TIMEOUT] && job.cause_reg[CA_DONE] == 0, run.name,
                      $sformatf("CAUSE %h without POLL_TIMEOUT or with DONE", job.cause_reg));
    sgi_report::check({f.wrck, f.sel, f.shift, f.capt, f.upd, f.dcmp} === '0, run.name, $sformatf(
                      "outputs not parked in the abort cycle %0d (WRCK %b SelectWIR %b ShiftWR %b CaptureWR %b UpdateWR %b dcmp_o %h)",
                      abort_at,
                      f.wrck,
                      f.sel,
                      f.shift,
                      f.capt,
                      f.upd,
                      f.dcmp
                      ));
    sgi_report::check(
        latency >= 0 && latency <= 64, run.name, $sformatf(
        "WRSTN asserted %0d cycles after the abort cycle %0d, requirement 64", latency, abort_at));
    if (latency > env.worst_abort_latency) env.worst_abort_latency = latency;
    result($sformatf(
           "%s: POLL_TIMEOUT after %0d attempts, abort cycle %0d, WRSTN low %0d cycles later, POLL_RESP %h",
           run.name,
           run.poll_attempts_reg,
           abort_at,
           latency,
           run.poll_resp_reg
           ));
  endfunction

  // Log of a round: each MBIST channel's judge records and DATA records exactly, and the other
  // jobs' records as the reference model's less the records that they left out
  task automatic check_log(sgi_bist_run runs[$], sgi_job others[$], bit [31:0] wptr_before);
    bit             ring_may_fill;
    bit     [ 31:0] wptr;
    bit     [127:0] logged                                      [NCH] [$];
    int             accounted                                   [NCH];
    longint         ring_records = longint'(1) << LOG_SIZE_LOG2;
    env.read(A_LOG_WPTR, wptr);
    for (bit [31:0] n = wptr_before; n != wptr; n++) begin
      bit [127:0] rec = env.mem.read_line(LOG_BASE + 40'(16 * (longint'(n) % ring_records)));
      logged[int'(rec[27:24])].push_back(rec);
    end
    foreach (runs[i]) begin
      int c = runs[i].job.channel;
      if (runs[i].log_off) continue;
      check_records(runs[i].name, logged[c], runs[i].records, runs[i].record_width, 0);
      if (!runs[i].timeout) check_repair(runs[i], logged[c]);
      accounted[c] += runs[i].records.size();
    end
    ring_may_fill = env.ring_could_fill(others, wptr, LOG_SIZE_LOG2);
    foreach (others[i]) begin
      sgi_job         job = others[i];
      int             c = job.channel;
      int             kept = job.pred.rsp.records.size() - int'(job.overflow_count);
      bit     [127:0] seen                                                          [$];
      for (int k = 0; k < kept && k < logged[c].size(); k++) seen.push_back(logged[c][k]);
      sgi_report::check(seen.size() == kept, job.name, $sformatf(
                        "%0d records in the log, %0d predicted and OVERFLOW_COUNT %0d",
                        logged[c].size(),
                        job.pred.rsp.records.size(),
                        job.overflow_count
                        ));
      void'(env.check_records(job, seen, env.data_loss_allowed(job, seen.size(), ring_may_fill)));
      records_checked += seen.size();
      accounted[c] += kept;
    end
    foreach (logged[c]) begin
      sgi_report::check(logged[c].size() == accounted[c], "log", $sformatf(
                        "ch%0d has %0d records in the log, its jobs account for %0d",
                        c,
                        logged[c].size(),
                        accounted[c]
                        ));
    end
  endtask

  function void check_records(string who, bit [127:0] seen[$], bit [127:0] expected[$],
                              int widths[$], int dropped);
    int logged = expected.size() - dropped;
    sgi_report::check(seen.size() == logged, who, $sformatf(
                      "%0d records in the log, %0d expected and %0d dropped",
                      seen.size(),
                      expected.size(),
                      dropped
                      ));
    for (int i = 0; i < seen.size() && i < logged; i++) begin
      bit [127:0] care = {128{1'b1}};
      if (expected[i][31:28] == 2) care[127:96] = low_mask(widths[i]);
      if ((seen[i] & care) != (expected[i] & care)) begin
        sgi_report::fail(who, $sformatf("log record %0d: %h, expected %h", i, seen[i], expected[i]
                         ));
      end
      records_checked++;
    end
  endfunction

  // Repair data reassembled from the DATA records in the channel's order
  function void check_repair(sgi_bist_run run, bit [127:0] seen[$]);
    bit rebuilt[$];
    int width = run.plan.collect_width;
    int problems = 0;
    foreach (seen[i]) begin
      int count = int'(seen[i][63:56]);
      if (seen[i][31:28] != 3) continue;
      if (int'(seen[i][55:32]) != rebuilt.size() / width || count < 1 || count > 64) begin
        problems++;
        sgi_report::fail(run.name, $sformatf(
                         "DATA record after %0d bits: POSITION %0d COUNT %0d, expected POSITION %0d",
                         rebuilt.size(),
                         seen[i][55:32],
                         count,
                         rebuilt.size() / width
                         ));
        continue;
      end
      for (int b = 0; b < count; b++) rebuilt.push_back(seen[i][64+b]);
      if (count < 64 && (seen[i][127:64] >> count) != 0) begin
        problems++;
        sgi_report::fail(run.name, $sformatf("DATA record payload not zero above COUNT %0d", count
                         ));
      end
    end
    run.repair_exact = problems == 0 && same_bits(rebuilt, run.repair);
    sgi_report::check(run.repair_exact, run.name, $sformatf(
                      "repair register of %0d bits from %0d collected bits differs from the engine model",
                      run.repair.size(),
                      rebuilt.size()
                      ));
    if (run.repair_exact) repairs_exact++;
  endfunction

  function bit same_bits(bit a[$], bit b[$]);
    if (a.size() != b.size()) return 0;
    foreach (a[i]) if (a[i] != b[i]) return 0;
    return 1;
  endfunction

  function int ones(bit bits[$]);
    int count = 0;
    foreach (bits[i]) count += bits[i];
    return count;
  endfunction

  function string describe(sgi_bist_run run);
    return $sformatf(
        "%s: %0d attempts, status %h, VERDICT %0d, %0d-bit repair register with %0d ones %s at W = %0d, HOLD_COUNT %0d, held on the pins %0d",
        run.name,
        run.poll_attempts_reg,
        run.status,
        run.job.verdict(),
        run.repair.size(),
        ones(
            run.repair
        ),
        run.repair_exact ? "collected exactly" : "NOT collected exactly",
        run.plan.collect_width,
        run.hold_count_reg,
        run.held_on_pins
    );
  endfunction

  // Mid-cycle waits on the pins
  task automatic wait_first_strobe(int c, int max_cycles, output longint first);
    longint limit = now_cycle() + max_cycles;
    first = -1;
    while (now_cycle() < limit) begin
      tb_frame_t f;
      @(negedge env.apb_vif.clk);
      f = env.frame(c, now_cycle() - 1);
      if ((f.wrck | f.sel | f.shift | f.capt | f.upd | f.occ_req) === 1'b1) begin
        first = now_cycle() - 1;
        return;
      end
    end
  endtask

  task automatic wait_mid_cycle(longint cycle);
    while (now_cycle() < cycle) @(negedge env.apb_vif.clk);
  endtask

  // Tests

  // Engine model against hand-worked cases

  function bit [31:0] field_value(sgi_bist_engine engine, int m);
    bit [31:0] value = 0;
    for (int b = 0; b < 32; b++) value[b] = engine.repair[m*engine.field_bits+b];
    return value;
  endfunction

  // WIR load through the wrapper's edges, as a program's SELECT, SHIFT and UPDATE would
  function void drive_wir(sgi_bist_wrapper wrapper, bit [31:0] opcode);
    for (int b = 0; b < sgi_bist_wrapper::WIR_BITS; b++) begin
      wrapper.rise(1, 0, 1, opcode[b], 0);
      wrapper.fall(0, 1);
    end
    wrapper.rise(0, 0, 1, 0, 0);
    wrapper.fall(1, 1);
  endfunction

  task automatic test_model();
    sgi_bist_engine        engine;
    sgi_bist_engine        done;
    sgi_bist_memory        memory;
    bit             [31:0] status;

    // Three faults in two rows: both spare rows, March C- reads seven failures
    engine = make_engine(1, 4, 8, 32);
    memory = engine.memories[0];
    memory.add_fault(1, 3, CELL_STUCK0);
    memory.add_fault(1, 5, CELL_STUCK1);
    memory.add_fault(2, 6, CELL_NO_RISE);
    sgi_report::check(engine.run_length(MARCH_C_MINUS) == 332, name, $sformatf(
                      "March C- on 32 cells takes %0d cycles, expected 4 + 320 + 8",
                      engine.run_length(
                          MARCH_C_MINUS
                      )
                      ));
    done = engine.run_alone(MARCH_C_MINUS, 331);
    sgi_report::check(!done.done && done.status() == 32'h0007_0103, name, $sformatf(
                      "status %h one cycle before DONE, expected 00070103", done.status()));
    done = engine.run_alone(MARCH_C_MINUS);
    sgi_report::check(done.done && done.status() == 32'h0007_010E, name, $sformatf(
                      "status %h after the run, expected 0007010E", done.status()));
    sgi_report::check(
        field_value(done, 0) == 32'h0000_00AD, name, $sformatf(
        "repair field %h for spare rows 1 and 2, expected 000000AD", field_value(done, 0)));

    // A failing column beside a failing cell: rows are tried first, so rows 0 and 1 and
    // columns 2 and 7
    engine = make_engine(1, 4, 8, 32);
    memory = engine.memories[0];
    for (int r = 0; r < 4; r++) memory.add_fault(r, 2, CELL_STUCK1);
    memory.add_fault(3, 7, CELL_STUCK0);
    done   = engine.run_alone(MATS_PLUS);
    status = done.status();
    sgi_report::check(field_value(done, 0) == 32'h0000_F565 && status[3:0] == 4'hE, name, $sformatf(
                      "repair field %h status %h, expected F565 and REPAIRABLE",
                      field_value(
                          done, 0
                      ),
                      done.status()
                      ));

    // Five faults on distinct rows and columns need five spares
    engine = make_engine(2, 8, 8, 32);
    for (int i = 0; i < 5; i++) engine.memories[1].add_fault(i, (3 * i + 1) % 8, CELL_STUCK1);
    done   = engine.run_alone(MARCH_X);
    status = done.status();
    sgi_report::check(field_value(done, 0) == 0 && field_value(done, 1
                      ) == 32'h3 && status[3:0] == 4'h6 && status[15:8] == 1, name, $sformatf(
                      "unrepairable memory: fields %h %h status %h",
                      field_value(
                          done, 0
                      ),
                      field_value(
                          done, 1
                      ),
                      done.status()
                      ));

    // A cell that cannot fall escapes MATS+ from an all-zero start, not March C-
    engine = make_engine(1, 4, 8, 32);
    memory = engine.memories[0];
    foreach (memory.cells[i]) memory.cells[i] = 0;
    memory.add_fault(2, 2, CELL_NO_FALL);
    status = engine.run_alone(MATS_PLUS).status();
    done   = engine.run_alone(MARCH_C_MINUS);
    sgi_report::check(status[1] == 0 && done.fail, name,
                      "MATS+ and March C- on a cell that cannot fall");

    // Hang mode: still busy long after the run length
    engine.hang = 1;
    done = engine.run_alone(MARCH_C_MINUS, 10 * engine.run_length(MARCH_C_MINUS));
    sgi_report::check(!done.done && done.running, name, "engine in hang mode finished");

    // Through the wrapper: start command, status captured and shifted every few cycles, then
    // the repair register out of 24 lanes, bit b in cycle b / 24 on lane b mod 24
    begin
      sgi_bist_wrapper wrapper = wide_engine(0);
      sgi_bist_engine  alone;
      int              captures = 0;
      bit              out                      [$];
      add_repairable(wrapper, 6);
      alone = wrapper.engine.run_alone(MARCH_Y);
      drive_wir(wrapper, wrapper.op_control);
      for (int b = 0; b < 8; b++) begin
        wrapper.rise(1, 0, 0, b == 0 || b == 1 || b == 2, 0);
        wrapper.fall(0, 0);
      end
      wrapper.rise(0, 0, 0, 0, 0);
      wrapper.fall(1, 0);
      wrapper.clock_cycles(3);
      drive_wir(wrapper, wrapper.op_status);
      while (!wrapper.engine.done && captures < 10000) begin
        wrapper.clock_cycles(urand(1, 9));
        wrapper.rise(0, 1, 0, 0, 0);
        wrapper.fall(0, 0);
        for (int b = 0; b < 5; b++) begin
          wrapper.rise(1, 0, 0, 1, 0);
          wrapper.fall(0, 0);
        end
        captures++;
      end
      sgi_report::check(
          wrapper.engine.algorithm == MARCH_Y && wrapper.engine.done &&
                            wrapper.engine.status() == alone.status() &&
                            same_bits(
          wrapper.engine.repair, alone.repair), name, $sformatf(
          "engine captured %0d times: status %h, uninterrupted %h",
          captures,
          wrapper.engine.status(),
          alone.status()
          ));
      drive_wir(wrapper, wrapper.op_repair_wide);
      wrapper.rise(0, 1, 0, 0, 0);
      for (int p = 0; p < 20; p++) begin
        wrapper.fall(0, 0);
        for (int l = 0; l < 24; l++) out.push_back(wrapper.wpo[l]);
        wrapper.rise(1, 0, 0, 0, 0);
      end
      sgi_report::check(same_bits(out, alone.repair) && ones(out) > 0, name,
                        "repair register out of 24 lanes not in register order");
      result($sformatf(
             "engine captured %0d times during its run of %0d cycles, status %h, %0d repair bits in register order",
             captures,
             alone.run_length(
                 MARCH_Y
             ),
             alone.status(),
             out.size()
             ));
    end
  endtask

  // Fault-free engines on two channels, serial and 32-lane status, serial and 24-lane repair
  task automatic test_pass();
    sgi_bist_run runs[$];
    setup_log();
    begin
      sgi_bist_wrapper wrapper = serial_engine(1);
      runs.push_back(new_run(
                     "clean_serial",
                     1,
                     wrapper,
                     standard_plan(
                         "clean_serial", wrapper, MARCH_C_MINUS, 0, 64, 200, ACCEPT_CLEAN)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = wide_engine(3);
      runs.push_back(new_run(
                     "clean_wide",
                     3,
                     wrapper,
                     standard_plan(
                         "clean_wide", wrapper, MARCH_X, 1, 0, 400, ACCEPT_CLEAN)
                     ));
    end
    run_round(runs);
    foreach (runs[i]) begin
      sgi_report::check(runs[i].job.verdict() == VD_PASS, runs[i].name,
                        "fault-free engine did not pass");
      sgi_report::check(ones(runs[i].repair) == 0, runs[i].name,
                        "the model gives repair data for a fault-free memory");
      result(describe(runs[i]));
    end
    require(runs_checked == runs.size() && repairs_exact == runs.size(),
            "every fault-free run checked and its repair register collected");
    require(env.jobs_checked == runs.size(), "every job checked by the environment");
  endtask

  // Repairable memories: PASS under the repair acceptance, repair data exact
  task automatic test_repair();
    sgi_bist_run runs[$];
    setup_log();
    begin
      sgi_bist_wrapper wrapper = serial_engine(1);
      add_repairable(wrapper, 4);
      runs.push_back(new_run(
                     "repair_serial",
                     1,
                     wrapper,
                     standard_plan(
                         "repair_serial", wrapper, MARCH_C_MINUS, 0, 40, 200, ACCEPT_REPAIRED, 0, 1)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = wide_engine(6);
      add_repairable(wrapper, 7);
      runs.push_back(new_run(
                     "repair_wide",
                     6,
                     wrapper,
                     standard_plan(
                         "repair_wide", wrapper, MARCH_Y, 1, 1, 400, ACCEPT_REPAIRED)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = serial_engine(11);
      add_repairable(wrapper, 2);
      runs.push_back(new_run(
                     "repair_misr",
                     11,
                     wrapper,
                     standard_plan(
                         "repair_misr", wrapper, MATS_PLUS, 0, 25, 200, ACCEPT_REPAIRED, 1)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = split_engine(13);
      add_repairable(wrapper, 3);
      runs.push_back(new_run(
                     "repair_split",
                     13,
                     wrapper,
                     standard_plan(
                         "repair_split", wrapper, MARCH_X, 1, 6, 300, ACCEPT_REPAIRED)
                     ));
    end
    run_round(runs);
    foreach (runs[i]) begin
      require(runs[i].status[1] && runs[i].status[3], $sformatf(
              "%s: the engine model finds the memories failing and repairable", runs[i].name));
      result(describe(runs[i]));
    end
    require(runs_checked == runs.size() && repairs_exact == runs.size(),
            "every repairable run checked and its repair register collected");
    require(env.jobs_checked == runs.size(), "every job checked by the environment");
  endtask

  // An unrepairable memory fails the status judge, in bit mode and by MISR and CHECK
  task automatic test_unrepairable();
    sgi_bist_run runs[$];
    setup_log();
    begin
      sgi_bist_wrapper wrapper = serial_engine(2);
      add_repairable(wrapper, 2);
      add_unrepairable(wrapper);
      runs.push_back(new_run(
                     "unrepairable_bit",
                     2,
                     wrapper,
                     standard_plan(
                         "unrepairable_bit", wrapper, MARCH_C_MINUS, 0, 50, 200, ACCEPT_REPAIRED)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = wide_engine(7);
      add_unrepairable(wrapper);
      runs.push_back(new_run(
                     "unrepairable_misr",
                     7,
                     wrapper,
                     standard_plan(
                         "unrepairable_misr", wrapper, MARCH_C_MINUS, 1, 3, 400, ACCEPT_REPAIRED, 1)
                     ));
    end
    run_round(runs);
    foreach (runs[i]) begin
      require(runs[i].status[1] && !runs[i].status[3], $sformatf(
              "%s: the engine model finds the memory unrepairable", runs[i].name));
      sgi_report::check(runs[i].job.verdict() == VD_FAIL && runs[i].job.cause_reg[CA_FAIL],
                        runs[i].name, "unrepairable memory did not end with verdict FAIL");
      result(describe(runs[i]));
    end
    require(runs_checked == runs.size() && repairs_exact == runs.size(),
            "every unrepairable run checked and its repair register collected");
    require(env.jobs_checked == runs.size(), "every job checked by the environment");
  endtask

  // Engines that never finish: POLL_TIMEOUT after LIMIT attempts
  task automatic test_timeout();
    sgi_bist_run runs[$];
    setup_log();
    begin
      sgi_bist_wrapper wrapper = serial_engine(4);
      wrapper.engine.hang = 1;
      runs.push_back(new_run(
                     "hang_serial",
                     4,
                     wrapper,
                     standard_plan(
                         "hang_serial", wrapper, MARCH_C_MINUS, 0, 20, 6, ACCEPT_CLEAN)
                     ));
    end
    begin
      sgi_bist_wrapper wrapper = wide_engine(10);
      wrapper.engine.hang = 1;
      add_repairable(wrapper, 3);
      runs.push_back(new_run(
                     "hang_wide",
                     10,
                     wrapper,
                     standard_plan(
                         "hang_wide", wrapper, MARCH_X, 1, 0, 9, ACCEPT_CLEAN)
                     ));
    end
    run_round(runs);
    foreach (runs[i]) begin
      require(runs[i].timeout, $sformatf("%s: the engine model never finishes", runs[i].name));
      sgi_report::check(
          runs[i].poll_attempts_reg == 32'(runs[i].plan.poll_limit), runs[i].name, $sformatf(
          "POLL_ATTEMPTS %0d, LIMIT %0d", runs[i].poll_attempts_reg, runs[i].plan.poll_limit));
    end
    require(runs_checked == runs.size(), "every timeout run checked");
    require(env.jobs_checked == runs.size(), "every job checked by the environment");
  endtask

  // Host ABORT in each part of a POLL attempt, then the same program again on the channel
  task automatic test_abort_poll();
    string labels[4] = '{"capture", "shift", "gap", "interval"};
    int    again_passed = 0;
    setup_log();
    foreach (labels[k]) begin
      int              c = 4 * k + 1;
      sgi_bist_wrapper wrapper = serial_engine(c);
      sgi_bist_plan    plan;
      sgi_bist_run     run;
      sgi_bist_run     again;
      sgi_bist_run     again_runs                 [$];
      longint          first;
      longint          attempt_two;
      longint          target;
      int              length;
      add_repairable(wrapper, 2);
      plan = standard_plan($sformatf("abort_%s", labels[k]), wrapper, MARCH_C_MINUS, 0, 40, 200,
                           ACCEPT_REPAIRED);
      run = new_run($sformatf("abort_%s", labels[k]), c, wrapper, plan);
      run.job.expect_cause = CA_HOST_ABORT;
      env.start_job(run.job);
      run.predict();
      require(!run.timeout && run.attempts >= 3, $sformatf(
              "%s: the engine still runs after the second attempt", run.name));
      wait_first_strobe(c, 20000, first);
      require(first >= 0, $sformatf("%s: first strobe seen", run.name));
      if (first < 0) begin
        env.abort_job(run.job);
        env.wait_job(run.job, 5000);
        continue;
      end

      // Cycle of the abort inside the second attempt
      length = plan.attempt_length();
      attempt_two = first + plan.attempt_first(2);
      case (labels[k])
        "capture": target = attempt_two + urand(0, plan.poll_divide - 1);
        "shift":
        target = attempt_two + plan.poll_divide + urand(0, plan.poll_count * plan.poll_divide - 1);
        "gap": target = attempt_two + length - 4 + urand(0, 3);
        default: target = attempt_two + length + urand(1, plan.poll_interval - 6);
      endcase
      sgi_report::info(name, $sformatf(
                       "%s on ch%0d: attempt 2 from cycle %0d, %0d cycles and interval %0d, abort cycle %0d",
                       run.name,
                       c,
                       attempt_two,
                       length,
                       plan.poll_interval,
                       target
                       ));
      wait_mid_cycle(target - 3);
      env.abort_job(run.job);
      sgi_report::check(run.job.abort_cycle == target, run.name, $sformatf(
                        "abort cycle %0d, planned %0d", run.job.abort_cycle, target));
      env.wait_job(run.job, 5000);
      env.check_job(run.job);
      check_latency(run.job);
      read_poll_registers(run);
      sgi_report::check(run.job.outcome() == OC_ABORTED && run.job.cause() == CA_HOST_ABORT,
                        run.name, $sformatf(
                        "OUTCOME %s with %s, expected ABORTED with HOST_ABORT",
                        outcome_name(
                            run.job.outcome()
                        ),
                        cause_name(
                            run.job.cause()
                        )
                        ));
      if (target > attempt_two && target + 4 < first + plan.attempt_first(3)) begin
        sgi_report::check(run.poll_attempts_reg == 2, run.name, $sformatf(
                          "POLL_ATTEMPTS %0d after an abort in attempt 2", run.poll_attempts_reg));
      end

      // The same program on the same channel runs to the end
      again = new_run(
          $sformatf(
              "again_%s", labels[k]
          ),
          c,
          wrapper,
          standard_plan(
              $sformatf("again_%s", labels[k]), wrapper, MARCH_C_MINUS, 0, 40, 200, ACCEPT_REPAIRED)
      );
      again_runs.push_back(again);
      run_round(again_runs);
      if (again.job.verdict() == VD_PASS && again.repair_exact) again_passed++;
      result($sformatf(
             "%s: abort cycle %0d in the %s of attempt 2, WRSTN low %0d cycles later, POLL_ATTEMPTS %0d; again: %s",
             run.name,
             run.job.abort_cycle,
             labels[k],
             wrstn_latency(
                 c, run.job.abort_cycle
             ),
             run.poll_attempts_reg,
             describe(
                 again
             )
             ));
    end
    require(again_passed == $size(labels), "every channel ran its program again after the abort");
    require(env.jobs_checked == 2 * $size(labels), "every aborted job and its repeat checked");
  endtask

  // Four 4,096-bit repair dumps at 32 lanes and D = 2 together, beside a failing bit-mode scan,
  // with the log's AW and W channels mostly stalled
  task automatic test_collect_load();
    sgi_bist_run runs                              [$];
    sgi_job      others                            [$];
    int          channels                          [4] = '{0, 4, 8, 12};
    int          held_total = 0;
    int          poll_count = urand(0, 1) ? 3 : 32;
    longint      start_time;
    setup_log();
    env.mem.awready_pct = 15;
    env.mem.wready_pct  = 20;
    env.mem.bdelay_min  = 20;
    env.mem.bdelay_max  = 120;
    foreach (channels[i]) begin
      int              c = channels[i];
      sgi_bist_wrapper wrapper = large_engine(c);
      add_repairable(wrapper, 24);
      runs.push_back(new_run(
                     $sformatf(
                         "dump%0d", i
                     ),
                     c,
                     wrapper,
                     standard_plan(
                         $sformatf(
                             "dump%0d", i
                         ),
                         wrapper,
                         MATS_PLUS,
                         0,
                         8,
                         100,
                         ACCEPT_REPAIRED,
                         0,
                         0,
                         poll_count)
                     ));
    end

    // Dispatch the four together, so that their dumps meet on the write channel
    start_time = timer_now() + 4000;
    foreach (runs[i]) begin
      runs[i].job.timed = 1;
      runs[i].job.start_time = 64'(start_time);
    end
    begin
      int           c = 2;
      sgi_gen_cfg   cfg = random_cfg(RES_BIT_MODE);
      sgi_core_base core = env.agent[c].wrapper.core;
      sgi_job       job;
      cfg.num_patterns = 4;
      cfg.mask_pct = 0;
      cfg.atspeed_pct = 0;
      cfg.divide = 2;
      core.clear_faults();
      for (int j = 0; j < core.total_bits(); j += 3) core.add_fault(j, urand(0, 1));
      job = new_job("scan_fail", c, scan_program(c, cfg, "scan_fail"), 40'h61_0000_0000,
                    RES_BIT_MODE);
      job.cause_en = 16'hE001;
      job.timed = 1;
      job.start_time = 64'(start_time + 200);
      others.push_back(job);
    end
    run_round(runs, others);
    foreach (runs[i]) begin
      sgi_report::check(runs[i].hold_count_reg != 0, runs[i].name,
                        "HOLD_COUNT zero while four channels collect under write back-pressure");
      held_total += int'(runs[i].hold_count_reg);
      result(describe(runs[i]));
    end
    sgi_report::check(others[0].verdict() == VD_FAIL, "scan_fail", "failing scan did not fail");
    result($sformatf(
           "scan_fail: VERDICT %0d, %0d fail records predicted, OVERFLOW_COUNT %0d",
           others[0].verdict(),
           others[0].pred.rsp.records.size(),
           others[0].overflow_count
           ));
    result($sformatf(
           "%0d DATA and fail records compared, %0d held cycles in all, AW ready 15%%, W ready 20%%",
           records_checked,
           held_total
           ));
    env.mem.awready_pct = 80;
    env.mem.wready_pct  = 80;
    require(runs_checked == runs.size() && repairs_exact == runs.size(),
            "every 4,096-bit repair register collected exactly");
    require(env.jobs_checked == runs.size() + others.size(),
            "every job checked by the environment");
  endtask

  // Repair data collected with the log disabled is counted as lost, never silently dropped
  task automatic test_log_off();
    sgi_bist_run runs[$];
    bit [31:0] wptr;
    env.wr(A_LOG_CTRL, 32'(LOG_SIZE_LOG2) << 8);
    env.read(A_LOG_WPTR, wptr);
    begin
      sgi_bist_wrapper wrapper = wide_engine(8);
      add_repairable(wrapper, 4);
      runs.push_back(new_run(
                     "log_off",
                     8,
                     wrapper,
                     standard_plan(
                         "log_off", wrapper, MARCH_C_MINUS, 0, 30, 300, ACCEPT_CLEAN)
                     ));
      runs[0].log_off = 1;
    end
    run_round(runs);
    sgi_report::check(env.mem.wr_records == 0, name, $sformatf(
                      "%0d records written with the log disabled", env.mem.wr_records));
    sgi_report::check(runs[0].job.verdict() == VD_FAIL && runs[0].fails > 0, runs[0].name,
                      "failing memory under the clean acceptance did not fail");
    result($sformatf(
           "%s: VERDICT %0d, FAIL_COUNT %0d, OVERFLOW_COUNT %0d for %0d DATA records, TRUNCATED %0b, CAUSE %h",
           runs[0].name,
           runs[0].job.verdict(),
           runs[0].job.fail_count,
           runs[0].job.overflow_count,
           runs[0].data_records(),
           runs[0].job.truncated(),
           runs[0].job.cause_reg
           ));
    require(runs_checked == 1, "log-off run checked");
    require(env.jobs_checked == 1, "every job checked by the environment");
  endtask

  // A scan core test beside an MBIST job, each checked against its own model
  task automatic test_beside_scan();
    sgi_bist_run runs  [$];
    sgi_job      others[$];
    setup_log();
    begin
      sgi_bist_wrapper wrapper = wide_engine(9);
      add_repairable(wrapper, 3);
      runs.push_back(new_run(
                     "mbist",
                     9,
                     wrapper,
                     standard_plan(
                         "mbist", wrapper, MARCH_C_MINUS, 0, 30, 300, ACCEPT_REPAIRED, 1)
                     ));
    end
    begin
      sgi_job job = new_job(
          "scan_core",
          5,
          short_scan(
              5, RES_CORE_MODE, "scan_core", 3
          ),
          40'h62_0000_0000,
          RES_CORE_MODE
      );
      job.cause_en = 16'h2001;
      others.push_back(job);
    end
    begin
      int           c = 14;
      sgi_core_base core = env.agent[c].wrapper.core;
      sgi_job       job;
      core.clear_faults();
      repeat (3) core.add_fault(urand(0, core.total_bits() - 1), urand(0, 1));
      job = new_job(
          "scan_bits",
          c,
          short_scan(
              c, RES_BIT_MODE, "scan_bits", 2
          ),
          40'h63_0000_0000,
          RES_BIT_MODE
      );
      others.push_back(job);
    end
    run_round(runs, others);
    foreach (others[i]) begin
      sgi_report::check(others[i].outcome() == OC_DONE, others[i].name,
                        "scan job did not end DONE");
      result($sformatf(
             "%s: VERDICT %0d, SIG %h, FAIL_COUNT %0d beside the MBIST job",
             others[i].name,
             others[i].verdict(),
             others[i].sig,
             others[i].fail_count
             ));
    end
    result(describe(runs[0]));
    require(runs_checked == 1 && repairs_exact == 1, "MBIST run checked and its repair collected");
    require(env.jobs_checked == 3, "every job checked by the environment");
  endtask
  // A failing bit-mode scan and a 4,096-bit repair dump in one job, with the log's AW and W
  // channels held back so that the scan's fail records are dropped for want of staging
  task automatic test_dump_after_drop();
    int                        patterns = 40;
    int                        c = urand(0, NCH - 1);
    sgi_bist_wrapper           wrapper = large_engine(c);
    sgi_core_base              core = wrapper.core;
    int                        lanes = core.num_chains();
    int                        depth = core.max_len();
    sgi_bist_plan              plan = new("dump_after_drop", wrapper, MATS_PLUS);
    sgi_instr                  unloads                                           [$];
    sgi_wrapper_model          good;
    sgi_job_prediction         good_run;
    sgi_bist_run               run;
    sgi_job                    job;
    sgi_job                    jobs                                              [$];
    sgi_rsp_model              rsp;
    bit                [ 31:0] wptr_before;
    bit                [ 31:0] wptr;
    bit                [127:0] seen                                              [$];
    bit                [127:0] engine_data                                       [$];
    int                        first_data = -1;
    int                        fail_records = 0;
    int                        fails_logged = 0;
    int                        data_logged = 0;
    int                        k = 0;
    setup_log();
    add_repairable(wrapper, 24);
    core.clear_faults();
    for (int j = 0; j < core.total_bits(); j++) core.add_fault(j, urand(0, 1));

    // Scan the core chains, each load unloading the pattern before it
    plan.port(1, 2);
    plan.load_wir(wrapper.op_intest_parallel);
    plan.port(lanes, 2);
    for (int p = 0; p <= patterns; p++) begin
      sgi_instr shift;
      if (p < patterns) plan.prog.pattern(p + 1);
      shift = plan.prog.shift(depth, 0, p > 0, 0, p > 0);
      foreach (shift.stim[n]) shift.stim[n] = $urandom() & low_mask(lanes);
      if (p > 0) unloads.push_back(shift);
      if (p < patterns) plan.prog.capture();
    end

    // Start the engine, POLL, judge and collect in the same job
    plan.start_engine();
    plan.poll(wrapper.op_status, 1, 3, 8, 100);
    plan.judge(0, 1, ACCEPT_REPAIRED, JUDGE_CARE);
    plan.collect(wrapper.op_repair_wide, wrapper.repair_lanes, wrapper.engine.repair_length());
    plan.finish();

    // Take the expected scan data from the fault-free core
    good = wrapper.clone();
    good.core.clear_faults();
    good_run = sgi_ref_model::predict(plan.prog.words, plan.prog.length_bytes(),
                                      plan.prog.base_offset, c, RES_BIT_MODE, good);
    foreach (unloads[i]) foreach (unloads[i].expv[p]) unloads[i].expv[p] = good_run.responses[k++];
    plan.prog.pack();

    // Run the job with the write channel held back
    run = new_run("dump_after_drop", c, wrapper, plan);
    job = run.job;
    job.cause_en = 17'h0_6001;
    jobs.push_back(job);
    env.mem.awready_pct = 5;
    env.mem.wready_pct  = 8;
    env.mem.bdelay_min  = 20;
    env.mem.bdelay_max  = 120;
    env.read(A_LOG_WPTR, wptr_before);
    sgi_report::info(name, $sformatf(
                     "ch%0d: %0d patterns on %0d lanes, then a %0d-bit dump at %0d lanes, AW ready 5%%, W ready 8%%",
                     c,
                     patterns,
                     lanes,
                     wrapper.engine.repair_length(),
                     wrapper.repair_lanes
                     ));
    env.start_job(job);
    run.predict();
    finish_jobs(jobs, 200000);
    env.mem.awready_pct = 80;
    env.mem.wready_pct  = 80;
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, wptr_before, 1);

    // Count the model's records; the scan's fail records come before the dump
    rsp = job.pred.rsp;
    foreach (rsp.records[i]) begin
      if (rsp.records[i][31:28] == 3) begin
        if (first_data < 0) first_data = i;
      end else fail_records++;
    end
    sgi_report::check(
        job.outcome() == OC_DONE && job.verdict() == VD_FAIL, job.name, $sformatf(
        "OUTCOME %s VERDICT %0d, expected DONE and FAIL", outcome_name(job.outcome()), job.verdict()
        ));
    sgi_report::check(rsp.data_records == run.data_records() && first_data >= 0, job.name,
                      $sformatf(
                      "reference model makes %0d DATA records, the engine model %0d",
                      rsp.data_records,
                      run.data_records()
                      ));
    sgi_report::check(job.pred.poll_attempts == run.attempts && !run.timeout, job.name, $sformatf(
                      "POLL: reference model %0d attempts, engine model %0d (timeout %0b)",
                      job.pred.poll_attempts,
                      run.attempts,
                      run.timeout
                      ));

    // Read the job's records from the log
    env.read(A_LOG_WPTR, wptr);
    for (bit [31:0] n = wptr_before; n != wptr; n++) begin
      bit [127:0] rec = env.mem.read_line(LOG_BASE + 40'(16 * (n % (32'h1 << LOG_SIZE_LOG2))));
      if (int'(rec[27:24]) != c) continue;
      seen.push_back(rec);
      if (rec[31:28] == 3) data_logged++;
      else fails_logged++;
    end
    sgi_report::check(job.overflow_count != 0 && job.truncated() && job.cause_reg[CA_LOG_TRUNCATED],
                      job.name, $sformatf(
                      "OVERFLOW_COUNT %0d TRUNCATED %0b CAUSE %h: no fail record was dropped",
                      job.overflow_count,
                      job.truncated(),
                      job.cause_reg
                      ));
    sgi_report::check(job.log_prefix < first_data && job.log_prefix == fails_logged, job.name,
                      $sformatf(
                      "first record left out is record %0d, %0d fail records logged, the dump starts at record %0d",
                      job.log_prefix,
                      fails_logged,
                      first_data
                      ));
    sgi_report::check(int'(job.overflow_count) == fail_records - fails_logged, job.name, $sformatf(
                      "OVERFLOW_COUNT %0d, expected the %0d fail records not logged of %0d",
                      job.overflow_count,
                      fail_records - fails_logged,
                      fail_records
                      ));
    sgi_report::check(
        data_logged == run.data_records() && job.data_after_drop == run.data_records(), job.name,
        $sformatf(
        "%0d DATA records logged, %0d behind the drop, the engine model gives %0d",
        data_logged,
        job.data_after_drop,
        run.data_records()
        ));

    // Compare each DATA record with the engine model's, under the scan's last PATTERN index
    k = 0;
    foreach (run.records[i]) begin
      bit [127:0] rec = run.records[i];
      if (rec[31:28] != 3) continue;
      rec[23:0] = 24'(patterns);
      engine_data.push_back(rec);
    end
    foreach (seen[i]) begin
      if (seen[i][31:28] != 3) continue;
      if (k >= engine_data.size() || seen[i] != engine_data[k]) begin
        sgi_report::fail(job.name, $sformatf(
                         "DATA record %0d in the log %h, the engine model gives %h",
                         k,
                         seen[i],
                         k < engine_data.size() ? engine_data[k] : 128'h0
                         ));
      end
      k++;
    end
    check_repair(run, seen);
    sgi_report::check(run.wrapper.engine.done && same_bits(run.wrapper.engine.repair, run.repair),
                      job.name, "engine on the pins differs from the uninterrupted run");

    result($sformatf(
           "%s: %0d fail records predicted, %0d logged, OVERFLOW_COUNT %0d; %0d DATA records logged behind the drop, repair register %s; HOLD_COUNT %0d",
           job.name,
           fail_records,
           fails_logged,
           job.overflow_count,
           job.data_after_drop,
           run.repair_exact ? "exact" : "NOT exact",
           job.hold_count
           ));
    require(job.overflow_count != 0 && job.log_prefix < first_data,
            "fail records dropped before the dump");
    require(run.repair_exact && data_logged == run.data_records(),
            "every DATA record logged after the drop");
    require(env.jobs_checked == 1, "the job checked by the environment");
  endtask
endclass
