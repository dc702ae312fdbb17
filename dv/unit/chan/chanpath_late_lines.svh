// Releases that wait for lines committed at the boundary

int unsigned late_programs;
int unsigned late_underruns;
int unsigned late_errors;
int unsigned late_front_seen;

// Releases of the start rule that a commit at the front moved later
int unsigned held_moves;
longint      late_waits;

// Cycle of the first commit of the late lines
localparam int LATE_COMMIT_AT = 700;

// Pattern A of IDLEs, then padding so that the next word starts a line at
// word offset
function automatic chan_program late_begin(int width, int divide, int word_offset);
  chan_program prog;
  prog                 = new(0, (START_LEVEL_MAX < 48) ? START_LEVEL_MAX : 48);
  prog.cfg.dcmp_level  = '0;
  prog.cfg.dcmp_follow = '0;
  prog.port(1'b1, width, divide);
  prog.pattern_mark(1);
  for (int k = 0; k < 20; k++) prog.idle(6);
  while (prog.words.size() % 4 != word_offset) prog.select_wir(1'b0);
  return prog;
endfunction

// A SHIFT of streamed stimulus and expected data
function automatic void late_shift(chan_program prog, int count);
  logic [PORT_W-1:0] stim       [$];
  logic [PORT_W-1:0] expect_bits[$];
  logic [PORT_W-1:0] mask_bits  [$];
  for (int n = 0; n < count; n++) begin
    stim.push_back($urandom());
    expect_bits.push_back($urandom());
    mask_bits.push_back('0);
  end
  prog.shift(count, 1'b0, '0, 1'b1, 0, 1'b1, stim, expect_bits, mask_bits);
endfunction

// The worked case: PATTERN B in the last two words of line k, the SHIFT's
// instruction, count and first records in line k + 1, the rest of its records
// from line k + 2 on, then CAPTURE and END
function automatic chan_program late_record_program(int width, int divide, output int first_late);
  chan_program prog;
  int          in_line;
  prog = late_begin(width, divide, 2);
  prog.pattern_mark(2);
  in_line = 64 / (2 * width);
  late_shift(prog, in_line + 5);
  prog.capture();
  prog.finish();
  prog.seal(prog.words.size());
  first_late = prog.line_of(prog.pattern_words[1]) + 2;
  return prog;
endfunction

// The second form: the instructions behind PATTERN B in the late lines
function automatic chan_program late_setup_program(int width, int divide, output int first_late);
  chan_program prog;
  prog = late_begin(MAX_PORT_W, 2, 2);
  prog.pattern_mark(2);
  prog.dcmp(DCMP_W'(1), '0);
  prog.select_wir(1'b0);
  prog.port(1'b1, width, divide);
  prog.capture();
  late_shift(prog, 4);
  prog.capture();
  prog.finish();
  prog.seal(prog.words.size());
  first_late = prog.line_of(prog.pattern_words[1]) + 1;
  return prog;
endfunction

// A drawn mix behind PATTERN B in the late lines, as a ring refill meets it:
// SHIFTs of streamed data, captures, IDLEs, set-up and further PATTERNs, all
// within three lines so that the interpreter's buffer takes them at once
function automatic chan_program late_mixed_program(int width, int divide, output int first_late);
  chan_program prog;
  int          room;
  int          count;
  prog = late_begin(width, divide, 2);
  prog.pattern_mark(2);
  first_late = prog.line_of(prog.pattern_words[1]) + 1;
  room       = 11;
  while (room > 0) begin
    case ($urandom_range(5))
      0: begin
        count = 1 + $urandom_range(2);
        if (2 + (count * 2 * width + 31) / 32 > room) continue;
        late_shift(prog, count);
        room -= 2 + (count * 2 * width + 31) / 32;
      end
      1: begin
        prog.capture();
        room--;
      end
      2: begin
        prog.idle(1 + $urandom_range(4));
        room--;
      end
      3: begin
        prog.dcmp(DCMP_W'($urandom_range(3)), '0);
        room--;
      end
      4: begin
        if (room < 2) continue;
        prog.pattern_mark(3 + $urandom_range(100));
        room -= 2;
      end
      default: begin
        prog.select_wir(1'b0);
        room--;
      end
    endcase
  end
  prog.finish();
  prog.seal(prog.words.size());
  return prog;
endfunction

// Plan the cycle in which each line is handed to the interpreter: one line a
// cycle, line_lag cycles after its commit at the earliest
function automatic int_queue_t late_offers(int lines, int first_late);
  int_queue_t offers;
  int         at;
  for (int x = 0; x < lines; x++) begin
    if (x < first_late) begin
      offers.push_back(-1);
      continue;
    end
    at = -1;
    foreach (commit_plan_cycle[p]) begin
      if (commit_plan_lines[p] > x && at < 0) at = commit_plan_cycle[p];
    end
    at += line_lag;
    if (x > first_late && offers[x-1] + 1 > at) at = offers[x-1] + 1;
    offers.push_back(at);
  end
  return offers;
endfunction

// Give the budget the late lines: a decode floor for every instruction and
// record in them, and the start rule of each PATTERN
function automatic void late_plan(chan_program prog, int first_late, int_queue_t offers);
  int  record;
  int  need;
  int  first_line;
  int  mark;
  int  last_word;
  int  bits;
  int  record_bits;
  int  held;
  int  lines;
  lines = prog.num_lines();
  late_decode_floor.delete();
  late_record_floor.delete();
  late_release_floor.delete();
  record = 0;
  mark   = 0;
  foreach (prog.instrs[i]) begin
    chan_instr instr;
    instr     = prog.instrs[i];
    last_word = instr.first_word + ((prog.words[instr.first_word][31:24] == 8'h10) ? 1 :
        instr.words - 1);
    if (prog.line_of(last_word) >= first_late) begin
      late_decode_floor[i] = offers[prog.line_of(last_word)] + 1;
    end

    // Records lie behind the instruction and its count, bit by bit
    if (prog.words[instr.first_word][31:24] == 8'h10) begin
      record_bits = 2 * int'(instr.steps[0].port.width);
      foreach (instr.recs[r]) begin
        bits      = (r + 1) * record_bits - 1;
        last_word = instr.first_word + 2 + bits / 32;
        if (prog.line_of(last_word) >= first_late) begin
          late_record_floor[record] = offers[prog.line_of(last_word)] + 1;
        end
        record++;
      end
    end

    // The start rule against the planned commits
    if (prog.words[instr.first_word][31:24] == 8'h20) begin
      first_line = prog.line_of(instr.first_word);
      need       = int'(prog.words[instr.first_word+1][15:0]);
      if (prog.start_level < need) need = prog.start_level;
      if (lines - first_line < need) need = lines - first_line;
      held = -1;
      if (first_late - first_line < need) begin
        foreach (commit_plan_cycle[p]) begin
          if (held < 0 && commit_plan_lines[p] - first_line >= need) held = commit_plan_cycle[p];
        end
        late_release_floor[i] = held + 1;
      end
      mark++;
    end
    if (instr.is_end) break;
  end
endfunction

// Commits that find the interpreter holding every line committed before
// them, seen at its ports, each with the first later cycle in which it has
// taken every committed line or holds three lines. A line that is offered
// and not taken shows three lines held. The count is taken as zero before
// the cycle of job_start.
function automatic void find_front_commits(ref int committed_at[$]);
  int taken;
  int refused;
  int prior;
  int in_hand;
  late_front.delete();
  late_front_in_hand.delete();

  // Find the commits
  taken = 0;
  foreach (committed_at[c]) begin
    while (taken < line_taken_at.size() && line_taken_at[taken] < c) taken++;
    prior = (c == 0) ? 0 : committed_at[c-1];
    if (committed_at[c] > prior && taken >= prior) late_front.push_back(c);
  end

  // Find the end of each hold
  foreach (late_front[f]) begin
    in_hand = committed_at.size();
    taken   = 0;
    refused = 0;
    for (int c = late_front[f] + 1; c < committed_at.size(); c++) begin
      while (taken < line_taken_at.size() && line_taken_at[taken] < c) taken++;
      while (refused < line_refused_at.size() && line_refused_at[refused] < c) refused++;
      if (taken >= committed_at[c]
          || (refused < line_refused_at.size() && line_refused_at[refused] == c)) begin
        in_hand = c;
        break;
      end
    end
    late_front_in_hand.push_back(in_hand);
  end
endfunction

// Run one program with its late lines and hold the port engine to the budget
task automatic late_run(chan_program prog, int first_late, string name);
  int_queue_t  offers;
  sgi_budget   budget;
  int unsigned errors_before;
  errors_before = model.errors + stream_errors;
  offers        = late_offers(prog.num_lines(), first_late);
  late_plan(prog, first_late, offers);
  hold_lines    = first_late;
  hold_until    = -1;
  budget_plan   = 1'b1;
  budget_lead   = -1;
  plan_front    = 1'b1;
  run_program(prog, 1'b0, name);
  plan_front  = 1'b0;
  budget_plan = 1'b0;
  hold_lines  = -1;
  late_front_seen += late_front.size();
  budget      = budget_judge(prog, -1, last_start_at);
  late_programs++;
  late_waits += budget.total_wait;

  // The planned hand-over of the late lines must be what the bench did
  for (int x = first_late; x < prog.num_lines(); x++) begin
    if (x >= line_taken_at.size() || line_taken_at[x] != offers[x]) begin
      late_errors++;
      $error("%s: line %0d handed over in cycle %0d, planned for %0d", name, x,
             (x < line_taken_at.size()) ? line_taken_at[x] : -1, offers[x]);
    end
  end
  if (budget.underrun) begin
    late_errors++;
    $error("%s: the budget underruns at item %0d in cycle %0d", name, budget.underrun_item,
           budget.underrun_at);
  end
  if (job_underrun) begin
    late_underruns++;
    late_errors++;
    $error("%s: UNDERRUN, the budget gives %0d wait cycles", name, budget.total_wait);
  end
  if (bwait_count !== COUNT_W'(budget.total_wait)) begin
    late_errors++;
    $error("%s: BWAIT %0d, the budget gives %0d", name, bwait_count, budget.total_wait);
  end
  if ($test$plusargs("SHOW_LATE") || model.errors + stream_errors != errors_before) begin
    budget.show(name);
  end
  late_decode_floor.delete();
  late_record_floor.delete();
  late_release_floor.delete();
  late_front.delete();
  late_front_in_hand.delete();
  commit_plan_cycle.delete();
  commit_plan_lines.delete();
endtask

// Commit the late lines in two steps, the second at LATE_COMMIT_AT and the
// first spread cycles before it, with lag cycles from a commit to the line
// reaching the interpreter, as the ring takes
task automatic test_late_lines();
  chan_program prog;
  int          first_late;
  int          split;
  int          widths[3];
  int          only_form;
  int          only_lag;
  int          only_spread;
  string       form_names[3] = '{"records late", "set-up late", "drawn mix late"};

  // One case alone with +LATE_FORM, +LATE_LAG and +LATE_SPREAD
  if (!$value$plusargs("LATE_FORM=%d", only_form)) only_form = -1;
  if (!$value$plusargs("LATE_LAG=%d", only_lag)) only_lag = -1;
  if (!$value$plusargs("LATE_SPREAD=%d", only_spread)) only_spread = -1;
  full_rate   = 1'b1;
  start_delay = 60;
  widths      = '{(MAX_PORT_W < 32) ? MAX_PORT_W : 32, (MAX_PORT_W < 8) ? MAX_PORT_W : 8,
                  (MAX_PORT_W < 21) ? MAX_PORT_W : 21};
  for (int form = 0; form < 3; form++) begin
    for (int divide = 2; divide <= 3; divide++) begin
      for (int lag = 0; lag <= 4; lag++) begin
        for (int spread = 0; spread <= ((form == 2) ? 19 : 8); spread++) begin
          if ((only_form >= 0 && form != only_form) || (only_lag >= 0 && lag != only_lag)
              || (only_spread >= 0 && spread != only_spread)) begin
            continue;
          end
          if (form == 0) prog = late_record_program(widths[0], divide, first_late);
          else if (form == 1) prog = late_setup_program(widths[1], divide, first_late);
          else prog = late_mixed_program(widths[2], divide, first_late);
          line_lag = lag;

          // All late lines at once, or the first of them spread cycles early;
          // the drawn mixes commit theirs at once
          split = (spread == 0 || form == 2) ? prog.num_lines() : first_late + 1;
          commit_plan_cycle.push_back(LATE_COMMIT_AT - ((form == 2) ? 0 : spread));
          commit_plan_lines.push_back(split);
          commit_plan_cycle.push_back(LATE_COMMIT_AT);
          commit_plan_lines.push_back(prog.num_lines());
          late_run(prog, first_late, $sformatf(
                   "%s, W %0d, D %0d, lag %0d, %s %0d", form_names[form], widths[form], divide,
                   lag, (form == 2) ? "draw" : "first late line early by", spread));
        end
      end
    end
    $display("late_lines: %s done, %0d programs, %0d errors", form_names[form], late_programs,
             model.errors + stream_errors + late_errors);
  end
  line_lag    = 0;
  start_delay = -1;
  full_rate   = 1'b0;
  $display("late_lines: %0d programs, %0d commits at the front, %0d wait cycles, %0d underruns, %0d errors",
           late_programs, late_front_seen, late_waits, late_underruns, late_errors);
endtask

// Release cycles of the start rule moved by the holds, from a walk of the
// budget on the lines as the bench handed them over. Every instruction and
// record gets the cycle after the hand-over of its line as its floor, so that
// the walk decodes from the first step as the interpreter could, and its lead
// counts from there.
function automatic int_queue_t held_releases(chan_program prog, int_queue_t rule,
                                             ref int committed_at[$], input int start_at);
  sgi_budget  budget;
  int         record;
  int         mark;
  int         last_word;
  int         line;
  int         record_bits;
  int_queue_t moved;
  late_decode_floor.delete();
  late_record_floor.delete();
  late_release_floor.delete();
  find_front_commits(committed_at);

  // Floors for every word handed over, and the rule's releases
  record = 0;
  mark   = 0;
  foreach (prog.instrs[i]) begin
    chan_instr instr;
    instr     = prog.instrs[i];
    last_word = instr.first_word + ((prog.words[instr.first_word][31:24] == 8'h10) ? 1 :
        instr.words - 1);
    line      = prog.line_of(last_word);
    if (line < line_taken_at.size()) late_decode_floor[i] = line_taken_at[line] + 1;
    if (prog.words[instr.first_word][31:24] == 8'h10 && !prog.words[instr.first_word][0]) begin
      record_bits = int'(instr.steps[0].port.width) * (1 + (prog.words[instr.first_word][1] ? 1 : 0)
          + ((prog.words[instr.first_word][3:2] == 2'd2) ? 1 : 0));
      foreach (instr.recs[r]) begin
        last_word = instr.first_word + 2 + ((r + 1) * record_bits - 1) / 32;
        line      = prog.line_of(last_word);
        if (line < line_taken_at.size()) late_record_floor[record] = line_taken_at[line] + 1;
        record++;
      end
    end else begin
      record += instr.recs.size();
    end
    if (prog.words[instr.first_word][31:24] == 8'h20) begin
      if (mark < rule.size()) late_release_floor[i] = rule[mark];
      mark++;
    end
    if (instr.is_end) break;
  end
  budget = budget_items(prog);
  budget.run(start_at, -1);
  held_budget = budget;
  late_decode_floor.delete();
  late_record_floor.delete();
  late_release_floor.delete();
  late_front.delete();
  late_front_in_hand.delete();
  for (int k = 0; k < rule.size(); k++) begin
    moved.push_back((k < budget.releases.size()) ? budget.releases[k] : rule[k]);
    if (moved[k] != rule[k]) held_moves++;
  end
  return moved;
endfunction
