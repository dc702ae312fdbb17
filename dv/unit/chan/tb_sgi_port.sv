// Port engine and capture sequencer testbench

module tb_sgi_port;
  import sgi_pkg::*;

  `include "port_model.svh"

  localparam int unsigned MAX_CYCLES = 4_000_000;

  // Random job shape
  class port_knobs;
    rand int unsigned steps;
    rand int unsigned shift_weight;
    rand int unsigned capture_weight;
    rand int unsigned update_weight;
    rand int unsigned idle_weight;
    rand int unsigned atspeed_weight;
    rand int unsigned boundary_weight;
    rand int unsigned parallel_percent;
    rand int unsigned change_percent;
    rand int unsigned max_divide;
    rand int unsigned max_count;
    rand int unsigned late_release;

    constraint c_steps {steps inside {[3 : 30]};}
    constraint c_weights {
      shift_weight inside {[10 : 50]};
      capture_weight inside {[0 : 15]};
      update_weight inside {[0 : 15]};
      idle_weight inside {[0 : 20]};
      atspeed_weight inside {[0 : 15]};
      boundary_weight inside {[0 : 20]};
    }
    constraint c_port {
      parallel_percent inside {[0 : 100]};
      change_percent inside {[0 : 60]};
      max_divide inside {[2 : 16]};
      max_divide dist {
        [2 :  4] :/ 2,
        [5 : 16] :/ 1
      };
      max_count inside {[1 : 24]};
    }
    constraint c_release {late_release inside {[0 : 40]};}
  endclass

  logic                   clk;
  logic                   rst_n;
  logic                   job_start;
  logic                   run;
  logic                   start;
  logic                   isolated;
  logic                   self_test;
  logic                   abort_now;
  logic                   job_abort;
  logic                   step_valid;
  step_t                  step;
  logic                   step_ready;
  logic                   rec_valid;
  record_t                rec;
  logic                   rec_ready;
  logic                   release_pulse;
  logic                   wrck;
  logic                   selectwir;
  logic                   shiftwr;
  logic                   capturewr;
  logic                   updatewr;
  logic                   wsi;
  logic                   wso;
  logic    [  PORT_W-1:0] wpi;
  logic    [  PORT_W-1:0] wpo;
  logic    [  DCMP_W-1:0] dcmp;
  logic                   beat_valid;
  beat_t                  beat;
  logic                   cap_start;
  logic    [         1:0] cap_pulses;
  logic    [         7:0] cap_spacing;
  logic                   cap_los;
  logic    [WINDOW_W-1:0] cap_window;
  logic                   port_end;
  logic                   port_abort;
  cause_e                 port_abort_cause;
  logic    [ COUNT_W-1:0] bwait_count;
  poll_param_t            poll_param;
  logic                   poll_taken;
  logic [RSP_FREE_W-1:0]  rsp_free;
  logic [ ATTEMPT_W-1:0]  poll_attempts;
  logic [    POLL_W-1:0]  poll_resp;
  logic [   COUNT_W-1:0]  hold_count;
  prpg_param_t            prpg_param;
  logic                   prpg_taken;
  logic [    PRPG_W-1:0]  prpg_state;
  logic                   occ_req;
  logic                   occ_ack;
  logic    [         1:0] occ_pulses;
  logic    [         7:0] occ_spacing;
  logic                   occ_los;
  logic                   cap_timeout;
  logic                   cap_idle;

  sgi_wport u_wport (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .run_i            (run),
      .start_i          (start),
      .isolated_i       (isolated),
      .self_test_i      (self_test),
      .job_abort_i      (job_abort),
      .step_valid_i     (step_valid),
      .step_i           (step),
      .step_ready_o     (step_ready),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_ready_o      (rec_ready),
      .pattern_release_i(release_pulse),
      .poll_param_i     (poll_param),
      .poll_taken_o     (poll_taken),
      .rsp_free_i       (rsp_free),
      .prpg_param_i     (prpg_param),
      .prpg_taken_o     (prpg_taken),
      .prpg_state_o     (prpg_state),
      .wrck_o           (wrck),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso),
      .wpi_o            (wpi),
      .wpo_i            (wpo),
      .dcmp_o           (dcmp),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .cap_start_o      (cap_start),
      .cap_pulses_o     (cap_pulses),
      .cap_spacing_o    (cap_spacing),
      .cap_los_o        (cap_los),
      .cap_window_o     (cap_window),
      .end_o            (port_end),
      .abort_o          (port_abort),
      .abort_cause_o    (port_abort_cause),
      .bwait_count_o    (bwait_count),
      .poll_attempts_o  (poll_attempts),
      .poll_resp_o      (poll_resp),
      .hold_count_o     (hold_count)
  );

  sgi_capseq u_capseq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .isolated_i   (isolated),
      .run_i        (run),
      .self_test_i  (self_test),
      .start_i      (cap_start),
      .pulses_i     (cap_pulses),
      .spacing_i    (cap_spacing),
      .los_i        (cap_los),
      .window_i     (cap_window),
      .occ_req_o    (occ_req),
      .occ_ack_i    (occ_ack),
      .occ_pulses_o (occ_pulses),
      .occ_spacing_o(occ_spacing),
      .occ_los_o    (occ_los),
      .timeout_o    (cap_timeout),
      .idle_o       (cap_idle)
  );

  // Abort cycle as the isolation controller gives it: a host abort or an exit
  // of the testbench, an abort of the port engine or a capture timeout
  assign job_abort = run && (abort_now || port_abort || cap_timeout);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  port_model   model;
  int unsigned jobs_run;
  int unsigned wrapper_errors;
  port_cycle_t last_trace     [$];
  int unsigned late_checks;

  // Step and record builders
  // Widths above the build's lanes are cut to MAX_PORT_W
  function automatic port_cfg_t make_cfg(bit parallel, int width, int divide, bit select_wir,
                                         logic [DCMP_W-1:0] level = '0,
                                         logic [DCMP_W-1:0] follow = '0);
    port_cfg_t cfg;
    cfg             = '0;
    cfg.dcmp_level  = level;
    cfg.dcmp_follow = follow;
    cfg.parallel   = parallel;
    cfg.width      = WIDTH_W'(!parallel ? 1 : (width > MAX_PORT_W) ? MAX_PORT_W : width);
    cfg.div        = DIV_W'(divide);
    cfg.select_wir = select_wir;
    return cfg;
  endfunction

  function automatic step_t make_step(step_kind_e kind, port_cfg_t cfg, int count = 1,
                                      int pattern = 0);
    step_t result;
    result         = '0;
    result.kind    = kind;
    result.port    = cfg;
    result.count   = SHIFT_COUNT_W'(count);
    result.pattern = PATTERN_W'(pattern);
    result.error   = CAUSE_DONE;
    result.bounds  = BOUND_W'(kind == STEP_BOUNDARY);
    return result;
  endfunction

  // A step with boundaries folded in front of it, or a boundary entry for a whole run
  function automatic step_t fold(step_t step, int bounds);
    step_t result;
    result        = step;
    result.bounds = BOUND_W'(bounds);
    return result;
  endfunction

  function automatic step_t make_shift(port_cfg_t cfg, int count, bit respond, int pattern,
                                       bit collect = 1'b0);
    step_t result;
    result         = make_step(STEP_SHIFT, cfg, count, pattern);
    result.respond = respond;
    result.collect = collect;
    return result;
  endfunction

  function automatic step_t make_atspeed(port_cfg_t cfg, int window, bit los, int pulses,
                                         int spacing, int pattern);
    step_t result;
    result         = make_step(STEP_ATSPEED, cfg, 1, pattern);
    result.window  = WINDOW_W'(window);
    result.los     = los;
    result.pulses  = 2'(pulses);
    result.spacing = 8'(spacing);
    return result;
  endfunction

  function automatic step_t make_error(port_cfg_t cfg, cause_e cause);
    step_t result;
    result       = make_step(STEP_ERROR, cfg);
    result.error = cause;
    return result;
  endfunction

  function automatic port_cfg_t random_cfg(int parallel_percent, int max_divide);
    bit parallel;
    parallel = ($urandom_range(99) < parallel_percent);
    return make_cfg(
        parallel,
        $urandom_range(
            MAX_PORT_W, 1
        ),
        $urandom_range(
            max_divide, 2
        ),
        1'($urandom_range(
            3) == 0),
        ($urandom_range(2) == 0) ? '0 : DCMP_W'($urandom()),
        ($urandom_range(2) == 0) ? '0 : DCMP_W'($urandom())
    );
  endfunction

  // One record: fills, masks of every mode, lanes above the width masked
  function automatic record_t random_rec(port_cfg_t cfg, int mask_mode, bit expect_valid);
    record_t              result;
    logic    [PORT_W-1:0] lanes;
    lanes               = port_lanes(cfg.width);
    result.stim         = $urandom() & lanes;
    result.expect_bits  = $urandom() & lanes;
    result.expect_valid = expect_valid;
    case (mask_mode)
      0: result.mask = '0;
      1: result.mask = 32'h0000_f0f0;
      2: result.mask = $urandom();
      default: result.mask = '1;
    endcase
    result.mask |= ~lanes;
    return result;
  endfunction

  function automatic void add_shift(port_job job, port_cfg_t cfg, int count, bit respond,
                                    int pattern, bit collect = 1'b0);
    int mask_mode;
    bit expect_valid;
    bit fill;
    record_t fill_rec;
    mask_mode    = $urandom_range(3);
    expect_valid = $urandom_range(1);
    fill         = ($urandom_range(4) == 0);
    fill_rec     = random_rec(cfg, mask_mode, expect_valid);
    job.add_step(make_shift(cfg, count, respond, pattern, collect));
    for (int i = 0; i < count; i++) begin
      job.add_rec(fill ? fill_rec : random_rec(
                  cfg, (mask_mode == 2) ? $urandom_range(3) : mask_mode, expect_valid));
    end
  endfunction

  function automatic void add_atspeed(port_job job, port_cfg_t cfg, int window, bit los, int delay,
                                      int hold, int pattern);
    job.add_step(make_atspeed(cfg, window, los, $urandom_range(3), $urandom_range(255), pattern));
    if (los) begin
      job.add_rec(random_rec(cfg, 0, 1'b0));
    end
    job.occ_delay.push_back(delay);
    job.occ_hold.push_back(hold);
  endfunction

  // POLL steps, their parameters, and the status the wrapper captures
  function automatic poll_param_t make_poll(logic [31:0] fill, logic [31:0] expect_bits,
                                            logic [31:0] mask, int interval, int limit,
                                            bit update);
    poll_param_t result;
    result.fill        = fill;
    result.expect_bits = expect_bits;
    result.mask        = mask;
    result.interval    = INTERVAL_W'(interval);
    result.limit       = ATTEMPT_W'(limit);
    result.update      = update;
    return result;
  endfunction

  function automatic void add_poll(port_job job, port_cfg_t cfg, int count, poll_param_t param,
                                   int pattern = 0);
    job.add_step(make_step(STEP_POLL, cfg, count, pattern));
    job.polls.push_back(param);
    job.bist_width = int'(cfg.width);
  endfunction

  function automatic void set_status(port_job job, int from, logic [31:0] value);
    job.status_from.push_back(from);
    job.status_value.push_back(value);
  endfunction

  // Attempt length from the specification: D (1 + N + 2U) + G_POLL
  function automatic int attempt_length(int divide, int count, bit update);
    return divide * (1 + count + 2 * int'(update)) + int'(G_POLL);
  endfunction

  // Run one job as the channel would: PREP, RUN, DRAIN, RELEASE
  task automatic run_job(port_job job);
    port_cycle_t trace              [$];
    port_cycle_t now;
    int          cycle;
    int          step_index;
    int          rec_index;
    int          release_index;
    int          occ_index;
    int          ack_rise;
    int          ack_fall;
    bit          occ_busy;
    bit          run_next;
    bit          dispatch_cancelled;
    bit          iso_next;
    bit          ack_next;
    int          run_low;
    int          drain_done;
    int          limit;
    port_wrapper wrapper;
    int          bad;
    int          errors_before;
    int          poll_index;
    int          prpg_index;
    int          queued;
    logic [31:0] bist_reg;
    logic        wrck_before;
    bit          sample_at  [int];
    bit          exact;

    errors_before = model.errors;

    // Make pushes monotone, as a queue delivers them
    for (int i = 1; i < job.step_push.size(); i++) begin
      if (job.step_push[i] < job.step_push[i-1]) job.step_push[i] = job.step_push[i-1];
    end
    for (int i = 1; i < job.rec_push.size(); i++) begin
      if (job.rec_push[i] < job.rec_push[i-1]) job.rec_push[i] = job.rec_push[i-1];
    end

    model.plan(job, 1'b0);
    limit              = model.budget(job);

    // Where no hold can move the schedule, the status shows only in the POLL
    // sample cycles of the plan, so that a sample in another cycle is caught
    exact = (job.queue_init == 0) && (job.pop_stop_from.size() == 0);
    foreach (model.poll_samples[i]) sample_at[model.poll_samples[i].cycle] = 1'b1;
    cycle              = 0;
    step_index         = 0;
    rec_index          = 0;
    release_index      = 0;
    occ_index          = 0;
    occ_busy           = 1'b0;
    ack_rise           = -1;
    ack_fall           = -1;
    run_next           = 1'b0;
    iso_next           = 1'b0;
    ack_next           = (job.ack_high_until >= 0);
    run_low            = -1;
    drain_done         = -1;
    dispatch_cancelled = 1'b0;
    poll_index         = 0;
    prpg_index         = 0;
    queued             = job.queue_init;
    bist_reg           = '0;
    wrck_before        = 1'b0;
    limit += job.hold_slack;
    job.free_seen.delete();

    forever begin
      // Inputs of this cycle
      job_start <= (cycle == 0);
      start <= (cycle == job.start_at) && !dispatch_cancelled;
      run <= run_next;
      isolated <= iso_next && !job.self_test;
      self_test <= job.self_test;
      abort_now <= (cycle == job.abort_at) || (job.iso_drop_at >= 0 && cycle == job.iso_drop_at + 1)
                   || (cycle >= limit);
      release_pulse <= (release_index < job.releases.size())
                       && (job.releases[release_index] == cycle);
      step_valid    <= (run_low < 0 || cycle <= run_low) && (step_index < job.steps.size())
                       && (job.step_push[step_index] <= cycle);
      step <= (step_index < job.steps.size()) ? job.steps[step_index] : '0;
      rec_valid     <= (run_low < 0 || cycle <= run_low) && (rec_index < job.recs.size())
                       && (job.rec_push[rec_index] <= cycle);
      rec <= (rec_index < job.recs.size()) ? job.recs[rec_index] : '0;
      wso <= 1'($urandom());
      wpo <= $urandom();
      // A BIST status register behind the wrapper: lanes below W show its low bits
      if (job.bist_width > 0 && (!exact || sample_at.exists(cycle))) begin
        wso <= bist_reg[0];
        wpo <= ($urandom() & ~port_lanes(WIDTH_W'(job.bist_width)))
            | (bist_reg & port_lanes(WIDTH_W'(job.bist_width)));
      end
      occ_ack <= ack_next;
      poll_param <= (poll_index < job.polls.size()) ? job.polls[poll_index] : '0;
      // The PRPG register holds the next load until it is taken, and noise after the last
      prpg_param <= (prpg_index < job.prpgs.size()) ? job.prpgs[prpg_index] :
          prpg_param_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      rsp_free <= RSP_FREE_W'(RSP_QUEUE_DEPTH - queued);
      @(posedge clk);

      // Record the cycle
      now.job_start     = job_start;
      now.run           = run;
      now.start         = start;
      now.isolated      = isolated;
      now.job_abort     = job_abort;
      now.release_pulse = release_pulse;
      now.wso           = wso;
      now.wpo           = wpo;
      now.ack           = occ_ack;
      now.dcmp          = dcmp;
      now.wrck          = wrck;
      now.selectwir     = selectwir;
      now.shiftwr       = shiftwr;
      now.capturewr     = capturewr;
      now.updatewr      = updatewr;
      now.wsi           = wsi;
      now.wpi           = wpi;
      now.beat_valid    = beat_valid;
      now.beat          = beat;
      now.cap_start     = cap_start;
      now.cap_pulses    = cap_pulses;
      now.cap_spacing   = cap_spacing;
      now.cap_los       = cap_los;
      now.cap_window    = cap_window;
      now.occ_req       = occ_req;
      now.occ_pulses    = occ_pulses;
      now.occ_spacing   = occ_spacing;
      now.occ_los       = occ_los;
      now.timeout       = cap_timeout;
      now.cap_idle      = cap_idle;
      now.end_pulse     = port_end;
      now.abort_pulse   = port_abort;
      now.abort_cause   = port_abort_cause;
      now.bwait         = bwait_count;
      now.poll_taken    = poll_taken;
      now.poll_attempts = poll_attempts;
      now.poll_resp     = poll_resp;
      now.hold_count    = hold_count;
      now.rsp_free      = rsp_free;
      now.prpg_taken    = prpg_taken;
      now.prpg_state    = prpg_state;
      trace.push_back(now);
      job.free_seen.push_back(int'(rsp_free));

      // Transfers at this edge
      if (step_valid && step_ready) step_index++;
      if (rec_valid && rec_ready) rec_index++;
      if (release_pulse) release_index++;
      if (poll_taken) poll_index++;
      if (prpg_taken) prpg_index++;

      // Response queue: one entry leaves unless pops are stopped, and a beat
      // needs a free entry without counting on the pop of its own cycle
      if (beat_valid && queued >= RSP_QUEUE_DEPTH) begin
        $error("%s cycle %0d: response queue overflow, a beat with %0d queued", job.name, cycle,
               queued);
        model.errors++;
      end
      if (queued > 0 && !job.pop_stopped(cycle)) queued--;
      if (beat_valid) queued++;

      // The wrapper captures the status, or shifts it by W, where WRCK rises
      if (wrck && !wrck_before && capturewr) begin
        bist_reg = job.status(cycle);
      end else if (wrck && !wrck_before && shiftwr && job.bist_width > 0) begin
        bist_reg = bist_reg >> job.bist_width;
      end
      wrck_before = wrck;

      // Clock controller: answer each request after its delay
      if (!occ_busy && occ_req) begin
        occ_busy = 1'b1;
        ack_rise = cycle + ((occ_index < job.occ_delay.size()) ? job.occ_delay[occ_index] : 2);
        ack_fall = ack_rise + ((occ_index < job.occ_hold.size()) ? job.occ_hold[occ_index] : 2);
        occ_index++;
      end
      ack_next = (occ_busy && cycle + 1 >= ack_rise && cycle + 1 < ack_fall)
              || (cycle + 1 <= job.ack_high_until);
      if (occ_busy && cycle + 1 >= ack_fall && !occ_req) begin
        occ_busy = 1'b0;
      end

      // Isolation controller: run from start until an end, abort or timeout
      // An abort before dispatch means the job never runs
      if (job.abort_at >= 0 && cycle >= job.abort_at && cycle < job.start_at) begin
        dispatch_cancelled = 1'b1;
      end
      if (cycle + 1 == job.start_at && !dispatch_cancelled) begin
        run_next = 1'b1;
      end else if (run_next && (port_end || port_abort || cap_timeout || cycle == job.abort_at
                                || cycle == job.iso_drop_at + 1 || cycle >= limit)) begin
        run_next = 1'b0;
      end
      if (run_low < 0 && cycle >= job.start_at && !run) begin
        run_low = cycle;
      end
      if (cycle >= limit && run_low < 0 && job.abort_at < 0) begin
        $error("%s: no end by cycle %0d", job.name, cycle);
        model.errors++;
      end
      iso_next = (cycle + 1 >= 2) && !(job.iso_drop_at >= 0 && cycle + 1 >= job.iso_drop_at)
              && !(drain_done >= 0);
      if (run_low >= 0 && drain_done < 0 && cap_idle && cycle >= run_low + 3) begin
        drain_done = cycle;
      end
      cycle++;
      if (drain_done >= 0 && cycle >= drain_done + 3) begin
        break;
      end
      if (cycle > limit + 20000) begin
        $error("%s: drain never finished", job.name);
        model.errors++;
        break;
      end
    end

    // Lay the schedule out again with the free counts the engine saw
    model.plan(job);
    errors_before = model.errors;
    model.check(job, trace);
    if (model.errors != errors_before) begin
      job.show();
    end

    // Check that a self-test job leaves the wrapper untouched
    if (job.self_test) begin
      wrapper = new(job.wir_length);
      wrapper.watch(trace);
      if (wrapper.taken.size() != 0 || wrapper.wir !== '0) begin
        $error("%s: the wrapper took %0d shift values and holds WIR %h in self-test", job.name,
               wrapper.taken.size(), wrapper.wir);
        job.show();
        wrapper_errors++;
      end
      model.wrapper_checks++;
    end

    // Wrapper view of a job that ran to END with isolation held
    if (!job.self_test && model.stop_is_end && run_low >= model.stop_at
        && (job.iso_drop_at < 0 || job.iso_drop_at > model.stop_at)) begin
      wrapper = new(job.wir_length);
      wrapper.watch(trace);
      bad = wrapper.compare(model.stims, job.name);
      if (job.wir_length > 0 && wrapper.wir !== job.wir_expect) begin
        $error("%s: WIR holds %h, expected %h", job.name, wrapper.wir, job.wir_expect);
        bad++;
      end
      if (bad != 0) begin
        job.show();
      end
      wrapper_errors += bad;
      model.wrapper_checks++;
    end
    last_trace = trace;
    jobs_run++;
  endtask

  // Every divide with every step kind, serial and parallel
  task automatic test_divides();
    port_job   job;
    port_cfg_t cfg;
    for (int divide = 2; divide <= 16; divide++) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        job = new($sformatf("divide %0d parallel %0d", divide, parallel));
        cfg = make_cfg(parallel, 5, divide, 1'b0);
        job.add_step(make_step(STEP_IDLE, cfg, 3));
        add_shift(job, cfg, 3, 1'b1, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        job.add_step(make_step(STEP_UPDATE, cfg));
        add_atspeed(job, cfg, 6 + divide, 1'b0, 2, 2, 0);
        add_atspeed(job, cfg, 5, 1'b1, 1, 3, 0);
        cfg.select_wir = 1'b1;
        add_shift(job, cfg, 2, 1'b0, 0);
        job.add_step(make_step(STEP_UPDATE, cfg));
        cfg.select_wir = 1'b0;
        job.add_step(make_step(STEP_IDLE, cfg, 1));
        add_shift(job, cfg, 4, 1'b1, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        job.add_step(make_step(STEP_END, cfg));
        run_job(job);
      end
    end
  endtask

  // Every port width, with chains that do not fill the last period
  task automatic test_widths();
    port_job   job;
    port_cfg_t cfg;
    for (int width = 1; width <= MAX_PORT_W; width++) begin
      job = new($sformatf("width %0d", width));
      cfg = make_cfg(1'b1, width, $urandom_range(6, 2), 1'b0);
      add_shift(job, cfg, $urandom_range(7, 1), 1'b1, width);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      add_shift(job, cfg, $urandom_range(5, 1), 1'b1, width);
      cfg = make_cfg(1'b0, 1, $urandom_range(5, 2), 1'b0);
      add_shift(job, cfg, 3, 1'b1, width);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
    end
  endtask

  // WIR loads with core-specific opcodes, then a data shift
  task automatic test_wir();
    port_job          job;
    port_cfg_t        cfg;
    int               lengths [5] = '{3, 5, 8, 12, 31};
    logic      [31:0] opcode;
    record_t          bit_rec;
    foreach (lengths[i]) begin
      opcode = $urandom() & ((32'd1 << lengths[i]) - 1);
      job = new($sformatf("wir length %0d opcode %h", lengths[i], opcode));
      job.wir_length = lengths[i];
      job.wir_expect = opcode;
      cfg = make_cfg(1'b0, 1, 2 + i * 3, 1'b1);
      job.add_step(make_step(STEP_SHIFT, cfg, lengths[i]));
      for (int b = 0; b < lengths[i]; b++) begin
        bit_rec         = '0;
        bit_rec.stim[0] = opcode[b];
        bit_rec.mask    = '1;
        job.add_rec(bit_rec);
      end
      job.add_step(make_step(STEP_UPDATE, cfg));
      cfg.select_wir = 1'b0;
      cfg.parallel   = 1'b1;
      cfg.width      = WIDTH_W'(lengths[i] % MAX_PORT_W + 1);
      add_shift(job, cfg, 6, 1'b1, 1);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      add_shift(job, cfg, 6, 1'b1, 1);
      job.add_step(make_step(STEP_UPDATE, cfg));
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
    end
  endtask

  // Boundaries: credited, late, never released, and a step that arrives late
  task automatic test_boundaries();
    port_job   job;
    port_cfg_t cfg;
    int        late[6] = '{0, 1, 2, 3, 9, 40};
    cfg = make_cfg(1'b1, 4, 3, 1'b0);

    // First entry a boundary, released before start
    job = new("boundary at start");
    job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 7));
    add_shift(job, cfg, 4, 1'b1, 7);
    job.add_step(make_step(STEP_END, cfg));
    job.releases.push_back(4);
    run_job(job);

    // A boundary whose release comes around the time it is reached
    foreach (late[i]) begin
      job = new($sformatf("boundary release late by %0d", late[i]));
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 1));
      add_shift(job, cfg, 3, 1'b1, 1);
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 2));
      add_shift(job, cfg, 2, 1'b1, 2);
      job.add_step(make_step(STEP_IDLE, cfg, 1));
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 3));
      job.add_step(make_step(STEP_IDLE, cfg, 2));
      job.add_step(make_step(STEP_END, cfg));
      job.releases.push_back(3);
      job.releases.push_back(job.start_at + 3 + 9 - 3 + late[i]);
      job.releases.push_back(job.start_at + 3 + 9 + 6 + late[i] + 1 - 3 + late[i]);
      run_job(job);
    end

    // Two boundaries in a row behind a long step
    job = new("two boundaries");
    job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 1));
    add_shift(job, cfg, 5, 1'b1, 1);
    job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 2));
    job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 3));
    add_shift(job, cfg, 2, 1'b1, 3);
    job.add_step(make_step(STEP_END, cfg));
    job.releases.push_back(2);
    job.releases.push_back(5);
    job.releases.push_back(6);
    run_job(job);

    // The step after a credited boundary is decoded late
    foreach (late[i]) begin
      job = new($sformatf("step after boundary late by %0d", late[i]));
      add_shift(job, cfg, 2, 1'b0, 0);
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 4));
      job.add_step(make_step(STEP_CAPTURE, cfg), job.start_at + 3 + 6 - 2 + late[i]);
      job.add_step(make_step(STEP_END, cfg), job.start_at + 3 + 6 - 2 + late[i]);
      job.releases.push_back(5);
      run_job(job);
    end

    // A boundary that is never released, ended by a host abort
    job = new("boundary never released");
    add_shift(job, cfg, 2, 1'b1, 0);
    job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 9));
    add_shift(job, cfg, 2, 1'b1, 9);
    job.add_step(make_step(STEP_END, cfg));
    job.abort_at = job.start_at + 60;
    run_job(job);
  endtask

  // The schedule of a job must have exactly the given wait cycles
  function automatic void expect_waits(port_job job, int unsigned got, int unsigned want);
    if (got != want) begin
      $error("%s: the schedule has %0d wait cycles, expected %0d", job.name, got, want);
      model.errors++;
    end
  endfunction

  // Boundaries folded into a step or queued as one entry for a whole run
  task automatic test_folds();
    port_job   job;
    port_cfg_t cfg;
    int        runs   [5] = '{2, 3, 8, 12, 255};
    int        late   [5] = '{0, 1, 2, 3, 9};
    int        first;
    int        waits;
    cfg = make_cfg(1'b1, 4, 2, 1'b0);

    // A run right behind one-cycle steps, folded into the step after it or
    // queued as one entry, with every credit in well before
    foreach (runs[r]) begin
      for (int entry = 0; entry < 2; entry++) begin
        job = new($sformatf("run of %0d %s", runs[r], entry ? "as one entry" : "folded"));
        job.add_step(make_step(STEP_IDLE, cfg, 4));
        add_shift(job, cfg, 1, 1'b1, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        job.add_step(make_step(STEP_IDLE, cfg, 1));
        job.add_step(make_step(STEP_IDLE, cfg, 1));
        if (entry) job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, runs[r]), runs[r]));
        add_shift(job, cfg, 1, 1'b1, runs[r]);
        if (!entry) job.steps[$] = fold(job.steps[$], runs[r]);
        job.add_step(make_step(STEP_IDLE, cfg, 1, runs[r]));
        job.add_step(make_step(STEP_CAPTURE, cfg, 1, runs[r]));
        job.add_step(make_step(STEP_END, cfg));
        for (int b = 0; b < runs[r]; b++) job.releases.push_back(2 + b);
        job.start_at = runs[r] + 4;
        waits = model.waits_seen;
        run_job(job);
        expect_waits(job, model.waits_seen - waits, 0);
      end
    end

    // The third boundary of a folded run of five is released late
    foreach (late[i]) begin
      job = new($sformatf("third of five released late by %0d", late[i]));
      job.add_step(make_step(STEP_IDLE, cfg, 1));
      job.add_step(make_step(STEP_CAPTURE, cfg));
      job.add_step(make_step(STEP_IDLE, cfg, 1));
      job.add_step(fold(make_step(STEP_IDLE, cfg, 2, 5), 5));
      job.add_step(make_step(STEP_CAPTURE, cfg, 1, 5));
      job.add_step(make_step(STEP_END, cfg));
      first = job.start_at + 3 + 4 - 3;
      job.releases.push_back(2);
      job.releases.push_back(3);
      job.releases.push_back(first + late[i] - 2);
      job.releases.push_back(first + late[i] - 1);
      job.releases.push_back(first + late[i]);
      waits = model.waits_seen;
      run_job(job);
      expect_waits(job, model.waits_seen - waits, late[i]);
    end

    // Runs longer than the pending count holds, paid off while they wait
    job = new("three entries of 200 and a step of 10");
    for (int e = 0; e < 3; e++) job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, e + 1), 200));
    job.add_step(fold(make_step(STEP_IDLE, cfg, 3, 4), 10));
    job.add_step(make_step(STEP_CAPTURE, cfg, 1, 4));
    job.add_step(make_step(STEP_END, cfg));
    for (int b = 0; b < 610; b++) job.releases.push_back(2 + b);
    run_job(job);
    job = new("entries of 200 behind a held step");
    job.add_step(make_step(STEP_IDLE, cfg, 300));
    job.add_step(make_step(STEP_CAPTURE, cfg));
    for (int e = 0; e < 3; e++) job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, e + 1), 200));
    job.add_step(make_step(STEP_IDLE, cfg, 1, 3));
    job.add_step(make_step(STEP_END, cfg));
    for (int b = 0; b < 600; b++) job.releases.push_back(2 + b);
    run_job(job);

    // A step behind a boundary entry arrives late and is waited for; one with
    // its boundaries folded in and nothing queued ahead underruns
    foreach (late[i]) begin
      job = new($sformatf("step behind an entry of 3 late by %0d", late[i]));
      job.add_step(make_step(STEP_IDLE, cfg, 2));
      job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, 1), 3));
      job.add_step(fold(make_step(STEP_IDLE, cfg, 1, 2), 2), job.start_at + 3 + 2 - 2 + late[i]);
      job.add_step(make_step(STEP_END, cfg), job.start_at + 3 + 2 - 2 + late[i]);
      for (int b = 0; b < 5; b++) job.releases.push_back(2 + b);
      run_job(job);
      job = new($sformatf("folded step late by %0d", late[i]));
      job.add_step(make_step(STEP_IDLE, cfg, 2));
      job.add_step(fold(make_step(STEP_IDLE, cfg, 1, 2), 2), job.start_at + 3 + 2 - 2 + late[i]);
      job.add_step(make_step(STEP_END, cfg), job.start_at + 3 + 2 - 2 + late[i]);
      for (int b = 0; b < 2; b++) job.releases.push_back(2 + b);
      run_job(job);
    end
  endtask

  // Missing steps and records inside a pattern
  task automatic test_underrun();
    port_job   job;
    port_cfg_t cfg;
    int        near[5] = '{-4, -3, -2, -1, 0};
    cfg = make_cfg(1'b0, 1, 4, 1'b0);

    // The queue runs dry after a step
    job = new("step missing");
    add_shift(job, cfg, 3, 1'b1, 0);
    job.add_step(make_step(STEP_IDLE, cfg, 5));
    run_job(job);

    // A step decoded around the cycle it is due
    foreach (near[i]) begin
      job = new($sformatf("step pushed %0d from due", near[i]));
      add_shift(job, cfg, 3, 1'b1, 0);
      job.add_step(make_step(STEP_CAPTURE, cfg), job.start_at + 3 + 12 + near[i]);
      job.add_step(make_step(STEP_END, cfg), job.start_at + 3 + 12 + near[i]);
      run_job(job);
    end

    // A record arriving around its period
    foreach (near[i]) begin
      job = new($sformatf("record pushed %0d from due", near[i]));
      add_shift(job, cfg, 4, 1'b1, 0);
      job.rec_push[2] = job.start_at + 3 + 8 + near[i];
      job.rec_push[3] = job.rec_push[2];
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
    end

    // The launch record of an LOS capture is missing
    job = new("launch record missing");
    add_shift(job, cfg, 2, 1'b0, 0);
    job.add_step(make_atspeed(cfg, 8, 1'b1, 0, 3, 0));
    job.occ_delay.push_back(2);
    job.occ_hold.push_back(2);
    job.add_step(make_step(STEP_END, cfg));
    run_job(job);

    // Program errors take effect where the instruction would have run
    job = new("illegal instruction");
    add_shift(job, cfg, 2, 1'b1, 0);
    job.add_step(make_error(cfg, CAUSE_ILLEGAL_INSTR));
    run_job(job);
    job = new("length error");
    job.add_step(make_step(STEP_IDLE, cfg, 4));
    job.add_step(make_error(cfg, CAUSE_LENGTH_ERROR));
    run_job(job);
  endtask

  // A SHIFT or LOS capture behind no boundary (0), a boundary entry (1) or a
  // folded boundary (2), late for its first record or its push. The late
  // job's expected pins are the model's plan of the in-time job with a
  // boundary wait put in at the due cycle T, as the boundary rule gives.
  function automatic port_job late_job(string name, int divide, bit los, int count,
                                       int boundary, int step_late, int first_late,
                                       int second_late, int release_at);
    port_job   job;
    port_cfg_t cfg;
    record_t   record;
    int        due;
    int        index;
    cfg = make_cfg(1'b1, 3, divide, 1'b1, 4'b0101, 4'b0010);
    job = new(name);

    // Lead in with IDLE 4 and a CAPTURE, so the step is due in T = start + 7 + D
    job.add_step(make_step(STEP_IDLE, cfg, 4));
    job.add_step(make_step(STEP_CAPTURE, cfg));
    due = job.start_at + 3 + 4 + divide;
    if (boundary == 1) job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 6));
    cfg.select_wir = 1'b0;
    cfg.dcmp_level = 4'b1000;
    if (los) begin
      job.add_step(make_atspeed(cfg, 6, 1'b1, 1, 9, 6));
      job.occ_delay.push_back(1);
      job.occ_hold.push_back(2);
    end else begin
      job.add_step(make_shift(cfg, count, 1'b1, 6));
    end
    if (boundary == 2) job.steps[$] = fold(job.steps[$], 1);

    // Show the step and its first record at the queue head two cycles before
    // T when in time, as a push three cycles and an issue four cycles before
    // T give in the channel
    index = job.steps.size() - 1;
    job.step_push[index] = due - 2 + step_late;
    for (int i = 0; i < (los ? 1 : count); i++) begin
      record              = '0;
      record.stim         = PORT_W'(3'b101 ^ i);
      record.expect_bits  = PORT_W'(3'b011);
      record.expect_valid = !los;
      record.mask         = ~port_lanes(cfg.width);
      job.add_rec(record);
    end
    job.rec_push[0] = due - 2 + first_late;
    if (count > 1) job.rec_push[1] = due - 2 + divide + second_late;
    job.add_step(make_step(STEP_CAPTURE, cfg));
    job.add_step(make_step(STEP_END, cfg));
    if (boundary != 0) job.releases.push_back(release_at);
    return job;
  endfunction

  function automatic void late_fail(port_job job, string text);
    $error("%s: %s", job.name, text);
    model.errors++;
  endfunction

  // Run the in-time job, then the late one, and compare the late trace with
  // the in-time plan shifted by the wait. A case that underruns is checked
  // for its abort cycle instead.
  task automatic run_late(port_job on_time, port_job late, int due, int wait_cycles,
                          int underrun_at);
    port_sched_t plan    [$];
    port_sched_t want;
    port_cycle_t now;
    int          stop_at;
    int          aborts;
    int          last;
    bit          at_speed;
    bit          want_start;

    // The in-time job runs to END without a wait, against the model
    run_job(on_time);
    plan    = model.sched;
    stop_at = model.stop_at;
    if (!model.stop_is_end || stop_at <= due || last_trace.size() <= stop_at
        || last_trace[stop_at].bwait != '0) begin
      late_fail(on_time, "the in-time job does not end without a wait");
      return;
    end
    run_job(late);
    late_checks++;

    // An underrun: one abort, in the cycle the step or period was due, and no end
    if (underrun_at >= 0) begin
      aborts = 0;
      foreach (last_trace[c]) begin
        if (last_trace[c].end_pulse) late_fail(late, $sformatf("end in cycle %0d", c));
        if (last_trace[c].abort_pulse) begin
          aborts++;
          if (c != underrun_at || last_trace[c].abort_cause != CAUSE_UNDERRUN) begin
            late_fail(late, $sformatf("abort cause %0d in cycle %0d, expected UNDERRUN in %0d",
                                      last_trace[c].abort_cause, c, underrun_at));
          end
        end
      end
      if (aborts != 1) late_fail(late, $sformatf("%0d aborts, expected one", aborts));
      if (last_trace[$].bwait != COUNT_W'(wait_cycles)) begin
        late_fail(late, $sformatf("BWAIT %0d, expected %0d", last_trace[$].bwait, wait_cycles));
      end
      return;
    end

    // A wait: the in-time plan before T, a boundary wait of the given length
    // from T with the level of the CAPTURE before, then the plan shifted
    last = stop_at + wait_cycles;
    if (last_trace.size() <= last) begin
      late_fail(late, "the trace ends before the shifted end");
      return;
    end
    for (int c = 3; c <= last; c++) begin
      now = last_trace[c];
      if (c < due) begin
        want = plan[c];
      end else if (c < due + wait_cycles) begin
        want           = plan[due-1];
        want.wrck      = 1'b0;
        want.shiftwr   = 1'b0;
        want.capturewr = 1'b0;
        want.updatewr  = 1'b0;
        want.dcmp      = 4'b0101;
      end else if (c - wait_cycles < stop_at) begin
        want = plan[c-wait_cycles];
      end else begin
        want = '0;
      end
      if ({now.wrck, now.selectwir, now.shiftwr, now.capturewr, now.updatewr, now.wsi, now.wpi,
           now.dcmp}
          !== {want.wrck, want.selectwir, want.shiftwr, want.capturewr, want.updatewr, want.wsi,
               want.wpi, want.dcmp}) begin
        late_fail(late, $sformatf(
                  "cycle %0d: pins differ from the in-time plan with %0d wait cycles at %0d", c,
                  wait_cycles, due));
        break;
      end
      if (now.abort_pulse || (now.end_pulse != (c == last))) begin
        late_fail(late, $sformatf("cycle %0d: end %b, abort %b", c, now.end_pulse,
                                  now.abort_pulse));
      end
    end

    // The first cycle of the step and the wait count
    for (int c = due; c <= last; c++) begin
      if (last_trace[c].shiftwr) begin
        if (c != due + wait_cycles) begin
          late_fail(late, $sformatf("the step begins in cycle %0d, expected %0d", c,
                                    due + wait_cycles));
        end
        break;
      end
    end
    if (last_trace[last].bwait != COUNT_W'(wait_cycles)) begin
      late_fail(late, $sformatf("BWAIT %0d at the end, expected %0d", last_trace[last].bwait,
                                wait_cycles));
    end

    // An LOS capture is announced once, in the cycle before it begins
    at_speed = 1'b0;
    foreach (late.steps[i]) begin
      if (late.steps[i].kind == STEP_ATSPEED) at_speed = 1'b1;
    end
    for (int c = 0; c <= last; c++) begin
      want_start = (c == due + wait_cycles - 1) && at_speed;
      if (last_trace[c].cap_start !== want_start) begin
        late_fail(late, $sformatf("cap_start %b in cycle %0d", last_trace[c].cap_start, c));
      end
    end
  endtask

  task automatic test_late_first_record();
    port_job on_time;
    port_job late;
    int      due;
    int      start;
    string   kind;
    int      late_divides[2] = '{2, 3};
    on_time = new("start");
    start   = on_time.start_at;
    foreach (late_divides[d]) begin
      for (int los = 0; los < 2; los++) begin
        kind = los ? "LOS capture" : "one-cycle SHIFT";
        due  = start + 3 + 4 + late_divides[d];

        // Make the first record late by 1 to 3 behind a boundary entry and a folded one
        for (int boundary = 1; boundary <= 2; boundary++) begin
          for (int l = 1; l <= 3; l++) begin
            on_time = late_job("in time", late_divides[d], los, 1, boundary, 0, 0, 0, 2);
            late = late_job($sformatf("%s at divide %0d, first record late by %0d, %s", kind,
                                      late_divides[d], l, boundary == 1 ? "boundary entry" :
                                      "folded boundary"), late_divides[d], los, 1, boundary, 0,
                            l, 0, 2);
            run_late(on_time, late, due, l, -1);
          end
        end

        // Push the step late, push it and its record late, and release the boundary late
        for (int l = 1; l <= 3; l++) begin
          on_time = late_job("in time", late_divides[d], los, 1, 1, 0, 0, 0, 2);
          late = late_job($sformatf("%s at divide %0d, pushed late by %0d", kind, late_divides[d],
                                    l), late_divides[d], los, 1, 1, l, 0, 0, 2);
          run_late(on_time, late, due, l, -1);
        end
        on_time = late_job("in time", late_divides[d], los, 1, 1, 0, 0, 0, 2);
        late = late_job($sformatf("%s at divide %0d, pushed late by 1, record by 3", kind,
                                  late_divides[d]), late_divides[d], los, 1, 1, 1, 3, 0, 2);
        run_late(on_time, late, due, 3, -1);
        on_time = late_job("in time", late_divides[d], los, 1, 1, 0, 0, 0, 2);
        late = late_job($sformatf("%s at divide %0d, released for T + 2, record late by 3", kind,
                                  late_divides[d]), late_divides[d], los, 1, 1, 0, 3, 0, due - 1);
        run_late(on_time, late, due, 3, -1);
        on_time = late_job("in time", late_divides[d], los, 1, 1, 0, 0, 0, 2);
        late = late_job($sformatf("%s at divide %0d, released for T + 4, record late by 1", kind,
                                  late_divides[d]), late_divides[d], los, 1, 1, 0, 1, 0, due + 1);
        run_late(on_time, late, due, 4, -1);

        // Drop the boundary, so that a late record or step underruns at T
        on_time = late_job("in time", late_divides[d], los, 1, 0, 0, 0, 0, 2);
        late = late_job($sformatf("%s at divide %0d, no boundary, record late by 1", kind,
                                  late_divides[d]), late_divides[d], los, 1, 0, 0, 1, 0, 2);
        run_late(on_time, late, due, 0, due);
        on_time = late_job("in time", late_divides[d], los, 1, 0, 0, 0, 0, 2);
        late = late_job($sformatf("%s at divide %0d, no boundary, pushed late by 1", kind,
                                  late_divides[d]), late_divides[d], los, 1, 0, 1, 0, 0, 2);
        run_late(on_time, late, due, 0, due);
      end

      // Make the second record late, which underruns behind a boundary too,
      // after the wait for a late first record or without one
      for (int l = 0; l <= 2; l += 2) begin
        on_time = late_job("in time", late_divides[d], 1'b0, 2, 1, 0, 0, 0, 2);
        late = late_job($sformatf("two-cycle SHIFT at divide %0d, first record late by %0d, %s",
                                  late_divides[d], l, "second record late"), late_divides[d],
                        1'b0, 2, 1, 0, l, l + 1, 2);
        run_late(on_time, late, due, l, due + l + late_divides[d]);
      end
    end
  endtask

  // Host aborts at every cycle of a short job, and isolation loss
  task automatic test_aborts();
    port_job   job;
    port_cfg_t cfg;
    for (int at = 8; at < 60; at++) begin
      job = new($sformatf("host abort at %0d", at));
      cfg = make_cfg(at % 2, 3, 3, 1'b0);
      add_shift(job, cfg, 3, 1'b1, 0);
      cfg.select_wir = 1'b1;
      job.add_step(make_step(STEP_UPDATE, cfg));
      add_atspeed(job, cfg, 7, at % 3 == 0, 3, 2, 0);
      cfg.select_wir = 1'b0;
      job.add_step(make_step(STEP_CAPTURE, cfg));
      add_shift(job, cfg, 2, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      job.abort_at = at;
      run_job(job);
    end
    for (int at = 14; at < 40; at += 3) begin
      job = new($sformatf("isolation lost at %0d", at));
      cfg = make_cfg(1'b1, 8, 4, 1'b1);
      add_shift(job, cfg, 4, 1'b1, 0);
      add_atspeed(job, cfg, 9, 1'b0, 4, 3, 0);
      job.add_step(make_step(STEP_UPDATE, cfg));
      job.add_step(make_step(STEP_END, cfg));
      job.iso_drop_at = at;
      run_job(job);
    end
  endtask

  // Clock controller acknowledge timing around the window
  task automatic test_occ();
    port_job   job;
    port_cfg_t cfg;
    int        window;
    cfg = make_cfg(1'b1, 2, 2, 1'b0);
    for (window = 4; window <= 9; window++) begin
      for (int delay = 1; delay <= window + 2; delay++) begin
        for (int hold = 1; hold <= 4; hold++) begin
          job = new($sformatf("occ window %0d delay %0d hold %0d", window, delay, hold));
          add_shift(job, cfg, 1, 1'b0, 0);
          add_atspeed(job, cfg, window, (delay + hold) % 2, delay, hold, 0);
          add_atspeed(job, cfg, window, 1'b0, 1, 1, 0);
          job.add_step(make_step(STEP_END, cfg));
          run_job(job);
        end
      end
    end

    // An acknowledge left high from earlier holds the request back
    for (int ack_end = 10; ack_end < 24; ack_end += 2) begin
      job = new($sformatf("occ ack high until %0d", ack_end));
      job.ack_high_until = ack_end;
      job.add_step(make_step(STEP_IDLE, cfg, 2));
      add_atspeed(job, cfg, 6, 1'b0, 1, 1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
    end

    // Ack falls long after the window, so DRAIN waits for it
    job = new("occ ack falls late");
    add_atspeed(job, cfg, 4, 1'b1, 2, 30, 0);
    add_shift(job, cfg, 2, 1'b0, 0);
    job.add_step(make_step(STEP_END, cfg));
    run_job(job);
  endtask

  // Decompressor control: capture-follow at the fastest and slowest divide,
  // boundary waits, and every kind of abort while a follow bit is high
  task automatic test_dcmp();
    port_job   job;
    port_cfg_t cfg;
    int        divides [2] = '{2, 16};
    int        late    [3] = '{1, 4, 17};
    int        boundary_at;

    // Follow bits over CAPTURE, LOC and LOS, with one bit both level and follow
    foreach (divides[i]) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        job = new($sformatf("dcmp divide %0d parallel %0d", divides[i], parallel));
        cfg = make_cfg(parallel, 4, divides[i], 1'b0, 4'b0101, 4'b0110);
        add_shift(job, cfg, 3, 1'b1, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        add_shift(job, cfg, 2, 1'b1, 0);
        add_atspeed(job, cfg, 8 + divides[i], 1'b0, 2, 2, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        add_atspeed(job, cfg, 6 + divides[i], 1'b1, 1, 3, 0);
        cfg.dcmp_level  = 4'b1000;
        cfg.dcmp_follow = 4'b0001;
        job.add_step(make_step(STEP_UPDATE, cfg));
        job.add_step(make_step(STEP_CAPTURE, cfg));
        job.add_step(make_step(STEP_IDLE, cfg, 3));
        cfg.dcmp_level  = '0;
        cfg.dcmp_follow = '1;
        add_shift(job, cfg, 2, 1'b0, 0);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        add_atspeed(job, cfg, 5, 1'b1, 1, 2, 0);
        job.add_step(make_step(STEP_END, cfg));
        run_job(job);
      end
    end

    // A boundary wait behind a capture keeps the level and drops the follow bits;
    // a wait before the first step keeps the outputs low
    foreach (late[i]) begin
      job = new($sformatf("dcmp wait behind a capture, late by %0d", late[i]));
      cfg = make_cfg(1'b1, 4, 3, 1'b0, 4'b0011, 4'b0110);
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 1));
      add_shift(job, cfg, 3, 1'b1, 1);
      job.add_step(make_step(STEP_CAPTURE, cfg, 1, 1));
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 2));
      cfg.dcmp_level = 4'b1001;
      add_shift(job, cfg, 2, 1'b1, 2);
      job.add_step(make_step(STEP_END, cfg));
      boundary_at = job.start_at + 3 + 9 + 3;
      job.releases.push_back(3);
      job.releases.push_back(boundary_at - 3 + late[i]);
      run_job(job);
      job.name = $sformatf("dcmp wait before the first step, late by %0d", late[i]);
      job.releases[0] = job.start_at + late[i];
      job.releases[1] = job.start_at + late[i] + 1;
      run_job(job);
    end

    // Host aborts at every cycle around captures with follow bits
    for (int at = 14; at < 44; at++) begin
      job = new($sformatf("dcmp host abort at %0d", at));
      cfg = make_cfg(at % 2, 2, 2 + at % 3, 1'b0, 4'b0001, 4'b1110);
      add_shift(job, cfg, 2, 1'b1, 0);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      add_atspeed(job, cfg, 10, at % 4 == 0, 2, 2, 0);
      job.add_step(make_step(STEP_IDLE, cfg, 4));
      job.add_step(make_step(STEP_CAPTURE, cfg));
      job.add_step(make_step(STEP_END, cfg));
      job.abort_at = at;
      run_job(job);
    end

    // A capture timeout, a program error, an underrun and an isolation loss
    foreach (divides[i]) begin
      cfg = make_cfg(1'b1, 3, divides[i], 1'b0, 4'b0100, 4'b0011);
      job = new($sformatf("dcmp capture timeout divide %0d", divides[i]));
      add_shift(job, cfg, 2, 1'b1, 0);
      add_atspeed(job, cfg, 6, 1'b0, 9, 2, 0);
      add_shift(job, cfg, 2, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      job = new($sformatf("dcmp error behind a capture divide %0d", divides[i]));
      add_shift(job, cfg, 2, 1'b1, 0);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      job.add_step(make_error(cfg, CAUSE_ILLEGAL_INSTR));
      run_job(job);
      job = new($sformatf("dcmp underrun behind a capture divide %0d", divides[i]));
      add_shift(job, cfg, 1, 1'b1, 0);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      run_job(job);
      job = new($sformatf("dcmp isolation lost divide %0d", divides[i]));
      add_shift(job, cfg, 2, 1'b1, 0);
      add_atspeed(job, cfg, 20, 1'b0, 4, 3, 0);
      job.add_step(make_step(STEP_END, cfg));
      job.iso_drop_at = job.start_at + 3 + 2 * divides[i] + 5;
      run_job(job);
    end
  endtask

  // The schedule must place a POLL where the specification does
  function automatic void expect_poll(port_job job, int index, int first, int attempts, int ends);
    if (index >= model.poll_first.size() || index >= model.poll_end.size()) begin
      $error("%s: POLL %0d was not laid out", job.name, index);
      model.errors++;
      return;
    end
    if (model.poll_first[index] != first || model.poll_tries[index] != attempts
        || model.poll_end[index] != ends) begin
      $error("%s: POLL %0d runs from %0d to %0d in %0d attempts, expected %0d to %0d in %0d",
             job.name, index, model.poll_first[index], model.poll_end[index],
             model.poll_tries[index], first, ends, attempts);
      model.errors++;
    end
  endfunction

  // POLL: attempt timing at several divides, intervals, the update flag, a
  // match on the first and on a later attempt, the timeout, the fill and the
  // last compared bit
  task automatic test_poll();
    port_job     job;
    port_cfg_t   cfg;
    poll_param_t param;
    int          divides   [3] = '{2, 3, 7};
    int          intervals [3] = '{0, 1, 5};
    int          first;
    int          length;
    int          low;
    int          match;
    logic [31:0] expect_bits;
    logic [31:0] mask;

    // Serial status polls, matching on attempt 1 or 3, or timing out after 4
    foreach (divides[d]) begin
      foreach (intervals[i]) begin
        for (int update = 0; update < 2; update++) begin
          for (int outcome = 0; outcome < 3; outcome++) begin
            match = (outcome == 0) ? 1 : (outcome == 1) ? 3 : 0;
            job = new($sformatf("poll divide %0d interval %0d update %0d match %0d", divides[d],
                                intervals[i], update, match));
            cfg = make_cfg(1'b0, 1, divides[d], 1'b1, 4'b0101, 4'b0011);
            expect_bits = 32'h0000_0021;
            mask        = 32'hffff_ffc0 | 32'h0000_0002;
            param = make_poll($urandom(), expect_bits, mask, intervals[i], 4, update);
            job.add_step(make_step(STEP_IDLE, cfg, 4));
            add_poll(job, cfg, 6, param);
            cfg.select_wir = 1'b0;
            add_shift(job, cfg, 2, 1'b1, 0);
            job.add_step(make_step(STEP_END, cfg));
            first  = job.start_at + 3 + 4;
            length = attempt_length(divides[d], 6, update);
            low    = divides[d] - divides[d] / 2;

            // Busy before the capture of attempt 'match', done from it on; the
            // busy value differs in a compared bit and agrees in the masked ones
            set_status(job, 0, (expect_bits ^ 32'h0000_0001) | 32'h1234_5680);
            if (match > 0) begin
              set_status(job, first + (match - 1) * (length + intervals[i]) + low - 1,
                         expect_bits | ($urandom() & mask));
            end
            run_job(job);
            if (match > 0) begin
              expect_poll(job, 0, first, match,
                          first + match * length + (match - 1) * intervals[i]);
            end else begin
              expect_poll(job, 0, first, 4, first + 4 * length + 3 * intervals[i]);
              if (model.stop_at != first + 4 * length + 3 * intervals[i]
                  || model.stop_cause != CAUSE_POLL_TIMEOUT) begin
                $error("%s: stop at %0d with cause %0d, expected a POLL_TIMEOUT at %0d",
                       job.name, model.stop_at, model.stop_cause,
                       first + 4 * length + 3 * intervals[i]);
                model.errors++;
              end
            end
          end
        end
      end
    end

    // One shift period of every lane, N = 1 and W = 32, matching on attempt 2
    for (int divide = 2; divide <= 4; divide++) begin
      job = new($sformatf("poll one period of %0d lanes divide %0d", MAX_PORT_W, divide));
      cfg = make_cfg(1'b1, 32, divide, 1'b1);
      expect_bits = $urandom();
      param = make_poll($urandom(), expect_bits, '0, 1, 3, divide == 3);
      add_poll(job, cfg, 1, param);
      job.add_step(make_step(STEP_END, cfg));
      first  = job.start_at + 3;
      length = attempt_length(divide, 1, divide == 3);
      low    = divide - divide / 2;
      set_status(job, 0, ~expect_bits);
      set_status(job, first + length + 1 + low - 1, expect_bits);
      run_job(job);
      if (MAX_PORT_W == 32) begin
        expect_poll(job, 0, first, 2, first + 2 * length + 1);
      end
    end

    // The fill pattern over more than 32 shift bits, at widths 1 and 3
    for (int lanes = 1; lanes <= 3; lanes += 2) begin
      for (int divide = 2; divide <= 3; divide++) begin
        job = new($sformatf("poll fill width %0d divide %0d", lanes, divide));
        cfg = make_cfg(lanes > 1, lanes, divide, 1'b0);
        param = make_poll($urandom(), '0, 32'hffff_fffe, 0, 2, 1'b0);
        add_shift(job, cfg, 3, 1'b1, 0);
        add_poll(job, cfg, 45 / lanes, param);
        add_shift(job, cfg, 3, 1'b1, 0);
        job.add_step(make_step(STEP_END, cfg));
        set_status(job, 0, 32'h0000_0001);
        set_status(job, job.start_at + 3 + 3 * divide + 2, $urandom() & 32'hffff_fffe);
        run_job(job);
      end
    end

    // Only the last bit of the last shift period is compared, at divide 2 and 3
    for (int divide = 2; divide <= 3; divide++) begin
      for (int lanes = 1; lanes <= 3; lanes += 2) begin
        int bit_index;
        int width;
        width = (lanes > MAX_PORT_W) ? MAX_PORT_W : lanes;
        bit_index = 4 * width - 1;
        job = new($sformatf("poll last bit %0d divide %0d", bit_index, divide));
        cfg = make_cfg(lanes > 1, lanes, divide, 1'b1);
        mask = ~(32'd1 << bit_index);
        param = make_poll($urandom(), 32'd1 << bit_index, mask, 0, 5, 1'b0);
        add_poll(job, cfg, 4, param);
        job.add_step(make_step(STEP_IDLE, cfg, 2));
        job.add_step(make_step(STEP_END, cfg));
        first  = job.start_at + 3;
        length = attempt_length(divide, 4, 1'b0);
        low    = divide - divide / 2;
        set_status(job, 0, $urandom() & mask);
        set_status(job, first + 2 * length + low - 1, $urandom() | ~mask);
        run_job(job);
        expect_poll(job, 0, first, 3, first + 3 * length);
      end
    end

    // Two POLLs back to back, each with its own parameters, and response bits
    // past the 32nd shift bit ignored
    job = new("poll twice");
    cfg = make_cfg(1'b1, 5, 2, 1'b1);
    param = make_poll(32'hdead_beef, 32'h0000_0300, 32'hffff_fcff, 2, 6, 1'b1);
    add_poll(job, cfg, 9, param);
    cfg.div = DIV_W'(4);
    param = make_poll(32'h1357_9bdf, 32'h8000_0000, 32'h7fff_ffff, 0, 3, 1'b0);
    add_poll(job, cfg, 8, param);
    job.add_step(make_step(STEP_END, cfg));
    first = job.start_at + 3;
    set_status(job, 0, 32'h0000_0100);
    set_status(job, first + 2 * (attempt_length(2, 9, 1'b1) + 2), 32'h8000_0300);
    run_job(job);
    if (MAX_PORT_W >= 5) begin
      expect_poll(job, 0, first, 3, first + 3 * attempt_length(2, 9, 1'b1) + 2 * 2);
      expect_poll(job, 1, first + 3 * attempt_length(2, 9, 1'b1) + 2 * 2, 1,
                  first + 3 * attempt_length(2, 9, 1'b1) + 2 * 2 + attempt_length(4, 8, 1'b0));
    end

    // Host aborts at every cycle of a short POLL
    for (int at = 14; at < 60; at++) begin
      job = new($sformatf("poll host abort at %0d", at));
      cfg = make_cfg(1'b0, 1, 2, 1'b1, 4'b0010, 4'b0001);
      param = make_poll($urandom(), 32'h1, 32'hffff_fffe, 1, 3, at % 2);
      add_poll(job, cfg, 3, param);
      job.add_step(make_step(STEP_END, cfg));
      set_status(job, 0, 32'h0);
      job.abort_at = at;
      run_job(job);
    end
  endtask

  // Collect hold: a full queue at the first period and at a later one, at
  // several divides, with and without RSP
  task automatic test_hold();
    port_job     job;
    port_cfg_t   cfg;
    int          divides [3] = '{2, 3, 5};
    int          resume;
    int unsigned held_before;

    // The queue is full when the SHIFT begins and drains from a given cycle
    foreach (divides[d]) begin
      for (int respond = 0; respond < 2; respond++) begin
        for (int late = 0; late < 4; late++) begin
          job = new($sformatf("hold first period divide %0d rsp %0d resume %0d", divides[d],
                              respond, late));
          cfg = make_cfg(1'b1, 4, divides[d], 1'b0);
          add_shift(job, cfg, 6, respond, 0, 1'b1);
          add_shift(job, cfg, 2, 1'b1, 0);
          job.add_step(make_step(STEP_END, cfg));
          resume = job.start_at + 3 + 2 * late;
          job.queue_init = RSP_QUEUE_DEPTH;
          job.pop_stop_from.push_back(0);
          job.pop_stop_to.push_back(resume);
          job.hold_slack = 40;
          held_before = model.held_seen;
          run_job(job);
          if (model.held_seen == held_before) begin
            $error("%s: no held cycle", job.name);
            model.errors++;
          end
        end
      end
    end

    // The queue fills during a long collecting SHIFT and drains later
    foreach (divides[d]) begin
      for (int serial = 0; serial < 2; serial++) begin
        for (int resume_after = 10; resume_after <= 40; resume_after += 15) begin
          job = new($sformatf("hold later period divide %0d serial %0d resume %0d", divides[d],
                              serial, resume_after));
          cfg = make_cfg(!serial, 3, divides[d], 1'b0);
          add_shift(job, cfg, 3, 1'b1, 0);
          add_shift(job, cfg, 20, 1'b0, 0, 1'b1);
          job.add_step(make_step(STEP_CAPTURE, cfg));
          add_shift(job, cfg, 4, 1'b1, 0, 1'b1);
          job.add_step(make_step(STEP_END, cfg));
          job.pop_stop_from.push_back(job.start_at);
          job.pop_stop_to.push_back(job.start_at + 3 + 3 * divides[d] + 12 * divides[d]
                                    + resume_after);
          job.pop_stop_from.push_back(job.start_at + 3 + 24 * divides[d] + 2 * resume_after);
          job.pop_stop_to.push_back(job.start_at + 3 + 24 * divides[d] + 3 * resume_after);
          job.hold_slack = 200;
          held_before = model.held_seen;
          run_job(job);
          if (model.held_seen == held_before) begin
            $error("%s: no held cycle", job.name);
            model.errors++;
          end
        end
      end
    end

    // Pops stopped at random, with host aborts in some jobs
    for (int n = 0; n < 40; n++) begin
      job = new($sformatf("hold random %0d", n));
      cfg = make_cfg($urandom_range(1), $urandom_range(MAX_PORT_W, 1), $urandom_range(6, 2),
                     1'b0);
      for (int i = 0; i < 4; i++) begin
        add_shift(job, cfg, $urandom_range(16, 1), $urandom_range(1), 0, $urandom_range(3) != 0);
        if ($urandom_range(2) == 0) job.add_step(make_step(STEP_IDLE, cfg, $urandom_range(5, 1)));
      end
      job.add_step(make_step(STEP_END, cfg));
      job.queue_init = $urandom_range(RSP_QUEUE_DEPTH);
      for (int w = 0; w < 4; w++) begin
        int from;
        from = $urandom_range(300);
        job.pop_stop_from.push_back(from);
        job.pop_stop_to.push_back(from + $urandom_range(40));
      end
      if ($urandom_range(3) == 0) job.abort_at = $urandom_range(200, job.start_at);
      job.hold_slack = 400;
      run_job(job);
    end

    // Abort in each cycle of a held collecting SHIFT with a decompressor level
    // set, so that dcmp_o falls while the strobes still repeat the hold
    for (int at = 14; at < 30; at++) begin
      job = new($sformatf("hold with abort at %0d", at));
      cfg = make_cfg(1'b1, 2, 2, 1'b0, 4'b1001);
      add_shift(job, cfg, 8, 1'b1, 0, 1'b1);
      job.add_step(make_step(STEP_END, cfg));
      job.queue_init = RSP_QUEUE_DEPTH;
      job.pop_stop_from.push_back(0);
      job.pop_stop_to.push_back(200);
      job.abort_at   = at;
      job.hold_slack = 400;
      run_job(job);
    end
  endtask

  // A POLL with random parameters, a few compared bits and a status that
  // changes around the time it runs; every POLL of a job has the job's width
  function automatic void add_random_poll(port_job job, ref port_cfg_t cfg, input int pattern,
                                          ref int estimate);
    poll_param_t        param;
    int                 count;
    int                 shift_bits;
    logic        [31:0] bits_mask;
    logic        [31:0] mask;
    if (job.bist_width > 0) begin
      cfg.width = WIDTH_W'(job.bist_width);
      if (job.bist_width > 1) cfg.parallel = 1'b1;
    end
    count      = $urandom_range(10, 1);
    shift_bits = count * int'(cfg.width);
    bits_mask  = (shift_bits >= 32) ? '1 : ((32'd1 << shift_bits) - 1);
    mask       = ~($urandom() & $urandom() & bits_mask);
    param = make_poll($urandom(), $urandom(), mask, $urandom_range(6), $urandom_range(5, 1),
                      $urandom_range(1));

    // Let half the self-test POLLs expect their own fill, which then matches
    if (job.self_test && $urandom_range(1) == 0) begin
      param.expect_bits = (param.fill & bits_mask) ^ ($urandom() & mask);
    end
    add_poll(job, cfg, count, param, pattern);
    for (int i = 0; i < 3; i++) begin
      set_status(job, estimate + $urandom_range(80), ($urandom_range(1) == 0) ? $urandom() :
                 ((param.expect_bits & ~mask) | ($urandom() & mask)));
    end
    estimate += int'(param.limit)
        * (attempt_length(int'(cfg.div), count, param.update) + int'(param.interval));
  endfunction

  // Fill every stimulus lane, so that the lanes at or above the width must
  // be cut from the looped-back response
  function automatic record_t loop_rec(port_cfg_t cfg);
    record_t result;
    result = random_rec(cfg, $urandom_range(3), $urandom_range(1));
    result.stim = $urandom();
    return result;
  endfunction

  function automatic void add_loop_shift(port_job job, port_cfg_t cfg, int count, bit respond,
                                         int pattern, bit collect = 1'b0);
    job.add_step(make_shift(cfg, count, respond, pattern, collect));
    for (int i = 0; i < count; i++) begin
      job.add_rec(loop_rec(cfg));
    end
  endfunction

  function automatic port_job loop_job(string name);
    port_job job;
    job           = new({"self-test ", name});
    job.self_test = 1'b1;
    return job;
  endfunction

  // Report a self-test job whose beats fall short of its sampled periods
  function automatic void expect_loop_beats(port_job job, int unsigned beats_before, int want);
    if (model.loop_beats - beats_before != want) begin
      $error("%s: %0d looped-back beats, expected %0d", job.name, model.loop_beats - beats_before,
             want);
      model.errors++;
    end
  endfunction

  // Loop back serial shifts at every divide, between the other step kinds
  task automatic test_selftest_serial();
    port_job     job;
    port_cfg_t   cfg;
    int unsigned beats_before;
    for (int divide = 2; divide <= 16; divide++) begin
      job = loop_job($sformatf("serial divide %0d", divide));
      cfg = make_cfg(1'b0, 1, divide, 1'b0, 4'b0110, 4'b1001);
      job.add_step(make_step(STEP_IDLE, cfg, 2));
      add_loop_shift(job, cfg, 3, 1'b1, 0);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      job.add_step(make_step(STEP_UPDATE, cfg));
      cfg.select_wir = 1'b1;
      add_loop_shift(job, cfg, 5, 1'b1, 0);
      job.add_step(make_step(STEP_UPDATE, cfg));
      cfg.select_wir = 1'b0;
      add_loop_shift(job, cfg, 2, 1'b0, 1);
      job.add_step(make_step(STEP_IDLE, cfg, 1));
      add_loop_shift(job, cfg, 4, 1'b1, 1);
      job.add_step(make_step(STEP_END, cfg));
      beats_before = model.loop_beats;
      run_job(job);
      expect_loop_beats(job, beats_before, 12);
    end
  endtask

  // Loop back 1, 16 and 32 lanes and every width of the build, then a
  // serial step behind the parallel ones
  task automatic test_selftest_parallel();
    port_job     job;
    port_cfg_t   cfg;
    int          widths [$];
    int          first;
    int          second;
    int unsigned beats_before;
    widths = '{1, 16, 32};
    for (int width = 1; width <= MAX_PORT_W; width++) widths.push_back(width);
    foreach (widths[i]) begin
      job    = loop_job($sformatf("parallel width %0d", widths[i]));
      cfg    = make_cfg(1'b1, widths[i], $urandom_range(6, 2), 1'b0);
      first  = $urandom_range(7, 1);
      second = $urandom_range(5, 1);
      add_loop_shift(job, cfg, first, 1'b1, widths[i]);
      job.add_step(make_step(STEP_CAPTURE, cfg));
      add_loop_shift(job, cfg, second, 1'b1, widths[i]);
      cfg = make_cfg(1'b0, 1, $urandom_range(5, 2), 1'b0);
      add_loop_shift(job, cfg, 3, 1'b1, widths[i]);
      job.add_step(make_step(STEP_END, cfg));
      beats_before = model.loop_beats;
      run_job(job);
      expect_loop_beats(job, beats_before, first + second + 3);
    end
  endtask

  // Run self-test POLLs. One that expects its own fill matches on attempt 1,
  // and one that differs in a compared bit times out. The status behind the
  // wrapper is set the other way round, so a response taken from the wrapper
  // gives the opposite outcome.
  task automatic test_selftest_poll();
    port_job     job;
    port_cfg_t   cfg;
    poll_param_t param;
    int          divides [3] = '{2, 3, 7};
    int          widths  [3];
    int          counts  [2];
    int          first;
    int          length;
    int          shift_bits;
    int          flip;
    int          interval;
    logic [31:0] bits_mask;
    logic [31:0] own;
    widths = '{1, 3, MAX_PORT_W};
    foreach (divides[d]) begin
      foreach (widths[w]) begin
        counts = '{5, 36 / widths[w] + 2};
        foreach (counts[n]) begin
          for (int update = 0; update < 2; update++) begin
            for (int match = 0; match < 2; match++) begin
              job = loop_job($sformatf("poll divide %0d width %0d count %0d update %0d match %0d",
                                       divides[d], widths[w], counts[n], update, match));
              cfg = make_cfg(widths[w] > 1, widths[w], divides[d], 1'b1, 4'b0011, 4'b1100);
              shift_bits = counts[n] * int'(cfg.width);
              bits_mask = (shift_bits >= 32) ? '1 : ((32'd1 << shift_bits) - 1);
              interval = (update == 0) ? 0 : 2;
              param = make_poll($urandom(), '0, $urandom() & $urandom() & ~32'd1, interval, 3,
                                update);

              // Expect the looped-back fill, with the masked bits scrambled
              own = (param.fill & bits_mask) ^ ($urandom() & param.mask);
              do flip = $urandom_range(shift_bits > 32 ? 31 : shift_bits - 1);
              while (param.mask[flip]);
              param.expect_bits = match ? own : (own ^ (32'd1 << flip));
              set_status(job, 0, match ? ~own : (own ^ (32'd1 << flip)));

              job.add_step(make_step(STEP_IDLE, cfg, 2));
              add_poll(job, cfg, counts[n], param);
              cfg.select_wir = 1'b0;
              add_loop_shift(job, cfg, 2, 1'b1, 0);
              job.add_step(make_step(STEP_END, cfg));
              run_job(job);

              first  = job.start_at + 3 + 2;
              length = attempt_length(divides[d], counts[n], update);
              if (match) begin
                expect_poll(job, 0, first, 1, first + length);
              end else begin
                expect_poll(job, 0, first, 3, first + 3 * length + 2 * interval);
                if (model.stop_cause != CAUSE_POLL_TIMEOUT) begin
                  $error("%s: stops with cause %0d, expected POLL_TIMEOUT", job.name,
                         model.stop_cause);
                  model.errors++;
                end
              end
            end
          end
        end
      end
    end
  endtask

  // Hold collecting self-test SHIFTs behind a full response queue
  task automatic test_selftest_collect();
    port_job     job;
    port_cfg_t   cfg;
    int          divides [3] = '{2, 3, 5};
    int unsigned held_before;
    int unsigned beats_before;
    foreach (divides[d]) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        for (int respond = 0; respond < 2; respond++) begin
          job = loop_job($sformatf("collect divide %0d parallel %0d rsp %0d", divides[d],
                                   parallel, respond));
          cfg = make_cfg(parallel, MAX_PORT_W - 1, divides[d], 1'b0);
          add_loop_shift(job, cfg, 6, respond, 0, 1'b1);
          job.add_step(make_step(STEP_CAPTURE, cfg));
          add_loop_shift(job, cfg, 20, 1'b0, 1, 1'b1);
          job.add_step(make_step(STEP_END, cfg));
          job.queue_init = RSP_QUEUE_DEPTH;
          job.pop_stop_from.push_back(0);
          job.pop_stop_to.push_back(job.start_at + 7);
          job.pop_stop_from.push_back(job.start_at + 40);
          job.pop_stop_to.push_back(job.start_at + 70);
          job.hold_slack = 200;
          held_before = model.held_seen;
          beats_before      = model.loop_beats;
          run_job(job);
          expect_loop_beats(job, beats_before, 26);
          if (model.held_seen == held_before) begin
            $error("%s: no held cycle", job.name);
            model.errors++;
          end
        end
      end
    end
  endtask

  // Run self-test at-speed windows for their full length without a request,
  // with the next step right behind each
  task automatic test_selftest_atspeed();
    port_job   job;
    port_cfg_t cfg;
    int        windows [3] = '{4, 7, 20};
    int        finish;
    for (int divide = 2; divide <= 3; divide++) begin
      foreach (windows[w]) begin
        for (int los = 0; los < 2; los++) begin
          job = loop_job($sformatf("atspeed divide %0d window %0d los %0d", divide, windows[w],
                                   los));
          cfg = make_cfg(los && divide == 3, 5, divide, 1'b0, 4'b0001, 4'b0110);
          job.add_step(make_step(STEP_IDLE, cfg, 1));
          add_loop_shift(job, cfg, 2, 1'b1, 0);
          add_atspeed(job, cfg, windows[w], los, 2, 2, 0);
          if (los) job.recs[$].stim = $urandom();
          add_loop_shift(job, cfg, 3, 1'b1, 0);
          job.add_step(make_step(STEP_CAPTURE, cfg));
          add_atspeed(job, cfg, windows[w] + 1, !los, 2, 2, 0);
          job.add_step(make_step(STEP_END, cfg));
          run_job(job);
          finish = job.start_at + 3 + 1 + 2 * divide + windows[w] + 3 * divide + divide
              + windows[w] + 1;
          if (!model.stop_is_end || model.stop_at != finish) begin
            $error("%s: ends in cycle %0d, expected END in cycle %0d", job.name, model.stop_at,
                   finish);
            model.errors++;
          end
        end
      end
    end
  endtask

  // PRPG taps and seed: the recommended taps or random ones
  function automatic prpg_param_t random_prpg();
    prpg_param_t result;
    result.taps = ($urandom_range(1) == 0) ? 64'h1B : {$urandom(), $urandom()};
    result.seed = {$urandom(), $urandom()};
    return result;
  endfunction

  // Let a step load the PRPG, with parameters queued in step order
  function automatic step_t with_load(port_job job, step_t step);
    step_t result;
    result           = step;
    result.prpg_load = 1'b1;
    job.prpgs.push_back(random_prpg());
    return result;
  endfunction

  // A SHIFT with stimulus from the PRPG. Its records carry noise in the
  // stimulus field, which the port engine must not drive.
  function automatic void add_prpg_shift(port_job job, port_cfg_t cfg, int count, bit respond,
                                         int pattern, bit collect = 1'b0, bit load = 1'b0);
    step_t   shift;
    record_t rec;
    int      mask_mode;
    bit      expect_valid;
    shift      = make_shift(cfg, count, respond, pattern, collect);
    shift.prpg = 1'b1;
    if (load) shift = with_load(job, shift);
    job.add_step(shift);
    mask_mode    = $urandom_range(3);
    expect_valid = $urandom_range(1);
    for (int i = 0; i < count; i++) begin
      rec      = random_rec(cfg, mask_mode, expect_valid);
      rec.stim = $urandom();
      job.add_rec(rec);
    end
  endfunction

  // Report a job that was meant to reach END
  function automatic void expect_end(port_job job);
    if (!model.stop_is_end) begin
      $error("%s: stops with cause %0d, expected END", job.name, model.stop_cause);
      model.errors++;
    end
  endfunction

  // PRPG stimulus on WSI and WPI at W = 1, 16 and 32 and every divide,
  // continued across steps and around a SHIFT of streamed stimulus
  task automatic test_prpg_shift();
    port_job   job;
    port_cfg_t cfg;
    int        widths [3] = '{1, 16, 32};
    foreach (widths[w]) begin
      for (int divide = 2; divide <= 16; divide++) begin
        job = new($sformatf("prpg shift width %0d divide %0d", widths[w], divide));
        cfg = make_cfg(widths[w] > 1, widths[w], divide, 1'b0);
        job.add_step(make_step(STEP_IDLE, cfg, 2));
        add_prpg_shift(job, cfg, $urandom_range(12, 3), $urandom_range(1), 0, 1'b0, 1'b1);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        add_prpg_shift(job, cfg, $urandom_range(12, 1), 1'b1, 1);
        add_shift(job, cfg, 3, 1'b1, 1);
        add_prpg_shift(job, cfg, $urandom_range(40, 20), 1'b1, 2);
        job.add_step(make_step(STEP_END, cfg));
        run_job(job);
        expect_end(job);
      end
    end
  endtask

  // Where the PRPG register is taken: the first cycle of the step that loads
  // it, whatever its kind, behind a boundary wait, back to back, at an END,
  // an error, an underrun and an abort; and the state a job starts from
  task automatic test_prpg_load();
    port_job     job;
    port_cfg_t   cfg;
    poll_param_t param;
    int          divide;
    for (int parallel = 0; parallel < 2; parallel++) begin
      divide = 2 + 3 * parallel;
      cfg    = make_cfg(parallel, 16, divide, 1'b0);

      job = new($sformatf("prpg load on a capture, parallel %0d", parallel));
      job.add_step(with_load(job, make_step(STEP_CAPTURE, cfg)));
      add_prpg_shift(job, cfg, 5, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on a one-cycle idle, parallel %0d", parallel));
      job.add_step(make_step(STEP_UPDATE, cfg));
      job.add_step(with_load(job, make_step(STEP_IDLE, cfg, 1)));
      add_prpg_shift(job, cfg, 4, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on a streamed shift, parallel %0d", parallel));
      add_shift(job, cfg, 3, 1'b1, 0);
      job.steps[$] = with_load(job, job.steps[$]);
      add_prpg_shift(job, cfg, 6, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on an at-speed capture, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 2, 1'b0, 0, 1'b0, 1'b1);
      add_atspeed(job, cfg, 6, 1'b0, 2, 2, 0);
      job.steps[$] = with_load(job, job.steps[$]);
      add_prpg_shift(job, cfg, 3, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on a poll, parallel %0d", parallel));
      param = make_poll($urandom(), '0, '1, 0, 1, 1'b0);
      add_poll(job, cfg, 2, param);
      job.steps[$] = with_load(job, job.steps[$]);
      add_prpg_shift(job, cfg, 3, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      // Two loads one shift period apart
      job = new($sformatf("prpg loads back to back, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 1, 1'b1, 0, 1'b0, 1'b1);
      add_prpg_shift(job, cfg, 4, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on end, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 3, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(with_load(job, make_step(STEP_END, cfg)));
      run_job(job);
      expect_end(job);

      job = new($sformatf("prpg load on an error, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 3, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(with_load(job, make_error(cfg, CAUSE_ILLEGAL_INSTR)));
      run_job(job);

      // The state holds through a boundary wait and reads as the seed from
      // the step's first cycle
      job = new($sformatf("prpg load behind a boundary wait, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 3, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(make_step(STEP_BOUNDARY, cfg, 1, 1));
      add_prpg_shift(job, cfg, 5, 1'b1, 1, 1'b0, 1'b1);
      job.add_step(make_step(STEP_END, cfg));
      job.releases.push_back(job.start_at + 60);
      run_job(job);
      expect_end(job);

      // A first record too late: the seed is loaded and the job underruns
      // before the PRPG steps
      job = new($sformatf("prpg load with its first record late, parallel %0d", parallel));
      job.add_step(make_step(STEP_IDLE, cfg, 4));
      add_prpg_shift(job, cfg, 3, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(make_step(STEP_END, cfg));
      job.rec_push[0] = job.start_at + 40;
      run_job(job);
      if (model.stop_cause != CAUSE_UNDERRUN) begin
        $error("%s: stops with cause %0d, expected UNDERRUN", job.name, model.stop_cause);
        model.errors++;
      end

      // An abort inside a PRPG SHIFT leaves the state where it stopped
      for (int at = 20; at < 20 + 4 * divide; at++) begin
        job = new($sformatf("prpg abort at %0d, parallel %0d", at, parallel));
        add_prpg_shift(job, cfg, 12, 1'b1, 0, 1'b0, 1'b1);
        job.add_step(make_step(STEP_END, cfg));
        job.abort_at = at;
        run_job(job);
      end

      // Loaded in one job, cleared at the start of the next: a PRPG SHIFT
      // without a load then drives zeros
      job = new($sformatf("prpg loaded before a job that loads none, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 6, 1'b1, 0, 1'b0, 1'b1);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      job = new($sformatf("prpg without a load after a loaded job, parallel %0d", parallel));
      add_prpg_shift(job, cfg, 6, 1'b1, 0);
      job.add_step(make_step(STEP_END, cfg));
      run_job(job);
      expect_end(job);
    end
  endtask

  // Loop PRPG stimulus back in self-test, at W = 1, 16, 32 and every width
  task automatic test_prpg_selftest();
    port_job     job;
    port_cfg_t   cfg;
    int          widths [$];
    int          first;
    int          second;
    int unsigned beats_before;
    widths = '{1, 16, 32};
    for (int width = 1; width <= MAX_PORT_W; width++) widths.push_back(width);
    foreach (widths[i]) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        if (!parallel && widths[i] > 1) continue;
        job    = loop_job($sformatf("prpg width %0d parallel %0d", widths[i], parallel));
        cfg    = make_cfg(parallel, widths[i], $urandom_range(6, 2), 1'b0);
        first  = $urandom_range(9, 1);
        second = $urandom_range(9, 1);
        add_prpg_shift(job, cfg, first, 1'b1, 0, 1'b0, 1'b1);
        job.add_step(make_step(STEP_CAPTURE, cfg));
        add_prpg_shift(job, cfg, second, 1'b1, 0, 1'b1);
        add_loop_shift(job, cfg, 2, 1'b1, 0);
        job.add_step(make_step(STEP_END, cfg));
        beats_before = model.loop_beats;
        run_job(job);
        expect_loop_beats(job, beats_before, first + second + 2);
      end
    end
  endtask

  // No step while a PRPG SHIFT period is held for the response queue
  task automatic test_prpg_hold();
    port_job     job;
    port_cfg_t   cfg;
    int          divides [3] = '{2, 3, 5};
    int          resume;
    int unsigned held_before;
    foreach (divides[d]) begin
      for (int parallel = 0; parallel < 2; parallel++) begin
        for (int late = 0; late < 4; late++) begin
          job = new($sformatf("prpg hold divide %0d parallel %0d resume %0d", divides[d],
                              parallel, late));
          cfg = make_cfg(parallel, 4, divides[d], 1'b0);
          add_prpg_shift(job, cfg, 6, 1'b1, 0, 1'b1, 1'b1);
          add_prpg_shift(job, cfg, 12, 1'b0, 0, 1'b1);
          job.add_step(make_step(STEP_END, cfg));
          resume = job.start_at + 3 + 2 * late;
          job.queue_init = RSP_QUEUE_DEPTH;
          job.pop_stop_from.push_back(0);
          job.pop_stop_to.push_back(resume);
          job.pop_stop_from.push_back(job.start_at + 30);
          job.pop_stop_to.push_back(job.start_at + 30 + 10 * late);
          job.hold_slack = 200;
          held_before = model.prpg_held;
          run_job(job);
          expect_end(job);
          if (model.prpg_held == held_before) begin
            $error("%s: no held cycle in a PRPG period", job.name);
            model.errors++;
          end
        end
      end
    end
  endtask

  // Constrained-random jobs; the extended ones add POLL steps, collecting
  // SHIFTs and stopped pops of the response queue, and with prpg set half the
  // SHIFTs take PRPG stimulus and some steps load the PRPG
  task automatic test_random(int count, bit extended = 1'b0, bit loop = 1'b0, bit prpg = 1'b0);
    port_job   job;
    port_knobs knobs;
    port_cfg_t cfg;
    int        total;
    int        pick;
    int        estimate;
    int        pattern;
    int        last_release;
    bit        after_boundary;
    int        length;
    int        shift_w;
    int        capture_w;
    int        update_w;
    int        idle_w;
    int        atspeed_w;
    int        boundary_w;
    int        release_at;
    int        run;
    int        folded;
    int        steps_before;
    knobs = new();
    for (int n = 0; n < count; n++) begin
      if (knobs.randomize() == 0) begin
        $error("knob randomize failed");
        model.errors++;
      end
      job            = new($sformatf("%srandom %0d", loop ? "self-test " : "", n));
      job.self_test  = loop;
      job.start_at   = $urandom_range(14, 6);
      cfg            = random_cfg(knobs.parallel_percent, knobs.max_divide);
      estimate       = job.start_at + 3;
      pattern        = 0;
      last_release   = 1;
      after_boundary = 1'b0;
      folded         = 0;
      shift_w        = int'(knobs.shift_weight);
      capture_w      = int'(knobs.capture_weight);
      update_w       = int'(knobs.update_weight);
      idle_w         = int'(knobs.idle_weight);
      atspeed_w      = int'(knobs.atspeed_weight);
      boundary_w     = int'(knobs.boundary_weight);
      total          = shift_w + capture_w + update_w + idle_w + atspeed_w + boundary_w;
      for (int i = 0; i < int'(knobs.steps); i++) begin
        if ($urandom_range(99) < knobs.change_percent) begin
          cfg = random_cfg(knobs.parallel_percent, knobs.max_divide);
        end
        pick = int'($urandom_range(total - 1));
        if (pick < boundary_w && after_boundary) begin
          pick = boundary_w;
        end
        if (pick < boundary_w) begin
          run = ($urandom_range(3) == 0) ? $urandom_range(4, 2) : 1;
          for (int b = 0; b < run; b++) begin
            pattern++;
            release_at   = estimate - 33 + int'($urandom_range(30 + knobs.late_release));
            last_release = last_release + 1 + int'($urandom_range(2));
            if (release_at > last_release) begin
              last_release = release_at;
            end
            job.releases.push_back(last_release);
          end
          // Fold the run into the next step now and then, as the interpreter does
          if ($urandom_range(1) == 0) begin
            job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, pattern), run));
          end else begin
            folded = run;
          end
          after_boundary = 1'b1;
          continue;
        end
        after_boundary = 1'b0;
        steps_before   = job.steps.size();
        pick -= boundary_w;
        if (extended && $urandom_range(4) == 0) begin
          add_random_poll(job, cfg, pattern, estimate);
        end else if (pick < shift_w) begin
          length = $urandom_range(knobs.max_count, 1);
          if (prpg && $urandom_range(1) == 0) begin
            add_prpg_shift(job, cfg, length, $urandom_range(3) != 0, pattern,
                           extended && $urandom_range(2) == 0, $urandom_range(3) == 0);
          end else begin
            add_shift(job, cfg, length, $urandom_range(3) != 0, pattern,
                      extended && $urandom_range(2) == 0);
          end
          estimate += length * int'(cfg.div);
        end else if (pick < shift_w + capture_w) begin
          job.add_step(make_step(STEP_CAPTURE, cfg, 1, pattern));
          if (prpg && $urandom_range(3) == 0) job.steps[$] = with_load(job, job.steps[$]);
          estimate += int'(cfg.div);
        end else if (pick < shift_w + capture_w + update_w) begin
          job.add_step(make_step(STEP_UPDATE, cfg, 1, pattern));
          estimate += 2 * int'(cfg.div);
        end else if (pick < shift_w + capture_w + update_w + idle_w) begin
          length = ($urandom_range(3) == 0) ? 1 : $urandom_range(20, 1);
          job.add_step(make_step(STEP_IDLE, cfg, length, pattern));
          estimate += length;
        end else begin
          int window;
          int delay;
          int hold;
          window = $urandom_range(24, 4);
          delay  = $urandom_range(window - 2, 1);
          hold   = $urandom_range(window - 1 - delay, 1);
          case ($urandom_range(
              19
          ))
            0: delay = window + $urandom_range(4);
            1: hold = window;
            default: ;
          endcase
          add_atspeed(job, cfg, window, $urandom_range(1), delay, hold, pattern);
          estimate += window;
        end
        if (folded > 0) begin
          job.steps[steps_before] = fold(job.steps[steps_before], folded);
          folded = 0;
        end
      end
      case ($urandom_range(
          19
      ))
        0: job.add_step(fold(make_error(cfg, CAUSE_ILLEGAL_INSTR), folded));
        1: job.add_step(fold(make_error(cfg, CAUSE_LENGTH_ERROR), folded));
        2: begin
          if (folded > 0) job.add_step(fold(make_step(STEP_BOUNDARY, cfg, 1, pattern), folded));
          if (job.steps[$].kind == STEP_BOUNDARY) job.add_step(make_step(STEP_END, cfg));
        end
        default: job.add_step(fold(make_step(STEP_END, cfg), folded));
      endcase

      // Occasional faults: host abort, isolation loss, a late record, stale acknowledge
      case ($urandom_range(
          15
      ))
        0, 1: job.abort_at = $urandom_range(estimate + 4, job.start_at);
        2: if (!loop) job.iso_drop_at = $urandom_range(estimate, job.start_at + 3);
        3:
        if (job.recs.size() > 0) begin
          int index;
          index = $urandom_range(job.recs.size() - 1);
          job.rec_push[index] = $urandom_range(estimate + 10, job.start_at);
        end
        4: job.ack_high_until = $urandom_range(estimate, 2);
        default: ;
      endcase
      if (extended && $urandom_range(1) == 0) begin
        job.queue_init = $urandom_range(RSP_QUEUE_DEPTH);
        for (int w = $urandom_range(3, 1); w > 0; w--) begin
          int from;
          from = $urandom_range(estimate, job.start_at);
          job.pop_stop_from.push_back(from);
          job.pop_stop_to.push_back(from + $urandom_range(60, 1));
        end
        job.hold_slack = 500;
      end
      run_job(job);
    end
  endtask

  // Run a set when it is named, with every self-test set, or with all sets
  function automatic bit selected(string test_name, string set_name);
    return (test_name == "all") || (test_name == set_name)
        || ((test_name == "selftest") && (set_name.substr(0, 8) == "selftest_"));
  endfunction

  initial begin
    string       test_name;
    int          random_jobs;
    bit          covered;
    int unsigned waits_before;
    int unsigned fold_waits;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("JOBS=%d", random_jobs)) random_jobs = 300;
    model          = new();
    jobs_run       = 0;
    wrapper_errors = 0;
    late_checks    = 0;

    rst_n          = 1'b0;
    job_start      = 1'b0;
    run            = 1'b0;
    start          = 1'b0;
    isolated       = 1'b0;
    self_test      = 1'b0;
    abort_now      = 1'b0;
    step_valid     = 1'b0;
    step           = '0;
    rec_valid      = 1'b0;
    rec            = '0;
    release_pulse  = 1'b0;
    wso            = 1'b0;
    wpo            = '0;
    occ_ack        = 1'b0;
    poll_param     = '0;
    prpg_param     = '0;
    rsp_free       = RSP_FREE_W'(RSP_QUEUE_DEPTH);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    $display("tb_sgi_port: test %s, MAX_PORT_W %0d", test_name, MAX_PORT_W);
    if (test_name == "all" || test_name == "divides") begin
      test_divides();
      $display("divides: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "widths") begin
      test_widths();
      $display("widths: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "wir") begin
      test_wir();
      $display("wir: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "boundaries") begin
      test_boundaries();
      $display("boundaries: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "folds") begin
      waits_before = model.waits_seen;
      test_folds();
      $display("folds: %0d jobs so far, %0d errors", jobs_run, model.errors);
      fold_waits = model.waits_seen - waits_before;
    end
    if (test_name == "all" || test_name == "late_first_record") begin
      test_late_first_record();
      $display("late_first_record: %0d jobs so far, %0d errors, %0d late cases checked", jobs_run,
               model.errors, late_checks);
    end
    if (test_name == "all" || test_name == "underrun") begin
      test_underrun();
      $display("underrun: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "aborts") begin
      test_aborts();
      $display("aborts: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "occ") begin
      test_occ();
      $display("occ: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "dcmp") begin
      test_dcmp();
      $display("dcmp: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "poll") begin
      test_poll();
      $display("poll: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "hold") begin
      test_hold();
      $display("hold: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "random") begin
      test_random(random_jobs);
      $display("random: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "poll_random") begin
      test_random(random_jobs, 1'b1);
      $display("poll_random: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_serial")) begin
      test_selftest_serial();
      $display("selftest_serial: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_parallel")) begin
      test_selftest_parallel();
      $display("selftest_parallel: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_poll")) begin
      test_selftest_poll();
      $display("selftest_poll: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_collect")) begin
      test_selftest_collect();
      $display("selftest_collect: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_atspeed")) begin
      test_selftest_atspeed();
      $display("selftest_atspeed: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (selected(test_name, "selftest_random")) begin
      test_random(random_jobs, 1'b1, 1'b1);
      $display("selftest_random: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "prpg_shift") begin
      test_prpg_shift();
      $display("prpg_shift: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "prpg_load") begin
      test_prpg_load();
      $display("prpg_load: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "prpg_selftest") begin
      test_prpg_selftest();
      $display("prpg_selftest: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "prpg_hold") begin
      test_prpg_hold();
      $display("prpg_hold: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end
    if (test_name == "all" || test_name == "prpg_random") begin
      test_random(random_jobs, 1'b1, 1'b0, 1'b1);
      $display("prpg_random: %0d jobs so far, %0d errors", jobs_run, model.errors);
    end

    // Require that the checks saw what they are for
    covered = (jobs_run > 0) && (model.cycles_checked > 0);
    if (test_name == "all" || test_name == "random") begin
      covered &= model.beats_checked > 500 && model.ends_seen > 10 && model.windows_checked > 10;
    end
    if (test_name == "all" || test_name == "divides") begin
      for (int d = 2; d <= 16; d++) covered &= model.divides_seen[d];
    end
    if (test_name == "all" || test_name == "widths") begin
      for (int w = 1; w <= MAX_PORT_W; w++) covered &= model.widths_seen[w];
    end
    if (test_name == "all" || test_name == "underrun") covered &= model.underruns_seen >= 5;
    if (test_name == "all" || test_name == "boundaries") covered &= model.waits_seen > 0;
    if (test_name == "all" || test_name == "late_first_record") covered &= late_checks == 60;
    if (test_name == "all" || test_name == "occ") covered &= model.timeouts_seen > 10;
    if (test_name == "all" || test_name == "aborts") covered &= model.parks_seen > 20;
    if (test_name == "all" || test_name == "wir") covered &= model.wrapper_checks >= 5;
    if (test_name == "all" || test_name == "folds") covered &= fold_waits > 600;
    if (test_name == "all" || test_name == "random") covered &= model.dcmp_cycles > 1000;
    if (test_name == "all" || test_name == "poll") begin
      covered &= model.poll_matches > 40 && model.poll_timeouts > 10 && model.poll_checks > 1000;
    end
    if (test_name == "all" || test_name == "hold") begin
      covered &= model.held_seen > 100 && model.collect_beats > 500;
    end
    if (test_name == "all" || test_name == "poll_random") begin
      covered &= model.polls_seen > 100 && model.poll_matches > 20 && model.poll_timeouts > 10
          && model.held_seen > 100 && model.collect_beats > 500;
    end
    if (test_name == "all" || test_name == "dcmp") begin
      covered &= model.follow_cycles > 100 && model.dcmp_wait_cycles > 10
          && model.dcmp_abort_drops > 10;
    end
    if (selected(test_name, "selftest_serial")) begin
      covered &= model.loop_beats >= 15 * 12 && model.loop_pin_cycles > 1000;
    end
    if (selected(test_name, "selftest_parallel")) covered &= model.loop_lanes_cut > 10;
    if (selected(test_name, "selftest_poll")) begin
      covered &= model.poll_matches >= 36 && model.poll_timeouts >= 36 && model.loop_polls > 1000;
    end
    if (selected(test_name, "selftest_collect")) begin
      covered &= model.held_seen > 50 && model.collect_beats >= 12 * 26;
    end
    if (selected(test_name, "selftest_atspeed")) covered &= model.loop_windows >= 24;
    if (selected(test_name, "selftest_random")) begin
      covered &= model.loop_beats > 500 && model.loop_windows > 10 && model.polls_seen > 50
          && model.poll_matches > 10 && model.held_seen > 50;
    end

    if (test_name == "all" || test_name == "prpg_shift") begin
      covered &= model.prpg_widths_seen[1] > 400 && model.prpg_periods > 1500;
      covered &= model.prpg_widths_seen[(MAX_PORT_W < 16) ? MAX_PORT_W : 16] > 400;
      covered &= model.prpg_widths_seen[MAX_PORT_W] > 400;
    end
    if (test_name == "all" || test_name == "prpg_load") covered &= model.prpg_loads >= 40;
    if (test_name == "all" || test_name == "prpg_selftest") covered &= model.prpg_loop_beats >= 40;
    if (test_name == "all" || test_name == "prpg_hold") covered &= model.prpg_held > 100;
    if (test_name == "all" || test_name == "prpg_random") begin
      covered &= model.prpg_periods > 1000 && model.prpg_loads > 50 && model.prpg_held > 20;
    end

    $display("tb_sgi_port: %0d jobs, %0d cycles, %0d beats, %0d windows, %0d timeouts", jobs_run,
             model.cycles_checked, model.beats_checked, model.windows_checked, model.timeouts_seen);
    $display(
        "tb_sgi_port: %0d ends, %0d program errors, %0d underruns, %0d wait cycles, %0d parks, %0d wrapper checks",
        model.ends_seen, model.errors_seen, model.underruns_seen, model.waits_seen,
        model.parks_seen, model.wrapper_checks);
    $display(
        "tb_sgi_port: dcmp high in %0d cycles, %0d under capture-follow, %0d in waits, %0d cleared by an abort",
        model.dcmp_cycles, model.follow_cycles, model.dcmp_wait_cycles, model.dcmp_abort_drops);
    $display(
        "tb_sgi_port: %0d POLL steps, %0d attempts, %0d matches, %0d timeouts, %0d held cycles, %0d collected beats",
        model.polls_seen, model.attempts_seen, model.poll_matches, model.poll_timeouts,
        model.held_seen, model.collect_beats);
    $display(
        "tb_sgi_port: self-test %0d beats, %0d with lanes cut, %0d POLL samples, %0d windows, %0d pin cycles",
        model.loop_beats, model.loop_lanes_cut, model.loop_polls, model.loop_windows,
        model.loop_pin_cycles);
    $display(
        "tb_sgi_port: PRPG %0d loads, %0d periods, %0d held cycles, %0d looped-back beats, %0d state checks",
        model.prpg_loads, model.prpg_periods, model.prpg_held, model.prpg_loop_beats,
        model.prpg_state_checks);
    if (!covered) begin
      $error("too little seen for a verdict");
    end
    if (model.errors == 0 && wrapper_errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model errors, %0d wrapper errors", model.errors, wrapper_errors);
    end
    $finish;
  end

endmodule
