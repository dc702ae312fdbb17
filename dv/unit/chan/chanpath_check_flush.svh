// Capture timeouts against the length check of a SHIFT behind an LBIST block

  int unsigned check_flush_programs;
  int unsigned check_flushes;

  // Count the flushes that meet the last stage of the exact length check of
  // a SHIFT that the fast check passed
  always @(posedge clk) begin
    if (rst_n && flush && u_interp.u_issue.check_valid_q[2] && u_interp.u_issue.check_fast_q[2])
    begin
      check_flushes++;
    end
  end

  // A SHIFT with its data cut by PROG_LEN, behind one that responds, so that
  // the exact check last wrote a misfit
  task automatic misfit_program(int lanes, int release_at);
    chan_program       prog;
    logic [PORT_W-1:0] stim        [$];
    logic [PORT_W-1:0] expect_bits [$];
    logic [PORT_W-1:0] mask_bits   [$];
    prog = new(4 * (release_at % 4), START_LEVEL_MAX);
    prog.port(lanes > 1, lanes, 2);
    add_shift(prog, 3, 1'b1);
    for (int n = 0; n < 30; n++) begin
      stim.push_back($urandom());
      expect_bits.push_back('0);
      mask_bits.push_back('0);
    end
    prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1, stim, expect_bits, mask_bits);
    prog.seal(prog.words.size() - 1);
    run_program(prog, 1'b0, $sformatf("check flush, misfit before cycle %0d", release_at));
  endtask

  // An LBIST block with LOC captures in a 6-cycle window, which the late
  // clock controller lets time out, then a SHIFT of 30 cycles with one
  // streamed field that the fast check passes. The SHIFT's line is held back
  // to a swept cycle, so that its decode falls at every distance from the
  // flush of the timeout. Each program follows one whose last exact check
  // found a misfit, so that the check's result register holds a 0.
  task automatic test_check_flush();
    int lanes;
    lanes       = (MAX_PORT_W < 13) ? MAX_PORT_W : 13;
    full_rate   = 1'b1;
    start_delay = 0;
    for (int patterns = 1; patterns <= 2; patterns++)
    for (int length = 1; length <= 4; length += 3)
    for (int release_at = 10; release_at < 90; release_at++) begin
      chan_program       prog;
      logic [PORT_W-1:0] stim        [$];
      logic [PORT_W-1:0] expect_bits [$];
      logic [PORT_W-1:0] mask_bits   [$];
      int                shift_word;
      misfit_program(lanes, release_at);
      prog = new(4 * (release_at % 4), START_LEVEL_MAX);
      prog.port(lanes > 1, lanes, 2);
      prog.prpg(64'h1B, {$urandom(), $urandom()});
      prog.misr(64'h1B, '0);
      prog.lbist(patterns, length, 0, 1'b0, 1'b1, 2, 0, 6, 8, 2);
      // Start the SHIFT on a line of its own
      while (prog.line_of(prog.words.size()) == prog.line_of(prog.words.size() - 1)) begin
        prog.idle(1);
      end
      shift_word = prog.words.size();
      for (int n = 0; n < 30; n++) begin
        stim.push_back($urandom());
        expect_bits.push_back('0);
        mask_bits.push_back('0);
      end
      prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1, stim, expect_bits, mask_bits);

      // Give no END, so that the model lets the job stop at the timeout
      repeat (120) prog.idle(1);
      prog.seal(prog.words.size());
      hold_lines = prog.line_of(shift_word);
      hold_until = release_at;
      run_program(prog, 1'b0, $sformatf("check flush K %0d L %0d, SHIFT line held to cycle %0d",
                                        patterns, length, release_at));
      hold_lines = -1;
      check_flush_programs++;
    end
    full_rate   = 1'b0;
    start_delay = -1;
    $display("check_flush: %0d programs, %0d capture timeouts, %0d flushes in the last stage of the length check",
             check_flush_programs, model.timeouts_seen, check_flushes);
  endtask
