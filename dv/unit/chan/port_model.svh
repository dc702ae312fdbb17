// Port engine reference model

`include "prpg_model.svh"

// One recorded clock cycle: the inputs driven and the outputs seen
typedef struct packed {
  logic                job_start;
  logic                run;
  logic                start;
  logic                isolated;
  logic                job_abort;
  logic                release_pulse;
  logic                wso;
  logic [PORT_W-1:0]   wpo;
  logic                ack;
  logic                wrck;
  logic                selectwir;
  logic                shiftwr;
  logic                capturewr;
  logic                updatewr;
  logic                wsi;
  logic [PORT_W-1:0]   wpi;
  logic [DCMP_W-1:0]   dcmp;
  logic                beat_valid;
  beat_t               beat;
  logic                cap_start;
  logic [1:0]          cap_pulses;
  logic [7:0]          cap_spacing;
  logic                cap_los;
  logic [WINDOW_W-1:0] cap_window;
  logic                occ_req;
  logic [1:0]          occ_pulses;
  logic [7:0]          occ_spacing;
  logic                occ_los;
  logic                timeout;
  logic                cap_idle;
  logic                end_pulse;
  logic                abort_pulse;
  cause_e              abort_cause;
  logic [COUNT_W-1:0]  bwait;
  logic                poll_taken;
  logic [ATTEMPT_W-1:0] poll_attempts;
  logic [POLL_W-1:0]   poll_resp;
  logic [COUNT_W-1:0]  hold_count;
  logic [RSP_FREE_W-1:0] rsp_free;
  logic                prpg_taken;
  logic [PRPG_W-1:0]   prpg_state;
} port_cycle_t;

// Scheduled wrapper values of one cycle, before parking and isolation
typedef struct packed {
  logic              wrck;
  logic              shiftwr;
  logic              capturewr;
  logic              updatewr;
  logic              selectwir;
  logic              wsi;
  logic [PORT_W-1:0] wpi;
  logic [DCMP_W-1:0] dcmp;
  logic              following;
  logic              waiting;
  logic              held;
} port_sched_t;

// A response sample the schedule calls for
typedef struct packed {
  int unsigned              cycle;
  logic                     parallel;
  logic [WIDTH_W-1:0]       width;
  logic [PORT_W-1:0]        expect_bits;
  logic [PORT_W-1:0]        mask;
  logic                     expect_valid;
  logic [PATTERN_W-1:0]     pattern;
  logic [SHIFT_COUNT_W-1:0] position;
  logic                     respond;
  logic                     collect;
  logic                     last;
  logic [PORT_W-1:0]        stim;
  logic                     prpg;
} port_sample_t;

// A POLL response sample: its cycle, the attempt's first cycle and the shift bit of lane 0
typedef struct packed {
  int unsigned        cycle;
  int unsigned        attempt_at;
  int unsigned        base;
  logic               parallel;
  logic [WIDTH_W-1:0] width;
} port_poll_sample_t;

// An at-speed window the schedule calls for
typedef struct packed {
  int unsigned first;
  int unsigned length;
  logic [1:0]  pulses;
  logic [7:0]  spacing;
  logic        los;
} port_window_t;

// What the wrapper sees at one rising WRCK edge with ShiftWR high
typedef struct packed {
  logic              select_wir;
  logic              wsi;
  logic [PORT_W-1:0] wpi;
} port_edge_t;

// A stimulus value that a SHIFT hands to the wrapper
typedef struct packed {
  logic              select_wir;
  logic              parallel;
  logic [PORT_W-1:0] value;
} port_stim_t;

localparam int PORT_NEVER = 32'h3fff_ffff;

// Lanes below the port width
function automatic logic [PORT_W-1:0] port_lanes(logic [WIDTH_W-1:0] width);
  logic [PORT_W-1:0] lanes;
  for (int lane = 0; lane < PORT_W; lane++) begin
    lanes[lane] = (lane < int'(width)) && (lane < MAX_PORT_W);
  end
  return lanes;
endfunction

// Everything the testbench drives for one job, in cycles from its job_start
class port_job;
  string          name;
  int             start_at;
  step_t          steps          [$];
  int             step_push      [$];
  record_t        recs           [$];
  int             rec_push       [$];
  int             releases       [$];
  int             occ_delay      [$];
  int             occ_hold       [$];
  int             abort_at;
  int             iso_drop_at;
  int             ack_high_until;
  int             wir_length;
  logic    [31:0] wir_expect;

  // Loop the port back and keep isolation low
  bit             self_test;

  // POLL parameters in step order, and the status register of a BIST engine
  // that the wrapper captures: status_value[i] from cycle status_from[i] on
  poll_param_t    polls          [$];
  int             status_from    [$];
  logic    [31:0] status_value   [$];
  int             bist_width;

  // PRPG taps and seeds, one for each step that loads the PRPG, in step order
  prpg_param_t    prpgs          [$];

  // Response queue: entries at job start, cycles in which it takes no pop,
  // extra cycles allowed for holds, and the free count seen in each cycle
  int             queue_init;
  int             pop_stop_from  [$];
  int             pop_stop_to    [$];
  int             hold_slack;
  int             free_seen      [$];

  function new(string name);
    this.name           = name;
    this.start_at       = 12;
    this.abort_at       = -1;
    this.iso_drop_at    = -1;
    this.ack_high_until = -1;
    this.wir_length     = 0;
    this.wir_expect     = '0;
    this.bist_width     = 0;
    this.queue_init     = 0;
    this.hold_slack     = 0;
    this.self_test      = 1'b0;
  endfunction

  // Value of the BIST status register in a cycle
  function logic [31:0] status(int cycle);
    logic [31:0] value;
    value = '0;
    foreach (status_from[i]) begin
      if (status_from[i] <= cycle) value = status_value[i];
    end
    return value;
  endfunction

  // Whether the response queue takes no pop in a cycle
  function bit pop_stopped(int cycle);
    foreach (pop_stop_from[i]) begin
      if (cycle >= pop_stop_from[i] && cycle < pop_stop_to[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Free entries the port engine sees in a cycle, all of them where none were recorded
  function int free_at(int cycle);
    if (cycle >= 0 && cycle < free_seen.size()) return free_seen[cycle];
    return RSP_QUEUE_DEPTH;
  endfunction

  // Queue a step, available from the given cycle
  function void add_step(step_t step, int push = 1);
    steps.push_back(step);
    step_push.push_back(push);
  endfunction

  function void add_rec(record_t rec, int push = 1);
    recs.push_back(rec);
    rec_push.push_back(push);
  endfunction

  // List the job for a failure report
  function void show();
    $display("job %s: start %0d, abort %0d, isolation drop %0d, ack high until %0d, self-test %0d",
             name, start_at, abort_at, iso_drop_at, ack_high_until, self_test);
    foreach (steps[i]) begin
      $display(
          "  step %0d at %0d: %s par %0d w %0d d %0d sel %0d dcmp %h/%h count %0d rsp %0d los %0d window %0d prpg %0d load %0d",
          i, step_push[i], steps[i].kind.name(), steps[i].port.parallel, steps[i].port.width,
          steps[i].port.div, steps[i].port.select_wir, steps[i].port.dcmp_level,
          steps[i].port.dcmp_follow, steps[i].count, steps[i].respond, steps[i].los,
          steps[i].window, steps[i].prpg, steps[i].prpg_load);
    end
    foreach (polls[i]) begin
      $display("  poll %0d: fill %h expect %h mask %h interval %0d limit %0d update %0d", i,
               polls[i].fill, polls[i].expect_bits, polls[i].mask, polls[i].interval,
               polls[i].limit, polls[i].update);
    end
    foreach (prpgs[i]) begin
      $display("  prpg %0d: taps %h seed %h", i, prpgs[i].taps, prpgs[i].seed);
    end
    foreach (releases[i]) begin
      $display("  release %0d at %0d", i, releases[i]);
    end
  endfunction
endclass

// Cycle model of the port engine and capture sequencer, from the timing schedule
class port_model;
  port_sched_t  sched           [       $];
  port_sample_t samples         [       $];
  port_window_t windows         [       $];
  port_stim_t   stims           [       $];
  int           stop_at;

  // POLL and hold events of the plan
  bit           poll_taken_at   [int];
  int           attempt_at      [int];
  logic [31:0]  resp_at         [int];
  port_poll_sample_t poll_samples [$];
  int           commit_at       [$];
  int           commit_low      [$];
  int           poll_first      [$];
  int           poll_end        [$];
  int           poll_tries      [$];

  // PRPG: the state from each cycle of change on, and the cycles that take the register
  prpg_model    prpg;
  int           prpg_change_at  [$];
  logic [63:0]  prpg_change_to  [$];
  bit           prpg_taken_at   [int];
  bit           stop_is_end;
  cause_e       stop_cause;
  int           horizon;
  int           errors;
  int           shown;

  // Measures of what the checks covered
  int unsigned  cycles_checked;
  int unsigned  beats_checked;
  int unsigned  windows_checked;
  int unsigned  timeouts_seen;
  int unsigned  underruns_seen;
  int unsigned  ends_seen;
  int unsigned  errors_seen;
  int unsigned  waits_seen;
  int unsigned  wrapper_checks;
  int unsigned  parks_seen;
  int unsigned  dcmp_cycles;
  int unsigned  follow_cycles;
  int unsigned  dcmp_wait_cycles;
  int unsigned  dcmp_abort_drops;
  int unsigned  polls_seen;
  int unsigned  attempts_seen;
  int unsigned  poll_matches;
  int unsigned  poll_timeouts;
  int unsigned  held_seen;
  int unsigned  collect_beats;
  int unsigned  poll_checks;
  int unsigned  loop_beats;
  int unsigned  loop_lanes_cut;
  int unsigned  loop_polls;
  int unsigned  loop_pin_cycles;
  int unsigned  loop_windows;
  int unsigned  prpg_loads;
  int unsigned  prpg_periods;
  int unsigned  prpg_held;
  int unsigned  prpg_loop_beats;
  int unsigned  prpg_state_checks;
  int unsigned  prpg_widths_seen[PORT_W+1];
  bit           divides_seen    [      17];
  bit           widths_seen     [PORT_W+1];

  function new();
    errors = 0;
    prpg   = new();
  endfunction

  // Note the PRPG state from a cycle on
  function void prpg_note(int cycle);
    prpg_change_at.push_back(cycle);
    prpg_change_to.push_back(prpg.state);
  endfunction

  function void fail(string text);
    errors++;
    shown++;
    if (shown <= 12) begin
      $error("%s", text);
    end
  endfunction

  // Extend the schedule to cover a cycle, holding the data lanes
  function void reach(int cycle, logic select_wir, logic wsi, logic [PORT_W-1:0] wpi,
                      logic [DCMP_W-1:0] dcmp);
    port_sched_t entry;
    entry           = '0;
    entry.selectwir = select_wir;
    entry.wsi       = wsi;
    entry.wpi       = wpi;
    entry.dcmp      = dcmp;
    while (sched.size() <= cycle) begin
      sched.push_back(entry);
    end
  endfunction

  function void stop(int cycle, bit is_end, cause_e cause);
    stop_at     = cycle;
    stop_is_end = is_end;
    stop_cause  = cause;
  endfunction

  // Beats committed and not yet seen by the response queue in a cycle: a
  // period commits in its last k = 0 cycle and its beat is pushed in the cycle
  // after its sample, which the free count shows one cycle later
  function int committed(int cycle);
    int count;
    count = 0;
    foreach (commit_at[i]) begin
      if (commit_at[i] <= cycle && cycle <= commit_at[i] + commit_low[i]) count++;
    end
    return count;
  endfunction

  // Lay out the schedule of a job: steps back to back from start + 3
  function void plan(port_job job, bit counting = 1'b1);
    int                        t;
    int                        pend;
    int                        passed;
    int                        next_rec;
    int                        ready;
    int                        need;
    int                        length;
    int                        divide;
    int                        low;
    logic                      select_wir;
    logic                      wsi;
    logic         [PORT_W-1:0] wpi;
    port_sched_t               entry;
    step_t                     step;
    record_t                   rec;
    port_sample_t              sample;
    port_window_t              window;
    port_stim_t                stim;
    bit                        stopped;
    logic         [DCMP_W-1:0] dcmp_level;
    logic         [DCMP_W-1:0] dcmp_step;
    logic                      following;
    int                        next_poll;
    poll_param_t               param;
    int                        attempt;
    int                        width;
    int                        shift_bits;
    logic         [      31:0] result;
    logic         [      31:0] loop_result;
    logic         [      31:0] capture_status;
    logic         [      31:0] bits_mask;
    port_poll_sample_t         poll_sample;
    int                        first;
    int                        last_first;
    int                        next_prpg;
    logic         [      31:0] prpg_value;

    sched.delete();
    samples.delete();
    windows.delete();
    stims.delete();
    poll_taken_at.delete();
    attempt_at.delete();
    resp_at.delete();
    poll_samples.delete();
    commit_at.delete();
    commit_low.delete();
    poll_first.delete();
    poll_end.delete();
    poll_tries.delete();
    prpg.clear();
    prpg_change_at.delete();
    prpg_change_to.delete();
    prpg_taken_at.delete();
    next_prpg = 0;
    next_poll = 0;
    stop_at     = -1;
    stop_is_end = 1'b0;
    stop_cause  = CAUSE_DONE;
    t           = job.start_at + 3;
    pend        = 0;
    passed      = 0;
    next_rec    = 0;
    select_wir  = 1'b0;
    wsi         = 1'b0;
    wpi         = '0;
    stopped     = 1'b0;
    horizon     = (job.abort_at >= 0) ? job.abort_at + 8 : PORT_NEVER;
    dcmp_level  = '0;
    reach(t - 1, 1'b0, 1'b0, '0, '0);

    for (int i = 0; i < job.steps.size() && !stopped; i++) begin
      step = job.steps[i];
      if (step.kind == STEP_BOUNDARY) begin
        pend += int'(step.bounds);
        continue;
      end

      // Wait at boundaries for release credits. Boundaries folded into the
      // step count like any other, but only a boundary queued on its own
      // makes a late step a wait rather than an underrun.
      ready = t;
      if (pend + int'(step.bounds) > 0) begin
        need = passed + pend + int'(step.bounds);
        if (job.releases.size() < need) begin
          ready = PORT_NEVER;
        end else if (job.releases[need-1] + 3 > ready) begin
          ready = job.releases[need-1] + 3;
        end

        // A SHIFT or LOS capture behind a boundary, folded or not, also waits
        // there until its first record is at the queue head
        if (step.kind == STEP_SHIFT || (step.kind == STEP_ATSPEED && step.los)) begin
          if (next_rec >= job.recs.size()) begin
            ready = PORT_NEVER;
          end else if (job.rec_push[next_rec] + 2 > ready) begin
            ready = job.rec_push[next_rec] + 2;
          end
        end
      end
      if (pend > 0) begin
        if (job.step_push[i] + 2 > ready) begin
          ready = job.step_push[i] + 2;
        end
      end else if (job.step_push[i] > t - 2) begin
        stop(t, 1'b0, CAUSE_UNDERRUN);
        stopped = 1'b1;
        break;
      end
      if (ready >= horizon || ready >= t + 4000) begin
        for (int c = t; c < horizon && c < t + 4000; c++) begin
          reach(c, select_wir, wsi, wpi, dcmp_level);
          sched[c].waiting = 1'b1;
        end
        stopped = 1'b1;
        break;
      end
      for (int c = t; c < ready; c++) begin
        reach(c, select_wir, wsi, wpi, dcmp_level);
        sched[c].waiting = 1'b1;
      end
      t = ready;
      passed += pend + int'(step.bounds);
      pend   = 0;

      // Load the PRPG: the state reads as the seed from the step's first cycle
      if (step.prpg_load) begin
        if (next_prpg >= job.prpgs.size()) begin
          fail($sformatf("%s: a step loads the PRPG without parameters", job.name));
          stopped = 1'b1;
          break;
        end
        prpg.load(job.prpgs[next_prpg].taps, job.prpgs[next_prpg].seed);
        next_prpg++;
        prpg_taken_at[t] = 1'b1;
        prpg_note(t);
        if (counting) prpg_loads++;
      end

      // Lay out the step
      divide = int'(step.port.div);
      low    = divide - divide / 2;
      if (step.kind inside {STEP_SHIFT, STEP_CAPTURE, STEP_UPDATE, STEP_IDLE, STEP_ATSPEED,
                            STEP_POLL}) begin
        select_wir = step.port.select_wir;
      end

      // Decompressor control of the step; the follow bits only in captures
      following = (step.kind inside {STEP_CAPTURE, STEP_ATSPEED}) && (step.port.dcmp_follow != '0);
      dcmp_step = step.port.dcmp_level;
      if (step.kind inside {STEP_CAPTURE, STEP_ATSPEED}) dcmp_step |= step.port.dcmp_follow;
      case (step.kind)
        STEP_SHIFT: begin
          divides_seen[divide] = 1'b1;
          if (step.port.parallel) begin
            widths_seen[step.port.width] = 1'b1;
          end
          first = t;
          for (int p = 0; p < int'(step.count) && !stopped; p++) begin
            // The record is due at the period's first cycle, held or not
            if (next_rec >= job.recs.size() || job.rec_push[next_rec] > first - 2) begin
              stop(first, 1'b0, CAUSE_UNDERRUN);
              stopped = 1'b1;
              break;
            end
            rec = job.recs[next_rec];
            next_rec++;
            if (step.prpg) begin
              // The PRPG steps where the period's stimulus is launched
              prpg_value = prpg.shift(step.port.parallel, int'(step.port.width));
              prpg_note(first);
              if (counting) begin
                prpg_periods++;
                prpg_widths_seen[step.port.width]++;
              end
              if (step.port.parallel) begin
                wpi = prpg_value & port_lanes(step.port.width);
              end else begin
                wsi = prpg_value[0];
              end
            end else if (step.port.parallel) begin
              wpi = rec.stim & port_lanes(6'd32);
            end else begin
              wsi = rec.stim[0];
            end
            stim.select_wir = step.port.select_wir;
            stim.parallel   = step.port.parallel;
            stim.value      = step.port.parallel ? wpi : PORT_W'(wsi);
            stims.push_back(stim);

            // A sampled period repeats k = 0 while the queue cannot take its
            // beat on top of those committed, judged in the cycle before
            last_first = first;
            if (step.respond || step.collect) begin
              while (job.free_at(last_first - 1) < committed(last_first - 1) + 1
                     && last_first < horizon && last_first < first + 100000) begin
                last_first++;
              end
              commit_at.push_back(last_first);
              commit_low.push_back(low);
            end
            for (int c = first; c < last_first + divide; c++) begin
              int k;
              k = (c <= last_first) ? 0 : c - last_first;
              reach(c, select_wir, wsi, wpi, dcmp_level);
              entry           = sched[c];
              entry.wrck      = (k >= low);
              entry.shiftwr   = 1'b1;
              entry.selectwir = select_wir;
              entry.wsi       = wsi;
              entry.wpi       = wpi;
              entry.dcmp      = dcmp_step;
              entry.held      = (c > first) && (c <= last_first);
              sched[c]        = entry;
              if (entry.held && step.prpg && counting) prpg_held++;
              if ((step.respond || step.collect) && (c == last_first + low - 1)) begin
                sample.cycle        = c;
                sample.parallel     = step.port.parallel;
                sample.width        = step.port.width;
                sample.expect_bits  = rec.expect_bits;
                sample.mask         = rec.mask;
                sample.expect_valid = rec.expect_valid;
                sample.pattern      = step.pattern;
                sample.position     = SHIFT_COUNT_W'(p);
                sample.respond      = step.respond;
                sample.collect      = step.collect;
                sample.last         = (p == int'(step.count) - 1);
                sample.stim         = step.prpg ? stim.value : rec.stim;
                sample.prpg         = step.prpg;
                samples.push_back(sample);
              end
            end
            first = last_first + divide;
          end
          length = first - t;
        end
        STEP_POLL: begin
          if (next_poll >= job.polls.size()) begin
            fail($sformatf("%s: a POLL step without parameters", job.name));
            stopped = 1'b1;
            break;
          end
          param = job.polls[next_poll];
          next_poll++;
          poll_taken_at[t-2] = 1'b1;
          if (counting) polls_seen++;
          divides_seen[divide] = 1'b1;
          width = int'(step.port.width);
          shift_bits = int'(step.count) * width;
          bits_mask = (shift_bits >= 32) ? '1 : ((32'd1 << shift_bits) - 1);
          attempt = 1;
          poll_first.push_back(t);
          forever begin
            attempt_at[t] = attempt;
            if (counting) attempts_seen++;
            first = t;
            loop_result = '0;

            // Capture, with the status loaded where WRCK rises
            for (int j = 0; j < divide; j++) begin
              reach(t + j, select_wir, wsi, wpi, dcmp_level);
              entry           = sched[t+j];
              entry.wrck      = (j >= low);
              entry.capturewr = 1'b1;
              entry.selectwir = select_wir;
              entry.dcmp      = dcmp_step;
              sched[t+j]      = entry;
            end
            capture_status = job.status(t + low);
            t += divide;

            // Shift the fill: lane l of period p drives FILL[(p * W + l) mod 32]
            for (int p = 0; p < int'(step.count); p++) begin
              logic [PORT_W-1:0] value;
              value = '0;
              for (int lane = 0; lane < width; lane++) begin
                value[lane] = param.fill[(p*width+lane)%32];
                if (p * width + lane < 32) loop_result[p*width+lane] = value[lane];
              end
              if (step.port.parallel) begin
                wpi = value & port_lanes(6'd32);
              end else begin
                wsi = value[0];
              end
              stim.select_wir = step.port.select_wir;
              stim.parallel   = step.port.parallel;
              stim.value      = step.port.parallel ? wpi : PORT_W'(wsi);
              stims.push_back(stim);
              for (int k = 0; k < divide; k++) begin
                reach(t + k, select_wir, wsi, wpi, dcmp_level);
                entry           = sched[t+k];
                entry.wrck      = (k >= low);
                entry.shiftwr   = 1'b1;
                entry.selectwir = select_wir;
                entry.wsi       = wsi;
                entry.wpi       = wpi;
                entry.dcmp      = dcmp_step;
                sched[t+k]      = entry;
              end
              poll_sample.cycle      = t + low - 1;
              poll_sample.attempt_at = first;
              poll_sample.base       = p * width;
              poll_sample.parallel   = step.port.parallel;
              poll_sample.width      = step.port.width;
              poll_samples.push_back(poll_sample);
              t += divide;
            end

            // Update, when the POLL asks for it
            if (param.update) begin
              for (int j = 0; j < 2 * divide; j++) begin
                reach(t + j, select_wir, wsi, wpi, dcmp_level);
                entry           = sched[t+j];
                entry.wrck      = ((j % divide) >= low);
                entry.updatewr  = (j >= low) && (j <= divide + low - 1);
                entry.selectwir = select_wir;
                entry.dcmp      = dcmp_step;
                sched[t+j]      = entry;
              end
              t += 2 * divide;
            end

            // Decision gap; the response shows from its first cycle
            result = job.self_test ? loop_result : (capture_status & bits_mask);
            resp_at[t] = result;
            for (int j = 0; j < int'(G_POLL); j++) begin
              reach(t + j, select_wir, wsi, wpi, dcmp_level);
              sched[t+j].selectwir = select_wir;
              sched[t+j].dcmp      = dcmp_step;
            end
            t += int'(G_POLL);
            if (((result ^ param.expect_bits) & ~param.mask) == '0) begin
              if (counting) poll_matches++;
              poll_end.push_back(t);
              poll_tries.push_back(attempt);
              break;
            end
            if (attempt == int'(param.limit)) begin
              if (counting) poll_timeouts++;
              poll_end.push_back(t);
              poll_tries.push_back(attempt);
              stop(t, 1'b0, CAUSE_POLL_TIMEOUT);
              stopped = 1'b1;
              break;
            end
            for (int j = 0; j < int'(param.interval); j++) begin
              reach(t + j, select_wir, wsi, wpi, dcmp_level);
              sched[t+j].selectwir = select_wir;
              sched[t+j].dcmp      = dcmp_step;
            end
            t += int'(param.interval);
            attempt++;
            if (t >= horizon) break;
          end
          length = 0;
        end
        STEP_CAPTURE, STEP_UPDATE: begin
          length = (step.kind == STEP_CAPTURE) ? divide : 2 * divide;
          for (int j = 0; j < length; j++) begin
            reach(t + j, select_wir, wsi, wpi, dcmp_level);
            entry           = sched[t+j];
            entry.wrck      = ((j % divide) >= low);
            entry.capturewr = (step.kind == STEP_CAPTURE);
            entry.updatewr  = (step.kind == STEP_UPDATE) && (j >= low) && (j <= divide + low - 1);
            entry.selectwir = select_wir;
            entry.dcmp      = dcmp_step;
            entry.following = following;
            sched[t+j]      = entry;
          end
        end
        STEP_IDLE: begin
          length = int'(step.count);
          for (int j = 0; j < length; j++) begin
            reach(t + j, select_wir, wsi, wpi, dcmp_level);
            sched[t+j].selectwir = select_wir;
            sched[t+j].dcmp      = dcmp_step;
          end
        end
        STEP_ATSPEED: begin
          length = int'(step.window);
          if (step.los) begin
            if (next_rec >= job.recs.size() || job.rec_push[next_rec] > t - 2) begin
              stop(t, 1'b0, CAUSE_UNDERRUN);
              stopped = 1'b1;
            end else begin
              rec = job.recs[next_rec];
              next_rec++;
              if (step.port.parallel) begin
                wpi = rec.stim & port_lanes(6'd32);
              end else begin
                wsi = rec.stim[0];
              end
            end
          end
          if (!stopped) begin
            window.first   = t;
            window.length  = length;
            window.pulses  = step.pulses;
            window.spacing = step.spacing;
            window.los     = step.los;
            windows.push_back(window);
            for (int j = 0; j < length; j++) begin
              reach(t + j, select_wir, wsi, wpi, dcmp_level);
              entry           = sched[t+j];
              entry.shiftwr   = step.los;
              entry.capturewr = !step.los;
              entry.selectwir = select_wir;
              entry.dcmp      = dcmp_step;
              entry.following = following;
              sched[t+j]      = entry;
            end
          end
        end
        STEP_END: begin
          stop(t, 1'b1, CAUSE_DONE);
          stopped = 1'b1;
        end
        default: begin
          stop(t, 1'b0, step.error);
          stopped = 1'b1;
        end
      endcase
      if (!stopped) begin
        t += length;
        dcmp_level = step.port.dcmp_level;
      end
    end

    // Out of steps: a pending boundary waits, anything else underruns
    if (!stopped) begin
      if (pend > 0) begin
        for (int c = t; c < horizon && c < t + 4000; c++) begin
          reach(c, select_wir, wsi, wpi, dcmp_level);
          sched[c].waiting = 1'b1;
        end
      end else begin
        stop(t, 1'b0, CAUSE_UNDERRUN);
      end
    end
  endfunction

  // Cycle at which the testbench should give up on a job
  function int budget(port_job job);
    int last;
    last = (stop_at >= 0) ? stop_at : sched.size();
    if (job.abort_at >= 0 && job.abort_at < last) begin
      last = job.abort_at;
    end
    return last + 40;
  endfunction

  // Compare a recorded job with the schedule, cycle by cycle
  function void check(port_job job, ref port_cycle_t trace[$]);
    int                        run_low;
    int                        park_from;
    int unsigned               waits;
    port_sched_t               entry;
    port_cycle_t               now;
    logic                      iso_before;
    logic                      run_before;
    int                        abort_cycle;
    logic         [DCMP_W-1:0] want_dcmp;
    logic                      want;
    logic         [PORT_W-1:0] want_bus;
    int                        sample_index;
    bit                        cap_expected [int];
    bit                        open_at      [int];
    bit                        close_at     [int];
    bit                        req_at       [int];
    bit                        timeout_at   [int];
    port_window_t              window_at    [int];
    int                        last;
    int unsigned               holds;
    logic         [ATTEMPT_W-1:0] want_attempts;
    logic         [   POLL_W-1:0] want_resp;
    logic         [   POLL_W-1:0] traced     [int];
    int                        stop_limit;
    int                        prpg_index;
    logic         [        63:0] want_prpg;

    shown = 0;
    last = trace.size();

    // Find where the run ends
    run_low = last;
    for (int c = job.start_at; c < last; c++) begin
      if (!trace[c].run) begin
        run_low = c;
        break;
      end
    end
    park_from = run_low + 1;

    // The first abort cycle; decompressor control is low from the cycle after it
    abort_cycle = last;
    for (int c = 0; c < last; c++) begin
      if (trace[c].job_abort) begin
        abort_cycle = c;
        break;
      end
    end

    if (stop_at >= 0 && stop_at < park_from) begin
      park_from = stop_at;
    end
    if (run_low + 1 < sched.size() && (stop_at < 0 || run_low + 1 <= stop_at)) begin
      parks_seen++;
    end

    // Capture handshakes from the windows, rule by rule
    foreach (windows[w]) begin
      int first;
      int ack_at;
      int low_at;
      bit raised;
      bit closed;
      bit run_all;
      first = int'(windows[w].first);
      if (first - 2 >= run_low) begin
        continue;
      end
      cap_expected[first-1] = 1'b1;
      window_at[first-1] = windows[w];

      // Expect no request and no timeout in a self-test window
      if (job.self_test) begin
        loop_windows++;
        windows_checked++;
        continue;
      end
      // A handshake that closes in the cycle before the window counts as closed
      raised = trace[first-1].run && trace[first-1].isolated && !trace[first-1].ack
            && (!open_at.exists(first - 1) || close_at.exists(first - 1));
      closed = 1'b0;
      if (raised) begin
        ack_at = -1;
        low_at = -1;
        for (int c = first; c < last; c++) begin
          req_at[c]  = 1'b1;
          open_at[c] = 1'b1;
          if (trace[c].ack) begin
            ack_at = c;
            break;
          end
          if (!trace[c].isolated) begin
            break;
          end
        end
        if (ack_at >= 0) begin
          for (int c = ack_at + 1; c < last; c++) begin
            open_at[c] = 1'b1;
            if (!trace[c].ack) begin
              low_at = c;
              close_at[c] = 1'b1;
              break;
            end
          end
        end
        closed = (low_at >= 0) && (low_at <= first + int'(windows[w].length) - 1);
      end
      run_all = 1'b1;
      for (int c = first - 1; c <= first + int'(windows[w].length) - 1 && c < last; c++) begin
        run_all &= trace[c].run;
      end
      if (first + int'(windows[w].length) - 1 >= last) begin
        run_all = 1'b0;
      end
      if (run_all && !closed) begin
        timeout_at[first+int'(windows[w].length)] = 1'b1;
        timeouts_seen++;
      end
      windows_checked++;
    end

    // Responses of each POLL attempt as the wrapper gave them at the planned
    // samples; the plan took them from the status register instead
    stop_limit = (stop_at >= 0) ? stop_at : PORT_NEVER;
    foreach (poll_samples[i]) begin
      port_poll_sample_t sample;
      logic [PORT_W-1:0] lanes_value;
      sample = poll_samples[i];
      if (!traced.exists(sample.attempt_at)) traced[sample.attempt_at] = '0;
      if (int'(sample.cycle) >= last || int'(sample.base) >= 32) continue;
      if (job.self_test) begin
        lanes_value = sample.parallel ? (trace[sample.cycle].wpi & port_lanes(sample.width)) :
            PORT_W'(trace[sample.cycle].wsi);
        loop_polls++;
      end else begin
        lanes_value = sample.parallel ? (trace[sample.cycle].wpo & port_lanes(sample.width)) :
            PORT_W'(trace[sample.cycle].wso);
      end
      traced[sample.attempt_at] |= POLL_W'(lanes_value) << sample.base;
    end
    foreach (resp_at[gap]) begin
      int attempt_first;
      attempt_first = -1;
      foreach (attempt_at[a]) begin
        if (a < gap) attempt_first = a;
      end
      if (gap < last && gap - 2 < run_low && traced.exists(attempt_first)
          && traced[attempt_first] !== resp_at[gap]) begin
        fail($sformatf("%s cycle %0d: the wrapper gave response %h, the plan %h", job.name, gap,
                       traced[attempt_first], resp_at[gap]));
      end
    end

    // Walk the cycles
    prpg_index    = 0;
    want_prpg     = '0;
    waits         = 0;
    holds         = 0;
    want_attempts = '0;
    want_resp     = '0;
    sample_index  = 0;
    for (int c = 0; c < last; c++) begin
      now        = trace[c];
      iso_before = (c > 0) ? trace[c-1].isolated : 1'b0;
      run_before = (c > 0) ? trace[c-1].run : 1'b0;
      entry      = (c < sched.size() && c < park_from) ? sched[c] : '0;
      cycles_checked++;

      // Strobes, gated by the isolation of the cycle before
      want = entry.wrck && iso_before;
      if (now.wrck !== want)
        fail($sformatf("%s cycle %0d: wrck %b, expected %b", job.name, c, now.wrck, want));
      want = entry.shiftwr && iso_before;
      if (now.shiftwr !== want)
        fail($sformatf("%s cycle %0d: shiftwr %b, expected %b", job.name, c, now.shiftwr, want));
      want = entry.capturewr && iso_before;
      if (now.capturewr !== want)
        fail($sformatf("%s cycle %0d: capturewr %b, expected %b", job.name, c, now.capturewr, want
             ));
      want = entry.updatewr && iso_before;
      if (now.updatewr !== want)
        fail($sformatf("%s cycle %0d: updatewr %b, expected %b", job.name, c, now.updatewr, want));
      want = entry.selectwir && iso_before;
      if (now.selectwir !== want)
        fail($sformatf("%s cycle %0d: selectwir %b, expected %b", job.name, c, now.selectwir, want
             ));

      // Check that a self-test job moves no strobe, dcmp_o or clock request
      if (job.self_test) begin
        if ({now.wrck, now.selectwir, now.shiftwr, now.capturewr, now.updatewr} !== '0
            || now.dcmp !== '0 || now.occ_req !== 1'b0 || now.timeout !== 1'b0) begin
          fail($sformatf("%s cycle %0d: self-test pins wrck %b sel %b shift %b capture %b update %b dcmp %h occ_req %b timeout %b",
                         job.name, c, now.wrck, now.selectwir, now.shiftwr, now.capturewr,
                         now.updatewr, now.dcmp, now.occ_req, now.timeout));
        end
        loop_pin_cycles++;
      end

      // Decompressor control, gated like the strobes and cleared after an abort cycle
      want_dcmp = (iso_before && c <= abort_cycle) ? entry.dcmp : '0;
      if (now.dcmp !== want_dcmp)
        fail($sformatf("%s cycle %0d: dcmp %h, expected %h", job.name, c, now.dcmp, want_dcmp));
      if (want_dcmp != '0) dcmp_cycles++;
      if (want_dcmp != '0 && entry.following) follow_cycles++;
      if (want_dcmp != '0 && entry.waiting) dcmp_wait_cycles++;
      if (want_dcmp != '0 && c == abort_cycle) dcmp_abort_drops++;

      // Data lanes
      if (now.wsi !== entry.wsi)
        fail($sformatf("%s cycle %0d: wsi %b, expected %b", job.name, c, now.wsi, entry.wsi));
      if (now.wpi !== entry.wpi)
        fail($sformatf("%s cycle %0d: wpi %h, expected %h", job.name, c, now.wpi, entry.wpi));

      // End and abort in the stop cycle
      want = (c == stop_at) && stop_is_end && run_before;
      if (now.end_pulse !== want)
        fail($sformatf("%s cycle %0d: end %b, expected %b", job.name, c, now.end_pulse, want));
      want = (c == stop_at) && !stop_is_end && run_before;
      if (now.abort_pulse !== want) begin
        fail($sformatf("%s cycle %0d: abort %b, expected %b", job.name, c, now.abort_pulse, want));
      end else if (want && now.abort_cause !== stop_cause) begin
        fail($sformatf(
             "%s cycle %0d: abort cause %0d, expected %0d", job.name, c, now.abort_cause, stop_cause
             ));
      end
      if (want && stop_cause == CAUSE_UNDERRUN) underruns_seen++;
      if (want && stop_cause != CAUSE_UNDERRUN) errors_seen++;
      if ((c == stop_at) && stop_is_end && run_before) ends_seen++;

      // Boundary wait count, cleared by job_start
      if (c >= 1 && now.bwait !== COUNT_W'(waits)) begin
        fail($sformatf("%s cycle %0d: bwait %0d, expected %0d", job.name, c, now.bwait, waits));
      end
      if (entry.waiting && c <= run_low) begin
        waits++;
        waits_seen++;
      end

      // Held cycles, cleared by job_start
      if (c >= 1 && now.hold_count !== COUNT_W'(holds)) begin
        fail($sformatf("%s cycle %0d: hold count %0d, expected %0d", job.name, c, now.hold_count,
                       holds));
      end
      if (entry.held && c <= run_low) begin
        holds++;
        held_seen++;
      end

      // POLL: parameters taken two cycles before the step, the attempt from
      // its first cycle and the response from the first cycle of its gap
      want = poll_taken_at.exists(c) && (c < run_low) && (c < stop_limit);
      if (now.poll_taken !== want) begin
        fail($sformatf("%s cycle %0d: poll_taken %b, expected %b", job.name, c, now.poll_taken,
                       want));
      end
      if (attempt_at.exists(c) && c - 2 < run_low && c <= stop_limit) begin
        want_attempts = ATTEMPT_W'(attempt_at[c]);
      end
      if (resp_at.exists(c) && c - 2 < run_low && c <= stop_limit) begin
        want_resp = resp_at[c];
      end
      if (c >= 1 && now.poll_attempts !== want_attempts) begin
        fail($sformatf("%s cycle %0d: poll attempts %0d, expected %0d", job.name, c,
                       now.poll_attempts, want_attempts));
      end
      if (c >= 1 && now.poll_resp !== want_resp) begin
        fail($sformatf("%s cycle %0d: poll response %h, expected %h", job.name, c, now.poll_resp,
                       want_resp));
      end
      if (c >= 1 && (want_attempts != '0 || want_resp != '0)) poll_checks++;

      // PRPG state, cleared by job_start, and the register taken in the first
      // cycle of a step that loads it; a change counts while the job runs
      if (c >= 1) begin
        while (prpg_index < prpg_change_at.size() && prpg_change_at[prpg_index] <= c) begin
          if (prpg_change_at[prpg_index] <= run_low) want_prpg = prpg_change_to[prpg_index];
          prpg_index++;
        end
        if (now.prpg_state !== want_prpg) begin
          fail($sformatf("%s cycle %0d: PRPG state %h, expected %h", job.name, c, now.prpg_state,
                         want_prpg));
        end
        prpg_state_checks++;
      end
      want = prpg_taken_at.exists(c) && (c <= run_low);
      if (now.prpg_taken !== want) begin
        fail($sformatf("%s cycle %0d: prpg_taken %b, expected %b", job.name, c, now.prpg_taken,
                       want));
      end

      // Beats, one cycle after their sample
      while (sample_index < samples.size() && int'(samples[sample_index].cycle) < c - 1) begin
        sample_index++;
      end
      want = (sample_index < samples.size()) && (int'(samples[sample_index].cycle) == c - 1)
          && (c - 1 <= run_low) && (c - 1 < park_from) && (c - 1 < abort_cycle);
      if (now.beat_valid !== want) begin
        fail($sformatf("%s cycle %0d: beat_valid %b, expected %b", job.name, c, now.beat_valid, want
             ));
      end else if (want) begin
        port_sample_t sample;
        beat_t        beat;
        sample = samples[sample_index];
        if (job.self_test) begin
          beat.resp = sample.parallel ? (sample.stim & port_lanes(sample.width)) :
              PORT_W'(sample.stim[0]);
          loop_beats++;
          if (sample.parallel && (sample.stim & ~port_lanes(sample.width)) != '0) loop_lanes_cut++;
          if (sample.prpg) prpg_loop_beats++;
        end else begin
          beat.resp = sample.parallel ? (trace[c-1].wpo & port_lanes(sample.width)) :
              PORT_W'(trace[c-1].wso);
        end
        beat.expect_bits = sample.expect_bits;
        beat.mask = sample.mask;
        beat.expect_valid = sample.expect_valid;
        beat.pattern = sample.pattern;
        beat.position = sample.position;
        beat.respond = sample.respond;
        beat.collect = sample.collect;
        beat.last = sample.last;
        beat.width = sample.width;
        if (sample.collect) collect_beats++;
        if (now.beat !== beat) begin
          fail($sformatf("%s cycle %0d: beat %h, expected %h", job.name, c, now.beat, beat));
        end
        beats_checked++;
      end

      // Capture start and OCC handshake
      want = cap_expected.exists(c);
      if (now.cap_start !== want) begin
        fail($sformatf("%s cycle %0d: cap_start %b, expected %b", job.name, c, now.cap_start, want
             ));
      end else if (want) begin
        if (now.cap_pulses !== window_at[c].pulses || now.cap_spacing !== window_at[c].spacing
            || now.cap_los !== window_at[c].los
            || now.cap_window !== WINDOW_W'(window_at[c].length)) begin
          fail($sformatf("%s cycle %0d: capture fields differ", job.name, c));
        end
      end
      want = req_at.exists(c) && iso_before;
      if (now.occ_req !== want)
        fail($sformatf("%s cycle %0d: occ_req %b, expected %b", job.name, c, now.occ_req, want));
      want = timeout_at.exists(c);
      if (now.timeout !== want)
        fail($sformatf("%s cycle %0d: timeout %b, expected %b", job.name, c, now.timeout, want));
      want = !open_at.exists(c);
      if (now.cap_idle !== want)
        fail($sformatf("%s cycle %0d: cap idle %b, expected %b", job.name, c, now.cap_idle, want));
    end
  endfunction
endclass

// Behavioural IEEE 1500 wrapper: WIR and data chain seen at WRCK edges
class port_wrapper;
  logic       [31:0] wir_shift;
  logic       [31:0] wir;
  int                wir_length;
  port_edge_t        taken      [$];

  function new(int wir_length);
    this.wir_length = wir_length;
    wir_shift       = '0;
    wir             = '0;
  endfunction

  // Shift on a rising WRCK, update on a falling one
  function void watch(ref port_cycle_t trace[$]);
    port_edge_t edge_value;
    for (int c = 1; c < trace.size(); c++) begin
      if (trace[c].wrck && !trace[c-1].wrck && trace[c].shiftwr) begin
        if (trace[c].selectwir && wir_length > 0) begin
          wir_shift = {1'b0, wir_shift[31:1]};
          wir_shift[wir_length-1] = trace[c].wsi;
        end
        edge_value.select_wir = trace[c].selectwir;
        edge_value.wsi        = trace[c].wsi;
        edge_value.wpi        = trace[c].wpi;
        taken.push_back(edge_value);
      end
      if (!trace[c].wrck && trace[c-1].wrck && trace[c].updatewr && trace[c-1].updatewr
          && trace[c].selectwir) begin
        wir = wir_shift;
      end
    end
  endfunction

  // Every stimulus reaches the chain once and in order
  function int compare(ref port_stim_t stims[$], input string name);
    int bad;
    bad = 0;
    if (taken.size() != stims.size()) begin
      $error("%s: wrapper took %0d shift values, schedule has %0d", name, taken.size(),
             stims.size());
      return 1;
    end
    foreach (stims[i]) begin
      if (taken[i].select_wir !== stims[i].select_wir
          || (stims[i].parallel && taken[i].wpi !== stims[i].value)
          || (!stims[i].parallel && taken[i].wsi !== stims[i].value[0])) begin
        if (bad < 4) begin
          $error("%s: shift value %0d differs at the wrapper", name, i);
        end
        bad++;
      end
    end
    return bad;
  endfunction
endclass
