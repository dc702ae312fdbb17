// Ring ECC tests of the fetch path

class fetch_ecc_test extends fetch_test;
  function new(fetch_env env);
    super.new(env);
  endfunction

  // Ring row and bank of a line of a channel's job
  function automatic int unsigned line_bank(int unsigned index);
    return index % NUM_BANKS;
  endfunction

  function automatic int unsigned line_row(int c, int unsigned index);
    return CHAN_ROWS * c + (index % RING_LINES) / NUM_BANKS;
  endfunction

  // Queue one flip for the RAM models of a bank
  function void request(flip_kind_e kind, int unsigned bank, bit check_ram, int unsigned row,
                        line_t mask);
    ram_flip_t flip;
    flip.kind      = kind;
    flip.bank      = bank;
    flip.check_ram = check_ram;
    flip.row       = row;
    flip.mask      = mask;
    flip.cycle     = -1;
    ram_requests.push_back(flip);
  endfunction

  // Flip one codeword position of a line half in place
  function void flip_position(flip_kind_e kind, int unsigned bank, int unsigned row, int unsigned half,
                              int unsigned position);
    line_t mask;
    mask = '0;
    if (position < ECC_DATA_W) begin
      mask[64*half+position] = 1'b1;
      request(kind, bank, 1'b0, row, mask);
    end else begin
      mask[8*half+position-ECC_DATA_W] = 1'b1;
      request(kind, bank, 1'b1, row, mask);
    end
  endfunction

  // A single-bit flip on a stored clean line of each listed channel's ring
  function int unsigned flip_clean_rows(int unsigned first, int unsigned count, int unsigned per_bank);
    int unsigned bank;
    int unsigned row;
    int unsigned done;
    int unsigned half;
    bit          used[NUM_BANKS];
    done = 0;
    repeat (per_bank * NUM_BANKS * 4) begin
      bank = $urandom_range(NUM_BANKS - 1);
      row  = CHAN_ROWS * (first + $urandom_range(count - 1)) + $urandom_range(CHAN_ROWS - 1);
      if (used[bank] || !env.ecc.row_clean(bank, row)) continue;
      half = $urandom_range(ECC_HALVES - 1);
      flip_position(FLIP_STORED, bank, row, half, $urandom_range(ECC_CODE_W - 1));

      // Flip the other half too, now and then
      if ($urandom_range(3) == 0) begin
        flip_position(FLIP_STORED, bank, row, 1 - half, $urandom_range(ECC_DATA_W - 1));
      end
      used[bank] = 1'b1;
      done++;
    end
    return done;
  endfunction

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    if (ram_requests.size() != 0) begin
      $error("%0d RAM flips never served", ram_requests.size());
      ok = 1'b0;
    end
    return ok;
  endfunction
endclass

// Single-bit flips in data and check bits of lines of running channels. Every
// line is delivered corrected and in order, with exact events and pulses.
class test_ecc_single extends fetch_ecc_test;
  int unsigned channels;

  function new(fetch_env env);
    super.new(env);
    channels = (NUM_CHANNELS < 4) ? NUM_CHANNELS : 4;
  endfunction

  virtual task body();
    int unsigned finished;
    bit          busy;
    env.knobs.ready_percent = 60;
    finished = 0;
    for (int unsigned i = 0; i < channels; i++) begin
      automatic int c = int'(i);
      fork
        begin
          env.run_jobs(c, 4, 400, 2400);
          finished++;
        end
      join_none
    end

    // Flip now and then while the jobs run
    while (finished < channels) begin
      env.wait_cycles(4 + $urandom_range(12));
      void'(flip_clean_rows(0, channels, 1));
    end
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("corrected data bit", env.ecc.corrected_data, 40);
    ok &= require("corrected check bit", env.ecc.corrected_check, 10);
    ok &= require("corrected line with both halves", env.ecc.corrected_both, 5);
    ok &= require("line taken in order", env.ecc.strict_takes, 1000);
    return ok;
  endfunction
endclass

// Flips in many rows at once, so that several banks return corrected lines
// in one cycle, and now and then an uncorrectable one among them
class test_ecc_banks extends fetch_ecc_test;
  int unsigned channels;

  function new(fetch_env env);
    super.new(env);
    channels = (NUM_CHANNELS < 8) ? NUM_CHANNELS : 8;
    need_fill_dones = 4;
  endfunction

  virtual task body();
    int unsigned finished;
    env.knobs.ready_percent = 100;
    env.knobs.lat_min       = 40;
    env.knobs.lat_max       = 120;
    finished = 0;
    for (int unsigned i = 0; i < channels; i++) begin
      automatic int c = int'(i);
      fork
        begin
          env.run_jobs(c, 24 / channels, 1200, 3000);
          finished++;
        end
      join_none
    end
    while (finished < channels) begin
      env.wait_cycles(1);
      void'(flip_clean_rows(0, channels, 1));

      // Flip two bits in one half of a stored line now and then
      if ($urandom_range(299) == 0) begin
        automatic int unsigned bank = $urandom_range(NUM_BANKS - 1);
        automatic int unsigned row = $urandom_range(channels * CHAN_ROWS - 1);
        automatic int unsigned first = $urandom_range(ECC_CODE_W - 1);
        automatic int unsigned second = (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
        automatic int unsigned half = $urandom_range(ECC_HALVES - 1);
        if (env.ecc.row_clean(bank, row) && (first < ECC_DATA_W) && (second < ECC_DATA_W)) begin
          line_t mask;
          mask = '0;
          mask[64*half+first]  = 1'b1;
          mask[64*half+second] = 1'b1;
          request(FLIP_STORED, bank, 1'b0, row, mask);
        end
      end
    end
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    if (NUM_BANKS > 1) ok &= require("cycle with events of several banks", env.ecc.multi_bank, 50);
    ok &= require("corrected data bit", env.ecc.corrected_data, 200);
    ok &= require("uncorrectable line", env.ecc.uncorrectable, 1);
    return ok;
  endfunction
endclass

// Two flipped bits in one codeword of a line. Neither that line nor any later
// one is delivered, ECC error is raised once, and requests stop until the abort.
class test_ecc_double extends fetch_ecc_test;
  int unsigned rounds_bad;

  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    fetch_job    job;
    int unsigned index;
    int unsigned half;
    int unsigned first;
    int unsigned second;
    int unsigned waited;
    line_t       data_mask;
    line_t       check_mask;
    env.knobs.ready_percent = 80;
    for (int round = 0; round < 24; round++) begin
      automatic int c = round % NUM_CHANNELS;
      job = env.new_job(RING_LINES * 12, RING_LINES * 24);
      job.abort_late = (round % 2 == 0);
      env.start_job(c, job);
      if (round % 3 != 0) begin
        env.wait_fill(job);
        env.run(c);
        env.wait_cycles($urandom_range(400));
      end

      // Arm two flips in one codeword of the next write of a row some lines
      // ahead, in the data RAM, the check RAM or both
      index  = job.delivered + BUFFER_LINES + $urandom_range(RING_LINES / 2);
      half   = $urandom_range(ECC_HALVES - 1);
      first  = $urandom_range(ECC_CODE_W - 1);
      second = (first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W;
      data_mask  = '0;
      check_mask = '0;
      if (first < ECC_DATA_W) data_mask[64*half+first] = 1'b1;
      else check_mask[8*half+first-ECC_DATA_W] = 1'b1;
      if (second < ECC_DATA_W) data_mask[64*half+second] = 1'b1;
      else check_mask[8*half+second-ECC_DATA_W] = 1'b1;
      if (data_mask != '0) request(FLIP_NEXT_WRITE, line_bank(index), 1'b0, line_row(c, index), data_mask);
      if (check_mask != '0) request(FLIP_NEXT_WRITE, line_bank(index), 1'b1, line_row(c, index), check_mask);
      if (job.flushed) continue;
      if (round % 3 == 0) begin
        env.wait_fill(job);
        if (!job.flushed) env.run(c);
      end

      // Wait for the abort, early or late, then run a clean job on the channel
      waited = 0;
      while (!job.flushed && (waited < 100000)) begin
        env.wait_cycles(1);
        waited++;
      end
      if (!job.ecc_error_seen) begin
        env.check.fail($sformatf("%s saw no ECC error", job.name()));
      end else begin
        rounds_bad++;
        $display("cycle %0d: %s stopped at line %0d of %0d by an uncorrectable line", env.cycle,
                 job.name(), job.ecc_bad_index, job.nlines);
      end
      if (job.ecc_bad && (job.delivered > job.ecc_bad_index)) begin
        env.check.fail($sformatf("%s delivered %0d lines past its uncorrectable line %0d", job.name(),
                                 job.delivered, job.ecc_bad_index));
      end
      run_one(c, env.new_job(40, 800));
    end
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("job stopped by an uncorrectable line", rounds_bad, 24);
    ok &= require("ECC error pulse", env.ecc_errors, 24);
    return ok;
  endfunction
endclass

// ECC_INJECT with one and two positions. Each arming touches one bank write,
// also with the channel's beats back to back, and never a discarded beat.
class test_ecc_inject extends fetch_ecc_test;
  int unsigned stale_rounds;
  int unsigned passes_stopped;

  function new(fetch_env env);
    super.new(env);
  endfunction

  // Wait for the pulse of one arming
  task wait_applied(int unsigned pulses_before, int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while ((env.inject_pulses == pulses_before) && (waited < limit)) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(4);
    if (env.inject_pulses != pulses_before + 1) begin
      env.check.fail($sformatf("%0d injection pulses for one arming", env.inject_pulses - pulses_before));
    end
    if (env.inject.armed) env.check.fail("ECC_INJECT still armed after its pulse");
  endtask

  virtual task body();
    fetch_job    job;
    fetch_job    old_job;
    int unsigned pulses;
    int unsigned position0;
    int          position1;
    bit          codeword;
    env.knobs.rgap_percent  = 0;
    env.knobs.stick_percent = 100;
    env.knobs.lat_min       = 30;
    env.knobs.lat_max       = 60;
    for (int round = 0; round < 40; round++) begin
      automatic int c = round % NUM_CHANNELS;
      automatic int o = (round + 1) % NUM_CHANNELS;
      automatic fetch_job neighbour = null;
      codeword  = $urandom_range(1);
      position0 = $urandom_range(ECC_CODE_W - 1);
      position1 = (round % 4 == 3) ? int'((position0 + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W) : -1;

      if (round % 5 == 4) begin
        // Arm while only discarded beats arrive, so that the new job's beat takes it
        old_job             = env.new_job(RING_LINES * 8, RING_LINES * 8);
        old_job.hold_bursts = 1'b1;
        env.start_job(c, old_job);
        wait_bursts(old_job, 2);
        env.flush(c);
        pulses = env.inject_pulses;
        env.arm_inject(c, codeword, position0, position1);
        foreach (old_job.bursts[i]) release_burst(old_job.bursts[i], env.cycle + longint'($urandom_range(5)));
        old_job.hold_bursts = 1'b0;
        while (old_job.outstanding() != 0) env.wait_cycles(1);
        env.wait_cycles(10);
        if (env.inject_pulses != pulses) env.check.fail("a discarded beat took the injection");
        else stale_rounds++;
        job = env.new_job(RING_LINES * 4, RING_LINES * 16);
        env.start_job(c, job);
        wait_applied(pulses);
      end else begin
        // Arm while the channel's burst streams, beside another channel
        job = env.new_job(RING_LINES * 4, RING_LINES * 16);
        if (o != c) begin
          neighbour = env.new_job(RING_LINES * 4, RING_LINES * 16);
          env.start_job(o, neighbour);
        end
        if (round % 5 == 2) env.start_pass(c, job);
        else env.start_job(c, job);
        wait_bursts(job, 1);
        while ((job.bursts[0].beat == 0) && !job.flushed) env.wait_cycles(1);
        pulses = env.inject_pulses;
        env.arm_inject(c, codeword, position0, position1);
        wait_applied(pulses);
        if (neighbour != null) begin
          fork
            run_one_started(o, neighbour);
          join_none
        end
      end

      // Run the job or pass to its end or its abort
      if (job.verify) begin
        wait_pass(job);
        if (!job.flushed) env.match(c);
        else passes_stopped++;
      end else begin
        run_one_started(c, job);
      end
      if ((position1 >= 0) && !job.ecc_error_seen) begin
        env.check.fail($sformatf("two injected positions did not stop %s", job.name()));
      end
      if ((position1 < 0) && job.ecc_error_seen) begin
        env.check.fail($sformatf("one injected position stopped %s", job.name()));
      end
      while ((neighbour != null) && !neighbour.flushed) env.wait_cycles(1);
      env.wait_cycles(50);
    end
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("injection of one position", env.ecc.inject_one, 25);
    ok &= require("injection of two positions", env.ecc.inject_two, 8);
    ok &= require("injection armed over discarded beats", stale_rounds, 8);
    ok &= require("matched pass with an injection", env.check.pass_matches, 4);
    ok &= require("ECC error pulse", env.ecc_errors, 8);
    return ok;
  endfunction
endclass

// ECC_INJECT written again 1, 2 or 3 cycles after the bus cycle b of the beat
// that took the pending injection, its value shown 0, 1 or 2 cycles after the
// pulse. Rounds with R gaps leave the channel without a beat in b + 1. The
// new arming must be taken by the channel's first write from the beat on the
// bus in the completing cycle, and by no other.
class test_ecc_inject_rewrite extends fetch_ecc_test;
  int unsigned beat_behind;
  int unsigned no_beat_behind;
  int unsigned later[3];
  int unsigned rounds;

  function new(fetch_env env);
    super.new(env);
  endfunction

  virtual task body();
    fetch_job    job;
    ecc_inject_t value;
    int unsigned pulses;
    int unsigned first;
    int unsigned waited;
    int unsigned delay;
    longint      pulse;
    longint      expected;
    longint      taken;
    env.knobs.stick_percent = 100;
    env.knobs.lat_min       = 30;
    env.knobs.lat_max       = 60;
    for (int round = 0; round < 48; round++) begin
      automatic int c = round % NUM_CHANNELS;
      delay                  = (round % 4 < 2) ? 0 : round % 4 - 1;
      env.knobs.rgap_percent = (round % 4 == 0) ? 0 : 80;

      // Arm while the channel's first burst streams
      job = env.new_job(RING_LINES * 4, RING_LINES * 16);
      env.start_job(c, job);
      wait_bursts(job, 1);
      while ((job.bursts[0].beat == 0) && !job.flushed) env.wait_cycles(1);
      first           = $urandom_range(ECC_CODE_W - 1);
      value           = '0;
      value.armed     = 1'b1;
      value.channel   = CHAN_W'(c);
      value.codeword  = 1'($urandom_range(1));
      value.position0 = ECC_POS_W'((first + 1 + $urandom_range(ECC_CODE_W - 2)) % ECC_CODE_W);
      env.rewrite         = value;
      env.rewrite_delay   = delay;
      env.rewrite_cycle   = -1;
      env.rewrite_pending = 1'b1;
      pulses              = env.inject_pulses;
      env.arm_inject(c, 1'($urandom_range(1)), first);

      // Wait for the first pulse, then for the second or for the fill to stop, and run the job
      waited = 0;
      while ((env.rewrite_cycle < 0) && (waited < 20000)) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.rewrite_cycle < 0) begin
        env.check.fail($sformatf("round %0d: injection never applied", round));
        env.rewrite_pending = 1'b0;
        run_one_started(c, job);
        continue;
      end
      pulse  = env.rewrite_cycle;
      waited = 0;
      while ((env.inject_pulses - pulses < 2) && (waited < 400)) begin
        if ((env.cycle > pulse + delay) && !env.inject.armed) begin
          env.check.fail($sformatf("round %0d: ARMED cleared in cycle %0d before a write took it",
                                   round, env.cycle));
        end
        env.wait_cycles(1);
        waited++;
      end
      run_one_started(c, job);
      env.wait_cycles(4);
      rounds++;

      // A beat on the bus in b is written in b + 2, and the write completes in pulse + delay - 1
      expected = -1;
      for (longint cycle = pulse + 1 + delay; cycle < env.cycle - 2; cycle++) begin
        if (env.ecc.write_channel.exists(cycle) && (env.ecc.write_channel[cycle] == c)) begin
          expected = cycle;
          break;
        end
      end
      taken = -1;
      foreach (env.ecc.applied_at[cycle]) begin
        if ((cycle > pulse) && (taken < 0)) taken = cycle;
      end
      if (taken != expected) begin
        env.check.fail($sformatf(
                       "round %0d: first pulse in cycle %0d, rewrite shown from cycle %0d; second pulse in cycle %0d, expected %0d",
                       round, pulse, env.rewrite_shown, taken, expected));
      end
      if (env.inject_pulses - pulses != ((expected >= 0) ? 2 : 1)) begin
        env.check.fail($sformatf("round %0d: %0d pulses for two armings", round,
                                 env.inject_pulses - pulses));
      end
      if ((expected >= 0) && env.inject.armed) begin
        env.check.fail($sformatf("round %0d: ARMED still set", round));
      end
      env.inject.armed = 1'b0;

      // Count the cases
      if (delay == 0) begin
        if (env.ecc.write_channel.exists(pulse + 1) && (env.ecc.write_channel[pulse+1] == c)) begin
          beat_behind++;
        end else begin
          no_beat_behind++;
        end
      end
      if (delay != 0) later[delay]++;
      $display("round %0d: channel %0d, pulse in cycle %0d, rewrite shown from %0d, taken in %0d",
               round, c, pulse, env.rewrite_shown, taken);
      env.wait_cycles(20);
    end
    $display("%0d rewrites: %0d with the channel's beat right behind, %0d without", rounds,
             beat_behind, no_beat_behind);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("rewrite in b + 1 with the channel's beat right behind", beat_behind, 8);
    ok &= require("rewrite in b + 1 with no beat of the channel in b + 1", no_beat_behind, 6);
    ok &= require("rewrite in b + 2", later[1], 10);
    ok &= require("rewrite in b + 3", later[2], 10);
    return ok;
  endfunction
endclass

// ECC_INJECT armed before a job whose every burst returns an error response
// on its first beat. The error beats and the beats behind them in their
// bursts are never written, so none of them takes the injection, and the
// first beat written for the channel's next job does.
class test_ecc_inject_error extends fetch_ecc_test;
  int unsigned error_rounds;

  function new(fetch_env env);
    super.new(env);
    need_error_pulses = 8;
  endfunction

  virtual task body();
    fetch_job    bad;
    fetch_job    job;
    int unsigned pulses;
    int unsigned waited;
    int          position1;
    env.knobs.rgap_percent  = 0;
    env.knobs.stick_percent = 100;
    env.knobs.lat_min       = 20;
    env.knobs.lat_max       = 80;
    for (int round = 0; round < 12; round++) begin
      automatic int c = round % NUM_CHANNELS;
      position1 = (round % 3 == 2) ? int'($urandom_range(ECC_CODE_W - 1)) : -1;
      pulses    = env.inject_pulses;
      if (position1 >= 0) begin
        env.arm_inject(c, 1'($urandom_range(1)), (position1 + 1 + $urandom_range(ECC_CODE_W - 2))
                       % ECC_CODE_W, position1);
      end else begin
        env.arm_inject(c, 1'($urandom_range(1)), $urandom_range(ECC_CODE_W - 1));
      end

      // A job of error bursts only, aborted by its bus error
      bad              = env.new_job(RING_LINES * 4, RING_LINES * 8);
      bad.force_errors = 1000;
      bad.error_first  = 1'b1;
      env.start_job(c, bad);
      run_one_started(c, bad);
      while (bad.outstanding() != 0) env.wait_cycles(1);
      env.wait_cycles(10);
      if (!bad.bus_error_seen) env.check.fail($sformatf("%s saw no bus error", bad.name()));
      if (env.inject_pulses != pulses) begin
        env.check.fail($sformatf("round %0d: an error burst of %s took the injection", round,
                                 bad.name()));
      end else if (!env.inject.armed) begin
        env.check.fail($sformatf("round %0d: ARMED cleared by %s", round, bad.name()));
      end else begin
        error_rounds++;
      end

      // The next job's first written beat takes it
      job = env.new_job(RING_LINES * 4, RING_LINES * 16);
      env.start_job(c, job);
      waited = 0;
      while ((env.inject_pulses == pulses) && (waited < 20000)) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(4);
      if (env.inject_pulses != pulses + 1) begin
        env.check.fail($sformatf("round %0d: %0d injection pulses for one arming", round,
                                 env.inject_pulses - pulses));
      end
      if (env.inject.armed) env.check.fail($sformatf("round %0d: ARMED still set", round));
      if (position1 >= 0) begin
        env.wait_fill(job);
        if (!job.flushed) env.run(c);
        env.wait_delivered(job);
        if (!job.ecc_error_seen) env.check.fail($sformatf("two injected positions did not stop %s",
                                                          job.name()));
        if (!job.flushed) env.flush(c);
      end else begin
        run_one_started(c, job);
      end
      $display("round %0d: channel %0d, injection held over %0d error bursts and taken by %s",
               round, c, bad.bursts.size(), job.name());
      env.wait_cycles(20);
    end
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("injection held over a job of error bursts", error_rounds, 12);
    ok &= require("injection of one position", env.ecc.inject_one, 8);
    ok &= require("injection of two positions", env.ecc.inject_two, 4);
    return ok;
  endfunction
endclass

// One-line first bursts (PROG_BASE at 0x...FF4) and one-line last bursts,
// read as early as the commit allows, after power-up and over rows that an
// earlier job left valid. Every line must be clean, with no ECC event.
class test_ecc_commit extends fetch_ecc_test;
  int unsigned first_single;
  int unsigned last_single;

  function new(fetch_env env);
    super.new(env);
    need_page_splits = 4;
  endfunction

  task one_line_bursts(int c, bit pass);
    fetch_job    job;
    int unsigned lines;
    lines = 2 + MAX_BURST_BEATS * $urandom_range(3);
    job   = env.new_job(lines * 4 - 1, lines * 4 - 1, PAGE_LINES - 1, PAGE_LINES - 1, 1, 1);
    if (job.nlines != lines) env.check.fail($sformatf("%s is not %0d lines", job.name(), lines));
    if (pass) begin
      env.start_pass(c, job);
      wait_pass(job);
      if (!job.flushed) env.match(c);
    end else begin
      run_one(c, job);
    end
    if ((job.bursts.size() != 0) && (job.bursts[0].len == 1)) first_single++;
    if ((job.bursts.size() > 1) && (job.bursts[job.bursts.size()-1].len == 1)) last_single++;
  endtask

  virtual task body();
    int unsigned finished;
    int unsigned count;
    env.knobs.lat_min         = 2;
    env.knobs.lat_max         = 30;
    env.knobs.arready_percent = 100;
    env.knobs.ready_percent   = 100;
    env.knobs.prep_lines_max  = 6;
    count    = (NUM_CHANNELS < 4) ? NUM_CHANNELS : 4;
    finished = 0;
    for (int unsigned i = 0; i < count; i++) begin
      automatic int c = int'(i);
      fork
        begin
          // Read over power-up contents first, then over rows left by earlier jobs
          repeat (24 / count) begin
            one_line_bursts(c, $urandom_range(1));
            env.run_jobs(c, 1, RING_LINES * 16, RING_LINES * 32);
          end
          finished++;
        end
      join_none
    end
    while (finished < count) env.wait_cycles(1);
    $display("%0d one-line first bursts, %0d one-line last bursts", first_single, last_single);
  endtask

  virtual function bit passed();
    bit ok;
    ok = super.passed();
    ok &= require("one-line first burst", first_single, 16);
    ok &= require("one-line last burst", last_single, 16);
    ok &= require("line taken in order", env.ecc.strict_takes, 1000);
    if (env.ecc.corrected_data + env.ecc.corrected_check + env.ecc.uncorrectable != 0) begin
      $error("ECC events without a flip");
      ok = 1'b0;
    end
    return ok;
  endfunction
endclass
