// Fetch path cases at the top level

class sgi_test_fetch extends sgi_test_review;
  localparam int VICTIM = 0;
  localparam int WAVES = 8;
  // Read IDs that running channels may hold; the rest are the fill reserve
  localparam int RUN_SLOTS = TB_NUM_SLOTS - sgi_pkg::FILL_SLOTS;
  localparam int BANKS = 4;
  localparam longint FAR = 64'h7FFF_FFFF_FFFF;
  localparam bit [39:0] BASE = 40'hD0_0000_0000;
  localparam bit [39:0] STRIDE = 40'h100_0000;

  sgi_job jobs[NCH];
  int     waves_done;
  bit     steer_stop;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "worst_bank_run": test_worst_bank_run();
      default: super.body();
    endcase
  endtask

  // Helpers

  // Channel whose program holds an address, or -1
  function int owner(bit [39:0] addr);
    if (addr < BASE || addr >= BASE + STRIDE * NCH) return -1;
    return int'((addr - BASE) / STRIDE);
  endfunction

  // Ring bank of a program line of a channel's job
  function int bank_of(int c, bit [35:0] line);
    return int'((line - jobs[c].base[39:4]) % BANKS);
  endfunction

  // Sixteen lanes at a divide, on a wrapper of sixteen chains of 64
  function sgi_program paced_program(int c, int patterns, int divide);
    sgi_gen_cfg cfg = new();
    void'(fresh_wrapper(c, 16, 64, c + 41));
    if (!cfg.randomize()) sgi_report::fail(name, "program settings did not randomize");

    // Fix the settings after the draw, as the delivery programs do
    cfg.mode = 0;
    cfg.divide = divide;
    cfg.extra_lanes = 0;
    cfg.wbr_access = 0;
    cfg.atspeed_pct = 0;
    cfg.mask_pct = 0;
    cfg.num_patterns = patterns;
    cfg.overlap = 1;
    return scan_program(c, cfg, $sformatf("paced%0d", c));
  endfunction

  // Hold the full bursts of the other channels as the memory takes them,
  // until they fill every read slot that running channels may hold, then
  // return them one beat per burst in turn. Beat k of every burst then writes bank k mod 4, so each round of
  // beats is a run of one write per slot into one bank.
  task automatic steer_waves();
    for (int w = 0; w < WAVES && !steer_stop; w++) begin
      sgi_rd_burst held [$];
      sgi_rd_burst order[$];
      sgi_rd_burst other[$];
      longint      due  [$];
      int          first_index = env.mem.ar_count;

      // Hold the wave's bursts as they are taken
      while (held.size() < RUN_SLOTS && !steer_stop) begin
        @(negedge env.apb_vif.clk);
        foreach (env.mem.rd_pending[i]) begin
          sgi_rd_burst burst = env.mem.rd_pending[i];
          int          c = owner(burst.addr);
          bit          known = 0;
          foreach (held[j]) if (held[j] == burst) known = 1;
          if (known || burst.index < first_index || burst.beat != 0) continue;
          if (c <= VICTIM || burst.len != 15 || bank_of(c, burst.addr[39:4]) != 0) continue;
          burst.ready_cycle = FAR;
          held.push_back(burst);
        end
      end
      if (steer_stop) break;
      for (int k = 0; k < 16; k++) foreach (held[i]) order.push_back(held[i]);
      sgi_report::info(name, $sformatf(
                       "wave %0d: %0d bursts held at cycle %0d, returned in turn",
                       w,
                       held.size(),
                       now_cycle()
                       ));

      // Return one chosen beat per cycle and hold every other burst
      foreach (order[n]) begin
        @(negedge env.apb_vif.clk);
        foreach (env.mem.rd_pending[i]) begin
          sgi_rd_burst burst = env.mem.rd_pending[i];
          bit          known = 0;
          foreach (held[j]) if (held[j] == burst) known = 1;
          foreach (other[j]) if (other[j] == burst) known = 1;
          if (!known) begin
            other.push_back(burst);
            due.push_back(burst.ready_cycle);
          end
          burst.ready_cycle = burst == order[n] ? 0 : FAR;
        end
      end
      @(negedge env.apb_vif.clk);
      foreach (other[i]) other[i].ready_cycle = due[i];
      waves_done++;

      // Let the rings refill, at a varied phase against the victim's reads
      repeat (600 + urand(0, 63)) @(negedge env.apb_vif.clk);
    end
  endtask

  // Runs of beats written into one bank in consecutive cycles
  function void measure_runs(output int longest, output int full_runs);
    longint last_cycle = -2;
    int     last_bank = -1;
    int     run = 0;
    longest = 0;
    full_runs = 0;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      int        c = owner({beat.line, 4'h0});
      int        bank;
      if (c < 0) continue;
      bank = bank_of(c, beat.line);
      run = (bank == last_bank && beat.cycle == last_cycle + 1) ? run + 1 : 1;
      if (run > longest) longest = run;
      if (run == RUN_SLOTS) full_runs++;
      last_bank  = bank;
      last_cycle = beat.cycle;
    end
  endfunction

  // Tests

  // Bursts of fifteen channels returned back to back into one bank, while
  // the victim shifts 16 lanes at divide 2
  task automatic test_worst_bank_run();
    sgi_job all[$];
    int     longest;
    int     full_runs;
    int     seen;
    int     ideal;
    env.mem.lat_min = 100;
    env.mem.lat_max = 150;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.watchdog_limit = 400000;

    // Set up the victim at the delivery rate and the others at half of it
    jobs[VICTIM] = new_job("victim", VICTIM, delivery_program(VICTIM, 110), BASE, RES_CORE_MODE);
    for (int c = 1; c < NCH; c++) begin
      jobs[c] = new_job(
          $sformatf("neighbour%0d", c),
          c,
          paced_program(
              c, 55, 4
          ),
          BASE + STRIDE * c,
          RES_CORE_MODE
      );
    end
    foreach (jobs[c]) begin
      env.setup_job(jobs[c]);
      env.clear_cause(c);
      all.push_back(jobs[c]);
    end
    foreach (jobs[c]) begin
      longint last;
      env.arm_job(jobs[c]);
      env.write(chan_addr(c, R_CTRL), CTRL_START, 0, last);
      jobs[c].start_cycle = last;
    end
    foreach (jobs[c]) env.wait_state(c, ST_RUN, 20000);
    sgi_report::info(name, "every channel runs; steering the returns");

    fork
      steer_waves();
    join_none
    finish_jobs(all, 200000);
    steer_stop = 1;

    // Measure the runs of writes to one bank on the read data channel
    measure_runs(longest, full_runs);
    sgi_report::check(longest == RUN_SLOTS, name, $sformatf(
                      "longest run of writes to one bank %0d, expected %0d", longest, RUN_SLOTS));
    sgi_report::check(full_runs >= 16 * waves_done, name, $sformatf(
                      "%0d runs of %0d writes to one bank in %0d waves, expected %0d per wave",
                      full_runs,
                      RUN_SLOTS,
                      waves_done,
                      16
                      ));
    require(waves_done == WAVES, $sformatf("%0d waves of bank runs", WAVES));

    // Report the victim's delivery, which the replay has checked
    seen = env.replayer.count_shift_periods(
        VICTIM, jobs[VICTIM].first_step_cycle, jobs[VICTIM].end_cycle
    );
    ideal = ideal_shift_periods(jobs[VICTIM], int'(jobs[VICTIM].end_cycle - jobs[VICTIM].first_step_cycle));
    foreach (jobs[c]) begin
      sgi_report::check(jobs[c].cause() == CA_DONE, jobs[c].name, "job did not finish with DONE");
    end
    result($sformatf(
           "longest run of writes to one bank %0d (%0d slots), %0d runs of %0d in %0d waves",
           longest,
           RUN_SLOTS,
           full_runs,
           RUN_SLOTS,
           waves_done
           ));
    result($sformatf(
           "victim: %0d of %0d shift cycles, UNDERRUN_COUNT %0d, BWAIT_COUNT %0d, boundary waits seen %0d",
           seen,
           ideal,
           jobs[VICTIM].underrun_count,
           jobs[VICTIM].bwait_count,
           jobs[VICTIM].waits_seen
           ));
    require(env.jobs_checked == NCH, "sixteen jobs checked");
  endtask
endclass
