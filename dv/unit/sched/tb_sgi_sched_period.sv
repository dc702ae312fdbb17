// Scheduler testbench for start time advances on new set-up and CTRL writes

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

  // Where in its occurrence a timed job meets the CTRL write of a case
  typedef enum {
    AT_VERIFY,
    AT_WAIT,
    AT_PREP,
    AT_ARMED
  } occurrence_point_e;

  // Scripted timed jobs on channel 0 that meet CTRL writes, checked against
  // the model in every cycle and against the start times the case wrote
  class ctrl_bench extends sched_bench;
    chan_state_e           state           [NUM_CHANNELS];
    bit                    drain_next      [NUM_CHANNELS];
    int                    prep_left       [NUM_CHANNELS];  // -1 holds PREP
    int                    run_left        [NUM_CHANNELS];  // -1 holds RUN
    int                    stage_left      [NUM_CHANNELS];
    bit                    ctrl_pending    [NUM_CHANNELS];
    bit          [    3:0] ctrl_value      [NUM_CHANNELS];
    int unsigned           dispatches      [NUM_CHANNELS];
    bit          [TIMER_W-1:0] dispatch_at [NUM_CHANNELS];
    int unsigned           ends            [NUM_CHANNELS];
    cause_e                end_cause       [NUM_CHANNELS];
    int unsigned           entries_one_shot[NUM_CHANNELS];
    int unsigned           busy_misses     [NUM_CHANNELS];

    localparam int unsigned PrepLead = 400;
    localparam int unsigned VerifyLead = 300;
    localparam int unsigned Budget = 100;
    localparam int unsigned StepLimit = 5000;

    function new(virtual sched_if vif);
      super.new(vif);
      clear_script();
    endfunction

    function void clear_script();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        state[c]            = CH_IDLE;
        drain_next[c]       = 0;
        prep_left[c]        = 0;
        run_left[c]         = 0;
        stage_left[c]       = 0;
        ctrl_pending[c]     = 0;
        ctrl_value[c]       = '0;
        dispatches[c]       = 0;
        dispatch_at[c]      = '0;
        ends[c]             = 0;
        end_cause[c]        = CAUSE_DONE;
        entries_one_shot[c] = 0;
        busy_misses[c]      = 0;
      end
    endfunction

    // Start every case from reset, so that one failing case leaves the next untouched
    task automatic begin_case();
      reset_all(3);
      clear_script();
      host.glob.prep_lead = PrepLead;
      host.glob.budget    = Budget;
      repeat (4) tick();
    endtask

    function void expect_time(string what, bit [TIMER_W-1:0] got, bit [TIMER_W-1:0] want);
      checks++;
      if (got !== want) begin
        fail($sformatf("%s %0d, expected %0d", what, got, want));
      end
    endfunction

    // Check the start time and MISSED_COUNT of channel 0 in the next cycle,
    // where the registers show an advance of this cycle
    task automatic expect_start(string what, bit [TIMER_W-1:0] want);
      tick();
      expect_time($sformatf("start time %s", what), seen.start_time[0], want);
    endtask

    task automatic expect_missed_count(string what, bit [COUNT_W-1:0] want);
      tick();
      expect_time($sformatf("missed count %s", what), seen.missed_count[0], want);
    endtask

    function void expect_true(string what, bit value);
      checks++;
      if (!value) fail(what);
    endfunction

    // Write CTRL in the next cycle
    function void write_ctrl(int c, bit [3:0] value);
      ctrl_pending[c] = 1;
      ctrl_value[c]   = value;
    endfunction

    // Run one cycle: drive, compare with the model, then update the register
    // file and the channel lifecycle from what the scheduler did
    task automatic tick();
      @(negedge vif.clk);
      in.glob         = host.glob;
      in.budget_write = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        in.start_time_write[c] = host.start_time_pending[c];
        if (host.start_time_pending[c]) begin
          host.cfg[c].start_time     = host.start_time_value[c];
          host.start_time_pending[c] = 0;
        end
        in.cfg[c]            = host.cfg[c];
        in.start[c]          = ctrl_pending[c] && ctrl_value[c][0];
        in.abort[c]          = ctrl_pending[c] && ctrl_value[c][1];
        in.iso_state[c]      = state[c];
        in.drain_enter[c]    = drain_next[c];
        in.crc_done[c]       = 0;
        in.crc_match[c]      = 0;
        in.pass_error[c]     = 0;
        in.pass_ecc_error[c] = 0;
      end
      apply();
      #1;
      sample ();
      count_cases();
      model.step(in, expected);
      compare();
      count_results();

      for (int c = 0; c < NUM_CHANNELS; c++) begin
        // Note what the case checks later
        if (seen.dispatch[c]) begin
          dispatches[c]++;
          dispatch_at[c] = seen.timer;
        end
        if (seen.end_valid[c]) begin
          ends[c]++;
          end_cause[c] = cause_e'(seen.end_cause[c]);
        end
        if (seen.timed_clear[c]) entries_one_shot[c]++;
        if (seen.cause_set[c][CAUSE_START_MISSED]) busy_misses[c]++;

        // Apply the CTRL write, where an ABORT and the one-shot clear win
        if (ctrl_pending[c]) begin
          host.cfg[c].timed_en = ctrl_value[c][2];
          host.cfg[c].periodic = ctrl_value[c][3];
        end
        if (in.abort[c] || seen.timed_clear[c]) host.cfg[c].timed_en = 0;
        ctrl_pending[c] = 0;

        // Move the channel on
        drain_next[c] = 0;
        case (state[c])
          CH_IDLE: begin
            if (seen.admit[c]) state[c] = CH_PREP;
          end
          CH_PREP, CH_ARMED: begin
            if (in.abort[c] || seen.missed[c]) begin
              state[c]      = CH_DRAIN;
              drain_next[c] = 1;
              stage_left[c] = 4;
            end else if (state[c] == CH_ARMED) begin
              if (seen.dispatch[c]) state[c] = CH_RUN;
            end else if (prep_left[c] == 0) begin
              state[c] = CH_ARMED;
            end else if (prep_left[c] > 0) begin
              prep_left[c]--;
            end
          end
          CH_RUN: begin
            if (in.abort[c] || run_left[c] == 0) begin
              state[c]      = CH_DRAIN;
              drain_next[c] = 1;
              stage_left[c] = 4;
            end else if (run_left[c] > 0) begin
              run_left[c]--;
            end
          end
          CH_DRAIN: begin
            if (stage_left[c] == 0) begin
              state[c]      = CH_RELEASE;
              stage_left[c] = 2;
            end else begin
              stage_left[c]--;
            end
          end
          default: begin
            if (stage_left[c] == 0) state[c] = CH_IDLE;
            else stage_left[c]--;
          end
        endcase
      end
      cycle++;
    endtask

    task automatic run_until(bit [TIMER_W-1:0] timer);
      int unsigned steps;
      steps = 0;
      while (model.timer < timer && steps < 4 * StepLimit) begin
        tick();
        steps++;
      end
      expect_true($sformatf("timer %0d not reached", timer), model.timer == timer);
    endtask

    task automatic run_until_idle(int c);
      int unsigned steps;
      steps = 0;
      while (!(model.is_idle(in, c) && state[c] == CH_IDLE) && steps < StepLimit) begin
        tick();
        steps++;
      end
      expect_true($sformatf("channel %0d not idle again", c), state[c] == CH_IDLE);
    endtask

    // Arm channel 0 with a new start time and PERIOD, then write CTRL
    task automatic arm(bit [TIMER_W-1:0] start, int unsigned period, bit crc_en,
                       bit [3:0] ctrl);
      host.cfg[0].weight          = 10;
      host.cfg[0].crc_en          = crc_en;
      host.cfg[0].verify_lead     = VerifyLead;
      host.cfg[0].period          = period;
      host.start_time_pending[0]  = 1;
      host.start_time_value[0]    = start;
      prep_left[0]                = 30;
      run_left[0]                 = 20;
      tick();
      write_ctrl(0, ctrl);
      tick();
    endtask

    // Hold the whole budget with a queued job on channel 1
    task automatic hold_budget();
      host.cfg[1].weight = Budget;
      prep_left[1]       = 3;
      run_left[1]        = -1;
      write_ctrl(1, 4'h1);
      for (int n = 0; n < 20 && state[1] != CH_RUN; n++) tick();
      expect_true("channel 1 not running", state[1] == CH_RUN);
    endtask

    // A periodic job whose occurrence meets an ABORT write, then a re-arm
    // that comes before the advanced start time is due, or after it passed
    task automatic abort_case(string name, occurrence_point_e point, bit [3:0] ctrl,
                              bit late_rearm);
      bit [TIMER_W-1:0] start;
      int unsigned      period;
      int unsigned      lead;
      int unsigned      missed_before;
      int unsigned      dispatches_before;
      int unsigned      ends_before;
      int unsigned      errors_before;

      begin_case();
      errors_before = errors;
      $display("[%0t] case %s: CTRL 0x%h in %s, %s re-arm", $time, name, ctrl, point.name(),
               late_rearm ? "late" : "prompt");
      start  = model.timer + 1000;
      period = $urandom_range(1500, 1000);
      case (point)
        AT_VERIFY: lead = 500;
        AT_WAIT:   lead = 200;
        AT_PREP:   lead = 200;
        default:   lead = 100;
      endcase

      if (point == AT_WAIT) hold_budget();
      arm(start, period, point == AT_VERIFY, 4'hC);
      if (point == AT_PREP) prep_left[0] = -1;
      run_until(start - lead);

      // Check that the occurrence is where the case wants it
      case (point)
        AT_VERIFY: expect_true("not in VERIFY at the abort", model.verifying[0]);
        AT_WAIT:   expect_true("not in WAIT at the abort", model.waiting[0]);
        AT_PREP:   expect_true("not in PREP at the abort", state[0] == CH_PREP);
        default:   expect_true("not in ARMED at the abort", state[0] == CH_ARMED);
      endcase

      // Abort it and let the channel return to IDLE
      dispatches_before = dispatches[0];
      ends_before       = ends[0];
      missed_before     = vif.missed_count[0];
      write_ctrl(0, ctrl);
      tick();
      if (point == AT_VERIFY || point == AT_WAIT) begin
        expect_true("no HOST_ABORT posted by the scheduler",
                    ends[0] == ends_before + 1 && end_cause[0] == CAUSE_HOST_ABORT);
      end
      run_until_idle(0);
      if (point == AT_WAIT) begin
        run_left[1] = 0;
        run_until_idle(1);
      end
      expect_start("after the abort", start + period);
      expect_true("aborted occurrence dispatched", dispatches[0] == dispatches_before);

      // Nothing enters while TIMED_EN is clear, up to the advanced start time
      if (late_rearm) run_until(start + period + 50);
      else run_until(start + period - PrepLead - 50);
      expect_true("aborted job entered again", model.is_idle(in, 0) && state[0] == CH_IDLE);
      expect_start("before the re-arm", start + period);

      // Re-arm with the start time in force
      host.cfg[0].crc_en = 0;
      prep_left[0]       = 30;
      run_left[0]        = 20;
      ends_before        = ends[0];
      write_ctrl(0, 4'hC);
      if (late_rearm) begin
        // The occurrence enters and is missed at once, and is not counted as skipped
        repeat (4) tick();
        expect_true("no START_MISSED after the late re-arm",
                    ends[0] == ends_before + 1 && end_cause[0] == CAUSE_START_MISSED);
        expect_start("after the missed occurrence", start + 2 * period);
        expect_missed_count("after the missed occurrence", missed_before);
      end else begin
        // The next occurrence runs at the advanced start time
        run_until(start + period + 1);
        expect_true("re-armed occurrence ended without dispatch", ends[0] == ends_before);
        expect_true("no dispatch at the advanced start time",
                    dispatches[0] == dispatches_before + 1 &&
                    dispatch_at[0] == start + period);
        expect_start("after the dispatch", start + 2 * period);
        run_until_idle(0);
      end

      // Stop the job
      write_ctrl(0, 4'h0);
      tick();
      run_until_idle(0);
      $display("[%0t] case %s done, %0d errors", $time, name, errors - errors_before);
    endtask

    // A CTRL write without ABORT while the occurrence runs changes only the next occurrence
    task automatic rewrite_case(string name, occurrence_point_e point, bit [3:0] first,
                                bit [3:0] second);
      bit [TIMER_W-1:0] start;
      int unsigned      period;
      int unsigned      dispatches_before;
      int unsigned      one_shot_before;
      int unsigned      busy_before;
      int unsigned      missed_before;
      int unsigned      errors_before;

      begin_case();
      errors_before = errors;
      $display("[%0t] case %s: CTRL 0x%h, then 0x%h in %s", $time, name, first, second,
               point.name());
      start  = model.timer + 1000;
      period = $urandom_range(1500, 1000);
      arm(start, period, 0, first);
      if (point == AT_PREP) prep_left[0] = -1;
      run_until(start - (point == AT_PREP ? 200 : 100));
      expect_true("not at the CTRL write point",
                  state[0] == ((point == AT_PREP) ? CH_PREP : CH_ARMED));
      dispatches_before = dispatches[0];
      missed_before     = vif.missed_count[0];
      write_ctrl(0, second);
      tick();
      if (point == AT_PREP) prep_left[0] = 5;

      // The running occurrence keeps the class it entered with
      run_until(start + 1);
      expect_true("no dispatch at the start time",
                  dispatches[0] == dispatches_before + 1 && dispatch_at[0] == start);
      one_shot_before = entries_one_shot[0];
      busy_before     = busy_misses[0];
      expect_start("after the dispatch", first[3] ? start + period : start);
      if (first[3]) begin
        run_until_idle(0);

        // The next occurrence is a one-shot at the advanced start time
        run_until(start + period + 1);
        expect_true("next occurrence not a one-shot", entries_one_shot[0] == one_shot_before + 1);
        expect_true("no dispatch at the advanced start time",
                    dispatches[0] == dispatches_before + 2 &&
                    dispatch_at[0] == start + period);
        expect_start("after the one-shot", start + period);
      end else begin
        // The next occurrence is periodic, is due at once and finds the channel busy
        expect_start("after the busy occurrence", start + period);
        expect_true("no START_MISSED for the busy channel", busy_misses[0] == busy_before + 1);
        expect_missed_count("after the busy occurrence", missed_before + 1);
        run_until(start + period + 1);
        expect_true("no dispatch at the advanced start time",
                    dispatches[0] == dispatches_before + 2 &&
                    dispatch_at[0] == start + period);
        expect_start("after the next dispatch", start + 2 * period);
      end
      run_until_idle(0);
      write_ctrl(0, 4'h0);
      tick();
      run_until_idle(0);
      $display("[%0t] case %s done, %0d errors", $time, name, errors - errors_before);
    endtask

    task automatic run_cases();
      abort_case("verify_abort", AT_VERIFY, 4'h2, 0);
      abort_case("wait_abort", AT_WAIT, 4'h2, 0);
      abort_case("prep_abort", AT_PREP, 4'h2, 0);
      abort_case("prep_abort_late", AT_PREP, 4'h2, 1);
      abort_case("armed_abort", AT_ARMED, 4'h2, 0);
      abort_case("armed_abort_late", AT_ARMED, 4'h2, 1);
      abort_case("verify_abort_periodic", AT_VERIFY, 4'hA, 1);
      abort_case("wait_abort_periodic", AT_WAIT, 4'hA, 1);
      abort_case("prep_abort_periodic", AT_PREP, 4'hA, 0);
      abort_case("armed_abort_periodic", AT_ARMED, 4'hA, 0);
      rewrite_case("periodic_cleared", AT_ARMED, 4'hC, 4'h4);
      rewrite_case("periodic_set", AT_PREP, 4'h4, 4'hC);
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

  bit directed = $test$plusargs("TEST=ctrl_writes");

  // Scripted jobs that meet CTRL writes
  task automatic run_ctrl_writes();
    ctrl_bench cases;
    cases = new(vif);
    $display("[%0t] scheduler test of CTRL writes during timed occurrences, %0d channels",
             $time, NUM_CHANNELS);
    cases.run_cases();
    $display("%0d checks, %0d errors", cases.checks, cases.errors);
    if (cases.errors == 0 && cases.checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
  endtask

  // Random traffic with PERIOD and START_TIME writes during catch-up
  task automatic run_catch_up_writes();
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
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "random";
    if (test == "ctrl_writes") begin
      run_ctrl_writes();
    end else if (test == "random") begin
      run_catch_up_writes();
    end else begin
      $error("unknown test %s", test);
      $display("TEST FAILED");
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (directed ? 60000 : 20000) @(posedge clk);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
