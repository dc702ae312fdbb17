// PRPG unit testbench

module tb_sgi_prpg;
  import sgi_pkg::*;

  `include "prpg_model.svh"

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic                   clear;
  logic                   load;
  prpg_param_t            param;
  logic                   step;
  logic [PHASE_LANES-1:0] lanes;
  logic [     PRPG_W-1:0] state;

  always #5 clk = ~clk;

  sgi_prpg dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .load_i (load),
      .param_i(param),
      .step_i (step),
      .lanes_o(lanes),
      .state_o(state)
  );

  prpg_model   model;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint      cycle = 0;
  int unsigned loads_seen = 0;
  int unsigned load_steps_seen = 0;
  int unsigned steps_seen = 0;
  int unsigned clears_seen = 0;
  int unsigned held_seen = 0;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, text);
  endfunction

  // Check the outputs of the cycle against the model, then apply its controls
  task automatic tick();
    bit [63:0] shown;
    #1;
    shown = load ? param.seed : model.state;
    checks++;
    if (state !== model.state) begin
      fail($sformatf("state %016h, expected %016h", state, model.state));
    end
    if (lanes !== prpg_lanes(shown)) begin
      fail($sformatf("lanes %08h, expected %08h", lanes, prpg_lanes(shown)));
    end

    if (clear) begin
      model.clear();
      clears_seen++;
    end else begin
      if (load) begin
        model.load(param.taps, param.seed);
        loads_seen++;
      end
      if (step) begin
        model.state = prpg_next(model.state, model.taps);
        steps_seen++;
        if (load) load_steps_seen++;
      end else begin
        held_seen++;
      end
    end
    @(negedge clk);
    cycle++;
  endtask

  task automatic idle(int cycles);
    clear = 1'b0;
    load  = 1'b0;
    step  = 1'b0;
    repeat (cycles) tick();
  endtask

  task automatic do_load(bit [63:0] taps, bit [63:0] seed, bit with_step);
    clear      = 1'b0;
    load       = 1'b1;
    param.taps = taps;
    param.seed = seed;
    step       = with_step;
    tick();
    load  = 1'b0;
    param = prpg_param_t'({$urandom, $urandom, $urandom, $urandom});
    step  = 1'b0;
  endtask

  task automatic do_steps(int count);
    clear = 1'b0;
    load  = 1'b0;
    step  = 1'b1;
    repeat (count) tick();
    step = 1'b0;
  endtask

  task automatic do_clear();
    clear = 1'b1;
    load  = 1'b0;
    step  = 1'b0;
    tick();
    clear = 1'b0;
  endtask

  // Known answers of the step rule
  task automatic test_directed();
    bit [63:0] held_state;
    $display("tb_sgi_prpg: directed");

    // A zero state stays zero, and the reset state is zero
    if (state !== '0 || lanes !== '0) fail("state or lanes not zero after reset");
    do_steps(10);
    if (state !== '0) fail("zero state did not stay zero");

    // Seed 1 with the recommended taps reaches bit 63 after 63 steps and the
    // taps after 64
    do_load(64'h1B, 64'h1, 1'b0);
    if (state !== 64'h1) fail($sformatf("state %016h after load, expected the seed", state));
    do_steps(63);
    if (state !== 64'h8000_0000_0000_0000) fail($sformatf("state %016h after 63 steps", state));
    do_steps(1);
    if (state !== 64'h1B) fail($sformatf("state %016h after 64 steps, expected the taps", state));

    // A load with a step: the lanes show the seed, the state the seed stepped
    // with the new taps
    do_load(64'hDEAD_BEEF_0000_0001, 64'h8000_0000_0000_0000, 1'b1);
    if (state !== 64'hDEAD_BEEF_0000_0001) begin
      fail($sformatf("state %016h after a load with a step, expected the new taps", state));
    end

    // Stepping suppressed: the state and lanes hold
    held_state = state;
    idle(25);
    if (state !== held_state) fail("state moved without a step");

    // Two loads in a row: the later one stands
    do_load(64'h1B, 64'h1234_5678_9ABC_DEF0, 1'b0);
    do_load(64'h3, 64'h0FED_CBA9_8765_4321, 1'b0);
    if (state !== 64'h0FED_CBA9_8765_4321) fail("second load did not replace the first");
    do_steps(70);

    // Clear zeroes taps and state: a later seed steps as with zero taps
    do_clear();
    if (state !== '0) fail("state not zero after clear");
    do_steps(3);
    if (state !== '0) fail("state moved after clear");
  endtask

  // The stimulus a port of width W takes, period by period
  task automatic test_widths();
    int widths[3] = '{1, 16, 32};
    $display("tb_sgi_prpg: lanes at W = 1, 16, 32");
    foreach (widths[w]) begin
      bit        parallel;
      bit [31:0] port_lanes;
      bit [31:0] got;
      bit [31:0] want;
      parallel   = (widths[w] > 1);
      port_lanes = (widths[w] == 32) ? '1 : ((32'd1 << widths[w]) - 1);
      do_clear();
      do_load(64'h1B, {$urandom, $urandom}, 1'b0);
      for (int period = 0; period < 200; period++) begin
        #1;
        got  = parallel ? (32'(lanes) & port_lanes) : {31'd0, lanes[0]};
        want = prpg_stimulus(model.state, parallel, widths[w]);
        if (got !== want) begin
          fail($sformatf("W = %0d period %0d: stimulus %08h, expected %08h", widths[w], period,
                         got, want));
        end
        step = 1'b1;
        tick();
        step = 1'b0;
      end
    end
  endtask

  // Random controls, checked every cycle
  task automatic test_random(int cycles);
    $display("tb_sgi_prpg: random, %0d cycles", cycles);
    for (int i = 0; i < cycles; i++) begin
      int unsigned pick;
      pick       = $urandom_range(99);
      clear      = (pick < 2);
      load       = !clear && (pick < 8);
      step       = !clear && ($urandom_range(3) != 0);
      param.taps = ($urandom_range(1) == 0) ? 64'h1B : {$urandom, $urandom};
      param.seed = {$urandom, $urandom};
      tick();
    end
    idle(1);
  endtask

  initial begin
    string test_name;
    int    cycles;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    model = new();
    rst_n = 1'b0;
    clear = 1'b0;
    load  = 1'b0;
    step  = 1'b0;
    param = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "all" || test_name == "directed") test_directed();
    if (test_name == "all" || test_name == "widths") test_widths();
    if (test_name == "all" || test_name == "random") test_random(cycles);

    $display("tb_sgi_prpg: %0d checks, %0d loads (%0d with a step), %0d steps, %0d held, %0d clears",
             checks, loads_seen, load_steps_seen, steps_seen, held_seen, clears_seen);
    if (checks == 0) fail("no check ran");
    if ((test_name == "all" || test_name == "random")
        && (load_steps_seen == 0 || clears_seen == 0 || held_seen == 0)) begin
      fail("random run missed a load with a step, a clear or a held cycle");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
