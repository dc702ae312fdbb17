// Logic BIST expansion testbench

module tb_sgi_lbist;
  import sgi_pkg::*;

  localparam int unsigned MAX_CYCLES = 40_000_000;
  localparam int unsigned MIN_WINDOW = 4;

  logic                     clk = 1'b0;
  logic                     rst_n;
  logic                     clear;
  logic                     load;
  logic                     collect;
  logic                     at_speed;
  logic [              1:0] pulses;
  logic [              7:0] spacing;
  logic [SHIFT_COUNT_W-1:0] patterns;
  logic [SHIFT_COUNT_W-1:0] length;
  logic                     window_take;
  logic [     WINDOW_W-1:0] window;
  logic                     window_wait;
  port_cfg_t                port;
  logic [    PATTERN_W-1:0] pattern;
  logic                     step_room;
  logic                     rec_credit;
  logic                     step_push;
  step_t                    step;
  logic                     rec_issue;
  logic                     busy;
  logic                     done;
  logic                     error;

  always #5 clk = ~clk;

  sgi_lbist u_lbist (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .load_i       (load),
      .collect_i    (collect),
      .at_speed_i   (at_speed),
      .pulses_i     (pulses),
      .spacing_i    (spacing),
      .patterns_i   (patterns),
      .length_i     (length),
      .window_take_i(window_take),
      .window_i     (window),
      .window_wait_o(window_wait),
      .port_i       (port),
      .pattern_i    (pattern),
      .step_room_i  (step_room),
      .rec_credit_i (rec_credit),
      .step_push_o  (step_push),
      .step_o       (step),
      .rec_issue_o  (rec_issue),
      .busy_o       (busy),
      .done_o       (done),
      .error_o      (error)
  );

  // One entry of the expanded sequence
  typedef enum int {
    E_SHIFT,    // SHIFT step with its first record
    E_RECORD,   // a further record of the SHIFT
    E_CAPTURE,  // capture step
    E_ERROR     // STEP_ERROR of a bad window
  } entry_e;

  typedef struct {
    entry_e kind;
    step_t  step;
  } entry_t;

  // A block as the program gives it
  typedef struct {
    int unsigned k;
    int unsigned l;
    bit          collect;
    bit          at_speed;
    bit [1:0]    pulses;
    bit [7:0]    spacing;
    int unsigned window;
  } block_t;

  int unsigned errors = 0;
  int unsigned checks = 0;
  longint      cycle = 0;
  int unsigned blocks_done = 0;
  int unsigned blocks_cleared = 0;
  int unsigned resets = 0;
  int unsigned window_errors = 0;
  int unsigned held_entries = 0;
  longint      entries_seen = 0;

  // Expected entries of the block in flight
  entry_t      expected[$];
  longint      earliest;
  bit          in_block;
  bit          waiting_window;
  int          room_percent;
  int          credit_percent;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endtask

  // Build the steps and records of a block from the sequence it stands for
  function automatic void expand(block_t b);
    step_t base;
    base         = '0;
    base.port    = port;
    base.pattern = pattern;
    base.error   = CAUSE_DONE;
    expected.delete();
    if (b.at_speed && b.window < MIN_WINDOW) begin
      entry_t e;
      e.kind       = E_ERROR;
      e.step       = base;
      e.step.kind  = STEP_ERROR;
      e.step.error = CAUSE_ILLEGAL_INSTR;
      expected.push_back(e);
      return;
    end
    for (int p = 0; p <= b.k; p++) begin
      entry_t e;
      e.kind         = E_SHIFT;
      e.step         = base;
      e.step.kind    = STEP_SHIFT;
      e.step.count   = SHIFT_COUNT_W'(b.l);
      e.step.respond = (p != 0);
      e.step.collect = (p != 0) && b.collect;
      e.step.prpg    = 1'b1;
      expected.push_back(e);
      for (int r = 1; r < b.l; r++) begin
        entry_t rec;
        rec.kind = E_RECORD;
        rec.step = '0;
        expected.push_back(rec);
      end
      if (p == b.k) break;
      e.step = base;
      e.kind = E_CAPTURE;
      if (b.at_speed) begin
        e.step.kind    = STEP_ATSPEED;
        e.step.pulses  = b.pulses;
        e.step.spacing = b.spacing;
        e.step.window  = WINDOW_W'(b.window);
      end else begin
        e.step.kind = STEP_CAPTURE;
      end
      expected.push_back(e);
    end
  endfunction

  // Compare the cycle's outputs with the head of the sequence
  task automatic check_cycle();
    bit ready;
    checks++;
    if (busy !== (in_block || waiting_window))
      fail($sformatf("busy_o %b outside the block's cycles", busy));
    if (window_wait !== waiting_window) fail("window_wait_o out of turn");
    ready = 1'b0;
    if (in_block && expected.size() != 0 && cycle >= earliest) begin
      unique case (expected[0].kind)
        E_SHIFT:   ready = step_room && rec_credit;
        E_RECORD:  ready = rec_credit;
        default:   ready = step_room;
      endcase
      if (!ready) held_entries++;
    end
    if (!ready) begin
      if (step_push !== 1'b0 || rec_issue !== 1'b0 || done !== 1'b0 || error !== 1'b0)
        fail($sformatf("push %b, record %b, done %b, error %b in a cycle with no entry due",
                       step_push, rec_issue, done, error));
      return;
    end
    begin
      entry_t e;
      bit     last;
      e    = expected.pop_front();
      last = (expected.size() == 0);
      entries_seen++;
      if (step_push !== (e.kind != E_RECORD))
        fail($sformatf("step push %b for a %s entry", step_push, e.kind.name()));
      if (rec_issue !== (e.kind inside {E_SHIFT, E_RECORD}))
        fail($sformatf("record issue %b for a %s entry", rec_issue, e.kind.name()));
      if (e.kind != E_RECORD && step !== e.step)
        fail($sformatf("%s step %p, expected %p", e.kind.name(), step, e.step));
      if (done !== (last && e.kind != E_ERROR)) fail($sformatf("done_o %b, last %b", done, last));
      if (error !== (e.kind == E_ERROR)) fail($sformatf("error_o %b", error));
      if (last) in_block = 1'b0;
    end
  endtask

  task automatic next_cycle();
    // Inputs change just after the edge and the outputs are checked before the next one
    @(posedge clk);
    #1;
    cycle++;
    clear       = 1'b0;
    load        = 1'b0;
    window_take = 1'b0;
    step_room   = ($urandom_range(99) < room_percent);
    rec_credit  = ($urandom_range(99) < credit_percent);
  endtask

  // Run one block; clear_at > 0 clears it that many cycles after the window
  task automatic run_block(block_t b, int unsigned window_gap, int unsigned clear_at,
                           bit reset_instead = 1'b0, bit quiet = 1'b0);
    longint take_cycle;
    longint load_cycle;
    if (!quiet)
      $display("[cycle %0d] block K %0d L %0d AT %b window %0d COLLECT %b, room %0d%% credit %0d%%",
               cycle, b.k, b.l, b.at_speed, b.window, b.collect, room_percent, credit_percent);
    port    = port_cfg_t'($urandom);
    pattern = PATTERN_W'($urandom);
    expand(b);

    // First decode cycle
    load       = 1'b1;
    collect    = b.collect;
    at_speed   = b.at_speed;
    pulses     = b.pulses;
    spacing    = b.spacing;
    patterns   = SHIFT_COUNT_W'(b.k);
    length     = SHIFT_COUNT_W'(b.l);
    load_cycle = cycle;
    #3 check_cycle();
    next_cycle();

    // Second decode cycle, late when the window word has not come
    waiting_window = 1'b1;
    window = WINDOW_W'($urandom);
    repeat (window_gap) begin
      #3 check_cycle();
      next_cycle();
    end
    window_take    = 1'b1;
    window         = WINDOW_W'(b.window);
    take_cycle     = cycle;
    #3 check_cycle();
    waiting_window = 1'b0;
    in_block       = 1'b1;
    earliest       = take_cycle + 1;
    next_cycle();
    window = WINDOW_W'($urandom);

    // Expansion
    while (in_block) begin
      if (clear_at != 0 && cycle == take_cycle + clear_at) begin
        expected.delete();
        blocks_cleared++;
        if (reset_instead) begin
          // Reset in mid-cycle: every output falls at once
          resets++;
          in_block = 1'b0;
          #2 rst_n = 1'b0;
          #1 check_cycle();
          #1 rst_n = 1'b1;
        end else begin
          // The block is still busy in the cycle of its clear, and issues nothing
          clear = 1'b1;
          #3 check_cycle();
          in_block = 1'b0;
        end
        next_cycle();
        break;
      end
      #3 check_cycle();
      if (!in_block) begin
        if (b.at_speed && b.window < MIN_WINDOW) window_errors++;
        else blocks_done++;
        // At full rate the block ends exactly as its sequence counts
        if (room_percent == 100 && credit_percent == 100) begin
          longint want;
          want = (b.at_speed && b.window < MIN_WINDOW) ? take_cycle + 1 :
              take_cycle + 1 + longint'(b.k + 1) * b.l + b.k - 1;
          if (cycle != want)
            fail($sformatf("block of K %0d L %0d ended in cycle %0d, %0d after its load, not %0d",
                           b.k, b.l, cycle, cycle - load_cycle, want));
        end
      end
      next_cycle();
    end

    // The interpreter decodes again in the cycle after the block
    #3 check_cycle();
    if (busy !== 1'b0) fail("busy_o high after the block");
  endtask

  function automatic block_t make_block(int unsigned k, int unsigned l, bit at);
    block_t b;
    b.k        = k;
    b.l        = l;
    b.collect  = 1'($urandom);
    b.at_speed = at;
    b.pulses   = 2'($urandom);
    b.spacing  = 8'($urandom);
    b.window   = at ? $urandom_range(MIN_WINDOW, 200) : $urandom_range(0, 65535);
    return b;
  endfunction

  task automatic set_rate(int room, int credit);
    room_percent   = room;
    credit_percent = credit;
    step_room      = ($urandom_range(99) < room_percent);
    rec_credit     = ($urandom_range(99) < credit_percent);
  endtask

  // Every K and L of the corner list, both capture kinds, at full rate and throttled
  task automatic corners();
    int unsigned ks[] = '{1, 2, 3};
    int unsigned ls[] = '{1, 2, 5};
    foreach (ks[i])
    foreach (ls[j])
    for (int at = 0; at < 2; at++) begin
      set_rate(100, 100);
      run_block(make_block(ks[i], ls[j], at), 0, 0);
      set_rate(60, 60);
      run_block(make_block(ks[i], ls[j], at), $urandom_range(0, 2), 0);
    end

    // Windows at and below the limit, and an unused window with AT = 0
    for (int w = 0; w <= MIN_WINDOW; w++) begin
      block_t b;
      b = make_block(2, 3, 1'b1);
      b.window = w;
      set_rate(100, 100);
      run_block(b, 0, 0);
      set_rate(30, 100);
      run_block(b, 1, 0);
      b.at_speed = 1'b0;
      set_rate(100, 100);
      run_block(b, 0, 0);
    end

    // Blocks back to back, each loaded in the cycle after the last ended
    set_rate(100, 100);
    for (int i = 0; i < 6; i++) run_block(make_block(1 + i % 3, 1 + i % 2, i % 2), 0, 0);
  endtask

  // Random blocks, rates, clears and resets
  task automatic random_blocks(int unsigned count);
    for (int i = 0; i < count; i++) begin
      block_t b;
      int unsigned clear_at;
      b = make_block($urandom_range(1, 6), ($urandom_range(3) == 0) ? $urandom_range(1, 40) :
                     $urandom_range(1, 4), 1'($urandom));
      if ($urandom_range(9) == 0) b.window = $urandom_range(0, MIN_WINDOW - 1);
      set_rate($urandom_range(2) == 0 ? 100 : $urandom_range(20, 100),
               $urandom_range(2) == 0 ? 100 : $urandom_range(20, 100));
      clear_at = ($urandom_range(7) == 0) ? $urandom_range(1, 30) : 0;
      run_block(b, ($urandom_range(3) == 0) ? $urandom_range(1, 3) : 0, clear_at,
                ($urandom_range(2) == 0), 1'b1);
      if ($urandom_range(2) == 0) repeat ($urandom_range(1, 4)) begin
        #3 check_cycle();
        next_cycle();
      end
    end
  endtask

  // Counts past 16 bits, and a long run of short patterns
  task automatic long_blocks();
    set_rate(100, 100);
    run_block(make_block(1, (1 << 17) + 5, 1'b0), 0, 0);
    run_block(make_block(70_000, 1, 1'b1), 0, 0);
    run_block(make_block(2, (1 << 23) + 3, 1'b0), 0, 0);
    set_rate(90, 85);
    run_block(make_block(3, (1 << 16) + 1, 1'b1), 1, 0);
  endtask

  initial begin
    string test;
    rst_n       = 1'b0;
    clear       = 1'b0;
    load        = 1'b0;
    collect     = 1'b0;
    at_speed    = 1'b0;
    pulses      = '0;
    spacing     = '0;
    patterns    = '0;
    length      = '0;
    window_take = 1'b0;
    window      = '0;
    port        = '0;
    pattern     = '0;
    in_block    = 1'b0;
    waiting_window = 1'b0;
    set_rate(100, 100);
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    next_cycle();

    case (test)
      "corners": corners();
      "long": long_blocks();
      "random": begin
        corners();
        random_blocks(2000);
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("lbist: %0d cycles, %0d checks, %0d entries, %0d held", cycle, checks, entries_seen,
             held_entries);
    $display("lbist: %0d blocks, %0d cleared, %0d window errors", blocks_done, blocks_cleared,
             window_errors);
    if (blocks_done < 4 || (test != "long" && (window_errors < 5 || held_entries < 20)) ||
        (test == "random" && (blocks_cleared < 20 || resets < 8)))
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
