// Boundary entries pushed alone

typedef int int_queue_t[$];

int unsigned lone_entries;
int unsigned lone_unheld;
int unsigned lone_close;
int unsigned lone_programs;
int unsigned lone_over;
int unsigned lone_directed;
int unsigned lone_underruns;
int unsigned lone_wait_cycles;
int unsigned lone_waited;
int          lone_cycle;
int unsigned full_of_bounds;
int unsigned ready_on_full;
int          lone_last_pop = -100;

// Sweep of lone_commit
int unsigned commit_offsets[int];
int unsigned commit_programs;
int unsigned commit_unheld;
int unsigned commit_waits;
int unsigned commit_queue_held;
int unsigned commit_slack[int];

// Sweeps of lone_commit whose first wait comes behind a release that a commit
// at the front held, or that a negative lead held, and runs in which the
// budget decodes the last PATTERN in another cycle than the interpreter
int unsigned commit_front_waits;
int unsigned commit_lead_waits;
int unsigned commit_decode_apart;

// Programs of queue_bounds whose decode waits for room in the step queue
int unsigned queue_held_programs;

// Count boundary entries that reach the port engine on their own in mid-run.
// An entry popped while the engine holds no step is one the engine may reach
// straight from the step it runs, which is the case under test.
always @(posedge clk) begin
  lone_cycle <= lone_cycle + 1;
  if (rst_n && u_interp.u_issue.u_out.step_count == 4'(8) && !u_interp.u_issue.u_out.first_seen_q) begin
    full_of_bounds <= full_of_bounds + 1;
  end
  if (rst_n && u_interp.u_issue.u_out.ready_now && !u_interp.u_issue.u_out.ready_q && !u_interp.u_issue.u_out.first_seen_q) begin
    ready_on_full <= ready_on_full + 1;
  end
  if (rst_n && run && step_valid && step_ready && step.kind == STEP_BOUNDARY) begin
    lone_entries <= lone_entries + 1;
    if (!u_wport.u_intake.next_valid_q) lone_unheld <= lone_unheld + 1;
    if (lone_cycle - lone_last_pop <= 4) lone_close <= lone_close + 1;
    lone_last_pop <= lone_cycle;
  end
end

// One-cycle step: IDLE 1, CAPTURE at divide 2 or a SHIFT of one cycle
function automatic void lone_short(chan_program prog, int kind);
  logic [PORT_W-1:0] stim       [$];
  logic [PORT_W-1:0] expect_bits[$];
  logic [PORT_W-1:0] mask_bits  [$];
  case (kind)
    0: prog.idle(1);
    1: prog.capture();
    default: begin
      stim.push_back($urandom());
      expect_bits.push_back($urandom());
      mask_bits.push_back('0);
      prog.shift(1, 1'b0, '0, 1'b1, 0, 1'b1, stim, expect_bits, mask_bits);
    end
  endcase
endfunction

// Long step that leaves the step queue nearly empty behind it. The records
// of a long SHIFT hold the interpreter back until the SHIFT nearly ends.
function automatic void lone_drain(chan_program prog, int length);
  logic [PORT_W-1:0] stim       [$];
  logic [PORT_W-1:0] expect_bits[$];
  logic [PORT_W-1:0] mask_bits  [$];
  if (length < 0) begin
    prog.idle(-length);
    return;
  end
  for (int n = 0; n < length; n++) begin
    stim.push_back($urandom());
    expect_bits.push_back('0);
    mask_bits.push_back('0);
  end
  prog.shift(length, 1'b0, '0, 1'b0, 0, 1'b1, stim, expect_bits, mask_bits);
endfunction

// Run one program of the lone boundary sets. Within the decode budget with
// the latest start of the decode behind the first step, it must take no
// boundary wait. Past it, it must take exactly the budget's waits or underrun,
// at both starts where they depend on the start.
task automatic lone_run(chan_program prog, string name);
  sgi_budget   budget;
  int unsigned waits_before;
  int unsigned entries_before;
  int unsigned unheld_before;
  budget = budget_items(prog);
  void'(budget.run_range());
  waits_before   = model.waits_seen;
  entries_before = lone_entries;
  unheld_before  = lone_unheld;
  if (budget.in_budget()) begin
    budget_lead_check(budget, name);
    run_program(prog, 1'b0, name);
    expect_no_wait(waits_before, name);
  end else begin
    lone_over++;
    if (budget.start_bound) lone_directed++;
    if (budget.underrun) lone_underruns++;
    else lone_wait_cycles += budget.total_wait;
    budget_run(prog, name);
  end
  lone_programs++;
  if ($test$plusargs("SHOW_LONE") || (bwait_count !== '0)) begin
    $display("%s: %0d budget wait cycles, underrun %0d, %0d entries alone, %0d with no step held, BWAIT %0d",
             name, budget.total_wait, budget.underrun, lone_entries - entries_before,
             lone_unheld - unheld_before, bwait_count);
  end
endtask

// Start a program with a fresh port set-up and pattern
function automatic chan_program lone_begin(int base_offset);
  chan_program prog;
  prog = new(base_offset, START_LEVEL_MAX);

  // Both decompressor fields are zero at job start
  prog.cfg.dcmp_level  = '0;
  prog.cfg.dcmp_follow = '0;
  prog.port(1'b1, MAX_PORT_W, 2);
  return prog;
endfunction

function automatic void lone_end(chan_program prog);
  prog.idle(1);
  prog.capture();
  prog.finish();
  prog.seal(prog.words.size());
endfunction

// Runs of one or two PATTERNs behind a drained step queue
task automatic test_lone_bounds();
  int          drains[8] = '{0, 2, 4, 8, 12, 24, 40, -60};
  int          shapes[5][8] = '{
      '{1, 1, 1, 1, 0, 0, 0, 0},
      '{2, 2, 2, 2, 0, 0, 0, 0},
      '{1, 2, 1, 2, 0, 0, 0, 0},
      '{2, 1, 2, 1, 0, 0, 0, 0},
      '{1, 1, 1, 1, 1, 1, 1, 1}
  };
  chan_program prog;
  string       name;
  full_rate = 1'b1;

  foreach (drains[d]) begin
    for (int lead = 0; lead < 4; lead++) begin
      for (int lead_kind = 0; lead_kind < 3; lead_kind++) begin
        for (int s = 0; s < 5; s++) begin
          for (int gap = 1; gap <= 3; gap++) begin
            for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
              prog = lone_begin(4 * ((d + gap) % 4));
              prog.pattern_mark(1);
              if (drains[d] != 0) lone_drain(prog, drains[d]);
              for (int k = 0; k < lead; k++) lone_short(prog, lead_kind);

              // Add the runs, each followed by its gap
              for (int r = 0; r < 8 && shapes[s][r] > 0; r++) begin
                for (int p = 0; p < shapes[s][r]; p++) prog.pattern_mark(10 * r + p + 10);
                for (int k = 0; k < gap; k++) lone_short(prog, (gap_kind + k) % 3);
              end
              lone_end(prog);
              name = $sformatf(
                  "drain %0d, %0d x kind %0d, shape %0d, gap %0d x kind %0d",
                  drains[d], lead, lead_kind, s, gap, gap_kind);
              lone_run(prog, name);
            end
          end
        end
      end
    end
    $display("lone_bounds: drain %0d done, %0d programs run, %0d over the decode budget, %0d of them run at both starts",
             drains[d], lone_programs, lone_over, lone_directed);
  end

  // Place the last PATTERN of a run right in front of an IDLE 1 that the
  // port engine takes the cycle it is queued
  for (int drain = 24; drain <= 48; drain += 8) begin
    prog = lone_begin(0);
    prog.pattern_mark(1);
    lone_drain(prog, drain);
    for (int r = 0; r < 8; r++) begin
      prog.pattern_mark(10 * r + 10);
      prog.pattern_mark(10 * r + 11);
      prog.idle(1);
    end
    lone_end(prog);
    lone_run(prog, $sformatf("SHIFT %0d, 8 runs of 2 behind IDLE 1", drain));
  end
  full_rate = 1'b0;
  $display("lone_bounds: %0d entries alone, %0d with no step held, %0d within 4 cycles of another",
           lone_entries, lone_unheld, lone_close);
endtask

// Runs of two to four PATTERNs behind a long SHIFT, more than the interpreter
// can decode while the SHIFT's last records wait. The step behind a run that
// is late by the decode budget waits at the run's boundary, so every job must
// end DONE with the waits that the budget gives.
task automatic test_lone_long();
  chan_program prog;
  sgi_budget   budget;
  string       name;
  int unsigned ends_before;
  full_rate = 1'b1;
  for (int length = 2; length <= 4; length++) begin
    for (int runs = 4; runs <= 8; runs++) begin
      for (int drain = 24; drain <= 48; drain += 8) begin
        for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
          prog = lone_begin(0);
          prog.pattern_mark(1);
          lone_drain(prog, drain);
          for (int r = 0; r < runs; r++) begin
            for (int p = 0; p < length; p++) prog.pattern_mark(10 * r + p + 10);
            lone_short(prog, gap_kind);
          end
          lone_end(prog);
          name   = $sformatf("SHIFT %0d, %0d runs of %0d, gaps of kind %0d", drain, runs, length,
                             gap_kind);

          // Every wait of the budget lies in front of a step behind a run
          budget = budget_judge(prog);
          if (budget.underrun) begin
            budget_errors++;
            $error("%s: the budget gives an underrun in cycle %0d", name, budget.underrun_at);
          end
          foreach (budget.items[i]) begin
            int prior;
            prior = i - 1;
            while (prior >= 0 && budget.items[prior].kind == SGI_BUDGET_UNTIMED) prior--;
            if (budget.waits[i] > 0 && (prior < 0
                || budget.items[prior].kind != SGI_BUDGET_PATTERN)) begin
              budget_errors++;
              $error("%s: the budget waits in front of item %0d, which no PATTERN precedes",
                     name, i);
            end
          end

          ends_before = model.ends_seen;
          lone_run(prog, name);
          if (job_underrun || model.ends_seen != ends_before + 1) begin
            budget_errors++;
            $error("%s: the job did not end DONE", name);
          end
          if (budget.total_wait > 0) lone_waited++;
        end
      end
    end
  end
  full_rate = 1'b0;
  $display("lone_long: %0d programs run, %0d over the decode budget with %0d wait cycles, %0d waited",
           lone_programs, lone_over, lone_wait_cycles, lone_waited);
endtask

// Programs that open with more PATTERNs than the step queue holds folded
task automatic test_lone_leading();
  int          counts[4] = '{1532, 1533, 1600, 2100};
  chan_program prog;
  int unsigned waits_before;
  string       name;
  full_rate = 1'b1;
  foreach (counts[c]) begin
    for (int slow = 0; slow < 2; slow++) begin
      prog = lone_begin(4 * c);
      for (int p = 0; p < counts[c]; p++) prog.pattern_mark(p + 1);
      lone_short(prog, 2);
      lone_short(prog, 0);
      prog.pattern_mark(counts[c] + 1);
      lone_short(prog, 1);
      lone_end(prog);
      name = $sformatf("%0d leading PATTERNs, %s commit", counts[c], slow ? "slow" : "full");
      if (!budget_within(budget_judge(prog, SGI_BUDGET_LATEST_LEAD))) begin
        budget_errors++;
        $error("%s: over the decode budget", name);
      end
      waits_before = model.waits_seen;
      run_program(prog, slow, name);
      if (!slow) expect_no_wait(waits_before, name);
      lone_programs++;
      $display("%s: BWAIT %0d, step queue full of boundaries in %0d cycles so far", name,
               bwait_count, full_of_bounds);
    end
  end
  full_rate = 1'b0;
  $display("lone_leading: queue full of boundaries in %0d cycles, ready raised by a full queue %0d times",
           full_of_bounds, ready_on_full);
endtask

// Runs of two PATTERNs behind IDLE 60, each followed by IDLE 1, CAPTURE or
// SHIFT 1, the whole program committed. The step queue fills during the IDLE,
// and the budget leaves the boundaries out of its count.
task automatic test_queue_bounds();
  string       kind_names[4] = '{"IDLE 1", "CAPTURE", "SHIFT 1", "mixed"};
  chan_program progs[$];
  chan_program prog;
  sgi_budget   budget;
  int          limit;
  int unsigned waits_before;
  string       name;
  full_rate = 1'b1;
  for (int kind = 0; kind < 4; kind++) begin
    progs.delete();
    for (int runs = 0; runs <= 40; runs++) begin
      prog = lone_begin(4 * (kind % 4));
      prog.pattern_mark(1);
      prog.idle(60);
      for (int r = 0; r < runs; r++) begin
        prog.pattern_mark(10 + 2 * r);
        prog.pattern_mark(11 + 2 * r);
        lone_short(prog, (kind == 3) ? r % 3 : kind);
      end
      lone_end(prog);
      progs.push_back(prog);
    end

    // Every run count up to the limit takes no wait, past it the budget's
    limit = budget_limit(progs);
    if (limit < 0) begin
      budget_errors++;
      $error("%s: no limit within %0d runs", kind_names[kind], progs.size() - 1);
      continue;
    end
    for (int runs = 10; runs <= limit + 1 || runs <= 14; runs++) begin
      name   = $sformatf("IDLE 60, %0d runs of 2, %s", runs, kind_names[kind]);
      budget = budget_items(progs[runs]);
      if (budget.run_range()) begin
        budget_errors++;
        $error("%s: waits depend on the start of decode", name);
        continue;
      end
      if (budget.queue_holds > 0) queue_held_programs++;
      if (runs <= limit) begin
        waits_before = model.waits_seen;
        run_program(progs[runs], 1'b0, name);
        expect_no_wait(waits_before, name);
        lone_programs++;
      end else begin
        lone_over++;
        budget_run(progs[runs], name);
        if (budget.underrun) lone_underruns++;
        else lone_wait_cycles += budget.total_wait;
      end
      $display("%s: %0d budget wait cycles, underrun %0d, %0d decodes held for room, BWAIT %0d",
               name, budget.total_wait, budget.underrun, budget.queue_holds, bwait_count);
    end
    $display("queue_bounds: %s done, limit %0d runs, %0d programs within, %0d past",
             kind_names[kind], limit, lone_programs, lone_over);
  end
  full_rate = 1'b0;
endtask

// Enough of the case seen for a verdict
function automatic bit lone_covered(string test_name);
  case (test_name)
    "lone_bounds": return lone_programs > 1000 && lone_unheld > 100 && lone_close > 100;
    "lone_long": return lone_programs > 20 && lone_unheld > 20 && lone_waited > 20;
    "lone_commit": begin
      for (int o = -2; o <= 2; o++) begin
        if (!commit_offsets.exists(o) || commit_offsets[o] < 20) return 1'b0;
      end
      return commit_programs > 200 && commit_waits > 0 && commit_queue_held > 100
          && (commit_slack.exists(-2) || commit_slack.exists(-1) || commit_slack.exists(0)
              || commit_slack.exists(1)) && commit_front_waits > 20 && commit_lead_waits > 20;
    end
    "queue_bounds": return lone_programs >= 20 && lone_over >= 4 && queue_held_programs >= 20;
    default: return lone_programs == 8 && model.ends_seen == 8;
  endcase
endfunction

// Release cycles that the start rule gives, as seen on pattern_release_o.
// A PATTERN is released in the first cycle in which C meets its rule and
// after the release of the PATTERN before it, and the pulse follows a cycle
// later.
function automatic int_queue_t rule_releases(chan_program prog, ref int committed_at[$],
                                             input bit slow_commit);
  int_queue_t pulses;
  int         fire;
  int         first_line;
  int         need;
  int         lines;
  fire  = -1;
  lines = prog.num_lines();
  for (int k = 0; k < prog.patterns_run && k < prog.pattern_words.size(); k++) begin
    int held;
    first_line = prog.line_of(prog.pattern_words[k]);
    need       = int'(prog.words[prog.pattern_words[k]+1][15:0]);
    if (!slow_commit && prog.start_level < need) need = prog.start_level;
    if (slow_commit && 63 < need) need = 63;
    if (lines - first_line < need) need = lines - first_line;
    held = -1;
    foreach (committed_at[c]) begin
      if (c >= 1 && committed_at[c] - first_line >= need) begin
        held = c;
        break;
      end
    end
    if (held < 0) break;
    fire = (held > fire + 1) ? held : fire + 1;
    pulses.push_back(fire + 1);
  end
  return pulses;
endfunction

// The step queue never fills with boundaries before the first timed step
before_first_step_a :
assert property (@(posedge clk) disable iff (!rst_n)
    !u_interp.u_issue.u_out.first_seen_q |-> u_interp.u_issue.u_out.step_count != 4'(8));

// Sweep the cycle in which the last line is committed around the decode of
// the PATTERN that needs it, and plan the schedule from the start rule and
// the holds. A commit that finds the interpreter at the front of its lines
// holds the release until the line is in hand, two cycles with the line taken
// in the commit cycle, and a decode that waits for the line longer than its
// lead holds it until the interpreter has stopped behind the END. The sweep
// needs first waits of both kinds, and some that come with the commit one
// cycle or less after the decode.
task automatic test_lone_commit();
  int          drains[5] = '{24, 32, 40, 48, -60};
  chan_program prog;
  string       name;
  int          target;
  int          tail_word;
  int          first_line;
  int          need;
  int          decoded;
  int          first_wait;
  int          last_mark;
  sgi_budget_hold_e why;
  int unsigned waits_before;
  sgi_budget   budget;
  full_rate    = 1'b1;
  spec_release = 1'b1;
  foreach (drains[d]) begin
    for (int lead = 0; lead <= 14; lead++) begin
    for (int run = 1; run <= 2; run++) begin
      for (int gap = 1; gap <= 2; gap++) begin
        for (int gap_kind = 0; gap_kind < 3; gap_kind++) begin
          prog = lone_begin(4 * ((lead + gap + gap_kind) % 4));
          prog.pattern_mark(1);
          lone_drain(prog, drains[d]);
          lone_short(prog, gap_kind);

          // Spend the decode lead with runs of two behind one-cycle steps
          for (int k = 0; k < lead; k++) begin
            prog.pattern_mark(100 + 2 * k);
            prog.pattern_mark(101 + 2 * k);
            lone_short(prog, (gap_kind + k) % 3);
          end
          for (int p = 0; p < run; p++) prog.pattern_mark(10 + p);
          for (int k = 0; k < gap; k++) lone_short(prog, (gap_kind + k) % 3);
          prog.idle(30);

          // Start the tail on a line of its own, which is held back
          while ((prog.base_offset + 4 * prog.words.size()) % 16 != 0) prog.select_wir(1'b0);
          tail_word = prog.words.size();
          lone_end(prog);
          target     = prog.pattern_words.size() - 1;
          first_line = prog.line_of(prog.pattern_words[target]);
          need       = int'(prog.words[prog.pattern_words[target]+1][15:0]);
          if (prog.start_level < need) need = prog.start_level;
          if (prog.num_lines() - first_line < need) need = prog.num_lines() - first_line;
          budget = budget_judge(prog, SGI_BUDGET_LATEST_LEAD);
          if (first_line + need <= prog.line_of(tail_word) || !budget_within(budget)) begin
            commit_unheld++;
            continue;
          end
          if (budget.queue_holds > 0) commit_queue_held++;

          // Find the decode cycle with the line held long, then sweep around
          // it. The dispatch delay is set, not drawn, so that the probe and
          // every run of the sweep decode the PATTERN in the same cycle.
          start_delay = (lead + run + gap + gap_kind) % 4;
          hold_lines = prog.line_of(tail_word);
          hold_until = 400;
          run_program(prog, 1'b0, "probe");
          decoded = (commit_decodes.size() > target) ? commit_decodes[target] : -1;
          if (decoded < 0) begin
            stream_fail($sformatf("drain %0d, run %0d: PATTERN %0d not decoded", drains[d], run,
                                  target));
            continue;
          end
          first_wait = 1 << 30;
          for (int offset = -4; offset <= 30 && offset < first_wait + 3; offset++) begin
            hold_until   = decoded + offset;
            waits_before = model.waits_seen;
            name = $sformatf(
                "drain %0d, lead %0d, run of %0d, gap %0d x kind %0d, commit at decode %0d",
                drains[d], lead, run, gap, gap_kind, offset);
            run_program(prog, 1'b0, name);
            decoded = commit_decodes[target];
            commit_offsets[hold_until-decoded]++;
            commit_waits += model.waits_seen - waits_before;
            commit_programs++;

            // Tell what held the releases in front of the first wait of the sweep
            if (model.waits_seen != waits_before && first_wait > offset) begin
              first_wait = offset;
              why        = SGI_BUDGET_FREE;
              foreach (held_budget.waits[k]) begin
                if (held_budget.waits[k] > 0) begin
                  why = held_budget.hold_before(k);
                  break;
                end
              end
              if (why == SGI_BUDGET_BY_LEAD) commit_lead_waits++;
              if (why == SGI_BUDGET_BY_FRONT) commit_front_waits++;
            end

            // Compare the budget's decode of the last PATTERN with the interpreter's
            last_mark = -1;
            foreach (held_budget.items[k]) begin
              if (held_budget.items[k].kind == SGI_BUDGET_PATTERN) last_mark = k;
            end
            if (last_mark >= 0 && held_budget.decoded[last_mark] != decoded) commit_decode_apart++;
            if ($test$plusargs("SHOW_LONE")) begin
              $display("%s: decoded %0d, committed %0d, waits %0d, BWAIT %0d", name, decoded,
                       hold_until, model.waits_seen - waits_before, bwait_count);
            end
          end
          hold_lines = -1;
          if (first_wait < (1 << 30)) commit_slack[first_wait-1]++;
        end
      end
    end
    end
    $display("lone_commit: drain %0d done, %0d programs, %0d left out with the rule met early or over the budget, %0d with decode held for room in the step queue",
             drains[d], commit_programs, commit_unheld, commit_queue_held);
  end
  start_delay  = -1;
  spec_release = 1'b0;
  full_rate    = 1'b0;
  foreach (commit_offsets[o]) begin
    $display("lone_commit: line committed %0d cycles after the decode in %0d programs", o,
             commit_offsets[o]);
  end
  foreach (commit_slack[o]) begin
    $display("lone_commit: last commit with no wait %0d cycles after the decode in %0d programs",
             o, commit_slack[o]);
  end
  $display("lone_commit: %0d wait cycles in the planned schedules", commit_waits);
  $display("lone_commit: first waits behind a release held by a commit at the front %0d, by a negative lead %0d",
           commit_front_waits, commit_lead_waits);
  $display("lone_commit: %0d runs in which the budget decodes the last PATTERN in another cycle than the interpreter",
           commit_decode_apart);
endtask
