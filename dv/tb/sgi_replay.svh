// Cycle-by-cycle comparison of a channel's pins with the model's schedule

typedef class sgi_env;

class sgi_replay;
  sgi_env        env;
  // Decode budget of each replayed job, by job_key()
  sgi_budget_top plans[string];

  function new(sgi_env env);
    this.env = env;
  endfunction

  static function string job_key(sgi_job job);
    return $sformatf("%0d@%0d", job.channel, job.start_cycle);
  endfunction

  // Decode budget the replay held the job to, or null
  function sgi_budget_top plan_of(sgi_job job);
    string key = job_key(job);
    return plans.exists(key) ? plans[key] : null;
  endfunction

  local function bit frame_matches(tb_frame_t f, tb_expect_t e);
    if (f.wrck !== e.wrck || f.shift !== e.shift || f.capt !== e.capt || f.upd !== e.upd) return 0;
    if (f.sel !== e.sel || f.wrstn !== 1'b1 || f.dcmp !== e.dcmp) return 0;
    if (e.occ_care && f.occ_req !== e.occ_req) return 0;
    if (e.wsi_care && f.wsi !== e.wsi) return 0;
    if (((f.wpi ^ e.wpi) & e.wpi_care) != 0 || $isunknown(f.wpi & e.wpi_care)) return 0;
    return 1;
  endfunction

  local function void compare_frame(sgi_job job, longint cycle, tb_expect_t e, string what);
    tb_frame_t f = env.frame(job.channel, cycle);
    job.pin_cycles_checked++;
    if (frame_matches(f, e)) begin
      job.dcmp_seen_high |= f.dcmp;
      job.dcmp_seen_low  |= ~f.dcmp;
    end else begin
      job.pin_mismatches++;
      if (job.pin_mismatches <= 4) begin
        sgi_report::fail(job.name, $sformatf(
                         "cycle %0d (timer %0d, dispatch+%0d) %s: expected wrck %b shift %b capt %b upd %b sel %b occ %b wsi %b wpi %h/%h dcmp %h, seen wrck %b shift %b capt %b upd %b sel %b occ %b wsi %b wpi %h dcmp %h wrstn %b",
                         cycle,
                         env.timer_of(
                             cycle
                         ),
                         cycle - job.dispatch_cycle,
                         what,
                         e.wrck,
                         e.shift,
                         e.capt,
                         e.upd,
                         e.sel,
                         e.occ_care ? e.occ_req : 1'bx,
                         e.wsi_care ? e.wsi : 1'bx,
                         e.wpi,
                         e.wpi_care,
                         e.dcmp,
                         f.wrck,
                         f.shift,
                         f.capt,
                         f.upd,
                         f.sel,
                         f.occ_req,
                         f.wsi,
                         f.wpi,
                         f.dcmp,
                         f.wrstn
                         ));
      end
    end
  endfunction

  // Expected pins in cycle j of a timed step; e holds the previous data on entry
  static function void step_frame(sgi_step step, int j, ref tb_expect_t e);
    int k = j % step.divide;
    int p = j / step.divide;
    int low = wrck_low(step.divide);
    e.sel = step.select;
    e.dcmp = step.dcmp_value();
    e.wrck = 0;
    e.shift = 0;
    e.capt = 0;
    e.upd = 0;
    e.occ_req = 0;
    case (step.kind)
      SK_SHIFT: begin
        e.wrck  = k >= low;
        e.shift = 1;
        if (step.par) begin
          e.wpi = step.stim[p] & low_mask(step.width);
          e.wpi_care = low_mask(step.width);
        end else begin
          e.wsi = step.stim[p][0];
          e.wsi_care = 1;
        end
      end
      SK_CAPTURE: begin
        e.wrck = k >= low;
        e.capt = 1;
      end
      SK_UPDATE: begin
        e.wrck = k >= low;
        e.upd  = j >= low && j <= step.divide + low - 1;
      end
      SK_ATSPEED: begin
        if (step.los) begin
          e.shift = 1;
          if (step.par) begin
            e.wpi = step.launch & low_mask(step.width);
            e.wpi_care = low_mask(step.width);
          end else begin
            e.wsi = step.launch[0];
            e.wsi_care = 1;
          end
        end else e.capt = 1;
      end
      SK_POLL: poll_frame(step, j, e);
      default: ;
    endcase
  endfunction

  // Cycle j of a POLL step: capture, shift of the fill, update, then gap and interval
  local static function void poll_frame(sgi_step step, int j, ref tb_expect_t e);
    int divide = step.divide;
    int low = wrck_low(divide);
    int span = step.attempt_length() + step.interval;
    int t = j % span;
    int shift_end = divide * (1 + step.count);
    int update_end = shift_end + (step.poll_update ? 2 * divide : 0);
    if (t >= divide || j >= span) begin
      bit [31:0] last = step.poll_stim(step.count - 1);
      if (t < divide || t >= shift_end) begin
        if (step.par) begin
          e.wpi = last;
          e.wpi_care = 32'hFFFF_FFFF;
        end else begin
          e.wsi = last[0];
          e.wsi_care = 1;
        end
      end
    end
    if (t < divide) begin
      e.wrck = t >= low;
      e.capt = 1;
    end else if (t < shift_end) begin
      int u = t - divide;
      bit [31:0] stim = step.poll_stim(u / divide);
      e.wrck  = u % divide >= low;
      e.shift = 1;
      if (step.par) begin
        e.wpi = stim;
        e.wpi_care = 32'hFFFF_FFFF;
      end else begin
        e.wsi = stim[0];
        e.wsi_care = 1;
      end
    end else if (t < update_end) begin
      int u = t - shift_end;
      e.wrck = u % divide >= low;
      e.upd  = u >= low && u <= divide + low - 1;
    end
  endfunction

  local function bit idle_like(tb_frame_t f, bit sel, bit [3:0] dcmp, bit wsi, bit wsi_care,
                               bit [31:0] wpi, bit [31:0] wpi_care);
    return f.wrstn === 1'b1 && f.wrck === 1'b0 && f.shift === 1'b0 && f.capt === 1'b0 &&
        f.upd === 1'b0 && f.occ_req === 1'b0 && f.sel === sel && f.dcmp === dcmp &&
        (!wsi_care || f.wsi === wsi) && ((f.wpi ^ wpi) & wpi_care) == 0;
  endfunction

  // Idle-looking cycles the schedule itself has right after step i
  local function int continuation_idle(sgi_step steps[$], int i, bit sel, bit [3:0] dcmp,
                                       output bit to_end);
    int total = 0;
    to_end = 0;
    for (int j = i + 1; j < steps.size(); j++) begin
      sgi_step s = steps[j];
      case (s.kind)
        SK_MISR, SK_CHECK, SK_BOUNDARY, SK_PRPG: continue;
        SK_END, SK_ERROR: begin
          to_end = 1;
          return total;
        end
        SK_IDLE: begin
          if (s.select != sel || s.dcmp_value() != dcmp) return total;
          total += s.count;
        end
        SK_UPDATE: begin
          if (s.select != sel || s.dcmp_value() != dcmp) return total;
          return total + wrck_low(s.divide);
        end
        default: return total;
      endcase
    end
    to_end = 1;
    return total;
  endfunction

  // Cycle in which line k of the program was first accepted on R in this job
  local function longint data_ready_cycle(sgi_job job, int last_line);
    bit     [35:0] first_line = job.base[39:4];
    longint        arrival                     [int];
    longint        latest = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      longint    k = longint'(beat.line) - longint'(first_line);
      if (beat.cycle <= job.start_cycle || k < 0 || k > last_line) continue;
      if (!arrival.exists(int'(k))) arrival[int'(k)] = beat.cycle;
    end
    for (int k = 0; k <= last_line; k++) begin
      if (!arrival.exists(k)) return -1;
      if (arrival[k] > latest) latest = arrival[k];
    end
    return latest;
  endfunction

  function void replay(sgi_job job);
    int                       c = job.channel;
    sgi_job_prediction        pred = job.pred;
    longint                   dispatch = job.dispatch_cycle;
    longint                   stop_at = 64'h7FFF_FFFF_FFFF_FFFF;
    longint                   cyc;
    longint                   iso_seen = -1;
    longint                   iso_lost = -1;
    longint                   q_seen = -1;
    longint                   end_point = -1;
    int                       end_kind = SK_END;
    bit                       sel = 0;
    // LEVEL of the latest step, held through a boundary wait
    bit                [ 3:0] level = 0;
    // dcmp_o of the latest compared cycle
    bit                [ 3:0] last_dcmp = 0;
    bit                [ 3:0] next_dcmp = 0;
    bit                       held_wsi = 0;
    bit                       wsi_care = 1;
    bit                [31:0] held_wpi = 0;
    bit                [31:0] wpi_care = 32'hFFFF_FFFF;
    // A collect hold can follow only collected responses
    bit                       hold_allowed = 0;
    // Whole program in the ring: every boundary wait comes from the decode budget
    bit                       in_ring = pred.num_lines <= TB_RING_LINES;
    sgi_budget_top            plan;
    int                       underrun_step = -1;
    // First step of the underrun: the late step, or the boundary in front of it
    int                       underrun_from = -1;
    bit                       underrun_end = 0;
    // Boundary wait cycles so far, held to both starts' sums while nothing else moved them
    int                       wait_sum = 0;
    bit                       sums_hold = 1;
    tb_expect_t               quiet;
    quiet = '{default: 0};
    quiet.occ_care = 1;
    quiet.wsi_care = 1;
    quiet.wpi_care = 32'hFFFF_FFFF;
    if (job.abort_cycle >= 0) stop_at = job.abort_cycle;

    // Isolation handshake: WRSTN released in the cycle after the acknowledge is seen
    // Isolation lost: an acknowledge low while its request is high, after it was seen high
    for (longint cycle = job.start_cycle; cycle <= env.last_cycle(); cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      if (q_seen < 0 && f.qreq && f.qack) q_seen = cycle;
      if (iso_seen < 0 && f.ireq && f.iack) iso_seen = cycle;
      if (iso_lost < 0 && ((iso_seen >= 0 && f.ireq && !f.iack) || (q_seen >= 0 && f.qreq && !f.qack))) begin
        iso_lost = cycle;
      end
      if (iso_seen >= 0 && !f.ireq) break;
    end
    if (iso_seen < 0) begin
      sgi_report::fail(job.name, "job dispatched without a completed isolate handshake");
      return;
    end
    job.wrstn_release_cycle = iso_seen + 1;
    for (longint cycle = job.start_cycle; cycle <= iso_seen; cycle++) begin
      if (env.frame(c, cycle).wrstn !== 1'b0) begin
        sgi_report::fail(job.name, $sformatf(
                         "WRSTN high in cycle %0d before isolation (seen %0d)", cycle, iso_seen));
        break;
      end
    end
    sgi_report::check(
        env.frame(c, iso_seen + 1).wrstn === 1'b1 || stop_at <= iso_seen + 1, job.name, $sformatf(
        "WRSTN not released in the cycle after the isolate acknowledge (%0d)", iso_seen + 1));
    sgi_report::check(dispatch > iso_seen, job.name, "dispatch before isolation");
    if (iso_lost >= 0 && iso_lost < stop_at) stop_at = iso_lost;

    // Start timing; a wrong start is reported once and the schedule is then
    // aligned to the first strobe, so that later steps are still compared
    cyc = dispatch + 4;
    foreach (pred.steps[i]) begin
      sgi_step step = pred.steps[i];
      if (!step.timed() && step.kind != SK_END && step.kind != SK_ERROR) continue;
      if (step.kind inside {SK_SHIFT, SK_CAPTURE, SK_ATSPEED, SK_POLL} ||
          (step.timed() && step.select)) begin
        for (longint cycle = dispatch; cycle <= dispatch + 64 && cycle <= stop_at; cycle++) begin
          tb_frame_t f = env.frame(c, cycle);
          if ((f.wrck | f.sel | f.shift | f.capt | f.upd | f.occ_req) === 1'b1) begin
            if (cycle != dispatch + 4) begin
              sgi_report::fail(job.name, $sformatf(
                               "first strobe in cycle %0d, START_STAMP + %0d, expected START_STAMP + 4",
                               cycle,
                               cycle - dispatch
                               ));
              cyc = cycle;
            end
            break;
          end
        end
      end
      break;
    end
    job.first_step_cycle = cyc;

    // Hold the boundary waits to the decode budget, with the earliest and the latest start of
    // the decode behind the first timed step
    if (in_ring) begin
      plan = sgi_budget_top::of_job(job);
      plans[job_key(job)] = plan;
      underrun_step = plan.underrun_step();
      if (plan.total_wait > 0 || plan.open()) begin
        sgi_report::info(job.name, $sformatf(
                         "the decode budget gives %0d wait cycles at %0d boundaries, %0d with the earliest start",
                         plan.total_wait,
                         plan.waiting_boundaries,
                         plan.early_total
                         ));
      end
      if (job.expect_cause == CA_UNDERRUN) begin
        if (underrun_step < 0) begin
          sgi_report::fail(job.name, "UNDERRUN expected, the decode budget gives none");
        end else if (plan.early_underrun_step != underrun_step ||
                     plan.early_underrun_offset != plan.underrun_offset) begin
          sgi_report::fail(job.name, "the decode budget leaves the UNDERRUN open between the two starts");
        end
        underrun_from = underrun_step;
        while (underrun_from > 0 && pred.steps[underrun_from-1].kind inside {SK_BOUNDARY, SK_MISR,
                                                                             SK_CHECK, SK_PRPG}) begin
          underrun_from--;
        end
      end
    end

    // Nothing moves before the first step
    for (longint cycle = job.start_cycle + 1; cycle < cyc && cycle <= stop_at; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      if ({f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.wsi, f.wpi, f.dcmp} !== '0) begin
        sgi_report::fail(
            job.name, $sformatf(
            "strobe, data or dcmp_o high in cycle %0d before the first step (dispatch %0d, dcmp %h)",
            cycle,
            dispatch,
            f.dcmp
            ));
        break;
      end
    end

    foreach (pred.steps[i]) begin
      sgi_step step = pred.steps[i];
      if (cyc > stop_at) break;
      if (i == underrun_step && job.expect_cause != CA_UNDERRUN) begin
        sgi_report::fail(job.name, $sformatf(
                         "the decode budget gives an UNDERRUN at %s, which the test does not expect",
                         step.describe()
                         ));
      end

      // The underrun takes the cycle in which the late step is due, with no boundary wait
      if (i == underrun_from) begin
        end_point    = cyc;
        end_kind     = SK_ERROR;
        underrun_end = 1;
        break;
      end
      if (step.kind inside {SK_MISR, SK_CHECK, SK_PRPG}) continue;
      if (step.kind == SK_END || step.kind == SK_ERROR) begin
        end_point = cyc;
        end_kind  = step.kind;
        break;
      end
      if (step.kind == SK_BOUNDARY) begin
        bit     to_end;
        int     expected_idle = continuation_idle(pred.steps, i, sel, level, to_end);
        int     run = 0;
        int     wait_cycles;
        int     need;
        longint ready;
        job.boundary_count++;
        while (cyc + run <= stop_at && cyc + run <= env.last_cycle() && idle_like(
            env.frame(c, cyc + run), sel, level, held_wsi, wsi_care, held_wpi, wpi_care
        )) begin
          run++;
        end
        wait_cycles = run - expected_idle;
        if (wait_cycles < 0) wait_cycles = 0;

        // Where the two starts give different waits, the waits so far must lie between their
        // sums, because each step begins between the two. A collect hold earlier in the job
        // moves the schedule later against the decode, and an abort cuts the wait, so the wait
        // can then only be shorter. The pins cannot tell a wait in front of END from the END
        // itself, so that one is taken from BWAIT_COUNT.
        if (in_ring) begin
          int predicted = plan.boundary_wait[i];
          int least = plan.early_sum(i) < plan.late_sum(i) ? plan.early_sum(i) : plan.late_sum(i);
          int most = plan.early_sum(i) > plan.late_sum(i) ? plan.early_sum(i) : plan.late_sum(i);
          bit shorter = job.holds_seen > 0 || cyc + run > stop_at || cyc + run > env.last_cycle();
          if (to_end) begin
            wait_cycles = int'(job.bwait_count) - job.waits_seen;
            if (!job.waits_judged_by_test &&
                (wait_cycles + wait_sum < least || wait_cycles + wait_sum > most)) begin
              wait_cycles = predicted;
            end
          end
          if (shorter || job.waits_judged_by_test) sums_hold = 0;
          if (sums_hold) begin
            wait_sum += wait_cycles;
            if (wait_sum < least || wait_sum > most) begin
              sums_hold = 0;
              sgi_report::fail(job.name, $sformatf(
                               "pattern %0d waited %0d cycles, %0d up to it, the decode budget gives %0d in all%s",
                               step.pattern,
                               wait_cycles,
                               wait_sum,
                               plan.late_sum(i),
                               least != most ? $sformatf(" with the latest start and %0d with the earliest",
                                                         plan.early_sum(i)) : ""
                               ));
            end
          end else if (shorter && !job.waits_judged_by_test && wait_cycles > predicted &&
                       wait_cycles > plan.early_wait[i]) begin
            sgi_report::fail(job.name, $sformatf(
                             "pattern %0d waited %0d cycles, the decode budget gives %0d or fewer after a collect hold or an abort",
                             step.pattern,
                             wait_cycles,
                             predicted > plan.early_wait[i] ? predicted : plan.early_wait[i]
                             ));
          end
        end
        need = step.line_count;
        if (job.start_level < need) need = job.start_level;
        if (pred.num_lines - step.line_index < need) need = pred.num_lines - step.line_index;
        ready = data_ready_cycle(job, step.line_index + need - 1);
        if (ready >= 0 && cyc + wait_cycles <= ready) begin
          sgi_report::fail(job.name, $sformatf(
                           "pattern %0d started in cycle %0d before its lines arrived (cycle %0d)",
                           step.pattern,
                           cyc + wait_cycles,
                           ready
                           ));
        end
        job.waits_seen += wait_cycles;
        for (int k = 0; k < wait_cycles; k++) begin
          tb_expect_t e = quiet;
          e.sel = sel;
          e.dcmp = level;
          e.wsi = held_wsi;
          e.wsi_care = wsi_care;
          e.wpi = held_wpi;
          e.wpi_care = wpi_care;
          compare_frame(job, cyc, e, $sformatf("boundary wait of pattern %0d", step.pattern));
          last_dcmp = level;
          cyc++;
        end
        continue;
      end

      // Timed steps
      if (step.kind == SK_SHIFT && step.collect) hold_allowed = 1;
      begin
        int     len = step.length();
        int     low = wrck_low(step.divide);
        longint first = cyc;
        bit     occ_known = 0;
        bit     occ_exp = 0;
        bit     occ_raised = 0;
        bit     occ_seen_high = 0;
        bit     occ_closed = 0;
        int     mismatches_before = job.pin_mismatches;
        int     compared = 0;
        step.begin_cycle = first;
        if (step.kind == SK_ATSPEED) begin
          occ_known = env.frame(c, first - 1).occ_ack === 1'b0;
          occ_exp   = occ_known;
        end
        for (int j = 0; j < len; j++) begin
          tb_expect_t e = quiet;
          int         k = j % step.divide;
          int         p = j / step.divide;
          tb_frame_t  f;
          if (cyc > stop_at) break;
          f = env.frame(c, cyc);
          e.sel = step.select;
          e.wsi = held_wsi;
          e.wsi_care = wsi_care;
          e.wpi = held_wpi;
          e.wpi_care = wpi_care;
          step_frame(step, j, e);
          if (step.kind == SK_SHIFT && k == low) job.shift_periods_seen++;
          if (step.kind == SK_ATSPEED) begin
            if (j > 0 && occ_exp && env.frame(c, cyc - 1).occ_ack === 1'b1) occ_exp = 0;
            e.occ_care = occ_known;
            e.occ_req  = occ_exp;
            if (f.occ_req === 1'b1) begin
              occ_raised = 1;
              if (f.pulses != 2'(step.pulses - 1) || f.spacing != step.spacing ||
                  f.los != step.los) begin
                sgi_report::fail(job.name, $sformatf(
                                 "cycle %0d: OCC pulses %0d spacing %0d LOS %0b, expected %0d %0d %0b",
                                 cyc,
                                 f.pulses,
                                 f.spacing,
                                 f.los,
                                 step.pulses - 1,
                                 step.spacing,
                                 step.los
                                 ));
              end
            end
            if (occ_raised && f.occ_ack === 1'b1) occ_seen_high = 1;
            else if (occ_seen_high && f.occ_ack === 1'b0) occ_closed = 1;
          end
          compare_frame(job, cyc, e, $sformatf("%s cycle %0d", step.describe(), j));
          last_dcmp = e.dcmp;
          compared++;
          cyc++;
          if (k == 0 && step.sampled()) begin
            int held = collect_hold(job, cyc - 1, e, low, stop_at);
            if (held > 0 && !hold_allowed) begin
              sgi_report::fail(job.name, $sformatf(
                               "cycle %0d: %s period %0d held %0d cycles, with no collected response before it",
                               cyc,
                               step.describe(),
                               p,
                               held
                               ));
            end
            for (int h = 0; h < held; h++) begin
              compare_frame(job, cyc, e, $sformatf("%s hold in period %0d", step.describe(), p));
              cyc++;
            end
            job.holds_seen += held;
            if (held > 0) job.hold_events++;
          end
        end
        step.played = compared == len;
        if (step.played && step.dcmp_follow != 0 && job.pin_mismatches == mismatches_before) begin
          if (step.kind == SK_CAPTURE) job.follow_seen[0] = 1;
          if (step.kind == SK_ATSPEED) job.follow_seen[step.los ? 2 : 1] = 1;
        end
        level = step.dcmp_level;

        // Held data after the step
        if (step.kind == SK_SHIFT) begin
          if (step.par) begin
            held_wpi = step.stim[step.count-1] & low_mask(step.width);
            wpi_care = low_mask(step.width);
          end else begin
            held_wsi = step.stim[step.count-1][0];
            wsi_care = 1;
          end
        end else if (step.kind == SK_POLL) begin
          bit [31:0] last = step.poll_stim(step.count - 1);
          if (step.par) begin
            held_wpi = last;
            wpi_care = 32'hFFFF_FFFF;
          end else begin
            held_wsi = last[0];
            wsi_care = 1;
          end
        end else if (step.kind == SK_ATSPEED && step.los) begin
          if (step.par) begin
            held_wpi = step.launch & low_mask(step.width);
            wpi_care = low_mask(step.width);
          end else begin
            held_wsi = step.launch[0];
            wsi_care = 1;
          end
        end
        sel = step.select;
        if (step.kind == SK_POLL && !step.matched && cyc <= stop_at) begin
          end_point = cyc;
          end_kind  = SK_POLL;
          break;
        end
        if (step.kind == SK_ATSPEED && cyc <= stop_at && !occ_closed) begin
          end_point = cyc;
          end_kind = SK_ATSPEED;
          job.effective_cause = CA_CAPTURE_TIMEOUT;
          job.abort_step = i;
          for (int n = i + 1; n < pred.steps.size(); n++) begin
            if (pred.steps[n].timed()) begin
              next_dcmp = pred.steps[n].dcmp_value();
              break;
            end
          end
          break;
        end
      end
    end

    // Aborts from outside the program
    if (stop_at < 64'h7FFF_FFFF_FFFF_FFFF && (end_point < 0 || stop_at < end_point)) begin
      end_point = stop_at;
      end_kind  = SK_ERROR;
      if (iso_lost >= 0 && iso_lost == stop_at) job.effective_cause = CA_ISOLATION_LOST;
    end
    if (end_point < 0) begin
      sgi_report::fail(job.name, "schedule ran out of steps before END");
      return;
    end
    job.end_cycle = end_point;

    // Strobes parked and the wrapper reset
    begin
      longint limit = job.post_cycle >= 0 ? job.post_cycle - 1 : env.last_cycle();
      longint wrstn_low = -1;
      for (longint cycle = end_point; cycle <= limit; cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        bit        strobes = f.wrck | f.sel | f.shift | f.capt | f.upd;
        if (wrstn_low < 0 && f.wrstn === 1'b0) wrstn_low = cycle;
        if (end_kind == SK_END && cycle == end_point && (strobes | f.occ_req) !== 1'b0) begin
          sgi_report::fail(job.name, $sformatf("strobes not low in the END cycle %0d", cycle));
        end
        if ((end_kind == SK_POLL || underrun_end) && cycle == end_point &&
            ((strobes | f.occ_req) !== 1'b0 || f.dcmp !== 4'h0)) begin
          sgi_report::fail(job.name, $sformatf(
                           "strobes or dcmp_o not parked in the %s abort cycle %0d (wrck %b sel %b shift %b capt %b upd %b dcmp %h)",
                           underrun_end ? "UNDERRUN" : "POLL_TIMEOUT",
                           cycle,
                           f.wrck,
                           f.sel,
                           f.shift,
                           f.capt,
                           f.upd,
                           f.dcmp
                           ));
        end
        if (cycle >= end_point + 4) begin
          if (strobes !== 1'b0 || f.wrstn !== 1'b0 || f.wsi !== 1'b0 || f.wpi !== 32'h0) begin
            sgi_report::fail(job.name, $sformatf(
                             "cycle %0d: wrapper not parked and reset %0d cycles after the job left RUN (wrck %b sel %b shift %b capt %b upd %b wrstn %b wsi %b wpi %h)",
                             cycle,
                             cycle - end_point,
                             f.wrck,
                             f.sel,
                             f.shift,
                             f.capt,
                             f.upd,
                             f.wrstn,
                             f.wsi,
                             f.wpi
                             ));
            break;
          end
        end
      end
      if (wrstn_low >= 0) begin
        job.park_cycle = wrstn_low;
        if (end_kind != SK_END) begin
          int latency = int'(wrstn_low - end_point);
          if (latency > env.worst_abort_latency) env.worst_abort_latency = latency;
        end
      end
    end

    // dcmp_o after the job: bits only fall, and all are zero from the cycle after an abort
    // cycle, or four cycles after END. An outside abort cycle was compared with the schedule,
    // and a capture timeout meets the first cycle of the next step.
    begin
      longint   limit = job.post_cycle >= 0 ? job.post_cycle - 1 : env.last_cycle();
      longint   zero_from = end_kind == SK_END ? end_point + 4 :
          end_kind == SK_POLL || underrun_end ? end_point : end_point + 1;
      longint   from = end_kind == SK_ERROR && end_point == stop_at ? end_point + 1 : end_point;
      bit [3:0] allowed = end_kind == SK_ATSPEED ? last_dcmp | next_dcmp : last_dcmp;
      for (longint cycle = from; cycle <= limit; cycle++) begin
        tb_frame_t f = env.frame(c, cycle);
        if (cycle >= zero_from) allowed = 0;
        if ($isunknown(f.dcmp) || (f.dcmp & ~allowed) != 0) begin
          sgi_report::fail(job.name, $sformatf(
                           "cycle %0d: dcmp_o %h, %0d cycles after the job left RUN in cycle %0d (%s), allowed %h",
                           cycle,
                           f.dcmp,
                           cycle - end_point,
                           end_point,
                           end_kind == SK_END ? "END" : "abort",
                           allowed
                           ));
          break;
        end
        allowed &= f.dcmp;
      end
    end
  endfunction

  // Cycles held at k = 0 of a sampled period: the frame of k = 0 repeats and WRCK rises L
  // cycles after the last repeat, so the run of frames equal to k = 0 is L plus the hold
  local function int collect_hold(sgi_job job, longint first, tb_expect_t e, int low,
                                  longint stop_at);
    int run = 1;
    while (first + run <= stop_at && first + run <= env.last_cycle() &&
           frame_matches(env.frame(job.channel, first + run), e)) begin
      run++;
    end
    if (first + run > env.last_cycle() || first + run > stop_at) return 0;
    return run > low ? run - low : 0;
  endfunction

  // Shift periods on the pins in a cycle window
  function int count_shift_periods(int c, longint from, longint to);
    int count = 0;
    for (longint cycle = from; cycle < to; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      tb_frame_t p = env.frame(c, cycle - 1);
      if (f.wrck === 1'b1 && p.wrck === 1'b0 && f.shift === 1'b1) count++;
    end
    return count;
  endfunction
endclass
