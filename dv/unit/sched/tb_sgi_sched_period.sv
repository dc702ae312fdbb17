// Scheduler testbench for start time advances on new set-up

package sched_period_pkg;
  import sgi_pkg::*;
  import sched_tb_pkg::*;

  // Runs the scheduler bench and writes PERIOD and START_TIME while catch-up runs
  class period_bench extends sched_bench;
    bit          period_new    [NUM_CHANNELS];
    int unsigned period_writes;

    function new(virtual sched_if vif);
      super.new(vif);
    endfunction

    // Set-up writes of an idle channel, landing at the end of this cycle
    function void write_setup(bit idle[NUM_CHANNELS], bit [TIMER_W-1:0] timer,
                              int unsigned change_percent, int unsigned period_max);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        period_new[c] = 0;
        if (!idle[c] || !host.cfg[c].timed_en) continue;

        // A new PERIOD alone, most often while a catch-up runs
        if ($urandom_range(99) < (model.advanced[c] ? 4 * change_percent : change_percent)) begin
          host.cfg[c].period = host.pick(1, period_max);
          period_new[c]      = 1;
          period_writes++;
        end else if (model.advanced[c] && $urandom_range(99) < change_percent) begin
          // A START_TIME in the past, so the catch-up goes on from the new value
          host.start_time_pending[c] = 1;
          host.start_time_value[c]   = timer - TIMER_W'(host.pick(0, 40 * period_max));
        end
      end
    endfunction

    task automatic run_period_phase(sched_profile profile, int unsigned change_percent);
      int unsigned start_errors;
      bit          period_now   [NUM_CHANNELS];
      start_errors = errors;
      iso.profile  = profile;
      host.profile = profile;
      for (int c = 0; c < NUM_CHANNELS; c++) period_now[c] = 0;
      $display("[%0t] phase %s: %0d cycles", $time, profile.name, profile.cycles);
      for (int unsigned n = 0; n < profile.cycles; n++) begin
        bit idle_now[NUM_CHANNELS];
        @(negedge vif.clk);
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          in.iso_state[c]   = iso.state[c];
          in.drain_enter[c] = iso.drain_first[c];
        end
        host.drive(in, model);
        apply();
        #1;
        sample ();
        for (int c = 0; c < NUM_CHANNELS; c++) idle_now[c] = model.is_idle(in, c);
        count_cases();
        model.step(in, expected);
        compare();
        count_results();

        // Count advances in the first cycle of a new value
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (model.advanced[c] && in.start_time_write[c]) hits["advance_on_start_time_write"]++;
          if (model.advanced[c] && period_now[c] && !in.start_time_write[c]) begin
            hits["advance_on_new_period"]++;
          end
        end

        host.update(in, seen, idle_now, model.timer - 1);
        write_setup(idle_now, model.timer - 1, change_percent, profile.period_max);
        period_now = period_new;
        iso.update(in, seen, model);
        cycle++;
      end
      $display("[%0t] phase %s done, %0d errors", $time, profile.name, errors - start_errors);
    endtask
  endclass
endpackage

module tb_sgi_sched_period;
  import sgi_pkg::*;
  import sched_tb_pkg::*;
  import sched_period_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  sched_if vif (.clk(clk));

  sgi_sched dut (
      .clk_i             (clk),
      .rst_ni            (vif.rst_n),
      .glob_cfg_i        (vif.glob_cfg),
      .chan_cfg_i        (vif.chan_cfg),
      .budget_write_i    (vif.budget_write),
      .start_time_write_i(vif.start_time_write),
      .start_i           (vif.start),
      .abort_i           (vif.host_abort),
      .iso_state_i       (vif.iso_state),
      .drain_enter_i     (vif.drain_enter),
      .timer_o           (vif.timer),
      .admitted_o        (vif.admitted),
      .admit_o           (vif.admit),
      .dispatch_o        (vif.dispatch),
      .missed_o          (vif.missed),
      .in_wait_o         (vif.in_wait),
      .timed_clear_o     (vif.timed_clear),
      .start_time_o      (vif.start_time),
      .missed_count_o    (vif.missed_count),
      .end_o             (vif.end_info),
      .cause_set_o       (vif.cause_set),
      .crc_done_i        (vif.crc_done),
      .crc_match_i       (vif.crc_match),
      .pass_error_i      (vif.pass_error),
      .pass_ecc_error_i  (vif.pass_ecc_error),
      .in_verify_o       (vif.in_verify),
      .verify_start_o    (vif.verify_start),
      .verify_exit_o     (vif.verify_exit)
  );

  initial begin
    period_bench  bench;
    sched_profile profile;
    string        required[$];
    bit           missing;

    bench = new(vif);
    $display("[%0t] scheduler test of set-up writes during catch-up, %0d channels", $time,
             NUM_CHANNELS);
    bench.reset_all(3);

    // Short periods, start times in the past and long jobs, so catch-up runs often
    profile                         = new();
    profile.name                    = "catch_up_writes";
    profile.cycles                  = 8000;
    profile.start_percent           = 5;
    profile.abort_permille          = 3;
    profile.timed_percent           = 90;
    profile.periodic_percent        = 90;
    profile.period_max              = 12;
    profile.lead_max                = 20;
    profile.offset_max              = 40;
    profile.weight_max              = 40;
    profile.budget_min              = 40;
    profile.budget_max              = 160;
    profile.budget_write_permille   = 5;
    profile.prep_max                = 12;
    profile.run_max                 = 200;
    profile.drain_max               = 20;
    profile.internal_abort_permille = 2;
    profile.priority_max            = 3;
    profile.wide_lead               = 0;
    profile.reset_at_end            = 0;
    bench.run_period_phase(profile, 10);

    // Report
    required = '{"catch_up_step", "advance_on_start_time_write", "advance_on_new_period"};
    missing  = 0;
    foreach (bench.hits[name]) begin
      $display("  %-32s %0d", name, bench.hits[name]);
    end
    foreach (required[i]) begin
      if (!bench.hits.exists(required[i])) begin
        $error("case never reached: %s", required[i]);
        missing = 1;
      end
    end
    $display("PERIOD writes alone %0d", bench.period_writes);
    $display("%0d checks, %0d errors", bench.checks, bench.errors);
    if (bench.errors == 0 && !missing && bench.checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (20000) @(posedge clk);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
