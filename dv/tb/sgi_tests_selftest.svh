// Compare self-test by loopback

// Known-answer program, with its answer worked out from the stimulus alone
class sgi_selftest_prog;
  sgi_program        prog;
  int                mode;
  int                width;
  bit                par;
  bit         [63:0] taps;
  bit         [63:0] seed;
  bit         [63:0] sig;
  bit         [31:0] static_mask;
  int                fails;
  int                pattern;
  int                poll_attempts;
  bit         [31:0] poll_resp;
  bit         [31:0] lanes_flipped_high;
  bit         [31:0] lanes_flipped_low;
  // Every record of the answer in log order, CHANNEL left zero
  bit        [127:0] records      [$];
  // DATA record being packed
  bit         [63:0] data_bits;
  int                data_count;
  int                data_first;
  int                split_cycles;
  // Lanes with a masked mismatch, by MASK mode, and cycles that also fail beside it
  bit         [31:0] masked_mismatch[4];
  int                mixed_cycles   [4];
  int                fully_masked;

  function new(string name, int mode, int width, bit par, int divide, bit [63:0] taps_choice = 0);
    prog = new(name);
    this.mode = mode;
    this.width = width;
    this.par = par;
    taps = taps_choice != 0 ? taps_choice : {$urandom(), $urandom()} | 64'h1;
    seed = {$urandom(), $urandom()};
    sig = seed;
    prog.misr(taps, seed);
    prog.port(width, par, divide);
  endfunction

  function bit [31:0] lanes();
    return low_mask(width);
  endfunction

  function void next_pattern();
    prog.pattern(pattern);
    pattern++;
  endfunction

  function int pattern_index();
    return pattern > 0 ? pattern - 1 : 0;
  endfunction

  // Response of a sampled cycle is its own stimulus
  local function void beat(bit [31:0] stim, bit [31:0] expv, bit [31:0] mask, int position);
    bit [31:0] resp = stim & lanes();
    bit [31:0] care = ~mask & lanes();
    sig = (sig << 1) ^ (sig[63] ? taps : 64'h0) ^ {32'h0, resp & care};
    if (mode == RES_BIT_MODE && ((resp ^ expv) & care) != 0) begin
      bit [127:0] rec = 0;
      fails++;
      rec[23:0]   = 24'(pattern_index());
      rec[31:28]  = 4'd2;
      rec[55:32]  = 24'(position);
      rec[95:64]  = (resp ^ expv) & care;
      rec[127:96] = resp;
      records.push_back(rec);
    end
  endfunction

  // Collected cycle p of n: lane l is bit p * W + l, 64 bits to a DATA record
  local function void collect_cycle(bit [31:0] stim, int p, int n);
    for (int lane = 0; lane < width; lane++) begin
      if (data_count == 0) data_first = p * width + lane;
      data_bits[data_count++] = stim[lane];
      if (data_count == 64 && lane < width - 1) split_cycles++;
      if (data_count == 64) close_data();
    end
    if (p == n - 1 && data_count > 0) close_data();
  endfunction

  local function void close_data();
    bit [127:0] rec = 0;
    rec[23:0]   = 24'(pattern_index());
    rec[31:28]  = 4'd3;
    rec[55:32]  = 24'(data_first / width);
    rec[63:56]  = 8'(data_count);
    rec[127:64] = data_bits;
    records.push_back(rec);
    data_bits  = 0;
    data_count = 0;
  endfunction

  // Note the masked and unmasked mismatches of a cycle
  local function void note_mask(int mask_mode, bit [31:0] flips, bit [31:0] mask);
    bit [31:0] hidden = flips & mask & lanes();
    masked_mismatch[mask_mode] |= hidden;
    if (hidden != 0 && (flips & ~mask & lanes()) != 0) mixed_cycles[mask_mode]++;
    if ((mask & lanes()) == lanes()) fully_masked++;
  endfunction

  local function bit [31:0] mask_of(int mask_mode, bit [31:0] streamed);
    case (mask_mode)
      0: return 0;
      1: return static_mask;
      2: return streamed;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  function void set_mask(bit [31:0] value);
    static_mask = value;
    prog.mask(value);
  endfunction

  // SHIFT whose expected data is the stimulus with the flipped lanes inverted
  function void shift(int mask_mode, bit [31:0] stim[$], bit [31:0] flips[$], bit [31:0] masks[$],
                      bit collect = 0);
    sgi_instr instr = prog.shift(stim.size(), 0, 1, mask_mode, 1, 0, collect);
    foreach (stim[p]) begin
      bit [31:0] mask = mask_of(mask_mode, masks[p] & lanes());
      instr.stim[p] = stim[p] & lanes();
      instr.expv[p] = (stim[p] ^ flips[p]) & lanes();
      if (mask_mode == 2) instr.maskv[p] = masks[p] & lanes();
      lanes_flipped_high |= flips[p] & ~stim[p] & ~mask & lanes();
      lanes_flipped_low |= flips[p] & stim[p] & ~mask & lanes();
      note_mask(mask_mode, flips[p], mask);
      beat(stim[p], instr.expv[p], mask, p);
      if (collect) collect_cycle(stim[p], p, stim.size());
    end
  endfunction

  // SHIFT of a fill value against streamed expected data
  function void fill_shift(int count, bit [31:0] fill, int mask_mode, bit [31:0] flips[$]);
    sgi_instr instr = prog.shift(count, 1, 1, mask_mode, 1, fill);
    for (int p = 0; p < count; p++) begin
      instr.expv[p] = (fill ^ flips[p]) & lanes();
      note_mask(mask_mode, flips[p], mask_of(mask_mode, 0));
      beat(fill, instr.expv[p], mask_of(mask_mode, 0), p);
    end
  endfunction

  // CHECK against the signature so far, or against its inverse to plant a failure
  function void check(bit good);
    void'(prog.check(good ? sig : ~sig));
    if (!good) fails++;
    if (!good && mode == RES_PATTERN_MODE) begin
      bit [127:0] rec = 0;
      rec[23:0]   = 24'(pattern_index());
      rec[31:28]  = 4'd1;
      rec[127:64] = sig;
      records.push_back(rec);
    end
    if (mode == RES_PATTERN_MODE) sig = seed;
  endfunction

  // POLL on its own fill: the response is the fill, cut to the bits shifted
  function void poll(int count, bit [31:0] fill, bit [31:0] mask, int limit, bit match);
    int        bits = count * width > 32 ? 32 : count * width;
    bit [31:0] response = fill & low_mask(bits);
    bit [31:0] expected = response ^ ($urandom() & mask);
    if (!match) expected[urand(0, bits - 1)] ^= 1'b1;
    if (!match) mask &= ~(response ^ expected);
    void'(prog.poll(count, urand(0, 6), limit, fill, expected, mask));
    poll_attempts = match ? 1 : limit;
    poll_resp = response;
  endfunction
endclass

class sgi_test_selftest extends sgi_test_base;
  bit [39:0] ring_base = 40'h0300_0000;
  int        ring_log2 = 12;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    case (name)
      "selftest_known_answer": test_known_answer();
      "selftest_mission": test_mission();
      "selftest_mission_outputs": test_mission_outputs();
      "selftest_abort": test_abort();
      "selftest_beside_real": test_beside_real();
      "selftest_timed": test_timed();
      "selftest_crc": test_crc();
      "selftest_causes": test_causes();
      "selftest_fault_causes": test_fault_causes();
      "selftest_random": test_random();
      default: super.body();
    endcase
  endtask

  task automatic setup_log();
    env.wr(A_LOG_BASE_LO, ring_base[31:0]);
    env.wr(A_LOG_CTRL, 32'(ring_log2) << 8 | 32'h1);
    env.mem.ring_base  = ring_base;
    env.mem.ring_bytes = 16 * (longint'(1) << ring_log2);
  endtask

  function sgi_job self_job(string job_name, int c, sgi_program prog, int mode);
    sgi_job job = new_job(job_name, c, prog,
                          40'h50_0000_0000 + 40'(c) * 40'h10_0000 + 40'(urand(0, 63) * 16), mode);
    job.self_test = 1;
    job.cause_en = ALL_CAUSES;
    return job;
  endfunction

  // Random stimulus of n cycles
  function void random_words(int n, ref bit [31:0] values[$]);
    values.delete();
    repeat (n) values.push_back($urandom());
  endfunction

  // Random lanes with about one in four set
  function bit [31:0] sparse();
    return $urandom() & $urandom();
  endfunction

  // Lanes split into a masked and an unmasked part, both non-empty when there are two lanes
  function bit [31:0] split_lanes(bit [31:0] all);
    bit [31:0] value = $urandom() & all;
    if (all != 32'h1 && (value == 0 || value == all)) value = 32'h5555_5555 & all;
    return value;
  endfunction

  // Full known-answer program of one resolution and port set-up
  function sgi_selftest_prog known_answer(string prog_name, int mode, int width, bit par,
                                          bit [63:0] taps = 0);
    sgi_selftest_prog kap = new(prog_name, mode, width, par, urand(2, 4), taps);
    bit        [31:0] stim     [$];
    bit        [31:0] flips    [$];
    bit        [31:0] masks    [$];
    bit        [31:0] all = kap.lanes();
    bit        [31:0] static_lanes;

    // Mismatch every lane in both polarities
    kap.next_pattern();
    stim = '{32'h0, all};
    flips = '{all, all};
    masks = '{0, 0};
    for (int p = 0; p < 6; p++) begin
      stim.push_back($urandom());
      flips.push_back(sparse());
      masks.push_back(0);
    end
    kap.shift(0, stim, flips, masks);
    kap.check(1);

    // Static mask over a mismatch in every lane, then its complement
    kap.next_pattern();
    static_lanes = split_lanes(all);
    kap.set_mask(static_lanes);
    random_words(5, stim);
    flips = '{all, sparse(), all, sparse(), $urandom()};
    masks = '{0, 0, 0, 0, 0};
    kap.shift(1, stim, flips, masks);
    kap.set_mask(~static_lanes & all);
    random_words(3, stim);
    flips = '{all, sparse(), all};
    masks = '{0, 0, 0};
    kap.shift(1, stim, flips, masks);

    // Streamed mask with two fully masked cycles
    kap.next_pattern();
    random_words(6, stim);
    random_words(6, masks);
    flips.delete();
    repeat (6) flips.push_back(all);
    masks[0] = split_lanes(all);
    masks[1] = 32'hFFFF_FFFF;
    masks[4] = 32'hFFFF_FFFF;
    masks[5] = 0;
    flips[5] = sparse() | 32'h1;
    kap.shift(2, stim, flips, masks);

    // Every cycle masked
    kap.next_pattern();
    random_words(4, stim);
    flips = '{all, all, all, all};
    masks = '{0, 0, 0, 0};
    kap.shift(3, stim, flips, masks);
    kap.check(0);

    // Fill stimulus, captures and both at-speed launches
    kap.next_pattern();
    flips = '{0, all, 0, sparse()};
    kap.fill_shift(4, $urandom(), 0, flips);
    kap.prog.capture();
    kap.prog.update();
    kap.prog.atspeed(urand(1, 4), 0, 8'(urand(0, 3)), 4);
    kap.prog.atspeed(urand(1, 4), 1, 8'(urand(0, 3)), urand(4, 20), $urandom());
    kap.next_pattern();
    random_words(3, stim);
    flips = '{sparse(), 0, all};
    masks = '{0, 0, 0};
    kap.shift(0, stim, flips, masks);
    kap.check(1);

    // Collected responses and a POLL that matches on its fill
    kap.next_pattern();
    random_words(70 / width + 2, stim);
    flips.delete();
    masks.delete();
    foreach (stim[p]) begin
      flips.push_back(p % 5 == 2 ? sparse() | 32'h1 : 0);
      masks.push_back(0);
    end
    kap.shift(0, stim, flips, masks, 1);
    kap.next_pattern();
    kap.poll(width == 1 ? 20 : 32 / width, $urandom(), sparse(), urand(1, 4), 1);
    kap.check(1);
    kap.prog.end_program();
    kap.prog.pack();
    return kap;
  endfunction

  // Every lane carries a masked mismatch under the static mask, a streamed mask and mode 3, and
  // with two lanes or more some of those cycles also fail in an unmasked lane
  function bit masks_exercised(sgi_selftest_prog kap);
    bit met = kap.fully_masked >= 2;
    for (int mask_mode = 1; mask_mode < 4; mask_mode++) begin
      met &= kap.masked_mismatch[mask_mode] == kap.lanes();
    end
    if (kap.width > 1) met &= kap.mixed_cycles[1] > 0 && kap.mixed_cycles[2] > 0;
    if (!met) begin
      sgi_report::info(name, $sformatf(
                       "%s: masked mismatch lanes %h %h %h, mixed cycles %0d %0d, fully masked %0d",
                       kap.prog.name, kap.masked_mismatch[1], kap.masked_mismatch[2],
                       kap.masked_mismatch[3], kap.mixed_cycles[1], kap.mixed_cycles[2],
                       kap.fully_masked));
    end
    return met;
  endfunction

  // The model must give the answer that the program was built to have
  function void check_model_answer(sgi_job job, sgi_selftest_prog kap, int exp_cause = CA_DONE,
                                  bit records_lost = 0);
    sgi_job_prediction pred = job.pred;
    sgi_report::check(pred.cause == exp_cause, job.name, $sformatf(
                      "model ends with %s, expected %s", cause_name(pred.cause), cause_name(
                      exp_cause)));
    sgi_report::check(pred.rsp.fail_count == kap.fails, job.name, $sformatf(
                      "model FAIL_COUNT %0d, known answer %0d", pred.rsp.fail_count, kap.fails));
    if (exp_cause == CA_DONE) begin
      sgi_report::check(pred.rsp.sig == kap.sig, job.name, $sformatf(
                        "model signature %h, known answer %h", pred.rsp.sig, kap.sig));
    end
    sgi_report::check(pred.poll_attempts == kap.poll_attempts && pred.poll_resp == kap.poll_resp,
                      job.name, $sformatf(
                      "model POLL %0d attempts, response %h; known answer %0d, %h",
                      pred.poll_attempts,
                      pred.poll_resp,
                      kap.poll_attempts,
                      kap.poll_resp
                      ));
    foreach (pred.rsp.records[i]) begin
      bit [127:0] rec = pred.rsp.records[i];
      bit [127:0] expected;
      if (i >= kap.records.size()) begin
        sgi_report::fail(job.name, $sformatf("model gives record %0d beyond the answer: %h", i, rec));
        break;
      end
      expected = kap.records[i];
      expected[27:24] = 4'(job.channel);
      sgi_report::check(rec == expected, job.name, $sformatf(
                        "model record %0d: %h, known answer %h", i, rec, expected));
    end
    sgi_report::check(pred.rsp.records.size() == kap.records.size(), job.name, $sformatf(
                      "model gives %0d records, known answer %0d", pred.rsp.records.size(),
                      kap.records.size()));

    // Every record fits under the cap and in the ring, so none may be dropped
    if (job.log_cap >= kap.records.size() && !records_lost) begin
      sgi_report::check(job.overflow_count == 0 && !job.truncated(), job.name, $sformatf(
                        "OVERFLOW_COUNT %0d TRUNCATED %0b, the answer's %0d records all fit",
                        job.overflow_count, job.truncated(), kap.records.size()));
    end
  endfunction

  // The schedule check of WSI and WPI runs on every job that nothing held or cut short
  function void require_data_check(sgi_job job);
    if (job.dispatched && job.bwait_count == 0 && job.hold_count == 0 && job.abort_cycle < 0 &&
        job.cause() inside {CA_DONE, CA_POLL_TIMEOUT}) begin
      require(job.data_cycles_checked > 0, $sformatf("%s: WSI and WPI compared with the schedule",
                                                      job.name));
    end
  endfunction

  // Run one self-test job alone and check it in full
  task automatic run_alone(sgi_job job, int max_cycles = 50000);
    env.start_job(job);
    env.wait_job(job, max_cycles);
    env.check_job(job);
    require(job.post_cycle >= 0, $sformatf("%s: posting cycle found from irq_o", job.name));
    env.clear_cause(job.channel);
    require_data_check(job);
  endtask

  // Run jobs of distinct channels in batches of at most NCH, or fewer
  task automatic run_batches(sgi_job jobs[$], int most = NCH);
    int size = most < NCH ? most : NCH;
    for (int first = 0; first < jobs.size(); first += size) begin
      sgi_job batch[$];
      for (int i = first; i < jobs.size() && i < first + size; i++) batch.push_back(jobs[i]);
      run_together(batch);
    end
  endtask

  // Run self-test jobs together on their own channels. Only the last one enables its causes,
  // so that irq_o times its posting.
  task automatic run_together(sgi_job jobs[$], int max_cycles = 50000);
    foreach (jobs[i]) if (i < jobs.size() - 1) jobs[i].cause_en = 0;
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, max_cycles);
    require(jobs[$].post_cycle >= 0, $sformatf("%s: posting cycle found from irq_o", jobs[$].name));
    foreach (jobs[i]) begin
      env.clear_cause(jobs[i].channel);
      require_data_check(jobs[i]);
    end
  endtask

  task automatic test_known_answer();
    sgi_job           jobs      [$];
    sgi_selftest_prog answers   [$];
    int               exp_cause [$];
    int               channels  [$];
    int               widths    [4] = '{1, 1, TB_MAX_PORT_W / 2, TB_MAX_PORT_W};
    bit               pars      [4] = '{0, 1, 1, 1};
    bit               lanes_high = 1;
    bit               lanes_low = 1;
    bit               masks_met = 1;
    bit        [63:0] taps;
    bit        [63:0] taps_any = 0;
    bit        [63:0] taps_all = '1;
    for (int c = 0; c < NCH; c++) channels.push_back(c);
    channels.shuffle();
    setup_log();

    // Each resolution on a serial port and 1, 16 and 32 lanes, in the order they run
    for (int k = 0; k < 4; k++) begin
      for (int mode = 0; mode < 3; mode++) begin
        string            job_name = $sformatf("%s_%s%0d", mode == 0 ? "core" : mode == 1 ?
                                               "pattern" : "bit", pars[k] ? "par" : "ser",
                                               widths[k]);
        sgi_selftest_prog kap;
        sgi_job           job;

        // Alternate random taps with their complement, so that every tap bit is used both ways
        taps = jobs.size() % 2 == 0 ? {$urandom(), $urandom()} | 64'h1 : ~taps | 64'h1;
        kap = known_answer(job_name, mode, widths[k] > 0 ? widths[k] : 1, pars[k], taps);
        job = self_job(job_name, channels[jobs.size()%NCH], kap.prog, mode);
        sgi_report::info(name, $sformatf("%s on ch%0d", job_name, job.channel));
        if (k == 2) job.weight = 0;
        if (mode == RES_BIT_MODE) begin
          lanes_high &= kap.lanes_flipped_high == kap.lanes();
          lanes_low &= kap.lanes_flipped_low == kap.lanes();
        end
        masks_met &= masks_exercised(kap);
        taps_any |= kap.taps;
        taps_all &= kap.taps;
        jobs.push_back(job);
        answers.push_back(kap);
        exp_cause.push_back(CA_DONE);
      end
    end
    require(lanes_high && lanes_low, "an unmasked mismatch in every lane in both polarities");
    require(masks_met, "masked mismatches in every lane under each mask kind, beside unmasked ones");
    require(taps_any == '1 && taps_all == 64'h1, "every MISR tap bit set in one job and clear in another");

    // POLL that never sees its expected value
    begin
      int               width = chance(50) ? TB_MAX_PORT_W / 2 : 1;
      sgi_selftest_prog kap = new("poll_timeout", RES_BIT_MODE, width, width > 1, 2);
      kap.next_pattern();
      kap.poll(width == 1 ? 24 : 32 / width, $urandom(), sparse(), urand(2, 4), 0);
      kap.prog.end_program();
      kap.prog.pack();
      jobs.push_back(self_job("poll_timeout", channels[jobs.size()%NCH], kap.prog, RES_BIT_MODE));
      answers.push_back(kap);
      exp_cause.push_back(CA_POLL_TIMEOUT);
    end

    // Specification example last, so that irq_o times its posting. Batches of three hold one
    // bit-mode job each, because fail records of several at D = 2 can outrun the log writer,
    // and a record dropped at a full staging would leave part of the answer unchecked.
    jobs.push_back(spec_example_job(channels[jobs.size()%NCH]));
    run_batches(jobs, 3);
    foreach (answers[i]) begin
      check_model_answer(jobs[i], answers[i], exp_cause[i]);
      if (exp_cause[i] == CA_DONE) begin
        sgi_report::check(jobs[i].verdict() == VD_FAIL, jobs[i].name, "known failures did not fail");
      end
    end
    check_spec_example(jobs[$]);
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    test_window_length();
    require(env.jobs_checked == 18, "every known-answer job checked");
  endtask

  // Worked example of the specification, with its answer as the specification gives it
  function sgi_job spec_example_job(int c);
    sgi_program prog = new("spec_example");
    sgi_job     job;
    prog.raw_words('{32'h0100_0121, 32'h3000_0000, 32'h0000_001B, 32'h0000_0000, 32'h0000_0001,
                     32'h8000_0000, 32'h1000_001A, 32'h0000_0004, 32'h00CC_4589, 32'h3100_0000,
                     32'h0000_00C8, 32'h0000_0000, 32'h3F00_0000});
    prog.pack();
    job = self_job("spec_example", c, prog, RES_BIT_MODE);
    sgi_report::check(job.prog_len == 'h34, job.name, $sformatf("PROG_LEN %h", job.prog_len));
    return job;
  endfunction

  function void check_spec_example(sgi_job job);
    bit [31:0] failing[3] = '{32'b11, 32'b10, 32'b01};
    bit [31:0] resp   [3] = '{32'b01, 32'b10, 32'b00};
    int        record = 0;
    sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_FAIL && job.fail_count == 3 &&
                      job.sig == 64'hC8, job.name, $sformatf(
                      "cause %s verdict %0d FAIL_COUNT %0d SIG %h, the example gives DONE, FAIL, 3 and c8",
                      cause_name(job.cause()), job.verdict(), job.fail_count, job.sig));
    foreach (job.pred.rsp.records[i]) begin
      bit [127:0] rec = job.pred.rsp.records[i];
      sgi_report::check(record < 3 && rec[31:28] == 2 && rec[23:0] == 0 &&
                        int'(rec[55:32]) == record && rec[95:64] == failing[record] &&
                        rec[127:96] == resp[record], job.name, $sformatf(
                        "model record %0d: %h, not the example's", i, rec));
      record++;
    end
    sgi_report::check(record == 3, job.name, $sformatf("model gives %0d records, the example 3",
                                                       record));
  endfunction

  // An at-speed window runs its length without a request: two jobs differ only in it
  task automatic test_window_length();
    sgi_job           jobs   [$];
    sgi_selftest_prog answers[$];
    int               windows[4];
    int               channels[$];
    bit        [31:0] stim   [$];
    bit        [31:0] none   [$] = '{0, 0, 0, 0};
    for (int c = 0; c < NCH; c++) channels.push_back(c);
    channels.shuffle();
    random_words(4, stim);
    for (int k = 0; k < 4; k++) begin
      bit               los = k >= 2;
      sgi_selftest_prog kap = new($sformatf("%s_window%0d", los ? "los" : "loc", k % 2),
                                  RES_CORE_MODE, 1, 0, 2);
      windows[k] = k % 2 == 0 ? urand(4, 30) : windows[k-1] + urand(1, 200);
      kap.shift(0, stim, none, none);
      kap.prog.atspeed(2, los, 8'h2, windows[k], 32'h1);
      kap.shift(0, stim, none, none);
      kap.check(1);
      kap.prog.end_program();
      kap.prog.pack();
      jobs.push_back(self_job(kap.prog.name, channels[k%NCH], kap.prog, RES_CORE_MODE));
      answers.push_back(kap);
    end
    run_batches(jobs);
    foreach (jobs[k]) check_model_answer(jobs[k], answers[k]);
    for (int k = 0; k < 4; k += 2) begin
      longint short_span = longint'(jobs[k].end_stamp - jobs[k].start_stamp);
      longint long_span = longint'(jobs[k+1].end_stamp - jobs[k+1].start_stamp);
      string  kind = k >= 2 ? "LOS" : "LOC";
      sgi_report::check(long_span - short_span == windows[k+1] - windows[k], name, $sformatf(
                        "%s windows %0d and %0d: jobs of %0d and %0d cycles, difference %0d expected",
                        kind,
                        windows[k],
                        windows[k+1],
                        short_span,
                        long_span,
                        windows[k+1] - windows[k]
                        ));
      result($sformatf("%s windows %0d and %0d: jobs of %0d and %0d cycles", kind, windows[k],
                       windows[k+1], short_span, long_span));
    end
  endtask

  // Self-test while the core runs in mission mode and its PRM acknowledges move on their own
  task automatic test_mission();
    sgi_job jobs[$];
    int     c = urand(0, NCH - 1);
    setup_log();
    for (int k = 1; k <= 2; k++) begin
      int               mode = k == 1 ? RES_BIT_MODE : RES_PATTERN_MODE;
      sgi_selftest_prog kap = known_answer($sformatf("mission%0d", k), mode, k == 1 ? 16 : 1,
                                           k == 1);
      sgi_job           job = self_job($sformatf("mission%0d", k), c, kap.prog, mode);
      int               q_raises = env.agent[c].quiesce.raises;
      int               i_raises = env.agent[c].isolate.raises;
      sgi_report::info(name, k == 1 ? "PRM acknowledges toggling" : "PRM acknowledges held high");
      env.agent[c].mission_acks = k;

      // Shorten the handshake timeout that the PRM would miss; only the drain wait may exceed it
      if (k == 2) begin
        env.wr(A_HS_TIMEOUT, 2);
        job.allow_extra[CA_RELEASE_TIMEOUT] = 1;
      end
      run_alone(job);
      env.wr(A_HS_TIMEOUT, 32'h4000);
      check_model_answer(job, kap);
      sgi_report::check(env.agent[c].quiesce.raises == q_raises &&
                        env.agent[c].isolate.raises == i_raises, job.name,
                        "PRM asked during a self-test job");
      jobs.push_back(job);
    end
    env.agent[c].mission_acks = 0;
    env.wait_cycles(4);
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    require(env.jobs_checked == 2, "both mission-mode jobs checked");
  endtask

  // Self-test while the wrapper outputs of the running core change every cycle: the answer must
  // not change, because wso_i and wpo_i are not sampled. One lane below the widest port does not
  // divide 64, so a collected cycle is split over two DATA records.
  task automatic test_mission_outputs();
    sgi_job           jobs   [$];
    sgi_selftest_prog answers[$];
    int               channels[$];
    int               widths [3] = '{1, TB_MAX_PORT_W - 1, TB_MAX_PORT_W};
    int               modes  [3] = '{RES_BIT_MODE, RES_BIT_MODE, RES_PATTERN_MODE};
    for (int c = 0; c < NCH; c++) channels.push_back(c);
    channels.shuffle();
    setup_log();
    foreach (widths[k]) begin
      string            job_name = $sformatf("outputs_%s%0d", k == 0 ? "ser" : "par", widths[k]);
      sgi_selftest_prog kap = known_answer(job_name, modes[k], widths[k], k > 0);
      sgi_job           job = self_job(job_name, channels[k%NCH], kap.prog, modes[k]);
      env.agent[job.channel].mission_outputs = 1;
      env.agent[job.channel].mission_acks = 1;
      jobs.push_back(job);
      answers.push_back(kap);
    end
    run_batches(jobs, 1);
    foreach (jobs[k]) begin
      int moved = env.agent[jobs[k].channel].mission_output_cycles;
      check_model_answer(jobs[k], answers[k]);
      sgi_report::check(jobs[k].verdict() == VD_FAIL, jobs[k].name, "known failures did not fail");
      require(moved > jobs[k].pin_cycles_checked, $sformatf(
              "%s: wrapper outputs moved in every cycle of the job", jobs[k].name));
      result($sformatf("%s: wrapper outputs moved in %0d cycles, %0d job cycles on the pins",
                       jobs[k].name, moved, jobs[k].pin_cycles_checked));
      env.agent[jobs[k].channel].mission_outputs = 0;
      env.agent[jobs[k].channel].mission_acks = 0;
    end
    env.wait_cycles(4);
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    require(answers[1].split_cycles > 0, "a collected cycle split over two DATA records");
    require(env.jobs_checked == 3, "every self-test job beside moving wrapper outputs checked");
  endtask

  // A long self-test program that stays in RUN for thousands of cycles
  function sgi_program long_program(string prog_name);
    sgi_selftest_prog kap = new(prog_name, RES_CORE_MODE, 8, 1, 16);
    bit        [31:0] stim  [$];
    bit        [31:0] none  [$];
    kap.next_pattern();
    random_words(400, stim);
    repeat (400) none.push_back(0);
    kap.shift(0, stim, none, none);
    kap.check(1);
    kap.prog.end_program();
    kap.prog.pack();
    return kap.prog;
  endfunction

  // Host aborts in PREP, ARMED and RUN
  task automatic test_abort();
    int used[$];
    int states[3] = '{ST_PREP, ST_ARMED, ST_RUN};
    foreach (states[k]) begin
      int     c;
      sgi_job job;
      do c = urand(0, NCH - 1); while (c inside {used});
      used.push_back(c);
      job = self_job($sformatf("abort_%s", state_name(states[k])), c, long_program("long"),
                     RES_CORE_MODE);
      job.expect_cause = CA_HOST_ABORT;
      job.expect_outcome = OC_ABORTED;
      job.abort_state = states[k];
      case (states[k])
        ST_PREP: begin
          env.mem.lat_min = 3000;
          env.mem.lat_max = 3000;
          env.start_job(job);
        end
        ST_ARMED: begin
          env.wr(A_PREP_LEAD, 1000);
          job.start_in = 4000;
          env.arm_timed(job);
        end
        default: env.start_job(job);
      endcase
      env.wait_state(c, states[k], 10000);
      env.abort_job(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      require(job.post_cycle >= 0, $sformatf("%s: posting cycle found from irq_o", job.name));
      sgi_report::check(job.dispatched == (states[k] == ST_RUN), job.name, $sformatf(
                        "dispatched %0b after an abort in %s", job.dispatched, state_name(
                        states[k])));
      env.clear_cause(c);
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
      env.wr(A_PREP_LEAD, 32'h1000);
      env.expect_reg(A_ADMITTED, 0, "ADMITTED after the abort");
    end

    // Reads of the PREP abort can still be returning; let them drain
    env.wait_cycles(4000);
    require(env.jobs_checked == 3, "three aborted self-test jobs checked");
  endtask

  // Self-test beside real jobs on other channels
  task automatic test_beside_real();
    sgi_job           jobs  [$];
    int               self_c = urand(0, NCH - 1);
    sgi_selftest_prog kap = known_answer("beside", RES_BIT_MODE, 32, 1);
    sgi_job           self = self_job("self", self_c, kap.prog, RES_BIT_MODE);
    setup_log();
    env.agent[self_c].mission_acks = 1;
    jobs.push_back(self);
    for (int k = 0; k < 3; k++) begin
      int     c = (self_c + 1 + k * 5) % NCH;
      sgi_job job = new_job($sformatf("real%0d", k), c, short_scan(c, k, $sformatf("real%0d", k), 2),
                            40'h60_0000_0000 + 40'(c) * 40'h10_0000, k);
      // irq_o is left to the self-test job, which has no PRM release to time its posting
      job.cause_en = 0;
      jobs.push_back(job);
    end
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, 200000);
    for (int i = 1; i < jobs.size(); i++) begin
      check_start_timing(jobs[i]);
      sgi_report::check(jobs[i].post_cycle >= 0, jobs[i].name, "no PRM release of the real job");
    end
    require(self.post_cycle >= 0, "self: posting cycle found from irq_o");
    check_model_answer(self, kap);
    env.agent[self_c].mission_acks = 0;
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    require(env.jobs_checked == 4, "self-test and real jobs checked");
  endtask

  // Timed and periodic self-test jobs dispatch at their start times
  task automatic test_timed();
    sgi_job done_jobs[$];
    int     c = urand(0, NCH - 1);
    longint lead = 800;
    longint period = 3000;
    longint first;
    setup_log();
    env.wr(A_PREP_LEAD, 32'(lead));

    // One-shot
    begin
      sgi_selftest_prog kap = known_answer("oneshot", RES_PATTERN_MODE, 16, 1);
      sgi_job           job = self_job("oneshot", c, kap.prog, RES_PATTERN_MODE);
      job.start_in = 2000;
      env.arm_timed(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      require(job.post_cycle >= 0, "oneshot: posting cycle found from irq_o");
      check_model_answer(job, kap);
      sgi_report::check(job.start_stamp == job.start_time, job.name, $sformatf(
                        "START_STAMP %0d, START_TIME %0d", job.start_stamp, job.start_time));
      env.clear_cause(c);
      done_jobs.push_back(job);
    end

    // Periodic, two occurrences
    begin
      sgi_selftest_prog kap = known_answer("periodic", RES_BIT_MODE, 1, 0);
      sgi_job           job = self_job("periodic0", c, kap.prog, RES_BIT_MODE);
      first = timer_now() + 1500;
      job.start_time = 64'(first);
      job.periodic = 1;
      job.period = 32'(period);
      env.arm_timed(job);
      for (int k = 0; k < 2; k++) begin
        env.wait_job(job, 20000);
        env.check_job(job);
        require(job.post_cycle >= 0, $sformatf("%s: posting cycle found from irq_o", job.name));
        check_model_answer(job, kap);
        sgi_report::check(job.start_stamp == 64'(first + k * period), job.name, $sformatf(
                          "START_STAMP %0d, expected %0d", job.start_stamp, first + k * period));
        done_jobs.push_back(job);
        if (k == 0) begin
          sgi_job next = self_job("periodic1", c, kap.prog, RES_BIT_MODE);
          next.base = job.base;
          next.timed = 1;
          env.clear_cause(c);
          next.start_cycle = now_cycle();
          env.arm_job(next);
          job = next;
        end
      end
      env.chan_wr(c, R_CTRL, 0);
      env.clear_cause(c);
    end
    env.check_log(done_jobs, ring_base, ring_log2, 0, 1);
    env.wr(A_PREP_LEAD, 32'h1000);
    require(env.jobs_checked == 3, "timed and periodic self-test jobs checked");
  endtask

  // Self-test with the program CRC check: a match runs, a mismatch stops in VERIFY
  task automatic test_crc();
    sgi_job jobs[$];
    int     c = urand(0, NCH - 1);
    setup_log();
    begin
      sgi_selftest_prog kap = known_answer("crc_match", RES_BIT_MODE, 16, 1);
      sgi_job           job = self_job("crc_match", c, kap.prog, RES_BIT_MODE);
      job.set_crc();
      run_alone(job);
      check_model_answer(job, kap);
      sgi_report::check(job.dispatched, job.name, "matching CRC did not dispatch");
      jobs.push_back(job);
    end
    begin
      sgi_selftest_prog kap = known_answer("crc_flip", RES_CORE_MODE, 1, 0);
      sgi_job           job = self_job("crc_flip", c, kap.prog, RES_CORE_MODE);
      job.set_crc();
      job.prog_crc ^= 32'h1 << urand(0, 31);
      run_alone(job);
      sgi_report::check(!job.dispatched && job.cause() == CA_CRC_ERROR, job.name,
                        "CRC mismatch did not stop the self-test job in VERIFY");
    end
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    require(env.jobs_checked == 2, "both CRC self-test jobs checked");
  endtask

  // Self-test jobs end with causes that need neither the PRM nor the OCC, as any job does
  task automatic test_causes();
    sgi_job logged[$];
    int     c = urand(0, NCH - 1);
    setup_log();

    // Unknown opcode ahead of END, and a PROG_LEN that leaves END out
    for (int k = 0; k < 2; k++) begin
      int               cause = k == 0 ? CA_ILLEGAL_INSTR : CA_LENGTH_ERROR;
      string            job_name = k == 0 ? "illegal" : "length";
      sgi_selftest_prog kap = known_answer(job_name, RES_BIT_MODE, TB_MAX_PORT_W / 2, 1);
      sgi_job           job;
      if (k == 0) begin
        sgi_instr raw = new();
        raw.raw.push_back(32'h1700_0000);
        kap.prog.instrs.insert(kap.prog.instrs.size() - 1, raw);
        kap.prog.pack();
      end
      job = self_job(job_name, c, kap.prog, RES_BIT_MODE);
      if (k == 1) job.prog_len = kap.prog.length_bytes() - 4;
      job.expect_cause = cause;
      sgi_report::info(name, $sformatf("%s on ch%0d", job_name, c));
      run_alone(job);
      check_model_answer(job, kap, cause);
      logged.push_back(job);
    end

    // Start time already past when the job is armed
    begin
      sgi_selftest_prog kap = known_answer("missed", RES_BIT_MODE, 1, 0);
      sgi_job           job = self_job("missed", c, kap.prog, RES_BIT_MODE);
      job.start_time = 64'(timer_now() - 100);
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      env.arm_timed(job);
      env.wait_job(job, 2000);
      env.check_job(job);
      require(job.post_cycle >= 0, "missed: posting cycle found from irq_o");
      sgi_report::check(!job.dispatched, job.name, "a missed self-test job dispatched");
      env.chan_wr(c, R_CTRL, 0);
      env.clear_cause(c);
    end

    // Weight above BUDGET
    begin
      sgi_selftest_prog kap = known_answer("heavy", RES_CORE_MODE, 1, 0);
      sgi_job           job = self_job("heavy", c, kap.prog, RES_CORE_MODE);
      env.wr(A_BUDGET, 10);
      env.budget_shadow = 10;
      job.weight = 11;
      job.expect_cause = CA_WEIGHT_ERROR;
      run_alone(job);
      sgi_report::check(!job.dispatched, job.name, "a self-test job above BUDGET dispatched");
      env.wr(A_BUDGET, 32'hFFF);
      env.budget_shadow = 'hFFF;
    end

    // LOG_CAP below the records of the answer: the rest are counted, not logged
    begin
      sgi_selftest_prog kap = known_answer("capped", RES_BIT_MODE, TB_MAX_PORT_W, 1);
      sgi_job           job = self_job("capped", c, kap.prog, RES_BIT_MODE);
      job.log_cap = 3;
      run_alone(job);
      check_model_answer(job, kap);
      sgi_report::check(job.truncated() && job.cause_reg[CA_LOG_TRUNCATED] &&
                        job.overflow_count == 32'(kap.records.size() - 3), job.name, $sformatf(
                        "TRUNCATED %0b LOG_TRUNCATED %0b OVERFLOW_COUNT %0d, expected %0d of %0d records over a cap of 3",
                        job.truncated(), job.cause_reg[CA_LOG_TRUNCATED], job.overflow_count,
                        kap.records.size() - 3, kap.records.size()));
      logged.push_back(job);
    end
    env.check_log(logged, ring_base, ring_log2, 0, 1);
    require(env.jobs_checked == 5, "every self-test job with a cause checked");
  endtask

  // Core-mode known answer of at least the given number of program lines
  function sgi_selftest_prog long_answer(string prog_name, int lines);
    int cycles = 64;
    forever begin
      sgi_selftest_prog kap = new(prog_name, RES_CORE_MODE, TB_MAX_PORT_W, 1, urand(2, 4));
      bit        [31:0] stim[$];
      bit        [31:0] none[$];
      kap.next_pattern();
      random_words(cycles, stim);
      repeat (cycles) none.push_back(0);
      kap.shift(0, stim, none, none);
      kap.check(1);
      kap.prog.end_program();
      kap.prog.pack();
      if (kap.prog.length_bytes() >= 16 * lines || cycles >= 8192) return kap;
      cycles *= 2;
    end
  endfunction

  function int answer_lines(sgi_job job);
    return (job.prog.base_offset + job.prog_len + 15) / 16;
  endfunction

  // First read beat of a line range returned after a cycle
  function longint first_beat_after(bit [35:0] low, bit [35:0] high, longint from);
    longint first = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle < from || beat.line < low || beat.line > high) continue;
      if (first < 0 || beat.cycle < first) first = beat.cycle;
    end
    return first;
  endfunction

  // Take over what the ring ECC helper still requires
  function void collect_required(sgi_test_ecc ecc);
    foreach (ecc.missing[i]) missing.push_back(ecc.missing[i]);
    ecc.missing.delete();
  endfunction

  // Self-test jobs ended by a program read error and by ring ECC errors, with corrected lines
  // that leave the answer alone, and a log write error posted with the outcome
  task automatic test_fault_causes();
    sgi_test_ecc ecc = new(env, name);
    sgi_job      logged[$];
    int          c = urand(0, NCH - 1);
    bit   [31:0] data;
    if (ram_port == null) begin
      sgi_report::fail(name, "no access to the RAM models");
      return;
    end
    setup_log();

    // DECERR on the first program line stops the job in PREP
    begin
      sgi_selftest_prog kap = known_answer("bus_prep", RES_BIT_MODE, TB_MAX_PORT_W / 2 + 1, 1);
      sgi_job           job = self_job("bus_prep", c, kap.prog, RES_BIT_MODE);
      bit        [35:0] first_line = job.base[39:4];
      env.mem.rd_err_line[first_line] = 2'b11;
      job.expect_cause = CA_BUS_ERROR;
      sgi_report::info(name, $sformatf("bus_prep on ch%0d, DECERR on line %h", c, first_line));
      run_alone(job);
      sgi_report::check(!job.dispatched, job.name, "dispatched after a DECERR in the first fill");
      env.mem.rd_err_line.delete();
      env.wait_cycles(200);
    end

    // SLVERR on the last quarter of a long program, read in RUN
    begin
      sgi_selftest_prog kap = long_answer("bus_run", 4 * TB_RING_LINES);
      sgi_job           job = self_job("bus_run", c, kap.prog, RES_CORE_MODE);
      bit        [35:0] first_line = job.base[39:4];
      bit        [35:0] last_line = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
      bit        [35:0] error_line = first_line + (last_line - first_line) * 3 / 4;
      longint           error_beat;
      require(error_line - first_line >= 2 * TB_RING_LINES,
              "bus_run: error line beyond the first fill");
      for (bit [35:0] line = error_line; line <= last_line; line++) begin
        env.mem.rd_err_line[line] = 2'b10;
      end
      job.expect_cause = CA_BUS_ERROR;
      sgi_report::info(name, $sformatf("bus_run on ch%0d, %0d lines, SLVERR from line %0d on", c,
                                       last_line - first_line + 1, error_line - first_line));
      run_alone(job, 400000);
      error_beat = first_beat_after(error_line, last_line, job.start_cycle);
      require(job.dispatched && error_beat > job.dispatch_cycle,
              "bus_run: SLVERR beat returned while the self-test job ran");
      sgi_report::check(job.post_cycle < 0 || job.post_cycle > error_beat, job.name, $sformatf(
                        "outcome posted in cycle %0d, before the SLVERR beat in %0d",
                        job.post_cycle, error_beat));
      env.wait_cycles(400);
      env.mem.rd_err_line.delete();
    end

    // One injected position: corrected, counted, and the known answer unchanged
    begin
      sgi_selftest_prog kap = known_answer("ecc_inject_one", RES_BIT_MODE, TB_MAX_PORT_W, 1);
      sgi_job           job = self_job("ecc_inject_one", c, kap.prog, RES_BIT_MODE);
      int               codeword = urand(0, 1);
      int               position = urand(0, 71);
      sgi_ecc_flip      flip;
      sgi_ecc_flip      taken[$];
      ecc.clear_counters();
      env.wr(A_ECC_INJECT, ecc.inject_value(c, codeword, position));
      job.expect_corrected = 1;
      sgi_report::info(name, $sformatf("ecc_inject_one: codeword %0d position %0d", codeword,
                                       position));
      fork
        ecc.watch_first_write(c);
      join_none
      run_alone(job);
      check_model_answer(job, kap);
      sgi_report::check(job.verdict() == VD_FAIL, job.name, "known failures did not fail");
      ecc.expect_disarmed("ecc_inject_one");
      flip = ecc.injected(c, codeword, '{position});
      flip.read_cycle = 0;
      taken.push_back(flip);
      ecc.check_counters(taken, "ecc_inject_one");
      logged.push_back(job);
    end

    // Single-bit errors in lines read in RUN: corrected, the signature still matches
    begin
      sgi_selftest_prog kap = long_answer("ecc_single", 3 * TB_RING_LINES);
      sgi_job           job = self_job("ecc_single", c, kap.prog, RES_CORE_MODE);
      int               lines = answer_lines(job);
      ecc.clear_counters();
      begin
        int first = urand(TB_RING_LINES + 2, lines - 4);
        void'(ecc.plan_single(c, first, 0, 0));
        void'(ecc.plan_single(c, urand(first + 1, lines - 2), 1, 1));
      end
      foreach (ecc.flips[i]) begin
        sgi_report::info(name, {"ecc_single: planned ", ecc.flips[i].describe()});
      end
      job.expect_corrected = 1;
      run_alone(job, 400000);
      check_model_answer(job, kap);
      sgi_report::check(job.verdict() == VD_PASS, job.name, "signature of the answer did not pass");
      ecc.require_read(ecc.flips);
      foreach (ecc.flips[i]) begin
        require(ecc.flips[i].read_cycle > job.dispatch_cycle,
                "ecc_single: corrected line read in RUN");
      end
      ecc.check_counters(ecc.flips, "ecc_single");
      ecc.drop_plans();
    end

    // Two flipped bits of a line read in RUN abort the job
    begin
      sgi_selftest_prog kap = long_answer("ecc_double", 3 * TB_RING_LINES);
      sgi_job           job = self_job("ecc_double", c, kap.prog, RES_CORE_MODE);
      int               lines = answer_lines(job);
      sgi_ecc_flip      flip;
      ecc.clear_counters();
      flip = ecc.plan_double(c, urand(TB_RING_LINES + 2, lines - 2), urand(0, 1));
      sgi_report::info(name, {"ecc_double: planned ", flip.describe()});
      require(flip.uncorrectable(), "ecc_double: two flips make an uncorrectable codeword");
      job.expect_cause = CA_ECC_ERROR;
      run_alone(job, 400000);
      ecc.require_read(ecc.flips);
      require(job.dispatched && flip.read_cycle > job.dispatch_cycle,
              "ecc_double: line read in RUN");
      sgi_report::check(job.post_cycle < 0 || job.post_cycle > flip.read_cycle, job.name,
                        $sformatf("outcome posted in cycle %0d, before the line's read in %0d",
                                  job.post_cycle, flip.read_cycle));
      ecc.check_counters(ecc.flips, "ecc_double");
      ecc.drop_plans();
    end

    // Two injected positions stop the job in PREP
    begin
      sgi_selftest_prog kap = known_answer("ecc_inject_two", RES_PATTERN_MODE, TB_MAX_PORT_W, 1);
      sgi_job           job = self_job("ecc_inject_two", c, kap.prog, RES_PATTERN_MODE);
      int               codeword = urand(0, 1);
      int               first = urand(0, 71);
      int               second = urand(0, 70);
      sgi_ecc_flip      flip;
      sgi_ecc_flip      taken[$];
      if (second >= first) second++;

      // Fix the read latency so that the bursts of the first fill return in order
      env.mem.lat_min = 40;
      env.mem.lat_max = 40;
      ecc.clear_counters();
      env.wr(A_ECC_INJECT, ecc.inject_value(c, codeword, first, second));
      job.expect_cause = CA_ECC_ERROR;
      sgi_report::info(name, $sformatf("ecc_inject_two: codeword %0d positions %0d and %0d",
                                       codeword, first, second));
      fork
        ecc.watch_first_write(c);
      join_none
      run_alone(job);
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
      ecc.expect_disarmed("ecc_inject_two");
      flip = ecc.injected(c, codeword, '{first, second});

      // Bursts can return out of order, so the flipped line may be taken after the dispatch
      if (ecc.first_line_written == 0) begin
        sgi_report::check(!job.dispatched, job.name, "dispatched with an uncorrectable first line");
      end else begin
        result($sformatf("ecc_inject_two: ring line %0d flipped, dispatched %0b",
                         ecc.first_line_written, job.dispatched));
      end
      flip.read_cycle = 0;
      taken.push_back(flip);
      ecc.check_counters(taken, "ecc_inject_two");
    end
    collect_required(ecc);
    env.check_log(logged, ring_base, ring_log2, 0, 1);

    // SLVERR on the first log burst: the job ends as usual and posts LOG_ERROR
    begin
      sgi_selftest_prog kap = known_answer("log_error", RES_BIT_MODE, TB_MAX_PORT_W, 1);
      sgi_job           job = self_job("log_error", c, kap.prog, RES_BIT_MODE);
      sgi_job           lost[$];
      bit        [31:0] wptr_before;
      bit        [31:0] wptr;
      require(kap.records.size() > 0, "log_error: the answer has records");
      env.read(A_LOG_WPTR, wptr_before);
      env.mem.wr_err_burst[env.mem.aw_count] = 2'b10;
      job.allow_extra[CA_LOG_ERROR] = 1;
      run_alone(job);
      check_model_answer(job, kap, CA_DONE, 1);
      sgi_report::check(job.verdict() == VD_FAIL, job.name, "known failures did not fail");
      env.read(A_LOG_STATUS, data);
      env.read(A_LOG_WPTR, wptr);
      sgi_report::check(data[0] == 1, job.name, "LOG_STATUS.ERROR not set after SLVERR");
      sgi_report::check(job.cause_reg[CA_LOG_ERROR] == 1 && job.cause_reg[CA_LOG_TRUNCATED] == 1 &&
                        job.truncated(), job.name, $sformatf(
                        "CAUSE %h TRUNCATED %0b, expected LOG_ERROR and LOG_TRUNCATED after lost records",
                        job.cause_reg, job.truncated()));
      sgi_report::check(int'(wptr - wptr_before) + int'(job.overflow_count) == kap.records.size(),
                        job.name, $sformatf(
                        "%0d records logged and OVERFLOW_COUNT %0d, the answer has %0d",
                        wptr - wptr_before, job.overflow_count, kap.records.size()));
      lost.push_back(job);
      env.check_log(lost, ring_base, ring_log2, wptr_before, 1);
      result($sformatf("log_error: %0d records, %0d logged before the error, %0d counted lost",
                       kap.records.size(), wptr - wptr_before, job.overflow_count));

      // Restart the log once the writes are in
      while (env.mem.outstanding_writes() != 0) env.wait_cycles(1);
      env.wait_cycles(300);
      env.wr(A_LOG_STATUS, 1);
      env.expect_reg(A_LOG_STATUS, 0, "LOG_STATUS after W1C with no write outstanding");
    end
    require(env.jobs_checked == 7, "every self-test job with a fault checked");
  endtask

  // Generated programs of every kind run by loopback
  task automatic test_random();
    sgi_job jobs[$];
    ring_log2 = 14;
    setup_log();
    for (int round = 0; round < 3; round++) begin
      sgi_job round_jobs[$];
      int     first = urand(0, NCH - 1);
      for (int i = 0; i < 3 && i < NCH; i++) begin
        int         c = (first + i * (NCH > 5 ? 5 : 1)) % NCH;
        sgi_gen_cfg cfg = random_cfg(urand(0, 2));
        sgi_job     job;
        cfg.random_steps = 1;
        cfg.fill_stim = 1;
        cfg.num_patterns = urand(2, 4);
        cfg.serial_scan = chance(25);
        cfg.poll_pct = 30;
        cfg.collect_pct = 30;
        cfg.mask_pct = urand(0, 40);
        job = self_job($sformatf("r%0d_ch%0d", round, c), c, scan_program(
                       c, cfg, $sformatf("self%0d_%0d", round, c)), cfg.mode);
        job.crc_en = chance(30);
        if (job.crc_en) job.set_crc();
        round_jobs.push_back(job);
      end
      // Only the first job's irq_o times its posting; the others are checked without END_STAMP
      for (int i = 1; i < round_jobs.size(); i++) round_jobs[i].cause_en = 0;
      foreach (round_jobs[i]) env.start_job(round_jobs[i]);
      finish_jobs(round_jobs, 400000);
      foreach (round_jobs[i]) begin
        env.clear_cause(round_jobs[i].channel);
        jobs.push_back(round_jobs[i]);
      end
    end
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    begin
      int compared = 0;
      foreach (jobs[i]) if (jobs[i].data_cycles_checked > 0) compared++;
      result($sformatf("WSI and WPI compared with the schedule in %0d of %0d jobs, the others waited or held",
                       compared, jobs.size()));
    end
    require(env.jobs_checked == jobs.size(), "every generated self-test job checked");
  endtask
endclass
