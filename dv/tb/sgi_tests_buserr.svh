// Bus errors on program reads

class sgi_test_buserr extends sgi_test_base;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "bus_error": test_bus_error();
      default: super.body();
    endcase
  endtask

  // Read bursts of an address range accepted by a cycle and not complete by it
  function int reads_in_flight(bit [39:0] low, bit [39:0] high, longint cycle);
    int beats[int];
    int count = 0;
    foreach (env.mem.r_log[i]) begin
      if (env.mem.r_log[i].cycle > cycle) continue;
      if (beats.exists(env.mem.r_log[i].burst)) beats[env.mem.r_log[i].burst]++;
      else beats[env.mem.r_log[i].burst] = 1;
    end
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      int     seen = beats.exists(i) ? beats[i] : 0;
      if (ar.addr < low || ar.addr >= high || ar.cycle > cycle) continue;
      if (seen <= ar.len) count++;
    end
    return count;
  endfunction

  // Last beat of a line range
  function longint last_beat_in(bit [35:0] low, bit [35:0] high);
    longint last = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.line >= low && beat.line <= high && beat.cycle > last) last = beat.cycle;
    end
    return last;
  endfunction

  // First beat of a line range accepted after a cycle
  function longint first_beat_in(bit [35:0] low, bit [35:0] high, longint from);
    longint first = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (beat.cycle < from || beat.line < low || beat.line > high) continue;
      if (first < 0 || beat.cycle < first) first = beat.cycle;
    end
    return first;
  endfunction

  // Raise the read latency once a read of the line has been accepted
  task automatic slow_reads_after(bit [35:0] line);
    int checked = 0;
    bit found = 0;
    while (!found) begin
      env.wait_cycles(1);
      for (; checked < env.mem.ar_log.size(); checked++) begin
        tb_ar_t    ar = env.mem.ar_log[checked];
        bit [35:0] first = ar.addr[39:4];
        if (line >= first && line <= first + 36'(ar.len)) found = 1;
      end
    end
    env.mem.lat_min = 10000;
    env.mem.lat_max = 10200;
  endtask

  // SLVERR on a read of a running job, then a clean job on the same channel
  task automatic test_bus_error();
    int                c = urand(0, NCH - 1);
    int                patterns = 8;
    bit         [39:0] base = 40'hE0_0000_0000;
    bit         [39:0] next_base = 40'hE1_0000_0000;
    sgi_program        prog;
    sgi_job            job;
    sgi_job            next;
    bit         [35:0] first_line;
    bit         [35:0] last_line;
    bit         [35:0] error_line;
    longint            error_beat;
    int                latency;
    longint            parked = -1;
    int                stale;
    env.mem.lat_min = 250;
    env.mem.lat_max = 350;

    // Build a program several rings long, so the error line is read in RUN
    prog = long_scan(c, "bus_error", patterns, 16);
    while (prog.length_bytes() < 4 * 16 * TB_RING_LINES && patterns < 256) begin
      patterns *= 2;
      prog = long_scan(c, "bus_error", patterns, 16);
    end
    job = new_job("bus_error", c, prog, base, RES_CORE_MODE);
    first_line = job.base[39:4];
    last_line = 36'((job.base + 40'(job.prog_len) - 1) >> 4);
    error_line = first_line + (last_line - first_line) * 3 / 4;
    require(error_line - first_line >= 2 * TB_RING_LINES, "error line beyond the first fill");
    sgi_report::info(name, $sformatf(
                     "channel %0d, %0d program lines, SLVERR from line %0d on",
                     c,
                     last_line - first_line + 1,
                     error_line - first_line
                     ));

    // Mark the rest of the program with SLVERR, so that discarded reads also fail
    for (bit [35:0] line = error_line; line <= last_line; line++) env.mem.rd_err_line[line] = 2'b10;

    // Slow the reads from one burst ahead of the error line, so that a burst issued
    // while the SLVERR beat is awaited is still in flight when the next job starts
    fork
      slow_reads_after(error_line - 36'd16);
    join_none

    // Aborted with BUS_ERROR
    job.expect_cause = CA_BUS_ERROR;
    job.skip_pins = 1;
    env.start_job(job);
    env.wait_job(job, 200000);
    env.check_job(job);
    require(job.dispatched, "bus error job dispatched");
    error_beat = first_beat_in(error_line, last_line, job.start_cycle);
    require(error_beat > job.dispatch_cycle, "SLVERR beat returned while the job ran");

    // Strobes parked and WRSTN asserted after the error beat, and quiet up to the outcome
    latency = wrstn_latency(c, error_beat);
    sgi_report::check(latency >= 0 && latency <= 64, name, $sformatf(
                      "WRSTN asserted %0d cycles after the SLVERR beat, requirement 64", latency));
    for (longint cycle = error_beat; cycle < job.post_cycle; cycle++) begin
      tb_frame_t f = env.frame(c, cycle);
      bit quiet = {f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.wrstn, f.wsi, f.wpi} === '0;
      if (quiet && parked < 0) parked = cycle;
      if (parked >= 0 && !quiet) begin
        sgi_report::fail(name, $sformatf(
                         "cycle %0d: wrapper left its parked state after the bus error (wrck %b sel %b shift %b capt %b upd %b occ %b wrstn %b wsi %b wpi %h)",
                         cycle,
                         f.wrck,
                         f.sel,
                         f.shift,
                         f.capt,
                         f.upd,
                         f.occ_req,
                         f.wrstn,
                         f.wsi,
                         f.wpi
                         ));
        break;
      end
    end
    sgi_report::check(parked >= 0 && parked <= error_beat + 64, name, $sformatf(
                      "wrapper parked and reset %0d cycles after the SLVERR beat, requirement 64",
                      parked - error_beat
                      ));
    result($sformatf(
           "WRSTN asserted %0d, wrapper parked %0d cycles after the SLVERR beat",
           latency,
           parked - error_beat
           ));

    // The next job runs clean while discarded reads still return SLVERR
    next = new_job(
        "after_bus_error",
        c,
        short_scan(
            c, RES_CORE_MODE, "after_bus_error"
        ),
        next_base,
        RES_CORE_MODE
    );
    env.start_job(next);
    env.mem.lat_min = 250;
    env.mem.lat_max = 350;
    stale = reads_in_flight({first_line, 4'h0}, {last_line + 36'd1, 4'h0}, next.start_cycle);
    sgi_report::info(name, $sformatf(
                     "SLVERR beat %0d, outcome posted %0d, next start %0d, last beat of the program %0d, %0d discarded reads in flight at the next start",
                     error_beat,
                     job.post_cycle,
                     next.start_cycle,
                     last_beat_in(
                         first_line, last_line
                     ),
                     stale
                     ));
    require(stale > 0, "discarded reads with SLVERR in flight at the next start");
    env.wait_job(next, 100000);
    env.check_job(next);
    require(next.dispatched, "job after the bus error dispatched");
    env.mem.rd_err_line.delete();
    require(env.jobs_checked == 2, "two jobs checked");
  endtask
endclass
