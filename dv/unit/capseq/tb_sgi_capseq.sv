// Capture sequencer testbench

module tb_sgi_capseq;
  import sgi_pkg::*;

  localparam int unsigned MAX_CYCLES = 200_000;

  logic                clk = 1'b0;
  logic                rst_n;
  logic                isolated;
  logic                run;
  logic                self_test;
  logic                start;
  logic [         1:0] pulses;
  logic [         7:0] spacing;
  logic                los;
  logic [WINDOW_W-1:0] window;
  logic                occ_req;
  logic                occ_ack;
  logic [         1:0] occ_pulses;
  logic [         7:0] occ_spacing;
  logic                occ_los;
  logic                timeout;
  logic                idle;

  always #5 clk = ~clk;

  sgi_capseq u_capseq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .isolated_i   (isolated),
      .run_i        (run),
      .self_test_i  (self_test),
      .start_i      (start),
      .pulses_i     (pulses),
      .spacing_i    (spacing),
      .los_i        (los),
      .window_i     (window),
      .occ_req_o    (occ_req),
      .occ_ack_i    (occ_ack),
      .occ_pulses_o (occ_pulses),
      .occ_spacing_o(occ_spacing),
      .occ_los_o    (occ_los),
      .timeout_o    (timeout),
      .idle_o       (idle)
  );

  // Clock controller behaviour of a phase
  typedef enum int {
    OCC_SILENT,  // never answers
    OCC_ANSWER,  // four-phase answer, dropping the acknowledge one cycle after the request
    OCC_LATE,    // answers, then holds the acknowledge high for fall_delay cycles
    OCC_WILD     // toggles at random, as a clock controller the job does not use may
  } occ_mode_e;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint      cycle = 0;
  occ_mode_e   occ_mode;
  int unsigned answer_delay;
  int unsigned fall_delay;
  int unsigned ack_count;
  int unsigned fall_count;
  string       test_name;

  // Expected events, by cycle
  longint      timeout_due[$];
  longint      request_due[$];
  int unsigned timeouts_seen;
  int unsigned requests_seen;
  int unsigned self_test_windows;
  int unsigned self_test_cycles;
  int unsigned wild_acks_high;
  int unsigned busy_cycles;
  int unsigned late_timeouts;
  int unsigned short_timeouts;
  bit          req_prev = 1'b0;

  // Handshake model: open while the request is high, and after the acknowledge
  // is seen high until it is seen low
  bit          fall_wait = 1'b0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endtask

  // Answer the request as the chosen clock controller does, registered
  always @(posedge clk) begin
    if (occ_mode == OCC_WILD) begin
      if ($urandom_range(2) == 0) occ_ack <= !occ_ack;
    end else if (occ_mode == OCC_LATE && !occ_req && occ_ack) begin
      fall_count++;
      if (fall_count >= fall_delay) begin
        occ_ack    <= 1'b0;
        fall_count = 0;
      end
    end else if (occ_mode inside {OCC_ANSWER, OCC_LATE} && occ_req && !occ_ack) begin
      ack_count++;
      if (ack_count >= answer_delay) begin
        occ_ack   <= 1'b1;
        ack_count = 0;
      end
    end else if (!occ_req && occ_ack) begin
      occ_ack <= 1'b0;
    end else begin
      ack_count = 0;
    end
  end

  // Check the cycle that has just begun against the schedule
  task automatic check_cycle();
    checks++;
    if (timeout_due.size() != 0 && timeout_due[0] < cycle) begin
      fail($sformatf("no timeout in cycle %0d", timeout_due[0]));
      void'(timeout_due.pop_front());
    end
    if (timeout_due.size() != 0 && timeout_due[0] == cycle) begin
      if (timeout !== 1'b1) fail("timeout_o low at the end of a window that timed out");
      void'(timeout_due.pop_front());
      timeouts_seen++;
    end else if (timeout !== 1'b0) begin
      fail("timeout_o high outside its cycle");
    end
    if (request_due.size() != 0 && request_due[0] == cycle) begin
      if (occ_req !== 1'b1 || req_prev) fail("request not raised in the window's first cycle");
      void'(request_due.pop_front());
      requests_seen++;
    end else if (occ_req === 1'b1 && !req_prev) begin
      fail("request raised outside a window's first cycle");
    end
    if (self_test) begin
      self_test_cycles++;
      if (occ_req !== 1'b0) fail("request high in a self-test job");
      if (idle !== 1'b1) fail("idle_o low in a self-test job");
      if (occ_ack === 1'b1) wild_acks_high++;
    end
    if (idle !== !(occ_req === 1'b1 || fall_wait))
      fail($sformatf("idle_o %b with request %b and acknowledge fall %s", idle, occ_req,
                     fall_wait ? "awaited" : "not awaited"));
    if (!idle) busy_cycles++;
    req_prev = (occ_req === 1'b1);
  endtask

  task automatic next_cycle();
    bit req_seen;
    bit ack_seen;
    req_seen = (occ_req === 1'b1);
    ack_seen = (occ_ack === 1'b1);
    @(posedge clk);
    #1;
    cycle++;

    // Advance the handshake model on what the edge has sampled
    if (req_seen && ack_seen) fall_wait = 1'b1;
    else if (fall_wait && !ack_seen) fall_wait = 1'b0;
    check_cycle();
  endtask

  // Run windows of the given lengths, each starting gap cycles after the end of the last, with
  // gap 0 starting the next window in the cycle after the last ends
  task automatic run_windows(string name, bit st, bit iso, occ_mode_e mode, int unsigned lengths[$],
                             int unsigned gap);
    $display("[cycle %0d] %s: %0d windows, gap %0d, self-test %b, isolated %b, clock controller %s",
             cycle, name, lengths.size(), gap, st, iso, mode.name());
    self_test = st;
    isolated  = iso;
    occ_mode  = mode;
    run       = 1'b1;
    next_cycle();
    foreach (lengths[i]) begin
      longint first;

      // Announce the step in the cycle before its window begins
      start   = 1'b1;
      window  = WINDOW_W'(lengths[i]);
      pulses  = 2'($urandom);
      spacing = 8'($urandom);
      los     = 1'($urandom);
      first   = cycle + 1;
      if (st) self_test_windows++;
      // A silent clock controller keeps the first handshake open, so later windows raise none
      if (!st && iso && (mode inside {OCC_ANSWER, OCC_LATE} || (mode == OCC_SILENT && i == 0)))
        request_due.push_back(first);
      if (!st && (!iso || mode == OCC_SILENT)) timeout_due.push_back(first + lengths[i]);

      // The acknowledge rises in window cycle answer_delay and is seen low at the end of
      // cycle answer_delay + 1 + fall_delay, which must be the last cycle or earlier. An
      // answering clock controller drops it after one cycle, as a late one with fall_delay 1.
      if (!st && iso && mode inside {OCC_ANSWER, OCC_LATE} &&
          answer_delay + 1 + (mode == OCC_LATE ? fall_delay : 1) > lengths[i] - 1) begin
        timeout_due.push_back(first + lengths[i]);
        if (mode == OCC_LATE) late_timeouts++;
        else short_timeouts++;
      end
      next_cycle();
      start = 1'b0;
      repeat (lengths[i] - 1 + gap) next_cycle();
    end

    // Let the last timeout and handshake go by before the phase ends
    repeat (4) next_cycle();
    if (mode == OCC_SILENT) occ_mode = OCC_ANSWER;
    while (!idle || occ_req || occ_ack) next_cycle();
  endtask

  // Hold RUN without an at-speed step for the given cycles: no window, no timeout
  task automatic quiet_run(int unsigned cycles, bit iso);
    $display("[cycle %0d] RUN for %0d cycles without a step, isolated %b", cycle, cycles, iso);
    self_test = 1'b0;
    isolated  = iso;
    occ_mode  = OCC_ANSWER;
    run       = 1'b1;
    repeat (cycles) next_cycle();
  endtask

  // Leave RUN in the middle of a window, as an abort does, then run on without a step;
  // the window that was cut short must not time out later
  task automatic cut_window(int unsigned length, int unsigned cut, int unsigned low,
                            int unsigned after);
    $display("[cycle %0d] window %0d cut after %0d cycles, RUN low for %0d", cycle, length, cut,
             low);
    self_test = 1'b0;
    isolated  = 1'b0;
    occ_mode  = OCC_ANSWER;
    run       = 1'b1;
    next_cycle();
    start  = 1'b1;
    window = WINDOW_W'(length);
    next_cycle();
    start = 1'b0;
    repeat (cut) next_cycle();
    run = 1'b0;
    repeat (low) next_cycle();
    run = 1'b1;
    repeat (after) next_cycle();
  endtask

  // Leave RUN as DRAIN does
  task automatic drain(int unsigned cycles);
    run = 1'b0;
    repeat (cycles) next_cycle();
  endtask

  initial begin
    int unsigned lengths[$];
    int unsigned mixed[$];
    rst_n       = 1'b0;
    isolated    = 1'b0;
    run         = 1'b0;
    self_test   = 1'b0;
    start       = 1'b0;
    pulses      = '0;
    spacing     = '0;
    los         = 1'b0;
    window      = '0;
    occ_ack     = 1'b0;
    occ_mode    = OCC_ANSWER;
    answer_delay = 1;
    fall_delay  = 1;
    ack_count   = 0;
    fall_count  = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "selftest";
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    lengths = '{4, 5, 7, 16, 33, 4, 100, 4};
    mixed.delete();
    for (int i = 0; i < 40; i++) mixed.push_back($urandom_range(4, 60));

    if (test_name == "handshake") begin
      // Close the handshake on the last cycle of the window, and one cycle late
      answer_delay = 2;
      fall_delay   = 5;
      run_windows("late fall, closed in time", 0, 1, OCC_LATE, '{30, 9}, 8);
      drain(2);
      run_windows("late fall, one cycle late", 0, 1, OCC_LATE, '{8}, 8);
      fall_delay = 40;
      run_windows("late fall, long past the window", 0, 1, OCC_LATE, '{12, 16}, 45);
      drain(2);

      // Answer at once and after a delay, with idle_o checked in every cycle
      answer_delay = 1;
      run_windows("answered at once", 0, 1, OCC_ANSWER, '{4, 5, 6, 20}, 2);
      answer_delay = 3;
      run_windows("answered late", 0, 1, OCC_ANSWER, mixed, 3);
      drain(2);

      // Close the handshake one cycle after the window, then on its last cycle
      run_windows("answered late, short windows", 0, 1, OCC_ANSWER, '{5, 6}, 3);
      drain(2);

      // Cut a window short, then run without a step for longer than any window
      cut_window(40, 5, 2, 60);
      drain(1);
      quiet_run(70_000, 1'b0);
      drain(1);

      // Run the longest window that a program can give
      run_windows("longest window", 0, 0, OCC_ANSWER, '{65535}, 0);
      drain(2);

      if (timeout_due.size() != 0 || request_due.size() != 0)
        fail($sformatf("%0d timeouts and %0d requests never came", timeout_due.size(),
                       request_due.size()));
      $display("capseq: %0d cycles, %0d checks, %0d timeouts, %0d requests", cycle, checks,
               timeouts_seen, requests_seen);
      $display("capseq: %0d timeouts from a late fall, %0d from a short window", late_timeouts,
               short_timeouts);
      $display("capseq: handshake open in %0d cycles", busy_cycles);
      if (late_timeouts != 3 || short_timeouts < 1 || timeouts_seen < 5 || requests_seen < 40 ||
          busy_cycles < 200)
        fail("too little traffic for a verdict");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end

    // Time windows without a request: each times out in its cycle S + W
    run_windows("normal, not isolated", 0, 0, OCC_ANSWER, lengths, 0);
    run_windows("normal, no answer", 0, 1, OCC_SILENT, '{12, 20, 40}, 30);
    drain(3);

    // Run the same windows back to back in a self-test job: no request, no timeout, idle
    run_windows("self-test, back to back", 1, 0, OCC_WILD, lengths, 0);
    run_windows("self-test, spaced", 1, 0, OCC_WILD, mixed, 3);
    run_windows("self-test, quiet clock controller", 1, 0, OCC_ANSWER, mixed, 0);
    drain(5);

    // A normal job after a self-test job still makes its handshakes in time
    answer_delay = 2;
    run_windows("normal, answered", 0, 1, OCC_ANSWER, '{16, 20, 24, 30}, 6);
    drain(2);
    run_windows("self-test after a normal job", 1, 0, OCC_WILD, mixed, 1);
    drain(2);
    run_windows("normal, not isolated, after self-test", 0, 0, OCC_ANSWER, mixed, 2);
    drain(2);

    if (timeout_due.size() != 0 || request_due.size() != 0)
      fail($sformatf("%0d timeouts and %0d requests never came", timeout_due.size(),
                     request_due.size()));
    $display("capseq: %0d cycles, %0d checks, %0d timeouts, %0d requests", cycle, checks,
             timeouts_seen, requests_seen);
    $display("capseq: %0d self-test windows over %0d cycles, acknowledge high in %0d of them",
             self_test_windows, self_test_cycles, wild_acks_high);
    if (self_test_windows < 100 || wild_acks_high < 100 || timeouts_seen < 40 || requests_seen < 4)
      fail("too little traffic for a verdict");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

endmodule
