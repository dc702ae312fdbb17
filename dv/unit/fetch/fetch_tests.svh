// Tests of the fetch path

class fetch_test;
  fetch_env    env;
  int unsigned need_lines = 1;
  int unsigned need_fill_dones = 1;
  int unsigned need_stale_ars;
  int unsigned need_stale_beats;
  int unsigned need_stale_errors;
  int unsigned need_error_pulses;
  int unsigned need_page_splits;
  int unsigned need_bank_run;

  function new(fetch_env env);
    this.env = env;
  endfunction

  virtual task body();
  endtask

  // Run a task on several channels at once and wait for all of them
  task on_channels(int unsigned first, int unsigned count, int unsigned jobs, int unsigned len_min,
                   int unsigned len_max, int unsigned page_min = 0,
                   int unsigned page_max = PAGE_LINES - 1, int unsigned word_min = 0);
    int unsigned finished;
    if (count > NUM_CHANNELS) count = NUM_CHANNELS;
    finished = 0;
    for (int unsigned i = 0; i < count; i++) begin
      automatic int c = int'((first + i) % NUM_CHANNELS);
      fork
        begin
          env.run_jobs(c, jobs, len_min, len_max, page_min, page_max, word_min);
          finished++;
        end
      join_none
    end
    while (finished < count) env.wait_cycles(1);
  endtask

  // Wait until the memory has taken some bursts of the job, or its fill is done
  task wait_bursts(fetch_job job, int unsigned count, int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while ((job.bursts.size() < count) && !job.fill_done_seen && !job.flushed
           && (waited < limit)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (job.bursts.size() == 0) env.check.fail($sformatf("%s took no burst", job.name()));
  endtask

  // Start, fill and run one job to its end on a channel
  task run_one(int c, fetch_job job);
    env.start_job(c, job);
    run_one_started(c, job);
  endtask

  task run_one_started(int c, fetch_job job);
    env.wait_fill(job);
    if (!job.flushed) env.run(c);
    env.wait_delivered(job);
    if (!job.flushed) env.flush(c);
  endtask

  function bit require(string what, int unsigned seen, int unsigned need);
    if (seen < need) begin
      $error("check did not run: %s seen %0d times, need %0d", what, seen, need);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pass only if nothing failed and every check of the test ran
  function bit passed();
    bit ok;
    ok = (env.check.errors == 0);
    ok &= require("program line", env.check.lines, need_lines);
    ok &= require("first fill", env.check.fill_dones, need_fill_dones);
    ok &= require("stale AR", env.check.stale_ars, need_stale_ars);
    ok &= require("stale beat", env.check.stale_beats, need_stale_beats);
    ok &= require("stale error response", env.check.stale_errors, need_stale_errors);
    ok &= require("bus error", env.check.error_pulses, need_error_pulses);
    ok &= require("4 KB split", env.check.page_splits, need_page_splits);
    ok &= require("bank write run", env.check.bank_run_max, need_bank_run);
    return ok;
  endfunction
endclass

// Programs that start at any word of any line
class test_unaligned_start extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    on_channels(0, 4, 5, 1, 400, 0, PAGE_LINES - 1, 1);
  endtask
endclass

// Short programs that end inside a burst, and empty ones
class test_end_mid_burst extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    on_channels(0, 8, 8, 0, 90);
  endtask
endclass

// Programs that start near a 4 KB boundary and cross several
class test_page_split extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_page_splits = 4;
  endfunction

  virtual task body();
    on_channels(0, 4, (NUM_CHANNELS < 4) ? 8 : 4, 200, 2400, PAGE_LINES - 40, PAGE_LINES - 1);
  endtask
endclass

// Every channel at once, with some aborts
class test_all_channels extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.knobs.abort_percent = 15;
    on_channels(0, NUM_CHANNELS, 3, 1, 1200);
  endtask
endclass

// Abort while the channel's AR waits for ARREADY, then restart
class test_flush_pending_ar extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_stale_ars   = 4;
    need_stale_beats = 4;
  endfunction

  virtual task body();
    fetch_job old_job;
    fetch_job new_job;
    for (int round = 0; round < 6; round++) begin
      automatic int c = round % NUM_CHANNELS;
      env.knobs.ar_block = 1'b1;
      old_job = env.new_job(200, 800);
      env.start_job(c, old_job);
      while (!(env.vif.arvalid && (env.vif.araddr[AXI_ADDR_W-1:LINE_OFF_W] == old_job.first_line))) begin
        env.wait_cycles(1);
      end
      env.wait_cycles($urandom_range(4));
      env.flush(c);
      env.wait_cycles($urandom_range(2));
      new_job = env.new_job(100, 600);
      env.start_job(c, new_job);
      env.wait_cycles($urandom_range(40));
      env.knobs.ar_block = 1'b0;
      run_one(c, new_job);
      env.wait_cycles($urandom_range(20));
    end
  endtask
endclass

// Abort with many bursts in flight, then restart at once
class test_flush_in_flight extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_stale_beats = 16;
  endfunction

  virtual task body();
    int unsigned finished;
    int unsigned count;
    env.knobs.lat_min = 200;
    env.knobs.lat_max = 300;
    count    = (NUM_CHANNELS < 8) ? NUM_CHANNELS : 8;
    finished = 0;
    for (int i = 0; i < count; i++) begin
      automatic int c = i;
      fork
        begin
          fetch_job old_job;
          fetch_job new_job;
          repeat (3) begin
            old_job = env.new_job(400, 1600);
            env.start_job(c, old_job);
            wait_bursts(old_job, 1 + $urandom_range(3));
            env.wait_cycles($urandom_range(20));
            if ($urandom_range(1) && !old_job.flushed) begin
              env.run(c);
              env.wait_cycles($urandom_range(200));
            end
            new_job = env.new_job(40, 400);
            if (old_job.flushed) begin
              run_one(c, new_job);
            end else if ($urandom_range(1)) begin
              env.cmd_flush[c] = 1'b1;
              env.start_job(c, new_job);
              run_one_started(c, new_job);
            end else begin
              env.flush(c);
              run_one(c, new_job);
            end
          end
          finished++;
        end
      join_none
    end
    while (finished < count) env.wait_cycles(1);
  endtask
endclass

// Restart while the old job's bursts are still to come
class test_restart_stale extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_stale_beats = 8;
  endfunction

  virtual task body();
    fetch_job old_job;
    fetch_job new_job;
    for (int round = 0; round < 8; round++) begin
      automatic int c = round % NUM_CHANNELS;
      old_job             = env.new_job(300, 1200);
      old_job.hold_bursts = 1'b1;
      env.start_job(c, old_job);
      wait_bursts(old_job, 2);
      env.wait_cycles($urandom_range(10));

      // Exit and start in one cycle, or a few cycles apart
      new_job = env.new_job(60, 600);
      env.cmd_flush[c] = 1'b1;
      if ($urandom_range(1)) env.wait_cycles(1 + $urandom_range(3));
      env.start_job(c, new_job);
      env.wait_cycles(20 + $urandom_range(60));
      if (new_job.bursts.size() != 0)
        env.check.fail("new job fetched before the old bursts returned");

      // Let the stale bursts return, interleaved, then run the new job
      old_job.hold_bursts = 1'b0;
      foreach (old_job.bursts[i]) begin
        old_job.bursts[i].hold        = 1'b0;
        old_job.bursts[i].ready_cycle = env.cycle + longint'($urandom_range(30));
      end
      run_one_started(c, new_job);
    end
  endtask
endclass

// RLAST of a burst on, before and after the cycle of the job's exit, in
// some rounds with an error response on that last beat
class test_rlast_flush_edge extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_stale_beats  = 4;
    need_stale_errors = 2;
    need_error_pulses = 2;
  endfunction

  virtual task body();
    fetch_job   old_job;
    fetch_job   new_job;
    fetch_burst burst;
    longint     last_cycle;
    for (int round = 0; round < 48; round++) begin
      automatic int c = round % NUM_CHANNELS;
      automatic int offset = (round % 8) - 3;
      old_job              = env.new_job(64, 800);
      old_job.hold_last    = 1'b1;
      old_job.force_errors = (round >= 24) ? 1 : 0;
      old_job.error_last   = 1'b1;
      env.start_job(c, old_job);
      wait_bursts(old_job, 1);
      burst = old_job.bursts[0];
      while (burst.beat < burst.len - 1) env.wait_cycles(1);

      // RLAST goes on the bus in cycle last_cycle, the exit in last_cycle + offset
      last_cycle         = env.cycle + 6;
      burst.last_release = last_cycle;
      burst.hold_last    = 1'b0;
      env.mem.urgent     = burst;
      while (env.cycle < last_cycle + offset - 1) env.wait_cycles(1);
      if ($urandom_range(1)) begin
        env.cmd_flush[c] = 1'b1;
        env.wait_cycles(1);
      end else begin
        new_job = env.new_job(20, 300);
        env.cmd_flush[c] = 1'b1;
        env.start_job(c, new_job);
        run_one_started(c, new_job);
        continue;
      end
      new_job = env.new_job(20, 300);
      env.wait_cycles($urandom_range(3));
      run_one(c, new_job);
    end
  endtask
endclass

// A stale error response after a restart, and a live one
class test_stale_error extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_stale_errors = 4;
    need_error_pulses = 4;
  endfunction

  virtual task body();
    fetch_job old_job;
    fetch_job new_job;
    fetch_job bad_job;
    for (int round = 0; round < 6; round++) begin
      automatic int c = round % NUM_CHANNELS;

      // The old job's error burst returns only after the new job started
      old_job              = env.new_job(200, 800);
      old_job.hold_bursts  = 1'b1;
      old_job.force_errors = 1;
      env.start_job(c, old_job);
      wait_bursts(old_job, 1 + $urandom_range(1));
      env.flush(c);
      new_job = env.new_job(40, 400);
      env.wait_cycles($urandom_range(3));
      env.start_job(c, new_job);
      env.wait_cycles(20);
      old_job.hold_bursts = 1'b0;
      foreach (old_job.bursts[i]) begin
        old_job.bursts[i].hold        = 1'b0;
        old_job.bursts[i].ready_cycle = env.cycle + longint'($urandom_range(10));
      end
      env.wait_fill(new_job);
      if (!new_job.flushed) env.run(c);
      env.wait_delivered(new_job);
      if (new_job.bus_error_seen) env.check.fail("stale error aborted the new job");
      if (!new_job.flushed) env.flush(c);

      // Errors on the job's own bursts are reported once and abort it
      bad_job              = env.new_job(200, 800);
      bad_job.force_errors = 1 + $urandom_range(2);
      bad_job.abort_late   = 1'b1;
      env.start_job(c, bad_job);
      env.wait_fill(bad_job);
      if (!bad_job.flushed) env.run(c);
      env.wait_delivered(bad_job);
      if (!bad_job.bus_error_seen) env.check.fail($sformatf("%s saw no bus error", bad_job.name()));
      if (!bad_job.flushed) env.flush(c);
      env.wait_cycles($urandom_range(10));
    end
  endtask
endclass

// Running channels keep their rate while neighbours fill in lockstep
class test_bank_runs extends fetch_test;
  function new(fetch_env env);
    super.new(env);
    need_bank_run = 4;
  endfunction

  virtual task body();
    fetch_job    runner[4];
    int unsigned finished;
    env.knobs.lockstep     = 1'b1;
    env.knobs.rgap_percent = 0;
    env.knobs.lat_min      = 150;
    env.knobs.lat_max      = 150;
    for (int c = 0; c < 4; c++) begin
      env.consumer[c].fixed_period = 16;
      runner[c] = env.new_job(5600, 5600, 0, 0, 0, 0);
      env.start_job(c, runner[c]);
    end
    for (int c = 0; c < 4; c++) begin
      env.wait_fill(runner[c]);
      env.run(c);
    end
    env.wait_cycles(1000);

    // Neighbours start their fills at staggered times, again and again, and
    // take half the target rate in RUN so that the bus stays below saturation
    finished = 0;
    for (int c = 4; c < NUM_CHANNELS; c++) env.consumer[c].fixed_period = 32;
    for (int c = 4; c < NUM_CHANNELS; c++) begin
      automatic int channel = c;
      fork
        begin
          env.wait_cycles($urandom_range(300));
          env.run_jobs(channel, 4, 256, 2000, 0, 0, 0);
          finished++;
        end
      join_none
    end
    while (finished < NUM_CHANNELS - 4) env.wait_cycles(1);
    for (int c = 0; c < 4; c++) begin
      env.wait_delivered(runner[c]);
      env.flush(c);
    end
  endtask
endclass

// Eight channels take a line every 16 cycles at a read latency of up to 300
class test_delivery extends fetch_test;
  int unsigned lat_min;

  function new(fetch_env env, int unsigned lat_min);
    super.new(env);
    this.lat_min = lat_min;
  endfunction

  virtual task body();
    localparam int unsigned CHANNELS = 8;
    localparam int unsigned PERIOD = 16;
    localparam int unsigned WINDOW = 20000;
    fetch_job    job          [CHANNELS];
    longint      window_start;
    int unsigned window_lines [CHANNELS];
    env.knobs.lat_min      = lat_min;
    env.knobs.lat_max      = 300;
    env.knobs.rgap_percent = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      env.consumer[c].fixed_period = PERIOD;
      job[c] = env.new_job((WINDOW / PERIOD + 400) * 4, (WINDOW / PERIOD + 400) * 4);
      env.start_job(c, job[c]);
    end
    for (int c = 0; c < CHANNELS; c++) begin
      env.wait_fill(job[c]);
      env.run(c);
    end

    // Measure the lines delivered over the window once every channel runs
    window_start = env.cycle;
    foreach (job[c]) window_lines[c] = job[c].delivered;
    env.wait_cycles(WINDOW);
    foreach (job[c]) begin
      window_lines[c] = job[c].delivered - window_lines[c];
      $display("channel %0d: %0d lines in %0d cycles, %0.1f%% of one line per %0d cycles", c,
               window_lines[c], WINDOW, 100.0 * window_lines[c] * PERIOD / WINDOW, PERIOD);
      if (window_lines[c] * PERIOD * 100 < WINDOW * 95) begin
        env.check.fail($sformatf("channel %0d below 95%% of its rate", c));
      end
    end
    for (int c = 0; c < CHANNELS; c++) begin
      env.wait_delivered(job[c]);
      env.flush(c);
    end
  endtask
endclass

// Reset in mid-traffic, and a job started in the first cycle after it
class test_reset extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    fetch_job    job[NUM_CHANNELS];
    int unsigned finished;
    for (int round = 0; round < 3; round++) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        job[c] = env.new_job(100, 1500);
        env.cmd_job[c] = job[c];
        env.cmd_start[c] = 1'b1;
      end
      env.wait_cycles(1);
      for (int c = 0; c < NUM_CHANNELS; c++) env.cmd_run[c] = 1'b1;
      env.wait_cycles(200 + $urandom_range(800));

      // Reset with reads in flight
      env.vif.rst_ni = 1'b0;
      env.wait_cycles(1 + $urandom_range(6));
      env.vif.rst_ni = 1'b1;
      foreach (job[c]) begin
        if (!job[c].dead) env.check.fail($sformatf("%s survived the reset", job[c].name()));
      end

      // Start new jobs in the first cycle out of reset
      finished = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic int channel = c;
        job[c] = env.new_job(1, 600);
        env.cmd_job[c] = job[c];
        env.cmd_start[c] = 1'b1;
      end
      env.wait_cycles(1);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        automatic int       channel = c;
        automatic fetch_job started = job[c];
        fork
          begin
            env.wait_fill(started);
            if (!started.flushed) env.run(channel);
            env.wait_delivered(started);
            if (!started.flushed) env.flush(channel);
            finished++;
          end
        join_none
      end
      while (finished < NUM_CHANNELS) env.wait_cycles(1);
    end
  endtask
endclass

// Everything at random: latencies, gaps, errors and aborts
class test_random extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    env.knobs.lat_min         = 20;
    env.knobs.lat_max         = 300;
    env.knobs.rgap_percent    = 30;
    env.knobs.arready_percent = 60;
    env.knobs.error_permille  = 15;
    env.knobs.abort_percent   = 20;
    env.knobs.ready_percent   = 50;
    on_channels(0, NUM_CHANNELS, 4, 0, 1500);
  endtask
endclass
