// Program CRC check

class sgi_test_crc extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "crc_match": test_crc_match();
      "crc_flip": test_crc_flip();
      "crc_changed": test_crc_changed();
      "crc_end_early": test_crc_end_early();
      "crc_exits": test_crc_exits();
      "crc_collision": test_crc_collision();
      "crc_periodic": test_crc_periodic();
      "crc_random": test_crc_random();
      "crc_pass_bound": test_crc_pass_bound();
      "crc_same_cycle": test_crc_same_cycle();
      "crc_timed_entry": test_crc_timed_entry();
      default: super.body();
    endcase
  endtask

  // Checked job of a short scan program at a random offset in its first line
  function sgi_job crc_job(string job_name, int c, bit [39:0] base, int patterns = 1);
    int         mode = urand(0, 2);
    sgi_gen_cfg cfg = random_cfg(mode);
    sgi_program prog;
    sgi_job     job;
    cfg.num_patterns = patterns;
    cfg.divide = urand(2, 4);
    cfg.atspeed_pct = 0;
    cfg.wbr_access = 0;
    prog = scan_program(c, cfg, job_name);
    prog.base_offset = 4 * urand(0, 3);
    prog.pack();
    job = new_job(job_name, c, prog, base, mode);
    job.set_crc();
    job.cause_en = ALL_CAUSES;
    return job;
  endfunction

  // Distinct program lines read between two cycles
  function int lines_read(sgi_job job, longint from, longint to);
    bit [35:0] first = job.base[39:4];
    bit [35:0] last = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    bit        seen[bit [35:0]];
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle < from || beat.cycle > to) continue;
      if (beat.line >= first && beat.line <= last) seen[beat.line] = 1;
    end
    return seen.size();
  endfunction

  // Last program beat before a cycle
  function longint last_beat_before(sgi_job job, longint to);
    bit [35:0] first = job.base[39:4];
    bit [35:0] last = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    longint    found = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle > to || beat.line < first || beat.line > last) continue;
      if (beat.cycle > found) found = beat.cycle;
    end
    return found;
  endfunction

  // First read request of the program after a cycle
  function longint first_ar_after(sgi_job job, longint from);
    bit [39:0] last = job.base + 40'(job.prog_len) - 1;
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle >= from && ar.addr <= last && ar.addr + 40'(16 * (ar.len + 1)) > job.base) begin
        return ar.cycle;
      end
    end
    return -1;
  endfunction

  // A job that passed: the whole program was read before the PRM request, and read again
  function void check_pass_then_run(sgi_job job);
    longint q = quiesce_rise(job.channel, job.start_cycle);
    int     lines = (job.prog.base_offset + job.prog_len + 15) / 16;
    require(q >= 0, $sformatf("%s: a quiesce request after the pass", job.name));
    if (q < 0) return;
    sgi_report::check(lines_read(job, job.start_cycle, q) == lines, job.name, $sformatf(
                      "%0d of %0d program lines read before the quiesce request",
                      lines_read(job, job.start_cycle, q), lines));
    sgi_report::check(lines_read(job, q, env.last_cycle()) == lines, job.name, $sformatf(
                      "%0d of %0d program lines read again by the run",
                      lines_read(job, q, env.last_cycle()), lines));
  endfunction

  // A job that ended in VERIFY: posted after the last line of its pass arrived
  function void check_pass_failed(sgi_job job);
    longint beat = last_beat_before(job, env.last_cycle());
    require(job.post_cycle >= 0, $sformatf("%s: posting cycle from irq_o", job.name));
    sgi_report::check(!job.dispatched, job.name, "dispatched after a failed pass");
    if (job.post_cycle >= 0) begin
      sgi_report::check(beat >= 0 && job.post_cycle > beat, job.name, $sformatf(
                        "CRC_ERROR posted in cycle %0d, last program beat in cycle %0d",
                        job.post_cycle, beat));
    end
  endfunction

  // Flip one bit of a word of the image
  function void flip_bit(sgi_job job, int word_index);
    int position = urand(0, 31);
    job.prog.words[word_index][position] = ~job.prog.words[word_index][position];
    sgi_report::info(name, $sformatf(
                     "%s: bit %0d of word %0d of %0d flipped (line %0d of %0d, offset %0d)",
                     job.name, position, word_index, job.prog.words.size(),
                     job.prog.line_of_word(word_index), job.prog.num_lines(),
                     job.prog.base_offset));
  endfunction

  // Match, then the run: STATE shows VERIFY while the pass waits for slow reads
  task automatic test_crc_match();
    sgi_job jobs[$];
    int     seen_verify = 0;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    for (int k = 0; k < 6; k++) begin
      int     c = urand(0, NCH - 1);
      sgi_job    job = crc_job($sformatf("match%0d", k), c, 40'h20_0000_0000 + 40'(k) * 40'h10_0000,
                               urand(1, 3));
      int        state;
      bit [31:0] status;
      env.start_job(job);
      sgi_report::info(name, $sformatf("%s: ch%0d started in cycle %0d, %0d words from offset %0d",
                                       job.name, c, job.start_cycle, job.prog.words.size(),
                                       job.prog.base_offset));
      env.chan_rd(c, R_STATUS, status);
      state = int'(status[2:0]);
      if (state == ST_VERIFY) begin
        seen_verify++;
        sgi_report::check(status[16:4] == 0, job.name, $sformatf(
                          "STATUS %h in VERIFY, outcome, verdict, cause and TRUNCATED not cleared",
                          status));
      end
      sgi_report::check(state inside {ST_VERIFY, ST_WAIT, ST_PREP}, job.name, $sformatf(
                        "STATE %s right after START", state_name(state)));
      env.wait_job(job, 50000);
      env.check_job(job);
      check_start_timing(job);
      check_pass_then_run(job);
      sgi_report::check(first_ar_after(job, job.start_cycle) > job.start_cycle, job.name,
                        "no program read after the START write");
      jobs.push_back(job);
    end
    require(seen_verify > 0, "STATE VERIFY read during a pass");
    result($sformatf("%0d checked jobs passed and ran, STATE VERIFY read in %0d", jobs.size(),
                     seen_verify));
  endtask

  // One flipped bit in the first, a middle or the last line
  task automatic test_crc_flip();
    int places[3] = '{0, 0, 0};
    for (int k = 0; k < 9; k++) begin
      int        c = urand(0, NCH - 1);
      sgi_job    job = crc_job($sformatf("flip%0d", k), c, 40'h30_0000_0000 + 40'(k) * 40'h10_0000,
                               urand(1, 3));
      int        place = k % 3;
      int        nwords = job.prog.words.size();
      int        index;
      bit [31:0] crc_before;
      bit [31:0] pc_before;
      bit [31:0] pc_after;
      longint    q;
      if (place == 0) index = urand(0, (16 - job.prog.base_offset) / 4 - 1);
      else if (place == 2) index = nwords - 1 - urand(0, ((job.prog.base_offset + 4 * nwords - 4) % 16) / 4);
      else index = urand(0, nwords - 1);
      if (index >= nwords) index = nwords - 1;
      flip_bit(job, index);
      job.cause_en = tb_cause_vec_t'(1 << CA_CRC_ERROR);
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      env.chan_rd(c, R_PC, pc_before);
      env.start_job(job);
      env.wait_job(job, 50000);
      env.check_job(job);
      check_pass_failed(job);
      q = quiesce_rise(c, job.start_cycle);
      sgi_report::check(q < 0, job.name, "quiesce request after a failed pass");
      sgi_report::check(job.crc_result != job.prog_crc, job.name,
                        "CRC_RESULT equals PROG_CRC after one flipped bit");
      env.chan_rd(c, R_PC, pc_after);
      sgi_report::check(pc_after == pc_before, job.name, $sformatf(
                        "PC %h after a failed pass, expected %h kept", pc_after, pc_before));
      env.clear_cause(c);
      places[place]++;
    end
    result($sformatf("CRC_ERROR from a bit flipped in the first line %0d, middle %0d, last line %0d times",
                     places[0], places[1], places[2]));
  endtask

  // Program changed in memory between the pass and the run of a timed job
  task automatic test_crc_changed();
    int        c = urand(0, NCH - 1);
    sgi_job    job = crc_job("changed", c, 40'h40_0000_0000, 3);
    bit [31:0] changed[$];
    bit [31:0] data;
    longint    lead = 600;
    longint    verify_lead = 4000;
    longint    matched = -1;
    longint    wait_cycle;
    int        state;
    sgi_job_prediction trial;
    env.mem.lat_min = 40;
    env.mem.lat_max = 120;
    env.wr(A_PREP_LEAD, 32'(lead));

    // Find a word whose change still decodes to END, so the run reaches its CRC check
    for (int attempt = 0; attempt < 200 && matched < 0; attempt++) begin
      int index = urand(0, job.prog.words.size() - 2);
      int flip = urand(0, 31);
      changed = job.prog.words;
      changed[index][flip] ^= 1'b1;
      trial = sgi_ref_model::predict(changed, job.prog_len, job.prog.base_offset, c, job.mode,
                                     env.agent[c].wrapper.clone(), 1, job.prog_crc);
      if (trial.cause == CA_CRC_ERROR) matched = index;
    end
    require(matched >= 0, "a changed word that still decodes to END");
    if (matched < 0) return;
    job.run_words = changed;
    job.verify_lead = 32'(verify_lead);
    job.start_in = 6000;
    job.cause_en = ALL_CAUSES;
    env.arm_timed(job);
    wait_cycle = env.cycle_of(longint'(job.start_time) - lead);

    // Wait for the pass to match, then change the program while the job stays in VERIFY
    for (int polls = 0; polls < 2000; polls++) begin
      env.chan_rd(c, R_CRC_RESULT, data);
      if (data == job.prog_crc) break;
      env.wait_cycles(4);
    end
    env.chan_state(c, state);
    sgi_report::check(data == job.prog_crc, name, $sformatf(
                      "CRC_RESULT %h, expected %h after the pass", data, job.prog_crc));
    sgi_report::check(state == ST_VERIFY && now_cycle() < wait_cycle - 20, name, $sformatf(
                      "STATE %s in cycle %0d after the match, WAIT due in cycle %0d",
                      state_name(state), now_cycle(), wait_cycle));
    env.mem.write_words(job.base, changed);
    sgi_report::info(name, $sformatf("word %0d changed in memory in cycle %0d", matched,
                                     now_cycle()));
    env.wait_cycles(50);
    env.chan_state(c, state);
    sgi_report::check(state == ST_VERIFY, name, $sformatf("STATE %s during the timed stay",
                                                          state_name(state)));

    // CRC_ERROR at END, no verdict
    env.wait_job(job, 30000);
    env.check_job(job);
    sgi_report::check(quiesce_rise(c, job.start_cycle) > wait_cycle, name, $sformatf(
                      "quiesce request in cycle %0d, WAIT due in cycle %0d",
                      quiesce_rise(c, job.start_cycle), wait_cycle));
    sgi_report::check(first_ar_after(job, job.start_cycle) >=
                          env.cycle_of(longint'(job.start_time) - lead - verify_lead), name,
                      "program read before the timed VERIFY entry");
    sgi_report::check(job.verdict() == VD_NONE && job.cause() == CA_CRC_ERROR, name,
                      "changed program gave a verdict");
    result($sformatf("word %0d changed between the pass and the run", matched));
  endtask

  // END before the last word of a checked program
  task automatic test_crc_end_early();
    for (int k = 0; k < 3; k++) begin
      int     c = urand(0, NCH - 1);
      sgi_job job = crc_job($sformatf("end_early%0d", k), c, 40'h50_0000_0000 + 40'(k) * 40'h10_0000);
      repeat (urand(1, 5)) job.prog.words.push_back(32'h1400_0000 | 32'(urand(1, 100)));
      job.prog_len = job.prog.length_bytes();
      job.set_crc();
      env.start_job(job);
      env.wait_job(job, 50000);
      env.check_job(job);
      sgi_report::check(job.cause() == CA_LENGTH_ERROR, job.name, $sformatf(
                        "STATUS.CAUSE %s, expected LENGTH_ERROR", cause_name(job.cause())));
      check_pass_then_run(job);
    end
    check_empty_program();
  endtask

  // PROG_LEN zero: the result 0 is known within 4 cycles of the entry
  task automatic check_empty_program();
    for (int c = 0; c < NCH; c++) env.clear_cause(c);
    for (int k = 0; k < 2; k++) begin
      int     c = urand(0, NCH - 1);
      sgi_job job = crc_job($sformatf("empty%0d", k), c, 40'h58_0000_0000 + 40'(k) * 40'h10_0000);
      job.prog_len = 0;
      job.set_crc();
      if (k == 1) job.prog_crc = 32'(urand(1, 'hFFFF));
      job.cause_en = k == 1 ? tb_cause_vec_t'(1 << CA_CRC_ERROR) : tb_cause_vec_t'(1 << CA_LENGTH_ERROR);
      env.start_job(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      sgi_report::check(job.crc_result == 0, job.name, $sformatf(
                        "CRC_RESULT %h of an empty program", job.crc_result));
      if (k == 1) begin
        require(job.post_cycle >= 0, $sformatf("%s: posting cycle from irq_o", job.name));
        sgi_report::check(job.post_cycle >= 0 && job.post_cycle <= job.start_cycle + 6, job.name,
                          $sformatf("CRC_ERROR of an empty program posted in cycle %0d, VERIFY entered in cycle %0d",
                                    job.post_cycle, job.start_cycle + 1));
      end
      env.clear_cause(c);
    end
  endtask

  // ABORT, a read error and START_MISSED in VERIFY
  task automatic test_crc_exits();
    int c = urand(0, NCH - 1);
    env.wr(A_PREP_LEAD, 200);

    // ABORT while the pass waits for slow reads
    begin
      sgi_job    job = crc_job("abort", c, 40'h60_0000_0000, 2);
      bit [31:0] crc_before;
      int        state;
      env.mem.lat_min = 1500;
      env.mem.lat_max = 1600;
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      job.expect_cause = CA_HOST_ABORT;
      job.pass_result = 0;
      env.start_job(job);
      env.wait_cycles(100);
      env.chan_state(c, state);
      sgi_report::check(state == ST_VERIFY, job.name, $sformatf("STATE %s during the pass",
                                                                state_name(state)));
      env.expect_reg(A_ADMITTED, 0, "ADMITTED with one job in VERIFY");
      env.abort_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      sgi_report::check(job.end_stamp == 64'(env.timer_of(job.abort_cycle)), job.name, $sformatf(
                        "abort in VERIFY posted at timer %0d, expected %0d", job.end_stamp,
                        env.timer_of(job.abort_cycle)));
      sgi_report::check(job.crc_result == crc_before, job.name, $sformatf(
                        "CRC_RESULT %h after an aborted pass, expected %h kept", job.crc_result,
                        crc_before));
      env.wait_cycles(2000);
    end

    // SLVERR on a line of the pass
    begin
      sgi_job    job = crc_job("read_error", c, 40'h61_0000_0000, 2);
      bit [31:0] crc_before;
      bit [35:0] first = job.base[39:4];
      int        lines = (job.prog.base_offset + job.prog_len + 15) / 16;
      env.mem.lat_min = 40;
      env.mem.lat_max = 120;
      env.mem.rd_err_line[first+36'(urand(0, lines - 1))] = 2'b10;
      job.expect_cause = CA_BUS_ERROR;
      job.pass_result = 0;
      job.cause_en = tb_cause_vec_t'(1 << CA_BUS_ERROR);
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      env.start_job(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      sgi_report::check(job.crc_result == crc_before, job.name, $sformatf(
                        "CRC_RESULT %h after a read error, expected %h kept", job.crc_result,
                        crc_before));
      sgi_report::check(quiesce_rise(c, job.start_cycle) < 0, job.name,
                        "quiesce request after a read error in VERIFY");
      env.mem.rd_err_line.delete();
      env.wait_cycles(500);
    end

    // A timed pass that matches after the WAIT time enters WAIT at once and keeps its start
    begin
      sgi_job job = crc_job("late_match", c, 40'h63_0000_0000, 2);
      longint prep_lead = 1500;
      longint due;
      longint q;
      env.mem.lat_min = 150;
      env.mem.lat_max = 250;
      env.wr(A_PREP_LEAD, 32'(prep_lead));
      job.verify_lead = 10;
      job.start_in = 2000;
      env.arm_timed(job);
      env.wait_job(job, 30000);
      env.check_job(job);
      check_start_timing(job);
      check_pass_then_run(job);
      due = env.cycle_of(longint'(job.start_time) - prep_lead);
      q = quiesce_rise(c, job.start_cycle);
      sgi_report::check(job.start_stamp == job.start_time, job.name, $sformatf(
                        "START_STAMP %0d, expected START_TIME %0d", job.start_stamp,
                        job.start_time));
      sgi_report::check(q > due, job.name, $sformatf(
                        "quiesce request in cycle %0d, not after the WAIT time %0d of a short lead",
                        q, due));
      if (q > due && job.cause() == CA_DONE) env.coverage.cg_crc.sample(9);
      env.wr(A_PREP_LEAD, 200);
    end

    // START_TIME reached before the pass ends
    begin
      sgi_job    job = crc_job("missed", c, 40'h62_0000_0000, 3);
      bit [31:0] crc_before;
      env.mem.lat_min = 900;
      env.mem.lat_max = 1000;
      job.verify_lead = 100;
      job.start_in = 400;
      job.expect_cause = CA_START_MISSED;
      job.pass_result = 0;
      env.chan_rd(c, R_CRC_RESULT, crc_before);
      env.arm_timed(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      sgi_report::check(job.crc_result == crc_before, job.name, $sformatf(
                        "CRC_RESULT %h after START_MISSED, expected %h kept", job.crc_result,
                        crc_before));
      sgi_report::check(job.end_stamp == job.start_time, job.name, $sformatf(
                        "START_MISSED in VERIFY posted at timer %0d, expected START_TIME %0d",
                        job.end_stamp, job.start_time));
      sgi_report::check(quiesce_rise(c, job.start_cycle) < 0, job.name,
                        "quiesce request after START_MISSED in VERIFY");
      sgi_report::check(first_ar_after(job, job.start_cycle) >=
                            env.cycle_of(longint'(job.start_time) - 300), job.name,
                        "program read before the timed VERIFY entry");
    end
  endtask

  // ABORT in the cycle in which the start time is reached: HOST_ABORT wins
  task automatic test_crc_collision();
    int c = urand(0, NCH - 1);
    env.wr(A_PREP_LEAD, 200);
    env.mem.lat_min = 1500;
    env.mem.lat_max = 1600;
    for (int k = 0; k < 3; k++) begin
      sgi_job    job = crc_job($sformatf("collide%0d", k), c, 40'h70_0000_0000 + 40'(k) * 40'h10_0000,
                               2);
      longint    target;
      longint    last;
      longint    issued;
      bit [31:0] data;
      job.verify_lead = 300;
      job.start_in = 600;
      job.expect_cause = CA_HOST_ABORT;
      job.pass_result = 0;
      env.arm_timed(job);

      // Measure a transfer, then place the write's last cycle on the START_TIME cycle
      issued = now_cycle();
      env.read_at(A_ID, data, last);
      target = env.cycle_of(longint'(job.start_time)) + k - 1 - (last - issued);
      env.wait_until_cycle(target);
      env.write(chan_addr(c, R_CTRL), CTRL_ABORT, 0, last);
      job.abort_cycle = last;
      env.agent[c].relaxed = 1;
      sgi_report::info(name, $sformatf("%s: ABORT in cycle %0d, START_TIME in cycle %0d", job.name,
                                       last, env.cycle_of(longint'(job.start_time))));
      if (last > env.cycle_of(longint'(job.start_time))) begin
        job.expect_cause = CA_START_MISSED;
      end
      env.wait_job(job, 5000);
      env.check_job(job);
      if (last == env.cycle_of(longint'(job.start_time))) begin
        env.coverage.sample_crc_pair(0);
      end
      env.wait_cycles(3500);
    end
  endtask

  // Cycles from the START write to the posting of a failed pass, from irq_o
  task automatic failed_pass_delay(sgi_job job, output longint delay);
    env.clear_cause(job.channel);
    env.start_job(job);
    env.wait_job(job, 20000);
    env.check_job(job);
    delay = job.post_cycle >= 0 ? job.post_cycle - job.start_cycle : -1;
    env.clear_cause(job.channel);
  endtask

  // APB write whose last cycle is a given cycle; returns that last cycle
  task automatic write_ending_at(bit [12:0] addr, bit [31:0] data, longint cycle,
                                 output longint last);
    longint    issued = now_cycle();
    bit [31:0] scratch;
    env.read_at(A_ID, scratch, last);
    env.wait_until_cycle(cycle - (last - issued));
    env.write(addr, data, 0, last);
  endtask

  // Exits of VERIFY in the cycle of the pass's result or of its CRC_ERROR posting. With fixed
  // read timing a pass takes the same time each run, so it is timed once with a wrong PROG_CRC.
  task automatic test_crc_same_cycle();
    int         c = urand(0, NCH - 1);
    sgi_job     probe = crc_job("probe0", c, 40'hB0_0000_0000, 2);
    longint     prep_lead = 20;
    longint     delay;
    longint     again;
    bit  [31:0] good_crc = probe.prog_crc;
    bit  [31:0] bad_crc = probe.prog_crc ^ 32'h0000_0001;
    longint     timed_delay;
    env.mem.lat_min = 200;
    env.mem.lat_max = 200;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.mem.interleave_pct = 0;
    env.wr(A_PREP_LEAD, 32'(prep_lead));

    // Pass time, twice
    probe.prog_crc = bad_crc;
    probe.cause_en = tb_cause_vec_t'(1 << CA_CRC_ERROR);
    failed_pass_delay(probe, delay);
    probe = new_job("probe1", c, probe.prog, probe.base, probe.mode);
    probe.crc_en = 1;
    probe.prog_crc = bad_crc;
    probe.cause_en = tb_cause_vec_t'(1 << CA_CRC_ERROR);
    failed_pass_delay(probe, again);
    sgi_report::info(name, $sformatf("failed pass posted %0d and %0d cycles after the START write",
                                     delay, again));
    require(delay > prep_lead + 8 && delay == again, "a pass time that repeats");
    if (delay <= prep_lead + 8 || delay != again) return;

    // Timed pass: cycles from the cycle of the entry rule to the posting
    probe = new_job("probe2", c, probe.prog, probe.base, probe.mode);
    probe.crc_en = 1;
    probe.prog_crc = bad_crc;
    probe.cause_en = tb_cause_vec_t'(1 << CA_CRC_ERROR);
    probe.verify_lead = 32'(2 * delay);
    probe.start_in = int'(3 * delay);
    env.clear_cause(c);
    env.arm_timed(probe);
    env.wait_job(probe, 20000);
    env.check_job(probe);
    timed_delay = probe.post_cycle - env.cycle_of(longint'(probe.start_time) - prep_lead -
                                                  2 * delay);
    env.clear_cause(c);
    sgi_report::info(name, $sformatf("timed failed pass posted %0d cycles after its entry rule held",
                                     timed_delay));
    require(probe.post_cycle >= 0, "a timed pass time");
    if (probe.post_cycle < 0) return;

    // The four pairs: 0 ABORT and CRC_ERROR posting, 1 START_MISSED and CRC_ERROR posting,
    // 2 ABORT and a match, 3 START_MISSED and a match. Pairs 4 and 5 repeat 0 and 1 with the
    // exit a cycle late, so CRC_ERROR must win there, which shows that the pairs met.
    for (int pair = 0; pair < 6; pair++) begin
      bit     timed = pair inside {1, 3, 5};
      bit     match = pair inside {2, 3};
      bit     late = pair >= 4;
      // Cycles from the VERIFY entry to the event: the result, or the posting a cycle later
      longint offset = (timed ? timed_delay : delay - 1) - (match ? 1 : 0) + (late ? 1 : 0);
      sgi_job job = new_job($sformatf("pair%0d", pair), c, probe.prog, probe.base, probe.mode);
      longint last;
      job.crc_en = 1;
      job.prog_crc = match ? good_crc : bad_crc;
      job.cause_en = tb_cause_vec_t'(1 << CA_HOST_ABORT) | tb_cause_vec_t'(1 << CA_START_MISSED) | tb_cause_vec_t'(1 << CA_CRC_ERROR);
      job.pass_result = late;
      if (timed) begin
        longint entry;
        job.verify_lead = 32'(offset - prep_lead);
        job.start_in = int'(offset) + 200;
        job.expect_cause = late ? CA_CRC_ERROR : CA_START_MISSED;
        env.arm_timed(job);
        entry = env.cycle_of(longint'(job.start_time) - offset);
        sgi_report::info(name, $sformatf("%s: VERIFY from cycle %0d, START_TIME in cycle %0d",
                                         job.name, entry, entry + offset));
      end else begin
        job.expect_cause = late ? CA_CRC_ERROR : CA_HOST_ABORT;
        env.start_job(job);
        write_ending_at(chan_addr(c, R_CTRL), CTRL_ABORT, job.start_cycle + 1 + offset, last);
        job.abort_cycle = last;
        sgi_report::info(name, $sformatf("%s: VERIFY from cycle %0d, ABORT in cycle %0d",
                                         job.name, job.start_cycle + 1,
                                         last));
        require(last == job.start_cycle + 1 + offset, $sformatf("%s: ABORT placed", job.name));
      end
      env.wait_job(job, 20000);
      env.check_job(job);
      begin
        longint entry = timed ? env.cycle_of(longint'(job.start_time) - offset) :
            job.start_cycle + 1;
        longint lag = first_ar_after(job, job.start_cycle) - entry;
        sgi_report::info(name, $sformatf("%s: first read %0d cycles after the VERIFY entry",
                                         job.name, lag));
      end
      sgi_report::check(quiesce_rise(c, job.start_cycle) < 0, job.name,
                        "quiesce request after an exit that met the pass's end");
      if (timed) begin
        sgi_report::check(job.end_stamp == job.start_time - (late ? 1 : 0), job.name, $sformatf(
                          "END_STAMP %0d, expected %0d", job.end_stamp,
                          job.start_time - (late ? 1 : 0)));
      end else begin
        sgi_report::check(job.end_stamp == 64'(env.timer_of(job.abort_cycle - (late ? 1 : 0))),
                          job.name, $sformatf("END_STAMP %0d, expected %0d", job.end_stamp,
                                              env.timer_of(job.abort_cycle - (late ? 1 : 0))));
      end
      if (job.cause() == job.expect_cause && !late) env.coverage.sample_crc_pair(pair + 1);
      env.clear_cause(c);
      env.wait_cycles(400);
    end
  endtask

  // A timed pass starts its reads as long after the cycle in which its entry rule first holds
  // as a queued pass does after the cycle after its START write, the two first cycles in VERIFY
  task automatic test_crc_timed_entry();
    int     c = urand(0, NCH - 1);
    longint prep_lead = 1500;
    longint lags[2];
    env.mem.arready_pct = 100;
    env.wr(A_PREP_LEAD, 32'(prep_lead));
    for (int k = 0; k < 2; k++) begin
      sgi_job job = crc_job($sformatf("entry%0d", k), c, 40'hC0_0000_0000 + 40'(k) * 40'h10_0000);
      longint entry;
      if (k == 0) begin
        env.start_job(job);
        entry = job.start_cycle + 1;
      end else begin
        job.verify_lead = 300;
        job.start_in = 2500;
        env.arm_timed(job);
        // A timed job enters VERIFY in the cycle after its rule first holds
        entry = env.cycle_of(longint'(job.start_time) - prep_lead - 300) + 1;
      end
      env.wait_job(job, 50000);
      env.check_job(job);
      lags[k] = first_ar_after(job, job.start_cycle) - entry;
      sgi_report::info(name, $sformatf("%s: VERIFY from cycle %0d, first read %0d cycles later",
                                       job.name, entry, lags[k]));
      env.wait_cycles(200);
    end
    sgi_report::check(lags[1] == lags[0], name, $sformatf(
                      "first read %0d cycles after the timed entry, %0d after the queued entry",
                      lags[1], lags[0]));
  endtask

  // Every occurrence of a periodic job is verified, and a mismatch still advances START_TIME
  task automatic test_crc_periodic();
    int         c = urand(0, NCH - 1);
    longint     lead = 400;
    longint     period = 6000;
    longint     first;
    bit  [31:0] lo;
    bit  [31:0] hi;
    sgi_job     job = crc_job("periodic0", c, 40'h80_0000_0000, 2);
    sgi_program good = job.prog;
    sgi_program bad = new("periodic_bad");
    int         bad_word;
    int         bad_bit;
    env.mem.lat_min = 40;
    env.mem.lat_max = 100;
    env.wr(A_PREP_LEAD, 32'(lead));
    bad.base_offset = good.base_offset;
    bad.words = good.words;
    bad_word = urand(0, bad.words.size() - 1);
    bad_bit = urand(0, 31);
    bad.words[bad_word][bad_bit] ^= 1'b1;
    first = timer_now() + 3000;
    job.start_time = 64'(first);
    job.periodic = 1;
    job.period = 32'(period);
    job.verify_lead = 1500;
    job.cause_en = tb_cause_vec_t'(1 << CA_CRC_ERROR);
    env.arm_timed(job);
    for (int k = 0; k < 4; k++) begin
      longint verify_from = env.cycle_of(first + k * period - lead - 1500);
      env.wait_job(job, 30000);
      env.check_job(job);
      if (k == 2) begin
        check_pass_failed(job);
      end else begin
        check_start_timing(job);
        sgi_report::check(job.start_stamp == 64'(first + k * period), name, $sformatf(
                          "occurrence %0d START_STAMP %0d, expected %0d", k, job.start_stamp,
                          first + k * period));
        sgi_report::check(lines_read(job, verify_from, env.cycle_of(first + k * period - lead)) ==
                              (job.prog.base_offset + job.prog_len + 15) / 16, name, $sformatf(
                          "occurrence %0d did not read the whole program in VERIFY", k));
      end
      sgi_report::check(first_ar_after(job, job.start_cycle) >= verify_from, name, $sformatf(
                        "occurrence %0d read the program before its VERIFY entry", k));
      env.chan_rd(c, R_START_TIME_LO, lo);
      env.chan_rd(c, R_START_TIME_HI, hi);
      sgi_report::check({hi, lo} == 64'(first + (k + 1) * period), name, $sformatf(
                        "START_TIME %0d after occurrence %0d, expected %0d", {hi, lo}, k,
                        first + (k + 1) * period));

      // Corrupt the program for the third occurrence only
      if (k < 3) begin
        sgi_job next = new_job($sformatf("periodic%0d", k + 1), c, k == 1 ? bad : good, job.base,
                               job.mode);
        next.base = job.base;
        next.prog_len = job.prog_len;
        next.crc_en = 1;
        next.prog_crc = job.prog_crc;
        next.verify_lead = job.verify_lead;
        next.cause_en = job.cause_en;
        next.timed = 1;
        next.periodic = 1;
        env.mem.write_words(job.base, next.prog.words);
        env.clear_cause(c);
        next.start_cycle = now_cycle();
        env.arm_job(next);
        job = next;
      end
    end
    env.chan_wr(c, R_CTRL, 0);
    result("four occurrences verified, the third against a corrupted program");
  endtask

  // Bursts of a pass: full bursts within each 4 KB page of the program
  function int pass_bursts(sgi_job job);
    bit [35:0] first = job.base[39:4];
    bit [35:0] last = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    int        in_page = 0;
    int        bursts = 0;
    for (bit [35:0] line = first; line <= last; line++) begin
      in_page++;
      if (line == last || line[7:0] == 8'hFF) begin
        bursts += (in_page + sgi_pkg::MAX_BURST_BEATS - 1) / sgi_pkg::MAX_BURST_BEATS;
        in_page = 0;
      end
    end
    return bursts;
  endfunction

  // Pass time bound of the specification for a job, latency bound and sharing channels
  function longint pass_bound(sgi_job job, longint latency, int sharing);
    longint ring_bursts = TB_RING_LINES / sgi_pkg::MAX_BURST_BEATS;
    longint reserve = sgi_pkg::FILL_SLOTS;
    longint bursts = pass_bursts(job);
    longint turn = latency + 9 + TB_RING_LINES + TB_NUM_SLOTS + NCH;
    longint by_ring = (turn + ring_bursts - 1) / ring_bursts;
    longint by_share = (sharing * (latency + 7) + reserve - 1) / reserve;
    longint spacing = by_ring > by_share ? by_ring : by_share;
    longint first_wait = ((sharing - 1 + reserve - 1) / reserve) * (latency + 7);
    return 8 + first_wait + (bursts - 1) * spacing + bursts + turn;
  endfunction

  // Read latency seen on the bus: AR accepted to RLAST, with ARREADY always high
  function longint worst_latency();
    longint accepted[int];
    longint worst = 0;
    foreach (env.mem.ar_log[i]) accepted[i] = env.mem.ar_log[i].cycle;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (accepted.exists(beat.burst) && beat.cycle - accepted[beat.burst] > worst) begin
        worst = beat.cycle - accepted[beat.burst];
      end
    end
    return worst;
  endfunction

  // Passes of several channels at once, each against the bound on the pass time
  task automatic test_crc_pass_bound();
    sgi_job jobs[$];
    int     sharing = NCH < 8 ? NCH : 8;
    int     words = NCH < 8 ? 250 : 1000;
    int     lanes = TB_MAX_PORT_W < 16 ? TB_MAX_PORT_W : 16;
    longint latency;
    longint worst_margin = -1;
    env.mem.arready_pct = 100;
    env.mem.lat_min = 250;
    env.mem.lat_max = 300;
    for (int k = 0; k < sharing; k++) begin
      int         c = (k * NCH) / sharing;
      sgi_program prog = new($sformatf("stream%0d", k));
      sgi_instr   load;
      sgi_job     job;
      prog.base_offset = 4 * urand(0, 3);
      prog.port(lanes, 1, 4);
      load = prog.shift(words * 32 / lanes, 0, 0, 0, 0);
      foreach (load.stim[i]) load.stim[i] = $urandom() & low_mask(lanes);
      prog.end_program();
      prog.pack();
      job = new_job($sformatf("bound%0d", k), c, prog, 40'hA0_0000_0000 + 40'(k) * 40'h10_0000,
                    RES_CORE_MODE);
      job.set_crc();
      jobs.push_back(job);
      env.setup_job(job);
    end
    foreach (jobs[i]) begin
      longint last;
      env.clear_cause(jobs[i].channel);
      env.arm_job(jobs[i]);
      env.write(chan_addr(jobs[i].channel, R_CTRL), CTRL_START, 0, last);
      jobs[i].start_cycle = last;
      jobs[i].wait_cycle = last + 1;
    end
    finish_jobs(jobs);

    // The quiesce request follows the match, so it bounds the pass time from above
    latency = worst_latency();
    foreach (jobs[i]) begin
      longint q = quiesce_rise(jobs[i].channel, jobs[i].start_cycle);
      longint bound = pass_bound(jobs[i], latency, sharing);
      longint seen = q - (jobs[i].start_cycle + 1) - 1;
      require(q >= 0, $sformatf("%s: a quiesce request after the pass", jobs[i].name));
      if (q < 0) continue;
      sgi_report::check(seen <= bound, jobs[i].name, $sformatf(
                        "pass took up to %0d cycles (%0d lines, %0d bursts), bound %0d at L = %0d, K = %0d",
                        seen, (jobs[i].prog.base_offset + jobs[i].prog_len + 15) / 16,
                        pass_bursts(jobs[i]), bound, latency, sharing));
      if (worst_margin < 0 || bound - seen < worst_margin) worst_margin = bound - seen;
      check_pass_then_run(jobs[i]);
    end
    result($sformatf("%0d passes of %0d words sharing the reserve at L = %0d: smallest margin to the bound %0d cycles",
                     sharing, words + 3, latency, worst_margin));
  endtask

  // Random programs on every channel, CRC checking on about half, some with a flipped bit
  task automatic test_crc_random();
    sgi_job jobs[$];
    int     checked = 0;
    int     flipped = 0;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    for (int round = 0; round < 2; round++) begin
      jobs.delete();
      for (int c = 0; c < NCH; c++) begin
        sgi_gen_cfg cfg = random_cfg(urand(0, 2));
        sgi_job     job;
        sgi_program prog;
        cfg.num_patterns = urand(1, 4);
        prog = scan_program(c, cfg, $sformatf("r%0dch%0d", round, c));
        prog.base_offset = 4 * urand(0, 3);
        prog.pack();
        job = new_job($sformatf("r%0dch%0d", round, c), c, prog,
                      40'h90_0000_0000 + 40'(round) * 40'h100_0000 + 40'(c) * 40'h10_0000,
                      cfg.mode);
        job.cause_en = ALL_CAUSES;
        if (chance(50)) begin
          job.set_crc();
          checked++;
          // irq_o is shared, so a failed pass is not timed from it here
          if (chance(25)) begin
            flip_bit(job, urand(0, job.prog.words.size() - 1));
            job.cause_en = 0;
            flipped++;
          end
        end
        jobs.push_back(job);
        env.setup_job(job);
      end
      foreach (jobs[i]) begin
        longint last;
        env.clear_cause(jobs[i].channel);
        env.arm_job(jobs[i]);
        env.write(chan_addr(jobs[i].channel, R_CTRL), CTRL_START, 0, last);
        jobs[i].start_cycle = last;
        jobs[i].wait_cycle = last + 1;
      end
      finish_jobs(jobs);
      foreach (jobs[i]) begin
        if (jobs[i].crc_en && jobs[i].pred.pass_match) check_pass_then_run(jobs[i]);
      end
    end
    require(checked > 0, "a checked job");
    result($sformatf("%0d checked jobs, %0d with a flipped bit", checked, flipped));
  endtask
endclass
