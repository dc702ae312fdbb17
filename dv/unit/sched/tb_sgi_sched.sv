// Scheduler testbench

interface sched_if (
    input logic clk
);
  import sgi_pkg::*;

  logic                                        rst_n;
  glob_cfg_t                                   glob_cfg;
  chan_cfg_t   [NUM_CHANNELS-1:0]              chan_cfg;
  logic                                        budget_write;
  logic        [NUM_CHANNELS-1:0]              start_time_write;
  logic        [NUM_CHANNELS-1:0]              start;
  logic        [NUM_CHANNELS-1:0]              host_abort;
  chan_state_e [NUM_CHANNELS-1:0]              iso_state;
  logic        [NUM_CHANNELS-1:0]              drain_enter;
  logic        [     TIMER_W-1:0]              timer;
  logic        [    BUDGET_W-1:0]              admitted;
  logic        [NUM_CHANNELS-1:0]              admit;
  logic        [NUM_CHANNELS-1:0]              dispatch;
  logic        [NUM_CHANNELS-1:0]              missed;
  logic        [NUM_CHANNELS-1:0]              in_wait;
  logic        [NUM_CHANNELS-1:0]              timed_clear;
  logic        [NUM_CHANNELS-1:0][TIMER_W-1:0] start_time;
  logic        [NUM_CHANNELS-1:0][COUNT_W-1:0] missed_count;
  job_end_t    [NUM_CHANNELS-1:0]              end_info;
  cause_vec_t  [NUM_CHANNELS-1:0]              cause_set;
  logic        [NUM_CHANNELS-1:0]              crc_done;
  logic        [NUM_CHANNELS-1:0]              crc_match;
  logic        [NUM_CHANNELS-1:0]              pass_error;
  logic        [NUM_CHANNELS-1:0]              pass_ecc_error;
  logic        [NUM_CHANNELS-1:0]              in_verify;
  logic        [NUM_CHANNELS-1:0]              verify_start;
  logic        [NUM_CHANNELS-1:0]              verify_exit;
endinterface

package sched_tb_pkg;
  import sgi_pkg::*;

  `include "sched_model.svh"
  `include "sched_env.svh"

  // Drives the scheduler cycle by cycle and compares it with the model
  class sched_bench;
    virtual sched_if vif;
    sched_model      model;
    iso_env          iso;
    host_env         host;
    sched_inputs     in;
    sched_expect     expected;
    sched_expect     seen;
    int unsigned     errors;
    int unsigned     checks;
    longint unsigned cycle;
    int unsigned     hits[string];
    chan_state_e     last_state   [NUM_CHANNELS];

    function new(virtual sched_if vif);
      this.vif = vif;
      model    = new();
      iso      = new();
      host     = new();
      in       = new();
      expected = new();
      seen     = new();
      for (int c = 0; c < NUM_CHANNELS; c++) last_state[c] = CH_IDLE;
    endfunction

    int trace_channel = -1;

    // Print one channel's inputs and model state
    function void trace(int c);
      $display(
          "cycle %0d T=%0h ch%0d iso=%s wait=%0b/%0b start=%0b abort=%0b ten=%0b per=%0b P=%0d S=%0h/%0h stw=%0b owned=%0b adv=%0b lead=%0h dut_wait=%0b admit=%0b",
          cycle, model.timer, c, in.iso_state[c].name(), model.waiting[c], vif.in_wait[c],
          in.start[c], in.abort[c], in.cfg[c].timed_en, in.cfg[c].periodic, in.cfg[c].period,
          model.start_time[c], vif.start_time[c], in.start_time_write[c], model.timed_job[c],
          model.advanced[c], in.glob.prep_lead, vif.in_wait[c], vif.admit[c]);
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", cycle, text);
      end
    endfunction

    // Present this cycle's inputs
    function void apply();
      vif.glob_cfg     = in.glob;
      vif.budget_write = in.budget_write;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        vif.chan_cfg[c]         = in.cfg[c];
        vif.start_time_write[c] = in.start_time_write[c];
        vif.start[c]            = in.start[c];
        vif.host_abort[c]       = in.abort[c];
        vif.iso_state[c]        = in.iso_state[c];
        vif.drain_enter[c]      = in.drain_enter[c];
        vif.crc_done[c]         = in.crc_done[c];
        vif.crc_match[c]        = in.crc_match[c];
        vif.pass_error[c]       = in.pass_error[c];
        vif.pass_ecc_error[c]   = in.pass_ecc_error[c];
      end
    endfunction

    function void sample ();
      seen.timer    = vif.timer;
      seen.admitted = vif.admitted;
      seen.admit    = vif.admit;
      seen.dispatch = vif.dispatch;
      seen.missed   = vif.missed;
      seen.in_wait  = vif.in_wait;
      seen.timed_clear = vif.timed_clear;
      seen.in_verify    = vif.in_verify;
      seen.verify_start = vif.verify_start;
      seen.verify_exit  = vif.verify_exit;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        seen.start_time[c]   = vif.start_time[c];
        seen.missed_count[c] = vif.missed_count[c];
        seen.end_valid[c]    = vif.end_info[c].valid;
        seen.end_outcome[c]  = vif.end_info[c].outcome;
        seen.end_cause[c]    = vif.end_info[c].cause;
        seen.cause_set[c]    = vif.cause_set[c];
      end
    endfunction

    function void compare_vec(string what, logic [NUM_CHANNELS-1:0] got,
                              bit [NUM_CHANNELS-1:0] want);
      checks++;
      if (got !== want) fail($sformatf("%s %b, expected %b", what, got, want));
    endfunction

    function void compare();
      checks++;
      if (seen.timer !== expected.timer) begin
        fail($sformatf("timer %0h, expected %0h", seen.timer, expected.timer));
      end
      checks++;
      if (seen.admitted !== expected.admitted) begin
        fail($sformatf("admitted %0d, expected %0d", seen.admitted, expected.admitted));
      end
      compare_vec("admit", seen.admit, expected.admit);
      compare_vec("dispatch", seen.dispatch, expected.dispatch);
      compare_vec("missed", seen.missed, expected.missed);
      compare_vec("in_wait", seen.in_wait, expected.in_wait);
      compare_vec("timed_clear", seen.timed_clear, expected.timed_clear);
      compare_vec("end valid", seen.end_valid, expected.end_valid);
      compare_vec("in_verify", seen.in_verify, expected.in_verify);
      compare_vec("verify_start", seen.verify_start, expected.verify_start);
      compare_vec("verify_exit", seen.verify_exit, expected.verify_exit);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        checks += 3;
        if (seen.start_time[c] !== expected.start_time[c]) begin
          fail($sformatf(
               "channel %0d start time %0h, expected %0h",
               c,
               seen.start_time[c],
               expected.start_time[c]
               ));
        end
        if (seen.missed_count[c] !== expected.missed_count[c]) begin
          fail($sformatf(
               "channel %0d missed count %0d, expected %0d",
               c,
               seen.missed_count[c],
               expected.missed_count[c]
               ));
        end
        if (seen.cause_set[c] !== expected.cause_set[c]) begin
          fail($sformatf(
               "channel %0d cause set %h, expected %h", c, seen.cause_set[c], expected.cause_set[c]
               ));
        end
        if (expected.end_valid[c]) begin
          checks++;
          if (seen.end_outcome[c] !== expected.end_outcome[c] ||
              seen.end_cause[c] !== expected.end_cause[c]) begin
            fail($sformatf(
                 "channel %0d end %s/%s, expected %s/%s",
                 c,
                 seen.end_outcome[c].name(),
                 seen.end_cause[c].name(),
                 expected.end_outcome[c].name(),
                 expected.end_cause[c].name()
                 ));
          end
        end
      end
    endfunction

    // Count the cases the test must reach, before the model steps
    function void count_cases();
      int h;
      int waiting;
      h = model.head(in);
      waiting = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model.waiting[c]) waiting++;
      end
      if (h >= 0) begin
        bit head_clear;
        head_clear = !(model.timed_job[h] && model.reached(in, h)) &&
            (int'(in.cfg[h].weight) <= int'(in.glob.budget));
        if (in.abort[h] && model.head_fits(in, h) && !in.budget_write) begin
          hits["abort_meets_admission"]++;
        end
        if (in.budget_write && !in.abort[h] && head_clear && model.head_fits(in, h)) begin
          hits["budget_write_meets_admission"]++;
        end
        if (!in.abort[h] && head_clear && !model.head_fits(in, h)) begin
          hits["head_waits_for_budget"]++;
          for (int c = 0; c < NUM_CHANNELS; c++) begin
            if (c != h && model.waiting[c] && model.head_fits(in, c)) begin
              hits["lighter_job_waits_behind_head"]++;
              break;
            end
          end
        end
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          if (c != h && model.waiting[c] && model.entered[c] < model.entered[h]) begin
            hits["priority_overtakes_age"]++;
            break;
          end
        end
      end
      if (waiting >= 3) hits["three_or_more_waiting"]++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (model.timed_entry_due(in, c)) begin
          if (in.abort[c]) hits["abort_meets_timed_entry"]++;
          else if (in.start[c]) hits["start_meets_timed_entry"]++;
          else if (in.glob.prep_lead[31]) hits["timed_entry_wide_lead"]++;
          else hits["timed_entry"]++;
        end
        if (in.iso_state[c] == CH_ARMED && last_state[c] == CH_PREP && model.timed_job[c] &&
            model.timer == model.time_of(
                in, c
            )) begin
          hits["armed_meets_start_time"]++;
        end
        if (in.iso_state[c] == CH_ARMED) begin
          if (!model.timed_job[c]) hits["dispatch_queued"]++;
          else if (model.timer == model.time_of(in, c)) hits["dispatch_timed"]++;
        end
        if (in.start_time_write[c]) hits["start_time_write"]++;
        if (c == 0 && model.timer[31:0] == '0 && model.timer[63:32] != '0)
          hits["timer_low_carry"]++;
        if (model.catching_up(in, c)) hits["catch_up_step"]++;
        if (model.verifying[c]) begin
          int exits;
          exits = int'(in.abort[c]) + int'(model.timed_job[c] && model.reached(in, c)) +
              int'(in.pass_error[c]) + int'(in.pass_ecc_error[c]) + int'(model.mismatch[c]);
          if (exits >= 2) hits["verify_exits_together"]++;
          if (in.pass_ecc_error[c]) begin
            if (in.abort[c]) hits["verify_ecc_meets_abort"]++;
            else if (model.timed_job[c] && model.reached(in, c)) hits["verify_ecc_meets_miss"]++;
            else if (in.pass_error[c]) hits["verify_ecc_meets_bus_error"]++;
            else if (model.mismatch[c]) hits["verify_ecc_meets_crc_error"]++;
          end
          if (exits >= 1 && in.crc_done[c] && in.crc_match[c]) hits["verify_exit_meets_match"]++;
          if (in.crc_done[c] && in.crc_match[c] && exits == 0) begin
            if (!model.timed_job[c]) hits["verify_match_queued"]++;
            else if (model.lead_reached(in, c)) hits["verify_match_timed_at_lead"]++;
            else hits["verify_match_timed_early"]++;
          end
          if (model.verified[c] && model.timed_job[c] && exits == 0 &&
              !model.lead_reached(in, c)) begin
            hits["verify_timed_stay"]++;
          end
          if (model.verified[c] && model.timed_job[c] && exits == 0 &&
              model.lead_reached(in, c)) begin
            hits["verify_timed_stay_ends"]++;
          end
        end
        if (model.timed_entry_due(in, c) && in.cfg[c].crc_en && !in.abort[c] && !in.start[c]) begin
          bit [33:0] low_sum;
          bit [TIMER_W-1:0] start;
          start = model.time_of(in, c);
          low_sum = 34'(model.timer[31:0]) + 34'(in.glob.prep_lead) + 34'(in.cfg[c].verify_lead) +
              (34'd1 << 32) - 34'(start[31:0]);
          if (low_sum[33:32] == 2'd3) hits["verify_entry_two_carries"]++;
          if (in.cfg[c].verify_lead[31]) hits["verify_entry_wide_lead"]++;
          else if (in.cfg[c].periodic) hits["verify_entry_periodic"]++;
          else hits["verify_entry_timed"]++;
        end
        if (in.start[c] && in.cfg[c].crc_en) hits["verify_entry_queued"]++;
        if (model.timed_job[c] && model.timed_periodic[c]) begin
          if (host.ctrl_write[c] && !host.ctrl_data[c][3]) hits["periodic_cleared_in_occurrence"]++;
          if (in.abort[c] && (in.iso_state[c] == CH_PREP || in.iso_state[c] == CH_ARMED)) begin
            hits["abort_ends_in_drain"]++;
          end
        end
        if (model.timed_job[c] && !model.timed_periodic[c] && host.ctrl_write[c] &&
            host.ctrl_data[c][3]) begin
          hits["periodic_set_in_occurrence"]++;
        end
        last_state[c] = in.iso_state[c];
      end
    endfunction

    function bit model_was_verifying(int c);
      return expected.in_verify[c];
    endfunction

    // Count what the model expects this cycle
    function void count_results();
      int admits;
      int entries;
      admits = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (expected.admit[c]) begin
          hits["admit"]++;
          if (in.drain_enter != '0) hits["admit_with_release"]++;
        end
        if (expected.missed[c]) hits["missed_before_run"]++;
        if (expected.end_valid[c]) begin
          string name;
          string from;
          if (model_was_verifying(c)) from = "verify";
          else from = "wait";
          name = $sformatf("%s_exit_%s", from, expected.end_cause[c].name());
          hits[name]++;
        end
        if (expected.cause_set[c] != '0) hits["start_missed_busy"]++;
        if (expected.timed_clear[c]) hits["timed_clear"]++;
      end
      entries = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (!expected.in_wait[c] && model.waiting[c]) entries++;
      end
      if (entries >= 2) hits["same_cycle_entries"]++;
    endfunction

    task automatic reset_all(int unsigned cycles);
      vif.rst_n = 1'b0;
      model.reset();
      iso.reset();
      host.reset();
      for (int c = 0; c < NUM_CHANNELS; c++) last_state[c] = CH_IDLE;
      repeat (cycles) begin
        @(negedge vif.clk);
        in.glob = host.glob;
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          in.cfg[c]              = host.cfg[c];
          in.start[c]            = 0;
          in.abort[c]            = 0;
          in.start_time_write[c] = 0;
          in.iso_state[c]        = CH_IDLE;
          in.drain_enter[c]      = 0;
          in.crc_done[c]         = 0;
          in.crc_match[c]        = 0;
          in.pass_error[c]       = 0;
          in.pass_ecc_error[c]   = 0;
        end
        in.budget_write = 0;
        apply();
      end

      // Leave reset just after an edge, as the reset synchronizer does
      @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
    endtask

    task automatic run_phase(sched_profile profile);
      int unsigned start_errors;
      start_errors = errors;
      iso.profile  = profile;
      host.profile = profile;
      if (profile.wide_lead) host.glob.prep_lead = profile.wide_lead_value;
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
        if (trace_channel >= 0) trace(trace_channel);
        for (int c = 0; c < NUM_CHANNELS; c++) idle_now[c] = model.is_idle(in, c);
        count_cases();
        model.step(in, expected);
        compare();
        count_results();
        host.update(in, seen, idle_now, model.timer - 1);
        iso.update(in, seen, model);
        cycle++;
      end
      $display("[%0t] phase %s done, %0d errors", $time, profile.name, errors - start_errors);
      if (profile.reset_at_end) begin
        $display("[%0t] reset in mid-traffic", $time);
        reset_all($urandom_range(4, 1));
      end
    endtask
  endclass

endpackage

module tb_sgi_sched;
  import sgi_pkg::*;
  import sched_tb_pkg::*;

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

  // Deposit a timer value into the design's timer flops
  task automatic set_timer(bit [TIMER_W-1:0] value);
    dut.timer_lo_q     = value[31:0];
    dut.timer_hi_q     = value[63:32];
    dut.timer_hi_inc_q = {1'b0, value[63:32]} + 33'd1;
    dut.timer_hi_inc2_q = {2'b0, value[63:32]} + 34'd2;
    dut.next_lo_q      = value[31:0] + 32'd1;
    dut.lo_wrap_q      = (value[31:0] == '1);
  endtask

  bit ecc_focus = $test$plusargs("ECC");

  function automatic sched_profile make_profile(string name, int unsigned cycles);
    sched_profile p;
    p                         = new();
    p.name                    = name;
    p.cycles                  = cycles;
    p.start_percent           = 20;
    p.abort_permille          = 2;
    p.timed_percent           = 0;
    p.periodic_percent        = 0;
    p.period_max              = 0;
    p.lead_max                = 20;
    p.offset_max              = 100;
    p.weight_max              = 40;
    p.budget_min              = 40;
    p.budget_max              = 160;
    p.budget_write_permille   = 5;
    p.prep_max                = 12;
    p.run_max                 = 40;
    p.drain_max               = 6;
    p.internal_abort_permille = 0;
    p.priority_max            = 3;
    p.wide_lead               = 0;
    p.reset_at_end            = 0;
    p.crc_percent             = 0;
    p.verify_lead_max         = 0;
    p.wide_verify_lead        = 0;
    p.wide_lead_value         = 32'hFFFF_FF00;
    p.pass_percent            = 10;
    p.match_percent           = 75;
    p.pass_error_percent      = 10;
    p.pass_ecc_percent        = ecc_focus ? 30 : 5;
    p.ctrl_write_permille     = 0;
    return p;
  endfunction

  initial begin
    sched_bench   bench;
    sched_profile profile;
    string        required[$];
    bit           missing;

    bench = new(vif);
    void'($value$plusargs("trace=%d", bench.trace_channel));
    $display("[%0t] scheduler test, %0d channels", $time, NUM_CHANNELS);
    bench.reset_all(3);

    // Queued jobs only, with priorities and budget
    profile = make_profile("queued", 4000);
    bench.run_phase(profile);

    // Timed one-shot and periodic jobs
    profile                  = make_profile("timed", 6000);
    profile.start_percent    = 5;
    profile.timed_percent    = 80;
    profile.periodic_percent = 60;
    profile.period_max       = 80;
    profile.lead_max         = 30;
    profile.offset_max       = 150;
    profile.run_max          = 90;
    profile.reset_at_end     = 1;
    bench.run_phase(profile);

    // Aborts, budget writes and channel-side aborts everywhere
    profile                         = make_profile("aborts", 6000);
    profile.abort_permille          = 15;
    profile.timed_percent           = 50;
    profile.periodic_percent        = 50;
    profile.period_max              = 60;
    profile.budget_write_permille   = 30;
    profile.internal_abort_permille = 10;
    bench.run_phase(profile);

    // Heavy jobs against a small budget, so heads wait and drop
    profile                  = make_profile("heavy", 5000);
    profile.weight_max       = 255;
    profile.budget_min       = 60;
    profile.budget_max       = 300;
    profile.start_percent    = 40;
    profile.timed_percent    = 20;
    profile.periodic_percent = 30;
    profile.period_max       = 100;
    profile.reset_at_end     = 1;
    bench.run_phase(profile);

    // Short periods behind long jobs: catch-up and busy occurrences
    profile                  = make_profile("catch_up", 5000);
    profile.start_percent    = 5;
    profile.timed_percent    = 90;
    profile.periodic_percent = 90;
    profile.period_max       = 12;
    profile.offset_max       = 40;
    profile.run_max          = 200;
    profile.drain_max        = 20;
    bench.run_phase(profile);

    // PREP_LEAD near 2^32 and start times above 2^32
    profile                  = make_profile("wide_lead", 4000);
    profile.start_percent    = 5;
    profile.timed_percent    = 80;
    profile.periodic_percent = 50;
    profile.period_max       = 80;
    profile.lead_max         = 300;
    profile.offset_max       = 200;
    profile.wide_lead        = 1;
    profile.abort_permille   = 5;
    profile.reset_at_end     = 1;
    bench.run_phase(profile);

    // Carry out of the timer's low half in the middle of timed traffic
    @(negedge clk);
    set_timer(64'h0000_0000_FFFF_F800);
    bench.model.timer        = 64'h0000_0000_FFFF_F801;
    profile                  = make_profile("timer_carry", 4000);
    profile.start_percent    = 10;
    profile.timed_percent    = 80;
    profile.periodic_percent = 60;
    profile.period_max       = 90;
    profile.offset_max       = 300;
    bench.run_phase(profile);

    // Program checks ahead of queued jobs
    profile                  = make_profile("verify_queued", 5000);
    profile.crc_percent      = 70;
    profile.start_percent    = 40;
    profile.timed_percent    = 10;
    profile.abort_permille   = 8;
    bench.run_phase(profile);

    // Program checks of timed and periodic jobs, with stays after a match
    profile                  = make_profile("verify_timed", 8000);
    profile.crc_percent      = 80;
    profile.start_percent    = 5;
    profile.timed_percent    = 85;
    profile.periodic_percent = 60;
    profile.period_max       = 150;
    profile.lead_max         = 20;
    profile.verify_lead_max  = 60;
    profile.offset_max       = 200;
    profile.run_max          = 60;
    profile.pass_percent     = 6;
    profile.reset_at_end     = 1;
    bench.run_phase(profile);

    // Short periods and slow passes, so occurrences are missed in VERIFY
    profile                  = make_profile("verify_catch_up", 5000);
    profile.crc_percent      = 90;
    profile.start_percent    = 5;
    profile.timed_percent    = 90;
    profile.periodic_percent = 90;
    profile.period_max       = 30;
    profile.verify_lead_max  = 20;
    profile.offset_max       = 60;
    profile.pass_percent     = 3;
    profile.abort_permille   = 6;
    bench.run_phase(profile);

    // PREP_LEAD and VERIFY_LEAD near 2^32, start times above 2^32
    profile                  = make_profile("verify_wide_lead", 5000);
    profile.crc_percent      = 80;
    profile.start_percent    = 5;
    profile.timed_percent    = 80;
    profile.periodic_percent = 50;
    profile.period_max       = 80;
    profile.lead_max         = 300;
    profile.verify_lead_max  = 300;
    profile.offset_max       = 200;
    profile.wide_lead        = 1;
    profile.wide_verify_lead = 1;
    profile.abort_permille   = 5;
    bench.run_phase(profile);

    // Both leads just short of 2^32 and start times 2^33 ahead, so the low
    // sum carries twice into the high half
    profile                  = make_profile("verify_two_carries", 4000);
    profile.crc_percent      = 100;
    profile.start_percent    = 2;
    profile.timed_percent    = 90;
    profile.periodic_percent = 30;
    profile.period_max       = 40;
    profile.lead_max         = 10;
    profile.verify_lead_max  = 10;
    profile.offset_max       = 10;
    profile.wide_lead        = 1;
    profile.wide_lead_value  = 32'hFFFF_FFF0;
    profile.wide_verify_lead = 1;
    bench.run_phase(profile);

    // CTRL writes while timed occurrences run, aborts among them
    profile                     = make_profile("ctrl_writes", 8000);
    profile.start_percent       = 5;
    profile.abort_permille      = 8;
    profile.timed_percent       = 90;
    profile.periodic_percent    = 80;
    profile.period_max          = 120;
    profile.lead_max            = 30;
    profile.offset_max          = 150;
    profile.prep_max            = 30;
    profile.run_max             = 60;
    profile.crc_percent         = 30;
    profile.verify_lead_max     = 40;
    profile.pass_percent        = 6;
    profile.ctrl_write_permille = 8;
    bench.host.glob.prep_lead   = 32'd20;
    bench.run_phase(profile);

    // Report
    required = '{
        "admit",
        "admit_with_release",
        "dispatch_timed",
        "dispatch_queued",
        "missed_before_run",
        "wait_exit_CAUSE_HOST_ABORT",
        "wait_exit_CAUSE_START_MISSED",
        "wait_exit_CAUSE_WEIGHT_ERROR",
        "start_missed_busy",
        "timed_clear",
        "abort_meets_admission",
        "budget_write_meets_admission",
        "abort_meets_timed_entry",
        "start_meets_timed_entry",
        "armed_meets_start_time",
        "head_waits_for_budget",
        "same_cycle_entries",
        "timed_entry",
        "timed_entry_wide_lead",
        "start_time_write",
        "catch_up_step",
        "timer_low_carry",
        "verify_entry_queued",
        "verify_entry_timed",
        "verify_entry_periodic",
        "verify_entry_wide_lead",
        "verify_entry_two_carries",
        "verify_match_queued",
        "verify_match_timed_early",
        "verify_match_timed_at_lead",
        "verify_timed_stay",
        "verify_timed_stay_ends",
        "verify_exit_CAUSE_HOST_ABORT",
        "verify_exit_CAUSE_START_MISSED",
        "verify_exit_CAUSE_BUS_ERROR",
        "verify_exit_CAUSE_CRC_ERROR",
        "verify_exit_CAUSE_ECC_ERROR",
        "verify_ecc_meets_abort",
        "verify_ecc_meets_miss",
        "verify_ecc_meets_bus_error",
        "verify_ecc_meets_crc_error",
        "verify_exits_together",
        "verify_exit_meets_match",
        "periodic_cleared_in_occurrence",
        "periodic_set_in_occurrence",
        "abort_ends_in_drain"
    };
    if (NUM_CHANNELS > 2) begin
      required.push_back("lighter_job_waits_behind_head");
      required.push_back("priority_overtakes_age");
      required.push_back("three_or_more_waiting");
    end
    missing = 0;
    foreach (bench.hits[name]) begin
      $display("  %-32s %0d", name, bench.hits[name]);
    end
    foreach (required[i]) begin
      if (!bench.hits.exists(required[i])) begin
        $error("case never reached: %s", required[i]);
        missing = 1;
      end
    end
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
    repeat (100000) @(posedge clk);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
