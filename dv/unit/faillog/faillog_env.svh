// Fail-log test environment

typedef enum {
  JOB_OFF,
  JOB_RUN,
  JOB_END
} job_phase_e;

// One cycle of a directed job: no record, one, or two in slot order
typedef struct packed {
  logic [1:0] count;
  logic       collected;
  fail_rec_t  first;
  fail_rec_t  second;
} send_t;

// One cycle of directed software: LOG_CTRL.EN, and a read of every acknowledged record
typedef struct packed {
  logic en;
  logic read_all;
} software_step_t;

class faillog_env;
  virtual faillog_if                  vif;
  faillog_knobs                       knobs;
  faillog_bus                         bus;
  faillog_model                       model;
  longint unsigned                    cycle;

  // Job control: automatic jobs, or jobs started by the test
  bit                                 auto_jobs;
  bit                                 stopping;
  bit                                 start_request      [NUM_CHANNELS];
  job_phase_e                         phase              [NUM_CHANNELS];
  int unsigned                        job_left           [NUM_CHANNELS];
  int unsigned                        run_left           [NUM_CHANNELS];
  longint unsigned                    next_record        [NUM_CHANNELS];
  longint unsigned                    idle_until         [NUM_CHANNELS];
  bit                                 job_calm           [NUM_CHANNELS];

  // Directed jobs and software, one entry per cycle
  bit                                 directed;
  bit                                 keep_data;
  send_t                              script             [NUM_CHANNELS][$];
  bit                                 end_request        [NUM_CHANNELS];
  software_step_t                     software_script    [$];

  // Software
  bit                                 log_request;
  bit                                 log_en_next;
  int unsigned                        size_next;
  longint unsigned                    base_next;
  bit                                 read_all;
  int unsigned                        rptr;
  longint unsigned                    next_restart;
  bit                                 restart_pulse;

  // Reset sequencing
  int unsigned                        reset_left;
  longint unsigned                    since_reset;
  bit                                 record_after_reset;

  // Handshake history for the stability checks
  bit                                 aw_held;
  bit                                 w_held;
  logic              [AXI_ADDR_W-1:0] aw_addr_held;
  logic              [           7:0] aw_len_held;
  logic              [AXI_DATA_W-1:0] w_data_held;
  logic                               w_last_held;
  longint unsigned                    last_w_cycle;
  longint unsigned                    w_beats;
  longint unsigned                    overflow_total;

  function new(virtual faillog_if vif);
    this.vif = vif;
    knobs    = new();
    bus      = new(knobs);
    model    = new();
    if (!knobs.randomize() with {
          size_log2 == 10;
          read_permille == 200;
          gap_min == 100;
          gap_max == 300;
          run_min == 1;
          run_max == 4;
          spacing_min == 60;
          spacing_max == 100;
          job_min == 10;
          job_max == 40;
          cap_small_percent == 0;
          active_percent == 100;
          aw_ready_percent == 100;
          w_ready_percent == 100;
          stall_permille == 0;
          b_latency_min == 4;
          b_latency_max == 20;
          b_error_permille == 0;
        }) begin
      $fatal(1, "test knobs have no solution");
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      phase[c]         = JOB_OFF;
      start_request[c] = 1'b0;
      idle_until[c]    = 0;
    end
    since_reset    = 0;
    last_w_cycle   = 0;
    overflow_total = 0;
  endfunction

  // Put the inputs in their reset state
  function void drive_idle();
    vif.glob_cfg = '0;
    vif.chan_cfg = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) vif.chan_cfg[c].log_cap = 16'hFFFF;
    vif.job_start = '0;
    vif.rec_valid = '0;
    vif.rec       = '0;
    vif.awready   = 1'b0;
    vif.wready    = 1'b0;
    vif.bvalid    = 1'b0;
    vif.bid       = '0;
    vif.bresp     = 2'b00;
  endfunction

  // Software writes LOG_CTRL and LOG_BASE while every channel is idle
  function void set_log(bit en, int unsigned size_log2, longint unsigned base);
    log_request = 1'b1;
    log_en_next = en;
    size_next   = size_log2;
    base_next   = base;
  endfunction

  function void apply_log();
    bit rising = log_en_next && !model.log_en;
    log_request = 1'b0;

    // Software empties the log before it moves or restarts it
    if (vif.wptr != rptr) read_log(vif.wptr);
    vif.glob_cfg.log_en        = log_en_next;
    vif.glob_cfg.log_size_log2 = 5'(size_next);
    vif.glob_cfg.log_base      = AXI_ADDR_W'(base_next);
    model.log_en               = log_en_next;
    model.size_log2            = size_next;
    model.base                 = base_next;
    if (rising) begin
      model.enable();
      if (!model.stopped) begin
        rptr                  = 0;
        model.rptr            = 0;
        vif.glob_cfg.log_rptr = '0;
      end
      model.hit("log enabled");
    end
  endfunction

  // Ask for a reset of the block for some cycles
  function void request_reset(int unsigned cycles, bit record_after);
    reset_left         = cycles;
    record_after_reset = record_after;
  endfunction

  function bit all_off();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (phase[c] != JOB_OFF) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit quiet();
    if (!all_off() || !bus.idle() || vif.awvalid || vif.wvalid) return 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (vif.log_status[c].pending) return 1'b0;
    end
    return 1'b1;
  endfunction

  function fail_rec_t random_record(int c);
    fail_rec_t rec;
    rec.kind     = $urandom_range(1) ? REC_BIT : REC_PATTERN;
    rec.channel  = 4'(c);
    rec.pattern  = PATTERN_W'($urandom());
    rec.position = (rec.kind == REC_BIT) ? 24'($urandom()) : '0;
    rec.reserved = '0;
    rec.payload  = {$urandom(), $urandom()};
    return rec;
  endfunction

  // A DATA record of 1 to 64 bits, zero above its count
  function fail_rec_t data_record(int c);
    fail_rec_t   rec;
    int unsigned count = ($urandom_range(3) == 0) ? $urandom_range(1, 64) : 64;
    rec.kind     = REC_DATA;
    rec.channel  = 4'(c);
    rec.pattern  = PATTERN_W'($urandom());
    rec.position = 24'($urandom());
    rec.reserved = 8'(count);
    rec.payload  = {$urandom(), $urandom()};
    if (count < 64) rec.payload &= (64'd1 << count) - 1;
    return rec;
  endfunction

  // The records of one cycle, as the compare unit sends them. Records of a collected cycle
  // wait until the staging has room for all of them, counting nothing as leaving.
  function bit send_records(int c);
    int unsigned pick = $urandom_range(99);
    int unsigned count;
    bit          collected;
    fail_rec_t   first;
    fail_rec_t   second;
    if (pick < knobs.pair_percent) begin
      count     = 2;
      collected = 1'b1;
      first     = $urandom_range(1) ? random_record(c) : data_record(c);
      second    = data_record(c);
    end else if ($urandom_range(99) < knobs.data_percent) begin
      count     = 1;
      collected = 1'b1;
      first     = data_record(c);
    end else begin
      count     = 1;
      collected = knobs.calm || ($urandom_range(1) == 1);
      first     = random_record(c);
    end
    if (collected && (int'(vif.log_status[c].staged) + count > STAGE_DEPTH)) begin
      model.hit("collected records waiting for room");
      return 1'b0;
    end
    vif.rec_valid[c][0] = 1'b1;
    vif.rec[c][0]       = first;
    if (count == 2) begin
      vif.rec_valid[c][1] = 1'b1;
      vif.rec[c][1]       = second;
      model.hit("two records in one cycle");
    end
    return 1'b1;
  endfunction

  // Send one cycle of a directed job, holding collected records until they fit
  function bit send_scripted(int c, send_t entry);
    if (entry.collected && (int'(vif.log_status[c].staged) + int'(entry.count) > STAGE_DEPTH)) begin
      model.hit("collected records waiting for room");
      return 1'b0;
    end
    if (entry.count != 0) begin
      vif.rec_valid[c][0] = 1'b1;
      vif.rec[c][0]       = entry.first;
    end
    if (entry.count == 2) begin
      vif.rec_valid[c][1] = 1'b1;
      vif.rec[c][1]       = entry.second;
      model.hit("two records in one cycle");
    end
    return 1'b1;
  endfunction

  // Begin a job: pulse job_start and pick its length and cap
  function void begin_job(int c);
    int unsigned cap;
    cap = ($urandom_range(99) < knobs.cap_small_percent) ? $urandom_range(knobs.cap_max_small) :
        16'hFFFF;
    vif.chan_cfg[c].log_cap = 16'(cap);
    vif.job_start[c] = 1'b1;
    job_left[c] = $urandom_range(knobs.job_max, knobs.job_min);
    run_left[c] = $urandom_range(knobs.run_max, knobs.run_min);
    next_record[c] = cycle + 1 + $urandom_range(knobs.gap_max, knobs.gap_min) / 4;
    job_calm[c] = knobs.calm;
    phase[c] = JOB_RUN;
    model.job_start(c, cap, knobs.calm);
    model.jobs[c].keep_data = keep_data;
  endfunction

  // Drive one channel for this cycle
  function void drive_channel(int c);
    vif.job_start[c] = 1'b0;
    vif.rec_valid[c] = '0;
    case (phase[c])
      JOB_OFF: begin
        if (start_request[c] || (auto_jobs && !stopping && (cycle >= idle_until[c]))) begin
          if (start_request[c] || ($urandom_range(99) < knobs.active_percent)) begin
            begin_job(c);
          end else begin
            idle_until[c] = cycle + $urandom_range(knobs.gap_max, 1);
          end
          start_request[c] = 1'b0;
        end
      end
      JOB_RUN: begin
        if (directed) begin
          if (script[c].size() != 0) begin
            if (send_scripted(c, script[c][0])) script[c].delete(0);
          end else if (end_request[c]) begin
            end_request[c] = 1'b0;
            phase[c]       = JOB_END;
          end
        end else if ((job_left[c] == 0) || (stopping && $urandom_range(99) < 2)) begin
          phase[c] = JOB_END;
        end else if ((cycle >= next_record[c]) && send_records(c)) begin
          job_left[c]--;
          run_left[c]--;
          if (run_left[c] == 0) begin
            run_left[c]    = $urandom_range(knobs.run_max, knobs.run_min);
            next_record[c] = cycle + $urandom_range(knobs.gap_max, knobs.gap_min) + 1;
          end else begin
            next_record[c] = cycle + $urandom_range(knobs.spacing_max, knobs.spacing_min);
          end
        end
      end
      JOB_END: begin
        // Finish like DRAIN does, once nothing of the job is pending
        if (!vif.log_status[c].pending) begin
          model.job_end(c, vif.log_status[c]);
          phase[c]      = JOB_OFF;
          idle_until[c] = cycle + $urandom_range(knobs.idle_max, 1);
        end
      end
      default: ;
    endcase
  endfunction

  // Software: read the log at random and restart it after an error
  function void drive_software();
    vif.glob_cfg.log_restart = 1'b0;
    restart_pulse            = 1'b0;
    if (software_script.size() != 0) begin
      step_software(software_script[0]);
      software_script.delete(0);
      return;
    end
    if (log_request) begin
      // The pointers restart with the log, so nothing is read in this cycle
      apply_log();
    end else if (vif.wptr - rptr > model.ring_size()) begin
      model.fail($sformatf("LOG_WPTR %0d is more than a ring ahead of LOG_RPTR %0d", vif.wptr, rptr
                 ));
    end else if (read_all) begin
      read_all = 1'b0;
      if (vif.wptr != rptr) read_log(vif.wptr);
      model.hit("final read");
    end else if (!knobs.hold_reads && (vif.wptr != rptr) && ($urandom_range(
            999
        ) < knobs.read_permille)) begin
      read_log(rptr + $urandom_range(vif.wptr - rptr, 1));
    end
    if (vif.error && (cycle >= next_restart)) begin
      vif.glob_cfg.log_restart = 1'b1;
      restart_pulse            = 1'b1;
      next_restart             = cycle + $urandom_range(knobs.restart_wait_max, 1);
    end else if (!vif.error) begin
      next_restart = cycle + $urandom_range(knobs.restart_wait_max, 1);
    end
  endfunction

  // Apply one directed software cycle. A rise of EN writes LOG_RPTR = 0 with it.
  function void step_software(software_step_t step);
    if (step.read_all && (vif.wptr != rptr)) read_log(vif.wptr);
    if (step.en != model.log_en) begin
      vif.glob_cfg.log_en = step.en;
      model.log_en        = step.en;
      if (step.en) begin
        model.enable();
        if (!model.stopped) begin
          rptr                  = 0;
          model.rptr            = 0;
          vif.glob_cfg.log_rptr = '0;
        end
        model.hit("log enabled by a directed step");
      end
    end
  endfunction

  function void read_log(int unsigned new_rptr);
    model.read(new_rptr, bus.mem);
    rptr                  = new_rptr;
    vif.glob_cfg.log_rptr = new_rptr;
  endfunction

  // Outputs while the block is in reset
  function void check_reset();
    if (vif.awvalid || vif.wvalid || vif.bready || vif.error || (vif.wptr != 0)) begin
      model.fail("AXI outputs or log state not idle in reset");
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (vif.log_status[c] != '0)
        model.fail($sformatf("channel %0d status not clear in reset", c));
    end
    model.hit("reset check");
  endfunction

  // Compare this cycle's outputs with the model and the AXI rules
  function void check_outputs();
    log_status_t     status    [NUM_CHANNELS];
    longint unsigned total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      status[c] = vif.log_status[c];
      total += vif.log_status[c].overflow_count;
    end
    model.check_cycle(vif.wptr, vif.error, status);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (status[c].staged > STAGE_W'(STAGE_DEPTH)) begin
        model.fail($sformatf("channel %0d stages %0d records", c, status[c].staged));
      end
      if ((status[c].staged != '0) && !status[c].pending) begin
        model.fail($sformatf("channel %0d stages records without pending", c));
      end
      if (status[c].staged == STAGE_W'(STAGE_DEPTH)) model.hit("staging full");
    end

    if ((since_reset >= 2) && !vif.bready) model.fail("BREADY low out of reset");
    if (aw_held && !(vif.awvalid && (vif.awaddr == aw_addr_held) && (vif.awlen == aw_len_held))) begin
      model.fail("AW changed before it was accepted");
    end
    if (w_held && !(vif.wvalid && (vif.wdata == w_data_held) && (vif.wlast == w_last_held))) begin
      model.fail("W changed before it was accepted");
    end
    if (vif.awvalid && !aw_held) model.new_aw();
    if (vif.wvalid && (vif.wstrb != '1)) model.fail("WSTRB not all ones");

    // Note overflow that happens while the write channel is held
    if (vif.wvalid && bus.w_stalled() && (total > overflow_total)) model.hit("overflow in W stall");
    overflow_total = total;
  endfunction

  // Advance one cycle; called at every falling edge
  function void step();
    bit                aw_fire;
    bit                w_fire;
    bit                b_fire;
    int unsigned       index;
    rec_bits_t         records [$];
    bit          [1:0] resp;
    bus_b_t            b;

    cycle++;
    model.cycle = cycle;

    // Hold the block in reset on request, as the interconnect is
    if (reset_left != 0) begin
      reset_left--;
      if (!vif.rst_ni) check_reset();
      vif.rst_ni  = 1'b0;
      since_reset = 0;
      vif.job_start = '0;
      vif.rec_valid = '0;
      vif.awready   = 1'b0;
      vif.wready    = 1'b0;
      vif.bvalid    = 1'b0;
      bus.reset();
      model.reset();
      rptr                     = 0;
      vif.glob_cfg.log_rptr    = '0;
      vif.glob_cfg.log_restart = 1'b0;
      aw_held                  = 1'b0;
      w_held                   = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) phase[c] = JOB_OFF;
      return;
    end
    if (!vif.rst_ni) begin
      vif.rst_ni = 1'b1;
      if (record_after_reset) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          job_left[c] = 0;
          begin_job(c);
          vif.job_start[c] = 1'b0;
        end
      end
    end
    since_reset++;

    check_outputs();

    // Drive the memory side, software and channels
    bus.drive(cycle);
    vif.awready = bus.aw_ready;
    vif.wready  = bus.w_ready;
    vif.bvalid  = bus.b_valid;
    vif.bresp   = bus.b_resp;
    vif.bid     = '0;
    drive_software();
    if ((since_reset == 1) && record_after_reset) begin
      // The first cycle out of reset carries a record of every channel
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        vif.rec_valid[c][0] = 1'b1;
        vif.rec[c][0]       = random_record(c);
        job_left[c]         = $urandom_range(knobs.job_max, knobs.job_min);
        next_record[c]      = cycle + $urandom_range(knobs.spacing_max, knobs.spacing_min);
      end
      record_after_reset = 1'b0;
      model.hit("record in the first cycle after reset");
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) drive_channel(c);
    end

    // Tell the model what happens at the coming edge
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int k = 0; k < STAGE_DEPTH; k++) begin
        if (vif.rec_valid[c][k]) begin
          model.record(c, rec_bits_t'(vif.rec[c][k]), vif.log_status[c].truncated);
        end
      end
    end
    if (restart_pulse) begin
      bit refuse = (model.bursts.size() != 0) || vif.awvalid || vif.wvalid || !bus.idle();
      bit must = !refuse && (cycle - model.error_cycle >= 400) && (cycle - last_w_cycle >= 64);
      model.ask_restart(must, refuse);
    end
    aw_fire = vif.awvalid && vif.awready;
    w_fire  = vif.wvalid && vif.wready;
    b_fire  = vif.bvalid && vif.bready;
    if (aw_fire) begin
      model.aw(vif.awaddr, vif.awlen, vif.awid, vif.awsize, vif.awburst, vif.awcache, vif.awprot);
      bus.accept_aw(vif.awaddr, vif.awlen + 1);
    end
    if (w_fire) begin
      bus.accept_w(vif.wdata, vif.wlast);
      last_w_cycle = cycle;
      w_beats++;
    end
    while (bus.complete(cycle, index, records, resp)) model.burst_done(index, records);
    if (b_fire) begin
      b = bus.take_b();
      model.b(b.resp, cycle);
    end

    aw_held      = vif.awvalid && !vif.awready;
    w_held       = vif.wvalid && !vif.wready;
    aw_addr_held = vif.awaddr;
    aw_len_held  = vif.awlen;
    w_data_held  = vif.wdata;
    w_last_held  = vif.wlast;
  endfunction

  // Wait until every job has ended and the bus is quiet
  task automatic settle(int unsigned limit);
    int unsigned waited = 0;
    stopping = 1'b1;
    while (!quiet()) begin
      @(posedge vif.clk_i);
      waited++;
      if (waited > limit) begin
        model.fail($sformatf("log not quiet after %0d cycles", limit));
        break;
      end
    end
    stopping = 1'b0;
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) @(posedge vif.clk_i);
  endtask

  // Start one job on every channel in the mask
  task automatic run_jobs_async(bit [NUM_CHANNELS-1:0] mask);
    @(posedge vif.clk_i);
    for (int c = 0; c < NUM_CHANNELS; c++) start_request[c] = mask[c];
  endtask

  // Start one job on every channel in the mask and let every job run to its end
  task automatic run_jobs(bit [NUM_CHANNELS-1:0] mask, int unsigned limit);
    int unsigned waited = 0;
    @(posedge vif.clk_i);
    for (int c = 0; c < NUM_CHANNELS; c++) start_request[c] = mask[c];
    run(2);
    while (!all_off()) begin
      @(posedge vif.clk_i);
      waited++;
      if (waited > limit) begin
        model.fail($sformatf("jobs not finished after %0d cycles", limit));
        break;
      end
    end
    settle(limit);
  endtask

  // Read everything left and check the block is idle
  task automatic finish();
    settle(400000);
    read_all = 1'b1;
    run(3);
    if (bus.problems.size() != 0) begin
      foreach (bus.problems[i]) model.fail(bus.problems[i]);
    end
    run(2);
  endtask

  function void report();
    $display("checks after %0d cycles:", cycle);
    foreach (model.hits[name]) $display("  %s: %0d", name, model.hits[name]);
  endfunction
endclass
