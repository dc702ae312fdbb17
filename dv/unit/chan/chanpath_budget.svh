// Decode budget behind SHIFTs

int unsigned budget_programs;
int unsigned budget_at_limit;
int unsigned budget_past_waits;
int unsigned budget_past_underruns;
int unsigned budget_record_waits;
int unsigned budget_errors;
int unsigned budget_directed;
int unsigned budget_lead_holds;

// Start lead of the budget that plans the schedule, -1 for the earliest start
int          budget_lead = -1;

// Late PATTERN runs by spare cycles of their first push, and the underruns
// among them
int unsigned late_pattern_runs     [int];
int unsigned late_pattern_underruns[int];

// A SHIFT whose data may run past PROG_LEN takes the slow length check
function automatic bit budget_near_end(chan_program prog, chan_instr instr);
  logic [31:0] head;
  int          streams;
  head    = prog.words[instr.first_word];
  streams = (head[0] ? 0 : 1) + (head[1] ? 1 : 0) + ((head[3:2] == 2'd2) ? 1 : 0);
  return streams > 0
      && int'(instr.steps[0].count) >= (prog.length_words - instr.first_word) / 4;
endfunction

// The executed part of a program as budget items, one per instruction
function automatic sgi_budget budget_items(chan_program prog);
  sgi_budget  budget;
  chan_instr  instr;
  step_t      step;
  logic [7:0] opcode;
  budget = new();
  foreach (prog.instrs[i]) begin
    instr = prog.instrs[i];

    // An instruction cut by the length ends the job where it stands
    if (instr.first_word + instr.words > prog.length_words) begin
      budget.add_end();
      break;
    end
    opcode = prog.words[instr.first_word][31:24];
    if (instr.steps.size() == 0) begin
      budget.add_untimed((opcode == 8'h30) ? 2 : 1);
      continue;
    end
    step = instr.steps[0];
    case (step.kind)
      STEP_BOUNDARY: budget.add_pattern();
      STEP_SHIFT:
      budget.add_shift(int'(step.count), int'(step.port.div), budget_near_end(prog, instr));
      STEP_CAPTURE: budget.add_step(int'(step.port.div));
      STEP_UPDATE: budget.add_step(2 * int'(step.port.div));
      STEP_IDLE: budget.add_step(int'(step.count));
      STEP_ATSPEED: begin
        if (step.los) budget.add_los(int'(step.window));
        else budget.add_step(int'(step.window));
      end
      default: budget.add_end();
    endcase
    if (step.kind inside {STEP_END, STEP_ERROR}) break;
  end

  // Lines that reach the interpreter late, and the commits that hold releases
  foreach (late_decode_floor[i]) budget.set_decode_floor(i, late_decode_floor[i]);
  foreach (late_record_floor[r]) budget.set_record_floor(r, late_record_floor[r]);
  foreach (late_release_floor[i]) begin
    if (i < budget.items.size()) budget.items[i].release_floor = late_release_floor[i];
  end
  foreach (late_front[f]) budget.add_front_commit(late_front[f], late_front_in_hand[f]);
  return budget;
endfunction

function automatic sgi_budget budget_judge(chan_program prog, int start_lead = -1,
                                           int start_at = 0);
  sgi_budget budget;
  budget = budget_items(prog);
  budget.run(start_at, start_lead);
  return budget;
endfunction

// A program that keeps to the budget: no step or record late, no wait
function automatic bit budget_within(sgi_budget budget);
  return budget.late == 0 && !budget.underrun && budget.total_wait == 0;
endfunction

// Replace the job's queue times with those of the budget. A step shows at
// the queue head the cycle after its push, a record two cycles after its issue.
function automatic void budget_schedule(chan_program prog, port_job job);
  sgi_budget budget;
  int        entry;
  int        run_first;
  budget    = budget_judge(prog, budget_lead, job.start_at);
  entry     = 0;
  run_first = -1;
  foreach (budget.items[i]) begin
    if (budget.items[i].kind == SGI_BUDGET_UNTIMED) continue;
    if (entry < job.step_push.size()) begin
      job.step_push[entry] = (budget.push[i] == SGI_BUDGET_NONE) ? PORT_NEVER : budget.push[i] + 1;
    end

    // Drop the boundary marks of a run pushed too late to be waited at, so
    // that the port model underruns at the step behind it
    if (budget.items[i].kind == SGI_BUDGET_PATTERN) begin
      if (run_first < 0) run_first = entry;
    end else begin
      if (run_first >= 0 && budget.underrun && budget.underrun_item == i
          && budget.late_boundaries > 0) begin
        for (int e = run_first; e < entry && e < job.steps.size(); e++) job.steps[e].bounds = '0;
      end
      run_first = -1;
    end
    entry++;
  end
  for (int e = entry; e < job.step_push.size(); e++) job.step_push[e] = PORT_NEVER;
  foreach (job.rec_push[i]) begin
    job.rec_push[i] = (i < budget.issue.size()) ? budget.issue[i] + 2 : PORT_NEVER;
  end
  job.releases = budget.releases;
endfunction

// Run one program and hold the port engine to the budget. A program late by
// the budget waits at its boundary or ends in UNDERRUN where the budget says.
// Where the waits depend on the start of the decode behind the first timed
// step, run it twice: dispatched as early as the interpreter allows, for the
// latest start, and late enough for the earliest start.
task automatic budget_run(chan_program prog, string name);
  sgi_budget budget;
  sgi_budget early;
  int        delay_before;
  budget = budget_items(prog);
  if (!budget.run_range()) begin
    budget_lead_check(budget, name);
    budget_check(prog, name, budget, -1);
    return;
  end
  budget_lead_check(budget, name);
  budget_directed++;
  delay_before = start_delay;
  start_delay  = 0;
  budget_check(prog, {name, ", latest start"}, budget, SGI_BUDGET_LATEST_LEAD);
  early = budget_items(prog);
  early.run();
  start_delay = budget_settle(early);
  budget_check(prog, {name, ", earliest start"}, early, -1);
  start_delay = delay_before;
endtask

// Run one program against the waits of the given walk of the budget
task automatic budget_check(chan_program prog, string name, sgi_budget budget, int lead);
  int unsigned waits_before;
  int unsigned errors_before;
  waits_before  = model.waits_seen;
  errors_before = model.errors + stream_errors;
  budget_plan   = 1'b1;
  budget_lead   = lead;
  run_program(prog, 1'b0, name);
  budget_plan = 1'b0;
  budget_lead = -1;
  budget_programs++;
  if (budget.underrun) begin
    budget_past_underruns++;
    if (!job_underrun) begin
      budget_errors++;
      $error("%s: the budget gives an underrun in cycle %0d, the port engine ran on", name,
             budget.underrun_at);
    end
  end else begin
    if (budget.late == 0) budget_at_limit++;
    else budget_past_waits++;
    if (budget.late != 0 && budget_record_bound(budget)) budget_record_waits++;
    if (job_underrun) begin
      budget_errors++;
      $error("%s: underrun, the budget gives %0d wait cycles", name, budget.total_wait);
    end
    if (bwait_count !== COUNT_W'(budget.total_wait)
        || model.waits_seen - waits_before != budget.total_wait) begin
      budget_errors++;
      $error("%s: BWAIT %0d, schedule %0d wait cycles, the budget gives %0d", name, bwait_count,
             model.waits_seen - waits_before, budget.total_wait);
    end
  end
  if ($test$plusargs("SHOW_BUDGET") || model.errors + stream_errors != errors_before) begin
    $display("%s: late %0d, %0d wait cycles, underrun %0d, BWAIT %0d", name, budget.late,
             budget.total_wait, budget.underrun, bwait_count);
    if (model.errors + stream_errors != errors_before) budget.show(name);
  end
endtask

// With all lines in hand and the latest start, the lead ends no cycle after
// dispatch below zero, and a release that it holds comes no later than the
// cycle after dispatch
function automatic void budget_lead_check(sgi_budget budget, string name);
  if (late_decode_floor.size() > 0 || late_record_floor.size() > 0) return;
  if (budget.negative_to.size() > 0 && budget.negative_to[$] > budget.dispatch_at) begin
    budget_errors++;
    $error("%s: the lead is below zero in cycle %0d, after the dispatch in cycle %0d", name,
           budget.negative_to[$], budget.dispatch_at);
  end
  foreach (budget.held_by[k]) begin
    if (budget.held_by[k] == SGI_BUDGET_BY_LEAD) budget_lead_holds++;
    if (budget.held_by[k] == SGI_BUDGET_BY_LEAD && budget.releases[k] > budget.dispatch_at + 2) begin
      budget_errors++;
      $error("%s: PATTERN %0d released in cycle %0d, more than a cycle after the dispatch in cycle %0d",
             name, k, budget.releases[k] - 1, budget.dispatch_at);
    end
  end
endfunction

// Cycles from the first step's push to dispatch that let decode behind it go
// as far as the queues allow, an upper bound from every decode and issue
function automatic int budget_settle(sgi_budget budget);
  int cycles;
  cycles = 20;
  foreach (budget.items[i]) cycles += budget.items[i].decode + budget.items[i].records + 4;
  return cycles;
endfunction

// A wait that the first record of a SHIFT or LOS capture sets, not its push
function automatic bit budget_record_bound(sgi_budget budget);
  foreach (budget.items[i]) begin
    if (budget.waits[i] > 0 && budget.first_record[i] >= 0
        && budget.issue[budget.first_record[i]] + 4 > budget.push[i] + 3) begin
      return 1'b1;
    end
  end
  return 1'b0;
endfunction

// Largest run that the budget allows with the given start lead, found by
// the rule alone
function automatic int budget_limit(chan_program make_prog[$],
                                    int start_lead = SGI_BUDGET_LATEST_LEAD);
  sgi_budget budget;
  foreach (make_prog[z]) begin
    budget = budget_judge(make_prog[z], start_lead);
    if (budget.late != 0) return z - 1;
  end
  return -2;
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
  logic [PORT_W-1:0] stim       [$];
  logic [PORT_W-1:0] expect_bits[$];
  logic [PORT_W-1:0] mask_bits  [$];
  case (kind)
    0: prog.idle(1);
    1: prog.capture();
    default: prog.shift(2, 1'b1, $urandom(), 1'b0, 0, 1'b0, stim, expect_bits, mask_bits);
  endcase
endfunction

// Sweep one program shape from no untimed instruction to one past the limit.
// The closed form holds where the SHIFT's records run nine ahead, which they
// do with the earliest start.
task automatic budget_sweep(string shape, int closed_form, ref chan_program progs[$]);
  int limit;
  int early_limit;
  limit       = budget_limit(progs);
  early_limit = budget_limit(progs, -1);
  if (limit < -1 || early_limit < -1) begin
    budget_errors++;
    $error("%s: no limit within %0d instructions", shape, progs.size() - 1);
    return;
  end
  if (closed_form >= 0 && early_limit != closed_form) begin
    budget_errors++;
    $error("%s: the rule allows %0d, the closed form %0d", shape, early_limit, closed_form);
  end
  for (int z = 0; z <= limit + 1 || z <= early_limit + 1; z++) begin
    budget_run(progs[z], $sformatf("%s, %0d untimed", shape, z));
  end
  if ($test$plusargs("SHOW_BUDGET") || limit != early_limit) begin
    $display("%s: limit %0d, %0d with the earliest start", shape, limit, early_limit);
  end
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

// The holds of the examples of the interface specification. A commit in
// cycle t finds the interpreter waiting for a line, which it takes in cycle
// t + 3, with a lead that stays above zero: the PATTERN whose rule holds from
// t is released in t + 5 and the step behind begins in t + 9. With the latest
// start and all lines in hand the lead stays at zero, so a PATTERN decoded
// right behind the first step is released in the cycle after its decode.
function automatic void budget_examples();
  sgi_budget budget;
  int        t;
  t      = 20;
  budget = new();
  budget.add_untimed();
  budget.add_pattern();
  budget.add_step(t);
  for (int k = 0; k < 100; k++) budget.add_untimed();
  budget.add_pattern(t + 1);
  budget.add_step(1);
  budget.add_end();
  budget.set_decode_floor(budget.items.size() - 2, t + 4);
  budget.add_front_commit(t, t + 4);
  budget.run();
  if (budget.released[103] != t + 6 || budget.begins[104] != t + 9
      || budget.held_by[1] != SGI_BUDGET_BY_FRONT || budget.lead_negative(t + 3)) begin
    budget_errors++;
    $error("budget example of a commit at the front: release in %0d, step in %0d, expected %0d and %0d",
           budget.released[103] - 1, budget.begins[104], t + 5, t + 9);
    budget.show("commit at the front");
  end

  // Not held with the latest start, and no wait
  budget = new();
  budget.add_untimed();
  budget.add_step(10);
  budget.add_pattern();
  budget.add_step(1);
  budget.add_end();
  budget.run_latest();
  if (budget.held_by[0] != SGI_BUDGET_FREE || budget.released[2] != budget.decoded[2] + 1
      || budget.dispatch_lead != 0 || budget.total_wait != 0) begin
    budget_errors++;
    $error("budget example of the latest start: release in %0d, decode in %0d, dispatch in %0d, lead %0d, %0d wait cycles",
           budget.released[2] - 1, budget.decoded[2], budget.dispatch_at, budget.dispatch_lead,
           budget.total_wait);
    budget.show("latest start");
  end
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
  budget_examples();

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
  $display("budget: %0d programs, %0d at or inside the limit, %0d waits (%0d for a first record) and %0d underruns past it, %0d errors",
           budget_programs, budget_at_limit, budget_past_waits, budget_record_waits,
           budget_past_underruns, budget_errors);
  $display("budget: %0d programs run at both starts, their waits depend on it",
           budget_directed);
endtask

// Spare cycles of the first PATTERN of the run in front of item index: the
// cycle in which the step is due less the push, or a large number if no run
// is in front
function automatic int budget_run_margin(sgi_budget budget, int index);
  int first;
  int due;
  first = -1;
  for (int i = index - 1; i >= 0; i--) begin
    if (budget.items[i].kind == SGI_BUDGET_PATTERN) first = i;
    else if (budget.items[i].kind != SGI_BUDGET_UNTIMED) break;
  end
  if (first < 0 || index >= budget.begins.size()) return 1 << 30;
  due = (budget.underrun && budget.underrun_item == index) ?
      budget.underrun_at : budget.begins[index] - budget.waits[index];
  return due - budget.push[first];
endfunction

// One PATTERN behind a long SHIFT, moved by untimed instructions in front of
// it until it is pushed after the step behind it is due
task automatic test_late_pattern();
  int          divides   [2] = '{2, 3};
  string       step_names[3] = '{"IDLE 1", "CAPTURE", "SHIFT 2"};
  chan_program prog;
  sgi_budget   budget;
  string       name;
  int          step_item;
  int          margin;
  full_rate = 1'b1;
  foreach (divides[v]) begin
    for (int after = 0; after < 3; after++) begin
      for (int drain = 24; drain <= 32; drain += 8) begin
        for (int z = 10 * divides[v] - 7; z <= 10 * divides[v]; z++) begin
          prog = budget_begin(divides[v]);
          lone_drain(prog, drain);
          for (int k = 0; k < z; k++) budget_untimed(prog, 1 + k % 3, k);
          prog.pattern_mark(500);
          budget_step(prog, after);
          lone_end(prog);

          // Find the step behind the PATTERN and its spare cycles
          budget = budget_judge(prog, SGI_BUDGET_LATEST_LEAD);
          step_item = -1;
          foreach (budget.items[i]) if (budget.items[i].kind == SGI_BUDGET_PATTERN) step_item = i + 1;
          margin = budget_run_margin(budget, step_item);
          name = $sformatf("SHIFT %0d at divide %0d, %0d untimed, PATTERN, %s", drain,
                           divides[v], z, step_names[after]);
          if (margin < -1 || margin > 6) begin
            budget_errors++;
            $error("%s: PATTERN pushed %0d cycles before its step is due, out of the sweep", name,
                   margin);
            continue;
          end

          // Pushed three cycles ahead the step waits one cycle, later it underruns
          if (margin >= 3 && budget.underrun) begin
            budget_errors++;
            $error("%s: the budget underruns with the PATTERN pushed %0d cycles ahead", name,
                   margin);
          end
          if (margin == 3 && budget.wait_before(step_item) < 1) begin
            budget_errors++;
            $error("%s: the budget gives no wait behind a PATTERN pushed 3 cycles ahead", name);
          end
          if (margin < 3 && !(budget.underrun && budget.underrun_item == step_item)) begin
            budget_errors++;
            $error("%s: the budget gives no underrun with the PATTERN pushed %0d cycles ahead",
                   name, margin);
          end
          late_pattern_runs[margin]++;
          budget_run(prog, name);
          if (job_underrun) late_pattern_underruns[margin]++;
        end
      end
    end
  end
  full_rate = 1'b0;
  foreach (late_pattern_runs[m]) begin
    $display("late_pattern: PATTERN pushed %0d cycles before its step is due in %0d programs, %0d underruns",
             m, late_pattern_runs[m],
             late_pattern_underruns.exists(m) ? late_pattern_underruns[m] : 0);
  end
  $display("late_pattern: %0d programs, %0d run at both starts, %0d errors", budget_programs,
           budget_directed, budget_errors);
endtask
