// Checker of the fetch path against the memory and the jobs

class fetch_checker;
  // Cycles the design may take to report, from the bus to the status
  localparam int unsigned ERROR_LATENCY = 8;
  localparam int unsigned COMMIT_LATENCY = 8;
  localparam int unsigned EMPTY_FILL_LATENCY = 4;

  // Cycles from the switch to RUN to the first AR that RUN can have asked
  // for: the request register, then the AR queue
  localparam int unsigned RUN_TO_AR = 2;

  // Cycles a channel in a decode wait may go without a request while its
  // credit covers the next burst. The request register follows the credit
  // by one cycle, and a grant takes the request down for two cycles while
  // the next burst is sized, in which the granted AR can be on its way to
  // the bus and not yet counted here. A start takes two cycles to load the
  // job and size its first burst. One cycle is left spare.
  localparam int unsigned REQUEST_LATENCY = 3;

  longint      cycle;
  int unsigned errors;
  fetch_job    jobs             [           $];
  fetch_job    fetching         [           $];
  fetch_job    current          [NUM_CHANNELS];
  longint      last_flush       [NUM_CHANNELS];
  longint      last_stale_rlast [NUM_CHANNELS];
  int unsigned stale_outstanding[NUM_CHANNELS];
  int unsigned newest_fetching  [NUM_CHANNELS];
  bit          newest_valid     [NUM_CHANNELS];
  bit          decode_wait      [NUM_CHANNELS];
  int unsigned request_wait     [NUM_CHANNELS];

  // What was checked
  int unsigned lines;
  int unsigned ars;
  int unsigned stale_ars;
  int unsigned stale_beats;
  int unsigned stale_errors;
  int unsigned error_pulses;
  int unsigned fill_dones;
  int unsigned flushes;
  int unsigned jobs_done;
  int unsigned fill_share_max;
  int unsigned stalls;
  int unsigned status_checks;
  int unsigned page_splits;
  int unsigned bank_run;
  int unsigned bank_run_max;
  int unsigned bank_runs_full;
  int unsigned bank_last;
  longint      bank_cycle;
  int unsigned reserve_run_checks;
  int unsigned reserve_fill_checks;
  int unsigned run_full_cycles;
  int unsigned fill_while_run_full;
  int unsigned run_pool_held;
  int unsigned pass_matches;
  int unsigned filled_ars;
  int unsigned wait_credit_cycles;
  int unsigned request_wait_max;
  int unsigned wait_fills;
  longint      latency_max;

  function new();
    foreach (last_flush[c]) begin
      last_flush[c]       = -100;
      last_stale_rlast[c] = -100;
    end
  endfunction

  function void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Job starts, exits and a reset of the block
  function void start(int c, fetch_job job);
    job.channel     = c;
    job.started     = 1'b1;
    job.start_cycle = cycle;
    current[c]      = job;
    jobs.push_back(job);
    if (job.nlines != 0) fetching.push_back(job);
  endfunction

  function void flush(int c);
    fetch_job job;
    job = current[c];
    last_flush[c] = cycle;
    if (job == null) return;
    job.flushed     = 1'b1;
    job.flush_cycle = cycle;
    stale_outstanding[c] += job.outstanding();
    flushes++;
    if (job.delivered == job.nlines) jobs_done++;
    current[c] = null;
  endfunction

  function void reset_all();
    foreach (jobs[i]) begin
      jobs[i].dead    = 1'b1;
      jobs[i].flushed = 1'b1;
    end
    fetching.delete();
    foreach (current[c]) begin
      current[c]           = null;
      stale_outstanding[c] = 0;
      newest_valid[c]      = 1'b0;
      decode_wait[c]       = 1'b0;
      request_wait[c]      = 0;
      last_flush[c]        = cycle;
    end
  endfunction

  // One accepted AR: the next burst of exactly one job, sized by the rule
  function fetch_burst check_ar(int unsigned id, addr_t addr, logic [7:0] arlen, logic [2:0] size,
                                logic [1:0] kind, logic [3:0] cache, logic [2:0] prot, bit id_busy);
    fetch_job    job;
    fetch_burst  burst;
    line_addr_t  line;
    int unsigned len;
    int          match;
    ars++;
    if (size != 3'(LINE_OFF_W)) fail($sformatf("ARSIZE %0d", size));
    if (kind != 2'b01) fail($sformatf("ARBURST %0d", kind));
    if (cache != 4'b0011) fail($sformatf("ARCACHE %0h", cache));
    if (prot != 3'b000) fail($sformatf("ARPROT %0h", prot));
    if (id >= NUM_SLOTS) begin
      fail($sformatf("ARID %0d above the read slots", id));
      return null;
    end
    if (id_busy) fail($sformatf("ARID %0d reused before its RLAST", id));
    len = int'(arlen) + 1;
    if (len > MAX_BURST_BEATS) fail($sformatf("ARLEN %0d", arlen));
    if (addr[LINE_OFF_W-1:0] != '0) fail($sformatf("ARADDR 0x%0h not line aligned", addr));
    line = addr[AXI_ADDR_W-1:LINE_OFF_W];
    if (int'(line % PAGE_LINES) + len > PAGE_LINES) begin
      fail($sformatf("burst at 0x%0h of %0d beats crosses 4 KB", addr, len));
    end

    // Find the job whose next burst this is
    match = -1;
    foreach (fetching[i]) begin
      if (!fetching[i].dead && (fetching[i].next_line() == line)) match = i;
    end
    if (match < 0) begin
      fail($sformatf("AR at 0x%0h is no job's next burst", addr));
      return null;
    end
    job = fetching[match];
    if ((job.next_len() < MAX_BURST_BEATS) && (job.nlines - job.ar_lines > job.next_len())) begin
      page_splits++;
    end
    if (len != job.next_len()) begin
      fail($sformatf(
           "AR at 0x%0h of %0d beats, %s expects %0d", addr, len, job.name(), job.next_len()));
    end

    // An uncorrectable line stops the job's requests
    if (job.ecc_error_seen && !job.flushed && (cycle > job.ecc_error_cycle + ERROR_LATENCY)) begin
      fail($sformatf("AR of %s %0d cycles after its ECC error", job.name(),
                     cycle - job.ecc_error_cycle));
    end

    // A new job fetches only once the old job's bursts are back
    if (!job.flushed && (stale_outstanding[job.channel] != 0)) begin
      fail($sformatf(
           "%s fetches while %0d discarded bursts are outstanding",
           job.name(),
           stale_outstanding[job.channel]
           ));
    end
    if (newest_valid[job.channel] && (newest_fetching[job.channel] > job.serial)) begin
      fail($sformatf("AR of %s after a newer job's AR", job.name()));
    end
    newest_fetching[job.channel] = job.serial;
    newest_valid[job.channel]    = 1'b1;
    if (job.flushed) begin
      stale_ars++;
      stale_outstanding[job.channel]++;
    end

    burst          = new();
    burst.job      = job;
    burst.id       = id;
    burst.line     = line;
    burst.len      = len;
    burst.ar_cycle = cycle;
    job.add_burst(burst);
    if (job.ar_lines >= job.nlines) fetching.delete(match);
    return burst;
  endfunction

  // One R beat handed over
  function void beat(fetch_burst burst, bit error, bit last);
    fetch_job    job;
    int unsigned bank;
    job = burst.job;
    if (job.dead) return;
    if (job.flushed) stale_beats++;

    // Measure runs of beats that write one RAM bank in consecutive cycles
    if (!job.flushed && !error) begin
      bank = int'((burst.line - job.first_line + line_addr_t'(burst.beat)) % NUM_BANKS);
      if ((bank == bank_last) && (cycle == bank_cycle + 1)) begin
        bank_run++;
      end else begin
        bank_run = 1;
      end
      if (bank_run > bank_run_max) bank_run_max = bank_run;
      if (bank_run == NUM_SLOTS) bank_runs_full++;

      // Fail a run longer than the slots, which the line buffer size rests
      // on. A single bank takes every beat, so the small build is left out.
      if ((NUM_BANKS > 1) && (bank_run == NUM_SLOTS + 1)) begin
        fail($sformatf("%0d writes to bank %0d in a row, more than the %0d slots", bank_run, bank,
                       NUM_SLOTS));
      end
      bank_last  = bank;
      bank_cycle = cycle;
    end
    if (error) begin
      if (job.flushed) begin
        stale_errors++;
      end else if (!job.error_sent) begin
        job.error_sent  = 1'b1;
        job.error_cycle = cycle;
      end
    end
    if (last) begin
      burst.last_cycle = cycle;
      if (cycle - burst.present_cycle > latency_max) latency_max = cycle - burst.present_cycle;
      job.finish_burst(cycle);
      if (job.flushed) begin
        stale_outstanding[job.channel]--;
        last_stale_rlast[job.channel] = cycle;
      end
    end
  endfunction

  // One program line handed to a channel
  function void line(int c, line_t data);
    fetch_job   job;
    line_t      expected;
    line_addr_t source;
    string      hint;
    job = current[c];
    if (job == null) begin
      fail($sformatf("channel %0d took a line with no job", c));
      return;
    end
    if (job.delivered >= job.nlines) begin
      fail($sformatf("channel %0d took a line past the end of %s", c, job.name()));
      return;
    end
    if (job.ecc_bad && (job.delivered >= job.ecc_bad_index)) begin
      fail($sformatf("channel %0d took line %0d of %s, at or past its uncorrectable line %0d", c,
                     job.delivered, job.name(), job.ecc_bad_index));
    end
    expected = line_value(job.first_line + line_addr_t'(job.delivered));
    if (data !== expected) begin
      source = data[LINE_ADDR_W-1:0];
      hint = (data === line_value(source)) ? $sformatf(" (the line at 0x%0h)", {source, 4'h0}) : "";
      fail($sformatf(
           "line %0d of %s is %h, expected %h%s", job.delivered, job.name(), data, expected, hint));
    end
    job.delivered++;
    job.taken_cycle = cycle;
    lines++;
  endfunction

  // First fill: the decode wait low, nothing outstanding, and the ring had
  // no room for the next burst. The lines held are in the ring or in the
  // full line buffer, less one line if the channel took one in the cycle
  // before.
  function void check_fill(fetch_job job);
    int unsigned held;
    int unsigned in_ring;
    if (decode_wait[job.channel]) begin
      fail($sformatf("first fill of %s done in a decode wait, %0d lines taken, %0d asked for",
                     job.name(), job.delivered, job.ar_lines));
    end
    if (job.wait_fall_cycle >= 0) wait_fills++;
    if (job.outstanding() != 0) begin
      fail($sformatf(
           "first fill of %s done with %0d bursts outstanding", job.name(), job.outstanding()));
    end
    if (job.ar_lines < job.nlines) begin
      held    = job.ar_lines - job.delivered;
      in_ring = held + ((job.taken_cycle == cycle - 1) ? 1 : 0) - BUFFER_LINES;
      if (in_ring + job.next_len() <= RING_LINES) begin
        fail($sformatf(
             "first fill of %s done with %0d lines in the ring, room for %0d more",
             job.name(),
             in_ring,
             job.next_len()
             ));
      end
    end
  endfunction

  // Dispatch of the current job
  function void dispatch(int c);
    if ((current[c] != null) && (current[c].run_cycle < 0)) current[c].run_cycle = cycle;
  endfunction

  // No burst between a complete first fill and RUN. Every burst granted
  // before first_fill_done rose has committed by then, so a later AR was
  // asked for later, which only RUN may do. An AR that waited in the queue
  // behind one held by ARREADY was granted earlier than it was first shown,
  // so a fill grant just before RUN can then be missed.
  function void filled_ar(fetch_burst burst);
    fetch_job job;
    job = burst.job;
    if (job.verify || !job.fill_done_seen) return;
    filled_ars++;
    if (burst.present_cycle < job.fill_done_cycle) begin
      fail($sformatf("AR at 0x%0h of %s shown %0d cycles before its first fill was done, accepted after",
                     {burst.line, LINE_OFF_W'(0)}, job.name(),
                     job.fill_done_cycle - burst.present_cycle));
    end else if (job.run_cycle < 0) begin
      fail($sformatf("%s asked for the burst at 0x%0h %0d cycles after its first fill was done, not in RUN",
                     job.name(), {burst.line, LINE_OFF_W'(0)},
                     burst.present_cycle - job.fill_done_cycle));
    end else if (burst.present_cycle < job.run_cycle + RUN_TO_AR) begin
      fail($sformatf("%s asked for the burst at 0x%0h after its first fill was done, before RUN (AR %0d cycles after the switch)",
                     job.name(), {burst.line, LINE_OFF_W'(0)},
                     burst.present_cycle - job.run_cycle));
    end
  endfunction

  // No stall in a decode wait: while the channel waits for its decode, has
  // lines left and surely has credit for its next burst, it asks for a burst
  // within REQUEST_LATENCY cycles. The credit counted here is never above
  // the channel's own, because a line is read from the ring before it is
  // taken and a burst is allocated before its AR is accepted. An AR held by
  // ARREADY can hide a grant of the channel behind it in the queue, and
  // discarded slots hold every request back, so those cycles start the
  // count again.
  function void request(int c, bit req, bit discard_busy, bit ar_waiting);
    fetch_job job;
    job = current[c];
    if ((job == null) || !decode_wait[c] || (job.ar_lines >= job.nlines) || ar_waiting
        || discard_busy || job.ecc_bad || job.ecc_error_seen
        || (RING_LINES + job.delivered < job.ar_lines + job.next_len())) begin
      request_wait[c] = 0;
      return;
    end
    wait_credit_cycles++;
    if (req) begin
      request_wait[c] = 0;
      return;
    end
    request_wait[c]++;
    if (request_wait[c] > request_wait_max) request_wait_max = request_wait[c];
    if (request_wait[c] == REQUEST_LATENCY + 1) begin
      fail($sformatf(
           "%s asks for no burst in its decode wait, %0d cycles with credit for %0d lines: %0d taken, %0d asked for",
           job.name(), request_wait[c], job.next_len(), job.delivered, job.ar_lines));
    end
  endfunction

  // Status of one channel; returns 1 on a bus error of the current job
  function bit status(int c, fetch_status_t st, bit ar_quiet);
    fetch_job    job;
    int unsigned committed;
    int unsigned prefix;
    bit          pulse;
    pulse = 1'b0;
    job   = current[c];
    status_checks++;
    if (job == null) begin
      if (st.first_fill_done || (st.committed != '0) || st.bus_error) begin
        fail($sformatf(
             "channel %0d shows fill %0b, committed %0d, bus error %0b with no job",
             c,
             st.first_fill_done,
             st.committed,
             st.bus_error
             ));
      end
    end else begin
      // Bus errors, once and only for the job's own bursts
      if (st.bus_error) begin
        if (!job.error_sent) begin
          fail($sformatf("bus error on %s, which got no error response", job.name()));
        end else if (job.bus_error_seen) begin
          fail($sformatf("second bus error on %s", job.name()));
        end
        job.bus_error_seen = 1'b1;
        error_pulses++;
        pulse = 1'b1;
      end else if (job.error_sent && !job.bus_error_seen
                   && (cycle > job.error_cycle + ERROR_LATENCY)) begin
        fail($sformatf("bus error of %s not reported", job.name()));
        job.bus_error_seen = 1'b1;
      end

      // Commit in program order, never ahead of the returned bursts
      committed = int'(st.committed);
      prefix    = job.prefix_lines;
      if (committed < job.committed_seen) fail($sformatf("committed of %s fell", job.name()));
      if (committed > prefix) begin
        fail($sformatf(
             "%s committed %0d lines, only %0d returned in order", job.name(), committed, prefix));
      end
      if (committed < job.delivered) begin
        fail($sformatf("%s delivered %0d lines, committed %0d", job.name(), job.delivered, committed
             ));
      end
      if ((committed < prefix) && (cycle > job.prefix_cycle + COMMIT_LATENCY) && !job.ecc_bad) begin
        fail($sformatf("%s commit stalled at %0d of %0d", job.name(), committed, prefix));
      end
      job.committed_seen = committed;

      // First fill, held for the rest of the job. A pass is read as it
      // arrives, so its first fill status means nothing and is not checked.
      if (job.verify) begin
      end else if (st.first_fill_done && !job.fill_done_seen) begin
        check_fill(job);
        job.fill_done_seen  = 1'b1;
        job.fill_done_cycle = cycle;
        fill_dones++;
      end else if (!st.first_fill_done && job.fill_done_seen) begin
        fail($sformatf("first fill of %s fell", job.name()));
      end
      if ((job.nlines == 0) && !job.fill_done_seen && !job.verify
          && !(job.decode_waits() && (job.wait_fall_cycle < 0))
          && (cycle > job.start_cycle + EMPTY_FILL_LATENCY)
          && (cycle > job.wait_fall_cycle + EMPTY_FILL_LATENCY)) begin
        fail($sformatf("empty %s not filled at once", job.name()));
        job.fill_done_seen = 1'b1;
      end
    end

    // Discarded slots are reported while their bursts are outstanding
    if ((stale_outstanding[c] != 0) && (cycle >= last_flush[c] + 2) && !st.discard_busy) begin
      fail($sformatf(
           "channel %0d shows no discarded slot, %0d discarded bursts outstanding",
           c,
           stale_outstanding[c]
           ));
    end
    if (st.discard_busy && (stale_outstanding[c] == 0) && ar_quiet
        && (cycle >= last_flush[c] + 4) && (cycle >= last_stale_rlast[c] + 4)
        && !((job != null) && job.error_sent)) begin
      fail($sformatf("channel %0d shows discarded slots, none outstanding", c));
    end
    return pulse;
  endfunction

  // Match of a pass: every line taken and nothing left to discard
  function void match(int c);
    fetch_job job;
    job = current[c];
    if ((job == null) || !job.verify) begin
      fail($sformatf("channel %0d matched with no pass", c));
      return;
    end
    if (job.delivered != job.nlines) begin
      fail($sformatf("%s matched after %0d lines", job.name(), job.delivered));
    end
    if (job.outstanding() != 0) begin
      fail($sformatf("%s matched with %0d bursts outstanding", job.name(), job.outstanding()));
    end
    job.matched = 1'b1;
    pass_matches++;
    flush(c);
  endfunction

  // Reserve: RUN bursts take only the low IDs, fills and passes only the top
  // FILL_SLOTS IDs. The class is 0 when the grant's class is not known.
  function void reserve(fetch_burst burst, int granted_class);
    if (burst.job.flushed) return;
    if (granted_class == 1) begin
      reserve_run_checks++;
      if (burst.id >= NUM_SLOTS - FILL_SLOTS) begin
        fail($sformatf("RUN burst of %s on reserved ID %0d", burst.job.name(), burst.id));
      end
    end else if (granted_class == 2) begin
      reserve_fill_checks++;
      if (run_pool_held == NUM_SLOTS - FILL_SLOTS) fill_while_run_full++;
      if (burst.id < NUM_SLOTS - FILL_SLOTS) begin
        fail($sformatf("fill or pass burst of %s on ID %0d outside the reserve", burst.job.name(),
                       burst.id));
      end
    end
  endfunction

  // Count the IDs below the reserve that are outstanding
  function void run_pool(fetch_burst by_id[NUM_SLOTS]);
    run_pool_held = 0;
    for (int i = 0; i < NUM_SLOTS - FILL_SLOTS; i++) begin
      if (by_id[i] != null) run_pool_held++;
    end
    if (run_pool_held == NUM_SLOTS - FILL_SLOTS) run_full_cycles++;
  endfunction

  // First fills together hold at most FILL_SLOTS bursts
  function void fill_share(bit fill[NUM_CHANNELS]);
    int unsigned held;
    held = 0;
    foreach (current[c]) begin
      if (fill[c] && (current[c] != null)) held += current[c].outstanding();
    end
    if (held > fill_share_max) fill_share_max = held;
    if (held > FILL_SLOTS) fail($sformatf("first fills hold %0d bursts", held));
  endfunction
endclass
