// Decode budget behind SHIFTs

localparam int BUDGET_EARLY = -1_000_000;
localparam int BUDGET_RUN_DEPTH = 9;

typedef struct {
  int late;
  int wait_cycles;
  bit underrun;
  int underrun_at;
} budget_verdict_t;

int unsigned budget_programs;
int unsigned budget_at_limit;
int unsigned budget_past_waits;
int unsigned budget_past_underruns;
int unsigned budget_errors;

function automatic int budget_max(int a, int b);
  return (a > b) ? a : b;
endfunction

// A SHIFT whose data may run past PROG_LEN takes the slow length check
function automatic bit budget_near_end(chan_program prog, chan_instr instr);
  logic [31:0] head;
  int          streams;
  head    = prog.words[instr.first_word];
  streams = (head[0] ? 0 : 1) + (head[1] ? 1 : 0) + ((head[3:2] == 2'd2) ? 1 : 0);
  return streams > 0
      && int'(instr.steps[0].count) >= (prog.length_words - instr.first_word) / 4;
endfunction

// Run time of a step on the wrapper
function automatic int budget_length(step_t step);
  case (step.kind)
    STEP_SHIFT: return int'(step.count) * int'(step.port.div);
    STEP_CAPTURE: return int'(step.port.div);
    STEP_UPDATE: return 2 * int'(step.port.div);
    STEP_IDLE: return int'(step.count);
    STEP_ATSPEED: return int'(step.window);
    default: return 1;
  endcase
endfunction

// Walk the program through the decode budget of the interface specification.
// Decode goes one instruction a cycle (MISR two), then one record a cycle.
// Step j is pushed no earlier than the cycle before step j - 9 begins, and
// record k is issued no earlier than the first cycle of the period that uses
// record k - 9. Everything up to the first timed step is taken as decoded
// before the run starts. The times are the cycles in which the queue heads
// show each step and record, and the cycles of the release pulses.
function automatic budget_verdict_t budget_rule(chan_program prog, int start_at,
                                                ref int step_seen[$], ref int rec_seen[$],
                                                ref int pulses[$], input int start_lead = -1);
  budget_verdict_t verdict;
  int              decode_at;
  int              free_at;
  int              begins     [$];
  int              rec_begins [$];
  int              last_pulse;
  bit              boundary;
  bit              started;
  int              d;
  int              room;
  int              push;
  int              earliest;
  int              begin_at;
  int              issue;
  int              period;
  int              need;
  logic      [7:0] opcode;
  step_t           step;

  verdict    = '{late: 0, wait_cycles: 0, underrun: 1'b0, underrun_at: -1};
  step_seen.delete();
  rec_seen.delete();
  pulses.delete();
  decode_at  = BUDGET_EARLY;
  free_at    = start_at + 3;
  last_pulse = BUDGET_EARLY;
  boundary   = 1'b0;
  started    = 1'b0;

  foreach (prog.instrs[i]) begin
    opcode = prog.words[prog.instrs[i].first_word][31:24];

    // Instructions without a step
    if (prog.instrs[i].steps.size() == 0) begin
      decode_at += (opcode == 8'h30) ? 2 : 1;
      continue;
    end

    // Room in the step queue; a SHIFT is decoded without it and pushed with it
    step = prog.instrs[i].steps[0];
    room = (begins.size() >= BUDGET_RUN_DEPTH) ? begins[begins.size()-BUDGET_RUN_DEPTH] - 1
                                               : BUDGET_EARLY;
    d    = (step.kind == STEP_SHIFT) ? decode_at : budget_max(decode_at, room);

    // Boundaries are released in the cycle after their decode
    if (step.kind == STEP_BOUNDARY) begin
      step_seen.push_back(d + 1);
      last_pulse = budget_max(d + 1, last_pulse + 1);
      pulses.push_back(last_pulse);
      boundary  = 1'b1;
      decode_at = d + 1;
      continue;
    end

    // Push the step and find when it can begin
    if (step.kind == STEP_SHIFT) begin
      push = budget_max(budget_near_end(prog, prog.instrs[i]) ? d + 4 : d + 1, room);
    end else begin
      push = d;
    end
    step_seen.push_back(push + 1);
    earliest = push + 3;
    if (boundary) earliest = budget_max(earliest, last_pulse + 3);
    begin_at = free_at;
    if (started && earliest > free_at) begin
      if (verdict.late == 0) verdict.late = earliest - free_at;
      if (!boundary) begin
        verdict.underrun    = 1'b1;
        verdict.underrun_at = free_at;
        return verdict;
      end
      verdict.wait_cycles += earliest - free_at;
      begin_at = earliest;
    end
    begins.push_back(begin_at);

    // Issue the records, each against the one nine places before it
    issue = d + 1;
    foreach (prog.instrs[i].recs[p]) begin
      need = rec_begins.size() - BUDGET_RUN_DEPTH;
      if (need >= 0) issue = budget_max(issue, rec_begins[need]);
      period = (step.kind == STEP_SHIFT) ? begin_at + p * int'(step.port.div) : begin_at;
      rec_begins.push_back(period);
      rec_seen.push_back(issue + 2);
      if (started && issue + 2 > period - 2) begin
        if (verdict.late == 0) verdict.late = issue + 4 - period;
        verdict.underrun    = 1'b1;
        verdict.underrun_at = period;
        return verdict;
      end
      issue++;
    end
    decode_at = budget_max(issue, push + 1);
    if (prog.instrs[i].recs.size() == 0) decode_at = d + 1;

    // With a start lead, what follows the first step is decoded no earlier
    // than that many cycles before the step begins
    if (!started && start_lead >= 0) decode_at = budget_max(decode_at, begin_at - start_lead);

    free_at  = begin_at + budget_length(step);
    boundary = 1'b0;
    started  = 1'b1;
    if (step.kind inside {STEP_END, STEP_ERROR}) break;
  end
  return verdict;
endfunction

// Replace the job's queue times with those of the budget
function automatic void budget_schedule(chan_program prog, port_job job);
  int              step_seen[$];
  int              rec_seen [$];
  int              pulses   [$];
  budget_verdict_t verdict;
  verdict = budget_rule(prog, job.start_at, step_seen, rec_seen, pulses);
  foreach (job.step_push[i]) job.step_push[i] = (i < step_seen.size()) ? step_seen[i] : PORT_NEVER;
  foreach (job.rec_push[i]) job.rec_push[i] = (i < rec_seen.size()) ? rec_seen[i] : PORT_NEVER;
  job.releases = pulses;
endfunction

function automatic budget_verdict_t budget_judge(chan_program prog, int start_lead = -1);
  int step_seen[$];
  int rec_seen [$];
  int pulses   [$];
  return budget_rule(prog, 0, step_seen, rec_seen, pulses, start_lead);
endfunction

// One instruction without run time: PATTERN, MASK, SELECT or DCMP, or the
// four in turn
function automatic void budget_untimed(chan_program prog, int kind, int index);
  case ((kind == 4) ? (index + 1) % 4 : kind)
    0: prog.pattern_mark(1000 + index);
    1: prog.mask($urandom());
    2: prog.select_wir(1'b0);
    default: prog.dcmp(DCMP_W'(index), '0);
  endcase
endfunction

// The step behind the run: IDLE 1, CAPTURE, or a SHIFT of two fill cycles
function automatic void budget_step(chan_program prog, int kind);
  logic [PORT_W-1:0] unused[$];
  case (kind)
    0: prog.idle(1);
    1: prog.capture();
    default: prog.shift(2, 1'b1, $urandom(), 1'b0, 0, 1'b0, unused, unused, unused);
  endcase
endfunction

// Run one program and hold the port engine to the budget's verdict
task automatic budget_run(chan_program prog, string name);
  budget_verdict_t verdict;
  int unsigned     waits_before;
  int unsigned     errors_before;
  verdict       = budget_judge(prog);
  waits_before  = model.waits_seen;
  errors_before = model.errors + stream_errors;
  budget_plan      = 1'b1;
  run_program(prog, 1'b0, name);
  budget_plan = 1'b0;
  budget_programs++;
  if (verdict.underrun) begin
    budget_past_underruns++;
    if (!job_underrun) begin
      budget_errors++;
      $error("%s: the budget gives an underrun in cycle %0d, the port engine ran on", name,
             verdict.underrun_at);
    end
  end else begin
    if (verdict.late == 0) budget_at_limit++;
    else budget_past_waits++;
    if (job_underrun) begin
      budget_errors++;
      $error("%s: underrun, the budget gives %0d wait cycles", name, verdict.wait_cycles);
    end
    if (bwait_count !== COUNT_W'(verdict.wait_cycles)
        || model.waits_seen - waits_before != verdict.wait_cycles) begin
      budget_errors++;
      $error("%s: BWAIT %0d, schedule %0d wait cycles, the budget gives %0d", name, bwait_count,
             model.waits_seen - waits_before, verdict.wait_cycles);
    end
  end
  if ($test$plusargs("SHOW_BUDGET") || model.errors + stream_errors != errors_before) begin
    $display("%s: late %0d, %0d wait cycles, underrun %0d, BWAIT %0d", name, verdict.late,
             verdict.wait_cycles, verdict.underrun, bwait_count);
  end
endtask

// Largest run that the budget allows, found by the rule alone
function automatic int budget_limit(chan_program make_prog[$]);
  budget_verdict_t verdict;
  foreach (make_prog[z]) begin
    verdict = budget_judge(make_prog[z]);
    if (verdict.late != 0) return z - 1;
  end
  return -2;
endfunction

// Sweep one program shape from no untimed instruction to one past the limit
task automatic budget_sweep(string shape, int closed_form, ref chan_program progs[$]);
  int limit;
  limit = budget_limit(progs);
  if (limit < -1) begin
    budget_errors++;
    $error("%s: no limit within %0d instructions", shape, progs.size() - 1);
    return;
  end
  if (closed_form >= 0 && limit != closed_form) begin
    budget_errors++;
    $error("%s: the rule allows %0d, the closed form %0d", shape, limit, closed_form);
  end
  for (int z = 0; z <= limit + 1; z++) begin
    budget_run(progs[z], $sformatf("%s, %0d untimed", shape, z));
  end
  if ($test$plusargs("SHOW_BUDGET")) $display("%s: limit %0d", shape, limit);
endtask

// Start a program with a wide port at the given divide
function automatic chan_program budget_begin(int divide);
  chan_program prog;
  prog                 = new(0, START_LEVEL_MAX);
  prog.cfg.dcmp_level  = '0;
  prog.cfg.dcmp_follow = '0;
  prog.port(1'b1, MAX_PORT_W, divide);
  prog.pattern_mark(1);
  return prog;
endfunction

// Long SHIFTs, short SHIFTs behind long ones, and a full step queue, each
// followed by a run of untimed instructions and a step
task automatic test_budget();
  int          counts    [3] = '{12, 24, 64};
  int          divides   [3] = '{2, 3, 5};
  int          shorts    [3] = '{1, 3, 6};
  int          pairs     [3][2] = '{'{2, 2}, '{2, 4}, '{4, 2}};
  string       kind_names[5] = '{"PATTERN", "MASK", "SELECT", "DCMP", "mixed"};
  string       step_names[3] = '{"IDLE 1", "CAPTURE", "SHIFT 2"};
  chan_program progs     [$];
  chan_program prog;
  string       shape;
  full_rate = 1'b1;

  // Behind one long SHIFT the closed form holds whatever its length
  foreach (counts[n]) begin
    foreach (divides[v]) begin
      for (int kind = 0; kind < 5; kind++) begin
        for (int after = 0; after < 3; after++) begin
          progs.delete();
          for (int z = 0; z <= 10 * divides[v] + 4; z++) begin
            prog = budget_begin(divides[v]);
            lone_drain(prog, counts[n]);
            for (int k = 0; k < z; k++) budget_untimed(prog, kind, k);
            budget_step(prog, after);
            lone_end(prog);
            progs.push_back(prog);
          end
          shape = $sformatf("SHIFT %0d at divide %0d, %s, then %s", counts[n], divides[v],
                            kind_names[kind], step_names[after]);
          budget_sweep(shape, 10 * divides[v] - ((after == 2) ? 6 : 4), progs);
        end
      end
    end
    $display("budget: SHIFT %0d done, %0d programs, %0d at or inside the limit, %0d waits and %0d underruns past it",
             counts[n], budget_programs, budget_at_limit, budget_past_waits,
             budget_past_underruns);
  end

  // A short SHIFT behind a long one, at the same or another divide
  foreach (pairs[q]) begin
    foreach (shorts[s]) begin
      for (int kind = 0; kind < 5; kind += 4) begin
        for (int after = 0; after < 3; after += 2) begin
          progs.delete();
          for (int z = 0; z <= 60; z++) begin
            prog = budget_begin(pairs[q][0]);
            lone_drain(prog, 32);
            prog.port(1'b1, MAX_PORT_W, pairs[q][1]);
            lone_drain(prog, shorts[s]);
            for (int k = 0; k < z; k++) budget_untimed(prog, kind, k);
            budget_step(prog, after);
            lone_end(prog);
            progs.push_back(prog);
          end
          shape = $sformatf("SHIFT 32 at divide %0d, SHIFT %0d at divide %0d, %s, then %s",
                            pairs[q][0], shorts[s], pairs[q][1], kind_names[kind],
                            step_names[after]);
          budget_sweep(shape, -1, progs);
        end
      end
    end
  end
  $display("budget: short SHIFTs done, %0d programs, %0d at or inside the limit, %0d waits and %0d underruns past it",
           budget_programs, budget_at_limit, budget_past_waits, budget_past_underruns);

  // Twelve CAPTUREs behind a long IDLE fill the step queue
  for (int divide = 2; divide <= 4; divide += 2) begin
    for (int kind = 0; kind < 5; kind++) begin
      for (int after = 0; after < 3; after += 2) begin
        progs.delete();
        for (int z = 0; z <= 60; z++) begin
          prog = budget_begin(divide);
          prog.idle(120);
          for (int c = 0; c < 12; c++) prog.capture();
          for (int k = 0; k < z; k++) budget_untimed(prog, kind, k);
          budget_step(prog, after);
          lone_end(prog);
          progs.push_back(prog);
        end
        shape = $sformatf("IDLE 120 and 12 CAPTUREs at divide %0d, %s, then %s", divide,
                          kind_names[kind], step_names[after]);
        budget_sweep(shape, -1, progs);
      end
    end
  end
  $display("budget: full step queue done, %0d programs, %0d at or inside the limit, %0d waits and %0d underruns past it",
           budget_programs, budget_at_limit, budget_past_waits, budget_past_underruns);

  // The programs of lone_long, held to the budget's own verdict
  for (int length = 2; length <= 4; length++) begin
    for (int runs = 4; runs <= 8; runs++) begin
      for (int drain = 24; drain <= 48; drain += 8) begin
        for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
          prog = budget_begin(2);
          lone_drain(prog, drain);
          for (int r = 0; r < runs; r++) begin
            for (int p = 0; p < length; p++) prog.pattern_mark(10 * r + p + 10);
            lone_short(prog, gap_kind);
          end
          lone_end(prog);
          budget_run(prog, $sformatf("SHIFT %0d, %0d runs of %0d, gaps of kind %0d", drain, runs,
                                     length, gap_kind));
        end
      end
    end
  end
  full_rate = 1'b0;
  $display("budget: %0d programs, %0d at or inside the limit, %0d waits and %0d underruns past it, %0d errors",
           budget_programs, budget_at_limit, budget_past_waits, budget_past_underruns,
           budget_errors);
endtask
