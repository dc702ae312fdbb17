// Decode budget of a top-level program

// Cycles from dispatch to the first step. The decode behind the first timed step is counted
// from the dispatch cycle at the latest.
localparam int SGI_TOP_START_LEAD = 4;

class sgi_budget_top;
  sgi_budget budget;
  // Budget item of each decoded step, and the steps themselves
  int        item_of_step  [$];
  sgi_step   steps         [$];
  // Wait cycles expected at each boundary step; a run of PATTERNs waits at its first one
  int        boundary_wait [$];
  int        total_wait;
  int        waiting_boundaries;
  // Waiting boundaries whose step behind has records (SHIFT or LOS capture)
  int        record_waits;
  // Step index of the underrun, or -1
  int        underrun_at_step;
  // Cycles of the underrun and of END from the first step, or -1
  int        underrun_offset;

  // The same with the earliest start of the decode behind the first timed step. The account
  // above takes the latest start, and an earlier start can only remove waits.
  int        early_lead;
  int        early_wait    [$];
  int        early_total;
  int        early_underrun_step;
  int        early_underrun_offset;

  function new();
    budget = new();
  endfunction

  // Words of a decoded instruction, from its step
  static function int step_words(sgi_step step);
    case (step.kind)
      SK_SHIFT: begin
        int bits = step.width * ((step.stim_fill ? 0 : 1) + (step.exp_en ? 1 : 0) +
                                 (step.mask_mode == 2 ? 1 : 0));
        return 2 + (step.stim_fill ? 1 : 0) + int'((longint'(step.count) * bits + 31) / 32);
      end
      SK_ATSPEED: return step.los ? 3 : 2;
      SK_POLL: return 6;
      SK_BOUNDARY: return 2;
      SK_MISR: return 5;
      SK_CHECK: return 3;
      default: return 1;
    endcase
  endfunction

  // A SHIFT with streamed data whose count reaches a quarter of the words left takes the
  // slow length check, which pushes its step four cycles after the decode
  static function bit near_end(sgi_step step, int prog_words);
    int streams = (step.stim_fill ? 0 : 1) + (step.exp_en ? 1 : 0) + (step.mask_mode == 2 ? 1 : 0);
    return streams > 0 && step.count >= (prog_words - step.word_index) / 4;
  endfunction

  // Items from the decoded steps; PORT, SELECT, MASK and DCMP are read from the words between
  // them. A POLL without attempts from the model is taken to match on its first attempt.
  function void build(bit [31:0] words[$], int prog_len_bytes, sgi_step steps[$]);
    int prog_words = prog_len_bytes / 4;
    int pc = 0;
    budget.clear();
    item_of_step.delete();
    foreach (steps[s]) begin
      sgi_step step = steps[s];

      // Untimed instructions in front of the step
      while (pc < step.word_index && pc < words.size()) begin
        bit [7:0] opcode = words[pc][31:24];
        budget.add_untimed(1);
        pc += opcode == OPC_MASK ? 2 : 1;
      end

      // The step itself
      item_of_step.push_back(budget.items.size());
      case (step.kind)
        SK_SHIFT: budget.add_shift(step.count, step.divide, near_end(step, prog_words));
        SK_CAPTURE, SK_UPDATE, SK_IDLE: budget.add_step(step.length());
        SK_ATSPEED: begin
          if (step.los) budget.add_los(step.count);
          else budget.add_step(step.count);
        end
        SK_POLL: begin
          int length = step.length();
          budget.add_poll(length > 0 ? length : step.attempt_length());
        end
        SK_BOUNDARY: budget.add_pattern();
        SK_MISR: budget.add_untimed(2);
        SK_CHECK: budget.add_untimed(1);
        default: budget.add_end();
      endcase
      if (step.kind inside {SK_END, SK_ERROR}) break;
      pc = step.word_index + step_words(step);
    end
  endfunction

  // Walk the budget and place each step's wait at the first boundary in front of it
  function void predict(bit [31:0] words[$], int prog_len_bytes, sgi_step steps[$],
                        int start_lead = SGI_TOP_START_LEAD);
    int first_boundary = -1;
    this.steps = steps;
    build(words, prog_len_bytes, steps);
    budget.run(0, start_lead);
    boundary_wait.delete();
    total_wait = 0;
    waiting_boundaries = 0;
    record_waits = 0;
    foreach (steps[s]) boundary_wait.push_back(0);
    foreach (item_of_step[s]) begin
      int item = item_of_step[s];
      if (steps[s].kind == SK_BOUNDARY) begin
        if (first_boundary < 0) first_boundary = s;
        continue;
      end
      if (!steps[s].timed() && !(steps[s].kind inside {SK_END, SK_ERROR})) continue;
      if (first_boundary >= 0 && budget.wait_before(item) > 0) begin
        boundary_wait[first_boundary] = budget.wait_before(item);
        total_wait += budget.wait_before(item);
        waiting_boundaries++;
        if (budget.items[item].records > 0) record_waits++;
      end
      first_boundary = -1;
    end
    underrun_at_step = find_underrun_step();
    underrun_offset  = budget.underrun ? budget.underrun_at - 3 : -1;
  endfunction

  // Predict with the latest start, then with the earliest, and keep both
  function void predict_range(bit [31:0] words[$], int prog_len_bytes, sgi_step steps[$],
                              int earliest_lead);
    early_lead = earliest_lead;
    predict(words, prog_len_bytes, steps, earliest_lead);
    early_wait            = boundary_wait;
    early_total           = total_wait;
    early_underrun_step   = underrun_at_step;
    early_underrun_offset = underrun_offset;
    predict(words, prog_len_bytes, steps, SGI_TOP_START_LEAD);
  endfunction

  // The two starts give different waits or a different underrun
  function bit open();
    if (early_total != total_wait || early_underrun_step != underrun_at_step) return 1;
    if (early_underrun_offset != underrun_offset) return 1;
    foreach (boundary_wait[s]) if (early_wait[s] != boundary_wait[s]) return 1;
    return 0;
  endfunction

  // Fewest and most wait cycles allowed at boundary step s
  function int least_wait(int s);
    return early_wait[s] < boundary_wait[s] ? early_wait[s] : boundary_wait[s];
  endfunction

  function int most_wait(int s);
    return early_wait[s] > boundary_wait[s] ? early_wait[s] : boundary_wait[s];
  endfunction

  // Wait cycles allowed at the boundaries up to step s, whose bounds are the two starts'
  // sums because each step begins no later with the earlier start
  function int early_sum(int s);
    int sum = 0;
    for (int k = 0; k <= s && k < early_wait.size(); k++) sum += early_wait[k];
    return sum;
  endfunction

  function int late_sum(int s);
    int sum = 0;
    for (int k = 0; k <= s && k < boundary_wait.size(); k++) sum += boundary_wait[k];
    return sum;
  endfunction

  // Budget of a job's program as the reference model decoded it, for decode behind the first
  // timed step from earliest_lead cycles before the step begins (-1: as early as the queues
  // allow) to the dispatch cycle
  static function sgi_budget_top of_job(sgi_job job, int earliest_lead = -1);
    sgi_budget_top top = new();
    top.predict_range(job.prog.words, job.prog_len, job.pred.steps, earliest_lead);
    return top;
  endfunction

  // Budget of a packed program before any job, from the decode alone
  static function sgi_budget_top of_program(sgi_program prog);
    sgi_budget_top top = new();
    sgi_decoder    decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    top.predict_range(prog.words, prog.length_bytes(), decoder.steps, -1);
    return top;
  endfunction

  // Wait expected at the first PATTERN with the given index
  function int wait_at_pattern(int pattern);
    foreach (steps[s]) begin
      if (steps[s].kind == SK_BOUNDARY && steps[s].pattern == pattern) return boundary_wait[s];
    end
    return 0;
  endfunction

  // The step index of the budget's underrun, or -1
  function int underrun_step();
    return underrun_at_step;
  endfunction

  local function int find_underrun_step();
    if (!budget.underrun) return -1;
    foreach (item_of_step[s]) if (item_of_step[s] == budget.underrun_item) return s;
    return -1;
  endfunction
endclass
