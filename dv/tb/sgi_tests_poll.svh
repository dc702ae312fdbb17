// POLL and collected data tests

class sgi_test_poll extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "poll_serial_done": test_serial_done();
      "poll_last_bit": test_last_bit();
      "poll_timeout": test_timeout();
      "poll_update": test_update();
      "poll_illegal": test_illegal();
      "collect_bit_records": test_bit_records();
      "collect_log_off": test_log_off();
      "collect_cap": test_cap();
      "collect_write_error": test_write_error();
      "collect_hold": test_hold();
      "random_bist": test_random_bist();
      default: super.body();
    endcase
  endtask

  // Helpers

  // Cycles of a POLL step that ends after the given attempts
  function int poll_cycles(int divide, int count, bit update, int interval, int attempts);
    int attempt = divide * (1 + count + (update ? 2 : 0)) + TB_G_POLL;
    return attempts * attempt + (attempts - 1) * interval;
  endfunction

  // WIR load through the serial port at divide 2
  function void load_wir(sgi_program prog, sgi_wrapper_model wrapper, bit [31:0] opcode);
    sgi_instr instr;
    prog.port(1, 0, 2);
    prog.select(1);
    instr = prog.shift(wrapper.wir_len, 0, 0, 0, 0);
    foreach (instr.stim[i]) instr.stim[i] = 32'(opcode[i]);
    prog.update();
    prog.select(0);
  endfunction

  // Start command shifted into the status register and updated
  function void start_engine(sgi_program prog, sgi_wrapper_model wrapper);
    sgi_instr instr;
    load_wir(prog, wrapper, wrapper.op_status_serial);
    instr = prog.shift(32, 0, 0, 0, 0);
    foreach (instr.stim[i]) instr.stim[i] = 32'(wrapper.status_start_command[i]);
    prog.update();
  endfunction

  function sgi_program new_program(string prog_name);
    sgi_program prog = new(prog_name);
    prog.base_offset = 4 * urand(0, 3);
    return prog;
  endfunction

  task automatic log_on(bit [39:0] base, int size_log2);
    env.wr(A_LOG_BASE_LO, base[31:0]);
    env.wr(A_LOG_CTRL, (32'(size_log2) << 8) | 32'h1);
    env.wr(A_LOG_RPTR, 0);
    env.mem.ring_base  = base;
    env.mem.ring_bytes = 16 * (longint'(1) << size_log2);
  endtask

  task automatic run_job(sgi_job job, int max_cycles = 100000);
    env.start_job(job);
    env.wait_job(job, max_cycles);
    env.check_job(job);
  endtask

  // Clock edges of channel c in a window: WRCK rises with CaptureWR, UpdateWR falls
  function int capture_edges(int c, longint from, longint to);
    int count = 0;
    for (longint cycle = from; cycle <= to; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      tb_frame_t p = env.frame(c, cycle - 1);
      if (f.wrck === 1'b1 && p.wrck === 1'b0 && f.capt === 1'b1 && f.sel === 1'b0) count++;
    end
    return count;
  endfunction

  function int wrck_rises(int c, longint from, longint to);
    int count = 0;
    for (longint cycle = from; cycle <= to; cycle++) begin
      if (env.frame(c, cycle).wrck === 1'b1 && env.frame(c, cycle - 1).wrck === 1'b0) count++;
    end
    return count;
  endfunction

  // Step of a kind in a prediction, the n-th from 0
  function sgi_step find_step(sgi_job job, tb_step_kind_e kind, int n = 0);
    foreach (job.pred.steps[i]) begin
      if (job.pred.steps[i].kind != kind) continue;
      if (n == 0) return job.pred.steps[i];
      n--;
    end
    return null;
  endfunction

  // Kinds of the job's predicted records, in order
  function string record_kinds(bit [127:0] records[$]);
    string text = "";
    foreach (records[i]) text = {text, $sformatf("%0d", records[i][31:28])};
    return text;
  endfunction

  // Kinds that a bit-mode SHIFT with COLLECT gives, fail record first in a cycle
  function string expected_kinds(int count, int width, int failing[$]);
    string text = "";
    int    bits = 0;
    for (int p = 0; p < count; p++) begin
      int closed = 0;
      if (p inside {failing}) text = {text, "2"};
      for (int lane = 0; lane < width; lane++) begin
        bits++;
        if (bits % 64 == 0) closed++;
      end
      if (p == count - 1 && bits % 64 != 0) closed++;
      repeat (closed) text = {text, "3"};
    end
    return text;
  endfunction

  // DR-15: a serial POLL of the DONE bit alone matches only once DONE is set
  task automatic test_serial_done();
    int        c = urand(0, NCH - 1);
    bit [31:0] expected = $urandom() | 32'h4;
    int        counts[$] = '{32, 3};
    sgi_report::info(name, $sformatf("channel %0d, EXPECT %h", c, expected));

    // Busy differs from EXPECT only in DONE, done in every bit but DONE
    env.agent[c].wrapper.add_status_register(expected ^ 32'h4, ~expected ^ 32'h4, 3);
    foreach (counts[n]) begin
      sgi_program prog = new_program($sformatf("serial_done%0d", n));
      sgi_job     job;
      sgi_step    poll;
      int         interval = urand(0, 6);
      bit [31:0]  done_bits = (~expected ^ 32'h4) & low_mask(counts[n]);
      start_engine(prog, env.agent[c].wrapper);
      prog.port(1, 0, 2 + n);
      void'(prog.poll(counts[n], interval, 6, $urandom(), expected, 32'hFFFF_FFFB));
      prog.end_program();
      prog.pack();
      job = new_job($sformatf("done_at_bit2_n%0d", counts[n]), c, prog,
                    40'h50_0000_0000 + 40'(n) * 40'h10_0000, RES_CORE_MODE);
      job.cause_en = 16'h0001;
      run_job(job);
      check_start_timing(job);
      poll = find_step(job, SK_POLL);
      sgi_report::check(job.outcome() == OC_DONE && job.cause() == CA_DONE, job.name,
                        "POLL of the DONE bit did not end the job DONE");
      sgi_report::check(job.poll_attempts == 3, job.name, $sformatf(
                        "POLL_ATTEMPTS %0d, expected 3: DONE is set from the third capture",
                        job.poll_attempts));
      sgi_report::check(job.poll_resp == done_bits, job.name, $sformatf(
                        "POLL_RESP %h, expected the done status %h", job.poll_resp, done_bits));
      sgi_report::check(poll != null && poll.attempt_resp.size() == 3, job.name,
                        "the model does not match on the third attempt");
      require(job.pin_cycles_checked > poll_cycles(2 + n, counts[n], 0, interval, 3),
              $sformatf("%s: POLL cycles compared on the pins", job.name));
      result($sformatf("N = %0d: matched on attempt %0d, POLL_RESP %h", counts[n],
                       job.poll_attempts, job.poll_resp));
    end
    require(env.jobs_checked == 2, "two POLL jobs checked");
  endtask

  // DR-18: N = 1, W = 32, D = 2; the compared bit is lane 31 of the only shift cycle
  task automatic test_last_bit();
    int        c = urand(0, NCH - 1);
    int        width = TB_MAX_PORT_W;
    bit [31:0] top = 32'h1 << (width - 1);
    sgi_report::info(name, $sformatf("channel %0d, W = %0d", c, width));
    env.agent[c].wrapper.add_status_register($urandom() & ~top, $urandom() | top, 2);
    for (int interval = 0; interval < 2; interval++) begin
      sgi_program prog = new_program($sformatf("last_bit%0d", interval));
      sgi_job     job;
      longint     poll_start;
      longint     next_start;
      longint     last_rise;
      int         length = poll_cycles(2, 1, 0, interval, 2);
      start_engine(prog, env.agent[c].wrapper);
      load_wir(prog, env.agent[c].wrapper, env.agent[c].wrapper.op_status_parallel);
      prog.port(width, 1, 2);
      void'(prog.poll(1, interval, 5, $urandom(), top, ~top));
      void'(prog.shift(4, 1, 0, 0, 0, $urandom()));
      prog.end_program();
      prog.pack();
      job = new_job($sformatf("last_bit_i%0d", interval), c, prog,
                    40'h51_0000_0000 + 40'(interval) * 40'h10_0000, RES_CORE_MODE);
      run_job(job);
      sgi_report::check(job.poll_attempts == 2, job.name, $sformatf(
                        "POLL_ATTEMPTS %0d, expected 2", job.poll_attempts));

      // Start of the POLL from the schedule in front of it, then its two attempts
      poll_start = job.first_step_cycle;
      foreach (job.pred.steps[i]) begin
        if (job.pred.steps[i].kind == SK_POLL) break;
        poll_start += job.pred.steps[i].length();
      end
      next_start = poll_start + length;
      sgi_report::check(capture_edges(c, poll_start, next_start - 1) == 2, job.name, $sformatf(
                        "%0d WRCK captures in the POLL, expected one per attempt",
                        capture_edges(c, poll_start, next_start - 1)));

      // The second attempt's shift edge is its last WRCK rise; the gap starts no capture
      last_rise = poll_start + poll_cycles(2, 1, 0, interval, 1) + interval + 2 + 1;
      sgi_report::check(env.frame(c, last_rise).wrck === 1'b1 &&
                        env.frame(c, last_rise).shift === 1'b1, job.name, $sformatf(
                        "no shift edge of the matching attempt in cycle %0d", last_rise));
      sgi_report::check(wrck_rises(c, last_rise + 1, next_start - 1) == 0, job.name,
                        "WRCK rose after the matching attempt's shift, inside its gap");
      for (longint cycle = last_rise + 1; cycle < next_start; cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        if ({f.wrck, f.capt, f.shift, f.upd} !== 4'b0) begin
          sgi_report::fail(job.name, $sformatf("cycle %0d of the decision gap not low", cycle));
          break;
        end
      end

      // The SHIFT behind begins in the cycle after the gap, its first edge L cycles later
      sgi_report::check(env.frame(c, next_start).shift === 1'b1 &&
                        env.frame(c, next_start).wrck === 1'b0 &&
                        env.frame(c, next_start + 1).wrck === 1'b1, job.name, $sformatf(
                        "the SHIFT behind the POLL does not start in cycle %0d (POLL start + %0d)",
                        next_start, length));
      result($sformatf("I = %0d: POLL of %0d cycles, next step at POLL start + %0d", interval,
                       length, next_start - poll_start));
    end
    require(env.jobs_checked == 2, "both intervals checked");
  endtask

  // POLL_TIMEOUT: abort cycle, parking, WRSTN, the attempt count and the cause
  task automatic test_timeout();
    int         c = urand(0, NCH - 1);
    int         divide = urand(2, 5);
    int         count = urand(3, 12);
    int         interval = urand(1, 9);
    int         limit = urand(2, 5);
    sgi_program prog = new_program("timeout");
    sgi_job     job;
    longint     abort_at;
    int         latency;
    sgi_report::info(name, $sformatf("channel %0d, D = %0d, N = %0d, I = %0d, LIMIT = %0d", c,
                                     divide, count, interval, limit));

    // Bypass captures zero into bit 0, which EXPECT wants set
    prog.dcmp(4'h5, 4'h0);
    prog.port(1, 0, divide);
    void'(prog.poll(count, interval, limit, $urandom(), 32'h1, 32'hFFFF_FFFE));
    prog.idle(20);
    prog.end_program();
    prog.pack();
    job = new_job("timeout", c, prog, 40'h52_0000_0000, RES_CORE_MODE);
    job.cause_en = 17'h1_0000;
    run_job(job);
    abort_at = job.dispatch_cycle + 4 + poll_cycles(divide, count, 0, interval, limit);
    sgi_report::check(job.outcome() == OC_ABORTED && job.cause() == CA_POLL_TIMEOUT, job.name,
                      $sformatf("outcome %s cause %s, expected ABORTED POLL_TIMEOUT",
                                outcome_name(job.outcome()), cause_name(job.cause())));
    sgi_report::check(job.cause_reg[CA_POLL_TIMEOUT] == 1, job.name, "CAUSE bit 16 not set");
    sgi_report::check(job.poll_attempts == 32'(limit), job.name, $sformatf(
                      "POLL_ATTEMPTS %0d, expected LIMIT %0d", job.poll_attempts, limit));
    sgi_report::check(job.end_cycle == abort_at, job.name, $sformatf(
                      "abort cycle %0d, expected dispatch + 4 + LIMIT x T + (LIMIT - 1) x I = %0d",
                      job.end_cycle, abort_at));

    // Parked in the abort cycle, WRSTN low within 64 cycles
    begin
      tb_frame_t f = env.frame(c, abort_at);
      sgi_report::check({f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req} === 6'b0 &&
                        f.dcmp === 4'h0, job.name, $sformatf(
                        "strobes or dcmp_o not parked in the abort cycle %0d", abort_at));
      sgi_report::check(env.frame(c, abort_at - 1).dcmp === 4'h5, job.name,
                        "dcmp_o not at its level in the last gap cycle");
    end
    latency = wrstn_latency(c, abort_at);
    sgi_report::check(latency >= 0 && latency <= 64, job.name, $sformatf(
                      "WRSTN low %0d cycles after the abort cycle, requirement 64", latency));
    if (latency > env.worst_abort_latency) env.worst_abort_latency = latency;
    sgi_report::check(capture_edges(c, job.dispatch_cycle, abort_at) == limit, job.name,
                      "WRCK captures differ from LIMIT");
    require(job.pin_cycles_checked > 0, "timeout job replayed");
    result($sformatf("abort at dispatch + %0d, WRSTN low %0d cycles later", abort_at -
                     job.dispatch_cycle, latency));
  endtask

  // UPD = 1 adds an UPDATE to every attempt; a mask of all ones matches at once
  task automatic test_update();
    int c = urand(0, NCH - 1);
    env.agent[c].wrapper.add_status_register($urandom() & ~32'h1, $urandom() | 32'h1, 4);
    for (int n = 0; n < 2; n++) begin
      sgi_program prog = new_program($sformatf("update%0d", n));
      sgi_job     job;
      int         divide = urand(2, 6);
      int         count = urand(1, 9);
      int         attempts = n == 0 ? 1 : 4;
      start_engine(prog, env.agent[c].wrapper);
      prog.port(1, 0, divide);
      void'(prog.poll(count, urand(0, 4), 8, $urandom(), 32'h1, n == 0 ? 32'hFFFF_FFFF :
                      32'hFFFF_FFFE, 1));
      prog.capture();
      prog.end_program();
      prog.pack();
      job = new_job($sformatf("update%0d", n), c, prog, 40'h53_0000_0000 + 40'(n) * 40'h10_0000,
                    RES_CORE_MODE);
      run_job(job);
      sgi_report::check(job.poll_attempts == 32'(attempts), job.name, $sformatf(
                        "POLL_ATTEMPTS %0d, expected %0d", job.poll_attempts, attempts));
      result($sformatf("UPD = 1, N = %0d, D = %0d: %0d attempts", count, divide,
                       job.poll_attempts));
    end
    require(env.jobs_checked == 2, "both update jobs checked");
  endtask

  // Reserved bit, N = 0, count bits 31:24, LIMIT = 0, and truncated POLLs
  task automatic test_illegal();
    sgi_job jobs[$];
    bit [31:0] words[$][$];
    int expect_cause[$];
    int cut[$];
    words = '{
        '{32'h1500_0002, 5, 32'h0001_0000, 0, 0, 0},
        '{32'h1580_0000, 5, 32'h0001_0000, 0, 0, 0},
        '{32'h1500_0000, 0, 32'h0001_0000, 0, 0, 0},
        '{32'h1500_0001, 32'h0100_0001, 32'h0001_0000, 0, 0, 0},
        '{32'h1500_0000, 3, 32'h0000_0007, 0, 0, 0},
        '{32'h1500_0000, 3, 32'h0002_0000, 0, 0, 0},
        '{32'h1500_0002, 3, 32'h0002_0000, 0, 0, 0},
        '{32'h1500_0000, 0, 32'h0000_0000, 0, 0, 0}
    };
    expect_cause = '{CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR,
                     CA_ILLEGAL_INSTR, CA_LENGTH_ERROR, CA_ILLEGAL_INSTR, CA_LENGTH_ERROR};
    // Words of the POLL cut off by PROG_LEN, none for a whole program
    cut = '{0, 0, 0, 0, 0, 2, 5, 1};
    foreach (words[i]) begin
      int         c = i % NCH;
      sgi_program prog = new_program($sformatf("poll_illegal%0d", i));
      sgi_instr   raw = new();
      sgi_job     job;
      prog.port(1, 0, 2);
      void'(prog.shift(urand(2, 10), 1, 0, 0, 0, $urandom()));
      prog.capture();
      raw.raw = words[i];
      prog.instrs.push_back(raw);
      if (cut[i] == 0) prog.end_program();
      prog.pack();
      job = new_job($sformatf("poll_illegal%0d", i), c, prog,
                    40'h54_0000_0000 + 40'(i) * 40'h10_0000, RES_CORE_MODE);
      if (cut[i] > 0) job.prog_len = prog.length_bytes() - 4 * cut[i];
      env.start_job(job);
      jobs.push_back(job);
      if (jobs.size() == NCH || i == words.size() - 1) begin
        finish_jobs(jobs, 50000);
        foreach (jobs[j]) begin
          int index = i - jobs.size() + 1 + j;
          sgi_report::check(jobs[j].cause() == expect_cause[index], jobs[j].name, $sformatf(
                            "cause %s, expected %s", cause_name(jobs[j].cause()),
                            cause_name(expect_cause[index])));
        end
        jobs.delete();
      end
    end
    require(env.jobs_checked == words.size(), "every illegal POLL checked");
  endtask

  // DR-17: N = 10 in bit mode with EXP and COLLECT; failing cycles that close DATA records
  // log the fail record first
  task automatic test_bit_records();
    int                c = urand(0, NCH - 1);
    sgi_wrapper_model  wrapper = env.agent[c].wrapper;
    int                width = TB_MAX_PORT_W >= 16 ? 16 : TB_MAX_PORT_W;
    int                failing[$] = '{3, 5, 7, 9};
    sgi_program        prog = new_program("bit_records");
    sgi_instr          shift;
    sgi_job_prediction good;
    sgi_job            job;
    sgi_job            jobs[$];
    string             kinds;
    log_on(40'h0300_0000, 8);
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 4);
    prog.pattern(7);
    shift = prog.shift(10, 0, 1, 0, 1, 0, 1);
    foreach (shift.stim[p]) shift.stim[p] = $urandom() & low_mask(width);
    prog.end_program();
    prog.pack();

    // Expected data from the good core, one lane wrong in each failing cycle
    good = sgi_ref_model::predict(prog.words, prog.length_bytes(), prog.base_offset, c,
                                  RES_BIT_MODE, wrapper.clone());
    foreach (shift.expv[p]) begin
      shift.expv[p] = good.responses[p];
      if (p inside {failing}) shift.expv[p] ^= 32'h1 << urand(0, width - 1);
    end
    prog.pack();
    job = new_job("bit_records", c, prog, 40'h55_0000_0000, RES_BIT_MODE);
    job.cause_en = 17'h0_6001;
    run_job(job);
    jobs.push_back(job);
    env.check_log(jobs, 40'h0300_0000, 8, 0, 1);
    kinds = expected_kinds(10, width, failing);
    sgi_report::check(record_kinds(job.pred.rsp.records) == kinds, job.name, $sformatf(
                      "model records of kinds %s, expected %s", record_kinds(job.pred.rsp.records),
                      kinds));
    sgi_report::check(job.logged == kinds.len() && job.overflow_count == 0, job.name, $sformatf(
                      "%0d records logged, OVERFLOW_COUNT %0d, expected %0d and 0", job.logged,
                      job.overflow_count, kinds.len()));
    sgi_report::check(job.fail_count == 32'(failing.size()) && job.verdict() == VD_FAIL,
                      job.name, $sformatf("FAIL_COUNT %0d, expected %0d", job.fail_count,
                                          failing.size()));
    result($sformatf("W = %0d: records %s logged in order (2 bit, 3 DATA)", width, kinds));
  endtask

  // A COLLECT SHIFT of the scan chains: N cycles of width lanes, RSP and mode as given
  function sgi_program collect_program(int c, int count, int width, bit rsp, string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_program       prog = new_program(prog_name);
    sgi_instr         shift;
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.pattern(3);
    shift = prog.shift(count, 1, 0, 0, rsp, $urandom(), 1);
    prog.capture();
    shift = prog.shift(count, 1, 0, 0, rsp, $urandom(), 1);
    prog.end_program();
    prog.pack();
    return prog;
  endfunction

  // DR-19: LOG_CTRL.EN clear counts every DATA record and truncates
  task automatic test_log_off();
    int     c = urand(0, NCH - 1);
    int     width = TB_MAX_PORT_W >= 8 ? 8 : TB_MAX_PORT_W;
    int     count = urand(20, 60);
    int     records = 2 * ((count * width + 63) / 64);
    sgi_job job;
    sgi_job jobs[$];
    env.wr(A_LOG_CTRL, 32'h0000_0800);
    job = new_job("log_off", c, collect_program(c, count, width, 0, "log_off"), 40'h56_0000_0000,
                  RES_CORE_MODE);
    job.cause_en = 17'h0_4000;
    run_job(job);
    jobs.push_back(job);
    env.check_log(jobs, 40'h0, 4, 0, 0);
    sgi_report::check(job.pred.rsp.data_records == records, job.name, $sformatf(
                      "model made %0d DATA records, expected %0d", job.pred.rsp.data_records,
                      records));
    sgi_report::check(job.overflow_count == 32'(records) && job.truncated(), job.name, $sformatf(
                      "OVERFLOW_COUNT %0d TRUNCATED %0b, expected %0d and 1", job.overflow_count,
                      job.truncated(), records));
    sgi_report::check(job.cause_reg[CA_LOG_TRUNCATED] == 1 && job.outcome() == OC_DONE, job.name,
                      "LOG_TRUNCATED not posted with DONE");
    result($sformatf("%0d DATA records with EN clear: OVERFLOW_COUNT %0d", records,
                     job.overflow_count));
  endtask

  // DATA records that meet LOG_CAP in the middle of a dump
  task automatic test_cap();
    int     c = urand(0, NCH - 1);
    int     width = TB_MAX_PORT_W >= 8 ? 8 : TB_MAX_PORT_W;
    int     count = urand(40, 80);
    int     records = 2 * ((count * width + 63) / 64);
    sgi_job job;
    sgi_job jobs[$];
    log_on(40'h0400_0000, 10);
    job = new_job("cap", c, collect_program(c, count, width, 1, "cap"), 40'h57_0000_0000,
                  RES_CORE_MODE);
    job.log_cap = urand(2, records / 2 - 1);
    job.cause_en = 17'h0_4000;
    run_job(job);
    jobs.push_back(job);
    env.check_log(jobs, 40'h0400_0000, 10, 0, 1);
    sgi_report::check(job.logged == job.log_cap, job.name, $sformatf(
                      "%0d records logged, expected LOG_CAP %0d", job.logged, job.log_cap));
    sgi_report::check(job.overflow_count == 32'(records - job.log_cap) && job.truncated(), job.name,
                      $sformatf("OVERFLOW_COUNT %0d, expected %0d", job.overflow_count,
                                records - job.log_cap));
    sgi_report::check(job.cause_reg[CA_LOG_TRUNCATED] == 1, job.name, "LOG_TRUNCATED not posted");
    result($sformatf("%0d DATA records, cap %0d: %0d logged, OVERFLOW_COUNT %0d, HOLD_COUNT %0d",
                     records, job.log_cap, job.logged, job.overflow_count, job.hold_count));
  endtask

  // DATA records behind a SLVERR write response
  task automatic test_write_error();
    int        c = urand(0, NCH - 1);
    int        width = TB_MAX_PORT_W >= 8 ? 8 : TB_MAX_PORT_W;
    int        count = urand(60, 100);
    int        records = 2 * ((count * width + 63) / 64);
    sgi_job    job;
    sgi_job    jobs[$];
    bit [31:0] status;
    bit [31:0] wptr;
    log_on(40'h0500_0000, 10);
    env.mem.wr_err_burst[env.mem.aw_count] = 2'b10;
    job = new_job("write_error", c, collect_program(c, count, width, 0, "write_error"),
                  40'h58_0000_0000, RES_CORE_MODE);
    job.cause_en = 17'h0_C000;
    job.allow_extra = 17'h0_8000;
    run_job(job);
    jobs.push_back(job);
    env.read(A_LOG_STATUS, status);
    env.read(A_LOG_WPTR, wptr);
    env.check_log(jobs, 40'h0500_0000, 10, 0, 1);
    sgi_report::check(status[0] == 1, job.name, "LOG_STATUS.ERROR not set after SLVERR");
    sgi_report::check(job.cause_reg[CA_LOG_ERROR] == 1 && job.truncated(), job.name,
                      "LOG_ERROR or TRUNCATED missing after records were lost");
    sgi_report::check(int'(wptr) + int'(job.overflow_count) == records, job.name, $sformatf(
                      "LOG_WPTR %0d plus OVERFLOW_COUNT %0d is not the %0d DATA records", wptr,
                      job.overflow_count, records));
    sgi_report::check(int'(wptr) < records, job.name, "every record logged despite the error");
    require(env.mem.aw_count >= 1, "the erroneous burst was issued");
    result($sformatf("%0d DATA records: %0d acknowledged before the error, %0d counted lost",
                     records, wptr, job.overflow_count));
  endtask

  // Collected cycles faster than a back-pressured write channel takes their records: the
  // port engine holds, loses nothing, and a scan job beside it never holds
  task automatic test_hold();
    int               c = urand(0, NCH - 1);
    int               other = (c + 1) % NCH;
    int               width = TB_MAX_PORT_W;
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_program       prog = new_program("hold");
    sgi_instr         shift;
    sgi_job           job;
    sgi_job           scan;
    sgi_job           jobs[$];
    int               records;
    env.mem.awready_pct = 5;
    env.mem.wready_pct  = 10;
    env.mem.bdelay_min  = 20;
    env.mem.bdelay_max  = 60;
    log_on(40'h0700_0000, 12);
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.pattern(1);
    shift = prog.shift(200, 1, 0, 0, 0, $urandom(), 1);
    void'(prog.shift(40, 1, 0, 0, 1, $urandom()));
    prog.capture();
    void'(prog.shift(30, 1, 0, 0, 1, $urandom(), 1));
    prog.end_program();
    prog.pack();
    records = (200 * width + 63) / 64 + (30 * width + 63) / 64;
    job = new_job("hold", c, prog, 40'h59_0000_0000, RES_CORE_MODE);
    scan = new_job("scan_beside", other, short_scan(other, RES_CORE_MODE, "beside", 2),
                   40'h59_1000_0000, RES_CORE_MODE);
    jobs = '{job, scan};
    env.start_job(job);
    env.start_job(scan);
    finish_jobs(jobs, 200000);
    env.check_log(jobs, 40'h0700_0000, 12, 0, 1);
    sgi_report::check(job.overflow_count == 0 && job.logged == records, job.name, $sformatf(
                      "%0d of %0d DATA records logged, OVERFLOW_COUNT %0d: a collected record was dropped",
                      job.logged, records, job.overflow_count));
    sgi_report::check(scan.hold_count == 0, scan.name, "HOLD_COUNT of a job without COLLECT");
    require(job.holds_seen > 0, "collect hold seen on the pins");
    result($sformatf("W = %0d: %0d records, %0d cycles held in %0d periods, HOLD_COUNT %0d", width,
                     records, job.holds_seen, job.hold_events, job.hold_count));
  endtask

  // Random programs with status POLLs and collected unloads
  task automatic test_random_bist();
    sgi_job jobs[$];
    log_on(40'h0600_0000, 14);
    for (int c = 0; c < NCH; c++) begin
      env.agent[c].wrapper.add_status_register($urandom() & ~32'h1, $urandom() | 32'h1,
                                               urand(1, 5));
    end
    for (int round = 0; round < 3; round++) begin
      sgi_job round_jobs[$];
      int     active = urand(2, 6 < NCH ? 6 : NCH);
      int     first = urand(0, NCH - 1);

      // Write channel from free to mostly stalled, so that some rounds hold
      env.mem.awready_pct = urand(5, 80);
      env.mem.wready_pct  = urand(10, 80);
      for (int i = 0; i < active; i++) begin
        int         c = (first + i * 5) % NCH;
        sgi_gen_cfg cfg = random_cfg(urand(0, 2));
        sgi_job     job;
        cfg.random_steps = 1;
        cfg.fill_stim = 1;
        cfg.num_patterns = urand(2, 5);
        cfg.serial_scan = chance(15);
        cfg.poll_pct = 60;
        cfg.collect_pct = 50;
        cfg.poll_timeout_pct = 4;
        job = new_job($sformatf("b%0d_ch%0d", round, c), c,
                      scan_program(c, cfg, $sformatf("bist%0d_%0d", round, c)),
                      40'h60_0000_0000 + 40'(round) * 40'h100_0000 + 40'(c) * 40'h10_0000,
                      cfg.mode);
        job.cause_en = 17'(urand(0, 'h1FFFF));
        job.weight = urand(1, 20);
        round_jobs.push_back(job);
      end
      foreach (round_jobs[i]) env.start_job(round_jobs[i]);
      finish_jobs(round_jobs, 400000);
      foreach (round_jobs[i]) jobs.push_back(round_jobs[i]);
    end
    env.check_log(jobs, 40'h0600_0000, 14, 0, 1);
    begin
      int polls = 0;
      int collects = 0;
      int holds = 0;
      foreach (jobs[i]) begin
        polls += jobs[i].pred.has_poll;
        collects += jobs[i].pred.has_collect;
        holds += jobs[i].holds_seen;
      end
      result($sformatf("%0d jobs: %0d with POLL, %0d with COLLECT, %0d held cycles", jobs.size(),
                       polls, collects, holds));
      require(polls > 0 && collects > 0, "random programs with POLL and COLLECT");
    end
    require(env.jobs_checked == jobs.size(), "every job checked");
  endtask
endclass
