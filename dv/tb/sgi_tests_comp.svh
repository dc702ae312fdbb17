// Aborts during compressed loads of the gate-level core

// One compressed shift step of program 0 and the cycle it begins in
typedef struct {
  int     pattern;
  bit     masked;
  longint first;
  int     periods;
  int     divide;
} tb_comp_shift_t;

class sgi_test_comp extends sgi_test_cores;
  localparam bit [3:0] ENABLE = 4'b0010;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "comp_abort": test_comp_abort();
      "comp_isolation": test_comp_isolation();
      default: super.body();
    endcase
  endtask

  // Helpers

  function sgi_core_case first_compressed();
    sgi_core_case comp[$];
    load_cases();
    compressed_cases(comp);
    return comp.size() > 0 ? comp[0] : null;
  endfunction

  // Start program 0 on the good compressed core behind a fresh wrapper
  task automatic start_comp(sgi_core_case data, int c, string job_name, bit [39:0] base,
                            output sgi_job job);
    env.agent[c].wrapper = data.make_wrapper(0, c);
    job = new_job(job_name, c, data.make_program(RES_CORE_MODE), base, RES_CORE_MODE);
    env.start_job(job);
    job.predict();
  endtask

  // Wait mid-cycle for the first strobe of channel c
  task automatic wait_first_strobe(int c, int max_cycles, output longint first);
    longint limit = now_cycle() + max_cycles;
    first = -1;
    while (now_cycle() < limit) begin
      tb_frame_t f;
      @(negedge env.apb_vif.clk);
      f = env.frame(c, now_cycle() - 1);
      if ((f.wrck | f.sel | f.shift | f.capt | f.upd | f.occ_req) === 1'b1) begin
        first = now_cycle() - 1;
        return;
      end
    end
  endtask

  task automatic wait_mid_cycle(longint cycle);
    while (now_cycle() < cycle) @(negedge env.apb_vif.clk);
  endtask

  // Compressed shifts of the schedule from the first step on. The whole program is
  // in the ring before dispatch, so no boundary takes a cycle.
  function void compressed_shifts(sgi_core_case data, sgi_job job, longint first,
                                  ref tb_comp_shift_t loads[$], ref tb_comp_shift_t masked[$]);
    longint cyc = first;
    int     depth = 0;
    loads.delete();
    masked.delete();
    foreach (data.chain_len[i]) if (data.chain_len[i] > depth) depth = data.chain_len[i];
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (!step.timed()) continue;
      if (step.kind == SK_SHIFT && !step.select && step.dcmp_level == ENABLE) begin
        tb_comp_shift_t shift;
        shift.first   = cyc;
        shift.periods = step.count;
        shift.divide  = step.divide;
        shift.masked  = step.mask_mode == 3 && step.count == data.init_cycles;
        if (shift.masked) begin
          shift.pattern = masked.size();
          masked.push_back(shift);
        end else begin
          shift.pattern = loads.size();
          loads.push_back(shift);
          if (step.count != depth) begin
            sgi_report::fail(
                job.name, $sformatf(
                "compressed shift of %0d cycles, the chains are %0d long", step.count, depth));
          end
        end
      end
      cyc += step.length();
    end
    sgi_report::check(masked.size() == data.loads.size() && loads.size() == masked.size() + 1,
                      job.name, $sformatf(
                      "%0d loads and %0d masked shifts in program 0 for %0d patterns",
                      loads.size(),
                      masked.size(),
                      data.loads.size()
                      ));
  endfunction

  // Program 0 again on the same channel and wrapper: PASS with the kyupy signature
  task automatic run_again(sgi_core_case data, int c, string job_name, bit [39:0] base,
                           output sgi_core_run run);
    sgi_job        jobs     [$];
    bit     [31:0] log_from;
    bit     [31:0] log_to;
    run = new(data, RES_CORE_MODE, 0);
    env.read(A_LOG_WPTR, log_from);
    run.job = new_job(job_name, c, data.make_program(RES_CORE_MODE), base, RES_CORE_MODE);
    run.job.cause_en = 16'h2001;
    jobs.push_back(run.job);
    env.start_job(run.job);
    finish_jobs(jobs, 100000);
    check_start_timing(run.job);
    env.check_log(jobs, LOG_BASE, LOG_SIZE_LOG2, log_from, 1);
    env.read(A_LOG_WPTR, log_to);
    check_run(run, c, log_from, log_to);
    env.wr(A_LOG_RPTR, log_to);
    sgi_report::check(run.job.verdict() == VD_PASS, job_name,
                      "good compressed core did not pass after the aborted job");
    sgi_report::check(run.job.pin_mismatches == 0 && run.job.pin_cycles_checked > 0, job_name,
                      $sformatf(
                      "%0d pin mismatches in %0d cycles compared",
                      run.job.pin_mismatches,
                      run.job.pin_cycles_checked
                      ));
  endtask

  // Strobes and dcmp_o low in every cycle after the abort cycle whose previous cycle
  // lacks the isolate request or acknowledge; returns the cycles the rule applied to
  function int check_gated(sgi_job job, longint abort_cycle);
    int gated = 0;
    for (longint cycle = abort_cycle + 1; cycle <= job_last(job); cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      tb_frame_t p = env.frame(job.channel, cycle - 1);
      if (p.ireq === 1'b1 && p.iack === 1'b1) continue;
      gated++;
      if ({f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.dcmp} !== '0) begin
        sgi_report::fail(job.name, $sformatf(
                         "cycle %0d: WRCK %b SelectWIR %b ShiftWR %b CaptureWR %b UpdateWR %b OCC %b dcmp_o %h without isolation in the cycle before",
                         cycle,
                         f.wrck,
                         f.sel,
                         f.shift,
                         f.capt,
                         f.upd,
                         f.occ_req,
                         f.dcmp
                         ));
        break;
      end
    end
    return gated;
  endfunction

  // Cycle of a period and phase within a shift
  function longint cut_cycle(tb_comp_shift_t shift, int period, int phase);
    return shift.first + longint'(period * shift.divide + phase);
  endfunction

  // ABORT written inside compressed loads, then the same program again
  task automatic test_comp_abort();
    string        labels           [4] = '{"early", "middle", "late", "masked"};
    sgi_core_case data;
    int           again_passed = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    data = first_compressed();
    if (data == null) return;
    setup_log();
    foreach (labels[k]) begin
      int             c = 3 * k + 1;
      sgi_job         job;
      sgi_core_run    again;
      longint         first;
      longint         target;
      tb_comp_shift_t loads         [$];
      tb_comp_shift_t masked        [$];
      tb_comp_shift_t shift;
      int             period;
      int             phase;
      start_comp(data, c, $sformatf("abort_%s", labels[k]), 40'h56_0000_0000 + 40'(k) * 40'h10_0000,
                 job);
      job.expect_cause = CA_HOST_ABORT;
      wait_first_strobe(c, 20000, first);
      require(first >= 0, $sformatf("%s: first strobe seen", job.name));
      if (first < 0) begin
        env.abort_job(job);
        env.wait_job(job, 5000);
        continue;
      end
      compressed_shifts(data, job, first, loads, masked);

      // Pick the shift period and the cycle within it
      if (labels[k] == "masked") begin
        shift  = masked[urand(0, masked.size()-1)];
        period = urand(0, shift.periods - 1);
      end else begin
        shift = loads[urand(0, masked.size()-1)];
        case (labels[k])
          "early":  period = urand(0, 2);
          "middle": period = shift.periods / 2;
          default:  period = shift.periods - 1 - urand(0, 1);
        endcase
      end
      phase  = urand(0, shift.divide - 1);
      target = cut_cycle(shift, period, phase);
      sgi_report::info(name, $sformatf(
                       "%s on ch%0d: pattern %0d, %s shift period %0d of %0d, cycle %0d of the period, abort cycle %0d",
                       job.name,
                       c,
                       shift.pattern,
                       shift.masked ? "masked" : "load",
                       period,
                       shift.periods,
                       phase,
                       target
                       ));

      // The abort cycle is the second access cycle of the write
      wait_mid_cycle(target - 3);
      env.abort_job(job);
      sgi_report::check(job.abort_cycle == target, job.name, $sformatf(
                        "abort cycle %0d, planned %0d", job.abort_cycle, target));
      env.wait_job(job, 5000);
      env.check_job(job);
      check_latency(job);

      // Pins around the abort cycle
      begin
        tb_frame_t at = env.frame(c, job.abort_cycle);
        tb_frame_t next = env.frame(c, job.abort_cycle + 1);
        int        wrstn = wrstn_latency(c, job.abort_cycle);
        sgi_report::check(at.shift === 1'b1 && at.sel === 1'b0 && at.dcmp === ENABLE, job.name,
                          $sformatf(
                          "abort cycle %0d not inside a compressed load (ShiftWR %b, SelectWIR %b, dcmp_o %h)",
                          job.abort_cycle,
                          at.shift,
                          at.sel,
                          at.dcmp
                          ));
        sgi_report::check(next.dcmp === 4'h0 && next.wrstn === 1'b0, job.name, $sformatf(
                          "cycle after the abort cycle: dcmp_o %h WRSTN %b, expected 0 and 0",
                          next.dcmp,
                          next.wrstn
                          ));
        check_zero_from(job, job.abort_cycle + 1, "the abort cycle");
        sgi_report::check(job.outcome() == OC_ABORTED && job.cause() == CA_HOST_ABORT, job.name,
                          $sformatf(
                          "OUTCOME %s with %s, expected ABORTED with HOST_ABORT",
                          outcome_name(
                              job.outcome()
                          ),
                          cause_name(
                              job.cause()
                          )
                          ));

        // The same program on the same channel
        run_again(data, c, $sformatf("again_%s", labels[k]),
                  40'h57_0000_0000 + 40'(k) * 40'h10_0000, again);
        if (again.job.verdict() == VD_PASS && again.job.sig == again.expected().sig) again_passed++;
        result($sformatf(
               "%s: pattern %0d, %s shift period %0d of %0d at D = %0d, abort cycle %0d, dcmp_o %h then %h, WRSTN low after %0d cycles; again: VERDICT %0d, SIG %h",
               job.name,
               shift.pattern,
               shift.masked ? "masked" : "load",
               period,
               shift.periods,
               shift.divide,
               job.abort_cycle,
               at.dcmp,
               next.dcmp,
               wrstn,
               again.job.verdict(),
               again.job.sig
               ));
      end
    end
    check_tables();
    require(env.jobs_checked == 2 * $size(labels), "every aborted job and its repeat checked");
    require(runs_checked == $size(labels), "every repeat checked against kyupy");
    result($sformatf(
           "%0d of %0d repeats passed with the kyupy signature", again_passed, $size(labels)));
  endtask

  // Isolate acknowledge dropped inside compressed loads, then the same program again
  task automatic test_comp_isolation();
    string        labels           [2] = '{"load", "masked"};
    sgi_core_case data;
    int           again_passed = 0;
    env.mem.lat_min = 20;
    env.mem.lat_max = 80;
    data = first_compressed();
    if (data == null) return;
    setup_log();
    foreach (labels[k]) begin
      int             c = 5 * k + 6;
      sgi_hs_model    partner = env.agent[c].isolate;
      sgi_job         job;
      sgi_core_run    again;
      longint         first;
      longint         target;
      longint         lost = -1;
      tb_comp_shift_t loads                          [$];
      tb_comp_shift_t masked                         [$];
      tb_comp_shift_t shift;
      int             period;
      int             phase;
      start_comp(data, c, $sformatf("lost_%s", labels[k]), 40'h58_0000_0000 + 40'(k) * 40'h10_0000,
                 job);
      job.expect_cause = CA_ISOLATION_LOST;
      wait_first_strobe(c, 20000, first);
      require(first >= 0, $sformatf("%s: first strobe seen", job.name));
      if (first < 0) begin
        env.abort_job(job);
        env.wait_job(job, 5000);
        continue;
      end
      compressed_shifts(data, job, first, loads, masked);
      if (labels[k] == "masked") begin
        shift  = masked[urand(0, masked.size()-1)];
        period = urand(0, shift.periods - 1);
      end else begin
        shift  = loads[urand(0, masked.size()-1)];
        period = urand(1, shift.periods - 2);
      end
      phase  = urand(0, shift.divide - 1);
      target = cut_cycle(shift, period, phase);
      sgi_report::info(name, $sformatf(
                       "%s on ch%0d: pattern %0d, %s shift period %0d of %0d, cycle %0d of the period, acknowledge low in cycle %0d",
                       job.name,
                       c,
                       shift.pattern,
                       shift.masked ? "masked" : "load",
                       period,
                       shift.periods,
                       phase,
                       target
                       ));

      // The partner drives the acknowledge of the cycle after the one it is given
      wait_mid_cycle(target - 3);
      partner.drop_at = target - 1;
      env.wait_job(job, 5000);
      env.check_job(job);
      partner.drop_at = -1;
      partner.never   = 0;

      // The acknowledge falls while its request is high
      for (longint cycle = first; cycle <= job_last(job); cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        if (f.ireq === 1'b1 && f.iack === 1'b0) begin
          lost = cycle;
          break;
        end
      end
      require(lost >= 0, $sformatf("%s: isolate acknowledge dropped on the pins", job.name));
      if (lost < 0) continue;
      sgi_report::check(lost == target, job.name, $sformatf(
                        "acknowledge low from cycle %0d, planned %0d", lost, target));
      job.abort_cycle = lost;
      check_latency(job);
      begin
        tb_frame_t at = env.frame(c, lost);
        tb_frame_t next = env.frame(c, lost + 1);
        int        gated;
        sgi_report::check(at.shift === 1'b1 && at.sel === 1'b0 && at.dcmp === ENABLE, job.name,
                          $sformatf(
                          "acknowledge fell in cycle %0d outside a compressed load (ShiftWR %b, SelectWIR %b, dcmp_o %h)",
                          lost,
                          at.shift,
                          at.sel,
                          at.dcmp
                          ));
        sgi_report::check(next.dcmp === 4'h0 && next.wrstn === 1'b0, job.name, $sformatf(
                          "cycle after the acknowledge fell: dcmp_o %h WRSTN %b, expected 0 and 0",
                          next.dcmp,
                          next.wrstn
                          ));
        check_zero_from(job, lost + 1, "the acknowledge fell");
        gated = check_gated(job, lost);
        sgi_report::check(gated == int'(job_last(job) - lost), job.name, $sformatf(
                          "isolation acknowledged again after the drop: %0d of %0d cycles gated",
                          gated,
                          job_last(
                              job
                          ) - lost
                          ));
        sgi_report::check(job.outcome() == OC_ABORTED && job.cause() == CA_ISOLATION_LOST, job.name,
                          $sformatf(
                          "OUTCOME %s with %s, expected ABORTED with ISOLATION_LOST",
                          outcome_name(
                              job.outcome()
                          ),
                          cause_name(
                              job.cause()
                          )
                          ));

        // The same program on the same channel
        run_again(data, c, $sformatf("again_%s", labels[k]),
                  40'h59_0000_0000 + 40'(k) * 40'h10_0000, again);
        if (again.job.verdict() == VD_PASS && again.job.sig == again.expected().sig) again_passed++;
        result($sformatf(
               "%s: pattern %0d, %s shift period %0d of %0d at D = %0d, acknowledge low in cycle %0d, dcmp_o %h then %h, strobes and dcmp_o low in %0d gated cycles, WRSTN low after %0d cycles; again: VERDICT %0d, SIG %h",
               job.name,
               shift.pattern,
               shift.masked ? "masked" : "load",
               period,
               shift.periods,
               shift.divide,
               lost,
               at.dcmp,
               next.dcmp,
               gated,
               wrstn_latency(
                   c, lost
               ),
               again.job.verdict(),
               again.job.sig
               ));
      end
    end
    check_tables();
    require(env.jobs_checked == 2 * $size(labels), "every isolation job and its repeat checked");
    require(runs_checked == $size(labels), "every repeat checked against kyupy");
    result($sformatf(
           "%0d of %0d repeats passed with the kyupy signature", again_passed, $size(labels)));
  endtask
endclass
