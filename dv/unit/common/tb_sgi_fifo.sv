// FIFO testbench

interface fifo_if #(
    parameter int unsigned WIDTH = 16
) (
    input logic clk
);
  logic             rst_n;
  logic             push_valid;
  logic             push_ready;
  logic [WIDTH-1:0] push_data;
  logic             pop_valid;
  logic             pop_ready;
  logic [WIDTH-1:0] pop_data;
  logic [      7:0] count;
endinterface

// Traffic profile of one phase
class fifo_phase;
  rand int unsigned cycles;
  rand int unsigned push_percent;
  rand int unsigned pop_percent;
  rand bit          reset_inside;

  constraint c_cycles {cycles inside {[50 : 400]};}
  constraint c_rates {
    push_percent inside {[5 : 100]};
    pop_percent inside {[5 : 100]};
    push_percent dist {
      [ 5 :  30] :/ 1,
      [31 :  70] :/ 1,
      [71 : 100] :/ 2
    };
    pop_percent dist {
      [ 5 :  30] :/ 1,
      [31 :  70] :/ 1,
      [71 : 100] :/ 2
    };
  }
  constraint c_reset {
    reset_inside dist {
      1'b0 := 4,
      1'b1 := 1
    };
  }
endclass

// Drives one FIFO and checks it against a queue
class fifo_env #(
    parameter int unsigned WIDTH = 16
);
  virtual fifo_if #(WIDTH)             vif;
  string                               name;
  int unsigned                         depth;
  logic                    [WIDTH-1:0] model        [$];
  int unsigned                         pushes;
  int unsigned                         pops;
  int unsigned                         full_cycles;
  int unsigned                         resets;
  int unsigned                         errors;
  int unsigned                         push_percent;
  int unsigned                         pop_percent;

  function new(string name, virtual fifo_if #(WIDTH) vif, int unsigned depth);
    this.name  = name;
    this.vif   = vif;
    this.depth = depth;
  endfunction

  function void fail(string text);
    errors++;
    $error("%s: %s", name, text);
  endfunction

  // Compare outputs with the model, then apply this edge's transfers
  task automatic monitor();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        if (vif.pop_valid !== 1'b0 || vif.count !== '0) begin
          fail("outputs not idle in reset");
        end
        model.delete();
        continue;
      end
      if (vif.count !== 8'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", vif.count, model.size()));
      end
      if (vif.push_ready !== (model.size() < depth)) begin
        fail($sformatf("push_ready %b with %0d stored", vif.push_ready, model.size()));
      end
      if (vif.pop_valid !== (model.size() > 0)) begin
        fail($sformatf("pop_valid %b with %0d stored", vif.pop_valid, model.size()));
      end
      if (model.size() == depth) begin
        full_cycles++;
      end
      if (vif.pop_valid === 1'b1 && vif.pop_ready === 1'b1 && model.size() > 0) begin
        if (vif.pop_data !== model[0]) begin
          fail($sformatf("popped %h, expected %h", vif.pop_data, model[0]));
        end
        void'(model.pop_front());
        pops++;
      end
      if (vif.push_valid === 1'b1 && vif.push_ready === 1'b1) begin
        model.push_back(vif.push_data);
        pushes++;
      end
    end
  endtask

  // Hold a push until it is taken, as a real producer does
  task automatic drive();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.push_valid <= 1'b0;
        vif.pop_ready  <= 1'b0;
        continue;
      end
      if (!(vif.push_valid === 1'b1 && vif.push_ready !== 1'b1)) begin
        if ($urandom_range(99) < push_percent) begin
          vif.push_valid <= 1'b1;
          vif.push_data  <= WIDTH'({$urandom(), $urandom()});
        end else begin
          vif.push_valid <= 1'b0;
        end
      end
      vif.pop_ready <= ($urandom_range(99) < pop_percent);
    end
  endtask

  // Pulse the reset off the clock edge
  task automatic pulse_reset();
    repeat ($urandom_range(1, 9)) #1;
    vif.rst_n = 1'b0;
    resets++;
    repeat ($urandom_range(1, 4)) @(posedge vif.clk);
    repeat ($urandom_range(1, 9)) #1;
    vif.rst_n = 1'b1;

    // Push in the first cycle after the release
    vif.push_valid = 1'b1;
    vif.push_data = WIDTH'($urandom());
    vif.pop_ready = 1'(($urandom_range(1)));
  endtask

  task automatic run(int unsigned phases);
    fifo_phase phase;
    phase          = new();
    vif.rst_n      = 1'b0;
    vif.push_valid = 1'b0;
    vif.pop_ready  = 1'b0;
    vif.push_data  = '0;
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
      push_percent = phase.push_percent;
      pop_percent  = phase.pop_percent;
      if (phase.reset_inside) begin
        repeat (phase.cycles / 2) @(posedge vif.clk);
        pulse_reset();
        repeat (phase.cycles / 2) @(posedge vif.clk);
      end else begin
        repeat (phase.cycles) @(posedge vif.clk);
      end
    end

    // Drain what is left
    push_percent = 0;
    pop_percent  = 100;
    repeat (depth + 4) @(posedge vif.clk);
    if (model.size() != 0) begin
      fail($sformatf("%0d words left after drain", model.size()));
    end
    $display("%s: %0d pushes, %0d pops, %0d full cycles, %0d resets", name, pushes, pops,
             full_cycles, resets);
  endtask
endclass

module tb_sgi_fifo;
  localparam int unsigned WIDTH = 16;
  localparam int unsigned PHASES = 40;
  localparam int unsigned MAX_CYCLES = 100_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  fifo_if #(WIDTH) bus_2 (.clk(clk));
  fifo_if #(WIDTH) bus_3 (.clk(clk));
  fifo_if #(WIDTH) bus_8 (.clk(clk));

  sgi_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(2)
  ) u_fifo_2 (
      .clk_i       (clk),
      .rst_ni      (bus_2.rst_n),
      .push_valid_i(bus_2.push_valid),
      .push_ready_o(bus_2.push_ready),
      .push_data_i (bus_2.push_data),
      .pop_valid_o (bus_2.pop_valid),
      .pop_ready_i (bus_2.pop_ready),
      .pop_data_o  (bus_2.pop_data),
      .count_o     (bus_2.count[1:0])
  );
  assign bus_2.count[7:2] = '0;

  sgi_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(3)
  ) u_fifo_3 (
      .clk_i       (clk),
      .rst_ni      (bus_3.rst_n),
      .push_valid_i(bus_3.push_valid),
      .push_ready_o(bus_3.push_ready),
      .push_data_i (bus_3.push_data),
      .pop_valid_o (bus_3.pop_valid),
      .pop_ready_i (bus_3.pop_ready),
      .pop_data_o  (bus_3.pop_data),
      .count_o     (bus_3.count[1:0])
  );
  assign bus_3.count[7:2] = '0;

  sgi_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(8)
  ) u_fifo_8 (
      .clk_i       (clk),
      .rst_ni      (bus_8.rst_n),
      .push_valid_i(bus_8.push_valid),
      .push_ready_o(bus_8.push_ready),
      .push_data_i (bus_8.push_data),
      .pop_valid_o (bus_8.pop_valid),
      .pop_ready_i (bus_8.pop_ready),
      .pop_data_o  (bus_8.pop_data),
      .count_o     (bus_8.count[3:0])
  );
  assign bus_8.count[7:4] = '0;

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    fifo_env #(WIDTH) envs    [3];
    int unsigned      errors;
    bit               covered;

    errors  = 0;
    covered = 1'b1;
    envs[0] = new("depth 2", bus_2, 2);
    envs[1] = new("depth 3", bus_3, 3);
    envs[2] = new("depth 8", bus_8, 8);
    fork
      envs[0].run(PHASES);
      envs[1].run(PHASES);
      envs[2].run(PHASES);
    join

    // Require traffic, full FIFOs and resets in every instance
    foreach (envs[i]) begin
      errors += envs[i].errors;
      if (envs[i].pops < 1000 || envs[i].full_cycles < 50 || envs[i].resets == 0) begin
        covered = 1'b0;
        $error("%s: too little traffic for a verdict", envs[i].name);
      end
    end
    if (errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
