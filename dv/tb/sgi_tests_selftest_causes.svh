// Self-test jobs ended by UNDERRUN, RELEASE_TIMEOUT and START_MISSED after WAIT

class sgi_test_selftest_causes extends sgi_test_selftest;
  // B handshakes on the bus, by cycle
  longint b_cycles[$];
  bit     watch_b;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    case (name)
      "selftest_underrun": test_underrun();
      "selftest_release_timeout": test_release_timeout();
      "selftest_start_missed": test_start_missed();
      default: super.body();
    endcase
  endtask

  // Record every B handshake until told to stop
  task automatic watch_b_responses();
    watch_b = 1;
    while (watch_b) begin
      @(posedge env.axi_vif.clk);
      if (env.axi_vif.bvalid === 1'b1 && env.axi_vif.bready === 1'b1) begin
        b_cycles.push_back(now_cycle() - 1);
      end
    end
  endtask

  // Cycle in which END is due, for a job that neither waited nor held
  function longint end_due(sgi_job job);
    longint cycle = job.dispatch_cycle + 4;
    foreach (job.pred.steps[i]) begin
      if (i >= job.pred.last_step) break;
      if (job.pred.steps[i].timed()) cycle += job.pred.steps[i].length();
    end
    return cycle;
  endfunction

  // First cycle from START_STAMP + 4 in which WSI or WPI leaves the schedule, and its step. A
  // schedule followed to its end gives the cycle in which END is due.
  function longint schedule_cut(sgi_job job, output int at_step);
    tb_expect_t e;
    longint     cycle = job.dispatch_cycle + 4;
    at_step = job.pred.last_step;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i >= job.pred.last_step) break;
      if (!step.timed()) continue;
      for (int j = 0; j < step.length(); j++) begin
        tb_frame_t f = env.frame(job.channel, cycle + j);
        sgi_replay::step_frame(step, j, e);
        if ((e.wsi_care && f.wsi !== e.wsi) || ((f.wpi ^ e.wpi) & e.wpi_care) !== 32'h0) begin
          at_step = i;
          return cycle + j;
        end
      end
      cycle += step.length();
    end
    return cycle;
  endfunction

  // WSI and WPI low over a span of cycles
  function void check_data_low(sgi_job job, longint from, longint to, string what);
    for (longint cycle = from; cycle <= to; cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      if ({f.wsi, f.wpi} !== '0) begin
        sgi_report::fail(job.name, $sformatf("WSI %b WPI %h in cycle %0d, %s", f.wsi, f.wpi, cycle,
                                             what));
        return;
      end
    end
  endfunction

  // Log of a job cut short: its records must be an exact prefix of the model's records and
  // lie before the cut. SIG and FAIL_COUNT are not specified after an UNDERRUN, so neither is
  // how many of the records before the cut reach the log.
  task automatic check_cut_log(sgi_job job, bit [31:0] wptr_before, int limit);
    bit     [31:0] wptr;
    longint        ring_records = longint'(1) << ring_log2;
    env.read(A_LOG_WPTR, wptr);
    job.logged = int'(wptr - wptr_before);
    for (int i = 0; i < job.logged; i++) begin
      bit [ 39:0] addr = ring_base + 40'(16 * ((longint'(wptr_before) + i) % ring_records));
      bit [127:0] rec = env.mem.read_line(addr);
      if (i >= limit) begin
        sgi_report::fail(job.name, $sformatf("log record %0d: %h, beyond the %0d records before the cut",
                                             i, rec, limit));
        break;
      end
      if (!env.same_record(job, rec, i)) begin
        sgi_report::fail(job.name, $sformatf("log record %0d: %h, the model's record is %h", i, rec,
                                             job.pred.rsp.records[i]));
        break;
      end
    end

    // Cap, ring and log leave room for every record, so none may be dropped
    sgi_report::check(job.overflow_count == 0 && !job.truncated(), job.name, $sformatf(
                      "OVERFLOW_COUNT %0d TRUNCATED %0b with room for every record",
                      job.overflow_count, job.truncated()));
  endtask

  // Posting of a cause as seen by CAUSE reads: the last read without the bit and the first read
  // with it bound the posting cycle, because a read returns the value of its first access cycle
  // and a bit shows from the cycle after its posting
  task automatic watch_cause(int c, int cause, longint limit, output longint low,
                             output longint high);
    bit     [31:0] data;
    longint        last;
    longint        clear_last = -1;
    low  = -1;
    high = -1;
    while (now_cycle() < limit) begin
      env.read_at(chan_addr(c, R_CAUSE), data, last);
      if (data[cause]) begin
        high = last - 2;
        low  = clear_last >= 0 ? clear_last - 1 : -1;
        return;
      end
      clear_last = last;
    end
  endtask

  // UNDERRUN by decode beyond the budget, beside the same program within it, then by memory
  // too slow for the stimulus
  task automatic test_underrun();
    int c = urand(0, NCH - 1);
    setup_log();
    sgi_report::info(name, $sformatf("channel %0d", c));
    underrun_decode(c);
    underrun_memory(c);
    require(env.jobs_checked == 3, "every underrun self-test job checked");
  endtask

  // Bit-mode program of two SHIFTs with PORT instructions and no PATTERN between them. The
  // last period of the first SHIFT and every period of the second drive all lanes high, so
  // the cut shows on WSI or WPI.
  function sgi_selftest_prog decode_late_prog(int width, int ports);
    sgi_selftest_prog kap = new("underrun_decode", RES_BIT_MODE, width, width > 1, 2);
    bit        [31:0] stim [$];
    bit        [31:0] flips[$];
    bit        [31:0] masks[$];
    random_words(12, stim);
    stim[11] = kap.lanes();
    repeat (12) flips.push_back(0);
    repeat (12) masks.push_back(0);
    flips[1] = sparse() | 32'h1;
    flips[5] = sparse() | 32'h1;
    flips[9] = sparse() | 32'h1;
    kap.shift(0, stim, flips, masks);
    repeat (ports) kap.prog.port(width, width > 1, 2);
    stim  = '{kap.lanes(), kap.lanes(), kap.lanes(), kap.lanes()};
    flips = '{kap.lanes(), sparse() | 32'h1, kap.lanes(), sparse() | 32'h1};
    masks = '{0, 0, 0, 0};
    kap.shift(0, stim, flips, masks);
    kap.prog.end_program();
    kap.prog.pack();
    return kap;
  endfunction

  // Index of the n-th SHIFT among decoded steps, from 0
  function int shift_index(sgi_step steps[$], int n);
    foreach (steps[i]) begin
      if (steps[i].kind != SK_SHIFT) continue;
      if (n == 0) return i;
      n--;
    end
    return -1;
  endfunction

  // A program held whole in the ring, late by its decode: the decode budget places the cut
  task automatic underrun_decode(int c);
    int               width = TB_RING_LINES >= 64 ? 16 : 1;
    sgi_selftest_prog kap;
    sgi_budget_top    plan;
    sgi_job           job;
    int               late_step = -1;
    int               ports;
    int               at_step;
    longint           due;
    longint           cut;
    bit        [31:0] wptr_before;
    bit        [31:0] count_before;

    // Add PORTs until the budget gives the UNDERRUN at the second SHIFT with either start
    for (ports = 4; ports <= 40; ports++) begin
      kap = decode_late_prog(width, ports);
      plan = sgi_budget_top::of_program(kap.prog);
      late_step = shift_index(plan.steps, 1);
      if (plan.budget.underrun) break;
    end
    sgi_report::info(name, $sformatf(
                     "underrun_decode: %0d PORTs, %0d lines, budget underrun %0b at step %0d (second SHIFT %0d) cycle %0d of the run, early start step %0d cycle %0d",
                     ports, kap.prog.num_lines(), plan.budget.underrun, plan.underrun_step(),
                     late_step, plan.underrun_offset, plan.early_underrun_step,
                     plan.early_underrun_offset));
    require(plan.budget.underrun && plan.underrun_step() == late_step && late_step > 0,
            "underrun_decode: the decode budget ends the job at the second SHIFT");
    require(!plan.open() && plan.total_wait == 0,
            "underrun_decode: the same cut and no wait with the earliest and the latest start");
    require(kap.prog.num_lines() <= TB_RING_LINES, "underrun_decode: program held whole in the ring");

    // One PORT fewer is within the budget and runs to END with the whole answer
    begin
      sgi_selftest_prog spare = decode_late_prog(width, ports - 1);
      sgi_budget_top    spare_plan = sgi_budget_top::of_program(spare.prog);
      sgi_job           spare_job = self_job("decode_in_budget", c, spare.prog, RES_BIT_MODE);
      sgi_job           logged[$];
      require(spare_plan.budget.in_budget() && !spare_plan.open(),
              "decode_in_budget: within the decode budget with either start");
      env.read(A_LOG_WPTR, wptr_before);
      run_alone(spare_job);
      check_model_answer(spare_job, spare);
      sgi_report::check(spare_job.verdict() == VD_FAIL, spare_job.name, "known failures did not fail");
      logged.push_back(spare_job);
      env.check_log(logged, ring_base, ring_log2, wptr_before, 1);
    end

    job = self_job("underrun_decode", c, kap.prog, RES_BIT_MODE);
    job.expect_cause = CA_UNDERRUN;
    env.read(A_LOG_WPTR, wptr_before);
    env.chan_rd(c, R_UNDERRUN_COUNT, count_before);
    env.start_job(job);
    env.wait_job(job, 20000);
    env.underrun_expected[c]++;
    env.check_job(job);
    env.clear_cause(c);
    require(job.post_cycle >= 0, "underrun_decode: posting cycle found from irq_o");
    require(job.dispatched, "underrun_decode: dispatched");
    check_model_answer(job, kap, CA_DONE, 1);
    check_underrun_status(job, count_before);

    // Pins follow the schedule up to the late SHIFT and are parked within 4 cycles of it
    due = job.dispatch_cycle + 4 + plan.underrun_offset;
    cut = schedule_cut(job, at_step);
    sgi_report::check(cut >= due && at_step == late_step, job.name, $sformatf(
                      "WSI and WPI left the schedule in cycle %0d (dispatch+%0d) in step %0d, the decode budget cuts at dispatch+%0d in step %0d",
                      cut, cut - job.dispatch_cycle, at_step, due - job.dispatch_cycle, late_step));
    check_data_low(job, job.start_cycle + 1, job.dispatch_cycle + 3, "before the first step");
    check_data_low(job, due + 4, job_last(job), "4 cycles or more after the UNDERRUN");

    check_cut_log(job, wptr_before, job.pred.steps[late_step].records_before);
    result($sformatf("underrun_decode: %0d PORTs (%0d ran to END), UNDERRUN due at dispatch+%0d, WSI or WPI left the schedule at dispatch+%0d, %0d of the %0d records before the cut logged (%0d in the program)",
                     ports, ports - 1, due - job.dispatch_cycle, cut - job.dispatch_cycle, job.logged,
                     job.pred.steps[late_step].records_before, job.pred.rsp.records.size()));
  endtask

  // STATUS, CAUSE and UNDERRUN_COUNT of a job ended by UNDERRUN
  function void check_underrun_status(sgi_job job, bit [31:0] count_before);
    sgi_report::check(job.outcome() == OC_ABORTED && job.verdict() == VD_NONE &&
                      job.cause() == CA_UNDERRUN, job.name, $sformatf(
                      "STATUS %h, expected ABORTED, verdict NONE and cause UNDERRUN", job.status));
    sgi_report::check(job.cause_reg == 32'h1 << CA_UNDERRUN, job.name, $sformatf(
                      "CAUSE %h, expected UNDERRUN alone", job.cause_reg));
    sgi_report::check(job.underrun_count == count_before + 1, job.name, $sformatf(
                      "UNDERRUN_COUNT %0d, %0d before the job", job.underrun_count, count_before));
  endfunction

  // A stimulus rate beyond the delivery figures at a fixed read latency of 300 cycles
  task automatic underrun_memory(int c);
    int               width = TB_MAX_PORT_W;
    int               cycles = 1000;
    sgi_selftest_prog kap = new("underrun_memory", RES_BIT_MODE, width, 1, 2);
    sgi_job           job;
    bit        [31:0] stim [$];
    bit        [31:0] flips[$];
    bit        [31:0] masks[$];
    bit        [31:0] wptr_before;
    bit        [31:0] count_before;
    int               long_step;
    int               at_step;
    int               periods;
    int               limit;
    longint           first;
    longint           cut;

    // Stimulus, expected data and a streamed mask: three fields at D = 2
    kap.next_pattern();
    random_words(cycles, stim);
    foreach (stim[p]) begin
      flips.push_back(p % 16 == 5 ? sparse() | 32'h1 : 0);
      masks.push_back(0);
    end
    kap.shift(2, stim, flips, masks);
    kap.check(1);
    kap.prog.end_program();
    kap.prog.pack();
    require(kap.prog.num_lines() >= 4 * TB_RING_LINES, "underrun_memory: program four rings long");

    job = self_job("underrun_memory", c, kap.prog, RES_BIT_MODE);
    job.expect_cause = CA_UNDERRUN;
    env.mem.lat_min = 300;
    env.mem.lat_max = 300;
    env.read(A_LOG_WPTR, wptr_before);
    env.chan_rd(c, R_UNDERRUN_COUNT, count_before);
    sgi_report::info(name, $sformatf("underrun_memory: %0d lanes, %0d bits per cycle, %0d lines",
                                     width, 3 * width / 2, kap.prog.num_lines()));
    env.start_job(job);
    env.wait_job(job, 60000);
    env.underrun_expected[c]++;
    env.check_job(job);
    env.clear_cause(c);
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    require(job.post_cycle >= 0, "underrun_memory: posting cycle found from irq_o");
    require(job.dispatched, "underrun_memory: dispatched");
    check_model_answer(job, kap, CA_DONE, 1);
    check_underrun_status(job, count_before);

    // The model cannot place a cut made by memory timing, so the pins place it: WSI and WPI
    // follow the schedule to the cut and are parked within 4 cycles of leaving it
    long_step = shift_index(job.pred.steps, 0);
    first = job.dispatch_cycle + 4;
    sgi_report::check(job.bwait_count == 0, job.name, $sformatf(
                      "BWAIT_COUNT %0d in front of the first step", job.bwait_count));
    cut = schedule_cut(job, at_step);
    sgi_report::check(at_step == long_step, job.name, $sformatf(
                      "WSI and WPI left the schedule in cycle %0d in step %0d, expected inside the SHIFT (step %0d)",
                      cut, at_step, long_step));
    check_data_low(job, job.start_cycle + 1, first - 1, "before the first step");
    check_data_low(job, cut + 4, job_last(job), "4 cycles or more after WSI and WPI left the schedule");

    // Records only of the periods that began by the cut
    periods = int'((cut - first) / 2) + 1;
    limit = job.pred.steps[long_step].records_before;
    for (int i = limit; i < job.pred.rsp.records.size(); i++) begin
      if (int'(job.pred.rsp.records[i][55:32]) < periods) limit = i + 1;
    end
    check_cut_log(job, wptr_before, limit);
    result($sformatf("underrun_memory: UNDERRUN by shift period %0d of %0d, %0d of the %0d records of those periods logged",
                     periods - 1, cycles, job.logged, limit));

    // Let the discarded reads return
    for (int wait_count = 0; env.mem.outstanding_reads() != 0 && wait_count < 400; wait_count++) begin
      env.wait_cycles(16);
    end
  endtask

  // RELEASE_TIMEOUT from the DRAIN wait, with the log's B responses late, then with AW and W
  // held back
  task automatic test_release_timeout();
    int     c = urand(0, NCH - 1);
    int     timeout = 300;
    sgi_job jobs[$];
    sgi_job job;
    setup_log();
    env.wr(A_HS_TIMEOUT, timeout);
    fork
      watch_b_responses();
    join_none
    sgi_report::info(name, $sformatf("channel %0d, HS_TIMEOUT %0d", c, timeout));
    for (int hold_write = 0; hold_write < 2; hold_write++) begin
      release_wait(c, timeout, hold_write, job);
      jobs.push_back(job);
    end
    watch_b = 0;
    env.check_log(jobs, ring_base, ring_log2, 0, 1);
    env.wr(A_HS_TIMEOUT, 32'h4000);
    require(env.jobs_checked == 2, "both self-test jobs held in DRAIN checked");
  endtask

  // One bit-mode job whose fail records wait in DRAIN for the log. With hold_write the log's
  // AWREADY and WREADY stay low, RELEASE_TIMEOUT is cleared once seen and must not come again.
  task automatic release_wait(int c, int timeout, bit hold_write, output sgi_job job);
    string            label = hold_write ? "write_held" : "b_late";
    int               width = TB_MAX_PORT_W / 2 > 1 ? TB_MAX_PORT_W / 2 : TB_MAX_PORT_W;
    sgi_selftest_prog kap = new(label, RES_BIT_MODE, width, 1, 2);
    bit        [31:0] stim     [$];
    bit        [31:0] flips    [$];
    bit        [31:0] masks    [$];
    int               fail_at  [$];
    bit        [31:0] wptr_before;
    bit        [31:0] data;
    longint           low;
    longint           high;
    longint           due;
    longint           last_b = -1;

    // Failures up to the last period, so the last record is made just before END
    fail_at = hold_write ? '{5, 11} : '{3, 7, 11};
    kap.next_pattern();
    random_words(12, stim);
    repeat (12) flips.push_back(0);
    repeat (12) masks.push_back(0);
    foreach (fail_at[i]) flips[fail_at[i]] = sparse() | 32'h1;
    kap.shift(0, stim, flips, masks);
    kap.check(1);
    kap.prog.end_program();
    kap.prog.pack();
    job = self_job(label, c, kap.prog, RES_BIT_MODE);
    job.weight = 9;

    // irq_o times the outcome only, so RELEASE_TIMEOUT is left out of CAUSE_EN
    job.cause_en = ALL_CAUSES & ~(32'h1 << CA_RELEASE_TIMEOUT);
    job.allow_extra[CA_RELEASE_TIMEOUT] = 1;
    env.read(A_LOG_WPTR, wptr_before);
    if (hold_write) begin
      env.mem.awready_pct = 0;
      env.mem.wready_pct  = 0;
    end else begin
      env.mem.bdelay_min = 10 * timeout;
      env.mem.bdelay_max = 10 * timeout;
    end
    env.start_job(job);
    watch_cause(c, CA_RELEASE_TIMEOUT, job.start_cycle + 20000, low, high);
    require(high >= 0, $sformatf("%s: RELEASE_TIMEOUT posted while the log held the job", label));

    // Held in DRAIN with the weight released and no record acknowledged
    env.chan_rd(c, R_STATUS, data);
    sgi_report::check(data[2:0] == ST_DRAIN && data[5:4] == OC_NONE, job.name, $sformatf(
                      "STATUS %h after RELEASE_TIMEOUT, expected DRAIN without an outcome", data));
    env.chan_rd(c, R_CAUSE, data);
    sgi_report::check(data == 32'h1 << CA_RELEASE_TIMEOUT, job.name, $sformatf(
                      "CAUSE %h in DRAIN, expected RELEASE_TIMEOUT alone", data));
    env.read(A_ADMITTED, data);
    sgi_report::check(data == 0, job.name, $sformatf("ADMITTED %0d with the job in DRAIN", data));
    env.read(A_LOG_WPTR, data);
    sgi_report::check(data == wptr_before, job.name, $sformatf(
                      "LOG_WPTR %0d in DRAIN, %0d before the job", data, wptr_before));

    // Clear the bit and hold on for two more timeouts: it is posted once
    if (hold_write) begin
      env.chan_wr(c, R_CAUSE, 32'h1 << CA_RELEASE_TIMEOUT);
      env.wait_cycles(2 * timeout + 50);
      env.chan_rd(c, R_CAUSE, data);
      sgi_report::check(data == 0, job.name, $sformatf(
                        "CAUSE %h after %0d more cycles in DRAIN, RELEASE_TIMEOUT posted again",
                        data, 2 * timeout + 50));
      env.chan_rd(c, R_STATUS, data);
      sgi_report::check(data[2:0] == ST_DRAIN, job.name, $sformatf(
                        "STATUS %h while the log is held, expected DRAIN", data));
      env.mem.awready_pct = 80;
      env.mem.wready_pct  = 80;
    end else begin
      env.mem.bdelay_min = 2;
      env.mem.bdelay_max = 20;
    end

    env.wait_job(job, 20000);
    env.check_job(job);
    env.clear_cause(c);
    require(job.post_cycle >= 0, $sformatf("%s: posting cycle found from irq_o", label));
    check_model_answer(job, kap);
    sgi_report::check(job.verdict() == VD_FAIL, job.name, "known failures did not fail");
    sgi_report::check(job.cause_reg[CA_RELEASE_TIMEOUT] == !hold_write, job.name, $sformatf(
                      "CAUSE %h after the job, RELEASE_TIMEOUT expected %0b", job.cause_reg,
                      !hold_write));
    require_data_check(job);

    // The DRAIN wait starts when the job leaves RUN at END, and the outputs are parked within
    // 4 cycles of END, so the timeout falls HS_TIMEOUT to HS_TIMEOUT + 4 cycles after END
    due = end_due(job);
    sgi_report::check(low <= due + timeout + 4 && high >= due + timeout, job.name, $sformatf(
                      "RELEASE_TIMEOUT posted in cycles %0d to %0d (END+%0d to END+%0d), expected END+%0d to END+%0d",
                      low, high, low - due, high - due, timeout, timeout + 4));
    check_data_low(job, due + 4, job_last(job), "4 cycles or more after END");

    // Posted only after the B response of the last record
    foreach (b_cycles[i]) if (b_cycles[i] > job.start_cycle) last_b = b_cycles[i];
    require(last_b >= 0, $sformatf("%s: B response seen", label));
    sgi_report::check(last_b < job.post_cycle, job.name, $sformatf(
                      "outcome posted in cycle %0d, last B response in %0d", job.post_cycle, last_b));
    result($sformatf("%s: RELEASE_TIMEOUT at END+%0d to END+%0d, held in DRAIN for %0d cycles, posted %0d cycles after the last B response",
                     label, low - due, high - due, job.post_cycle - due, job.post_cycle - last_b));
  endtask

  // Self-test job that stays in RUN and holds its weight, so that ADMITTED has a value of its own
  function sgi_job holder_job(int c, int weight);
    sgi_program prog = new("holder");
    sgi_job     job;
    prog.idle(100000);
    prog.end_program();
    prog.pack();
    job = self_job("holder", c, prog, RES_CORE_MODE);
    job.weight = weight;
    job.cause_en = 0;
    job.expect_cause = CA_HOST_ABORT;
    return job;
  endfunction

  // Read the start time the scheduler is using
  task automatic read_start_time(int c, output bit [63:0] value);
    bit [31:0] low;
    bit [31:0] high;
    env.chan_rd(c, R_START_TIME_LO, low);
    env.chan_rd(c, R_START_TIME_HI, high);
    value = {high, low};
  endtask

  // Checks of an occurrence missed after it was admitted
  task automatic check_missed_in_prep(sgi_job job, bit [31:0] admitted_before, bit [31:0] wptr_before,
                                      int writes_before);
    bit [31:0] data;
    sgi_report::check(!job.dispatched, job.name, "missed occurrence dispatched");
    sgi_report::check(job.outcome() == OC_MISSED && job.verdict() == VD_NONE &&
                      job.cause() == CA_START_MISSED, job.name, $sformatf(
                      "STATUS %h, expected MISSED, verdict NONE and cause START_MISSED", job.status));

    // Through DRAIN (two cycles at least) and the one RELEASE cycle, unlike a miss in WAIT
    sgi_report::check(job.end_stamp >= job.start_time + 4, job.name, $sformatf(
                      "END_STAMP %0d, START_TIME %0d: posted before DRAIN and RELEASE could pass",
                      job.end_stamp, job.start_time));
    env.read(A_ADMITTED, data);
    sgi_report::check(data == admitted_before, job.name, $sformatf(
                      "ADMITTED %0d after the miss, %0d before the job", data, admitted_before));
    env.read(A_LOG_WPTR, data);
    sgi_report::check(data == wptr_before && env.mem.aw_count == writes_before &&
                      job.overflow_count == 0 && !job.truncated(), job.name, $sformatf(
                      "LOG_WPTR %0d (%0d before), %0d write bursts (%0d before), OVERFLOW_COUNT %0d TRUNCATED %0b for a job that never ran",
                      data, wptr_before, env.mem.aw_count, writes_before, job.overflow_count,
                      job.truncated()));
    result($sformatf("%s: missed in PREP, END_STAMP START_TIME+%0d", job.name,
                     job.end_stamp - job.start_time));
  endtask

  // Timed self-test jobs admitted into PREP that cannot reach ARMED by their start time
  task automatic test_start_missed();
    int        c = urand(0, NCH - 1);
    int        other = (c + 1 + urand(0, NCH - 2)) % NCH;
    int        weight = 5;
    longint    period = 8000;
    sgi_job    holder = holder_job(other, 7);
    sgi_job    done_jobs[$];
    bit [31:0] admitted_before;
    bit [31:0] wptr_before;
    bit [31:0] data;
    bit [63:0] start_time;
    int        writes_before;
    setup_log();
    sgi_report::info(name, $sformatf("channel %0d, ch%0d holds weight 7", c, other));
    env.start_job(holder);
    env.wait_state(other, ST_RUN, 2000);
    env.read(A_ADMITTED, admitted_before);
    sgi_report::check(admitted_before == 7, name, $sformatf(
                      "ADMITTED %0d with the holder running, expected 7", admitted_before));

    // Periodic, first fill slower than PREP_LEAD
    begin
      sgi_selftest_prog kap = known_answer("missed_fill", RES_BIT_MODE, 1, 0);
      sgi_job           job = self_job("missed_fill", c, kap.prog, RES_BIT_MODE);
      sgi_job           next;
      job.weight = weight;
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      job.start_time = 64'(timer_now() + 1500);
      job.periodic = 1;
      job.period = 32'(period);
      env.wr(A_PREP_LEAD, 1000);
      env.mem.lat_min = 3000;
      env.mem.lat_max = 3000;
      env.read(A_LOG_WPTR, wptr_before);
      writes_before = env.mem.aw_count;
      env.arm_timed(job);
      env.wait_state(c, ST_PREP, 1500);
      env.read(A_ADMITTED, data);
      sgi_report::check(data == admitted_before + 32'(weight) && timer_now() < longint'(job.start_time),
                        job.name, $sformatf("ADMITTED %0d in PREP, expected %0d", data,
                                            admitted_before + weight));
      env.wait_job(job, 6000);
      env.check_job(job);
      env.clear_cause(c);
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
      require(job.post_cycle >= 0, "missed_fill: posting cycle found from irq_o");
      check_missed_in_prep(job, admitted_before, wptr_before, writes_before);

      // START_TIME advances by PERIOD, and the occurrence itself is not counted as missed
      read_start_time(c, start_time);
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(start_time == job.start_time + 64'(period) && data == 0, job.name, $sformatf(
                        "START_TIME %0d MISSED_COUNT %0d after the miss, expected %0d and 0",
                        start_time, data, job.start_time + 64'(period)));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[3:2] == 2'b11, job.name, $sformatf(
                        "CTRL %h after the miss, TIMED_EN and PERIODIC expected set", data));

      // The next occurrence finds the memory fast again and runs at its start time
      next = self_job("missed_fill_next", c, kap.prog, RES_BIT_MODE);
      next.base = job.base;
      next.weight = weight;
      next.timed = 1;
      next.periodic = 1;
      next.period = job.period;
      next.start_time = job.start_time + 64'(period);
      next.start_cycle = now_cycle();
      env.arm_job(next);
      env.wait_job(next, 20000);
      env.check_job(next);
      env.clear_cause(c);
      require(next.post_cycle >= 0, "missed_fill_next: posting cycle found from irq_o");
      check_model_answer(next, kap);
      sgi_report::check(next.start_stamp == next.start_time, next.name, $sformatf(
                        "START_STAMP %0d, START_TIME %0d", next.start_stamp, next.start_time));
      read_start_time(c, start_time);
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(start_time == next.start_time + 64'(period) && data == 0, next.name,
                        $sformatf("START_TIME %0d MISSED_COUNT %0d after the dispatch, expected %0d and 0",
                                  start_time, data, next.start_time + 64'(period)));
      env.chan_wr(c, R_CTRL, 0);
      done_jobs.push_back(next);
    end

    // One-shot, PREP_LEAD shorter than the first fill
    begin
      sgi_selftest_prog kap = known_answer("missed_lead", RES_PATTERN_MODE, TB_MAX_PORT_W, 1);
      sgi_job           job = self_job("missed_lead", c, kap.prog, RES_PATTERN_MODE);
      bit        [31:0] status;
      bit        [31:0] count;
      longint           last_admitted;
      longint           last_status;
      longint           from;
      job.weight = weight;
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      job.start_time = 64'(timer_now() + 400);
      env.wr(A_PREP_LEAD, 24);
      env.mem.lat_min = 100;
      env.mem.lat_max = 100;
      env.read(A_LOG_WPTR, wptr_before);
      writes_before = env.mem.aw_count;
      env.arm_timed(job);

      // WAIT from START_TIME - 23 and PREP from START_TIME - 22, as the job is admitted at once
      env.wait_until_cycle(env.cycle_of(longint'(job.start_time) - 18));
      env.read_at(A_ADMITTED, data, last_admitted);
      env.read_at(chan_addr(c, R_STATUS), status, last_status);
      from = env.timer_of(last_admitted - 1);
      require(from >= longint'(job.start_time) - 22 &&
              env.timer_of(last_status - 1) < longint'(job.start_time),
              "missed_lead: ADMITTED and STATUS read between the admission and START_TIME");
      sgi_report::check(data == admitted_before + 32'(weight) && status[2:0] == ST_PREP, job.name,
                        $sformatf("ADMITTED %0d STATUS %h at START_TIME%0d, expected %0d in PREP",
                                  data, status, from - longint'(job.start_time),
                                  admitted_before + weight));
      env.wait_job(job, 4000);
      env.check_job(job);
      env.clear_cause(c);
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
      require(job.post_cycle >= 0, "missed_lead: posting cycle found from irq_o");
      check_missed_in_prep(job, admitted_before, wptr_before, writes_before);
      env.chan_rd(c, R_CTRL, data);
      env.chan_rd(c, R_MISSED_COUNT, count);
      sgi_report::check(data[2] == 0 && count == 0, job.name, $sformatf(
                        "CTRL %h MISSED_COUNT %0d after a one-shot missed in PREP, expected TIMED_EN clear and 0",
                        data, count));
    end
    env.wr(A_PREP_LEAD, 32'h1000);
    for (int wait_count = 0; env.mem.outstanding_reads() != 0 && wait_count < 400; wait_count++) begin
      env.wait_cycles(16);
    end

    // Stop the holder
    env.abort_job(holder);
    env.wait_job(holder, 4000);
    env.check_job(holder);
    env.expect_reg(A_ADMITTED, 0, "ADMITTED after the holder");
    env.check_log(done_jobs, ring_base, ring_log2, 0, 1);
    require(env.jobs_checked == 4, "missed occurrences, the next occurrence and the holder checked");
  endtask
endclass
