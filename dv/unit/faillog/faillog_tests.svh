// Fail-log tests

class faillog_test;
  faillog_env env;
  string      required[$];

  function new(faillog_env env);
    this.env = env;
    required = '{
        "aw",
        "b",
        "record logged",
        "record read back",
        "job end",
        "pending check",
        "final read"
    };
  endfunction

  // A ring base aligned to the ring's size
  function longint unsigned random_base(int unsigned size_log2);
    longint unsigned base = {$urandom(), $urandom()};
    base = base & ((64'h1 << AXI_ADDR_W) - 1);
    return base & ~((64'h10 << size_log2) - 1);
  endfunction

  function void enable_log(int unsigned size_log2);
    env.set_log(1'b1, size_log2, random_base(size_log2));
  endfunction

  // Quiet traffic: no drop other than the cap can happen
  function void calm_knobs();
    if (!env.knobs.randomize() with {
          size_log2 inside {[8 : 10]};
          read_permille inside {[100 : 300]};
          gap_min inside {[100 : 200]};
          gap_max inside {[200 : 400]};
          run_min == 1;
          run_max inside {[1 : 3]};
          spacing_min >= 64;
          spacing_max inside {[64 : 120]};
          job_min inside {[0 : 5]};
          job_max inside {[20 : 40]};
          idle_max inside {[1 : 100]};
          cap_small_percent == 40;
          cap_max_small inside {[0 : 10]};
          active_percent inside {[50 : 100]};
          aw_ready_percent inside {[60 : 100]};
          w_ready_percent inside {[60 : 100]};
          stall_permille == 0;
          b_latency_min inside {[1 : 10]};
          b_latency_max inside {[10 : 40]};
          b_error_permille == 0;
        }) begin
      $fatal(1, "test knobs have no solution");
    end
    env.knobs.calm       = 1'b1;
    env.knobs.hold_reads = 1'b0;
    env.bus.clear_stalls();
  endfunction

  // Run automatic jobs for some cycles, then let them end
  task automatic auto_run(int unsigned cycles);
    $display("cycle %0d: %s", env.cycle, env.knobs.describe());
    env.auto_jobs = 1'b1;
    env.run(cycles);
    env.auto_jobs = 1'b0;
    env.settle(200000);
  endtask

  virtual task body();
  endtask

  function bit passed();
    bit ok = (env.model.errors == 0);
    foreach (required[i]) begin
      if (env.model.count_of(required[i]) == 0) begin
        $error("check '%s' never ran", required[i]);
        ok = 1'b0;
      end
    end
    return ok;
  endfunction
endclass

// Sparse records on a quiet bus: every job logs exactly min(records, cap)
class test_calm extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("exact job");
    required.push_back("job stopped by its cap");
  endfunction

  virtual task body();
    for (int round = 0; round < 3; round++) begin
      calm_knobs();
      enable_log(env.knobs.size_log2);
      auto_run(15000);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass

// A small ring that software does not read takes exactly its free places
class test_ring_fill extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("ring fill check");
    required.push_back("truncated job");
  endfunction

  virtual task body();
    for (int round = 0; round < 6; round++) begin
      int unsigned size_log2 = (round % 3 == 2) ? 6 : 4 + (round % 2);
      calm_knobs();
      env.knobs.calm = 1'b0;
      env.knobs.cap_small_percent = 0;
      env.knobs.job_min = 2;
      env.knobs.job_max = 12;
      env.knobs.active_percent = 100;
      enable_log(size_log2);

      // Fill the ring with software away, then read it all
      env.knobs.hold_reads = 1'b1;
      env.run(2);
      env.model.phase_begin();
      $display("cycle %0d: ring of 2^%0d, %0d places free", env.cycle, size_log2,
               env.model.phase_free);
      env.run_jobs('1, 100000);
      env.model.phase_check_fill();
      env.knobs.hold_reads = 1'b0;
      env.read_all = 1'b1;
      env.run(4);

      // Fill it again with software reading at random
      env.knobs.read_permille = 5;
      auto_run(8000);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass

// Dense records while AW, W or B is held: the log overflows, the channels never wait
class test_backpressure extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("overflow in W stall");
    required.push_back("truncated job");
    required.push_back("exact job");
    required.push_back("rate measured");
  endfunction

  task automatic dense_run(bit hold_aw, bit hold_w, bit hold_b);
    if (!env.knobs.randomize() with {
          size_log2 inside {[9 : 12]};
          read_permille inside {[50 : 400]};
          gap_min inside {[5 : 20]};
          gap_max inside {[20 : 100]};
          run_min inside {[4 : 10]};
          run_max inside {[10 : 40]};
          spacing_min inside {[1 : 2]};
          spacing_max inside {[2 : 4]};
          job_min inside {[50 : 100]};
          job_max inside {[100 : 300]};
          idle_max inside {[1 : 50]};
          cap_small_percent inside {[0 : 20]};
          cap_max_small inside {[10 : 40]};
          active_percent == 100;
          aw_ready_percent inside {[50 : 100]};
          w_ready_percent inside {[50 : 100]};
          stall_permille inside {[0 : 2]};
          stall_min inside {[100 : 500]};
          stall_max inside {[500 : 2000]};
          b_latency_min inside {[1 : 50]};
          b_latency_max inside {[50 : 200]};
          b_error_permille == 0;
        }) begin
      $fatal(1, "test knobs have no solution");
    end
    env.knobs.calm       = 1'b0;
    env.knobs.hold_reads = 1'b0;
    $display("cycle %0d: hold AW %0b W %0b B %0b; %s", env.cycle, hold_aw, hold_w, hold_b,
             env.knobs.describe());
    env.auto_jobs = 1'b1;
    env.run(500);
    env.bus.hold_aw = hold_aw;
    env.bus.hold_w  = hold_w;
    env.bus.hold_b  = hold_b;
    env.run(3000);
    env.bus.hold_aw = 1'b0;
    env.bus.hold_w  = 1'b0;
    env.bus.hold_b  = 1'b0;
    env.run(1000);
    env.auto_jobs = 1'b0;
    env.settle(200000);
  endtask

  virtual task body();
    enable_log(12);
    dense_run(1'b0, 1'b1, 1'b0);
    dense_run(1'b1, 1'b0, 1'b0);
    dense_run(1'b1, 1'b1, 1'b0);
    dense_run(1'b0, 1'b0, 1'b1);
    dense_run(1'b0, 1'b1, 1'b0);

    // Saturate a fully ready bus and measure the W rate
    measure_rate();

    // The log recovers fully once the bus flows again
    calm_knobs();
    auto_run(10000);
  endtask

  // Offer 16 records every 17 cycles on a fully ready bus: the log keeps up and drops nothing
  task automatic measure_rate();
    longint unsigned beats;
    real             rate;
    if (!env.knobs.randomize() with {
          gap_min == 17;
          gap_max == 17;
          run_min == 64;
          run_max == 64;
          spacing_min == 17;
          spacing_max == 17;
          job_min == 1000;
          job_max == 1000;
          idle_max == 1;
          cap_small_percent == 0;
          active_percent == 100;
          aw_ready_percent == 100;
          w_ready_percent == 100;
          stall_permille == 0;
          b_latency_min == 20;
          b_latency_max == 100;
          b_error_permille == 0;
          read_permille == 1000;
          pair_percent == 0;
        }) begin
      $fatal(1, "test knobs have no solution");
    end
    env.knobs.calm       = 1'b1;
    env.knobs.hold_reads = 1'b0;
    env.bus.clear_stalls();
    env.run_jobs_async('1);
    env.run(500);
    beats = env.w_beats;
    env.run(5000);
    rate = real'(env.w_beats - beats) / 5000.0;
    $display("cycle %0d: W carried %0.3f records per cycle of %0.3f offered", env.cycle, rate,
             16.0 / 17.0);
    if (rate < 0.9) env.model.fail($sformatf("W rate %0.3f below 0.9 record per cycle", rate));
    env.model.hit("rate measured");
    env.settle(200000);
  endtask
endclass

// Write errors stop the log; software restarts it and the next jobs log in full
class test_bus_error extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("write error");
    required.push_back("restart taken");
    required.push_back("restart refused");
    required.push_back("record lost to an error");
    required.push_back("record while stopped");
    required.push_back("job with error_drop");
    required.push_back("exact job");
  endfunction

  virtual task body();
    enable_log(9);
    for (int round = 0; round < 4; round++) begin
      if (!env.knobs.randomize() with {
            size_log2 == 9;
            read_permille inside {[50 : 300]};
            gap_min inside {[10 : 100]};
            gap_max inside {[100 : 400]};
            run_min inside {[1 : 4]};
            run_max inside {[4 : 20]};
            spacing_min inside {[1 : 4]};
            spacing_max inside {[4 : 30]};
            job_min inside {[5 : 20]};
            job_max inside {[20 : 120]};
            idle_max inside {[1 : 100]};
            cap_small_percent inside {[0 : 20]};
            cap_max_small inside {[0 : 30]};
            active_percent inside {[50 : 100]};
            aw_ready_percent inside {[40 : 100]};
            w_ready_percent inside {[40 : 100]};
            stall_permille inside {[0 : 1]};
            stall_min inside {[10 : 100]};
            stall_max inside {[100 : 600]};
            b_latency_min inside {[1 : 20]};
            b_latency_max inside {[20 : 150]};
            b_error_permille inside {[5 : 40]};
            restart_wait_max inside {[5 : 300]};
          }) begin
        $fatal(1, "test knobs have no solution");
      end
      env.knobs.calm       = 1'b0;
      env.knobs.hold_reads = 1'b0;
      auto_run(12000);
    end

    // Let software clear the error, then check exact logging again
    env.knobs.b_error_permille = 0;
    while (env.vif.error) env.run(1);
    calm_knobs();
    env.knobs.size_log2 = 9;
    auto_run(10000);
  endtask
endclass

// With the log disabled nothing is written or counted
class test_disabled extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("fail record with the log disabled");
    required.push_back("exact job");
  endfunction

  virtual task body();
    calm_knobs();
    env.knobs.spacing_min = 1;
    env.knobs.spacing_max = 10;
    env.set_log(1'b0, 8, random_base(8));
    auto_run(8000);
    if (env.bus.aw_count != 0) env.model.fail("AW issued with the log disabled");

    calm_knobs();
    enable_log(env.knobs.size_log2);
    auto_run(8000);
  endtask
endclass

// Reset in mid-traffic, with records in the first cycle after it
class test_reset extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("reset check");
    required.push_back("record in the first cycle after reset");
    required.push_back("exact job");
  endfunction

  virtual task body();
    calm_knobs();
    enable_log(env.knobs.size_log2);
    for (int round = 0; round < 5; round++) begin
      // Reset while bursts are on the bus, then run quietly
      env.knobs.calm        = 1'b0;
      env.knobs.gap_min     = 2;
      env.knobs.gap_max     = 20;
      env.knobs.spacing_min = 1;
      env.knobs.spacing_max = 3;
      env.auto_jobs         = 1'b1;
      env.run($urandom_range(3000, 200));
      $display("cycle %0d: reset with AW %0b W %0b", env.cycle, env.vif.awvalid, env.vif.wvalid);
      env.request_reset($urandom_range(5, 1), 1'b1);
      calm_knobs();
      env.knobs.size_log2 = env.model.size_log2;
      env.run(8000);
      env.auto_jobs = 1'b0;
      env.settle(200000);
    end
  endtask
endclass

// Everything at random, with the log reconfigured between epochs
class test_random extends faillog_test;
  function new(faillog_env env);
    super.new(env);
  endfunction

  virtual task body();
    for (int epoch = 0; epoch < 8; epoch++) begin
      if (!env.knobs.randomize() with {
            size_log2 inside {[4 : 10]};
            gap_max <= 600;
            spacing_max <= 40;
            stall_permille <= 3;
            b_error_permille <= 20;
            job_max <= 200;
          }) begin
        $fatal(1, "test knobs have no solution");
      end
      env.knobs.calm       = 1'b0;
      env.knobs.hold_reads = 1'b0;
      if ((epoch % 4) == 3) begin
        env.set_log(1'b0, env.model.size_log2, env.model.base);
      end else begin
        enable_log(env.knobs.size_log2);
      end
      auto_run(8000);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass

// Quiet traffic of DATA dumps: runs of DATA records, often two in a cycle behind a fail record
function automatic void dump_knobs(faillog_knobs knobs);
  if (!knobs.randomize() with {
        size_log2 inside {[9 : 11]};
        read_permille inside {[300 : 600]};
        gap_min inside {[50 : 100]};
        gap_max inside {[100 : 300]};
        run_min inside {[20 : 40]};
        run_max inside {[40 : 64]};
        spacing_min == 1;
        spacing_max inside {[1 : 4]};
        job_min inside {[40 : 80]};
        job_max inside {[80 : 200]};
        idle_max inside {[1 : 100]};
        cap_small_percent == 0;
        active_percent inside {[20 : 40]};
        aw_ready_percent inside {[80 : 100]};
        w_ready_percent inside {[80 : 100]};
        stall_permille == 0;
        b_latency_min inside {[1 : 10]};
        b_latency_max inside {[10 : 40]};
        b_error_permille == 0;
        data_percent inside {[60 : 100]};
        pair_percent inside {[20 : 50]};
      }) begin
    $fatal(1, "test knobs have no solution");
  end
  knobs.hold_reads = 1'b0;
endfunction

// With the log disabled fail records are ignored and every DATA record is counted as dropped
class test_data_disabled extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("DATA record with the log disabled");
    required.push_back("fail record with the log disabled");
    required.push_back("job with DATA records and the log disabled");
    required.push_back("two records in one cycle");
    required.push_back("truncated job");
    required.push_back("exact job");
  endfunction

  virtual task body();
    int unsigned aw_before;
    for (int round = 0; round < 3; round++) begin
      dump_knobs(env.knobs);
      env.knobs.calm = 1'b1;
      env.bus.clear_stalls();
      env.set_log(1'b0, env.knobs.size_log2, random_base(env.knobs.size_log2));
      aw_before = env.bus.aw_count;
      auto_run(6000);
      if (env.bus.aw_count != aw_before) env.model.fail("AW issued with the log disabled");
      enable_log(env.knobs.size_log2);
      auto_run(6000);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass

// Small caps that fall inside DATA dumps, between two records of one cycle too: every job
// logs exactly the first LOG_CAP of its records
class test_cap_dump extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("exact job");
    required.push_back("job stopped by its cap");
    required.push_back("cap between two records of one cycle");
    required.push_back("two records in one cycle");
    required.push_back("collected records waiting for room");
    required.push_back("staging full");
    required.push_back("DATA record");
  endfunction

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      dump_knobs(env.knobs);
      env.knobs.cap_small_percent = 80;
      env.knobs.cap_max_small     = 10 + 20 * round;
      env.knobs.calm              = 1'b1;
      env.bus.clear_stalls();
      enable_log(env.knobs.size_log2);
      auto_run(15000);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass

// Write errors in the middle of DATA dumps: the lost DATA records are counted with
// error_drop, and after a restart the dumps log in full again
class test_error_dump extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("write error");
    required.push_back("restart taken");
    required.push_back("record lost to an error");
    required.push_back("DATA record lost to an error");
    required.push_back("record while stopped");
    required.push_back("job with error_drop");
    required.push_back("two records in one cycle");
    required.push_back("exact job");
  endfunction

  virtual task body();
    enable_log(10);
    for (int round = 0; round < 4; round++) begin
      dump_knobs(env.knobs);
      env.knobs.size_log2        = 10;
      env.knobs.active_percent   = 60;
      env.knobs.b_latency_max    = 80;
      env.knobs.b_error_permille = 15;
      env.knobs.restart_wait_max = 200;
      env.knobs.calm             = 1'b0;
      auto_run(12000);
    end

    // Let software clear the error, then check exact logging again
    env.knobs.b_error_permille = 0;
    while (env.vif.error) env.run(1);
    dump_knobs(env.knobs);
    env.knobs.size_log2 = 10;
    env.knobs.calm      = 1'b1;
    auto_run(10000);
  endtask
endclass

// A directed cycle of one record, or of two records of a collected cycle
function automatic send_t one_record(fail_rec_t first, bit collected);
  send_t entry;
  entry.count     = 2'd1;
  entry.collected = collected;
  entry.first     = first;
  entry.second    = '0;
  return entry;
endfunction

function automatic send_t two_records(fail_rec_t first, fail_rec_t second);
  send_t entry;
  entry.count     = 2'd2;
  entry.collected = 1'b1;
  entry.first     = first;
  entry.second    = second;
  return entry;
endfunction

function automatic send_t no_record();
  send_t entry;
  entry = '0;
  return entry;
endfunction

function automatic software_step_t software_step(bit en, bit read_all);
  software_step_t step;
  step.en       = en;
  step.read_all = read_all;
  return step;
endfunction

// Fail records are dropped for want of staging while W is held. Every later fail record of
// the job is left out, and every DATA record of the job is still logged in order.
class test_drop_data extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("fail records left out before a DATA record");
    required.push_back("DATA record logged after a dropped fail record");
    required.push_back("every DATA record kept");
    required.push_back("DATA record behind a fail record left out");
    required.push_back("two records in one cycle");
    required.push_back("truncated job");
  endfunction

  virtual task body();
    int unsigned channels = (NUM_CHANNELS < 4) ? NUM_CHANNELS : 4;
    calm_knobs();
    env.knobs.calm              = 1'b0;
    env.knobs.cap_small_percent = 0;
    env.knobs.read_permille     = 300;
    enable_log(12);
    env.run(4);
    env.directed  = 1'b1;
    env.keep_data = 1'b1;
    for (int round = 0; round < 3; round++) begin
      int unsigned waited = 0;
      bit          dropped;

      // Send fail records back to back while W is held, until every channel drops one
      env.bus.hold_w = 1'b1;
      for (int c = 0; c < channels; c++) begin
        for (int i = 0; i < 40; i++) env.script[c].push_back(one_record(env.random_record(c), 0));
        env.start_request[c] = 1'b1;
      end
      do begin
        env.run(1);
        waited++;
        dropped = 1'b1;
        for (int c = 0; c < channels; c++) begin
          if ((env.script[c].size() != 0) || (env.vif.log_status[c].overflow_count == 0)) begin
            dropped = 1'b0;
          end
        end
      end while (!dropped && (waited < 1000));
      if (!dropped) env.model.fail("a channel dropped no fail record with W held");
      $display("cycle %0d: round %0d, every channel dropped fail records, W released", env.cycle,
               round);
      env.bus.hold_w = 1'b0;

      // Then send DATA records, alone and in pairs, between more fail records
      for (int c = 0; c < channels; c++) begin
        for (int i = 0; i < 60; i++) begin
          int unsigned pick = $urandom_range(99);
          if (pick < 25) begin
            env.script[c].push_back(one_record(env.data_record(c), 1));
          end else if (pick < 45) begin
            env.script[c].push_back(two_records(env.random_record(c), env.data_record(c)));
          end else if (pick < 60) begin
            env.script[c].push_back(two_records(env.data_record(c), env.data_record(c)));
          end else if (pick < 85) begin
            env.script[c].push_back(one_record(env.random_record(c), 0));
          end else begin
            env.script[c].push_back(no_record());
          end
        end
        env.end_request[c] = 1'b1;
      end
      waited = 0;
      while (!env.all_off() && (waited < 20000)) begin
        env.run(1);
        waited++;
      end
      if (!env.all_off()) env.model.fail("directed jobs did not end");
      env.settle(20000);
    end
    env.directed  = 1'b0;
    env.keep_data = 1'b0;
    $display("cycle %0d: %0d cycles left out a fail record in front of a DATA record",
             env.cycle, env.vif.skipped_pairs);
    if (env.vif.skipped_pairs != 0) env.model.hit("DATA record behind a fail record left out");
  endtask
endclass

// A staged record moves into the record queue in the cycle in which LOG_CTRL.EN rises. It
// takes the first place of the new log, and the ring counts it, so a ring that software does
// not read takes exactly its free places afterwards.
class test_enable_move extends faillog_test;
  function new(faillog_env env);
    super.new(env);
    required.push_back("log enabled by a directed step");
    required.push_back("staged record moved as the log was enabled");
    required.push_back("ring fill check");
  endfunction

  // Run one directed job on channel 0 and wait for its end
  task automatic fill_job(int unsigned records);
    int unsigned waited = 0;
    for (int i = 0; i < records; i++) begin
      env.script[0].push_back(one_record(env.random_record(0), 0));
      env.script[0].push_back(no_record());
      env.script[0].push_back(no_record());
    end
    env.end_request[0]   = 1'b1;
    env.start_request[0] = 1'b1;
    env.run(2);
    while (!env.all_off() && (waited < 20000)) begin
      env.run(1);
      waited++;
    end
    env.settle(20000);
  endtask

  virtual task body();
    for (int round = 0; round < 3; round++) begin
      int unsigned moves_before;
      int unsigned waited = 0;
      calm_knobs();
      env.knobs.calm              = 1'b0;
      env.knobs.cap_small_percent = 0;
      enable_log(4);
      env.run(4);
      env.directed         = 1'b1;
      env.knobs.hold_reads = 1'b1;

      // Fill the ring of 16 records, which software leaves unread
      env.model.phase_begin();
      fill_job(16);
      env.model.phase_check_fill();

      // Every channel stages one record while the ring is full. EN falls for one cycle, in
      // which software reads the ring and the first record offered is dropped, and rises
      // again with LOG_RPTR = 0, so the next record offered moves as the log restarts.
      for (int c = 0; c < NUM_CHANNELS; c++) env.start_request[c] = 1'b1;
      env.run(3);
      moves_before = env.vif.enable_moves;
      env.software_script.push_back(software_step(1'b1, 1'b0));
      env.software_script.push_back(software_step(1'b0, 1'b1));
      env.software_script.push_back(software_step(1'b1, 1'b0));
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        env.script[c].push_back(one_record(env.random_record(c), 0));
        env.end_request[c] = 1'b1;
      end
      while (!env.all_off() && (waited < 20000)) begin
        env.run(1);
        waited++;
      end
      env.settle(20000);
      if (env.vif.enable_moves == moves_before) begin
        env.model.fail("no record moved in the cycle in which EN rose");
      end else begin
        env.model.hit("staged record moved as the log was enabled");
      end
      $display("cycle %0d: round %0d, LOG_WPTR %0d after the log was enabled", env.cycle, round,
               env.vif.wptr);
      if (env.vif.wptr != NUM_CHANNELS - 1) begin
        env.model.fail($sformatf("LOG_WPTR %0d after the rise, expected %0d", env.vif.wptr,
                                 NUM_CHANNELS - 1));
      end

      // The ring must take exactly its free places, counting the record that moved
      env.model.phase_begin();
      fill_job(env.model.phase_free + 2);
      env.model.phase_check_fill();
      env.knobs.hold_reads = 1'b0;
      env.directed         = 1'b0;
      env.read_all         = 1'b1;
      env.run(4);
      env.set_log(1'b0, env.model.size_log2, env.model.base);
      env.run(4);
    end
  endtask
endclass
