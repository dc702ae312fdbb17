// Fetch path environment: drives the channels and the memory every cycle

class fetch_env;
  virtual fetch_if                  vif;
  fetch_knobs                       knobs;
  fetch_mem                         mem;
  fetch_checker                     check;
  fetch_ecc_board                   ecc;
  fetch_consumer                    consumer      [NUM_CHANNELS];
  longint                           cycle;

  // Commands from the test, applied at the next step
  bit                               cmd_start     [NUM_CHANNELS];
  fetch_job                         cmd_job       [NUM_CHANNELS];
  bit                               cmd_flush     [NUM_CHANNELS];
  bit                               cmd_run       [NUM_CHANNELS];
  bit                               cmd_verify    [NUM_CHANNELS];
  bit                               cmd_match     [NUM_CHANNELS];
  bit                               cmd_leave     [NUM_CHANNELS];

  // Channel levels and delayed edges
  bit                               fill_level    [NUM_CHANNELS];
  bit                               run_level     [NUM_CHANNELS];
  bit                               verify_level  [NUM_CHANNELS];
  bit                               wait_level    [NUM_CHANNELS];
  bit                               fill_class    [NUM_CHANNELS];
  bit                               fill_next     [NUM_CHANNELS];
  bit                               drop_next     [NUM_CHANNELS];
  fetch_job                         abort_job     [NUM_CHANNELS];
  longint                           abort_cycle   [NUM_CHANNELS];

  // Bus state
  bit                               in_reset;
  longint                           reset_release;
  bit                               ar_waiting;
  logic            [  AXI_ID_W-1:0] ar_id_q;
  logic            [AXI_ADDR_W-1:0] ar_addr_q;
  logic            [           7:0] ar_len_q;
  longint                           ar_seen_cycle;
  longint unsigned                  next_page;

  // Request class of each channel and when it last changed, and the last
  // two AR handshakes, to tell the class a burst was granted in
  int                               class_now     [NUM_CHANNELS];
  longint                           class_since   [NUM_CHANNELS];
  longint                           handshake     [2];
  longint                           ar_present;

  // ECC_INJECT as the register drives it, and the ECC error aborts
  ecc_inject_t                      inject;
  bit                               inject_clear_next;
  int unsigned                      inject_pulses;

  // A write of ECC_INJECT placed after an applied pulse: its value shows from
  // rewrite_delay cycles after the pulse cycle
  ecc_inject_t                      rewrite;
  bit                               rewrite_pending;
  int unsigned                      rewrite_delay;
  longint                           rewrite_cycle;
  longint                           rewrite_shown;
  int unsigned                      ecc_errors;

  function new(virtual fetch_if vif);
    this.vif = vif;
    knobs    = new();
    mem      = new(knobs);
    check    = new();
    ecc      = new(check);
    inject   = '0;
    foreach (consumer[c]) consumer[c] = new();
    handshake[0] = -100;
    handshake[1] = -100;
    next_page = 64'h0800_0000 + longint'($urandom_range(16'hFFFF)) * 16;
  endfunction

  // Inputs at their idle values
  function void drive_idle();
    vif.arready    = 1'b0;
    vif.rvalid     = 1'b0;
    vif.rid        = '0;
    vif.rdata      = '0;
    vif.rresp      = '0;
    vif.rlast      = 1'b0;
    vif.ctl        = '0;
    vif.ecc_inject = '0;
    vif.line_ready = '0;
    foreach (consumer[c]) begin
      vif.chan_cfg[c] = '0;
    end
  endfunction

  // A new job on its own pages
  function fetch_job new_job(int unsigned len_min, int unsigned len_max, int unsigned page_min = 0,
                             int unsigned page_max = PAGE_LINES - 1, int unsigned word_min = 0,
                             int unsigned word_max = 3);
    fetch_job job;
    job = new();
    if (!job.randomize() with {
          len_words inside {[len_min : len_max]};
          page_offset inside {[page_min : page_max]};
          word_offset inside {[word_min : word_max]};
        }) begin
      check.fail("job randomization failed");
    end
    job.place(next_page);
    next_page += job.pages() + 1 + $urandom_range(3);

    // A decode wait by time, or by lines, which the consumer then takes at
    // no less than a tenth of the cycles
    if ((knobs.decode_wait_percent != 0) && ($urandom_range(99) < knobs.decode_wait_percent)) begin
      if ($urandom_range(1)) begin
        job.decode_wait_cycles = $urandom_range(knobs.decode_wait_max, 1);
        job.wait_take_percent  = $urandom_range(100);
      end else begin
        job.decode_wait_lines = $urandom_range(job.nlines + MAX_BURST_BEATS, 1);
        job.wait_take_percent = $urandom_range(100, 10);
      end
    end
    return job;
  endfunction

  // One cycle, at the falling edge: check the outputs, then drive the inputs
  function void step();
    cycle++;
    check.cycle = cycle;
    ecc.take_ram(cycle);
    if (!vif.rst_ni) begin
      step_reset();
      ecc.reset(cycle);
      drive_inject();
      return;
    end
    in_reset = 1'b0;
    watch_ecc();
    watch_status();
    watch_ar();
    drive_r();
    drive_lines();
    foreach (consumer[c]) check.request(c, vif.burst_req[c], vif.status[c].discard_busy, ar_waiting);
    foreach (fill_class[c]) fill_class[c] = fill_level[c] || verify_level[c];
    check.fill_share(fill_class);
    check.run_pool(mem.by_id);
    apply_commands();
    drive_inject();
  endfunction

  // ECC events and pulses of this cycle
  function void watch_ecc();
    ecc_event_t    events[NUM_BANKS];
    fetch_status_t status[NUM_CHANNELS];
    fetch_job      job;
    foreach (events[b]) events[b] = vif.ecc_event[b];
    foreach (status[c]) status[c] = vif.status[c];
    ecc.check_events(cycle, events, status, check.current);

    // Injection: one pulse while armed, then ARMED clears from the next cycle
    // unless a new value is written by then
    if (inject_clear_next) begin
      if (!inject.written) inject.armed = 1'b0;
      inject_clear_next = 1'b0;
    end
    if (rewrite_pending && (rewrite_cycle >= 0) && (cycle == rewrite_cycle + rewrite_delay)) begin
      inject          = rewrite;
      inject.written  = 1'b1;
      rewrite_pending = 1'b0;
      rewrite_shown   = cycle;
    end
    if (vif.ecc_inject_applied === 1'b1) begin
      if (!ecc.inject_driven.exists(cycle - 1) || !ecc.inject_driven[cycle-1].armed) begin
        check.fail("ECC injection applied while not armed");
      end
      ecc.applied_at[cycle] = 1'b1;
      inject_pulses++;

      // Place the rewrite from the first pulse, shown in this cycle at the earliest
      if (rewrite_pending && (rewrite_cycle < 0)) begin
        rewrite_cycle = cycle;
        if (rewrite_delay == 0) begin
          inject          = rewrite;
          inject.written  = 1'b1;
          rewrite_pending = 1'b0;
          rewrite_shown   = cycle;
        end
      end

      // The pulse of a beat that read the value before a write leaves the new value armed
      inject_clear_next = !inject.written;
    end else if (vif.ecc_inject_applied !== 1'b0) begin
      check.fail("ecc_inject_applied_o unknown");
    end

    // An uncorrectable line aborts the job, as a bus error does
    foreach (status[c]) begin
      if (status[c].ecc_error !== 1'b1) continue;
      job = check.current[c];
      if (job == null) continue;
      if (job.ecc_error_seen) check.fail($sformatf("second ECC error on %s", job.name()));
      job.ecc_error_seen  = 1'b1;
      job.ecc_error_cycle = cycle;
      ecc_errors++;
      abort_job[c] = job;
      if (job.abort_late) abort_cycle[c] = cycle + longint'($urandom_range(300, 100));
      else abort_cycle[c] = cycle + longint'($urandom_range(3));
    end
  endfunction

  // Drive the register, whose written bit shows only in the first cycle of a new value
  function void drive_inject();
    vif.ecc_inject = inject;
    ecc.note_inject(cycle, inject);
    inject.written = 1'b0;
  endfunction

  // Arm ECC_INJECT for the next ring line written for a channel
  task arm_inject(int c, bit codeword, int unsigned position0, int position1 = -1);
    ecc_inject_t value;
    value           = '0;
    value.armed     = 1'b1;
    value.channel   = CHAN_W'(c);
    value.codeword  = codeword;
    value.position0 = ECC_POS_W'(position0);
    value.two       = (position1 >= 0);
    value.position1 = (position1 >= 0) ? ECC_POS_W'(position1) : '0;
    value.written   = 1'b1;
    inject          = value;
    wait_cycles(1);
  endtask

  // Reset: nothing is accepted, and the memory forgets its bursts
  function void step_reset();
    if (vif.arvalid !== 1'b0) check.fail("ARVALID not low in reset");
    if (vif.rready !== 1'b0) check.fail("RREADY not low in reset");
    if (!in_reset) begin
      in_reset = 1'b1;
      mem.reset();
      check.reset_all();
      foreach (consumer[c]) begin
        cmd_start[c]  = 1'b0;
        cmd_flush[c]  = 1'b0;
        cmd_run[c]    = 1'b0;
        cmd_verify[c] = 1'b0;
        cmd_match[c]  = 1'b0;
        cmd_leave[c]  = 1'b0;
        verify_level[c] = 1'b0;
        fill_level[c] = 1'b0;
        wait_level[c] = 1'b0;
        run_level[c]  = 1'b0;
        fill_next[c]  = 1'b0;
        drop_next[c]  = 1'b0;
        abort_job[c]  = null;
      end
      ar_waiting = 1'b0;
    end
    reset_release = cycle + 1;
    drive_idle();
  endfunction

  function void watch_status();
    bit ar_quiet;
    ar_quiet = (cycle > ar_seen_cycle + 3);
    foreach (consumer[c]) begin
      if (check.status(c, vif.status[c], ar_quiet)) begin
        // Abort on a bus error, mostly a few cycles later as the channel
        // does, sometimes late to show that the failed burst never commits
        abort_job[c] = check.current[c];
        if (abort_job[c].abort_late || ($urandom_range(99) < knobs.late_abort_percent)) begin
          abort_cycle[c] = cycle + longint'($urandom_range(300, 10));
        end else begin
          abort_cycle[c] = cycle + longint'($urandom_range(3));
        end
      end
    end
  endfunction

  // Read address: hold until accepted, then hand the burst to the memory
  function void watch_ar();
    fetch_burst burst;
    bit         ready;
    if (ar_waiting && (!vif.arvalid || (vif.arid !== ar_id_q) || (vif.araddr !== ar_addr_q)
                       || (vif.arlen !== ar_len_q))) begin
      check.fail("AR changed before ARREADY");
    end
    ready       = mem.arready();
    vif.arready = ready;
    if (vif.arvalid) ar_seen_cycle = cycle;
    if (vif.arvalid && !ar_waiting) ar_present = cycle;
    if (vif.arvalid && ready) begin
      burst = check.check_ar(
          int'(vif.arid),
          vif.araddr,
          vif.arlen,
          vif.arsize,
          vif.arburst,
          vif.arcache,
          vif.arprot,
          (int'(vif.arid) < NUM_SLOTS) && (mem.by_id[vif.arid] != null)
      );
      if (burst != null) begin
        burst.present_cycle = ar_present;
        check.reserve(burst, granted_class(burst.job.channel));
        check.filled_ar(burst);
        void'(mem.ar_box.try_put(burst));
      end
      handshake[1] = handshake[0];
      handshake[0] = cycle;
    end
    ar_waiting = vif.arvalid && !ready;
    ar_id_q    = vif.arid;
    ar_addr_q  = vif.araddr;
    ar_len_q   = vif.arlen;
    mem.take(cycle);
  endfunction

  // Class a burst was requested in: 1 for RUN, 2 for a fill or pass, 0 if
  // the channel changed class since before the grant could have been made.
  // The AR queue holds two, so the grant came after the handshake of the
  // AR two places ahead; three cycles cover the request register.
  function int granted_class(int c);
    if (class_since[c] > handshake[1] - 3) return 0;
    return class_now[c];
  endfunction

  // Read data: RREADY is high out of reset, so every beat shown is taken
  function void drive_r();
    fetch_burst burst;
    bit         error;
    bit         last;
    if (vif.rready !== 1'b1) begin
      if (cycle > reset_release) check.fail("RREADY low out of reset");
      vif.rvalid = 1'b0;
      return;
    end
    burst = mem.pick(cycle);
    if (burst == null) begin
      vif.rvalid = 1'b0;
      vif.rid    = AXI_ID_W'($urandom());
      vif.rlast  = 1'($urandom());
      return;
    end
    error      = (int'(burst.beat) == burst.error_beat);
    last       = (burst.beat == burst.len - 1);
    vif.rvalid = 1'b1;
    vif.rid    = AXI_ID_W'(burst.id);
    vif.rdata  = mem.beat_data(burst);
    vif.rresp  = mem.beat_resp(burst);
    vif.rlast  = last;
    mem.sent(burst);
    check.beat(burst, error, last);
  endfunction

  // Line consumers
  function void drive_lines();
    fetch_job job;
    bit       ready;
    foreach (consumer[c]) begin
      job   = check.current[c];
      ready = verify_level[c] || consumer[c].ready(cycle, fill_level[c], run_level[c],
                                                   wait_level[c]);
      if (run_level[c] && consumer[c].due(
              cycle
          ) && !vif.line_valid[c] && (job != null) && job.fill_done_seen &&
              (job.delivered < job.nlines) && !job.ecc_bad) begin
        check.stalls++;
        check.fail($sformatf(
                   "channel %0d waits for a line in RUN: %0d delivered, %0d committed, %0d requested, %0d bursts out",
                   c,
                   job.delivered,
                   job.committed_seen,
                   job.ar_lines,
                   job.in_flight
                   ));
      end
      vif.line_ready[c] = ready;
      if (vif.line_valid[c] && ready) begin
        check.line(c, vif.line_data[c]);
        consumer[c].taken(run_level[c], wait_level[c]);
      end
    end
  endfunction

  // Pulses and levels of the channel control
  function void apply_commands();
    fetch_ctl_t ctl;
    int         now;
    foreach (consumer[c]) begin
      ctl = '0;

      // Match: the pass ends with every line taken, and the fetch resets
      if (cmd_match[c]) begin
        ctl.flush = 1'b1;
        ecc.clear(c, cycle);
        check.match(c);
        cmd_match[c] = 1'b0;
      end
      if (cmd_leave[c]) begin
        verify_level[c] = 1'b0;
        cmd_leave[c]    = 1'b0;
      end

      if ((abort_job[c] != null) && (cycle >= abort_cycle[c])) begin
        if (check.current[c] == abort_job[c]) cmd_flush[c] = 1'b1;
        abort_job[c] = null;
      end
      if (drop_next[c]) begin
        fill_level[c]   = 1'b0;
        run_level[c]    = 1'b0;
        verify_level[c] = 1'b0;
        drop_next[c]    = 1'b0;
      end
      if (fill_next[c]) begin
        fill_level[c] = 1'b1;
        fill_next[c]  = 1'b0;
      end

      // Job exit: the levels drop in this cycle or the next
      if (cmd_flush[c]) begin
        ctl.flush = 1'b1;
        ecc.clear(c, cycle);
        check.flush(c);
        if ((knobs.exit_drop == 1) || ((knobs.exit_drop < 0) && $urandom_range(1))) begin
          drop_next[c] = 1'b1;
        end else begin
          fill_level[c]   = 1'b0;
          run_level[c]    = 1'b0;
          verify_level[c] = 1'b0;
        end
        vif.chan_cfg[c].prog_base = AXI_ADDR_W'({$urandom(), $urandom()});
        vif.chan_cfg[c].prog_len = PROG_LEN_W'($urandom());
        cmd_flush[c] = 1'b0;
      end

      // Job start: PREP begins in this cycle or the next
      if (cmd_start[c]) begin
        ctl.start                 = 1'b1;
        ecc.clear(c, cycle);
        vif.chan_cfg[c].prog_base = cmd_job[c].base;
        vif.chan_cfg[c].prog_len  = PROG_LEN_W'(cmd_job[c].len_bytes());
        check.start(c, cmd_job[c]);
        consumer[c].new_job(knobs, cmd_job[c]);
        drop_next[c] = 1'b0;
        run_level[c] = 1'b0;
        cmd_job[c].verify = cmd_verify[c];
        if (cmd_verify[c]) begin
          verify_level[c] = 1'b1;
          fill_level[c]   = 1'b0;
        end else begin
          verify_level[c] = 1'b0;
          if ($urandom_range(1)) begin
            fill_next[c] = 1'b1;
          end else begin
            fill_level[c] = 1'b1;
          end
        end
        cmd_start[c]  = 1'b0;
        cmd_verify[c] = 1'b0;
      end

      // Dispatch
      if (cmd_run[c]) begin
        check.dispatch(c);
        fill_level[c] = 1'b0;
        fill_next[c]  = 1'b0;
        run_level[c]  = 1'b1;
        consumer[c].run_start(cycle + 1);
        cmd_run[c] = 1'b0;
      end

      // Decode wait, only in the fill class
      wait_level[c]        = fill_level[c] && decode_wait(check.current[c]);
      check.decode_wait[c] = wait_level[c];

      ctl.fill        = fill_level[c];
      ctl.run         = run_level[c];
      ctl.verify      = verify_level[c];
      ctl.decode_wait = wait_level[c];
      vif.ctl[c]      = ctl;

      // Note when the request class changes
      now = run_level[c] ? 1 : ((fill_level[c] || verify_level[c] || fill_next[c]) ? 2 : 0);
      if (now != class_now[c]) begin
        class_now[c]   = now;
        class_since[c] = cycle;
      end
    end
  endfunction

  // Decode wait of a job: from its start for its cycles, or until its lines
  // are taken, and low for good once it has fallen
  function bit decode_wait(fetch_job job);
    int unsigned lines;
    if ((job == null) || job.verify || !job.decode_waits() || (job.wait_fall_cycle >= 0)) begin
      return 1'b0;
    end
    lines = (job.decode_wait_lines < job.nlines) ? job.decode_wait_lines : job.nlines;
    if ((cycle < job.start_cycle + longint'(job.decode_wait_cycles)) || (job.delivered < lines)) begin
      if ((job.bursts.size() != 0) && (job.in_flight == 0)) job.wait_drained = 1'b1;
      return 1'b1;
    end
    job.wait_fall_cycle     = cycle;
    job.wait_fall_delivered = job.delivered;
    job.wait_fall_requested = job.ar_lines;
    return 1'b0;
  endfunction

  // Test side: commands take effect in the next cycle
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk_i);
  endtask

  task start_job(int c, fetch_job job);
    cmd_job[c]   = job;
    cmd_start[c] = 1'b1;
    wait_cycles(1);
  endtask

  // A pass: the job starts in VERIFY and the channel takes every line offered
  task start_pass(int c, fetch_job job);
    cmd_job[c]    = job;
    cmd_verify[c] = 1'b1;
    cmd_start[c]  = 1'b1;
    wait_cycles(1);
  endtask

  // The pass's result matched; a timed job stays in VERIFY a while longer
  task match(int c, int unsigned stay = 0);
    cmd_match[c] = 1'b1;
    if (stay == 0) cmd_leave[c] = 1'b1;
    wait_cycles(1);
    if (stay != 0) begin
      wait_cycles(stay);
      cmd_leave[c] = 1'b1;
      wait_cycles(1);
    end
  endtask

  task flush(int c);
    cmd_flush[c] = 1'b1;
    wait_cycles(1);
  endtask

  task run(int c);
    cmd_run[c] = 1'b1;
    wait_cycles(1);
  endtask

  // Wait for a condition of a job with a bound
  task wait_fill(fetch_job job, int unsigned limit = 40000);
    int unsigned waited;
    waited = 0;
    while (!job.fill_done_seen && !job.flushed && (waited < limit)) begin
      wait_cycles(1);
      waited++;
    end
    if (!job.fill_done_seen && !job.flushed)
      check.fail($sformatf("first fill of %s not done", job.name()));
  endtask

  task wait_delivered(fetch_job job, longint abort_at = -1, int unsigned limit = 200000);
    int unsigned waited;
    waited = 0;
    while (!job.flushed && (job.delivered < job.nlines) && ((abort_at < 0) || (cycle < abort_at))
           && (waited < limit)) begin
      wait_cycles(1);
      waited++;
    end
    if (waited >= limit) check.fail($sformatf("%s not delivered", job.name()));
  endtask

  // A sequence of jobs on one channel, each started, filled, run and ended
  task run_jobs(int c, int unsigned count, int unsigned len_min, int unsigned len_max,
                int unsigned page_min = 0, int unsigned page_max = PAGE_LINES - 1,
                int unsigned word_min = 0);
    fetch_job job;
    longint   abort_at;
    repeat (count) begin
      job = new_job(len_min, len_max, page_min, page_max, word_min);
      start_job(c, job);
      wait_fill(job);
      wait_cycles($urandom_range(knobs.arm_max));
      if (!job.flushed) run(c);
      abort_at = -1;
      if ($urandom_range(99) < knobs.abort_percent) begin
        abort_at = cycle + longint'($urandom_range(job.nlines * 24));
      end
      wait_delivered(job, abort_at);
      if (!job.flushed) flush(c);
      wait_cycles($urandom_range(knobs.idle_max));
    end
  endtask

  // Let every outstanding burst return and every discarded slot clear
  task drain(int unsigned limit = 20000);
    int unsigned waited;
    bit          busy;
    waited = 0;
    do begin
      busy = !mem.idle() || vif.arvalid;
      foreach (consumer[c]) busy |= vif.status[c].discard_busy;
      if (busy) wait_cycles(1);
      waited++;
    end while (busy && (waited < limit));
    if (busy) check.fail("reads still outstanding at the end");
    wait_cycles(8);
  endtask

  function void report();
    $display("checked: %0d lines, %0d ARs (%0d stale), %0d stale beats, %0d stale errors,",
             check.lines, check.ars, check.stale_ars, check.stale_beats, check.stale_errors);
    $display("         %0d bus errors, %0d first fills, %0d job exits, %0d jobs delivered whole,",
             check.error_pulses, check.fill_dones, check.flushes, check.jobs_done);
    $display("         %0d status checks, fill share at most %0d of %0d, %0d R beats,",
             check.status_checks, check.fill_share_max, FILL_SLOTS, mem.beats_sent);
    $display("         reserve checked on %0d RUN and %0d fill or pass bursts, RUN held all %0d of",
             check.reserve_run_checks, check.reserve_fill_checks, NUM_SLOTS - FILL_SLOTS);
    $display("         its IDs in %0d cycles, %0d fill or pass grants then, %0d passes matched,",
             check.run_full_cycles, check.fill_while_run_full, check.pass_matches);
    $display("         %0d error beats, %0d page splits, longest run of writes to one bank %0d,",
             mem.errors_sent, check.page_splits, check.bank_run_max);
    $display("         %0d runs of %0d writes to one bank, %0d ARs after a first fill checked for RUN,",
             check.bank_runs_full, NUM_SLOTS, check.filled_ars);
    $display("         %0d waits of a consumer in RUN, %0d decode wait cycles with credit for a",
             check.stalls, check.wait_credit_cycles);
    $display("         burst (at most %0d in a row without a request), %0d first fills after a",
             check.request_wait_max, check.wait_fills);
    $display("         decode wait");
    ecc.report();
  endfunction
endclass
