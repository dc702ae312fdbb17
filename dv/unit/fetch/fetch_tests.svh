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

  // Bursts that the memory holds back
  function int unsigned held_bursts();
    int unsigned count;
    count = 0;
    foreach (env.mem.active[i]) begin
      if (env.mem.active[i].hold) count++;
    end
    return count;
  endfunction

  // Let a burst return from a cycle on
  function void release_burst(fetch_burst burst, longint cycle);
    burst.hold        = 1'b0;
    burst.ready_cycle = cycle;
  endfunction

  // Fill count slots with held bursts of channels in RUN, from channel first
  // on. Each channel makes its first fill, which also refills the line
  // buffer's share of the ring, then takes every line, and the memory holds
  // the bursts that refill it.
  task hold_slots(int unsigned first, int unsigned count, ref fetch_job holders[$]);
    fetch_job    job;
    int unsigned fill_lines;
    int unsigned left;
    int unsigned bursts;
    int unsigned waited;
    int unsigned c;
    fill_lines = (RING_LINES + BUFFER_LINES) / MAX_BURST_BEATS * MAX_BURST_BEATS;
    left       = count;
    c          = first;
    while (left != 0) begin
      bursts = (left < RING_LINES / MAX_BURST_BEATS) ? left : RING_LINES / MAX_BURST_BEATS;
      job = env.new_job((fill_lines + bursts * MAX_BURST_BEATS) * 4,
                        (fill_lines + bursts * MAX_BURST_BEATS) * 4, 0, 0, 0, 0);
      env.start_job(c, job);
      holders.push_back(job);
      left -= bursts;
      c++;
    end
    foreach (holders[i]) begin
      env.wait_fill(holders[i]);
      holders[i].hold_bursts = 1'b1;
      env.run(holders[i].channel);
      env.consumer[holders[i].channel].pace(0, 0, -1);
    end
    waited = 0;
    while ((held_bursts() < count) && (waited < 20000)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (held_bursts() != count) begin
      env.check.fail($sformatf("%0d bursts held, %0d wanted", held_bursts(), count));
    end
    $display("cycle %0d: %0d slots held by %0d channels in RUN", env.cycle, count, holders.size());
  endtask

  // Hold count IDs of the reserve with the bursts of a first fill, which
  // stays in PREP
  task automatic hold_reserve(int c, int unsigned count, ref fetch_job job);
    int unsigned waited;
    job = null;
    if (count == 0) return;
    job = env.new_job(count * MAX_BURST_BEATS * 4, count * MAX_BURST_BEATS * 4, 0, 0, 0, 0);
    job.hold_bursts = 1'b1;
    env.start_job(c, job);
    waited = 0;
    while ((job.bursts.size() < count) && (waited < 20000)) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(2);
    if (job.bursts.size() != count) begin
      env.check.fail($sformatf("%s holds %0d reserved IDs, %0d wanted", job.name(),
                     job.bursts.size(), count));
    end
  endtask

  task automatic finish_reserve(fetch_job job);
    if (job == null) return;
    job.hold_bursts = 1'b0;
    foreach (job.bursts[b]) begin
      if (job.bursts[b].hold) release_burst(job.bursts[b], env.cycle + longint'($urandom_range(20)));
    end
    run_one_started(job.channel, job);
  endtask

  // Let the held bursts return, deliver every line and end the jobs
  task finish_holders(fetch_job holders[$]);
    foreach (holders[i]) begin
      holders[i].hold_bursts = 1'b0;
      foreach (holders[i].bursts[b]) begin
        if (holders[i].bursts[b].hold) begin
          release_burst(holders[i].bursts[b], env.cycle + longint'($urandom_range(20)));
        end
      end
    end
    foreach (holders[i]) begin
      env.wait_delivered(holders[i]);
      if (!holders[i].flushed) env.flush(holders[i].channel);
    end
  endtask

  // Long jobs in RUN on count channels from first on, whose consumers take
  // every line offered, so that they always ask for more bursts
  task start_runners(int unsigned first, int unsigned count, ref fetch_job runners[$]);
    fetch_job job;
    env.knobs.ready_percent = 100;
    for (int unsigned i = 0; i < count; i++) begin
      job = env.new_job(RING_LINES * 1024, RING_LINES * 1024, 0, PAGE_LINES - 1, 0, 3);
      env.start_job(int'(first + i), job);
      runners.push_back(job);
    end
    foreach (runners[i]) begin
      env.wait_fill(runners[i]);
      env.run(runners[i].channel);
    end
  endtask

  task stop_runners(ref fetch_job runners[$]);
    foreach (runners[i]) begin
      if (!runners[i].flushed) env.flush(runners[i].channel);
    end
    runners.delete();
  endtask

  // Wait until a pass has handed over every line, or has ended
  task wait_pass(fetch_job job, int unsigned limit = 200000);
    int unsigned waited;
    waited = 0;
    while (!job.flushed && (job.delivered < job.nlines) && (waited < limit)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!job.flushed && (job.delivered < job.nlines)) begin
      env.check.fail($sformatf("pass of %s stopped at %0d lines", job.name(), job.delivered));
    end
  endtask

  function bit require(string what, int unsigned seen, int unsigned need);
    if (seen < need) begin
      $error("check did not run: %s seen %0d times, need %0d", what, seen, need);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Pass only if nothing failed and every check of the test ran
  virtual function bit passed();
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
    env.knobs.decode_wait_percent = 30;
    on_channels(0, NUM_CHANNELS, 4, 0, 1500);
  endtask
endclass

// Sixteen bursts of several channels written back to back into one bank,
// the worst run of the line buffer sizing. Channel 0 takes a line every 16
// cycles throughout. In each run every channel asks that bank for a line in
// the same cycle, and channel 0 was the last to read the bank before, so
// the bank's round robin serves it last. RUN holds only the IDs below the
// reserve, so the last FILL_SLOTS channels add one first fill burst each.
class test_worst_bank_run extends fetch_test;
  localparam int unsigned PERIOD = 16;
  localparam int unsigned WAVES = 8;
  localparam int unsigned LIMIT = 20000;

  function new(fetch_env env);
    super.new(env);
    need_bank_run = NUM_SLOTS;
  endfunction

  // Wait until a neighbour has refilled its ring and asks for no burst
  task wait_rest(fetch_job job);
    int unsigned waited;
    waited = 0;
    while (((job.in_flight != 0)
            || (job.ar_lines - job.delivered + MAX_BURST_BEATS <= RING_LINES + BUFFER_LINES))
           && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= LIMIT) env.check.fail($sformatf("%s never refilled its ring", job.name()));
  endtask

  // Lines to take before the refill read after a take goes to bank 0
  function int unsigned to_bank_zero(int unsigned delivered);
    return (NUM_BANKS - (delivered + BUFFER_LINES) % NUM_BANKS) % NUM_BANKS;
  endfunction

  virtual task body();
    fetch_job    job         [NUM_CHANNELS];
    fetch_job    fill        [$];
    fetch_burst  held        [$];
    int unsigned neighbours;
    int          phase       [WAVES] = '{-6, -4, -3, -2, -1, 0, 1, 2};
    int unsigned share;
    int unsigned extra;
    int unsigned quota;
    int unsigned waited;
    int unsigned runs_before;
    int unsigned runs_total;
    longint      take;
    bit          all_done;

    env.knobs.lockstep        = 1'b1;
    env.knobs.rgap_percent    = 0;
    env.knobs.lat_min         = 100;
    env.knobs.lat_max         = 200;
    env.knobs.arready_percent = 100;
    env.knobs.prep_lines_max  = 0;
    env.knobs.ready_percent   = 100;

    // Start channel 0 at the delivery rate, and the neighbours idle in RUN
    neighbours = NUM_CHANNELS - 1 - FILL_SLOTS;
    env.consumer[0].fixed_period = PERIOD;
    job[0] = env.new_job(2048 * 4, 2048 * 4, 0, 0, 0, 0);
    env.start_job(0, job[0]);
    for (int c = 1; c <= neighbours; c++) begin
      job[c] = env.new_job(1024 * 4, 1024 * 4, 0, 0, 0, 0);
      env.start_job(c, job[c]);
    end
    env.wait_fill(job[0]);
    env.run(0);
    for (int c = 1; c <= neighbours; c++) begin
      env.wait_fill(job[c]);
      env.run(c);
      env.consumer[c].pace(0, 0, 0);
    end

    share = (NUM_SLOTS - FILL_SLOTS) / neighbours;
    extra = (NUM_SLOTS - FILL_SLOTS) % neighbours;
    runs_total = 0;
    for (int w = 0; w < WAVES; w++) begin
      for (int c = 1; c <= neighbours; c++) wait_rest(job[c]);

      // Free the ring space of NUM_SLOTS bursts and hold the bursts that
      // refill it. The few lines more bring each neighbour's refill reads
      // into bank 0 with those of channel 0.
      for (int c = 1; c <= neighbours; c++) begin
        quota = (share + ((c <= extra) ? 1 : 0)) * MAX_BURST_BEATS + to_bank_zero(job[c].delivered);
        job[c].hold_bursts = 1'b1;
        env.consumer[c].pace(0, 0, int'(quota));
      end

      // Fill one burst on each reserved ID, held like the refills
      fill.delete();
      for (int c = neighbours + 1; c < NUM_CHANNELS; c++) begin
        fill.push_back(env.new_job(MAX_BURST_BEATS * 4, MAX_BURST_BEATS * 4, 0, 0, 0, 0));
        fill[fill.size()-1].hold_bursts = 1'b1;
        env.start_job(c, fill[fill.size()-1]);
      end
      waited = 0;
      while ((held_bursts() < NUM_SLOTS) && (waited < LIMIT)) begin
        env.wait_cycles(1);
        waited++;
      end
      held.delete();
      foreach (env.mem.active[i]) begin
        if (env.mem.active[i].hold) held.push_back(env.mem.active[i]);
      end
      if (held.size() != NUM_SLOTS) begin
        env.check.fail($sformatf("wave %0d: %0d bursts held, %0d wanted", w, held.size(), NUM_SLOTS
                       ));
      end
      foreach (held[i]) begin
        if ((held[i].len != MAX_BURST_BEATS)
            || ((held[i].line - held[i].job.first_line) % NUM_BANKS != 0)) begin
          env.check.fail($sformatf("wave %0d: held burst at line %0d of %s is not bank aligned",
                         w, held[i].line - held[i].job.first_line, held[i].job.name()));
        end
      end

      // Choose a take of channel 0 whose refill read goes to bank 0, late
      // enough that channel 0 reads every bank after the neighbours did
      take = env.consumer[0].next_due + longint'(PERIOD * to_bank_zero(job[0].delivered));
      while (take < env.cycle + PERIOD * NUM_BANKS + 8) take += PERIOD * NUM_BANKS;

      // Release the bursts in lockstep near that take, and let every
      // neighbour take a line in the same cycles as channel 0
      foreach (held[i]) release_burst(held[i], take + phase[w]);
      for (int c = 1; c <= neighbours; c++) begin
        job[c].hold_bursts = 1'b0;
        env.consumer[c].pace(PERIOD, take, MAX_BURST_BEATS);
      end
      foreach (fill[i]) fill[i].hold_bursts = 1'b0;
      runs_before = env.check.bank_runs_full;

      // Wait for the last beat and the last paced take
      waited = 0;
      do begin
        env.wait_cycles(1);
        waited++;
        all_done = 1'b1;
        foreach (held[i]) all_done &= held[i].done;
      end while ((!all_done || (env.cycle <= take + PERIOD * MAX_BURST_BEATS)) && (waited < LIMIT));
      $display("wave %0d: release at take %0d with offset %0d, %0d runs of %0d writes to one bank, channel 0 at line %0d",
               w, take, phase[w], env.check.bank_runs_full - runs_before, NUM_SLOTS,
               job[0].delivered);
      if (env.check.bank_runs_full - runs_before < MAX_BURST_BEATS) begin
        env.check.fail($sformatf("wave %0d: %0d runs of %0d writes, %0d expected", w,
                       env.check.bank_runs_full - runs_before, NUM_SLOTS, MAX_BURST_BEATS));
      end
      runs_total += env.check.bank_runs_full - runs_before;
      foreach (fill[i]) begin
        env.wait_fill(fill[i]);
        env.flush(fill[i].channel);
      end
    end
    $display("%0d runs of %0d writes to one bank in %0d waves, channel 0 took %0d lines without a wait",
             runs_total, NUM_SLOTS, WAVES, job[0].delivered);
    for (int c = 0; c <= neighbours; c++) env.flush(c);
  endtask
endclass

// Counterexample 1 of the read protocol, in-order list overflow. The oldest
// burst of a channel holds back its RLAST while the later short bursts
// return at once and their slots are granted again to the same channel.
// With every other slot held, the channel gets exactly the slots that its
// returned bursts free.
class test_list_overflow extends fetch_test;
  localparam int unsigned LIMIT = 20000;

  int unsigned listed_max;
  bit          list_watch;

  function new(fetch_env env);
    super.new(env);
  endfunction

  // Count the bursts granted and not yet committed in whole, as far as the
  // bus shows them
  task watch_list(fetch_job job);
    int unsigned lines;
    int unsigned committed;
    int unsigned listed;
    while (list_watch) begin
      lines     = 0;
      committed = 0;
      foreach (job.bursts[i]) begin
        lines += job.bursts[i].len;
        if (lines <= job.committed_seen) committed++;
      end
      listed = job.bursts.size() - committed;
      if (listed > listed_max) listed_max = listed;
      if (listed > LIST_DEPTH) begin
        env.check.fail($sformatf("%s has %0d bursts listed, the list holds %0d", job.name(), listed,
                       LIST_DEPTH));
      end
      env.wait_cycles(1);
    end
  endtask

  task wait_bursts_taken(fetch_job job, int unsigned count);
    int unsigned waited;
    waited = 0;
    while ((job.bursts.size() < count) && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (job.bursts.size() < count) begin
      env.check.fail($sformatf("%s: %0d bursts, %0d wanted", job.name(), job.bursts.size(), count));
    end
  endtask

  virtual task body();
    fetch_job    holders     [$];
    fetch_job    job;
    fetch_burst  head;
    fetch_burst  returned;
    fetch_burst  regranted;
    int unsigned full_bursts;
    int unsigned nlines;
    int unsigned nbursts;
    int unsigned reuses;
    int unsigned granted;
    int unsigned reused;
    int unsigned waited;
    int          ids         [int];
    fetch_job    reserve_holder;
    env.knobs.arready_percent = 100;
    env.knobs.lat_min         = 20;
    env.knobs.lat_max         = 60;
    env.knobs.prep_lines_max  = 0;

    // Build the program from a full burst H up to one line before a 4 KB
    // boundary, a one-line burst A up to the boundary, full bursts as the
    // ring allows, and a one-line burst at the program's end
    full_bursts = (RING_LINES - MAX_BURST_BEATS - 2) / MAX_BURST_BEATS;
    nlines      = MAX_BURST_BEATS + 1 + full_bursts * MAX_BURST_BEATS + 1;
    nbursts     = full_bursts + 3;
    reuses      = (nbursts >= 5) ? 2 : 1;
    granted     = nbursts - reuses;
    $display("%0d lines in %0d bursts, %0d granted with the slots held, %0d slots granted again",
             nlines, nbursts, granted, reuses);

    // The job is a first fill, so RUN's IDs are held and the reserve is held
    // down to the IDs it should get
    hold_slots(1, NUM_SLOTS - FILL_SLOTS, holders);
    hold_reserve(NUM_CHANNELS - 1, FILL_SLOTS - granted, reserve_holder);

    job = env.new_job(nlines * 4, nlines * 4, PAGE_LINES - MAX_BURST_BEATS - 1,
                      PAGE_LINES - MAX_BURST_BEATS - 1, 0, 0);
    job.hold_bursts = 1'b1;
    list_watch = 1'b1;
    fork
      watch_list(job);
    join_none
    env.start_job(0, job);

    // Check that the channel gets the free slots and no more
    wait_bursts_taken(job, granted);
    env.wait_cycles(40);
    if (job.bursts.size() != granted) begin
      env.check.fail($sformatf("%s got %0d bursts with %0d slots free", job.name(),
                     job.bursts.size(), granted));
    end

    // Return all of H but its RLAST
    head           = job.bursts[0];
    head.hold_last = 1'b1;
    release_burst(head, env.cycle);

    // Return A, whose slot goes to the next burst, then B likewise
    for (int unsigned r = 0; r < reuses; r++) begin
      returned = job.bursts[1+r];
      release_burst(returned, env.cycle);
      wait_bursts_taken(job, granted + r + 1);
      if (job.bursts.size() <= granted + r) break;
      regranted = job.bursts[granted+r];
      if (!returned.done || (regranted.id != returned.id)) begin
        env.check.fail($sformatf("burst %0d of %s on ID %0d, the returned burst %0d had ID %0d",
                       granted + r, job.name(), regranted.id, 1 + r, returned.id));
      end else begin
        reused++;
      end
      env.wait_cycles(8);
    end

    // Return every burst behind H and check that nothing commits
    for (int unsigned i = 1; i < job.bursts.size(); i++) release_burst(job.bursts[i], env.cycle);
    waited = 0;
    while ((job.in_flight > 1) && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(40);
    if (job.committed_seen != 0) begin
      env.check.fail($sformatf("%s committed %0d lines behind its unfinished first burst",
                     job.name(), job.committed_seen));
    end
    $display("cycle %0d: %0d bursts listed behind the held RLAST, %0d slots granted again",
             env.cycle, listed_max, reused);

    // End H, then take every line in order
    head.hold_last = 1'b0;
    run_one_started(0, job);
    list_watch = 1'b0;
    finish_holders(holders);
    finish_reserve(reserve_holder);

    // Hold every slot at once, which shows that no slot was lost
    holders.delete();
    hold_slots(0, NUM_SLOTS - FILL_SLOTS, holders);
    hold_reserve(NUM_CHANNELS - 1, FILL_SLOTS, reserve_holder);
    foreach (env.mem.active[i]) ids[env.mem.active[i].id] = 1;
    if (ids.num() != NUM_SLOTS) begin
      env.check.fail($sformatf("%0d IDs outstanding, %0d slots", ids.num(), NUM_SLOTS));
    end
    finish_holders(holders);
    finish_reserve(reserve_holder);

    if (listed_max != nbursts) begin
      env.check.fail($sformatf("%0d bursts listed at most, %0d expected", listed_max, nbursts));
    end
    if (reused != reuses) env.check.fail($sformatf("%0d slots granted again, %0d expected",
                                               reused, reuses));
  endtask
endclass

// Counterexample 3 of the read protocol, grant on the exit edge. The exit
// is swept across every grant of the first fill, and then across a refill
// grant in RUN, with the levels dropping in the exit cycle or the next and
// the new job starting with the exit or later. The old bursts are held
// until the new job has started.
class test_grant_exit_edge extends fetch_test;
  localparam int unsigned START_TO_AR = 4;
  localparam int unsigned LIMIT = 20000;

  int unsigned rounds;
  int unsigned after_exit;
  int          lags[int];

  function new(fetch_env env);
    super.new(env);
    need_stale_ars   = 4;
    need_stale_beats = 4;
  endfunction

  // End the job in a cycle and start the next one with the exit or later.
  // Returns the index of the old job's burst whose AR came after the exit,
  // or -1.
  task exit_at(int c, fetch_job old_job, longint exit_cycle, int mode, output int late);
    fetch_job new_job;
    int       lag;
    rounds++;
    env.knobs.exit_drop = mode % 2;
    while (env.cycle < exit_cycle - 1) env.wait_cycles(1);
    new_job = env.new_job(40, 600);
    env.cmd_flush[c] = 1'b1;
    if (mode >= 2) begin
      env.start_job(c, new_job);
    end else begin
      env.wait_cycles(1 + $urandom_range(3));
      env.start_job(c, new_job);
    end
    env.wait_cycles(12);

    // A granted AR enters the queue on the grant edge and, with ARREADY
    // high, is on the bus in the next cycle. An AR of the old job in the
    // cycle after its exit was therefore granted on the exit edge.
    late = -1;
    foreach (old_job.bursts[i]) begin
      lag = int'(old_job.bursts[i].ar_cycle - old_job.flush_cycle);
      if (lag > 0) begin
        late = i;
        if (lags.exists(lag)) lags[lag]++;
        else lags[lag] = 1;
        if (lag > 1) begin
          env.check.fail($sformatf("AR of %s %0d cycles after its exit, granted after it",
                         old_job.name(), lag));
        end
      end
    end
    if (late >= 0) after_exit++;
    if ((old_job.outstanding() != 0) && (new_job.bursts.size() != 0)) begin
      env.check.fail($sformatf("%s fetched while the old bursts were held", new_job.name()));
    end

    // Return the stale bursts into the new job's time, then run it
    foreach (old_job.bursts[i]) begin
      if (old_job.bursts[i].hold) begin
        release_burst(old_job.bursts[i], env.cycle + longint'($urandom_range(10)));
      end
    end
    old_job.hold_bursts = 1'b0;
    run_one_started(c, new_job);
  endtask

  virtual task body();
    fetch_job    old_job;
    int unsigned fill_bursts;
    int unsigned first_ars;
    int unsigned run_edges;
    int unsigned waited;
    int          credit;
    int          late;
    bit          fill_edges [int];
    longint      take;
    env.knobs.arready_percent = 100;
    env.knobs.lat_min         = 30;
    env.knobs.lat_max         = 80;
    env.knobs.prep_lines_max  = 0;
    fill_bursts = (FILL_SLOTS < RING_LINES / MAX_BURST_BEATS) ? FILL_SLOTS :
        RING_LINES / MAX_BURST_BEATS;
    first_ars = 0;
    run_edges = 0;

    // Sweep the exit over the first fill's grants, one every three cycles
    for (int unsigned offset = 1; offset <= START_TO_AR + 3 * fill_bursts; offset++) begin
      for (int mode = 0; mode < 4; mode++) begin
        automatic int c = int'(rounds % NUM_CHANNELS);
        old_job = env.new_job(RING_LINES * 16, RING_LINES * 32, 0, PAGE_LINES - 1, 0, 0);
        old_job.hold_bursts = 1'b1;
        env.start_job(c, old_job);
        exit_at(c, old_job, old_job.start_cycle + offset, mode, late);
        if (late >= 0) fill_edges[late] = 1'b1;
        if ((old_job.bursts.size() != 0) && (old_job.flush_cycle > old_job.start_cycle + START_TO_AR))
        begin
          first_ars++;
          if (old_job.bursts[0].ar_cycle != old_job.start_cycle + START_TO_AR) begin
            env.check.fail($sformatf("first AR of %s %0d cycles after its start, expected %0d",
                           old_job.name(), old_job.bursts[0].ar_cycle - old_job.start_cycle,
                           START_TO_AR));
          end
        end
      end
    end

    // Sweep the exit over a refill grant in RUN. The channel is one line
    // short of a burst's credit and takes that line in a known cycle.
    for (int unsigned offset = 1; offset <= 12; offset++) begin
      for (int mode = 0; mode < 4; mode++) begin
        automatic int c = int'(rounds % NUM_CHANNELS);
        old_job = env.new_job(RING_LINES * 16, RING_LINES * 32, 0, 0, 0, 0);
        env.start_job(c, old_job);
        env.wait_fill(old_job);
        env.run(c);
        env.consumer[c].pace(0, 0, 0);
        env.wait_cycles(10);
        credit = int'(RING_LINES + BUFFER_LINES) - int'(old_job.ar_lines - old_job.delivered);
        if (credit < int'(MAX_BURST_BEATS) - 1) begin
          env.consumer[c].pace(0, 0, int'(MAX_BURST_BEATS) - 1 - credit);
          waited = 0;
          while ((env.consumer[c].quota != 0) && (waited < LIMIT)) begin
            env.wait_cycles(1);
            waited++;
          end
          env.wait_cycles(10);
        end
        if (old_job.in_flight != 0) begin
          env.check.fail($sformatf("%s asked for a burst one line short of its credit",
                         old_job.name()));
        end
        old_job.hold_bursts = 1'b1;
        take = env.cycle + 4;
        env.consumer[c].pace(1, take, 1);
        exit_at(c, old_job, take + offset, mode, late);
        if (late >= 0) run_edges++;
      end
    end
    env.knobs.exit_drop = -1;

    foreach (lags[lag]) $display("%0d ARs of an exited job %0d cycles after the exit", lags[lag], lag);
    $display("%0d of %0d rounds with an AR after the exit: %0d bursts of the first fill, %0d refills in RUN",
             after_exit, rounds, fill_edges.num(), run_edges);
    $display("%0d first ARs timed from the start", first_ars);
    if (fill_edges.num() != fill_bursts) begin
      env.check.fail($sformatf("the exit met the grants of %0d of the %0d first-fill bursts",
                     fill_edges.num(), fill_bursts));
    end
    if (run_edges == 0) env.check.fail("the exit never met a refill grant in RUN");
  endtask
endclass


// Passes in VERIFY: every line once and in order, the refetch after a match
// with nothing to discard, and aborts and bus errors in the middle of a pass
class test_pass extends fetch_test;
  int unsigned need_matches = 20;

  function new(fetch_env env);
    super.new(env);
    need_fill_dones   = 10;
    need_stale_beats  = 4;
    need_error_pulses = 2;
    need_page_splits  = 2;
  endfunction

  task passes_on(int c, int unsigned count);
    fetch_job    job;
    fetch_job    refetch;
    int unsigned action;
    int unsigned len;
    repeat (count) begin
      action = $urandom_range(9);
      len    = (action == 0) ? 0 : $urandom_range(RING_LINES * 12, 1);
      if (action % 2 == 1) begin
        job = env.new_job(len, len, PAGE_LINES - RING_LINES, PAGE_LINES - 1, 0, 3);
      end else begin
        job = env.new_job(len, len, 0, PAGE_LINES - 1, 0, 3);
      end
      if (action == 9) job.force_errors = 1;
      env.start_pass(c, job);
      if (action == 8) begin
        // Abort or START_MISSED while the pass has bursts out
        wait_bursts(job, 1 + $urandom_range(3));
        env.wait_cycles($urandom_range(200));
        if (!job.flushed) env.flush(c);
      end else begin
        wait_pass(job);
        if (!job.flushed && (action != 9)) begin
          env.wait_cycles($urandom_range(3));
          env.match(c, $urandom_range(1) ? 0 : $urandom_range(60, 1));

          // Admission: the refetch from PROG_BASE runs as a first fill
          env.wait_cycles($urandom_range(20));
          refetch = job.same_program();
          run_one(c, refetch);
        end
        while (!job.flushed) env.wait_cycles(1);
      end
      env.wait_cycles($urandom_range(env.knobs.idle_max));
    end
  endtask

  virtual task body();
    int unsigned finished;
    int unsigned count;
    count    = (NUM_CHANNELS < 8) ? NUM_CHANNELS : 8;
    finished = 0;
    for (int unsigned i = 0; i < count; i++) begin
      automatic int c = int'(i);
      fork
        begin
          passes_on(c, 96 / count);
          finished++;
        end
      join_none
    end
    while (finished < count) env.wait_cycles(1);
    $display("%0d passes matched and refetched", env.check.pass_matches);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("matched pass", env.check.pass_matches, need_matches);
    return ok;
  endfunction
endclass

// The read ID reserve: channels in RUN that always want more bursts never
// take a reserved ID, while fills and passes share the reserve round robin
class test_reserve extends fetch_test;
  int unsigned spread_max;
  int unsigned spread_checks;

  function new(fetch_env env);
    super.new(env);
    need_fill_dones = 4;
  endfunction

  // Equal passes started together take bursts in turn
  task watch_spread(ref fetch_job passes[$], input int unsigned limit);
    int unsigned low;
    int unsigned high;
    int unsigned size;
    bit          any;
    any = 1'b1;
    while (any) begin
      any  = 1'b0;
      low  = '1;
      high = 0;
      foreach (passes[i]) begin
        if (!passes[i].flushed && (passes[i].ar_lines < passes[i].nlines)) begin
          any  = 1'b1;
          size = passes[i].bursts.size();
          if (size < low) low = size;
          if (size > high) high = size;
        end
      end
      if (any && (high >= low)) begin
        spread_checks++;
        if (high - low > spread_max) spread_max = high - low;
        if (high - low > limit) begin
          env.check.fail($sformatf("passes %0d bursts apart in the reserve", high - low));
          any = 1'b0;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    fetch_job    runners[$];
    fetch_job    passes [$];
    fetch_job    job;
    int unsigned sharing;
    int unsigned len;
    sharing = (NUM_CHANNELS > FILL_SLOTS) ? FILL_SLOTS : 1;
    env.knobs.lat_min = 200;
    env.knobs.lat_max = 300;
    start_runners(0, NUM_CHANNELS - sharing, runners);
    env.wait_cycles(400);

    // Rounds of equal passes, then of first fills, beside the busy RUN channels
    for (int round = 0; round < 4 * FILL_SLOTS / sharing; round++) begin
      len = RING_LINES * 4 * 4 + 4;
      for (int unsigned i = 0; i < sharing; i++) begin
        job = env.new_job(len, len, 7, 7, 1, 1);
        passes.push_back(job);
      end
      foreach (passes[i]) begin
        env.cmd_job[NUM_CHANNELS - sharing + i]    = passes[i];
        env.cmd_verify[NUM_CHANNELS - sharing + i] = 1'b1;
        env.cmd_start[NUM_CHANNELS - sharing + i]  = 1'b1;
      end
      env.wait_cycles(1);
      watch_spread(passes, 2);
      foreach (passes[i]) begin
        wait_pass(passes[i]);
        if (!passes[i].flushed) env.match(passes[i].channel);
      end
      passes.delete();
      on_channels(NUM_CHANNELS - sharing, sharing, 1, RING_LINES * 4, RING_LINES * 8);
    end
    $display("RUN channels saturated their %0d IDs in %0d cycles; passes at most %0d bursts apart",
             NUM_SLOTS - FILL_SLOTS, env.check.run_full_cycles, spread_max);
    stop_runners(runners);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("RUN burst on the reserve check", env.check.reserve_run_checks, 100);
    ok &= require("fill or pass burst on the reserve check", env.check.reserve_fill_checks, 40);
    ok &= require("cycle with every RUN ID held", env.check.run_full_cycles, 1000);
    ok &= require("fill or pass grant with every RUN ID held", env.check.fill_while_run_full, 10);
    ok &= require("pass spread check", spread_checks, 100);
    ok &= require("matched pass", env.check.pass_matches, 4);
    return ok;
  endfunction
endclass

// Pass time at the worst latency, against the bound of the fetch document
class test_pass_bound extends fetch_test;
  int unsigned passes_checked;

  function new(fetch_env env);
    super.new(env);
    need_fill_dones  = 0;
    need_page_splits = 1;
  endfunction

  // Bound from the fetch document, with L the longest AR to RLAST seen
  function longint bound(fetch_job job, int unsigned sharing, longint latency);
    longint turn;
    longint hold;
    longint period;
    longint first;
    longint ring_period;
    longint reserve_period;
    hold           = latency + 4;
    turn           = latency + 8 + RING_LINES + NUM_SLOTS + NUM_CHANNELS + 1;
    ring_period    = (turn + RING_LINES / MAX_BURST_BEATS - 1) / (RING_LINES / MAX_BURST_BEATS);
    reserve_period = (sharing * (hold + 3) + FILL_SLOTS - 1) / FILL_SLOTS;
    period         = (ring_period > reserve_period) ? ring_period : reserve_period;
    first          = ((sharing - 1 + FILL_SLOTS - 1) / FILL_SLOTS) * (hold + 3);
    return 4 + first + (job.burst_count() - 1) * period + job.burst_count() + turn;
  endfunction

  task passes_beside_run(int unsigned sharing, int unsigned lines);
    fetch_job runners[$];
    fetch_job passes [$];
    fetch_job job;
    longint   took;
    longint   limit;
    int unsigned words;
    start_runners(0, NUM_CHANNELS - sharing, runners);
    env.wait_cycles(600);
    words = lines * 4 - 3;
    for (int unsigned i = 0; i < sharing; i++) begin
      job = env.new_job(words, words, PAGE_LINES - lines / 3, PAGE_LINES - lines / 3, 3, 3);
      passes.push_back(job);
      env.cmd_job[NUM_CHANNELS - sharing + i]    = job;
      env.cmd_verify[NUM_CHANNELS - sharing + i] = 1'b1;
      env.cmd_start[NUM_CHANNELS - sharing + i]  = 1'b1;
    end
    env.wait_cycles(1);
    foreach (passes[i]) wait_pass(passes[i]);
    foreach (passes[i]) begin
      if (passes[i].flushed) continue;
      took  = passes[i].taken_cycle - passes[i].start_cycle;
      limit = bound(passes[i], sharing, env.check.latency_max);
      passes_checked++;
      $display("pass of %0d lines in %0d bursts, %0d sharing, latency up to %0d: %0d cycles, bound %0d",
               passes[i].nlines, passes[i].burst_count(), sharing, env.check.latency_max, took, limit);
      if (took > limit) begin
        env.check.fail($sformatf("%s took %0d cycles, bound %0d", passes[i].name(), took, limit));
      end
      env.match(passes[i].channel);
    end
    stop_runners(runners);
    env.drain();
  endtask

  virtual task body();
    env.knobs.lat_min         = 300;
    env.knobs.lat_max         = 300;
    env.knobs.arready_percent = 100;
    passes_beside_run(FILL_SLOTS, RING_LINES * 5);
    if (NUM_CHANNELS >= 2 * FILL_SLOTS) passes_beside_run(2 * FILL_SLOTS, RING_LINES * 5);
    if (NUM_CHANNELS >= 3 * FILL_SLOTS) passes_beside_run(3 * FILL_SLOTS, RING_LINES * 3);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("pass against its bound", passes_checked, FILL_SLOTS);
    if (NUM_CHANNELS > FILL_SLOTS) begin
      ok &= require("RUN burst on the reserve check", env.check.reserve_run_checks, 20);
    end
    return ok;
  endfunction
endclass

// Decode ahead in PREP and ARMED. After the first fill the consumer goes on
// taking lines in the fill class for a swept time, up to every line the
// ring holds, and the channel must ask for nothing until RUN. In RUN it
// refills the ring and delivers the rest of the program.
class test_filled_decode_ahead extends fetch_test;
  localparam int unsigned LIMIT = 20000;
  localparam int unsigned CHANNELS = (NUM_CHANNELS < 6) ? NUM_CHANNELS : 6;

  // Cycles in the fill class after the fill; from DRAIN_TIME on the
  // consumer has time to take every line the channel asked for
  localparam int unsigned DRAIN_TIME = 1024;
  int unsigned times[] = '{0, 1, 2, 3, 5, 8, 16, 32, 64, 128, 256, 512, 1024, 2048};

  int unsigned rounds;
  int unsigned drained;
  int unsigned drain_rounds;
  int unsigned ahead_max;
  longint      refill_max;

  function new(fetch_env env);
    super.new(env);
    foreach (times[i]) if (times[i] >= DRAIN_TIME) drain_rounds += CHANNELS;
  endfunction

  task one_job(int c, int unsigned filled_time);
    fetch_job    job;
    int unsigned lines;
    int unsigned at_fill;
    int unsigned ahead;
    int unsigned waited;
    longint      switched;
    bit          all_taken;
    lines = $urandom_range(RING_LINES * 6, RING_LINES * 3);
    job   = env.new_job(lines * 4 - 3, lines * 4);
    env.start_job(c, job);
    env.wait_fill(job);

    // Keep taking lines in the fill class
    at_fill = job.delivered;
    env.consumer[c].take_ahead('1);
    env.wait_cycles(filled_time);
    ahead     = job.delivered - at_fill;
    all_taken = (job.delivered == job.ar_lines);
    if (ahead > ahead_max) ahead_max = ahead;
    if (all_taken) drained++;
    if ((filled_time >= DRAIN_TIME) && !all_taken) begin
      env.check.fail($sformatf("%s: %0d of the %0d lines asked for taken after %0d cycles filled",
                     job.name(), job.delivered, job.ar_lines, filled_time));
    end

    // Switch to RUN and take nothing until the ring is full again
    env.consumer[c].pace(0, 0, 0);
    env.run(c);
    switched = env.cycle;
    waited   = 0;
    while (((job.in_flight != 0) || ((job.ar_lines < job.nlines)
            && (job.ar_lines - job.delivered + job.next_len() <= RING_LINES + BUFFER_LINES)))
           && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= LIMIT) env.check.fail($sformatf("%s did not refill its ring in RUN", job.name()));
    if (env.cycle - switched > refill_max) refill_max = env.cycle - switched;
    $display("cycle %0d: channel %0d, %0d cycles filled, %0d lines taken after the fill%s, ring full %0d cycles after RUN",
             env.cycle, c, filled_time, ahead, all_taken ? " (all)" : "", env.cycle - switched);

    // Take the rest of the program
    env.consumer[c].pace(0, 0, -1);
    env.wait_delivered(job);
    if (job.delivered != job.nlines) begin
      env.check.fail($sformatf("%s ended with %0d lines delivered", job.name(), job.delivered));
    end
    env.flush(c);
    rounds++;
  endtask

  virtual task body();
    int unsigned finished;
    env.knobs.lat_min         = 20;
    env.knobs.lat_max         = 300;
    env.knobs.arready_percent = 100;
    env.knobs.prep_lines_max  = MAX_BURST_BEATS + BUFFER_LINES;
    finished = 0;
    for (int unsigned i = 0; i < CHANNELS; i++) begin
      automatic int c = int'(i);
      fork
        begin
          int unsigned order[$];
          foreach (times[t]) order.push_back(times[t]);
          order.shuffle();
          env.wait_cycles($urandom_range(200));
          foreach (order[t]) begin
            one_job(c, order[t]);
            env.wait_cycles($urandom_range(20));
          end
          finished++;
        end
      join_none
    end
    while (finished < CHANNELS) env.wait_cycles(1);
    $display("%0d jobs, at most %0d lines taken after a fill, %0d rings emptied before RUN, longest refill %0d cycles",
             rounds, ahead_max, drained, refill_max);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("job", rounds, CHANNELS * times.size());
    ok &= require("ring emptied before RUN", drained, drain_rounds);
    ok &= require("AR after a first fill", env.check.filled_ars, rounds);
    return ok;
  endfunction
endclass

// Decode wait in PREP. The consumer takes lines in the fill class while the
// wait holds, up to several rings' worth or the whole program, and the
// channel must keep asking for bursts. Once the wait falls the first fill
// completes, the consumer takes more lines in the fill class with no burst
// asked for, and RUN delivers the rest. A sweep on channel 0 alone holds
// back the last beat of the fill and moves the fall across the cycle in
// which the ring becomes full.
class test_fill_decode_wait extends fetch_test;
  localparam int unsigned LIMIT = 20000;
  localparam int unsigned CHANNELS = (NUM_CHANNELS < 4) ? NUM_CHANNELS : 4;
  localparam int unsigned RING_HELD = RING_LINES + BUFFER_LINES;
  localparam int OFFSET_MIN = -4;
  localparam int OFFSET_MAX = 8;

  int unsigned rounds;
  int unsigned before_full;
  int unsigned edge_before;
  int unsigned edge_at;
  int unsigned edge_after;
  int unsigned after_rings;
  int unsigned after_last;
  int unsigned taken_filled;

  function new(fetch_env env);
    super.new(env);
  endfunction

  // Take lines in the fill class for a while, then run and take the rest
  task finish_job(int c, fetch_job job);
    int unsigned at_fill;
    at_fill = job.delivered;
    env.consumer[c].take_ahead('1);
    env.wait_cycles($urandom_range(400, 50));
    if (job.delivered > at_fill) taken_filled++;
    env.consumer[c].take_ahead(0);
    env.run(c);
    env.wait_delivered(job);
    if (job.delivered != job.nlines) begin
      env.check.fail($sformatf("%s ended with %0d lines delivered", job.name(), job.delivered));
    end
    env.flush(c);
    rounds++;
  endtask

  // Let every burst of the fill return but the last one the channel asks
  // for. Returned bursts free ring space only once the line buffer reads
  // them, so each pass releases all held bursts but the newest and waits
  // for the channel to settle.
  task hold_last_burst(fetch_job job, output fetch_burst last);
    fetch_burst  held[$];
    int unsigned count;
    int unsigned quiet;
    int unsigned waited;
    last   = null;
    waited = 0;
    forever begin
      quiet = 0;
      count = job.bursts.size();
      while ((quiet < 40) && (waited < LIMIT)) begin
        env.wait_cycles(1);
        waited++;
        quiet++;
        held.delete();
        foreach (job.bursts[i]) if (job.bursts[i].hold) held.push_back(job.bursts[i]);
        if ((job.bursts.size() != count) || (job.in_flight != held.size())
            || (job.committed_seen != job.prefix_lines)) begin
          count = job.bursts.size();
          quiet = 0;
        end
      end
      if ((held.size() <= 1) || (waited >= LIMIT)) break;
      for (int i = 0; i < held.size() - 1; i++) release_burst(held[i], env.cycle);
    end
    if (held.size() != 1) begin
      env.check.fail($sformatf("%s holds %0d bursts at the end of its fill, 1 wanted", job.name(),
                     held.size()));
    end else begin
      last = held[0];
    end
  endtask

  // The fall of the wait offset cycles after the last RLAST of the fill
  task edge_job(int offset);
    fetch_job    job;
    fetch_burst  last;
    longint      rlast;
    longint      full;
    longint      expected;
    int unsigned waited;
    job = env.new_job(RING_HELD * 16, RING_HELD * 16, 0, 0, 0, 0);
    job.decode_wait_cycles = LIMIT * 4;
    job.wait_take_percent  = 0;
    job.hold_bursts        = 1'b1;
    env.start_job(0, job);
    env.consumer[0].take_ahead(0);
    hold_last_burst(job, last);
    job.hold_bursts = 1'b0;
    if (last == null) begin
      job.decode_wait_cycles = 1;
      foreach (job.bursts[i]) if (job.bursts[i].hold) release_burst(job.bursts[i], env.cycle);
      env.wait_fill(job);
      finish_job(0, job);
      return;
    end

    // Return all of the last burst but its RLAST, which is on the bus in rlast
    last.hold_last = 1'b1;
    release_burst(last, env.cycle);
    waited = 0;
    while ((last.beat < last.len - 1) && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
    end
    rlast                  = env.cycle + 8;
    last.last_release      = rlast;
    last.hold_last         = 1'b0;
    env.mem.urgent         = last;
    job.decode_wait_cycles = int'(rlast + offset - job.start_cycle);

    // Note the cycle that shows every line committed, in which the ring is full
    full   = -1;
    waited = 0;
    while (!job.fill_done_seen && (waited < LIMIT)) begin
      env.wait_cycles(1);
      waited++;
      if ((full < 0) && (job.in_flight == 0) && (job.committed_seen == job.ar_lines)) begin
        full = env.cycle;
      end
    end
    if (!job.fill_done_seen || (full < 0)) begin
      env.check.fail($sformatf("%s: no first fill after its last RLAST", job.name()));
    end else begin
      expected = (job.wait_fall_cycle > full) ? job.wait_fall_cycle + 1 : full + 1;
      if (job.wait_fall_cycle < full) edge_before++;
      else if (job.wait_fall_cycle == full) edge_at++;
      else edge_after++;
      $display("cycle %0d: RLAST in %0d, ring full in %0d, decode wait fell in %0d, first fill done in %0d",
               env.cycle, rlast, full, job.wait_fall_cycle, job.fill_done_cycle);
      if (job.fill_done_cycle != expected) begin
        env.check.fail($sformatf("first fill of %s done in %0d, expected in %0d", job.name(),
                       job.fill_done_cycle, expected));
      end
    end
    finish_job(0, job);
  endtask

  // A job whose wait ends after some cycles or some lines taken
  task wait_job(int c, int unsigned cycles, int lines, int unsigned percent);
    fetch_job    job;
    int unsigned nlines;
    int unsigned waited;
    string       fell;
    nlines = $urandom_range(RING_HELD * 8, RING_HELD * 6);
    job = env.new_job(nlines * 4 - 3, nlines * 4, 0, PAGE_LINES - 1, 0, 3);
    job.decode_wait_cycles = cycles;
    job.decode_wait_lines  = (lines < 0) ? job.nlines + $urandom_range(MAX_BURST_BEATS) : lines;
    job.wait_take_percent  = percent;
    env.start_job(c, job);
    waited = 0;
    while ((job.wait_fall_cycle < 0) && (waited < LIMIT * 4)) begin
      env.wait_cycles(1);
      waited++;
    end
    if (job.wait_fall_cycle < 0) begin
      env.check.fail($sformatf("decode wait of %s never fell", job.name()));
      return;
    end

    // Sort the fall by the ring's state
    fell = "";
    if (!job.wait_drained) begin
      before_full++;
      fell = ", before the ring was full";
    end
    if (job.wait_fall_delivered == job.nlines) begin
      after_last++;
      fell = {fell, ", after the last line"};
    end else if (job.wait_fall_delivered >= 2 * RING_HELD) begin
      after_rings++;
      fell = {fell, ", after several rings"};
    end

    // The fill completes at once when every line was taken
    env.wait_fill(job);
    if ((job.wait_fall_delivered == job.nlines) && job.fill_done_seen
        && (job.fill_done_cycle != job.wait_fall_cycle + 1)) begin
      env.check.fail($sformatf("first fill of %s done in %0d, the wait fell in %0d with every line taken",
                     job.name(), job.fill_done_cycle, job.wait_fall_cycle));
    end
    $display("cycle %0d: channel %0d, decode wait of %0d cycles or %0d lines fell in %0d with %0d of %0d lines taken and %0d asked for%s, first fill in %0d",
             env.cycle, c, cycles, job.decode_wait_lines, job.wait_fall_cycle - job.start_cycle,
             job.wait_fall_delivered, job.nlines, job.wait_fall_requested, fell,
             job.fill_done_cycle - job.start_cycle);
    finish_job(c, job);
  endtask

  virtual task body();
    int unsigned finished;
    env.knobs.lat_min         = 20;
    env.knobs.lat_max         = 150;
    env.knobs.arready_percent = 100;
    env.knobs.prep_lines_max  = MAX_BURST_BEATS;

    // Fall across the cycle the ring becomes full, on one channel alone
    for (int offset = OFFSET_MIN; offset <= OFFSET_MAX; offset++) edge_job(offset);

    // Falls by time and by lines on several channels at once
    finished = 0;
    for (int unsigned i = 0; i < CHANNELS; i++) begin
      automatic int c = int'(i);
      fork
        begin
          int unsigned cycles [$] = '{1, 3, 8, 24, 0, 0, 0, 0, 0, 0, 150, 500, 1500};
          int          lines  [$] = '{0, 0, 0, 0, MAX_BURST_BEATS, RING_HELD, 2 * RING_HELD,
                                      3 * RING_HELD, 5 * RING_HELD, -1, 0, 0, 0};
          int unsigned order  [$];
          foreach (cycles[k]) order.push_back(k);
          order.shuffle();
          env.wait_cycles($urandom_range(100));
          foreach (order[k]) begin
            wait_job(c, cycles[order[k]], lines[order[k]], $urandom_range(100, 25));
            env.wait_cycles($urandom_range(20));
          end
          finished++;
        end
      join_none
    end
    while (finished < CHANNELS) env.wait_cycles(1);
    $display("%0d jobs: decode wait fell before the ring was full in %0d, after several rings in %0d, after the last line in %0d;",
             rounds, before_full, after_rings, after_last);
    $display("at the ring's last commit: %0d falls before it, %0d in its cycle, %0d after; lines taken after the fill in %0d",
             edge_before, edge_at, edge_after, taken_filled);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("job", rounds, (OFFSET_MAX - OFFSET_MIN + 1) + 13 * CHANNELS);
    ok &= require("fall before the ring was full", before_full, 4 * CHANNELS);
    ok &= require("fall before the ring's last commit", edge_before, 1);
    ok &= require("fall in the cycle of the ring's last commit", edge_at, 1);
    ok &= require("fall after the ring's last commit", edge_after, 1);
    ok &= require("fall after several rings", after_rings, 3 * CHANNELS);
    ok &= require("fall after the last line", after_last, CHANNELS);
    ok &= require("first fill after a decode wait", env.check.wait_fills, rounds);
    ok &= require("decode wait cycle with credit", env.check.wait_credit_cycles, 1000);
    ok &= require("lines taken in the fill class after the fill", taken_filled, rounds / 2);
    ok &= require("AR after a first fill", env.check.filled_ars, CHANNELS);
    return ok;
  endfunction
endclass
