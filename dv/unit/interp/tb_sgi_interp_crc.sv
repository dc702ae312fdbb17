// Interpreter program CRC testbench

module tb_sgi_interp_crc;
  import sgi_pkg::*;

  localparam int unsigned LINE_WORDS = AXI_DATA_W / 32;
  localparam int unsigned WAIT_LIMIT = 2000;

  logic                           clk;
  logic                           rst_n;
  logic                           job_start;
  logic                           flush;
  logic        [  AXI_ADDR_W-1:0] prog_base;
  logic        [  PROG_LEN_W-1:0] prog_len;
  logic        [     LEVEL_W-1:0] start_level;
  logic                           crc_en;
  logic        [            31:0] prog_crc;
  logic                           verify;
  logic                           verify_start;
  logic                           crc_done;
  logic                           crc_match;
  logic        [            31:0] crc_value;
  logic                           line_valid;
  logic        [  AXI_DATA_W-1:0] line_data;
  logic                           line_ready;
  logic        [PROG_LINES_W-1:0] committed;
  logic                           step_valid;
  step_t                          step;
  logic                           step_ready;
  logic                           rec_valid;
  record_t                        rec;
  logic                           rec_ready;
  logic                           op_valid;
  rsp_op_t                        op;
  logic                           op_ready;
  logic                           pattern_release;
  logic                           ready;
  logic        [            31:0] pc;
  poll_param_t                    poll_param;

  sgi_interp dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .flush_i          (flush),
      .run_flush_i      (flush && !verify),
      // No job here is dispatched: the releases are not checked
      .dispatch_i       (1'b0),
      .prog_base_i      (prog_base),
      .prog_len_i       (prog_len),
      .start_level_i    (start_level),
      .crc_en_i         (crc_en),
      .prog_crc_i       (prog_crc),
      .verify_i         (verify),
      .verify_start_i   (verify_start),
      .crc_done_o       (crc_done),
      .crc_match_o      (crc_match),
      .crc_value_o      (crc_value),
      .line_valid_i     (line_valid),
      .line_data_i      (line_data),
      .line_ready_o     (line_ready),
      .committed_i      (committed),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_ready_i     (step_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready),
      .pattern_release_o(pattern_release),
      .ready_o          (ready),
      .pc_o             (pc),
      .poll_param_o     (poll_param),
      .poll_taken_i     (1'b0),
      .prpg_param_o     (),
      .prpg_taken_i     (1'b0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Program lines and what came out
  bit     [AXI_DATA_W-1:0] lines           [$];
  int                      next_line;
  int                      gap_percent;
  bit                      feeding;
  step_t                   steps           [$];
  int                      done_pulses;
  int                      outputs;
  int                      refused;
  longint                  cycle;
  int                      errors;
  int                      jobs;

  // Totals
  int                      passes;
  int                      pass_matches;
  int                      pass_mismatches;
  int                      one_line_passes;
  int                      end_matches;
  int                      end_mismatches;
  int                      end_early;
  int                      exits;
  int                      entry_exits;
  int                      empty_runs;
  int                      stopped_passes;
  bit     [           3:0] first_seen;
  bit     [           3:0] last_seen;

  function automatic void fail(string text);
    errors++;
    $error("job %0d cycle %0d: %s", jobs, cycle, text);
  endfunction

  // CRC-32 of IEEE 802.3 over the bytes of the words, first byte first
  function automatic bit [31:0] reference_crc(bit [31:0] words[$]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int k = 0; k < 4; k++) begin
        crc ^= 32'(words[i][8*k+:8]);
        for (int b = 0; b < 8; b++) begin
          crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
        end
      end
    end
    return ~crc;
  endfunction

  // Lay the program out in lines, with noise around it
  function automatic void place(bit [31:0] words[$], int base_word);
    int count;
    count = (words.size() == 0) ? 0 : (base_word + words.size() + LINE_WORDS - 1) / LINE_WORDS;
    lines.delete();
    for (int line = 0; line < count; line++) begin
      lines.push_back({$urandom, $urandom, $urandom, $urandom});
    end
    foreach (words[i]) begin
      lines[(base_word+i)/LINE_WORDS][32*((base_word+i)%LINE_WORDS)+:32] = words[i];
    end
    if (words.size() > 0) begin
      first_seen[base_word] = 1'b1;
      last_seen[(base_word+words.size()-1)%LINE_WORDS] = 1'b1;
    end
  endfunction

  // Offer the lines in order, with gaps
  always @(posedge clk) begin
    cycle++;
    if (crc_done) done_pulses++;
    if (step_valid && step_ready) steps.push_back(step);
    if (verify && (step_valid || rec_valid || op_valid || pattern_release)) outputs++;
    if (verify && line_valid && !line_ready) refused++;
    if (line_valid && line_ready) next_line++;
  end

  always @(negedge clk) begin
    line_valid <= 1'b0;
    line_data  <= {$urandom, $urandom, $urandom, $urandom};
    if (feeding && (next_line < lines.size()) && ($urandom_range(99) >= gap_percent)) begin
      line_valid <= 1'b1;
      line_data  <= lines[next_line];
    end
  end

  task automatic setup(bit [31:0] words[$], int base_word, bit [31:0] expected);
    place(words, base_word);
    prog_base                 = {$urandom, $urandom};
    prog_base[LINE_OFF_W-1:0] = LINE_OFF_W'(base_word * 4);
    prog_len                  = PROG_LEN_W'(words.size() * 4);
    prog_crc                  = expected;
    crc_en                    = 1'b1;
    gap_percent               = ($urandom_range(1) == 0) ? 0 : $urandom_range(70);
  endtask

  // One pass, as the scheduler runs it from VERIFY entry to the result
  task automatic run_pass(bit [31:0] words[$], int base_word, bit corrupt);
    bit [31:0] want;
    bit [31:0] pc_before;
    int        waited;
    want = reference_crc(words);
    setup(words, base_word, corrupt ? want ^ (32'h1 << $urandom_range(31)) : want);
    @(negedge clk);
    next_line    = 0;
    done_pulses  = 0;
    outputs      = 0;
    refused      = 0;
    pc_before    = pc;
    verify       = 1'b1;
    verify_start = 1'b1;
    @(negedge clk);
    verify_start = 1'b0;
    feeding      = 1'b1;
    waited       = 0;
    while ((done_pulses == 0) && (waited < WAIT_LIMIT)) begin
      @(negedge clk);
      if (crc_done) begin
        if (next_line != lines.size()) begin
          fail($sformatf("pass result after %0d of %0d lines", next_line, lines.size()));
        end
        if (crc_value !== want) fail($sformatf("pass CRC %08h, expected %08h", crc_value, want));
        if (crc_match !== !corrupt) begin
          fail($sformatf("pass match %b with PROG_CRC %08h and CRC %08h", crc_match, prog_crc, want
               ));
        end
      end
      waited++;
    end
    if (done_pulses == 0) fail($sformatf("no pass result for %0d words", words.size()));
    repeat ($urandom_range(1, 4)) @(negedge clk);
    if (done_pulses != 1) fail($sformatf("%0d pass results", done_pulses));
    if (outputs != 0) fail("the pass made a step, record, operation or release");
    if (refused != 0) fail($sformatf("the pass left %0d offered lines", refused));
    if (pc !== pc_before) fail("PC moved in the pass");
    if (crc_value !== want) fail("CRC_RESULT value did not hold after the pass");
    feeding = 1'b0;
    verify  = 1'b0;
    passes++;
    if (corrupt) pass_mismatches++;
    else pass_matches++;
    if (lines.size() == 1) one_line_passes++;
  endtask

  // A pass that is left by another exit, the channel flushing the
  // interpreter in the exit cycle, from mid-program to the cycle in which
  // the last line's fold completes
  task automatic exit_pass(bit [31:0] words[$], int base_word, int lines_before, int delay);
    bit [31:0] held;
    held = crc_value;
    setup(words, base_word, reference_crc(words));
    @(negedge clk);
    next_line    = 0;
    done_pulses  = 0;
    verify       = 1'b1;
    verify_start = 1'b1;
    @(negedge clk);
    verify_start = 1'b0;
    feeding      = 1'b1;
    while (next_line < lines_before) @(negedge clk);
    repeat (delay) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush   = 1'b0;
    verify  = 1'b0;
    feeding = 1'b0;
    repeat (6) @(negedge clk);
    if (done_pulses != 0)
      fail($sformatf("a pass left after %0d lines gave a result", lines_before));
    if (crc_value !== held) begin
      fail($sformatf(
           "a pass left after %0d lines and %0d cycles changed CRC_RESULT to %08h",
           lines_before,
           delay,
           crc_value
           ));
    end
    exits++;
  endtask

  // A pass that ends in its entry cycle, the channel raising the flush with
  // the start of the pass
  task automatic entry_exit(bit [31:0] words[$], int base_word);
    bit [31:0] held;
    held = crc_value;
    setup(words, base_word, reference_crc(words));
    @(negedge clk);
    next_line    = 0;
    done_pulses  = 0;
    verify       = 1'b1;
    verify_start = 1'b1;
    flush        = 1'b1;
    @(negedge clk);
    verify_start = 1'b0;
    flush        = 1'b0;
    verify       = 1'b0;
    // Leave ready out: a run that ended at END keeps it until the next job
    // start, as after every run, and only PREP and ARMED read it
    repeat (6) begin
      @(negedge clk);
      if (step_valid || rec_valid || op_valid || pattern_release || line_ready) begin
        fail($sformatf("the interpreter is active after a pass that ended in its entry cycle (step %0b record %0b op %0b release %0b line %0b)", step_valid, rec_valid, op_valid, pattern_release, line_ready));
      end
    end
    if (done_pulses != 0) fail("a pass that ended in its entry cycle gave a result");
    if (crc_value !== held) begin
      fail($sformatf("a pass that ended in its entry cycle changed CRC_RESULT to %08h", crc_value
           ));
    end
    entry_exits++;
  endtask

  // One run of a program of single-word steps
  task automatic run_job(bit [31:0] words[$], int base_word, bit [31:0] expected, bit enable,
                         step_kind_e want_kind, cause_e want_cause, int want_steps);
    int waited;
    setup(words, base_word, expected);
    crc_en = enable;
    @(negedge clk);
    next_line = 0;
    steps.delete();
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    feeding   = 1'b1;
    waited    = 0;
    while ((waited < WAIT_LIMIT)
           && !((steps.size() > 0) && (steps[$].kind inside {STEP_END, STEP_ERROR}))) begin
      @(negedge clk);
      waited++;
    end
    repeat (3) @(negedge clk);
    if (steps.size() != want_steps) begin
      fail($sformatf("%0d steps, expected %0d", steps.size(), want_steps));
    end else if ((steps[$].kind != want_kind) || (steps[$].error != want_cause)) begin
      fail($sformatf(
           "last step %s %s, expected %s %s",
           steps[$].kind.name(),
           steps[$].error.name(),
           want_kind.name(),
           want_cause.name()
           ));
    end else if (pc != 32'((want_steps - 1) * 4)) begin
      fail($sformatf("PC %0d at the last step, expected %0d", pc, (want_steps - 1) * 4));
    end
    feeding = 1'b0;
    @(negedge clk);
    // Leave the sequencer stopped after END at times, as the channel does
    if ((want_kind != STEP_END) || ($urandom_range(1) == 0)) begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end else begin
      stopped_passes++;
    end
  endtask

  function automatic bit [31:0] random_step_word();
    case ($urandom_range(
        2
    ))
      0: return {OP_IDLE, 24'($urandom_range(1, 1000))};
      1: return {OP_CAPTURE, 24'h0};
      default: return {OP_UPDATE, 24'h0};
    endcase
  endfunction

  task automatic pass_test(int count);
    bit [31:0] words[$];
    $display("pass: alignments, then %0d random programs", count);
    words.delete();
    run_pass(words, $urandom_range(LINE_WORDS - 1), 1'b0);
    run_pass(words, 0, 1'b1);
    for (int base_word = 0; base_word < LINE_WORDS; base_word++) begin
      for (int size = 1; size <= 2 * LINE_WORDS + 1; size++) begin
        words.delete();
        repeat (size) words.push_back($urandom);
        run_pass(words, base_word, size % 2);
        jobs++;
      end
    end
    for (int job = 0; job < count; job++) begin
      words.delete();
      repeat ((job % 5 == 0) ? $urandom_range(
          1, 3
      ) : $urandom_range(
          1, 200
      ))
      words.push_back($urandom);
      run_pass(words, $urandom_range(LINE_WORDS - 1), $urandom_range(1));
      jobs++;
      if ((job + 1) % 50 == 0) $display("  %0d passes done, %0d errors", job + 1, errors);
    end
    $display("pass: exits from VERIFY before the result");
    for (int job = 0; job < count / 4; job++) begin
      int size;
      int num_lines;
      int base_word;
      words.delete();
      size = $urandom_range(1, 40);
      repeat (size) words.push_back($urandom);
      base_word = $urandom_range(LINE_WORDS - 1);
      num_lines = (base_word + size + LINE_WORDS - 1) / LINE_WORDS;
      // Finish a pass first, so that CRC_RESULT holds a known value
      if (job % 8 == 0) run_pass(words, base_word, 1'b0);
      words[0] ^= 32'h1;
      if (job % 2 == 0) exit_pass(words, base_word, num_lines, $urandom_range(1));
      else exit_pass(words, base_word, $urandom_range(num_lines - 1), 0);
      jobs++;
    end
  endtask

  function automatic void random_run_program(int size, ref bit [31:0] words[$]);
    words.delete();
    repeat (size - 1) words.push_back(random_step_word());
    words.push_back({OP_END, 24'h0});
  endfunction

  // Passes that end in their entry cycle, each after a finished pass, a run
  // or another such pass, then a pass and a checked run of the same program
  task automatic entry_exit_test(int count);
    bit [31:0] words [$];
    bit [31:0] earlier[$];
    $display("entry_exit: %0d passes that end in their entry cycle", count);
    for (int job = 0; job < count; job++) begin
      int size;
      int base_word;
      size      = (job % 10 == 0) ? 0 : $urandom_range(1, 40);
      base_word = $urandom_range(LINE_WORDS - 1);
      random_run_program($urandom_range(1, 30), earlier);
      case (job % 3)
        0: run_pass(earlier, $urandom_range(LINE_WORDS - 1), $urandom_range(1));
        1: begin
          run_pass(earlier, base_word, 1'b0);
          run_job(earlier, base_word, reference_crc(earlier), 1'b1, STEP_END, CAUSE_DONE,
                  earlier.size());
        end
        default: begin
          words.delete();
          repeat ($urandom_range(1, 20)) words.push_back($urandom);
          entry_exit(words, $urandom_range(LINE_WORDS - 1));
        end
      endcase
      if (size == 0) begin
        words.delete();
        entry_exit(words, base_word);
        run_pass(words, base_word, 1'b0);
      end else begin
        random_run_program(size, words);
        entry_exit(words, base_word);
        run_pass(words, base_word, 1'b0);
        run_job(words, base_word, reference_crc(words), 1'b1, STEP_END, CAUSE_DONE, size);
      end
      jobs++;
      if ((job + 1) % 50 == 0) $display("  %0d rounds done, %0d errors", job + 1, errors);
    end
  endtask

  // A pass cut short after a run of an empty program, which leaves the
  // program size at zero
  task automatic empty_run_test(int count);
    bit [31:0] words[$];
    bit [31:0] empty[$];
    $display("empty_run: %0d passes cut short after a run of no words", count);
    for (int job = 0; job < count; job++) begin
      int size;
      int base_word;
      int num_lines;
      size      = $urandom_range(1, 40);
      base_word = $urandom_range(LINE_WORDS - 1);
      num_lines = (base_word + size + LINE_WORDS - 1) / LINE_WORDS;
      words.delete();
      repeat (size) words.push_back($urandom);
      run_pass(words, base_word, 1'b0);
      run_job(empty, $urandom_range(LINE_WORDS - 1), 32'h0, $urandom_range(1), STEP_ERROR,
              CAUSE_LENGTH_ERROR, 1);
      words[0] ^= 32'h1;
      exit_pass(words, base_word, $urandom_range(num_lines - 1), $urandom_range(2));
      empty_runs++;
      jobs++;
    end
  endtask

  // A pass then a run of the same program, END checked against the CRC
  task automatic run_test(int count);
    bit [31:0] words  [$];
    bit [31:0] want;
    int        size;
    int        end_at;
    $display("run: %0d programs", count);
    for (int job = 0; job < count; job++) begin
      int base_word;
      size      = (job % 4 == 0) ? $urandom_range(1, 4) : $urandom_range(2, 60);
      base_word = $urandom_range(LINE_WORDS - 1);
      words.delete();
      repeat (size - 1) words.push_back(random_step_word());
      words.push_back({OP_END, 24'h0});
      case (job % 4)
        // END at the last word and the CRC matches
        0, 1: begin
          want = reference_crc(words);
          run_pass(words, base_word, 1'b0);
          run_job(words, base_word, want, 1'b1, STEP_END, CAUSE_DONE, size);
          end_matches++;
        end
        // The program changed after the pass, still legal
        2: begin
          int changed;
          if (size < 2) begin
            size = 2;
            words.push_front(random_step_word());
          end
          want = reference_crc(words);
          run_pass(words, base_word, 1'b0);
          changed = $urandom_range(size - 2);
          begin
            bit [31:0] original;
            original = words[changed];
            while (words[changed] == original) words[changed] = random_step_word();
          end
          run_job(words, base_word, want, 1'b1, STEP_ERROR, CAUSE_CRC_ERROR, size);
          end_mismatches++;
        end
        // An END ahead of the last word, checked and unchecked
        default: begin
          if (size < 2) begin
            size = 2;
            words.push_front(random_step_word());
          end
          end_at        = $urandom_range(size - 2);
          words[end_at] = {OP_END, 24'h0};
          want          = reference_crc(words);
          run_job(words, base_word, want, 1'b1, STEP_ERROR, CAUSE_LENGTH_ERROR, end_at + 1);
          run_job(words, base_word, want, 1'b0, STEP_END, CAUSE_DONE, end_at + 1);
          end_early++;
        end
      endcase
      jobs++;
      if ((job + 1) % 50 == 0) $display("  %0d programs done, %0d errors", job + 1, errors);
    end
  endtask

  initial begin
    string test;
    int    count;
    if (!$value$plusargs("TEST=%s", test)) test = "pass";
    if (!$value$plusargs("jobs=%d", count)) count = 200;
    errors       = 0;
    rst_n        = 1'b0;
    job_start    = 1'b0;
    flush        = 1'b0;
    verify       = 1'b0;
    verify_start = 1'b0;
    crc_en       = 1'b0;
    prog_crc     = '0;
    prog_base    = '0;
    prog_len     = '0;
    start_level  = LEVEL_W'(1);
    committed    = '1;
    step_ready   = 1'b1;
    rec_ready    = 1'b1;
    op_ready     = 1'b1;
    feeding      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    if (test == "pass") pass_test(count);
    else if (test == "run") run_test(count);
    else if (test == "entry_exit") entry_exit_test(count);
    else if (test == "empty_run") empty_run_test(count);
    else fail($sformatf("unknown test %s", test));

    $display("passes %0d (match %0d, mismatch %0d, one line %0d)", passes, pass_matches,
             pass_mismatches, one_line_passes);
    $display("exits from a pass %0d, runs left stopped after END %0d", exits, stopped_passes);
    $display("passes ended in their entry cycle %0d, passes cut short after an empty run %0d",
             entry_exits, empty_runs);
    $display("runs: END matched %0d, changed after the pass %0d, END early %0d", end_matches,
             end_mismatches, end_early);
    if (first_seen != 4'hF) fail($sformatf("first-line offsets seen %b", first_seen));
    if (last_seen != 4'hF) fail($sformatf("last-line ends seen %b", last_seen));
    if (test == "pass" && (pass_matches == 0 || pass_mismatches == 0 || one_line_passes == 0
                           || exits == 0)) begin
      fail("the pass test missed a match, a mismatch or a one-line program");
    end
    if (test == "run" && (end_matches == 0 || end_mismatches == 0 || end_early == 0
                          || stopped_passes == 0)) begin
      fail("the run test missed a matching END, a changed program or an early END");
    end
    if (test == "entry_exit" && (entry_exits == 0 || stopped_passes == 0)) begin
      fail("the entry_exit test missed an exit in the entry cycle or a run stopped after END");
    end
    if (test == "empty_run" && (empty_runs == 0 || exits == 0)) begin
      fail("the empty_run test cut no pass short");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #100ms;
    $error("watchdog: the test did not finish");
    $finish;
  end
endmodule
