// Interpreter and port engine testbench

module tb_sgi_chanpath;
  import sgi_pkg::*;

  `include "port_model.svh"
  `include "chan_program.svh"
  `include "sgi_budget.svh"

  localparam int unsigned MAX_CYCLES = 4_000_000;

  logic                       clk;
  logic                       rst_n;
  logic                       job_start;
  logic                       flush;
  logic    [  AXI_ADDR_W-1:0] prog_base;
  logic    [  PROG_LEN_W-1:0] prog_len;
  logic    [     LEVEL_W-1:0] start_level;
  logic                       line_valid;
  logic    [  AXI_DATA_W-1:0] line_data;
  logic                       line_ready;
  logic    [PROG_LINES_W-1:0] committed;
  logic                       step_valid;
  step_t                      step;
  logic                       step_ready;
  logic                       rec_valid;
  record_t                    rec;
  logic                       rec_ready;
  logic                       op_valid;
  rsp_op_t                    op;
  logic                       op_ready;
  logic                       release_pulse;
  logic                       interp_ready;
  logic    [            31:0] pc;
  poll_param_t                poll_param;
  logic                       poll_taken;
  prpg_param_t                prpg_param;
  logic                       prpg_taken;
  logic    [      PRPG_W-1:0] prpg_state;
  logic                       run;
  logic                       dispatch;
  logic                       start;
  logic                       isolated;
  logic                       self_test;
  logic                       abort_now;
  logic                       job_abort;
  logic                       wrck;
  logic                       selectwir;
  logic                       shiftwr;
  logic                       capturewr;
  logic                       updatewr;
  logic                       wsi;
  logic                       wso;
  logic    [      PORT_W-1:0] wpi;
  logic    [      PORT_W-1:0] wpo;
  logic    [      DCMP_W-1:0] dcmp;
  logic                       beat_valid;
  beat_t                      beat;
  logic                       cap_start;
  logic    [             1:0] cap_pulses;
  logic    [             7:0] cap_spacing;
  logic                       cap_los;
  logic    [    WINDOW_W-1:0] cap_window;
  logic                       port_end;
  logic                       port_abort;
  cause_e                     port_abort_cause;
  logic    [     COUNT_W-1:0] bwait_count;
  logic    [   ATTEMPT_W-1:0] poll_attempts;
  logic    [      POLL_W-1:0] poll_resp;
  logic    [     COUNT_W-1:0] hold_count;
  logic                       occ_req;
  logic                       occ_ack;
  logic    [             1:0] occ_pulses;
  logic    [             7:0] occ_spacing;
  logic                       occ_los;
  logic                       cap_timeout;
  logic                       cap_idle;

  sgi_interp u_interp (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .flush_i          (flush),
      .run_flush_i      (flush),
      .dispatch_i       (dispatch),
      .prog_base_i      (prog_base),
      .prog_len_i       (prog_len),
      .start_level_i    (start_level),
      .crc_en_i         (1'b0),
      .prog_crc_i       ('0),
      .verify_i         (1'b0),
      .verify_start_i   (1'b0),
      .crc_done_o       (),
      .crc_match_o      (),
      .crc_value_o      (),
      .line_valid_i     (line_valid),
      .line_data_i      (line_data),
      .line_ready_o     (line_ready),
      .committed_i      (committed),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_ready_i     (step_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready),
      .pattern_release_o(release_pulse),
      .ready_o          (interp_ready),
      .pc_o             (pc),
      .poll_param_o     (poll_param),
      .poll_taken_i     (poll_taken),
      .prpg_param_o     (prpg_param),
      .prpg_taken_i     (prpg_taken)
  );

  sgi_wport u_wport (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .run_i            (run),
      .start_i          (start),
      .isolated_i       (isolated),
      .self_test_i      (self_test),
      .job_abort_i      (job_abort),
      .step_valid_i     (step_valid),
      .step_i           (step),
      .step_ready_o     (step_ready),
      .rec_valid_i      (rec_valid),
      .rec_i            (rec),
      .rec_ready_o      (rec_ready),
      .pattern_release_i(release_pulse),
      .poll_param_i     (poll_param),
      .poll_taken_o     (poll_taken),
      .rsp_free_i       (RSP_FREE_W'(RSP_QUEUE_DEPTH)),
      .prpg_param_i     (prpg_param),
      .prpg_taken_o     (prpg_taken),
      .prpg_state_o     (prpg_state),
      .wrck_o           (wrck),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso),
      .wpi_o            (wpi),
      .wpo_i            (wpo),
      .dcmp_o           (dcmp),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .cap_start_o      (cap_start),
      .cap_pulses_o     (cap_pulses),
      .cap_spacing_o    (cap_spacing),
      .cap_los_o        (cap_los),
      .cap_window_o     (cap_window),
      .end_o            (port_end),
      .abort_o          (port_abort),
      .abort_cause_o    (port_abort_cause),
      .bwait_count_o    (bwait_count),
      .poll_attempts_o  (poll_attempts),
      .poll_resp_o      (poll_resp),
      .hold_count_o     (hold_count)
  );

  sgi_capseq u_capseq (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .isolated_i   (isolated),
      .run_i        (run),
      .self_test_i  (self_test),
      .start_i      (cap_start),
      .pulses_i     (cap_pulses),
      .spacing_i    (cap_spacing),
      .los_i        (cap_los),
      .window_i     (cap_window),
      .occ_req_o    (occ_req),
      .occ_ack_i    (occ_ack),
      .occ_pulses_o (occ_pulses),
      .occ_spacing_o(occ_spacing),
      .occ_los_o    (occ_los),
      .timeout_o    (cap_timeout),
      .idle_o       (cap_idle)
  );

  // Abort cycle as the isolation controller gives it
  assign job_abort = run && (abort_now || port_abort || cap_timeout);

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  port_model   model;
  int unsigned jobs_run;
  int unsigned stream_errors;
  int unsigned steps_checked;
  int unsigned recs_checked;
  int unsigned ops_checked;
  int unsigned releases_checked;
  int unsigned straddles;
  int unsigned unaligned_starts;
  int unsigned length_errors;
  int unsigned illegal_seen;
  int unsigned pc_checks;
  int unsigned surplus_recs;
  int unsigned folds_seen;
  int unsigned largest_fold;
  int unsigned fold_errors;
  bit          widths_run       [PORT_W+1];

  // Lines held back from the ring until a cycle, for late releases
  int          hold_lines;
  int          hold_until;
  bit          full_rate;

  // Plan the schedule from the release cycles of the start rule, not the DUT's
  bit          spec_release;

  // Cycles from a commit to the hand-over of its lines, as the ring takes, and
  // commits of the held lines in steps (cycle and lines committed from then)
  int          line_lag;
  int          commit_plan_cycle[$];
  int          commit_plan_lines[$];

  // Cycle in which each line was handed over, cycles in which a line was
  // offered and not taken, and the dispatch cycle, of the last program run
  int          line_taken_at    [$];
  int          line_refused_at  [$];
  int          last_start_at;

  // Late lines for the decode budget: floors by item and by record, release
  // floors by item, and the commits that find every earlier line taken with
  // the last cycle that each of them holds
  int          late_decode_floor[int];
  int          late_record_floor[int];
  int          late_release_floor[int];
  int          late_front       [$];
  int          late_front_in_hand[$];

  // Give the budget the commits at the front that the run saw at the ports
  bit          plan_front;

  // Walk of the budget behind the last releases planned from the holds
  sgi_budget   held_budget;

  // Decode cycle of each PATTERN in the job, counted from its job_start
  int          commit_decodes   [$];

  // Dispatch delay behind the interpreter's ready. When it is set, the
  // operation queue is always ready too; when negative, both are drawn.
  int          start_delay;

  // Take the queue times from the decode budget (chanpath_budget.svh)
  bit          budget_plan;

  // The last job ended on an UNDERRUN abort of the port engine
  bit          job_underrun;

  // Random programs drawn again because they broke the decode budget
  int unsigned over_budget_drawn;

  // Random programs built past the decode budget, and the boundary wait
  // cycles they took
  int unsigned past_built;
  int unsigned past_waits;
  int unsigned past_waiting;

  // Steps behind a boundary planned from the interpreter's times
  int unsigned late_steps;

  // Run jobs in self-test, looped back and never isolated
  bit          loop_mode;

  // PATTERN decode seen in mid-cycle
  logic        rel_push_mid;

  // Wrapper side of the last program run
  port_cycle_t last_trace       [$];

  function automatic void stream_fail(string text);
    stream_errors++;
    if (stream_errors <= 20) $error("%s", text);
  endfunction

  // Compare a popped step with the expansion, field by field for its kind
  function automatic bit same_step(step_t got, step_t want);
    if (got.kind !== want.kind) return 1'b0;
    case (want.kind)
      STEP_BOUNDARY: return 1'b1;
      STEP_ERROR: return got.error === want.error;
      STEP_END: return 1'b1;
      default: ;
    endcase
    if (got.port !== want.port || got.pattern !== want.pattern) return 1'b0;
    if (got.prpg_load !== want.prpg_load) return 1'b0;
    case (want.kind)
      STEP_SHIFT:
      return got.count === want.count && got.respond === want.respond && got.prpg === want.prpg
          && got.collect === want.collect;
      STEP_IDLE: return got.count === want.count;
      STEP_ATSPEED:
      return got.pulses === want.pulses && got.los === want.los && got.spacing === want.spacing
          && got.window === want.window;
      default: return 1'b1;
    endcase
  endfunction

  // Expand popped entries into one entry per boundary, as the program format has them
  function automatic void expand_steps(ref step_t popped[$], ref step_t steps[$], ref bit last[$],
                                       input string name);
    step_t mark;
    steps.delete();
    last.delete();
    foreach (popped[i]) begin
      if (popped[i].kind == STEP_BOUNDARY && popped[i].bounds == '0) begin
        stream_fail($sformatf("%s: entry %0d is a boundary with no count", name, i));
      end
      if (popped[i].bounds > BOUND_W'(1)) folds_seen++;
      if (int'(popped[i].bounds) > largest_fold) largest_fold = int'(popped[i].bounds);
      mark         = '0;
      mark.kind    = STEP_BOUNDARY;
      mark.pattern = popped[i].pattern;
      mark.bounds  = BOUND_W'(1);
      for (int b = 0; b < int'(popped[i].bounds); b++) begin
        steps.push_back(mark);
        last.push_back(b + 1 == int'(popped[i].bounds));
      end
      if (popped[i].kind != STEP_BOUNDARY) begin
        steps.push_back(popped[i]);
        steps[$].bounds = '0;
        last.push_back(1'b0);
      end
    end
  endfunction

  function automatic bit same_rec(record_t got, record_t want, bit launch);
    if (launch) return got.stim === want.stim;
    if (got.stim !== want.stim || got.mask !== want.mask) return 1'b0;
    if (got.expect_valid !== want.expect_valid) return 1'b0;
    return !want.expect_valid || got.expect_bits === want.expect_bits;
  endfunction

  // Random SHIFT data for the current port
  function automatic void add_shift(chan_program prog, int count, bit respond);
    logic [PORT_W-1:0] stim        [$];
    logic [PORT_W-1:0] expect_bits [$];
    logic [PORT_W-1:0] mask_bits   [$];
    int                mask_mode;
    bit                fill;
    bit                expect_data;
    for (int n = 0; n < count; n++) begin
      stim.push_back($urandom());
      expect_bits.push_back($urandom());
      mask_bits.push_back(($urandom_range(5) == 0) ? '1 : $urandom());
    end
    fill        = ($urandom_range(4) == 0);
    expect_data = $urandom_range(1);
    mask_mode   = $urandom_range(3);
    prog.shift(count, fill, $urandom(), expect_data, mask_mode, respond, stim, expect_bits,
               mask_bits);
  endfunction

  // Port set-up whose streamed data stays within 16 bits per cycle
  function automatic void add_port(chan_program prog, int width, bit parallel);
    int divide;
    divide = $urandom_range(5, 2);
    if (divide < (3 * width + 15) / 16) divide = (3 * width + 15) / 16;
    prog.port(parallel, parallel ? width : 1, divide);
    widths_run[parallel?width : 1] = 1'b1;
  endfunction

  // A random program of patterns, each unloaded and checked
  function automatic chan_program random_program(int index, int widest);
    chan_program prog;
    int          patterns;
    int          body;
    int          width;
    prog     = new(4 * $urandom_range(3), $urandom_range(START_LEVEL_MAX, 1));
    patterns = $urandom_range(4, 1);
    width    = $urandom_range(widest, 1);
    add_port(prog, width, 1'b1);
    if ($urandom_range(1)) prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
    for (int p = 0; p < patterns; p++) begin
      // Now and then a run of empty patterns in front
      if ($urandom_range(3) == 0) begin
        for (int e = $urandom_range(3, 1); e > 0; e--) prog.pattern_mark(100 * index + 50 + e);
      end
      prog.pattern_mark(100 * index + p + 1);
      body = $urandom_range(6, 1);
      for (int i = 0; i < body; i++) begin
        case ($urandom_range(
            12
        ))
          0: add_port(prog, $urandom_range(widest, 1), $urandom_range(3) != 0);
          1: prog.select_wir($urandom_range(1));
          2: prog.mask($urandom());
          3: begin
            prog.capture();
            prog.idle(4);
          end
          4: prog.update();
          5: prog.idle($urandom_range(12, 4));
          6: begin
            int window;
            int delay;
            window = $urandom_range(16, 6);
            delay  = $urandom_range(window - 3, 1);
            prog.atspeed($urandom_range(4, 1), $urandom_range(1), $urandom_range(255), window,
                         $urandom(), delay, $urandom_range(window - 2 - delay, 1));
          end
          7: prog.dcmp(($urandom_range(1) == 0) ? '0 : DCMP_W'($urandom()), DCMP_W'($urandom()));
          default: add_shift(prog, $urandom_range(40, 2), $urandom_range(3) != 0);
        endcase
      end
      if ($urandom_range(1)) prog.check({$urandom(), $urandom()});
    end
    case ($urandom_range(
        9
    ))
      0: prog.illegal($urandom_range(6));
      default: ;
    endcase
    prog.finish();
    prog.seal(prog.words.size());

    // Cut the program short now and then
    if ($urandom_range(9) == 0) begin
      prog.seal($urandom_range(prog.words.size() - 1, 1));
    end
    return prog;
  endfunction

  // Run one program through the interpreter and the port engine
  task automatic run_program(chan_program prog, bit slow_commit, string name);
    port_job            job;
    port_cycle_t        trace         [$];
    port_cycle_t        now;
    step_t              popped_steps  [$];
    step_t              expanded      [$];
    bit                 last_mark     [$];
    record_t            popped_recs   [$];
    rsp_op_t            taken_ops     [$];
    int                 releases      [$];
    int                 committed_at  [$];
    logic        [31:0] noise         [$];
    int                 cycle;
    int                 line_index;
    int                 lines;
    int                 commit_count;
    int                 commit_every;
    int                 start_at;
    int                 run_low;
    int                 drain_done;
    int                 occ_index;
    int                 ack_rise;
    int                 ack_fall;
    bit                 occ_busy;
    bit                 run_next;
    bit                 ack_next;
    int                 flush_at;
    int                 limit;
    int                 errors_before;
    int                 line_percent;
    bit                 underrun_seen;
    int                 step_shown    [$];
    int                 rec_shown     [$];
    int                 step_head;
    int                 rec_head;
    int                 offer_limit;

    errors_before = model.errors + stream_errors;
    for (int i = 0; i < 8; i++) noise.push_back($urandom());
    lines        = prog.num_lines();
    commit_count = slow_commit ? 0 : lines;
    if (hold_lines >= 0) commit_count = hold_lines;
    commit_every = $urandom_range(6, 1);
    line_percent = (hold_lines >= 0 || full_rate) ? 100 : $urandom_range(100, 70);
    cycle        = 0;
    line_index   = 0;
    start_at     = -1;
    run_low      = -1;
    flush_at     = -1;
    drain_done   = -1;
    occ_index    = 0;
    occ_busy     = 1'b0;
    ack_rise     = -1;
    ack_fall     = -1;
    run_next     = 1'b0;
    ack_next     = 1'b0;
    limit        = 400000;
    underrun_seen = 1'b0;
    step_head     = -1;
    rec_head      = -1;
    if (prog.base_offset != 0) unaligned_starts++;
    line_taken_at.delete();
    line_refused_at.delete();

    prog_base   <= {$urandom(), 4'h0} | AXI_ADDR_W'(prog.base_offset);
    prog_len    <= PROG_LEN_W'(4 * prog.length_words);
    start_level <= slow_commit ? '1 : LEVEL_W'(prog.start_level);

    forever begin
      // Inputs of this cycle
      if (slow_commit && cycle >= 1 && commit_count < lines && (cycle % commit_every) == 0) begin
        commit_count++;
      end
      if (hold_lines >= 0 && cycle == hold_until) commit_count = lines;
      foreach (commit_plan_cycle[p]) begin
        if (hold_lines >= 0 && cycle == commit_plan_cycle[p]) commit_count = commit_plan_lines[p];
      end

      // Hand over a line only line_lag cycles after its commit
      offer_limit = commit_count;
      if (line_lag > 0) begin
        offer_limit = (cycle >= line_lag) ? committed_at[cycle-line_lag] : 0;
      end
      job_start <= (cycle == 0);
      flush <= (cycle == flush_at);
      committed <= PROG_LINES_W'(commit_count);
      run <= run_next;
      // The port engine starts in the cycle after dispatch, as in the channel
      dispatch <= (start_at >= 0) && (cycle + 1 == start_at);
      start <= (cycle == start_at);
      isolated <= (cycle >= 2) && (drain_done < 0) && !loop_mode;
      self_test <= loop_mode;
      abort_now <= (cycle >= limit);
      line_valid <= (cycle >= 1) && (flush_at < 0 || cycle < flush_at) && (line_index < lines)
          && (line_index < offer_limit) && ($urandom_range(
          99
      ) < line_percent);
      line_data <= prog.line(line_index, noise);
      op_ready <= (start_delay >= 0) || ($urandom_range(3) != 0);
      wso <= 1'($urandom());
      wpo <= $urandom();
      occ_ack <= ack_next;
      @(posedge clk);

      // Record the cycle
      now               = '0;
      now.job_start     = job_start;
      now.run           = run;
      now.start         = start;
      now.isolated      = isolated;
      now.job_abort     = job_abort;
      now.dcmp          = dcmp;
      now.release_pulse = release_pulse;
      now.wso           = wso;
      now.wpo           = wpo;
      now.ack           = occ_ack;
      now.wrck          = wrck;
      now.selectwir     = selectwir;
      now.shiftwr       = shiftwr;
      now.capturewr     = capturewr;
      now.updatewr      = updatewr;
      now.wsi           = wsi;
      now.wpi           = wpi;
      now.beat_valid    = beat_valid;
      now.beat          = beat;
      now.cap_start     = cap_start;
      now.cap_pulses    = cap_pulses;
      now.cap_spacing   = cap_spacing;
      now.cap_los       = cap_los;
      now.cap_window    = cap_window;
      now.occ_req       = occ_req;
      now.occ_pulses    = occ_pulses;
      now.occ_spacing   = occ_spacing;
      now.occ_los       = occ_los;
      now.timeout       = cap_timeout;
      now.cap_idle      = cap_idle;
      now.end_pulse     = port_end;
      now.abort_pulse   = port_abort;
      now.abort_cause   = port_abort_cause;
      now.bwait         = bwait_count;
      now.prpg_taken    = prpg_taken;
      now.prpg_state    = prpg_state;
      trace.push_back(now);
      committed_at.push_back(commit_count);

      // Transfers at this edge
      if (line_valid && line_ready) begin
        line_taken_at.push_back(cycle);
        line_index++;
      end
      if (line_valid && !line_ready) line_refused_at.push_back(cycle);
      if (step_valid && step_ready) popped_steps.push_back(step);
      if (rec_valid && rec_ready) popped_recs.push_back(rec);

      // First cycle in which each entry shows at its queue head
      if (step_valid && step_head < 0) step_head = cycle;
      if (step_valid && step_ready) begin
        step_shown.push_back(step_head);
        step_head = -1;
      end
      if (rec_valid && rec_head < 0) rec_head = cycle;
      if (rec_valid && rec_ready) begin
        rec_shown.push_back(rec_head);
        rec_head = -1;
      end
      if (op_valid && op_ready) taken_ops.push_back(op);
      if (release_pulse) releases.push_back(cycle);
      if (port_abort && port_abort_cause == CAUSE_UNDERRUN) underrun_seen = 1'b1;
      if (cycle == 0) commit_decodes.delete();
      if (rel_push_mid) commit_decodes.push_back(cycle);

      // Dispatch once the interpreter is ready, as the isolation controller does
      if (start_at < 0 && interp_ready && cycle >= 3) begin
        start_at = cycle + 2 + ((start_delay >= 0) ? start_delay : $urandom_range(3));
      end

      // Clock controller
      if (!occ_busy && occ_req) begin
        occ_busy = 1'b1;
        ack_rise = cycle + ((occ_index < prog.occ_delay.size()) ? prog.occ_delay[occ_index] : 2);
        ack_fall = ack_rise + ((occ_index < prog.occ_hold.size()) ? prog.occ_hold[occ_index] : 2);
        occ_index++;
      end
      ack_next = occ_busy && cycle + 1 >= ack_rise && cycle + 1 < ack_fall;
      if (occ_busy && cycle + 1 >= ack_fall && !occ_req) occ_busy = 1'b0;

      // Run from start until an end, abort or timeout
      if (cycle + 1 == start_at) begin
        run_next = 1'b1;
      end else if (run_next && (port_end || port_abort || cap_timeout || cycle >= limit)) begin
        run_next = 1'b0;
        flush_at = cycle + 1;
      end
      if (run_low < 0 && start_at >= 0 && cycle >= start_at && !run) run_low = cycle;
      if (run_low >= 0 && drain_done < 0 && cap_idle && cycle >= run_low + 3) drain_done = cycle;
      cycle++;
      if (drain_done >= 0 && cycle >= drain_done + 3) break;
      if (cycle > limit) begin
        stream_fail($sformatf("%s: no end by cycle %0d", name, cycle));
        break;
      end
    end

    job_underrun  = underrun_seen;
    last_start_at = start_at;
    if (plan_front) find_front_commits(committed_at);

    // Streams against the expansion; each boundary carries the index of its PATTERN
    expand_steps(popped_steps, expanded, last_mark, name);
    foreach (expanded[i]) begin
      if (i >= prog.steps.size()) begin
        stream_fail($sformatf("%s: step %0d popped beyond the program", name, i));
        break;
      end
      if (!same_step(expanded[i], prog.steps[i])) begin
        stream_fail($sformatf(
                    "%s: step %0d is %s, expected %s",
                    name,
                    i,
                    expanded[i].kind.name(),
                    prog.steps[i].kind.name()
                    ));
      end
      if (last_mark[i] && expanded[i].pattern !== prog.steps[i].pattern) begin
        stream_fail($sformatf(
                    "%s: boundary %0d carries pattern %0d, expected %0d",
                    name,
                    i,
                    expanded[i].pattern,
                    prog.steps[i].pattern
                    ));
      end
      steps_checked++;
    end
    // Records queued behind a program error never reach the wrapper, so they are let pass
    foreach (popped_recs[i]) begin
      if (i >= prog.recs.size()) begin
        if (prog.ends) stream_fail($sformatf("%s: record %0d popped beyond the program", name, i));
        else surplus_recs++;
        break;
      end
      if (!same_rec(popped_recs[i], prog.recs[i], prog.launch[i])) begin
        stream_fail($sformatf(
                    "%s: record %0d is %h, expected %h", name, i, popped_recs[i], prog.recs[i]));
      end
      recs_checked++;
    end
    foreach (taken_ops[i]) begin
      if (i >= prog.ops.size() || taken_ops[i] !== prog.ops[i]) begin
        stream_fail($sformatf("%s: op %0d differs", name, i));
        break;
      end
      ops_checked++;
    end

    // A job that reached END consumed the whole expansion. Past the decode
    // budget an underrun is expected, and the model checks where it falls.
    if (prog.ends && trace.size() > 0 && !(budget_plan && underrun_seen)) begin
      if (expanded.size() != prog.steps.size() || popped_recs.size() != prog.recs.size()
          || taken_ops.size() != prog.ops.size() || releases.size() != prog.patterns_run) begin
        stream_fail($sformatf(
                    "%s: took %0d/%0d steps, %0d/%0d records, %0d/%0d ops, %0d/%0d releases",
                    name,
                    expanded.size(),
                    prog.steps.size(),
                    popped_recs.size(),
                    prog.recs.size(),
                    taken_ops.size(),
                    prog.ops.size(),
                    releases.size(),
                    prog.patterns_run
                    ));
      end
    end

    // Each release only once its start rule holds
    foreach (releases[k]) begin
      int first_line;
      int count_lines;
      int need;
      if (k >= prog.pattern_words.size()) break;
      first_line  = prog.line_of(prog.pattern_words[k]);
      count_lines = int'(prog.words[prog.pattern_words[k]+1][15:0]);
      need        = count_lines;
      if (!slow_commit && prog.start_level < need) need = prog.start_level;
      if (slow_commit && 63 < need) need = 63;
      if (lines - first_line < need) need = lines - first_line;
      if (committed_at[releases[k]] - first_line < need) begin
        stream_fail(
            $sformatf(
            "%s: pattern %0d released with %0d lines committed", name, k, committed_at[releases[k]]
            ));
      end
      releases_checked++;
    end

    // Program counter of the last instruction
    if (prog.stop_pc_known && !(budget_plan && underrun_seen)) begin
      if (pc !== 32'(prog.stop_pc)) begin
        stream_fail($sformatf("%s: pc %0d, expected %0d", name, pc, prog.stop_pc));
      end
      pc_checks++;
    end

    // Wrapper outputs cycle by cycle against the schedule
    job           = new(name);
    job.start_at  = start_at;
    job.self_test = loop_mode;
    foreach (prog.steps[i]) job.add_step(prog.steps[i], 1);
    foreach (prog.recs[i]) job.add_rec(prog.recs[i], 1);
    foreach (prog.prpgs[i]) job.prpgs.push_back(prog.prpgs[i]);
    if (spec_release) begin
      job.releases = rule_releases(prog, committed_at, slow_commit);
      if (!slow_commit) begin
        job.releases = held_releases(prog, job.releases, committed_at, start_at);
      end
    end
    else foreach (releases[i]) job.releases.push_back(releases[i]);
    if (budget_plan) budget_schedule(prog, job);
    else if (slow_commit) late_line_times(prog, job, popped_steps, step_shown, rec_shown);
    model.plan(job);
    model.check(job, trace);
    last_trace = trace;
    if (prog.length_words * 4 < prog.words.size() * 4) length_errors++;
    if (model.errors + stream_errors != errors_before) begin
      job.show();
      if (spec_release && held_budget != null) held_budget.show(name);
    end
    jobs_run++;
  endtask

  // With lines committed slowly, the line of the step behind a PATTERN can be
  // committed in the very cycle in which the start rule starts to hold, and
  // the delivery figures do not say when the step is decoded then. For such a
  // step and its first record the plan takes the cycle in which the
  // interpreter showed them, so the port engine is checked to wait for both.
  function automatic void late_line_times(chan_program prog, port_job job, ref step_t popped[$],
                                          ref int step_shown[$], ref int rec_shown[$]);
    int entry_of[$];
    int record;
    foreach (popped[p]) begin
      for (int b = 0; b < int'(popped[p].bounds); b++) entry_of.push_back(p);
      if (popped[p].kind != STEP_BOUNDARY) entry_of.push_back(p);
    end
    record = 0;
    foreach (prog.steps[i]) begin
      if (i >= entry_of.size() || i >= job.step_push.size()) break;
      if (i > 0 && prog.steps[i].kind != STEP_BOUNDARY
          && prog.steps[i-1].kind == STEP_BOUNDARY) begin
        late_steps++;
        job.step_push[i] = step_shown[entry_of[i]];
        if ((prog.steps[i].kind == STEP_SHIFT || (prog.steps[i].kind == STEP_ATSPEED
            && prog.steps[i].los)) && record < rec_shown.size()) begin
          job.rec_push[record] = rec_shown[record];
        end
      end
      if (prog.steps[i].kind == STEP_SHIFT) record += int'(prog.steps[i].count);
      if (prog.steps[i].kind == STEP_ATSPEED && prog.steps[i].los) record++;
    end
  endfunction

  // Records that straddle words and lines, at every width
  task automatic test_widths();
    chan_program prog;
    for (int width = 1; width <= MAX_PORT_W; width++) begin
      prog = new(4 * (width % 4), 8);
      add_port(prog, width, 1'b1);
      prog.misr({$urandom(), $urandom()}, '0);
      prog.pattern_mark(width);
      add_shift(prog, 7 + width % 5, 1'b1);
      prog.capture();
      prog.idle(4);
      add_shift(prog, 3 + width % 3, 1'b1);
      prog.check({$urandom(), $urandom()});
      prog.finish();
      prog.seal(prog.words.size());
      if ((width * 3) % 32 != 0) straddles++;
      run_program(prog, 1'b0, $sformatf("width %0d", width));
    end
  endtask

  // Run every width and then random programs in self-test
  task automatic test_selftest(int programs);
    chan_program prog;
    sgi_budget   budget;
    loop_mode = 1'b1;
    test_widths();
    for (int n = 0; n < programs; n++) begin
      do begin
        prog   = random_program(n, MAX_PORT_W);
        budget = budget_judge(prog, SGI_BUDGET_LATEST_LEAD);
        if (!budget_within(budget)) over_budget_drawn++;
      end while (!budget_within(budget));
      run_program(prog, $urandom_range(3) == 0, $sformatf("self-test random %0d", n));
      if (n % 50 == 49) begin
        $display("selftest: %0d programs so far, %0d errors", jobs_run,
                 model.errors + stream_errors);
      end
    end
    loop_mode = 1'b0;
  endtask

  // Every illegal form and cuts through every kind of word
  task automatic test_errors();
    chan_program prog;
    int          full;
    for (int variant = 0; variant < 7; variant++) begin
      prog = new(4 * (variant % 4), 8);
      add_port(prog, 4, 1'b1);
      add_shift(prog, 5, 1'b1);
      prog.illegal(variant);
      prog.idle(5);
      prog.finish();
      prog.seal(prog.words.size());
      illegal_seen++;
      run_program(prog, 1'b0, $sformatf("illegal %0d", variant));
    end
    prog = new(8, 8);
    add_port(prog, 3, 1'b1);
    prog.pattern_mark(1);
    add_shift(prog, 9, 1'b1);
    prog.atspeed(2, 1'b1, 3, 8, $urandom(), 2, 2);
    prog.check({$urandom(), $urandom()});
    prog.finish();
    full = prog.words.size();
    for (int cut = 1; cut < full; cut++) begin
      prog.seal(cut);
      run_program(prog, 1'b0, $sformatf("cut at word %0d", cut));
    end
  endtask

  // Step in front of a run of boundaries: IDLE 1, CAPTURE or a one-cycle SHIFT
  function automatic void add_short(chan_program prog, int kind);
    case (kind)
      0: prog.idle(1);
      1: prog.capture();
      default: add_shift(prog, 1, 1'b1);
    endcase
  endfunction

  // Run a program that the model says takes no boundary wait, and check that
  function automatic void expect_no_wait(int unsigned waits_before, string name);
    if (model.waits_seen != waits_before) begin
      fold_errors++;
      $error("%s: the schedule has %0d wait cycles, expected none", name,
             model.waits_seen - waits_before);
    end
    if (bwait_count !== '0) begin
      fold_errors++;
      $error("%s: BWAIT count %0d, expected 0", name, bwait_count);
    end
  endfunction

  // Runs of boundaries with no step between them
  task automatic test_folds();
    chan_program prog;
    int          runs   [4] = '{2, 3, 8, 12};
    int unsigned waits_before;
    string       name;
    full_rate = 1'b1;

    // A run in mid-job right behind IDLE 1, CAPTURE or a one-cycle SHIFT at
    // divide 2, with one-cycle steps in front so that no pop is spare
    foreach (runs[r]) begin
      for (int last = 0; last < 3; last++) begin
        prog = new(4 * (r % 4), START_LEVEL_MAX);
        prog.port(1'b1, MAX_PORT_W, 2);
        prog.pattern_mark(1);
        prog.idle(60);
        prog.capture();
        add_shift(prog, 1, 1'b1);
        prog.idle(1);
        prog.idle(1);
        add_short(prog, last);
        for (int p = 0; p < runs[r]; p++) prog.pattern_mark(100 + p);
        add_shift(prog, 2, 1'b1);
        prog.idle(1);
        prog.capture();
        add_short(prog, last);
        for (int p = 0; p < runs[r]; p++) prog.pattern_mark(200 + p);
        prog.idle(1);
        prog.capture();
        prog.check({$urandom(), $urandom()});
        prog.finish();
        prog.seal(prog.words.size());
        name = $sformatf("run of %0d behind %s", runs[r], (last == 0) ? "IDLE 1" :
                         (last == 1) ? "CAPTURE" : "SHIFT 1");
        waits_before = model.waits_seen;
        run_program(prog, 1'b0, name);
        expect_no_wait(waits_before, name);
      end
    end

    // A run longer than one entry holds, behind a long step
    prog = new(4, START_LEVEL_MAX);
    prog.port(1'b1, MAX_PORT_W, 2);
    prog.pattern_mark(1);
    prog.idle(700);
    prog.capture();
    add_shift(prog, 1, 1'b1);
    prog.idle(1);
    prog.idle(1);
    for (int p = 0; p < 300; p++) prog.pattern_mark(1000 + p);
    add_shift(prog, 2, 1'b1);
    prog.idle(1);
    prog.finish();
    prog.seal(prog.words.size());
    waits_before = model.waits_seen;
    run_program(prog, 1'b0, "run of 300");
    expect_no_wait(waits_before, "run of 300");

    // Runs before the first step of the job
    foreach (runs[r]) begin
      prog = new(4 * ((r + 1) % 4), START_LEVEL_MAX);
      prog.port(1'b1, MAX_PORT_W, 2);
      for (int p = 0; p < runs[r]; p++) prog.pattern_mark(300 + p);
      prog.idle(1);
      prog.capture();
      add_shift(prog, 1, 1'b1);
      for (int p = 0; p < 3; p++) prog.pattern_mark(400 + p);
      prog.idle(1);
      prog.finish();
      prog.seal(prog.words.size());
      name = $sformatf("run of %0d at job start", runs[r]);
      waits_before = model.waits_seen;
      run_program(prog, 1'b0, name);
      expect_no_wait(waits_before, name);
    end

    // A run whose third boundary waits: its line count reaches into a line that
    // is held back, so it is released late, and the two before it are not
    for (int late = 6; late <= 30; late += 12) begin
      int first;
      prog = new(0, START_LEVEL_MAX);
      prog.port(1'b1, MAX_PORT_W, 2);
      prog.pattern_mark(1);
      prog.idle(20);
      prog.idle(1);
      prog.capture();
      add_shift(prog, 1, 1'b1);
      while (prog.words.size() % 4 != 2) prog.select_wir(1'b0);
      first = prog.words.size();
      for (int p = 0; p < 5; p++) prog.pattern_mark(500 + p);
      prog.idle(4);
      prog.capture();
      add_shift(prog, 2, 1'b1);
      prog.finish();
      prog.seal(prog.words.size());
      hold_lines = prog.line_of(first + 4) + 1;
      hold_until = 40 + late;
      name = $sformatf("third of five released %0d cycles late", late);
      waits_before = model.waits_seen;
      run_program(prog, 1'b0, name);
      hold_lines = -1;
      if (model.waits_seen == waits_before) begin
        fold_errors++;
        $error("%s: the schedule has no wait", name);
      end
    end
    full_rate = 1'b0;
  endtask

  // DCMP through the interpreter: follow bits over CAPTURE, LOC and LOS at the
  // fastest and slowest divide, a boundary wait behind a capture, and aborts
  task automatic test_dcmp();
    chan_program prog;
    int          divides[2] = '{2, 16};
    int          first;
    int unsigned waits_before;
    string       name;
    full_rate = 1'b1;

    foreach (divides[i]) begin
      prog = new(4 * i, 8);
      prog.dcmp(4'b0101, 4'b0110);
      prog.port(1'b1, 4, divides[i]);
      prog.pattern_mark(1);
      add_shift(prog, 4, 1'b1);
      prog.capture();
      prog.dcmp(4'b1000, 4'b0011);
      prog.atspeed(2, 1'b0, 5, 8 + divides[i], $urandom(), 2, 2);
      add_shift(prog, 2, 1'b1);
      prog.atspeed(1, 1'b1, 3, 6 + divides[i], $urandom(), 1, 3);
      prog.update();
      prog.dcmp(4'b0000, 4'b1111);
      prog.capture();
      prog.capture();
      prog.idle(3);
      prog.finish();
      prog.seal(prog.words.size());
      run_program(prog, 1'b0, $sformatf("dcmp divide %0d", divides[i]));
    end

    // The second pattern is released late, so the engine waits right behind a
    // capture. Its line holds the DCMP and the IDLE after it, and the rest is
    // held back.
    for (int late = 20; late <= 50; late += 30) begin
      prog = new(0, START_LEVEL_MAX);
      prog.port(1'b1, MAX_PORT_W, 2);
      prog.dcmp(4'b0011, 4'b0110);
      prog.pattern_mark(1);
      prog.idle(20);
      add_shift(prog, 1, 1'b1);
      prog.capture();
      while (prog.words.size() % 4 != 0) prog.select_wir(1'b0);
      first = prog.words.size();
      prog.pattern_mark(2);
      prog.dcmp(4'b1001, 4'b0000);
      prog.idle(4);
      add_shift(prog, 8, 1'b1);
      prog.finish();
      prog.seal(prog.words.size());
      hold_lines = prog.line_of(first) + 1;
      hold_until = 40 + late;
      name = $sformatf("dcmp wait behind a capture, %0d late", late);
      waits_before = model.dcmp_wait_cycles;
      run_program(prog, 1'b0, name);
      hold_lines = -1;
      if (model.dcmp_wait_cycles == waits_before) begin
        fold_errors++;
        $error("%s: no wait with the level high", name);
      end
    end

    // A DCMP with a reserved bit behind a capture, and a capture timeout in a
    // program without END, whose records are not all taken
    foreach (divides[i]) begin
      prog = new(8, 8);
      prog.port(1'b0, 1, divides[i]);
      prog.dcmp(4'b0010, 4'b1101);
      add_shift(prog, 3, 1'b1);
      prog.capture();
      prog.illegal(5);
      prog.idle(2);
      prog.finish();
      prog.seal(prog.words.size());
      illegal_seen++;
      run_program(prog, 1'b0, $sformatf("dcmp reserved bit divide %0d", divides[i]));
      prog = new(4, 8);
      prog.port(1'b1, 2, divides[i]);
      prog.dcmp(4'b0100, 4'b0001);
      add_shift(prog, 2, 1'b1);
      prog.atspeed(1, 1'b0, 0, 6, $urandom(), 9, 2);
      add_shift(prog, 3, 1'b1);
      prog.seal(prog.words.size());
      run_program(prog, 1'b0, $sformatf("dcmp capture timeout divide %0d", divides[i]));
    end
    full_rate = 1'b0;
  endtask
  `include "chanpath_budget.svh"
  `include "chanpath_lone_bounds.svh"
  `include "chanpath_long_runs.svh"
  `include "chanpath_lbist.svh"
  `include "chanpath_check_flush.svh"
  `include "chanpath_late_lines.svh"

  // Shape of a random program that waits at a boundary behind a long SHIFT
  class past_shape;
    int offset;
    int level;
    int width;
    int divide;
    bit misr;
    int lead_step;
    int count;
    bit fill;
    bit expect_data;
    int mask_mode;
    bit respond;
    int untimed[$];
    int after;
    int after_count;
    int tail[$];
    bit check;
  endclass

  // Draw a shape for a port of up to the given width
  function automatic past_shape past_draw(int widest);
    past_shape shape;
    shape             = new();
    shape.offset      = 4 * $urandom_range(3);
    shape.level       = $urandom_range(START_LEVEL_MAX, 1);
    shape.width       = $urandom_range(widest, 1);
    shape.divide      = $urandom_range(5, 2);
    if (shape.divide < (3 * shape.width + 15) / 16) shape.divide = (3 * shape.width + 15) / 16;
    shape.misr        = $urandom_range(1);
    shape.lead_step   = $urandom_range(2);
    shape.count       = $urandom_range(40, 10);
    shape.fill        = ($urandom_range(4) == 0);
    shape.expect_data = $urandom_range(1);
    shape.mask_mode   = $urandom_range(3);
    shape.respond     = $urandom_range(3) != 0;
    for (int k = 0; k < 10 * shape.divide + 20; k++) shape.untimed.push_back($urandom_range(2));
    shape.after       = $urandom_range(5);
    shape.after_count = $urandom_range(6, 1);
    for (int k = $urandom_range(3, 1); k > 0; k--) shape.tail.push_back($urandom_range(2));
    shape.check       = $urandom_range(1);
    return shape;
  endfunction

  // A SHIFT of the shape's data modes; only its data is drawn afresh
  function automatic void past_shift(chan_program prog, past_shape shape, int count);
    logic [PORT_W-1:0] stim       [$];
    logic [PORT_W-1:0] expect_bits[$];
    logic [PORT_W-1:0] mask_bits  [$];
    for (int n = 0; n < count; n++) begin
      stim.push_back($urandom());
      expect_bits.push_back($urandom());
      mask_bits.push_back($urandom());
    end
    prog.shift(count, shape.fill, $urandom(), shape.expect_data, shape.mask_mode, shape.respond,
               stim, expect_bits, mask_bits);
  endfunction

  // Build the shape with the given number of untimed instructions between the
  // long SHIFT and the PATTERN behind it
  function automatic chan_program past_build(past_shape shape, int index, int untimed);
    chan_program prog;
    prog = new(shape.offset, shape.level);
    prog.port(1'b1, shape.width, shape.divide);
    if (shape.misr) prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
    prog.pattern_mark(100 * index + 1);
    case (shape.lead_step)
      0: prog.capture();
      1: prog.idle(4);
      default: ;
    endcase
    past_shift(prog, shape, shape.count);

    // Untimed instructions hold back the decode of the PATTERN
    for (int k = 0; k < untimed; k++) begin
      case (shape.untimed[k])
        0: prog.mask($urandom());
        1: prog.select_wir($urandom_range(1));
        default: prog.dcmp(DCMP_W'($urandom()), DCMP_W'($urandom()));
      endcase
    end
    prog.pattern_mark(100 * index + 2);

    // Step behind the boundary
    case (shape.after)
      0: prog.idle(shape.after_count);
      1: prog.capture();
      2: prog.update();
      3: past_shift(prog, shape, shape.after_count);
      4: prog.atspeed(1, 1'b1, 3, 8, $urandom(), 2, 2);
      default: prog.atspeed(2, 1'b0, 5, 10, $urandom(), 2, 2);
    endcase

    // Steps to the end
    foreach (shape.tail[k]) begin
      case (shape.tail[k])
        0: prog.idle(4);
        1: prog.capture();
        default: prog.update();
      endcase
    end
    if (shape.check) prog.check({$urandom(), $urandom()});
    prog.finish();
    prog.seal(prog.words.size());
    return prog;
  endfunction

  // Add untimed instructions in front of the PATTERN until the budget with
  // the latest start gives an underrun, and take one of the programs that
  // waited on the way. Each one moves the PATTERN's decode a cycle later, so
  // the waits come before the underruns.
  function automatic chan_program past_program(int index, int widest);
    past_shape   shape;
    chan_program prog;
    chan_program waiting[$];
    sgi_budget   budget;
    shape = past_draw(widest);
    foreach (shape.untimed[z]) begin
      prog   = past_build(shape, index, z);
      budget = budget_judge(prog, SGI_BUDGET_LATEST_LEAD);
      if (budget.underrun) break;
      if (budget.total_wait > 0) waiting.push_back(prog);
    end
    if (waiting.size() > 0) return waiting[$urandom_range(waiting.size() - 1)];
    budget_errors++;
    $error("random %0d: no boundary wait behind SHIFT %0d at divide %0d, step kind %0d, with %0d untimed instructions",
           index, shape.count, shape.divide, shape.after, shape.untimed.size());
    budget.show($sformatf("random %0d", index));
    return null;
  endfunction

  initial begin
    string test_name;
    int    programs;
    bit    covered;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "all";
    if (!$value$plusargs("JOBS=%d", programs)) programs = 200;
    model            = new();
    jobs_run         = 0;
    stream_errors    = 0;
    steps_checked    = 0;
    recs_checked     = 0;
    ops_checked      = 0;
    releases_checked = 0;
    straddles        = 0;
    unaligned_starts = 0;
    length_errors    = 0;
    illegal_seen     = 0;
    pc_checks        = 0;
    surplus_recs     = 0;
    folds_seen       = 0;
    largest_fold     = 0;
    fold_errors      = 0;
    hold_lines       = -1;
    hold_until       = -1;
    line_lag         = 0;
    start_delay      = -1;
    full_rate        = 1'b0;
    spec_release     = 1'b0;
    plan_front       = 1'b0;
    budget_plan      = 1'b0;
    loop_mode        = 1'b0;

    rst_n            = 1'b0;
    job_start        = 1'b0;
    flush            = 1'b0;
    prog_base        = '0;
    prog_len         = '0;
    start_level      = '0;
    line_valid       = 1'b0;
    line_data        = '0;
    committed        = '0;
    op_ready         = 1'b0;
    run              = 1'b0;
    dispatch         = 1'b0;
    start            = 1'b0;
    isolated         = 1'b0;
    self_test        = 1'b0;
    abort_now        = 1'b0;
    wso              = 1'b0;
    wpo              = '0;
    occ_ack          = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    @(posedge clk);

    $display("tb_sgi_chanpath: test %s, MAX_PORT_W %0d", test_name, MAX_PORT_W);
    if (test_name == "all" || test_name == "widths") begin
      test_widths();
      $display("widths: %0d programs so far, %0d errors", jobs_run, model.errors + stream_errors);
    end
    if (test_name == "all" || test_name == "errors") begin
      test_errors();
      $display("errors: %0d programs so far, %0d errors", jobs_run, model.errors + stream_errors);
    end
    if (test_name == "all" || test_name == "folds") begin
      test_folds();
      $display("folds: %0d programs so far, %0d errors", jobs_run,
               model.errors + stream_errors + fold_errors);
    end
    if (test_name == "all" || test_name == "dcmp") begin
      test_dcmp();
      $display("dcmp: %0d programs so far, %0d errors", jobs_run,
               model.errors + stream_errors + fold_errors);
    end
    if (test_name == "selftest") begin
      test_selftest(programs);
      $display("selftest: %0d programs so far, %0d errors", jobs_run, model.errors + stream_errors);
    end
    if (test_name == "lone_bounds") test_lone_bounds();
    if (test_name == "lone_long") test_lone_long();
    if (test_name == "lone_leading") test_lone_leading();
    if (test_name == "lone_commit") test_lone_commit();
    if (test_name == "budget") test_budget();
    if (test_name == "queue_bounds") test_queue_bounds();
    if (test_name == "late_pattern") test_late_pattern();
    if (test_name == "long_runs") test_long_runs();
    if (test_name == "lbist") test_lbist();
    if (test_name == "check_flush") test_check_flush();
    if (test_name == "late_lines") test_late_lines();
    if (test_name == "all" || test_name == "random") begin
      for (int n = 0; n < programs; n++) begin
        chan_program prog;
        sgi_budget   budget;
        int unsigned waits_before;

        // Build every fourth program past the budget so that every seed sees
        // boundary waits, and hold it to the budget's waits at full line rate
        if (n % 4 == 3) begin
          prog = past_program(n, MAX_PORT_W);
          if (prog != null) begin
            waits_before = model.waits_seen;
            full_rate    = 1'b1;
            budget_run(prog, $sformatf("random %0d, past the budget", n));
            full_rate = 1'b0;
            past_built++;
            past_waits += model.waits_seen - waits_before;
            if (model.waits_seen != waits_before) past_waiting++;
          end
        end else begin
          // Draw again until the program keeps to the decode budget, which the
          // model of this test takes as met
          do begin
            prog   = random_program(n, MAX_PORT_W);
            budget = budget_judge(prog, SGI_BUDGET_LATEST_LEAD);
            if (!budget_within(budget)) over_budget_drawn++;
          end while (!budget_within(budget));
          run_program(prog, $urandom_range(3) == 0, $sformatf("random %0d", n));
        end
        if (n % 50 == 49) begin
          $display("random: %0d programs so far, %0d errors", jobs_run,
                   model.errors + stream_errors);
        end
      end
      $display("random: %0d programs drawn again for the decode budget, %0d steps behind a slow commit timed by the interpreter",
               over_budget_drawn, late_steps);
      $display("random: %0d programs built past the budget, %0d of them waited, %0d wait cycles",
               past_built, past_waiting, past_waits);
    end

    covered = jobs_run > 0 && model.beats_checked > 0 && steps_checked > 0 && recs_checked > 0;
    if (test_name == "all" || test_name == "widths") begin
      for (int w = 1; w <= MAX_PORT_W; w++) covered &= widths_run[w];
    end
    if (test_name == "all" || test_name == "random") begin
      covered &= ops_checked > 50 && releases_checked > 50 && model.ends_seen > 20
          && unaligned_starts > 10 && model.waits_seen > 0;
      covered &= past_built == programs / 4 && past_waiting == past_built;
    end
    if (test_name == "all" || test_name == "errors") covered &= pc_checks > 10;
    if (test_name == "late_lines") covered &= late_programs > 0 && late_front_seen > 0;
    if (held_moves > 0) $display("tb_sgi_chanpath: %0d releases moved by the holds", held_moves);
    if (budget_lead_holds > 0) begin
      $display("tb_sgi_chanpath: %0d releases held by a negative lead before dispatch with the latest start",
               budget_lead_holds);
    end
    if (test_name == "selftest") begin
      for (int w = 1; w <= MAX_PORT_W; w++) covered &= widths_run[w];
      covered &= model.loop_beats > 1000 && model.loop_pin_cycles > 10000
          && model.loop_windows > 10 && model.ends_seen > 20;
    end
    if (test_name == "all" || test_name == "random") covered &= model.dcmp_cycles > 100;
    if (test_name == "all" || test_name == "dcmp") begin
      covered &= model.follow_cycles > 50 && model.dcmp_wait_cycles > 0
          && model.dcmp_abort_drops > 0;
    end
    if (test_name == "all" || test_name == "folds") begin
      covered &= folds_seen > 10 && largest_fold == 300 && model.waits_seen > 0;
    end
    if (test_name.substr(0, 4) == "lone_" || test_name == "queue_bounds") begin
      covered &= lone_covered(test_name);
    end
    if (test_name == "late_pattern") begin
      for (int m = 1; m <= 3; m++) covered &= late_pattern_runs.exists(m) && late_pattern_runs[m] >= 6;
      covered &= budget_directed == 0;
    end
    if (test_name == "long_runs") begin
      covered &= long_programs == 72 && long_at_limit == 36 && long_beside_full > 0;
    end
    if (test_name == "lbist") begin
      covered &= lbist_blocks == 4 * 3 * 3 * 2 + 3 && lbist_loc_blocks == 4 * 3 * 3 + 2
          && model.windows_checked > 0 && model.prpg_loads == lbist_blocks
          && model.prpg_periods > 1000;
    end
    if (test_name == "check_flush") begin
      covered &= check_flush_programs == 320 && model.timeouts_seen == 320 && check_flushes > 0;
    end
    if (test_name == "budget") begin
      covered &= budget_programs > 1000 && budget_at_limit > 500 && budget_past_waits > 20
          && budget_record_waits > 20 && budget_past_underruns > 20;
    end

    $display(
        "tb_sgi_chanpath: %0d programs, %0d cycles, %0d beats, %0d steps, %0d records, %0d ops",
        jobs_run, model.cycles_checked, model.beats_checked, steps_checked, recs_checked,
        ops_checked);
    $display(
        "tb_sgi_chanpath: %0d releases, %0d ends, %0d program errors, %0d underruns, %0d wait cycles, %0d pc checks",
        releases_checked, model.ends_seen, model.errors_seen, model.underruns_seen,
        model.waits_seen, pc_checks);
    $display("tb_sgi_chanpath: %0d jobs popped a record past a program error", surplus_recs);
    $display(
        "tb_sgi_chanpath: dcmp high in %0d cycles, %0d under capture-follow, %0d in waits, %0d cleared by an abort",
        model.dcmp_cycles, model.follow_cycles, model.dcmp_wait_cycles, model.dcmp_abort_drops);
    $display("tb_sgi_chanpath: %0d entries with folded boundaries, up to %0d in one", folds_seen,
             largest_fold);
    $display("tb_sgi_chanpath: self-test %0d beats, %0d with lanes cut, %0d windows, %0d pin cycles",
             model.loop_beats, model.loop_lanes_cut, model.loop_windows, model.loop_pin_cycles);
    if (!covered) $error("too little seen for a verdict");
    if (model.errors == 0 && stream_errors == 0 && fold_errors == 0 && budget_errors == 0
        && lbist_length_errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d model errors, %0d stream errors, %0d wait errors, %0d budget errors",
               model.errors, stream_errors, fold_errors, budget_errors);
    end
    $finish;
  end

  // Sample the PATTERN decodes in mid-cycle, clear of the clock edge. Placed
  // last, so that the processes above keep their random streams.
  always @(negedge clk) rel_push_mid <= u_interp.u_issue.u_out.rel_push_i;

endmodule
