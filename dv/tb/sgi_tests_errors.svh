// Program errors, timed starts and power admission

class sgi_test_sched extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "illegal": test_illegal();
      "timed": test_timed();
      "periodic": test_periodic();
      "power": test_power();
      default: super.body();
    endcase
  endtask

  task automatic test_illegal();
    bit     [31:0] bad [$];
    string         what[$];
    sgi_job        jobs[$];
    bad = '{
        32'h1700_0000,
        32'h0100_0040,
        32'h0100_0003,
        32'h0100_0021,
        32'h1400_0000,
        32'h1100_0001,
        32'h0200_0002,
        32'h3F00_0001,
        32'h0300_0001
    };
    what = '{
        "unknown opcode",
        "PORT reserved bit",
        "serial port with W = 4",
        "PORT D = 1",
        "IDLE 0",
        "CAPTURE operand",
        "SELECT reserved bit",
        "END operand",
        "MASK operand"
    };
    foreach (bad[i]) begin
      int         c = i % NCH;
      sgi_program prog = short_scan(c, RES_CORE_MODE, $sformatf("illegal%0d", i), urand(1, 2));
      sgi_instr   raw = new();
      sgi_job     job;
      int         at = urand(prog.instrs.size() / 2, prog.instrs.size() - 2);
      raw.raw.push_back(bad[i]);
      prog.instrs.insert(at, raw);
      prog.pack();
      job = new_job(
          $sformatf(
              "illegal%0d", i
          ),
          c,
          prog,
          40'h30_0000_0000 + 40'(i) * 40'h10_0000,
          RES_CORE_MODE
      );
      sgi_report::info(name, $sformatf("%s on ch%0d at instruction %0d", what[i], c, at));
      env.start_job(job);
      jobs.push_back(job);
    end

    // Zero counts and short windows need their extension words
    begin
      bit [31:0] words[$][$];
      words = '{
          '{32'h1000_0001, 32'h0000_0000, 32'h0000_0000},
          '{32'h1300_0000, 32'h0000_0003},
          '{32'h1000_0000, 32'h0100_0000},
          '{32'h1300_0008, 32'h0000_0010}
      };
      foreach (words[i]) begin
        int         c = (9 + i) % NCH;
        sgi_program prog = short_scan(c, RES_CORE_MODE, $sformatf("range%0d", i));
        sgi_instr   raw = new();
        sgi_job     job;
        raw.raw = words[i];
        prog.instrs.insert(prog.instrs.size() - 2, raw);
        prog.pack();
        job = new_job(
            $sformatf(
                "range%0d", i
            ),
            c,
            prog,
            40'h31_0000_0000 + 40'(i) * 40'h10_0000,
            RES_CORE_MODE
        );
        env.start_job(job);
        jobs.push_back(job);
      end
    end
    finish_jobs(jobs, 100000);
    foreach (jobs[i]) begin
      sgi_report::check(jobs[i].cause() == CA_ILLEGAL_INSTR, jobs[i].name, $sformatf(
                        "cause %s, expected ILLEGAL_INSTR", cause_name(jobs[i].cause())));
    end

    // Programs that run past PROG_LEN
    jobs.delete();
    for (int i = 0; i < 6; i++) begin
      int c = (2 * i + 1) % NCH;
      sgi_program prog = short_scan(c, RES_CORE_MODE, $sformatf("length%0d", i), urand(1, 2));
      sgi_job job = new_job(
          $sformatf("length%0d", i), c, prog, 40'h32_0000_0000 + 40'(i) * 40'h10_0000, RES_CORE_MODE
      );
      // Cut inside the program, or drop only END
      job.prog_len = i == 0 ? prog.length_bytes() - 4 : 4 * urand(8, prog.words.size() - 2);
      env.start_job(job);
      jobs.push_back(job);
    end
    finish_jobs(jobs, 100000);
    foreach (jobs[i]) begin
      sgi_report::check(jobs[i].cause() == CA_LENGTH_ERROR, jobs[i].name, $sformatf(
                        "cause %s, expected LENGTH_ERROR", cause_name(jobs[i].cause())));
    end
    require(env.jobs_checked == 19, "all error jobs checked");
  endtask

  task automatic test_timed();
    int            c = urand(0, NCH - 1);
    bit     [31:0] data;
    longint        lead = 1500;
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    env.wr(A_PREP_LEAD, 32'(lead));

    // One-shot in the future: WAIT at START_TIME - PREP_LEAD, dispatch at START_TIME
    begin
      sgi_job job = timed_job("oneshot", c, timer_now() + 3000, 0, 0);
      longint wait_entry;
      longint rise;
      env.arm_timed(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      check_start_timing(job);
      sgi_report::check(job.start_stamp == job.start_time, name, $sformatf(
                        "START_STAMP %0d, START_TIME %0d", job.start_stamp, job.start_time));
      wait_entry = env.cycle_of(longint'(job.start_time) - lead);
      rise = quiesce_rise(c, job.start_cycle);
      sgi_report::check(
          rise > wait_entry, name, $sformatf(
          "quiesce request in cycle %0d, before the WAIT entry cycle %0d", rise, wait_entry));
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[2] == 0, name, "one-shot TIMED_EN not cleared on entry");
      result($sformatf(
             "timed job: START_STAMP = START_TIME, first strobe at START_TIME + %0d",
             first_strobe(
                 job
             ) - env.cycle_of(
                 longint'(job.start_time)
             )
             ));
    end

    // Start time already past: missed in WAIT, back to IDLE directly
    begin
      sgi_job job = timed_job("past", c, timer_now() - 100, 0, 0);
      job.expect_cause   = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      env.arm_timed(job);
      env.wait_job(job, 2000);
      env.check_job(job);
      sgi_report::check(quiesce_rise(c, job.start_cycle) < 0 || quiesce_rise(c, job.start_cycle
                        ) > job.post_cycle, name, "missed job in WAIT raised the quiesce request");
    end

    // Start time too close to prepare: missed in PREP, through DRAIN and RELEASE
    begin
      sgi_job job;
      env.agent[c].quiesce.rise_min = 40;
      env.agent[c].quiesce.rise_max = 40;
      job = timed_job("close", c, 0, 0, 0);
      job.start_in = 30;
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      env.arm_timed(job);
      env.wait_job(job, 5000);
      env.check_job(job);
      sgi_report::check(job.post_cycle > 0 && quiesce_rise(c, job.start_cycle) > 0, name,
                        "job missed in PREP did not go through the PRM release");
      env.agent[c].quiesce.rise_min = 1;
      env.agent[c].quiesce.rise_max = 8;
    end

    // START and a timed entry in the same cycle: one queued job, and the
    // occurrence's start time comes while that job still runs
    begin
      sgi_job job = new_job(
          "collide", c, long_scan(c, "collide", 4, 16), 40'h42_0000_0000, RES_CORE_MODE
      );
      longint entry;
      longint last;
      env.setup_job(job);
      env.chan_wr(c, R_PERIOD, 32'd200000);
      env.clear_cause(c);
      env.arm_job(job);
      @(posedge env.apb_vif.clk);
      // The next write's WAIT entry lands in the cycle after its second access cycle
      entry = now_cycle() + 40;
      job.start_time = 64'(env.timer_of(entry) + 300);
      env.wr(A_PREP_LEAD, 300);
      env.chan_wr(c, R_START_TIME_LO, job.start_time[31:0]);
      env.chan_wr(c, R_START_TIME_HI, job.start_time[63:32]);
      env.chan_wr(c, R_CTRL, CTRL_TIMED_EN | CTRL_PERIODIC);
      env.wait_until_cycle(entry - 4);
      env.write(chan_addr(c, R_CTRL), CTRL_START | CTRL_TIMED_EN | CTRL_PERIODIC, 0, last);
      job.start_cycle = last;
      sgi_report::check(last + 1 == entry, name, $sformatf(
                        "START landed in cycle %0d, entry in %0d", last + 1, entry));
      job.allow_extra = 16'h0004;
      env.wait_job(job, 40000);
      env.chan_wr(c, R_CTRL, CTRL_ABORT);
      env.check_job(job);
      sgi_report::check(job.post_cycle > env.cycle_of(longint'(job.start_time)), name,
                        "queued job too short to be busy at the start time");
      sgi_report::check(job.cause_reg[CA_START_MISSED] == 1, name,
                        "START_MISSED not posted for the busy timed occurrence");
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data == 1, name, $sformatf(
                        "MISSED_COUNT %0d after a busy occurrence, expected 1", data));
      env.chan_wr(c, R_MISSED_COUNT, 0);
      env.wr(A_PREP_LEAD, 32'(lead));
    end
    require(env.jobs_checked == 4, "four timed jobs checked");
  endtask

  task automatic test_periodic();
    int            c = urand(0, NCH - 1);
    bit     [31:0] lo;
    bit     [31:0] hi;
    bit     [31:0] data;
    longint        lead = 800;
    longint        period = 4000;
    longint        first;
    env.mem.lat_min = 20;
    env.mem.lat_max = 60;
    env.wr(A_PREP_LEAD, 32'(lead));

    // Three occurrences, each dispatched exactly at its start time
    first = timer_now() + 1500;
    begin
      sgi_job job = timed_job("periodic0", c, first, 1, 32'(period));
      env.arm_timed(job);
      for (int k = 0; k < 3; k++) begin
        env.wait_job(job, 20000);
        env.check_job(job);
        check_start_timing(job);
        sgi_report::check(
            job.start_stamp == 64'(first + k * period), name, $sformatf(
            "occurrence %0d START_STAMP %0d, expected %0d", k, job.start_stamp, first + k * period
            ));
        env.chan_rd(c, R_START_TIME_LO, lo);
        env.chan_rd(c, R_START_TIME_HI, hi);
        sgi_report::check({hi, lo} == 64'(first + (k + 1) * period), name, $sformatf(
                          "START_TIME %0d after occurrence %0d, expected %0d",
                          {
                            hi, lo
                          },
                          k,
                          first + (k + 1) * period
                          ));
        if (k < 2) begin
          sgi_job next = new_job(
              $sformatf("periodic%0d", k + 1), c, job.prog, job.base, RES_CORE_MODE
          );
          next.start_cycle = now_cycle();
          env.arm_job(next);
          job = next;
        end
      end
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data == 0, name, $sformatf("MISSED_COUNT %0d without a miss", data));
    end

    // Catch-up from a start time ten and a half periods in the past
    env.chan_wr(c, R_CTRL, CTRL_ABORT);
    env.wr(A_PREP_LEAD, 200);
    begin
      sgi_job job;
      longint short_period = 2000;
      longint past;
      longint expect_next;
      while (timer_now() < 12 * short_period) env.wait_cycles(100);
      past = timer_now() - 10 * short_period - short_period / 2;
      expect_next = past + 11 * short_period;
      job = timed_job("catchup", c, past, 1, 32'(short_period));
      job.expect_cause = CA_START_MISSED;
      job.expect_outcome = OC_MISSED;
      env.arm_timed(job);
      env.wait_job(job, 5000);
      // One more occurrence only
      env.chan_wr(c, R_CTRL, CTRL_TIMED_EN);
      env.check_job(job);
      env.chan_rd(c, R_MISSED_COUNT, data);
      env.chan_rd(c, R_START_TIME_LO, lo);
      env.chan_rd(c, R_START_TIME_HI, hi);
      sgi_report::check({hi, lo} == 64'(expect_next), name, $sformatf(
                        "START_TIME %0d after catch-up, expected %0d", {hi, lo}, expect_next));
      sgi_report::check(data == 10, name, $sformatf(
                        "MISSED_COUNT %0d after catch-up, expected 10 skipped occurrences", data));
      result($sformatf("catch-up over 10.5 periods: MISSED_COUNT %0d", data));

      // The next occurrence runs on time
      begin
        sgi_job next = new_job("after_catchup", c, job.prog, job.base, RES_CORE_MODE);
        env.clear_cause(c);
        next.start_cycle = now_cycle();
        env.arm_job(next);
        env.wait_job(next, 20000);
        env.check_job(next);
        sgi_report::check(
            next.start_stamp == 64'(expect_next), name, $sformatf(
            "START_STAMP %0d after catch-up, expected %0d", next.start_stamp, expect_next));
      end
    end
    env.wr(A_PREP_LEAD, 32'(lead));

    // A period shorter than the job: the next occurrence finds the channel busy
    env.chan_wr(c, R_CTRL, CTRL_ABORT);
    env.chan_wr(c, R_MISSED_COUNT, 0);
    begin
      sgi_job job = new_job(
          "busy_period", c, long_scan(c, "long", 4, 16), 40'h41_0000_0000, RES_CORE_MODE
      );
      job.start_time = 64'(timer_now() + 1200);
      job.periodic = 1;
      job.period = 300;
      job.allow_extra = 16'h0004;
      env.arm_timed(job);
      env.wait_state(c, ST_RUN, 5000);
      data = 0;
      while (data == 0 && now_cycle() < job.start_cycle + 20000) begin
        env.chan_rd(c, R_MISSED_COUNT, data);
        env.wait_cycles(20);
      end
      // Stop further occurrences; the running job goes on
      env.chan_wr(c, R_CTRL, 0);
      env.wait_job(job, 40000);
      env.check_job(job);
      env.chan_rd(c, R_MISSED_COUNT, data);
      sgi_report::check(data >= 1, name, "MISSED_COUNT did not count a busy occurrence");
      sgi_report::check(job.cause_reg[CA_START_MISSED] == 1, name,
                        "START_MISSED not posted for a busy occurrence");
      result($sformatf(
             "job of %0d cycles with PERIOD 300: MISSED_COUNT %0d",
             job.post_cycle - job.dispatch_cycle,
             data
             ));
    end

    // PERIOD zero behaves as a one-shot
    begin
      sgi_job job = timed_job("period0", c, timer_now() + 1000, 1, 0);
      env.chan_wr(c, R_MISSED_COUNT, 0);
      env.arm_timed(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      env.chan_rd(c, R_CTRL, data);
      sgi_report::check(data[2] == 0, name, "PERIOD 0 job did not clear TIMED_EN");
    end
    require(env.jobs_checked == 7, "seven periodic jobs checked");
  endtask

  // Admission order: higher priority, then older, then lower channel
  function bit admitted_first(sgi_job a, sgi_job b);
    if (a.prio != b.prio) return a.prio > b.prio;
    if (a.wait_cycle != b.wait_cycle) return a.wait_cycle < b.wait_cycle;
    return a.channel < b.channel;
  endfunction

  task automatic test_power();
    int     holder = 0;
    sgi_job jobs       [$];
    int     order      [$];
    int     seen       [$];
    env.power_check   = 1;
    env.budget_shadow = 100;
    env.wr(A_BUDGET, 100);
    for (int c = 0; c < NCH; c++) begin
      env.agent[c].quiesce.rise_min = 3;
      env.agent[c].isolate.rise_min = 3;
    end
    fork
      watch_admitted();
    join_none

    // A job holding the whole budget in PREP, then ten waiting jobs
    env.agent[holder].quiesce.rise_min = 1500;
    env.agent[holder].quiesce.rise_max = 1500;
    begin
      sgi_job hold = new_job("holder", holder, end_only(), 40'h50_0000_0000, RES_CORE_MODE);
      hold.weight = 100;
      env.start_job(hold);
      jobs.push_back(hold);
    end
    for (int i = 1; i <= 10; i++) begin
      int c = i;
      sgi_job job = new_job(
          $sformatf(
              "prio_ch%0d", c
          ),
          c,
          end_only(),
          40'h50_0000_0000 + 40'(c) * 40'h1000,
          RES_CORE_MODE
      );
      job.weight = 100;
      job.prio   = urand(0, 3);
      env.start_job(job);
      jobs.push_back(job);
    end
    finish_jobs(jobs, 100000);

    // Admission order: priority, then age, by the quiesce requests
    begin
      sgi_job sorted[$];
      // Insert each waiting job in admission order
      // A sort() with a negative key is wrong in Verilator, which compares keys as unsigned.
      for (int i = 1; i < jobs.size(); i++) begin
        int at = sorted.size();
        while (at > 0 && admitted_first(jobs[i], sorted[at-1])) at--;
        sorted.insert(at, jobs[i]);
      end
      foreach (sorted[i]) begin
        longint rise = quiesce_rise(sorted[i].channel, sorted[i].start_cycle);
        order.push_back(sorted[i].channel);
        if (i > 0) begin
          longint earlier = quiesce_rise(sorted[i-1].channel, sorted[i-1].start_cycle);
          sgi_report::check(rise > earlier, name, $sformatf(
                            "ch%0d (priority %0d) admitted before ch%0d (priority %0d)",
                            sorted[i].channel,
                            sorted[i].prio,
                            sorted[i-1].channel,
                            sorted[i-1].prio
                            ));
        end
      end
      result($sformatf("admission order by priority and age checked for %0d jobs", sorted.size()));
    end

    // Head-of-line blocking: a light job never passes a heavy head
    jobs.delete();
    begin
      sgi_job a = new_job("running", 12, end_only(), 40'h51_0000_0000, RES_CORE_MODE);
      sgi_job head = new_job("heavy_head", 13, end_only(), 40'h51_0001_0000, RES_CORE_MODE);
      sgi_job light = new_job("light", 14, end_only(), 40'h51_0002_0000, RES_CORE_MODE);
      env.agent[12 % NCH].quiesce.rise_min = 800;
      env.agent[12 % NCH].quiesce.rise_max = 800;
      a.weight = 60;
      head.weight = 50;
      head.prio = 5;
      light.weight = 10;
      light.prio = 2;
      env.start_job(a);
      env.wait_state(12, ST_PREP, 200);
      env.start_job(head);
      env.start_job(light);
      finish_jobs('{a, head, light}, 20000);
      sgi_report::check(quiesce_rise(14, light.start_cycle) > quiesce_rise(13, head.start_cycle),
                        name, "light job admitted while the heavy head waited");
      sgi_report::check(quiesce_rise(13, head.start_cycle) > a.post_cycle - 200, name,
                        "heavy head admitted before the running job released its weight");
      env.agent[12 % NCH].quiesce.rise_min = 3;
      env.agent[12 % NCH].quiesce.rise_max = 8;
    end

    // Weight above BUDGET is dropped
    begin
      sgi_job big = new_job("too_heavy", 15, end_only(), 40'h52_0000_0000, RES_CORE_MODE);
      big.weight = 101;
      big.expect_cause = CA_WEIGHT_ERROR;
      big.skip_pins = 1;
      env.start_job(big);
      env.wait_job(big, 2000);
      env.check_job(big);
    end

    // BUDGET writes while jobs wait and run
    begin
      sgi_job wave[$];
      for (int c = 0; c < 8; c++) begin
        sgi_job job = new_job(
            $sformatf(
                "wave_ch%0d", c
            ),
            c,
            short_scan(
                c, RES_CORE_MODE, $sformatf("wave%0d", c)
            ),
            40'h53_0000_0000 + 40'(c) * 40'h10_0000,
            RES_CORE_MODE
        );
        job.weight = urand(10, 60);
        job.prio   = urand(0, 2);
        env.start_job(job);
        wave.push_back(job);
      end
      repeat (30) begin
        bit [31:0] admitted;
        bit [31:0] rdata;
        bit        refused;
        longint    last;
        int        value = urand(40, 300);
        int        old_budget = env.budget_shadow;
        int        waves = 0;
        foreach (wave[i]) waves += wave[i].weight;
        env.read(A_ADMITTED, admitted);
        if (value >= int'(admitted)) begin
          env.budget_shadow = value > old_budget ? value : old_budget;
          env.apb.transfer(1'b1, A_BUDGET, 32'(value), 4'hF, rdata, refused, last);

          // Accept a refusal only where a job admitted after the read can
          // have taken ADMITTED above the value; BUDGET then keeps its value
          if (refused) begin
            sgi_report::check(value < int'(admitted) + waves, name, $sformatf(
                              "BUDGET write of %0d refused with ADMITTED %0d read before it",
                              value, admitted));
            env.budget_shadow = old_budget;
          end else begin
            env.budget_shadow = value;
          end
        end
        env.wait_cycles(urand(0, 40));
      end
      env.wr(A_BUDGET, 'hFFF);
      env.budget_shadow = 'hFFF;
      finish_jobs(wave, 100000);
    end

    // ABORT meeting admission: sweep the offset
    for (int offset = 0; offset < 8; offset++) begin
      sgi_job a = new_job(
          $sformatf("edge_hold%0d", offset), 4, end_only(), 40'h54_0000_0000, RES_CORE_MODE
      );
      sgi_job b = new_job(
          $sformatf("edge%0d", offset), 5, end_only(), 40'h54_0001_0000, RES_CORE_MODE
      );
      env.wr(A_BUDGET, 100);
      env.budget_shadow = 100;
      env.agent[4 % NCH].quiesce.rise_min = 300;
      env.agent[4 % NCH].quiesce.rise_max = 300;
      a.weight = 100;
      b.weight = 100;
      a.expect_cause = CA_HOST_ABORT;
      b.expect_cause = CA_HOST_ABORT;
      env.start_job(a);
      env.wait_state(4, ST_PREP, 200);
      env.start_job(b);
      fork
        env.abort_job(a);
        begin
          env.wait_cycles(offset);
          env.abort_job(b);
        end
      join
      finish_jobs('{a, b}, 5000);
      env.agent[4 % NCH].quiesce.rise_min = 3;
      env.agent[4 % NCH].quiesce.rise_max = 8;
    end
    env.wr(A_BUDGET, 'hFFF);
    env.budget_shadow = 'hFFF;
    env.expect_reg(A_ADMITTED, 0, "ADMITTED with every channel idle");
    watch_stop = 1;
    env.wait_cycles(10);
    result($sformatf(
           "ADMITTED read %0d times, released weights at most %0d, %0d cycles checked",
           watch_reads,
           env.max_wrstn_weight,
           env.power_checks
           ));
    require(watch_reads > 100 && env.power_checks > 1000, "ADMITTED and pin power checks ran");
  endtask
endclass
