// Round-robin arbiter testbench

interface arb_if #(
    parameter int unsigned N = 4
) (
    input logic clk
);
  logic         rst_n;
  logic [N-1:0] req;
  logic [N-1:0] gnt;
  logic         advance;
endinterface

// Request and use profile of one phase
class arb_phase;
  rand int unsigned cycles;
  rand int unsigned request_percent;
  rand int unsigned use_percent;
  rand int unsigned drop_percent;
  rand bit          reset_inside;

  constraint c_cycles {cycles inside {[50 : 300]};}
  constraint c_rates {
    request_percent inside {[5 : 100]};
    use_percent inside {[10 : 100]};
    drop_percent inside {[0 : 20]};
    request_percent dist {
      [ 5 :  40] :/ 1,
      [41 : 100] :/ 2
    };
  }
  constraint c_reset {
    reset_inside dist {
      1'b0 := 4,
      1'b1 := 1
    };
  }
endclass

// Drives one arbiter and checks it against a reference
class arb_env #(
    parameter int unsigned N = 4
);
  virtual arb_if #(N) vif;
  string              name;
  int unsigned        first;
  int unsigned        waited          [N];
  int unsigned        grants          [N];
  int unsigned        worst_wait;
  int unsigned        checks;
  int unsigned        resets;
  int unsigned        errors;
  int unsigned        request_percent;
  int unsigned        use_percent;
  int unsigned        drop_percent;

  function new(string name, virtual arb_if #(N) vif);
    this.name = name;
    this.vif  = vif;
  endfunction

  function void fail(string text);
    errors++;
    $error("%s: %s", name, text);
  endfunction

  // The first requester at or after the pointer, searched one by one
  function automatic logic [N-1:0] expected_grant(logic [N-1:0] req);
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned index = (first + k) % N;
      if (req[index]) begin
        return N'(1) << index;
      end
    end
    return '0;
  endfunction

  function automatic int unsigned index_of(logic [N-1:0] onehot);
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot[i]) begin
        return i;
      end
    end
    return 0;
  endfunction

  // Check the grant, then apply this edge's advance
  task automatic monitor();
    forever begin
      logic [N-1:0] expected;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        first = 0;
        foreach (waited[i]) waited[i] = 0;
        continue;
      end
      expected = expected_grant(vif.req);
      checks++;
      if (!$onehot0(vif.gnt)) begin
        fail($sformatf("grant %b is not one-hot", vif.gnt));
      end
      if ((vif.gnt & ~vif.req) != '0) begin
        fail($sformatf("grant %b outside request %b", vif.gnt, vif.req));
      end
      if (vif.gnt !== expected) begin
        fail($sformatf("grant %b for request %b, expected %b", vif.gnt, vif.req, expected));
      end
      if (vif.advance === 1'b1 && vif.gnt != '0) begin
        int unsigned winner = index_of(vif.gnt);
        grants[winner]++;
        first = (winner + 1) % N;

        // Count how often each waiting requester was passed over
        for (int unsigned i = 0; i < N; i++) begin
          if (i == winner) begin
            waited[i] = 0;
          end else if (!vif.req[i]) begin
            waited[i] = 0;
          end else begin
            waited[i]++;
            if (waited[i] > worst_wait) begin
              worst_wait = waited[i];
            end
            if (waited[i] >= N) begin
              fail($sformatf("requester %0d passed over %0d times", i, waited[i]));
            end
          end
        end
      end
    end
  endtask

  // Requests stay up until used, apart from a few that are withdrawn
  task automatic drive();
    forever begin
      logic [N-1:0] next_req;
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.req     <= '0;
        vif.advance <= 1'b0;
        continue;
      end
      next_req = vif.req;
      if (vif.advance === 1'b1) begin
        next_req &= ~vif.gnt;
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (!next_req[i] && $urandom_range(99) < request_percent) begin
          next_req[i] = 1'b1;
        end else if (next_req[i] && $urandom_range(99) < drop_percent) begin
          next_req[i] = 1'b0;
        end
      end
      vif.req     <= next_req;
      vif.advance <= (next_req != '0) && ($urandom_range(99) < use_percent);
    end
  endtask

  task automatic pulse_reset();
    repeat ($urandom_range(1, 9)) #1;
    vif.rst_n = 1'b0;
    resets++;
    repeat ($urandom_range(1, 4)) @(posedge vif.clk);
    repeat ($urandom_range(1, 9)) #1;
    vif.rst_n   = 1'b1;

    // Request and use in the first cycle after the release
    vif.req     = N'($urandom());
    vif.advance = (vif.req != '0);
  endtask

  task automatic run(int unsigned phases);
    arb_phase phase;
    phase       = new();
    vif.rst_n   = 1'b0;
    vif.req     = '0;
    vif.advance = 1'b0;
    repeat (3) @(posedge vif.clk);
    #1 vif.rst_n = 1'b1;
    fork
      monitor();
      drive();
    join_none
    for (int unsigned p = 0; p < phases; p++) begin
      if (phase.randomize() == 0) begin
        fail("phase randomize failed");
      end
      request_percent = phase.request_percent;
      use_percent     = phase.use_percent;
      drop_percent    = phase.drop_percent;
      if (phase.reset_inside) begin
        repeat (phase.cycles / 2) @(posedge vif.clk);
        pulse_reset();
        repeat (phase.cycles / 2) @(posedge vif.clk);
      end else begin
        repeat (phase.cycles) @(posedge vif.clk);
      end
    end
    $display("%s: %0d checks, %0d resets, worst wait %0d, grants %p", name, checks, resets,
             worst_wait, grants);
  endtask
endclass

module tb_sgi_rr_arb;
  localparam int unsigned PHASES = 40;
  localparam int unsigned MAX_CYCLES = 100_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  arb_if #(1) bus_1 (.clk(clk));
  arb_if #(4) bus_4 (.clk(clk));
  arb_if #(5) bus_5 (.clk(clk));
  arb_if #(16) bus_16 (.clk(clk));

  sgi_rr_arb #(
      .N(1)
  ) u_arb_1 (
      .clk_i    (clk),
      .rst_ni   (bus_1.rst_n),
      .req_i    (bus_1.req),
      .gnt_o    (bus_1.gnt),
      .advance_i(bus_1.advance)
  );

  sgi_rr_arb #(
      .N(4)
  ) u_arb_4 (
      .clk_i    (clk),
      .rst_ni   (bus_4.rst_n),
      .req_i    (bus_4.req),
      .gnt_o    (bus_4.gnt),
      .advance_i(bus_4.advance)
  );

  sgi_rr_arb #(
      .N(5)
  ) u_arb_5 (
      .clk_i    (clk),
      .rst_ni   (bus_5.rst_n),
      .req_i    (bus_5.req),
      .gnt_o    (bus_5.gnt),
      .advance_i(bus_5.advance)
  );

  sgi_rr_arb #(
      .N(16)
  ) u_arb_16 (
      .clk_i    (clk),
      .rst_ni   (bus_16.rst_n),
      .req_i    (bus_16.req),
      .gnt_o    (bus_16.gnt),
      .advance_i(bus_16.advance)
  );

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    arb_env #(1)  env_1;
    arb_env #(4)  env_4;
    arb_env #(5)  env_5;
    arb_env #(16) env_16;
    int unsigned  errors;
    bit           covered;

    env_1  = new("N=1", bus_1);
    env_4  = new("N=4", bus_4);
    env_5  = new("N=5", bus_5);
    env_16 = new("N=16", bus_16);

    fork
      env_1.run(PHASES);
      env_4.run(PHASES);
      env_5.run(PHASES);
      env_16.run(PHASES);
    join

    // Require every requester served, contention and resets in every instance
    errors = env_1.errors + env_4.errors + env_5.errors + env_16.errors;
    covered = env_1.checks > 1000 && env_4.checks > 1000 && env_5.checks > 1000
        && env_16.checks > 1000;
    covered &= env_1.resets > 0 && env_4.resets > 0 && env_5.resets > 0 && env_16.resets > 0;
    covered &= env_4.worst_wait == 3 && env_5.worst_wait == 4 && env_16.worst_wait >= 8;
    foreach (env_16.grants[i]) covered &= env_16.grants[i] > 20;
    foreach (env_5.grants[i]) covered &= env_5.grants[i] > 20;
    covered &= env_1.grants[0] > 20;
    if (!covered) begin
      $error("too little traffic for a verdict");
    end
    if (errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
