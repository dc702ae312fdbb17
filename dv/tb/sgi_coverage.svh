// Functional cover points of the top-level tests

typedef class sgi_env;

// Corner cases of the requirements, as seen in the runs
typedef enum int {
  CORNER_UNALIGNED_MID_BURST,
  CORNER_RAGGED_CHAIN,
  CORNER_MASKED_CYCLE,
  CORNER_ABORT_READS_RETURNING,
  CORNER_OVERFLOW_BACKPRESSURE
} tb_corner_e;

// Ring ECC events seen by the top-level tests
typedef enum int {
  ECC_DATA_BIT,
  ECC_CHECK_BIT,
  ECC_UNCORRECTABLE,
  ECC_SEVERAL,
  ECC_INJECT_ONE,
  ECC_INJECT_TWO,
  ECC_ERROR_VERIFY,
  ECC_ERROR_RUN,
  ECC_CORRECTED_VERIFY,
  ECC_MEETS_ABORT
} tb_ecc_event_e;

// Compare self-test jobs whose outcome agreed with the model
typedef enum int {
  SELF_CORE,
  SELF_PATTERN,
  SELF_BIT,
  SELF_SERIAL,
  SELF_PARALLEL,
  SELF_WIDE,
  SELF_POLL_MATCH,
  SELF_POLL_TIMEOUT,
  SELF_COLLECT,
  SELF_LOC,
  SELF_LOS,
  SELF_ABORT_PREP,
  SELF_ABORT_ARMED,
  SELF_ABORT_RUN,
  SELF_CRC,
  SELF_TIMED,
  SELF_FAIL
} tb_self_event_e;

// Logic BIST steps played on the pins as the model gave them
typedef enum int {
  LB_CAPTURE_WRCK,
  LB_CAPTURE_LOC,
  LB_MASK_0,
  LB_MASK_1,
  LB_MASK_3,
  LB_COLLECT,
  LB_K_ONE,
  LB_K_MANY,
  LB_L_ONE,
  LB_PRPG_W1,
  LB_PRPG_W16,
  LB_PRPG_W32,
  LB_PRPG_EXP,
  LB_SELF_TEST,
  LB_PATTERN_MODE,
  LB_BIT_RERUN
} tb_lbist_event_e;

class sgi_coverage;
  sgi_env env;
  // Cycles in which AW or W was valid and not ready
  longint write_stalls[$];
  int     corners_seen[tb_corner_e];
  int     short_runs;
  int     data_after_drop_jobs;
  bit     ecc_seen[tb_ecc_event_e];
  bit     self_seen[tb_self_event_e];
  bit     lbist_seen[tb_lbist_event_e];
  bit     illegal_seen[tb_illegal_e];

  covergroup cg_corner with function sample (int corner);
    cp_corner: coverpoint corner {
      bins unaligned_mid_burst = {CORNER_UNALIGNED_MID_BURST};
      bins ragged_chain = {CORNER_RAGGED_CHAIN};
      bins masked_cycle = {CORNER_MASKED_CYCLE};
      bins abort_reads_returning = {CORNER_ABORT_READS_RETURNING};
      bins overflow_backpressure = {CORNER_OVERFLOW_BACKPRESSURE};
    }
  endgroup

  // PATTERNs with no step between them, right behind a step of at most two cycles
  covergroup cg_run with function sample (int length);
    cp_length: coverpoint length {bins two = {2}; bins few = {[3 : 7]}; bins many = {[8 : $]};}
  endgroup

  covergroup cg_step with function sample (int kind);
    cp_kind: coverpoint kind {
      bins shift = {SK_SHIFT};
      bins capture = {SK_CAPTURE};
      bins update = {SK_UPDATE};
      bins idle = {SK_IDLE};
      bins atspeed = {SK_ATSPEED};
      bins boundary = {SK_BOUNDARY};
      bins misr = {SK_MISR};
      bins check = {SK_CHECK};
      bins poll = {SK_POLL};
      bins prpg = {SK_PRPG};
      bins end_step = {SK_END};
      bins error = {SK_ERROR};
    }
  endgroup

  covergroup cg_shift with function sample (
      int divide, int width, int mask_mode, bit fill, bit rsp, bit par
  );
    cp_divide: coverpoint divide {bins d[] = {[2 : 16]};}
    cp_width: coverpoint width {
      bins one = {1}; bins narrow = {[2 : 8]}; bins middle = {[9 : 16]}; bins wide = {[17 : 32]};
    }
    cp_mask: coverpoint mask_mode {bins m[] = {[0 : 3]};}
    cp_fill: coverpoint fill;
    cp_rsp: coverpoint rsp;
    cp_par: coverpoint par;
    x_mask_fill: cross cp_mask, cp_fill;
  endgroup

  // Capture-follow bits on the pins through a whole capture step
  covergroup cg_follow with function sample (int kind);
    cp_kind: coverpoint kind {bins capture = {0}; bins atspeed_loc = {1}; bins atspeed_los = {2};}
  endgroup

  // Each dcmp_o bit low and high on the pins in RUN, on frames that matched the model
  covergroup cg_dcmp with function sample (int position, bit value);
    cp_bit: coverpoint position {bins b[] = {[0 : 3]};}
    cp_value: coverpoint value;
    x_bit_value: cross cp_bit, cp_value;
  endgroup

  covergroup cg_job with function sample (int mode, int outcome, int cause);
    cp_mode: coverpoint mode {bins m[] = {[0 : 2]};}
    cp_outcome: coverpoint outcome {bins o[] = {[1 : 3]};}
    // RELEASE_TIMEOUT (10) is posted on its own and never ends a job
    cp_cause: coverpoint cause {
      bins c[] = {[0 : 9], 11, 12, 16};
    }
  endgroup

  // How each POLL ended, in jobs whose pins followed the schedule through it
  covergroup cg_poll with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins first_attempt = {0}; bins later_attempt = {1}; bins timeout = {2};
    }
  endgroup

  // Collect hold on the pins, a cycle that gave two records or more, all of them logged, and
  // a DATA record logged behind a fail record that the job left out
  covergroup cg_collect with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins hold = {0}; bins two_records = {1}; bins data_after_fail_drop = {2};
    }
  endgroup

  // Program CRC check: entries, exits of VERIFY and the run's END check
  covergroup cg_crc with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins enter_queued = {0};
      bins enter_timed = {1};
      bins exit_match = {2};
      bins exit_mismatch = {3};
      bins exit_abort = {4};
      bins exit_read_error = {5};
      bins exit_missed = {6};
      bins end_match = {7};
      bins end_mismatch = {8};
      bins match_after_wait_time = {9};
    }
  endgroup

  // Events of one VERIFY cycle that the cause order decides
  covergroup cg_crc_pair with function sample (int pair);
    cp_pair: coverpoint pair {
      bins abort_and_missed = {0};
      bins abort_and_mismatch = {1};
      bins missed_and_mismatch = {2};
      bins abort_and_match = {3};
      bins missed_and_match = {4};
    }
  endgroup

  covergroup cg_ecc with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins corrected_data_bit = {ECC_DATA_BIT};
      bins corrected_check_bit = {ECC_CHECK_BIT};
      bins uncorrectable = {ECC_UNCORRECTABLE};
      bins several_in_one_cycle = {ECC_SEVERAL};
      bins inject_one = {ECC_INJECT_ONE};
      bins inject_two = {ECC_INJECT_TWO};
      bins error_in_verify = {ECC_ERROR_VERIFY};
      bins error_in_run = {ECC_ERROR_RUN};
      bins corrected_in_verify = {ECC_CORRECTED_VERIFY};
      bins error_meets_abort = {ECC_MEETS_ABORT};
    }
  endgroup

  covergroup cg_self with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins core = {SELF_CORE};
      bins pattern = {SELF_PATTERN};
      bins bit_mode = {SELF_BIT};
      bins serial = {SELF_SERIAL};
      bins parallel = {SELF_PARALLEL};
      bins widest = {SELF_WIDE};
      bins poll_match = {SELF_POLL_MATCH};
      bins poll_timeout = {SELF_POLL_TIMEOUT};
      bins collect = {SELF_COLLECT};
      bins atspeed_loc = {SELF_LOC};
      bins atspeed_los = {SELF_LOS};
      bins abort_prep = {SELF_ABORT_PREP};
      bins abort_armed = {SELF_ABORT_ARMED};
      bins abort_run = {SELF_ABORT_RUN};
      bins crc = {SELF_CRC};
      bins timed = {SELF_TIMED};
      bins fail = {SELF_FAIL};
    }
  endgroup

  covergroup cg_lbist with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins capture_wrck = {LB_CAPTURE_WRCK};
      bins capture_loc = {LB_CAPTURE_LOC};
      bins mask_none = {LB_MASK_0};
      bins mask_static = {LB_MASK_1};
      bins mask_all = {LB_MASK_3};
      bins collect = {LB_COLLECT};
      bins k_one = {LB_K_ONE};
      bins k_many = {LB_K_MANY};
      bins l_one = {LB_L_ONE};
      bins prpg_w1 = {LB_PRPG_W1};
      bins prpg_w16 = {LB_PRPG_W16};
      bins prpg_w32 = {LB_PRPG_W32};
      bins prpg_shift_exp = {LB_PRPG_EXP};
      bins self_test = {LB_SELF_TEST};
      bins pattern_mode = {LB_PATTERN_MODE};
      bins bit_rerun = {LB_BIT_RERUN};
    }
  endgroup

  // Causes of ILLEGAL_INSTR of the logic BIST instructions, from jobs that ended with it
  covergroup cg_lbist_illegal with function sample (int reason);
    cp_reason: coverpoint reason {
      bins zero_k = {ILL_ZERO_K};
      bins zero_l = {ILL_ZERO_L};
      bins mask_mode_2 = {ILL_MASK_MODE_2};
      bins los = {ILL_LOS};
      bins window = {ILL_WINDOW};
      bins reserved = {ILL_RESERVED};
      bins count_high = {ILL_COUNT_HIGH};
      bins prpg_and_stim = {ILL_PRPG_STIM};
    }
  endgroup

  function new();
    cg_lbist  = new();
    cg_lbist_illegal = new();
    cg_self   = new();
    cg_ecc    = new();
    cg_crc    = new();
    cg_crc_pair = new();
    cg_step   = new();
    cg_shift  = new();
    cg_job    = new();
    cg_corner = new();
    cg_run    = new();
    cg_follow = new();
    cg_dcmp   = new();
    cg_poll   = new();
    cg_collect = new();
  endfunction

  // Take the bus logs of the environment and watch the write channel
  function void attach(sgi_env env);
    this.env = env;
    fork
      watch_writes();
    join_none
  endfunction

  local task watch_writes();
    forever begin
      longint n;
      @(posedge env.axi_vif.clk);
      n = now_cycle() - 1;
      if (env.in_reset(n)) continue;
      if ((env.axi_vif.awvalid === 1'b1 && env.axi_vif.awready !== 1'b1) ||
          (env.axi_vif.wvalid === 1'b1 && env.axi_vif.wready !== 1'b1)) begin
        write_stalls.push_back(n);
      end
    end
  endtask

  local function void hit(tb_corner_e corner, sgi_job job);
    if (!corners_seen.exists(corner)) begin
      sgi_report::info("coverage", $sformatf("%s first reached by %s", corner.name(), job.name));
      corners_seen[corner] = 0;
    end
    corners_seen[corner]++;
    cg_corner.sample(corner);
  endfunction

  // Program from a byte inside its first line, whose last burst the program end cut short
  local function bit unaligned_mid_burst(sgi_job job);
    bit [35:0] last_line = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    longint    stop_at = job.post_cycle >= 0 ? job.post_cycle : env.last_cycle();
    if (job.base[3:0] == 0) return 0;
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t    ar = env.mem.ar_log[i];
      bit [35:0] first = ar.addr[39:4];
      bit [35:0] last = first + 36'(ar.len);
      if (ar.cycle < job.start_cycle || ar.cycle > stop_at) continue;
      if (last_line < first || last_line > last) continue;
      return ar.len < 15 && (last + 1) % 256 != 0;
    end
    return 0;
  endfunction

  // Full-depth parallel shift into chains whose bits do not fill every lane
  local function bit ragged_chain(sgi_job job, sgi_step step);
    sgi_core_base core = job.wrapper_at_start.core;
    return step.par && step.width > 1 && step.count >= core.max_len() &&
        core.total_bits() % step.width != 0;
  endfunction

  // Sampled response cycle with every lane of the port masked
  local function bit masked_cycle(sgi_step step);
    bit [31:0] lanes = low_mask(step.width);
    if (!step.rsp) return 0;
    case (step.mask_mode)
      1: return (step.static_mask & lanes) == lanes;
      2: foreach (step.maskv[p]) if ((step.maskv[p] & lanes) == lanes) return 1;
      3: return 1;
      default: ;
    endcase
    return 0;
  endfunction

  // Bursts of the job issued before its abort and not fully returned by then
  local function bit reads_after_abort(sgi_job job);
    bit [35:0] first_line = job.base[39:4];
    bit [35:0] last_line = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    longint    abort_at = job.abort_cycle >= 0 ? job.abort_cycle : job.end_cycle;
    int        beats_before[int];
    if (job.outcome() != OC_ABORTED || abort_at < 0) return 0;
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle < job.start_cycle || ar.cycle > abort_at) continue;
      if (ar.addr[39:4] < first_line || ar.addr[39:4] > last_line) continue;
      beats_before[i] = 0;
    end
    if (beats_before.size() == 0) return 0;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle <= abort_at && beats_before.exists(beat.burst)) beats_before[beat.burst]++;
    end
    foreach (beats_before[i]) if (beats_before[i] <= env.mem.ar_log[i].len) return 1;
    return 0;
  endfunction

  // Records dropped below the cap and without a write error, while AW or W stalled in RUN
  local function bit overflow_backpressure(sgi_job job);
    int     accepted = job.pred.rsp.records.size() - int'(job.overflow_count);
    longint from = job.first_step_cycle >= 0 ? job.first_step_cycle : job.dispatch_cycle;
    longint stop_at = job.end_cycle >= 0 ? job.end_cycle : job.post_cycle;
    if (job.overflow_count == 0 || job.cause_reg[CA_LOG_ERROR]) return 0;
    if (accepted >= job.log_cap || from < 0 || stop_at < 0) return 0;
    foreach (write_stalls[i]) if (write_stalls[i] >= from && write_stalls[i] <= stop_at) return 1;
    return 0;
  endfunction

  // Sample the PATTERN runs of a job whose pins followed the schedule
  local function void sample_runs(sgi_job job);
    int run = 0;
    int previous = -1;
    if (job.cause() != CA_DONE || !job.dispatched || job.pin_mismatches != 0) return;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      if (step.kind == SK_BOUNDARY) begin
        run++;
        continue;
      end
      if (!step.timed()) continue;
      if (run >= 2 && previous >= 0 && previous <= 2) begin
        short_runs++;
        cg_run.sample(run);
      end
      run = 0;
      previous = step.length();
    end
  endfunction

  // Sample the corner cases of one checked job
  local function void sample_corners(sgi_job job);
    bit ragged = 0;
    bit masked = 0;
    if (env == null) return;
    if (job.dispatched && job.cause() == CA_DONE) begin
      if (unaligned_mid_burst(job)) hit(CORNER_UNALIGNED_MID_BURST, job);
      foreach (job.pred.steps[i]) begin
        sgi_step step = job.pred.steps[i];
        if (i > job.pred.last_step) break;
        if (step.kind != SK_SHIFT) continue;
        ragged |= ragged_chain(job, step);
        masked |= masked_cycle(step);
      end
      if (ragged) hit(CORNER_RAGGED_CHAIN, job);
      if (masked) hit(CORNER_MASKED_CYCLE, job);
    end
    if (reads_after_abort(job)) hit(CORNER_ABORT_READS_RETURNING, job);
    if (job.dispatched && overflow_backpressure(job)) hit(CORNER_OVERFLOW_BACKPRESSURE, job);
  endfunction

  function void sample_job(sgi_job job);
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      cg_step.sample(step.kind);
      if (step.kind == SK_SHIFT) begin
        cg_shift.sample(step.divide, step.width, step.mask_mode, step.stim_fill, step.rsp,
                        step.par);
      end
    end
    cg_job.sample(job.mode, job.outcome(), job.cause());
    for (int kind = 0; kind < 3; kind++) if (job.follow_seen[kind]) cg_follow.sample(kind);
    for (int position = 0; position < 4; position++) begin
      if (job.dcmp_seen_low[position]) cg_dcmp.sample(position, 1'b0);
      if (job.dcmp_seen_high[position]) cg_dcmp.sample(position, 1'b1);
    end
    sample_corners(job);
    sample_runs(job);
    sample_bist(job);
    sample_crc(job);
    sample_self_test(job);
    sample_lbist(job);
  endfunction

  local function void lbist_hit(tb_lbist_event_e event_kind);
    cg_lbist.sample(int'(event_kind));
    lbist_seen[event_kind] = 1;
  endfunction

  // Only jobs whose outcome agreed with the model, and steps that matched on the pins (every
  // step of a self-test job whose stimulus matched)
  local function void sample_lbist(sgi_job job);
    int expected = job.expect_cause >= 0 ? job.expect_cause : job.pred.cause;
    bit self_played = job.self_test && job.data_cycles_checked > 0;
    if (job.cause() != expected || !job.dispatched || job.pin_mismatches != 0) return;
    if (expected == CA_ILLEGAL_INSTR && job.pred.last_step >= 0 &&
        job.pred.steps[job.pred.last_step].illegal > ILL_OTHER) begin
      tb_illegal_e why = job.pred.steps[job.pred.last_step].illegal;
      cg_lbist_illegal.sample(int'(why));
      illegal_seen[why] = 1;
    end
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      if (!(step.played || (self_played && step.timed()))) continue;
      if (step.kind == SK_SHIFT && step.prpg) begin
        if (step.width == 1) lbist_hit(LB_PRPG_W1);
        if (step.width == 16) lbist_hit(LB_PRPG_W16);
        if (step.width == 32) lbist_hit(LB_PRPG_W32);
        if (step.exp_en) lbist_hit(LB_PRPG_EXP);
        if (step.exp_en && job.mode == RES_BIT_MODE && step.block < 0) lbist_hit(LB_BIT_RERUN);
      end
      if (step.block < 0) continue;
      if (job.self_test) lbist_hit(LB_SELF_TEST);
      if (job.mode == RES_PATTERN_MODE) lbist_hit(LB_PATTERN_MODE);
      if (step.kind == SK_CAPTURE) lbist_hit(LB_CAPTURE_WRCK);
      if (step.kind == SK_ATSPEED) lbist_hit(LB_CAPTURE_LOC);
      if (step.kind != SK_SHIFT || step.block_step != 2 * step.block_patterns) continue;

      // The unload ends a block that played whole
      lbist_hit(step.mask_mode == 0 ? LB_MASK_0 : step.mask_mode == 1 ? LB_MASK_1 : LB_MASK_3);
      if (step.collect) lbist_hit(LB_COLLECT);
      lbist_hit(step.block_patterns == 1 ? LB_K_ONE : LB_K_MANY);
      if (step.block_length == 1) lbist_hit(LB_L_ONE);
    end
  endfunction

  local function void self_hit(tb_self_event_e event_kind);
    cg_self.sample(int'(event_kind));
    self_seen[event_kind] = 1;
  endfunction

  local function void sample_self_test(sgi_job job);
    int expected = job.expect_cause >= 0 ? job.expect_cause : job.pred.cause;
    if (!job.self_test || job.cause() != expected || job.pin_mismatches != 0) return;
    case (job.abort_state)
      ST_PREP: self_hit(SELF_ABORT_PREP);
      ST_ARMED: self_hit(SELF_ABORT_ARMED);
      ST_RUN: self_hit(SELF_ABORT_RUN);
      default: ;
    endcase
    if (job.crc_en) self_hit(SELF_CRC);
    if (job.timed) self_hit(SELF_TIMED);
    if (!job.dispatched || job.abort_state >= 0) return;
    self_hit(job.mode == RES_CORE_MODE ? SELF_CORE :
             job.mode == RES_PATTERN_MODE ? SELF_PATTERN : SELF_BIT);
    if (job.verdict() == VD_FAIL) self_hit(SELF_FAIL);
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      if (step.kind == SK_SHIFT && step.rsp) begin
        self_hit(step.par ? SELF_PARALLEL : SELF_SERIAL);
        if (step.width == TB_MAX_PORT_W) self_hit(SELF_WIDE);
      end
      if (step.kind == SK_SHIFT && step.collect) self_hit(SELF_COLLECT);
      if (step.kind == SK_ATSPEED) self_hit(step.los ? SELF_LOS : SELF_LOC);
      if (step.kind == SK_POLL) self_hit(step.matched ? SELF_POLL_MATCH : SELF_POLL_TIMEOUT);
    end
  endfunction

  // Only jobs whose outcome agreed with the model are counted
  local function void sample_crc(sgi_job job);
    int expected = job.expect_cause >= 0 ? job.expect_cause : job.pred.cause;
    if (!job.crc_en || job.cause() != expected) return;
    cg_crc.sample(job.timed ? 1 : 0);
    if (!job.dispatched) begin
      case (job.cause())
        CA_CRC_ERROR: cg_crc.sample(3);
        CA_HOST_ABORT: cg_crc.sample(4);
        CA_BUS_ERROR: cg_crc.sample(5);
        CA_START_MISSED: cg_crc.sample(6);
        default: ;
      endcase
      return;
    end
    cg_crc.sample(2);
    if (job.pred.final_kind == SK_END) cg_crc.sample(7);
    else if (job.pred.cause == CA_CRC_ERROR) cg_crc.sample(8);
  endfunction

  function void sample_ecc(tb_ecc_event_e event_kind);
    cg_ecc.sample(int'(event_kind));
    ecc_seen[event_kind] = 1;
  endfunction

  function void sample_crc_pair(int pair);
    cg_crc_pair.sample(pair);
  endfunction

  local function void sample_bist(sgi_job job);
    if (!job.dispatched || job.pin_mismatches != 0) return;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (i > job.pred.last_step) break;
      if (step.kind != SK_POLL || !step.played) continue;
      if (!step.matched) cg_poll.sample(2);
      else cg_poll.sample(step.attempt_resp.size() == 1 ? 0 : 1);
    end
    if (job.holds_seen > 0) cg_collect.sample(0);
  endfunction

  // A job whose logged records all matched the model, with a cycle that gave two or more
  function void sample_logged(sgi_job job, int first_double);
    if (first_double >= 0 && first_double + 1 < job.log_prefix) cg_collect.sample(1);
  endfunction

  function void sample_data_after_drop(sgi_job job);
    data_after_drop_jobs++;
    cg_collect.sample(2);
  endfunction

  function void report(string name);
    $display("COVER %s: steps %0.1f%%, shifts %0.1f%%, outcomes %0.1f%%, corner cases %0.1f%%",
             name, cg_step.get_coverage(), cg_shift.get_coverage(), cg_job.get_coverage(),
             cg_corner.get_coverage());
    if (env != null) $display("COVER %s: AW or W stalled in %0d cycles", name, write_stalls.size());
    $display("COVER %s: %0d PATTERN runs behind short steps, runs %0.1f%%", name, short_runs,
             cg_run.get_coverage());
    $display("COVER %s: capture-follow %0.1f%%, dcmp_o bits %0.1f%%", name,
             cg_follow.get_coverage(), cg_dcmp.get_coverage());
    $display("COVER %s: POLL outcomes %0.1f%%, collect hold and record pairs %0.1f%%", name,
             cg_poll.get_coverage(), cg_collect.get_coverage());
    $display("COVER %s: %0d jobs logged DATA records behind a fail record left out", name,
             data_after_drop_jobs);
    $display("COVER %s: CRC entries and exits %0.1f%%, events in one VERIFY cycle %0.1f%%", name,
             cg_crc.get_coverage(), cg_crc_pair.get_coverage());
    if (self_seen.num() > 0) begin
      string seen = "";
      foreach (self_seen[kind]) seen = {seen, " ", kind.name()};
      $display("COVER %s: self-test %0.1f%%,%s", name, cg_self.get_coverage(), seen);
    end
    if (lbist_seen.num() > 0 || illegal_seen.num() > 0) begin
      string seen = "";
      foreach (lbist_seen[kind]) seen = {seen, " ", kind.name()};
      foreach (illegal_seen[why]) seen = {seen, " ", why.name()};
      $display("COVER %s: logic BIST%s", name, seen);
    end
    if (ecc_seen.num() > 0) begin
      string seen = "";
      foreach (ecc_seen[kind]) seen = {seen, " ", kind.name()};
      $display("COVER %s: ring ECC events%s", name, seen);
    end
  endfunction
endclass
