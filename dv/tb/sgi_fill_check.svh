// Program reads against the dispatch

typedef class sgi_env;

// One check per simulation, with static members like sgi_report, because a constructed object
// would take a draw of the random stream and change every test's draws
class sgi_fill_check;
  static sgi_env env;

  // Jobs in the order they were armed, with the cycle of arming
  static sgi_job jobs           [$];
  static longint armed_at       [$];
  // Dispatch cycles from START_STAMP reads, and STATUS reads that showed ARMED
  static longint dispatches     [NCH] [$];
  static longint armed_seen     [NCH] [$];
  static longint resets         [$];

  // Channel of each AR of the memory's log: -1 for none, -2 for more than one. An AR without
  // one channel is counted and left out of the checks.
  static int     owner          [$];
  static bit     refetch        [$];
  static int     outside;
  static int     ambiguous;
  static int     shared;
  static int     bursts_checked;
  static int     no_dispatch;
  static int     refetches_checked;
  static int     armed_checked;
  static int     armed_unpaired;

  static function void note_job(sgi_job job);
    jobs.push_back(job);
    armed_at.push_back(now_cycle());
  endfunction

  static function void note_reset(longint cycle);
    resets.push_back(cycle);
  endfunction

  // Register reads that show a channel's state or its latest dispatch. The low half of
  // START_STAMP is the whole timer value in any simulation shorter than 2^32 cycles.
  static function void note_read(bit [12:0] addr, bit [31:0] data, longint first_access);
    int c = int'(addr >> 8) - 1;
    if (c < 0 || c >= NCH) return;
    if (addr[7:0] == R_STATUS && data[2:0] == 3'(ST_ARMED)) armed_seen[c].push_back(first_access);
    if (addr[7:0] == R_START_STAMP_LO && data != 0) begin
      longint cycle = env.cycle_of(longint'(data));
      if (!(cycle inside {dispatches[c]})) dispatches[c].push_back(cycle);
    end
  endfunction

  static function int epoch(longint cycle);
    int count = 0;
    foreach (resets[i]) if (resets[i] <= cycle) count++;
    return count;
  endfunction

  // Lines of a job's program
  static function bit in_program(sgi_job job, bit [35:0] first, bit [35:0] last);
    bit [39:0] end_byte;
    if (job.prog_len <= 0) return 0;
    end_byte = job.base + 40'(job.prog_len - 1);
    return first >= job.base[39:4] && last <= end_byte[39:4];
  endfunction

  // A job's window closes at its posting cycle, when that is known and no later occurrence
  // of a periodic job can follow
  static function bit ended(sgi_job job, longint cycle);
    return !job.periodic && job.post_cycle >= 0 && job.post_cycle < cycle;
  endfunction

  // Give each AR the channel whose program it reads. A channel's candidates are the last two
  // jobs armed on it, so that a job armed while the one before it still runs keeps the reads
  // of both. Where the programs of several channels hold the AR, as when two channels run one
  // image at one address, the channels whose job has posted its outcome are dropped. Each
  // channel reads its program in order from its first line, and a job without CRC_EN or
  // PERIODIC starts it once, so a channel is kept only when the AR continues its last read,
  // may start a program, or follows a read that may have been its own. Two channels that
  // read one image in step leave ARs undecided.
  static function void attribute();
    int        latest   [NCH];
    int        previous [NCH];
    bit [35:0] next_line[NCH];
    bit        known    [NCH];
    bit        began    [$];
    int        next_job = 0;
    foreach (latest[c]) begin
      latest[c]    = -1;
      previous[c]  = -1;
      next_line[c] = '1;
      known[c]     = 1;
    end
    owner.delete();
    refetch.delete();
    foreach (env.mem.ar_log[k]) begin
      tb_ar_t    ar = env.mem.ar_log[k];
      bit [35:0] first = ar.addr[39:4];
      bit [35:0] last = first + 36'(ar.len);
      int        found[$];
      int        live[$];
      int        follows[$];
      bit        restart[NCH] = '{default: 0};

      // Jobs armed by the AR's first cycle on the bus
      while (next_job < jobs.size() && armed_at[next_job] <= ar.issue) begin
        int c = jobs[next_job].channel;
        previous[c] = latest[c];
        latest[c] = next_job;
        began.push_back(0);
        next_job++;
      end

      // Channels whose candidate programs hold the AR's lines
      for (int c = 0; c < NCH; c++) begin
        int  candidates[2] = '{latest[c], previous[c]};
        bit  match = 0;
        bit  open = 0;
        foreach (candidates[i]) begin
          int j = candidates[i];
          if (j < 0 || !in_program(jobs[j], first, last)) continue;
          match = 1;
          if (!ended(jobs[j], ar.issue)) open = 1;
          if (first == jobs[j].base[39:4] && (!began[j] || jobs[j].crc_en || jobs[j].periodic))
            restart[c] = 1;
        end
        if (!match) continue;
        found.push_back(c);
        if (open) live.push_back(c);
      end
      if (found.size() > 1) shared++;
      if (found.size() > 1 && live.size() > 0) found = live;
      if (found.size() > 1) begin
        foreach (found[i]) begin
          int c = found[i];
          if (restart[c] || !known[c] || next_line[c] == first) follows.push_back(c);
        end
        if (follows.size() > 0) found = follows;
      end

      // Record the owner. An AR that may continue its channel's last read is no new start,
      // even where another program of the channel begins at that line.
      if (found.size() == 0) begin
        owner.push_back(-1);
        refetch.push_back(0);
        outside++;
      end else if (found.size() > 1) begin
        owner.push_back(-2);
        refetch.push_back(0);
        ambiguous++;
        foreach (found[i]) known[found[i]] = 0;
      end else begin
        int c = found[0];
        owner.push_back(c);
        refetch.push_back(restart[c] && known[c] && next_line[c] != first);
        if (restart[c] && !(known[c] && next_line[c] == first)) begin
          if (latest[c] >= 0 && first == jobs[latest[c]].base[39:4]) began[latest[c]] = 1;
          if (previous[c] >= 0 && first == jobs[previous[c]].base[39:4]) began[previous[c]] = 1;
        end
        next_line[c] = last + 1;
        known[c] = 1;
      end
    end
  endfunction

  static function string describe(int k);
    tb_ar_t ar = env.mem.ar_log[k];
    return $sformatf("AR %0d (ARADDR %h, %0d beats, ARID %0d) first valid in cycle %0d, %s", k,
                     ar.addr, ar.len + 1, ar.id, ar.issue,
                     ar.last_beat >= 0 ? $sformatf("last beat in cycle %0d", ar.last_beat) :
                                         "last beat not returned");
  endfunction

  // First dispatch of a channel from a cycle on, before the next reset
  static function longint dispatch_from(int c, longint cycle);
    longint found = -1;
    for (int i = 0; i < dispatches[c].size(); i++) begin
      longint d = dispatches[c][i];
      if (d >= cycle && (found < 0 || d < found) && epoch(d) == epoch(cycle)) found = d;
    end
    return found;
  endfunction

  // Every read of a channel on the bus up to its dispatch cycle has returned before that cycle.
  // An AR first valid in the dispatch cycle was asked for before it, so it counts too. A read
  // that starts the program again comes only after every earlier read of its channel has
  // returned, discarded reads included.
  static function void check_dispatches();
    foreach (env.mem.ar_log[k]) begin
      tb_ar_t ar = env.mem.ar_log[k];
      int     c = owner[k];
      longint d;
      if (c < 0) continue;
      d = dispatch_from(c, ar.issue);
      if (d < 0) no_dispatch++;
      else begin
        bursts_checked++;
        sgi_report::check(ar.last_beat >= 0 && ar.last_beat < d, $sformatf("ch%0d", c), $sformatf(
                          "%s, not returned before the dispatch in cycle %0d", describe(k), d));
      end
      if (!refetch[k]) continue;
      refetches_checked++;
      for (int i = 0; i < k; i++) begin
        tb_ar_t older = env.mem.ar_log[i];
        if (owner[i] != c || epoch(older.issue) != epoch(ar.issue)) continue;
        sgi_report::check(older.last_beat >= 0 && older.last_beat < ar.issue, $sformatf(
                          "ch%0d", c), $sformatf(
                          "%s starts the program again, but the earlier %s", describe(k),
                          describe(i)));
      end
    end
  endfunction

  // A STATUS read that shows ARMED in cycle t is paired with the channel's next dispatch d
  // when WRSTN stays released from t to d, so that both belong to one job. The first fill is
  // then complete in cycle t: every read issued by t has returned, and none is issued after t
  // up to the dispatch. Self-test jobs keep WRSTN asserted and are never paired.
  static function void check_armed();
    for (int c = 0; c < NCH; c++) begin
      longint paired[$];
      armed_seen[c].sort();
      for (int i = 0; i < armed_seen[c].size(); i++) begin
        longint t = armed_seen[c][i];
        longint d = dispatch_from(c, t);
        bit     released = d >= 0;
        for (longint cycle = t; released && cycle <= d; cycle++) begin
          if (env.frame(c, cycle).wrstn !== 1'b1) released = 0;
        end
        if (!released || d inside {paired}) begin
          if (!released) armed_unpaired++;
          continue;
        end
        paired.push_back(d);
        armed_checked++;
        foreach (env.mem.ar_log[k]) begin
          tb_ar_t ar = env.mem.ar_log[k];
          if (owner[k] != c || epoch(ar.issue) != epoch(t) || ar.issue > d) continue;
          if (ar.issue <= t) begin
            sgi_report::check(ar.last_beat >= 0 && ar.last_beat < t, $sformatf("ch%0d", c),
                              $sformatf("%s, still outstanding when STATUS showed ARMED in cycle %0d",
                                        describe(k), t));
          end else begin
            sgi_report::fail($sformatf("ch%0d", c), $sformatf(
                             "%s, issued in ARMED (STATUS showed ARMED in cycle %0d, dispatch in cycle %0d)",
                             describe(k), t, d));
          end
        end
      end
    end
  endfunction

  static function void check(string test_name);
    attribute();
    check_dispatches();
    check_armed();
    $display("RESULT %s: %0d read bursts, %0d checked against the next dispatch of their channel, %0d with no dispatch read after them, %0d program starts checked, %0d ARMED reads paired with a dispatch (%0d not), %0d bursts in programs of several channels, %0d of them undecided, %0d outside every armed program",
             test_name, env.mem.ar_log.size(), bursts_checked, no_dispatch, refetches_checked,
             armed_checked, armed_unpaired, shared, ambiguous, outside);
  endfunction
endclass
