// Environment: models, traces, register access and the job checker

class sgi_env;
  virtual sgi_apb_if  apb_vif;
  virtual sgi_axi_if  axi_vif;
  virtual sgi_wrap_if wrap_vif           [NCH];

  sgi_apb_driver      apb;
  sgi_axi_mem         mem;
  sgi_chan_agent      agent              [NCH];
  sgi_replay          replayer;
  sgi_coverage        coverage;

  // Reset bookkeeping: the timer is zero in out_of_reset_cycle
  longint             reset_from_cycle              = -1;
  longint             out_of_reset_cycle            = 64'h7FFF_FFFF_FFFF_FFFF;
  bit                 rst_low;

  // Pin traces, one frame per cycle from trace_base
  tb_frame_t          trace              [NCH] [$];
  bit                 irq_trace          [  $];
  bit                 trace_started;
  longint             trace_base;

  // Power check through the pins
  bit                 power_check;
  int                 weight_of          [NCH];
  int                 budget_shadow                 = 'hFFF;
  int                 power_checks;
  int                 max_wrstn_weight;

  longint             watchdog_limit                = 200000;
  int                 debug_cycles;
  bit                 watchdog_fired;
  string              test_name;
  int                 jobs_checked;
  int                 worst_abort_latency           = -1;
  longint             last_post          [NCH];
  int                 underrun_expected  [NCH];
  int                 x_reported;
  bit        [31:0]   log_rptr_written;

  function new(virtual sgi_apb_if apb_vif, virtual sgi_axi_if axi_vif);
    this.apb_vif = apb_vif;
    this.axi_vif = axi_vif;
    apb = new(apb_vif);
    mem = new(axi_vif);
    replayer = new(this);
    coverage = new();
    sgi_fill_check::env = this;
    foreach (last_post[c]) last_post[c] = -1;
    void'($value$plusargs("DEBUG_CYCLES=%d", debug_cycles));
  endfunction

  function void build_agents(sgi_wrapper_model wrappers[NCH]);
    for (int c = 0; c < NCH; c++) agent[c] = new(c, wrap_vif[c], wrappers[c]);
  endfunction

  function longint timer_of(longint cycle);
    return cycle - out_of_reset_cycle;
  endfunction

  function longint cycle_of(longint timer);
    return timer + out_of_reset_cycle;
  endfunction

  function bit in_reset(longint n);
    return rst_low || n < out_of_reset_cycle;
  endfunction

  function tb_frame_t frame(int c, longint cycle);
    longint index = cycle - trace_base;
    tb_frame_t empty = '0;
    if (index < 0 || index >= trace[c].size()) return empty;
    return trace[c][index];
  endfunction

  function bit irq_at(longint cycle);
    longint index = cycle - trace_base;
    if (index < 0 || index >= irq_trace.size()) return 1'b0;
    return irq_trace[index];
  endfunction

  function longint last_cycle();
    return trace_base + irq_trace.size() - 1;
  endfunction

  // Clock loops
  task run();
    fork
      forever begin
        @(posedge apb_vif.clk);
        posedge_tick(now_cycle() - 1);
      end
      forever begin
        @(negedge apb_vif.clk);
        for (int c = 0; c < NCH; c++) agent[c].tick_negedge();
      end
    join_none
  endtask

  local function void posedge_tick(longint n);
    // Before the first clock edge a random start state is not yet reset
    bit reset_now = in_reset(n);
    bit first_edge = !trace_started;
    if (first_edge) begin
      trace_started = 1;
      trace_base = n;
    end
    if (debug_cycles > 0 && n < debug_cycles) begin
      $display("[%0d] rst_n %b in_reset %b pready %b rready %b bready %b", n, apb_vif.rst_n,
               reset_now, apb_vif.pready, axi_vif.rready, axi_vif.bready);
    end
    for (int c = 0; c < NCH; c++) trace[c].push_back(sample (c));
    irq_trace.push_back(apb_vif.irq === 1'b1);
    if (reset_now && !first_edge) begin
      if (apb_vif.pready !== 1'b0 || apb_vif.irq !== 1'b0) begin
        sgi_report::fail("reset", "PREADY or IRQ not low in reset");
      end
    end else check_known(n);
    mem.tick(n, reset_now, first_edge);
    for (int c = 0; c < NCH; c++) agent[c].tick_posedge(n, reset_now, first_edge);
    if (!reset_now) check_invariants(n);
    if (n > watchdog_limit && !watchdog_fired) begin
      watchdog_fired = 1;
      sgi_report::fail("watchdog", $sformatf(
                       "test %s still running after %0d cycles", test_name, watchdog_limit));
      $display("TEST FAILED");
      $error("watchdog");
      $finish;
    end
  endfunction

  local function tb_frame_t sample (int c);
    tb_frame_t f;
    virtual sgi_wrap_if w = wrap_vif[c];
    f.wrck = w.wrck;
    f.wrstn = w.wrstn;
    f.sel = w.selectwir;
    f.shift = w.shiftwr;
    f.capt = w.capturewr;
    f.upd = w.updatewr;
    f.wsi = w.wsi;
    f.wpi = w.wpi;
    f.dcmp = w.dcmp;
    f.occ_req = w.occ_req;
    f.pulses = w.occ_pulses;
    f.spacing = w.occ_spacing;
    f.los = w.occ_los;
    f.qreq = w.quiesce_req;
    f.ireq = w.isolate_req;
    f.wso = w.wso;
    f.wpo = w.wpo;
    f.occ_ack = w.occ_ack;
    f.qack = w.quiesce_ack;
    f.iack = w.isolate_ack;
    return f;
  endfunction

  local function void check_known(longint n);
    if (x_reported > 5) return;
    if ($isunknown(
            {
              apb_vif.pready,
              apb_vif.irq,
              axi_vif.arvalid,
              axi_vif.rready,
              axi_vif.awvalid,
              axi_vif.wvalid,
              axi_vif.bready
            }
        )) begin
      x_reported++;
      sgi_report::fail("xcheck", "APB or AXI control output unknown out of reset");
    end
    for (int c = 0; c < NCH; c++) begin
      tb_frame_t f = trace[c][$];
      if ($isunknown(
              {
                f.wrck,
                f.wrstn,
                f.sel,
                f.shift,
                f.capt,
                f.upd,
                f.wsi,
                f.wpi,
                f.dcmp,
                f.occ_req,
                f.qreq,
                f.ireq
              }
          )) begin
        x_reported++;
        sgi_report::fail("xcheck", $sformatf("ch%0d wrapper or handshake output unknown", c));
      end
    end
  endfunction

  // Strobe gating and admitted power, every cycle
  local function void check_invariants(longint n);
    int wrstn_weight = 0;
    for (int c = 0; c < NCH; c++) begin
      tb_frame_t now_f = trace[c][$];
      tb_frame_t prev_f = trace[c].size() > 1 ? trace[c][$-1] : '0;
      if ((now_f.wrck | now_f.sel | now_f.shift | now_f.capt | now_f.upd | now_f.occ_req |
           (|now_f.dcmp)) === 1'b1 && !(prev_f.ireq === 1'b1 && prev_f.iack === 1'b1)) begin
        sgi_report::fail($sformatf("ch%0d", c), $sformatf(
                         "strobe high in cycle %0d without isolation acknowledged in the cycle before (wrck %b sel %b shift %b capt %b upd %b occ %b dcmp %h; before: isolate req %b ack %b)",
                         n,
                         now_f.wrck,
                         now_f.sel,
                         now_f.shift,
                         now_f.capt,
                         now_f.upd,
                         now_f.occ_req,
                         now_f.dcmp,
                         prev_f.ireq,
                         prev_f.iack
                         ));
      end
      if (now_f.wrstn === 1'b1) wrstn_weight += weight_of[c];
    end
    if (power_check) begin
      power_checks++;
      if (wrstn_weight > max_wrstn_weight) max_wrstn_weight = wrstn_weight;
      if (wrstn_weight > budget_shadow) begin
        sgi_report::fail(
            "power", $sformatf(
            "weights of released wrappers %0d above BUDGET %0d", wrstn_weight, budget_shadow));
      end
    end
  endfunction

  // Reset: assert mid-cycle, release mid-cycle
  task reset_block(int cycles);
    @(negedge apb_vif.clk);
    sgi_fill_check::note_reset(now_cycle());
    rst_low = 1;
    log_rptr_written = 0;
    reset_from_cycle = now_cycle();
    out_of_reset_cycle = 64'h7FFF_FFFF_FFFF_FFFF;
    apb.out_of_reset_cycle = out_of_reset_cycle;
    set_rst(1'b0);
    repeat (cycles) @(negedge apb_vif.clk);
    set_rst(1'b1);
    out_of_reset_cycle = now_cycle() + 2;
    apb.out_of_reset_cycle = out_of_reset_cycle;
    rst_low = 0;
  endtask

  function void set_rst(bit value);
    apb_vif.rst_n = value;
  endfunction

  task wait_cycles(int cycles);
    repeat (cycles) @(posedge apb_vif.clk);
  endtask

  task wait_until_cycle(longint cycle);
    while (now_cycle() < cycle) @(posedge apb_vif.clk);
  endtask

  // Register access
  task automatic write(bit [12:0] addr, bit [31:0] data, bit expect_err = 0, output longint last,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit        err;
    apb.transfer(1'b1, addr, data, strb, rdata, err, last);
    sgi_report::check(err == expect_err, "apb", $sformatf(
                      "write %h = %h: PSLVERR %0b, expected %0b", addr, data, err, expect_err));
    if (addr == A_LOG_RPTR && !err) log_rptr_written = data;
  endtask

  task automatic wr(bit [12:0] addr, bit [31:0] data, bit expect_err = 0);
    longint last;
    write(addr, data, expect_err, last);
  endtask

  task automatic read(bit [12:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit     err;
    longint last;
    apb.transfer(1'b0, addr, 0, 4'h0, data, err, last);
    sgi_report::check(err == expect_err, "apb", $sformatf(
                      "read %h: PSLVERR %0b, expected %0b", addr, err, expect_err));
    if (!err) sgi_fill_check::note_read(addr, data, last - 1);
  endtask

  task automatic read_at(bit [12:0] addr, output bit [31:0] data, output longint last);
    bit err;
    apb.transfer(1'b0, addr, 0, 4'h0, data, err, last);
    sgi_report::check(!err, "apb", $sformatf("read %h refused", addr));
    if (!err) sgi_fill_check::note_read(addr, data, last - 1);
  endtask

  task automatic expect_reg(bit [12:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    read(addr, data);
    sgi_report::check(data == expected, "reg", $sformatf(
                      "%s (%h) read %h, expected %h", what, addr, data, expected));
  endtask

  task automatic chan_wr(int c, bit [7:0] offset, bit [31:0] data, bit expect_err = 0);
    wr(chan_addr(c, offset), data, expect_err);
  endtask

  task automatic chan_rd(int c, bit [7:0] offset, output bit [31:0] data);
    read(chan_addr(c, offset), data);
  endtask

  task automatic chan_state(int c, output int state);
    bit [31:0] data;
    chan_rd(c, R_STATUS, data);
    state = int'(data[2:0]);
  endtask

  // Poll STATUS until the channel reaches a state
  task automatic wait_state(int c, int state, int max_cycles = 100000);
    int     seen;
    longint limit = now_cycle() + max_cycles;
    forever begin
      chan_state(c, seen);
      if (seen == state) return;
      if (now_cycle() > limit) begin
        sgi_report::fail("wait", $sformatf(
                         "ch%0d did not reach %s within %0d cycles (STATE %s)",
                         c,
                         state_name(
                             state
                         ),
                         max_cycles,
                         state_name(
                             seen
                         )
                         ));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // Set-up writes and the program image
  task automatic setup_job(sgi_job job);
    int c = job.channel;
    mem.write_words(job.base, job.prog.words);
    chan_wr(c, R_PROG_BASE_LO, job.base[31:0] & 32'hFFFF_FFFC);
    chan_wr(c, R_PROG_BASE_HI, 32'(job.base[39:32]));
    chan_wr(c, R_PROG_LEN, 32'(job.prog_len));
    chan_wr(c, R_MODE, 32'(job.mode) | (job.crc_en ? MODE_CRC_EN : 0) |
                          (job.self_test ? MODE_SELF_TEST : 0));
    if (job.crc_en) begin
      chan_wr(c, R_PROG_CRC, job.prog_crc);
      chan_wr(c, R_VERIFY_LEAD, job.verify_lead);
    end
    chan_wr(c, R_POWER, 32'(job.weight & 'hFF) | (32'(job.prio & 'hF) << 16));
    chan_wr(c, R_START_LEVEL, 32'(job.start_level));
    chan_wr(c, R_LOG_CAP, 32'(job.log_cap));
    chan_wr(c, R_CAUSE_EN, 32'(job.cause_en));
    if (job.timed) begin
      chan_wr(c, R_START_TIME_LO, job.start_time[31:0]);
      chan_wr(c, R_START_TIME_HI, job.start_time[63:32]);
      chan_wr(c, R_PERIOD, job.period);
    end
    weight_of[c] = job.weight;
  endtask

  function void arm_job(sgi_job job);
    int c = job.channel;
    if (last_post[c] >= 0) check_quiet(c, last_post[c], now_cycle() - 1);
    job.wrapper_at_start = agent[c].wrapper.clone();
    job.log_rptr_at_arm = log_rptr_written;
    agent[c].relaxed = 0;
    sgi_fill_check::note_job(job);
  endfunction

  task automatic start_job(sgi_job job);
    longint last;
    setup_job(job);
    clear_cause(job.channel);
    arm_job(job);
    write(chan_addr(job.channel, R_CTRL), CTRL_START, 0, last);
    job.start_cycle = last;
    job.wait_cycle  = last + 1;
  endtask

  // Clear the channel's CAUSE bits so that each job's bits can be checked alone
  task automatic clear_cause(int c);
    chan_wr(c, R_CAUSE, ALL_CAUSES);
  endtask

  task automatic abort_job(sgi_job job);
    longint last;
    write(chan_addr(job.channel, R_CTRL), CTRL_ABORT, 0, last);
    if (job.abort_cycle < 0) job.abort_cycle = last;
    agent[job.channel].relaxed = 1;
  endtask

  // Wait until the job's outcome is posted: IDLE with an END_STAMP after its start
  task automatic wait_job(sgi_job job, int max_cycles = 200000);
    bit [31:0] status;
    bit [31:0] stamp;
    longint    limit = now_cycle() + max_cycles;
    forever begin
      chan_rd(job.channel, R_STATUS, status);
      if (status[2:0] == ST_IDLE && status[5:4] != OC_NONE) begin
        chan_rd(job.channel, R_END_STAMP_LO, stamp);
        if (longint'(stamp) > timer_of(job.start_cycle)) return;
      end
      if (now_cycle() > limit) begin
        sgi_report::fail(job.name, $sformatf(
                         "no outcome within %0d cycles (STATUS %h)", max_cycles, status));
        return;
      end
      wait_cycles(16);
    end
  endtask

  // Arm a timed job; it enters WAIT on its own
  task automatic arm_timed(sgi_job job);
    longint last;
    job.timed = 1;
    setup_job(job);
    clear_cause(job.channel);
    arm_job(job);
    if (job.start_in >= 0) begin
      job.start_time = 64'(timer_of(now_cycle()) + 12 + job.start_in);
      chan_wr(job.channel, R_START_TIME_LO, job.start_time[31:0]);
      chan_wr(job.channel, R_START_TIME_HI, job.start_time[63:32]);
    end
    write(chan_addr(job.channel, R_CTRL), CTRL_TIMED_EN | (job.periodic ? CTRL_PERIODIC : 0), 0,
          last);
    job.start_cycle = last;
  endtask

  task automatic read_results(sgi_job job);
    int        c = job.channel;
    bit [31:0] lo;
    bit [31:0] hi;
    chan_rd(c, R_STATUS, job.status);
    chan_rd(c, R_CAUSE, job.cause_reg);
    chan_rd(c, R_START_STAMP_LO, lo);
    chan_rd(c, R_START_STAMP_HI, hi);
    job.start_stamp = {hi, lo};
    chan_rd(c, R_END_STAMP_LO, lo);
    chan_rd(c, R_END_STAMP_HI, hi);
    job.end_stamp = {hi, lo};
    chan_rd(c, R_SIG_LO, lo);
    chan_rd(c, R_SIG_HI, hi);
    job.sig = {hi, lo};
    chan_rd(c, R_FAIL_COUNT, job.fail_count);
    chan_rd(c, R_OVERFLOW_COUNT, job.overflow_count);
    chan_rd(c, R_BWAIT_COUNT, job.bwait_count);
    chan_rd(c, R_UNDERRUN_COUNT, job.underrun_count);
    chan_rd(c, R_POLL_ATTEMPTS, job.poll_attempts);
    chan_rd(c, R_POLL_RESP, job.poll_resp);
    chan_rd(c, R_HOLD_COUNT, job.hold_count);
    if (job.crc_en) chan_rd(c, R_CRC_RESULT, job.crc_result);
  endtask

  // PRPG_LO first, so that PRPG_HI returns the half latched with it
  task automatic read_prpg(sgi_job job);
    bit [31:0] lo;
    bit [31:0] hi;
    chan_rd(job.channel, R_PRPG_LO, lo);
    chan_rd(job.channel, R_PRPG_HI, hi);
    job.prpg_state = {hi, lo};
    job.prpg_read  = 1;
  endtask

  // PRPG state after the job where the steps that ran decide it. After a capture timeout the
  // next step may have begun in the abort cycle, so its load and first step are allowed too.
  function void check_prpg_state(sgi_job job, int exp_cause);
    sgi_job_prediction pred = job.pred;
    bit         [63:0] expected[$];
    if (!job.prpg_read || !job.dispatched) return;
    if (exp_cause inside {CA_DONE, CA_ILLEGAL_INSTR, CA_LENGTH_ERROR, CA_CRC_ERROR,
                          CA_POLL_TIMEOUT} && job.abort_step < 0) begin
      if (!pred.prpg_known) return;
      expected.push_back(pred.prpg_final);
    end else if (exp_cause == CA_CAPTURE_TIMEOUT && job.abort_step >= 0) begin
      expected.push_back(pred.steps[job.abort_step].prpg_after);
      for (int n = job.abort_step + 1; n < pred.steps.size(); n++) begin
        sgi_step next = pred.steps[n];
        if (!next.timed()) continue;
        expected.push_back(next.kind == SK_SHIFT && next.prpg ? next.prpg_first :
                           next.prpg_before);
        break;
      end
    end else return;
    sgi_report::check(job.prpg_state inside {expected}, job.name, $sformatf(
                      "PRPG %h after the job (%s), expected %h%s", job.prpg_state,
                      cause_name(exp_cause), expected[0],
                      expected.size() > 1 ? $sformatf(" or %h", expected[1]) : ""));
  endfunction

  // Everything low while a channel has no job
  function void check_quiet(int c, longint from, longint to);
    for (longint cycle = from; cycle <= to; cycle++) begin
      tb_frame_t f = frame(c, cycle);
      if (in_reset(cycle)) continue;
      if ({f.wrck, f.wrstn, f.sel, f.shift, f.capt, f.upd, f.wsi, f.wpi, f.dcmp, f.occ_req, f.qreq,
           f.ireq} !== '0) begin
        sgi_report::fail($sformatf("ch%0d", c), $sformatf(
                         "output not low while the channel is IDLE, cycle %0d", cycle));
        return;
      end
    end
  endfunction

  // Cycle in which the outcome was posted, from the PRM release
  function longint find_post_cycle(sgi_job job);
    int     c = job.channel;
    longint q_rise = -1;
    longint q_fall = -1;
    for (longint cycle = job.start_cycle; cycle <= last_cycle(); cycle++) begin
      tb_frame_t f = frame(c, cycle);
      tb_frame_t p = frame(c, cycle - 1);
      if (f.qreq && !p.qreq && q_rise < 0) q_rise = cycle;
      if (q_rise >= 0 && !f.qreq && p.qreq) q_fall = cycle;
      if (q_fall >= 0 && !f.qack) return cycle + 1;
    end
    return -1;
  endfunction


  // Full check of a finished job
  task automatic check_job(sgi_job job);
    int c = job.channel;
    read_results(job);
    job.predict();
    if (job.pred.uses_prpg || job.check_prpg) read_prpg(job);
    job.dispatch_cycle = cycle_of(longint'(job.start_stamp));
    job.dispatched = job.dispatch_cycle > job.start_cycle;
    job.post_cycle = job.self_test ? irq_post_cycle(job) : find_post_cycle(job);
    if (job.crc_en && !job.dispatched) check_verify_exit(job);
    if (job.self_test) begin
      check_self_test_pins(job);
      check_self_test_data(job);
    end
    if (job.dispatched && !job.skip_pins && !job.self_test) replayer.replay(job);
    else if (!job.dispatched) check_not_run(job);
    check_outcome(job);
    coverage.sample_job(job);
    last_post[c] = job.post_cycle >= 0 ? job.post_cycle : now_cycle() - 1;
    jobs_checked++;
  endtask

  // A job that ends in VERIFY makes no PRM request. Its posting cycle is found from irq_o,
  // which rises two cycles after the outcome is posted when the cause is enabled.
  function void check_verify_exit(sgi_job job);
    longint irq_rise = -1;
    for (longint cycle = job.start_cycle; cycle <= last_cycle(); cycle++) begin
      tb_frame_t f = frame(job.channel, cycle);
      if (f.qreq === 1'b1 || f.ireq === 1'b1 || f.wrstn === 1'b1) begin
        sgi_report::fail(job.name, $sformatf(
                         "PRM request or WRSTN released in cycle %0d of a job that ended in VERIFY",
                         cycle));
        break;
      end
    end
    if (job.post_cycle >= 0 || (job.cause_en & ~job.allow_extra) == 0) return;
    for (longint cycle = job.start_cycle + 1; cycle <= last_cycle(); cycle++) begin
      if (irq_at(cycle) && !irq_at(cycle - 1)) begin
        irq_rise = cycle;
        break;
      end
    end
    if (irq_rise >= 0) job.post_cycle = irq_rise - 2;
  endfunction

  // Posting cycle of a job without a PRM release: irq_o rises two cycles after it, when the
  // cause is enabled and no other channel holds irq_o high
  function longint irq_post_cycle(sgi_job job);
    if ((job.cause_en & ~job.allow_extra) == 0) return -1;
    for (longint cycle = job.start_cycle + 1; cycle <= last_cycle(); cycle++) begin
      if (irq_at(cycle) && !irq_at(cycle - 1)) return cycle - 2;
    end
    return -1;
  endfunction

  // Self-test pins: no PRM or OCC request, WRSTN asserted, strobes and dcmp_o low
  function void check_self_test_pins(sgi_job job);
    longint last = job.post_cycle >= 0 ? job.post_cycle + 2 : last_cycle();
    tb_frame_t previous = frame(job.channel, job.start_cycle);
    for (longint cycle = job.start_cycle; cycle <= last; cycle++) begin
      tb_frame_t f = frame(job.channel, cycle);
      if ({f.qreq, f.ireq, f.occ_req, f.wrstn, f.wrck, f.sel, f.shift, f.capt, f.upd, f.dcmp} !==
          '0) begin
        sgi_report::fail(job.name, $sformatf(
                         "self-test cycle %0d (%0d after START_STAMP): qreq %b ireq %b occ %b wrstn %b wrck %b sel %b shift %b capt %b upd %b dcmp %h, all expected low",
                         cycle,
                         cycle - job.dispatch_cycle,
                         f.qreq,
                         f.ireq,
                         f.occ_req,
                         f.wrstn,
                         f.wrck,
                         f.sel,
                         f.shift,
                         f.capt,
                         f.upd,
                         f.dcmp
                         ));
        job.pin_mismatches++;
        return;
      end
      if (f.wsi !== previous.wsi || f.wpi !== previous.wpi) job.data_moves++;
      previous = f;
      job.pin_cycles_checked++;
    end
    sgi_report::check(job.pin_cycles_checked > 0, job.name, "no self-test cycle on the pins");
  endfunction

  // WSI and WPI of a self-test job follow the schedule from START_STAMP + 4. A boundary wait or
  // a collect hold moves the schedule by an amount the pins cannot show, so such jobs are left
  // to their results.
  function void check_self_test_data(sgi_job job);
    tb_expect_t e;
    int         c = job.channel;
    longint     cyc = job.dispatch_cycle + 4;
    if (!job.dispatched || job.abort_cycle >= 0 || job.bwait_count != 0 ||
        job.hold_count != 0 || !(job.cause() inside {CA_DONE, CA_POLL_TIMEOUT})) begin
      return;
    end

    // Check nothing moves before the first step
    for (longint cycle = job.start_cycle + 1; cycle < cyc; cycle++) begin
      tb_frame_t f = frame(c, cycle);
      if ({f.wsi, f.wpi} !== '0) begin
        sgi_report::fail(job.name, $sformatf(
                         "WSI %b WPI %h in cycle %0d, before the first step at START_STAMP + 4",
                         f.wsi, f.wpi, cycle));
        return;
      end
    end

    // Walk the timed steps
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      if (!step.timed()) continue;
      for (int j = 0; j < step.length(); j++) begin
        tb_frame_t f = frame(c, cyc + j);
        sgi_replay::step_frame(step, j, e);
        if ((e.wsi_care && f.wsi !== e.wsi) || ((f.wpi ^ e.wpi) & e.wpi_care) !== 32'h0) begin
          sgi_report::fail(job.name, $sformatf(
                           "cycle %0d (dispatch+%0d), cycle %0d of %s: WSI %b WPI %h, expected WSI %b/%b WPI %h/%h",
                           cyc + j, cyc + j - job.dispatch_cycle, j, step.describe(), f.wsi, f.wpi,
                           e.wsi, e.wsi_care, e.wpi, e.wpi_care));
          job.pin_mismatches++;
          return;
        end
        job.data_cycles_checked++;
      end
      cyc += step.length();
    end
  endfunction

  // A job that never dispatched moves no strobe
  function void check_not_run(sgi_job job);
    longint limit = job.post_cycle >= 0 ? job.post_cycle : last_cycle();
    for (longint cycle = job.start_cycle; cycle <= limit; cycle++) begin
      tb_frame_t f = frame(job.channel, cycle);
      if ({f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.wsi, f.wpi, f.dcmp} !== '0) begin
        sgi_report::fail(job.name, $sformatf(
                         "strobe, data or dcmp_o high in cycle %0d of a job that never dispatched",
                         cycle));
        return;
      end
    end
  endfunction

  function void check_outcome(sgi_job job);
    int                  exp_outcome;
    int                  exp_cause;
    int                  exp_verdict;
    tb_cause_vec_t       exp_bits;
    string               who = job.name;
    sgi_rsp_model        rsp = job.pred.rsp;
    exp_cause = job.effective_cause >= 0 ? job.effective_cause : job.pred.cause;
    if (job.expect_cause >= 0) exp_cause = job.expect_cause;
    exp_outcome = exp_cause == CA_DONE ? OC_DONE : (exp_cause == CA_START_MISSED ? OC_MISSED :
                                                    OC_ABORTED);
    if (job.expect_outcome >= 0) exp_outcome = job.expect_outcome;
    exp_verdict = exp_outcome == OC_DONE ? (rsp.fail_count != 0 ? VD_FAIL : VD_PASS) : VD_NONE;
    if (!job.dispatched && exp_cause == CA_DONE) begin
      sgi_report::fail(who, "job reported DONE without a dispatch after its start");
    end

    sgi_report::check(job.state() == ST_IDLE, who, $sformatf(
                      "STATE %s after the outcome", state_name(job.state())));
    sgi_report::check(
        job.outcome() == exp_outcome, who, $sformatf(
        "OUTCOME %s, expected %s", outcome_name(job.outcome()), outcome_name(exp_outcome)));
    sgi_report::check(job.cause() == exp_cause, who, $sformatf(
                      "STATUS.CAUSE %s, expected %s", cause_name(job.cause()), cause_name(exp_cause)
                      ));
    if (job.crc_en && job.pass_result) begin
      sgi_report::check(job.crc_result == job.pred.pass_crc, who, $sformatf(
                        "CRC_RESULT %h, expected %h from the pass", job.crc_result,
                        job.pred.pass_crc));
    end
    if (job.skip_results) return;
    sgi_report::check(job.verdict() == exp_verdict, who, $sformatf(
                      "VERDICT %0d, expected %0d", job.verdict(), exp_verdict));
    exp_bits = tb_cause_vec_t'(1 << exp_cause);
    if (exp_verdict == VD_FAIL) exp_bits[CA_FAIL] = 1;
    if (job.truncated()) exp_bits[CA_LOG_TRUNCATED] = 1;
    if (job.expect_corrected) exp_bits[CA_ECC_CORRECTED] = 1;
    if (job.self_test) begin
      bit [31:0] prm_causes = (32'h1 << CA_CAPTURE_TIMEOUT) | (32'h1 << CA_QUIESCE_TIMEOUT) |
          (32'h1 << CA_ISOLATE_TIMEOUT) | (32'h1 << CA_ISOLATION_LOST);
      sgi_report::check((job.cause_reg & prm_causes) == 0, who, $sformatf(
                        "CAUSE %h holds a PRM or OCC cause in a self-test job", job.cause_reg));
    end
    sgi_report::check(
        (job.cause_reg & ~32'(job.allow_extra)) == 32'(exp_bits), who, $sformatf(
        "CAUSE %h, expected %h (extra bits allowed %h)", job.cause_reg, exp_bits, job.allow_extra));
    if (job.post_cycle >= 0 && job.end_stamp != 64'(timer_of(job.post_cycle))) begin
      for (longint cycle = job.post_cycle - 4; cycle <= job.post_cycle + 3; cycle++) begin
        tb_frame_t f = frame(job.channel, cycle);
        $display("  %s cycle %0d timer %0d: qreq %b qack %b ireq %b iack %b wrstn %b irq %b", who,
                 cycle, timer_of(cycle), f.qreq, f.qack, f.ireq, f.iack, f.wrstn, irq_at(cycle));
      end
    end
    if (job.post_cycle >= 0) begin
      sgi_report::check(job.end_stamp == 64'(timer_of(job.post_cycle)), who, $sformatf(
                        "END_STAMP %0d, expected %0d from the PRM release",
                        job.end_stamp,
                        timer_of(
                            job.post_cycle
                        )
                        ));
      // CAUSE reads show the outcome from the cycle after posting, and irq_o follows a cycle later
      if ((job.cause_en & exp_bits) != 0) begin
        sgi_report::check(
            irq_at(job.post_cycle + 2), who, $sformatf(
            "irq_o low two cycles after the outcome was posted (%0d)", job.post_cycle + 2));
      end
    end

    // Results of jobs whose responses are fully known
    if (job.dispatched && exp_cause inside {CA_DONE, CA_ILLEGAL_INSTR, CA_LENGTH_ERROR,
                                           CA_CAPTURE_TIMEOUT, CA_CRC_ERROR}) begin
      bit [63:0] exp_sig = rsp.sig;
      int        exp_fails = rsp.fail_count;
      if (job.abort_step >= 0) begin
        exp_sig   = job.pred.steps[job.abort_step+1].sig_before;
        exp_fails = job.pred.steps[job.abort_step+1].fails_before;
      end
      sgi_report::check(job.sig == exp_sig, who, $sformatf("SIG %h, expected %h", job.sig, exp_sig
                        ));
      sgi_report::check(job.fail_count == 32'(exp_fails), who, $sformatf(
                        "FAIL_COUNT %0d, expected %0d", job.fail_count, exp_fails));
    end
    check_prpg_state(job, exp_cause);
    // POLL registers hold the latest POLL of the steps that ran in full
    if (job.dispatched && exp_cause inside {CA_DONE, CA_ILLEGAL_INSTR, CA_LENGTH_ERROR,
                                           CA_CAPTURE_TIMEOUT, CA_POLL_TIMEOUT, CA_CRC_ERROR}) begin
      int        exp_attempts = job.pred.poll_attempts;
      bit [31:0] exp_resp = job.pred.poll_resp;
      if (job.abort_step >= 0) begin
        exp_attempts = job.pred.steps[job.abort_step+1].poll_attempts_before;
        exp_resp = job.pred.steps[job.abort_step+1].poll_resp_before;
      end
      sgi_report::check(job.poll_attempts == 32'(exp_attempts), who, $sformatf(
                        "POLL_ATTEMPTS %0d, expected %0d", job.poll_attempts, exp_attempts));
      sgi_report::check(job.poll_resp == exp_resp, who, $sformatf(
                        "POLL_RESP %h, expected %h", job.poll_resp, exp_resp));
      if (!job.skip_pins && !job.self_test) begin
        sgi_report::check(job.hold_count == 32'(job.holds_seen), who, $sformatf(
                          "HOLD_COUNT %0d, collect-hold cycles seen on the pins %0d",
                          job.hold_count,
                          job.holds_seen
                          ));
      end
    end
    if (!job.pred.has_collect) begin
      sgi_report::check(job.hold_count == 0, who, $sformatf(
                        "HOLD_COUNT %0d in a job without COLLECT", job.hold_count));
    end
    if (job.pred.rsp.records.size() == 0) begin
      sgi_report::check(job.overflow_count == 0 && !job.truncated(), who, $sformatf(
                        "OVERFLOW_COUNT %0d TRUNCATED %0b without fail records",
                        job.overflow_count,
                        job.truncated()
                        ));
    end
    // A self-test program held whole in the ring by its first fill never waits at a boundary
    if (job.dispatched && job.self_test && job.pred.num_lines <= TB_RING_LINES) begin
      sgi_report::check(job.bwait_count == 0, who, $sformatf(
                        "BWAIT_COUNT %0d for a self-test program of %0d lines in the ring",
                        job.bwait_count, job.pred.num_lines));
    end
    if (job.dispatched && !job.self_test)
      sgi_report::check(job.bwait_count == 32'(job.waits_seen), who, $sformatf(
                        "BWAIT_COUNT %0d, pattern boundary waits seen on the pins %0d",
                        job.bwait_count,
                        job.waits_seen
                        ));
    sgi_report::check(
        job.underrun_count == 32'(underrun_expected[job.channel]), who, $sformatf(
        "UNDERRUN_COUNT %0d, expected %0d", job.underrun_count, underrun_expected[job.channel]));
  endfunction

  // Log ring contents against each job's predicted records
  task automatic check_log(sgi_job jobs[$], bit [39:0] ring_base, int size_log2,
                           bit [31:0] wptr_before, bit enabled);
    bit     [ 31:0] wptr;
    bit             ring_may_fill;
    bit     [127:0] per_channel                             [NCH] [$];
    int             consumed                                [NCH];
    longint         ring_records = longint'(1) << size_log2;
    read(A_LOG_WPTR, wptr);
    for (bit [31:0] n = wptr_before; n != wptr; n++) begin
      bit [ 39:0] addr = ring_base + 40'(16 * (longint'(n) % ring_records));
      bit [127:0] rec = mem.read_line(addr);
      int         ch = int'(rec[27:24]);
      if (ch < NCH) per_channel[ch].push_back(rec);
      else sgi_report::fail("log", $sformatf("record %0d names channel %0d", n, ch));
    end

    ring_may_fill = ring_could_fill(jobs, wptr, size_log2);
    foreach (jobs[j]) begin
      sgi_job         job = jobs[j];
      int             c = job.channel;
      int             predicted = job.pred.rsp.records.size();
      int             logged = enabled ? predicted - int'(job.overflow_count) : 0;
      bit     [127:0] seen                                           [$];
      if (!enabled) begin
        int data_records = job.pred.rsp.data_records;
        sgi_report::check(job.overflow_count == 32'(data_records), job.name, $sformatf(
                          "OVERFLOW_COUNT %0d with the log off, expected the %0d DATA records",
                          job.overflow_count,
                          data_records
                          ));
        sgi_report::check(job.truncated() == (data_records > 0), job.name, $sformatf(
                          "TRUNCATED %0b with the log off and %0d DATA records",
                          job.truncated(),
                          data_records
                          ));
      end
      if (logged < 0 || logged > predicted) begin
        sgi_report::fail(
            job.name, $sformatf(
            "OVERFLOW_COUNT %0d with %0d predicted records", job.overflow_count, predicted));
        continue;
      end
      sgi_report::check(logged <= job.log_cap, job.name, $sformatf(
                        "%0d records logged, cap %0d", logged, job.log_cap));
      sgi_report::check(job.truncated() == (job.overflow_count != 0), job.name,
                        "TRUNCATED does not match OVERFLOW_COUNT");
      while (seen.size() < logged && consumed[c] < per_channel[c].size()) begin
        seen.push_back(per_channel[c][consumed[c]++]);
      end
      if (seen.size() < logged) begin
        sgi_report::fail(job.name, $sformatf(
                         "log holds %0d records of the job, OVERFLOW_COUNT leaves %0d",
                         seen.size(),
                         logged
                         ));
      end
      job.logged = logged;
      if (!enabled) continue;
      if (check_records(job, seen, data_loss_allowed(job, seen.size(), ring_may_fill)) == 0) begin
        coverage.sample_logged(job, job.pred.rsp.first_double);
      end
    end
    foreach (per_channel[c]) begin
      sgi_report::check(consumed[c] == per_channel[c].size(), "log", $sformatf(
                        "ch%0d has %0d records in the log, jobs account for %0d",
                        c,
                        per_channel[c].size(),
                        consumed[c]
                        ));
    end
  endtask

  // The ring can have been full in a job only if the records written by now fill it from the
  // lowest LOG_RPTR that the jobs were armed with
  function bit ring_could_fill(sgi_job jobs[$], bit [31:0] wptr, int size_log2);
    bit [31:0] rptr_low = wptr;
    foreach (jobs[j]) begin
      if (wptr - jobs[j].log_rptr_at_arm > wptr - rptr_low) rptr_low = jobs[j].log_rptr_at_arm;
    end
    return longint'(wptr - rptr_low) >= (longint'(1) << size_log2);
  endfunction

  // A DATA record can be lost at the cap, at a full ring or after a write error
  function bit data_loss_allowed(sgi_job job, int logged, bit ring_may_fill);
    return logged >= job.log_cap || ring_may_fill || job.cause_reg[CA_LOG_ERROR];
  endfunction

  function bit same_record(sgi_job job, bit [127:0] seen, int index);
    bit [127:0] expected = job.pred.rsp.records[index];
    bit [127:0] care = {128{1'b1}};
    // Response lanes at or above the port width are not specified
    if (expected[31:28] == 2) care[127:96] = low_mask(job.pred.rsp.record_width[index]);
    return (seen & care) == (expected & care);
  endfunction

  // The logged records of a job are its predicted records in order, without every fail record
  // from the first one left out, and cut after the first DATA record left out. Which fail
  // record was dropped first depends on the bus, and the log shows it: it ends the common
  // prefix. Returns the number of records that break the rule.
  function int check_records(sgi_job job, bit [127:0] seen[$], bit data_loss);
    sgi_rsp_model rsp = job.pred.rsp;
    int           predicted = rsp.records.size();
    int           prefix = 0;
    int           next;
    int           errors = 0;
    int           data_logged = 0;

    // Find the common prefix
    while (prefix < seen.size() && prefix < predicted &&
           same_record(job, seen[prefix], prefix)) begin
      prefix++;
    end
    job.log_prefix = prefix;
    job.data_after_drop = 0;
    if (prefix == predicted) return 0;

    // Judge the first record left out
    if (rsp.records[prefix][31:28] == 3) begin
      if (prefix < seen.size()) begin
        errors++;
        sgi_report::fail(job.name, $sformatf(
                         "log record %0d: %h, expected the DATA record %h",
                         prefix,
                         seen[prefix],
                         rsp.records[prefix]
                         ));
      end else if (!data_loss) begin
        errors++;
        sgi_report::fail(job.name, $sformatf(
                         "DATA record %0d of %0d left out below the cap, with room in the ring and no write error",
                         prefix,
                         predicted
                         ));
      end
      return errors;
    end
    if (rsp.record_collected[prefix] && !data_loss) begin
      errors++;
      sgi_report::fail(job.name, $sformatf(
                       "fail record %0d of a collected cycle left out first, with no cap, full ring or write error to drop it",
                       prefix));
    end

    // Match the DATA records behind it, in order, until one is left out
    next = prefix;
    for (int i = prefix + 1; i < predicted && errors == 0; i++) begin
      if (rsp.records[i][31:28] != 3) continue;
      if (next >= seen.size()) begin
        if (!data_loss) begin
          errors++;
          sgi_report::fail(job.name, $sformatf(
                           "DATA record %0d left out behind the fail record %0d, below the cap, with room in the ring and no write error",
                           i,
                           prefix
                           ));
        end
        break;
      end
      if (!same_record(job, seen[next], i)) begin
        errors++;
        sgi_report::fail(job.name, $sformatf(
                         "log record %0d: %h, expected %h, or the DATA record %0d (%h) if the fail record %0d was left out",
                         next,
                         seen[next],
                         rsp.records[next],
                         i,
                         rsp.records[i],
                         prefix
                         ));
      end
      next++;
      data_logged++;
    end
    if (errors == 0 && next < seen.size()) begin
      errors++;
      sgi_report::fail(job.name, $sformatf(
                       "log record %0d: %h, expected %h, or no record if the fail record %0d was left out",
                       next,
                       seen[next],
                       rsp.records[next],
                       prefix
                       ));
    end
    if (errors == 0) begin
      job.data_after_drop = data_logged;
      if (data_logged > 0) coverage.sample_data_after_drop(job);
    end
    return errors;
  endfunction

endclass
