// Reset checks shared by the gate-level testbenches

  // Clock
  initial begin
    clk = 1'b0;
    forever #(ClkPeriod / 2) clk = ~clk;
  end

  // Fail on a control output that holds x or z
  task automatic check_control(string name, logic [511:0] value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      $error("gate: %s is %0h at %0t", name, value, $time);
    end
  endtask

  // Release the reset between edges, check every cycle, then give the verdict
  task automatic release_and_check();
    rst_n = 1'b1;
    $display("gate: reset released at %0t", $time);
    repeat (CheckCycles) begin
      @(negedge clk);
      check_controls();
    end
    $display("gate: %0d checks of control outputs over %0d cycles after release, %0d errors",
             checks, CheckCycles, errors);
    $display("gate: %0d data output bits unknown after release (not required to be known)",
             unknown_data_bits());

    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $error("gate: %0d unknown control values", errors);
      $display("TEST FAILED");
    end
    $finish;
  endtask
