// LBIST blocks through the port engine

  int unsigned lbist_blocks;
  int unsigned lbist_loc_blocks;
  int unsigned lbist_length_errors;

  // First cycle of the trace at or after from with UpdateWR high
  function automatic int update_high(int from);
    for (int c = from; c < last_trace.size(); c++) begin
      if (last_trace[c].updatewr === 1'b1) return c;
    end
    return -1;
  endfunction

  // Run one block between two UPDATEs and measure it at the pins. UpdateWR
  // rises in cycle L(D) of an UPDATE step of 2D cycles, so the block begins
  // 2D cycles after the first UPDATE's first cycle and ends in the cycle
  // before the second UPDATE's.
  task automatic lbist_block(int divide, int width, int patterns, int length, bit at_speed,
                             int window, bit behind_shift, int offset);
    chan_program prog;
    int          low;
    int          first;
    int          second;
    int          cycles;
    int          want;
    int unsigned waits_before;
    string       name;
    int          mask_mode;

    mask_mode = (patterns + length) % 3;
    if (mask_mode == 2) mask_mode = 3;
    prog = new(offset, START_LEVEL_MAX);
    prog.port(width > 1, width, divide);
    prog.mask($urandom());
    prog.prpg(64'h1B, {$urandom(), $urandom()});
    prog.misr(64'h1B, '0);
    if (behind_shift) add_shift(prog, 24, 1'b1);
    prog.update();
    prog.lbist(patterns, length, mask_mode, 1'b0, at_speed, 1 + length % 4, 8 * length, window,
               1, window - 3);
    prog.update();
    prog.check({$urandom(), $urandom()});
    prog.finish();
    prog.seal(prog.words.size());
    name = $sformatf("LBIST K %0d L %0d D %0d W %0d %s%s", patterns, length, divide, width,
                     at_speed ? $sformatf("LOC window %0d", window) : "WRCK capture",
                     behind_shift ? " behind a SHIFT" : "");
    waits_before = model.waits_seen;
    run_program(prog, 1'b0, name);
    expect_no_wait(waits_before, name);

    // Measure the block at the pins
    low    = divide - divide / 2;
    first  = update_high(0);
    second = (first < 0) ? -1 : update_high(first + divide + 1);
    want   = (patterns + 1) * length * divide + patterns * (at_speed ? window : divide);
    if (first < 0 || second < 0) begin
      lbist_length_errors++;
      $error("%s: UpdateWR of the UPDATEs around the block not seen", name);
    end else begin
      cycles = (second - low) - (first - low + 2 * divide);
      if (cycles != want) begin
        lbist_length_errors++;
        $error("%s: the block took %0d cycles, expected (K + 1) x L x D + K x C = %0d", name,
               cycles, want);
      end
    end
    lbist_blocks++;
    if (at_speed) lbist_loc_blocks++;
  endtask

  // Blocks at L = 1, D = 2 and at other divides, with WRCK and LOC captures
  task automatic test_lbist();
    int divides[] = '{2, 3, 5, 16};
    int lengths[] = '{1, 2, 5};
    int counts[] = '{1, 3, 8};
    int n;
    full_rate   = 1'b1;
    start_delay = 0;
    n           = 0;
    foreach (divides[d])
    foreach (lengths[l])
    foreach (counts[k])
    for (int at = 0; at < 2; at++) begin
      lbist_block(divides[d], 1 + n % MAX_PORT_W, counts[k], lengths[l], at, 4 + (n % 5) * 3,
                  n % 3 == 2, 4 * (n % 4));
      n++;
    end

    // Long runs of the shortest patterns
    lbist_block(2, MAX_PORT_W, 60, 1, 1'b0, 4, 1'b0, 0);
    lbist_block(2, 1, 60, 1, 1'b1, 4, 1'b1, 8);
    lbist_block(2, MAX_PORT_W, 40, 2, 1'b1, 6, 1'b0, 12);
    full_rate   = 1'b0;
    start_delay = -1;
    $display("lbist: %0d blocks, %0d with LOC captures, %0d length errors", lbist_blocks,
             lbist_loc_blocks, lbist_length_errors);
    $display("lbist: %0d PRPG loads, %0d PRPG shift periods, %0d PRPG state checks",
             model.prpg_loads, model.prpg_periods, model.prpg_state_checks);
  endtask
