// Decode budget of a top-level program

class sgi_budget_top;
  sgi_budget budget;
  // Budget item of each decoded step, and the steps themselves
  int        item_of_step  [$];
  sgi_step   steps         [$];
  // First program word and word count of each budget item
  int        item_word     [$];
  int        item_words    [$];
  // Wait cycles expected at each boundary step; a run of PATTERNs waits at its first one
  int        boundary_wait [$];
  int        total_wait;
  int        waiting_boundaries;
  // Waiting boundaries whose step behind has records (SHIFT or LOS capture)
  int        record_waits;
  // Step index of the underrun, or -1
  int        underrun_at_step;
  // Cycle of the underrun counted from the first step, or -1
  int        underrun_offset;

  // The same with the earliest start of the decode behind the first timed step. The fields
  // above hold the latest start's, which decides whether a program is within the budget.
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
        int bits = step.width * ((step.stim_fill || step.prpg ? 0 : 1) + (step.exp_en ? 1 : 0) +
                                 (step.mask_mode == 2 ? 1 : 0));
        if (step.block >= 0) return 4;
        return 2 + (step.stim_fill ? 1 : 0) + int'((longint'(step.count) * bits + 31) / 32);
      end
      SK_CAPTURE: return step.block >= 0 ? 4 : 1;
      SK_PRPG: return 5;
      SK_ATSPEED: return step.block >= 0 ? 4 : (step.los ? 3 : 2);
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
    int streams = (step.stim_fill || step.prpg ? 0 : 1) + (step.exp_en ? 1 : 0) +
        (step.mask_mode == 2 ? 1 : 0);
    return streams > 0 && step.count >= (prog_words - step.word_index) / 4;
  endfunction

  // Items from the decoded steps; PORT, SELECT, MASK and DCMP are read from the words between
  // them. A POLL without attempts from the model is taken to match on its first attempt.
  function void build(bit [31:0] words[$], int prog_len_bytes, sgi_step steps[$]);
    int prog_words = prog_len_bytes / 4;
    int pc = 0;
    budget.clear();
    item_of_step.delete();
    item_word.delete();
    item_words.delete();
    foreach (steps[s]) begin
      sgi_step step = steps[s];

      // Untimed instructions in front of the step
      while (pc < step.word_index && pc < words.size()) begin
        bit [7:0] opcode = words[pc][31:24];
        budget.add_untimed(1);
        item_word.push_back(pc);
        item_words.push_back(opcode == OPC_MASK ? 2 : 1);
        pc += opcode == OPC_MASK ? 2 : 1;
      end

      // The step itself
      item_of_step.push_back(budget.items.size());
      item_word.push_back(step.word_index);
      item_words.push_back(step_words(step));
      case (step.kind)
        SK_SHIFT: begin
          if (step.block >= 0) begin
            budget.add_block_shift(step.count, step.divide, step.block_step == 0,
                                   step.block_step == 2 * step.block_patterns);
          end else budget.add_shift(step.count, step.divide, near_end(step, prog_words));
        end
        SK_CAPTURE, SK_UPDATE, SK_IDLE: begin
          if (step.block >= 0) budget.add_block_capture(step.length());
          else budget.add_step(step.length());
        end
        SK_ATSPEED: begin
          if (step.block >= 0) budget.add_block_capture(step.count);
          else if (step.los) budget.add_los(step.count);
          else budget.add_step(step.count);
        end
        SK_PRPG: budget.add_prpg();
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

  // Walk the budget with the earliest and the latest start of the decode behind the first
  // timed step, and place each step's wait at the first boundary in front of it
  function void predict(bit [31:0] words[$], int prog_len_bytes, sgi_step steps[$]);
    this.steps = steps;
    build(words, prog_len_bytes, steps);
    void'(budget.run_range());
    place(budget.early_waits, early_wait, early_total);
    early_underrun_step   = step_of_item(budget.early_underrun, budget.early_underrun_item);
    early_underrun_offset = budget.early_underrun ? budget.early_underrun_at - 3 : -1;
    place(budget.waits, boundary_wait, total_wait);
    underrun_at_step = step_of_item(budget.underrun, budget.underrun_item);
    underrun_offset  = budget.underrun ? budget.underrun_at - 3 : -1;
  endfunction

  local function void place(int item_waits[$], ref int step_waits[$], ref int total);
    int first_boundary = -1;
    step_waits.delete();
    total = 0;
    waiting_boundaries = 0;
    record_waits = 0;
    foreach (steps[s]) step_waits.push_back(0);
    foreach (item_of_step[s]) begin
      int item = item_of_step[s];
      int wait_here = item < item_waits.size() ? item_waits[item] : 0;
      if (steps[s].kind == SK_BOUNDARY) begin
        if (first_boundary < 0) first_boundary = s;
        continue;
      end
      if (!steps[s].timed() && !(steps[s].kind inside {SK_END, SK_ERROR})) continue;
      if (first_boundary >= 0 && wait_here > 0) begin
        step_waits[first_boundary] = wait_here;
        total += wait_here;
        waiting_boundaries++;
        if (budget.items[item].records > 0) record_waits++;
      end
      first_boundary = -1;
    end
  endfunction

  // The two starts give different waits or a different underrun
  function bit open();
    if (early_total != total_wait || early_underrun_step != underrun_at_step) return 1;
    if (early_underrun_offset != underrun_offset) return 1;
    foreach (boundary_wait[s]) if (early_wait[s] != boundary_wait[s]) return 1;
    return 0;
  endfunction

  // Wait cycles at the boundaries up to step s with each start. Every step begins between
  // the two, but a single wait need not lie between the two starts' waits.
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

  // Fewest and most wait cycles of the whole job
  function int least_total();
    return early_total < total_wait ? early_total : total_wait;
  endfunction

  function int most_total();
    return early_total > total_wait ? early_total : total_wait;
  endfunction

  // Budget of a job's program as the reference model decoded it
  static function sgi_budget_top of_job(sgi_job job);
    sgi_budget_top top = new();
    top.predict(job.prog.words, job.prog_len, job.pred.steps);
    return top;
  endfunction

  // Budget of a packed program before any job, from the decode alone
  static function sgi_budget_top of_program(sgi_program prog);
    sgi_budget_top top = new();
    sgi_decoder    decoder = new();
    decoder.decode(prog.words, prog.length_bytes(), prog.base_offset);
    top.predict(prog.words, prog.length_bytes(), decoder.steps);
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

  local function int step_of_item(bit underrun, int item);
    if (!underrun) return -1;
    foreach (item_of_step[s]) if (item_of_step[s] == item) return s;
    return -1;
  endfunction
endclass
