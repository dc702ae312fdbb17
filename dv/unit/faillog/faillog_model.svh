// Fail-log reference model and scoreboard

// One write burst, from its AW until its B
class faillog_burst;
  int unsigned seq;
  int unsigned beats;
  bit          done;
  rec_bits_t   records[$];

  function new(int unsigned seq, int unsigned beats);
    this.seq   = seq;
    this.beats = beats;
    this.done  = 1'b0;
  endfunction
endclass

// What one channel's job has sent and what of it the log holds
class faillog_job;
  bit              active;
  int unsigned     number;
  rec_bits_t       sent            [$];
  longint unsigned sent_cycle      [$];
  int unsigned     logged;
  int unsigned     next_index;
  int unsigned     logged_data;
  bit              fail_cut;
  bit              keep_data;
  bit              disabled;
  int unsigned     cap;
  bit              calm;
  bit              must_error_drop;
  bit              error_in_job;

  function void start(int unsigned cap, bit calm, bit stopped, bit disabled);
    active = 1'b1;
    number++;
    sent.delete();
    sent_cycle.delete();
    this.disabled   = disabled;
    logged          = 0;
    next_index      = 0;
    logged_data     = 0;
    fail_cut        = 1'b0;
    keep_data       = 1'b0;
    this.cap        = cap;
    this.calm       = calm;
    must_error_drop = 1'b0;
    error_in_job    = stopped;
  endfunction
endclass

class faillog_model;
  // Log set-up as software wrote it
  bit              log_en;
  int unsigned     size_log2;
  longint unsigned base;
  int unsigned     rptr;

  // Expected log state
  int unsigned     wptr;
  int unsigned     next_seq;
  bit              stopped;
  longint unsigned error_cycle;
  rec_bits_t       logged_seq[int unsigned];
  faillog_burst    bursts                             [           $];
  faillog_job      jobs                               [NUM_CHANNELS];

  // Job of every record not yet logged, and error_drop of every ended job.
  // A record lost to an error can reach the bus long after its job ended.
  longint unsigned record_job                         [  rec_bits_t];
  bit              ended_error_drop[longint unsigned];

  // Restart request waiting for its answer
  bit              restart_asked;
  bit              restart_must;
  bit              restart_refuse;

  // Ring fill phase
  int unsigned     phase_sent;
  int unsigned     phase_logged;
  int unsigned     phase_free;

  // Results
  int unsigned     errors;
  int unsigned     hits[string];
  longint unsigned cycle;

  function new();
    for (int c = 0; c < NUM_CHANNELS; c++) jobs[c] = new();
    reset();
  endfunction

  function void reset();
    wptr     = 0;
    next_seq = 0;
    rptr     = 0;
    stopped  = 1'b0;
    logged_seq.delete();
    bursts.delete();
    record_job.delete();
    ended_error_drop.delete();
    restart_asked = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      jobs[c].start(0, 1'b0, 1'b0, 1'b0);
      jobs[c].active = 1'b0;
    end
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, text);
  endfunction

  function void hit(string name);
    if (hits.exists(name)) hits[name]++;
    else hits[name] = 1;
  endfunction

  function int unsigned count_of(string name);
    return hits.exists(name) ? hits[name] : 0;
  endfunction

  function int unsigned ring_size();
    return 1 << size_log2;
  endfunction

  function longint unsigned addr_of(int unsigned seq);
    return base + 16 * longint'(seq & (ring_size() - 1));
  endfunction

  // Software enables the log: records count from zero unless the log is stopped
  function void enable();
    if (!stopped) begin
      wptr     = 0;
      next_seq = 0;
      logged_seq.delete();
    end
  endfunction

  function void job_start(int c, int unsigned cap, bit calm);
    jobs[c].start(cap, calm, stopped, !log_en);
    hit("job start");
  endfunction

  // With the log disabled a fail record is ignored and a DATA record is counted as dropped
  function void record(int c, rec_bits_t rec, bit truncated_seen);
    bit data = (rec[31:28] == 4'(REC_DATA));
    if (!jobs[c].active) fail($sformatf("channel %0d sent a record outside a job", c));
    if (!log_en) begin
      if (data) begin
        jobs[c].sent.push_back(rec);
        jobs[c].sent_cycle.push_back(cycle);
        hit("DATA record with the log disabled");
      end else begin
        hit("fail record with the log disabled");
      end
      return;
    end
    if (data) hit("DATA record");
    jobs[c].sent.push_back(rec);
    jobs[c].sent_cycle.push_back(cycle);
    record_job[rec] = job_key(c, jobs[c].number);
    phase_sent++;
    hit("record");

    // A record that finds the log stopped is lost to the error
    if (stopped) begin
      hit("record while stopped");
      if (!truncated_seen) jobs[c].must_error_drop = 1'b1;
    end
  endfunction

  // A new AW after the error would break the stop rule
  function void new_aw();
    if (stopped) fail("a new AW was presented after a write error");
  endfunction

  function void aw(longint unsigned addr, int unsigned len, int unsigned id, int unsigned size,
                   int unsigned burst, int unsigned cache, int unsigned prot);
    faillog_burst    entry;
    int unsigned     beats = len + 1;
    longint unsigned want = addr_of(next_seq);
    hit("aw");
    if (id != 0) fail($sformatf("AWID %0d", id));
    if (size != 4) fail($sformatf("AWSIZE %0d", size));
    if (burst != 1) fail($sformatf("AWBURST %0d", burst));
    if (cache != 3) fail($sformatf("AWCACHE %0d", cache));
    if (prot != 0) fail($sformatf("AWPROT %0d", prot));
    if (beats > 16) fail($sformatf("AWLEN %0d", len));
    if (addr != want) begin
      fail($sformatf("AW address %h for record %0d, expected %h", addr, next_seq, want));
    end
    if ((addr % 4096) + 16 * beats > 4096) fail($sformatf("AW at %h crosses 4 KB", addr));
    if ((next_seq & (ring_size() - 1)) + beats > ring_size()) begin
      fail($sformatf("AW at %h of %0d beats crosses the ring end", addr, beats));
    end
    if (next_seq + beats - 1 - rptr >= ring_size()) begin
      fail($sformatf(
           "AW writes record %0d over unread record, LOG_RPTR %0d", next_seq + beats - 1, rptr));
    end
    entry = new(next_seq, beats);
    bursts.push_back(entry);
    next_seq += beats;
  endfunction

  function void burst_done(int unsigned index, rec_bits_t records[$]);
    int found = -1;
    foreach (bursts[i]) begin
      if (!bursts[i].done && (found < 0)) found = i;
    end
    if (found < 0) begin
      fail($sformatf("burst %0d finished without an address", index));
      return;
    end
    bursts[found].records = records;
    bursts[found].done    = 1'b1;
    if (stopped) begin
      foreach (records[i]) lose(records[i]);
    end
  endfunction

  function longint unsigned job_key(int c, int unsigned number);
    return (longint'(c) << 32) | longint'(number);
  endfunction

  // Mark the job of a record that the error took
  function void lose(rec_bits_t rec);
    int              c = int'(rec[27:24]);
    longint unsigned key;
    if (!record_job.exists(rec)) begin
      fail($sformatf("lost record %h of channel %0d was never sent or was logged", rec, c));
      return;
    end
    key = record_job[rec];
    record_job.delete(rec);
    if ((c >= NUM_CHANNELS) || (key >> 32 != longint'(c))) begin
      fail($sformatf("lost record %h names channel %0d", rec, c));
    end else if (jobs[c].active && (key == job_key(c, jobs[c].number))) begin
      jobs[c].must_error_drop = 1'b1;
      jobs[c].error_in_job    = 1'b1;
    end else if (!ended_error_drop.exists(key)) begin
      fail($sformatf("lost record %h belongs to no job of channel %0d", rec, c));
    end else if (!ended_error_drop[key]) begin
      fail($sformatf("channel %0d ended a job without error_drop, then lost its record", c));
    end
    hit("record lost to an error");
    if (rec[31:28] == 4'(REC_DATA)) hit("DATA record lost to an error");
  endfunction

  function void b(bit [1:0] resp, longint unsigned now);
    faillog_burst entry;
    if (bursts.size() == 0) begin
      fail("B without a burst");
      return;
    end
    entry = bursts.pop_front();
    if (!entry.done) fail("B before the burst's data");
    hit("b");

    // The first error loses this burst and every burst behind it
    if (!stopped && resp[1]) begin
      stopped     = 1'b1;
      error_cycle = now;
      hit("write error");
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (jobs[c].active) jobs[c].error_in_job = 1'b1;
      end
      foreach (entry.records[i]) lose(entry.records[i]);
      foreach (bursts[j]) begin
        if (bursts[j].done) begin
          foreach (bursts[j].records[i]) lose(bursts[j].records[i]);
        end
      end
    end else if (!stopped) begin
      if (entry.seq != wptr) fail($sformatf("B for record %0d, LOG_WPTR %0d", entry.seq, wptr));
      foreach (entry.records[i]) accept(entry.seq + i, entry.records[i]);
      wptr += entry.beats;
    end
  endfunction

  // An acknowledged record must be the next one its channel sent that the log keeps. After
  // the first dropped fail record only DATA records are kept, so the fail records in front
  // of a DATA record may be left out, and that marks the cut.
  function void accept(int unsigned seq, rec_bits_t rec);
    int          c = int'(rec[27:24]);
    faillog_job  job;
    int unsigned index;
    bit          data = (rec[31:28] == 4'(REC_DATA));
    if ((c >= NUM_CHANNELS) || !jobs[c].active) begin
      fail($sformatf("record %0d names channel %0d, which has no job", seq, c));
      return;
    end
    job   = jobs[c];
    index = job.next_index;
    while ((index < job.sent.size()) && (job.sent[index] != rec) &&
           (job.sent[index][31:28] != 4'(REC_DATA))) begin
      index++;
    end
    if (index >= job.sent.size()) begin
      fail($sformatf("record %0d of channel %0d was never sent or is out of order: %h", seq, c,
                     rec));
    end else if (rec != job.sent[index]) begin
      fail($sformatf(
           "record %0d of channel %0d is %h, expected its record %0d %h",
           seq,
           c,
           rec,
           index,
           job.sent[index]
           ));
    end else if (!data && (job.fail_cut || (index != job.next_index))) begin
      fail($sformatf("channel %0d logged fail record %h after a dropped fail record", c, rec));
    end else begin
      if (index != job.next_index) begin
        job.fail_cut = 1'b1;
        hit("fail records left out before a DATA record");
      end
      for (int unsigned i = job.next_index; i < index; i++) record_job.delete(job.sent[i]);
      if (data && job.fail_cut) hit("DATA record logged after a dropped fail record");
      if (data) job.logged_data++;
      record_job.delete(rec);
      job.next_index = index + 1;
      job.logged++;
      phase_logged++;
      logged_seq[seq] = rec;
      hit("record logged");
    end
  endfunction

  // Software writes one to LOG_STATUS.ERROR; the answer shows next cycle
  function void ask_restart(bit must, bit refuse);
    restart_asked  = 1'b1;
    restart_must   = must;
    restart_refuse = refuse;
    hit("restart asked");
  endfunction

  // Compare the outputs of one cycle with the model
  function void check_cycle(int unsigned wptr_seen, bit error_seen,
                            log_status_t status[NUM_CHANNELS]);
    if (restart_asked) begin
      restart_asked = 1'b0;
      if (!error_seen) begin
        if (restart_refuse) fail("restart taken while a write was outstanding");
        stopped  = 1'b0;
        next_seq = wptr;
        hit("restart taken");
      end else begin
        if (restart_must) fail("restart refused with nothing outstanding");
        hit("restart refused");
      end
    end
    if (error_seen != stopped)
      fail($sformatf("LOG_STATUS.ERROR %0b, expected %0b", error_seen, stopped));
    if (wptr_seen != wptr) fail($sformatf("LOG_WPTR %0d, expected %0d", wptr_seen, wptr));
    hit("pointer check");

    // Pending means a record that is neither acknowledged nor counted
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      longint open = longint'(jobs[c].sent.size()) - longint'(jobs[c].logged) -
                     longint'(status[c].overflow_count);
      if (open < 0) begin
        fail($sformatf(
             "channel %0d counts %0d overflows with %0d sent and %0d logged",
             c,
             status[c].overflow_count,
             jobs[c].sent.size(),
             jobs[c].logged
             ));
      end
      if (status[c].pending != (open > 0)) begin
        fail($sformatf("channel %0d pending %0b with %0d records open", c, status[c].pending, open
             ));
      end
    end
    hit("pending check");
  endfunction

  // Check a finished job against the rules of the log
  function void job_end(int c, log_status_t status);
    faillog_job  job = jobs[c];
    int unsigned sent = job.sent.size();
    int unsigned want;
    if (status.overflow_count != sent - job.logged) begin
      fail($sformatf(
           "channel %0d: OVERFLOW_COUNT %0d, expected %0d (%0d sent, %0d logged)",
           c,
           status.overflow_count,
           sent - job.logged,
           sent,
           job.logged
           ));
    end
    if (status.truncated != (sent != job.logged)) begin
      fail($sformatf(
           "channel %0d: TRUNCATED %0b with %0d sent and %0d logged",
           c,
           status.truncated,
           sent,
           job.logged
           ));
    end
    if (job.logged > job.cap) begin
      fail($sformatf("channel %0d logged %0d records with LOG_CAP %0d", c, job.logged, job.cap));
    end
    if (job.calm) begin
      want = job.disabled ? 0 : (sent < job.cap) ? sent : job.cap;
      if (job.logged != want) begin
        fail($sformatf(
             "channel %0d logged %0d of %0d records with LOG_CAP %0d, expected %0d",
             c,
             job.logged,
             sent,
             job.cap,
             want
             ));
      end
      hit("exact job");
    end
    if (job.must_error_drop && !status.error_drop) begin
      fail($sformatf("channel %0d lost records to the write error without error_drop", c));
    end
    if (status.error_drop && !(job.error_in_job && status.truncated)) begin
      fail($sformatf("channel %0d shows error_drop without a loss to a write error", c));
    end
    if (status.error_drop) hit("job with error_drop");
    if (status.truncated) hit("truncated job");
    if ((job.cap < sent) && (job.logged == job.cap) && !job.disabled) begin
      hit("job stopped by its cap");
      if ((job.cap > 0) && (job.sent_cycle[job.cap-1] == job.sent_cycle[job.cap])) begin
        hit("cap between two records of one cycle");
      end
    end
    if (job.disabled && (sent != 0)) hit("job with DATA records and the log disabled");

    // A job that loses fail records for want of staging alone keeps every DATA record
    if (job.keep_data) begin
      int unsigned data_sent = 0;
      foreach (job.sent[i]) data_sent += int'(job.sent[i][31:28] == 4'(REC_DATA));
      if (job.logged_data != data_sent) begin
        fail($sformatf("channel %0d logged %0d of its %0d DATA records", c, job.logged_data,
                       data_sent));
      end else if (!job.fail_cut || (data_sent == 0)) begin
        fail($sformatf("channel %0d dropped no fail record in front of a DATA record", c));
      end else begin
        hit("every DATA record kept");
      end
      $display("cycle %0d: channel %0d sent %0d records, logged %0d fail and %0d DATA records, OVERFLOW_COUNT %0d",
               cycle, c, sent, job.logged - job.logged_data, job.logged_data,
               status.overflow_count);
    end
    job.active = 1'b0;
    ended_error_drop[job_key(c, job.number)] = status.error_drop;
    hit("job end");
  endfunction

  // Software reads the log up to new_rptr
  function void read(int unsigned new_rptr, ref rec_bits_t mem[longint unsigned]);
    for (int unsigned seq = rptr; seq != new_rptr; seq++) begin
      longint unsigned addr = addr_of(seq);
      if (!logged_seq.exists(seq)) begin
        fail($sformatf("software reads record %0d, which was never acknowledged", seq));
      end else if (!mem.exists(addr) || (mem[addr] != logged_seq[seq])) begin
        fail($sformatf(
             "memory at %h holds %h, expected record %0d %h",
             addr,
             mem.exists(
                 addr
             ) ? mem[addr] : '0,
             seq,
             logged_seq[seq]
             ));
      end else begin
        hit("record read back");
      end
      logged_seq.delete(seq);
    end
    rptr = new_rptr;
  endfunction

  function void phase_begin();
    phase_sent   = 0;
    phase_logged = 0;
    phase_free   = ring_size() - (wptr - rptr);
  endfunction

  // With sparse records and no reads the ring takes exactly its free places
  function void phase_check_fill();
    int unsigned want = (phase_sent < phase_free) ? phase_sent : phase_free;
    $display("cycle %0d: ring took %0d of %0d records, %0d places free", cycle, phase_logged,
             phase_sent, phase_free);
    if (phase_logged != want) begin
      fail($sformatf(
           "ring of %0d with %0d free took %0d of %0d records, expected %0d",
           ring_size(),
           phase_free,
           phase_logged,
           phase_sent,
           want
           ));
    end
    hit("ring fill check");
  endfunction
endclass
