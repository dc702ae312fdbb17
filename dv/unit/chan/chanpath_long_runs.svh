// Runs of more than 255 PATTERNs

int unsigned long_programs;
int unsigned long_at_limit;
int unsigned long_past;
int unsigned long_beside_full;
int unsigned long_most_entries;

// Watch the step queue: boundary entries queued at once, and cycles with
// eight steps queued beside a boundary entry
always @(posedge clk) begin
  if (rst_n) begin
    int entries;
    entries = int'(u_interp.u_issue.u_out.step_count) - int'(u_interp.u_issue.u_out.real_count_q);
    if (entries > int'(long_most_entries)) long_most_entries <= entries;
    if (entries > 0 && u_interp.u_issue.u_out.real_count_q == 4'(8)) begin
      long_beside_full <= long_beside_full + 1;
    end
  end
end

// IDLE long enough to decode every run behind it, the given one-cycle steps,
// the runs with one CAPTURE after each, twelve CAPTUREs that fill the step
// queue, untimed SELECTs, one step, and a sampled SHIFT of fill well behind
function automatic chan_program long_program(int runs[$], int lead, int untimed, int after);
  chan_program       prog;
  int                total;
  logic [PORT_W-1:0] stim       [$];
  logic [PORT_W-1:0] expect_bits[$];
  logic [PORT_W-1:0] mask_bits  [$];
  total = 0;
  foreach (runs[r]) total += runs[r];
  prog = budget_begin(2);
  prog.idle(total + 40 * runs.size() + 200);
  for (int k = 0; k < lead; k++) prog.capture();
  foreach (runs[r]) begin
    for (int p = 0; p < runs[r]; p++) prog.pattern_mark(10000 * (r + 1) + p);
    prog.capture();
  end
  for (int c = 0; c < 12; c++) prog.capture();
  for (int k = 0; k < untimed; k++) budget_untimed(prog, 2, k);
  budget_step(prog, after);
  prog.idle(20);
  prog.shift(2, 1'b1, $urandom(), 1'b0, 0, 1'b1, stim, expect_bits, mask_bits);
  lone_end(prog);
  return prog;
endfunction

// Run one shape at the decode budget's limit and one instruction past it
task automatic long_shape(int runs[$], int lead, int after);
  string       step_names[3] = '{"IDLE 1", "CAPTURE", "SHIFT 2"};
  chan_program progs     [$];
  sgi_budget   budget;
  string       shape;
  string       run_text;
  int          limit;
  run_text = "";
  foreach (runs[r]) run_text = {run_text, (r == 0) ? "" : " ", $sformatf("%0d", runs[r])};
  shape = $sformatf("runs %s, %0d CAPTUREs in front, %s behind", run_text, lead,
                    step_names[after]);
  for (int z = 0; z <= 40; z++) progs.push_back(long_program(runs, lead, z, after));
  limit = budget_limit(progs);
  if (limit < 0) begin
    budget_errors++;
    $error("%s: no limit within %0d untimed instructions", shape, progs.size() - 1);
    return;
  end
  budget = budget_judge(progs[limit], SGI_BUDGET_LATEST_LEAD);
  if (budget.queue_holds == 0) begin
    budget_errors++;
    $error("%s: the step queue never fills by the budget", shape);
  end
  for (int z = limit; z <= limit + 1; z++) begin
    lone_run(progs[z], $sformatf("%s, %0d untimed", shape, z));
    long_programs++;
    if (z == limit) long_at_limit++;
    else long_past++;
  end
  $display("long_runs: %s, limit %0d untimed, BWAIT %0d past it", shape, limit, bwait_count);
endtask

// Runs of 256 to 1300 PATTERNs, alone and several in one program, behind a
// long IDLE that the port engine runs with no step, one step or two steps
// held and queued in front of the run
task automatic test_long_runs();
  int lengths[5] = '{256, 300, 511, 1000, 1300};
  int leads  [3] = '{0, 1, 3};
  full_rate = 1'b1;
  foreach (lengths[n]) begin
    foreach (leads[l]) begin
      for (int after = 0; after < 3; after += 2) long_shape('{lengths[n]}, leads[l], after);
    end
  end
  foreach (leads[l]) begin
    long_shape('{300, 2, 600, 256}, leads[l], 1);
    long_shape('{1000, 511, 3}, leads[l], 2);
  end
  full_rate = 1'b0;
  $display("long_runs: %0d programs, %0d at the limit, %0d past it, up to %0d boundary entries queued, %0d cycles with eight steps beside one",
           long_programs, long_at_limit, long_past, long_most_entries, long_beside_full);
endtask
