// Interpreter tests of the release holds of Pattern boundaries

  // Class of a decode cycle in Delivery figures
  typedef enum int {
    ACC_PROGRESS,
    ACC_WORDS,
    ACC_ROOM
  } acc_class_e;

  // Lead at the end of each cycle from d, the first decode cycle of the first
  // step, given K, the dispatch cycle and the class of each cycle from d
  function automatic void account_leads(int k, longint d, longint dispatch_at,
                                        acc_class_e classes[$], output int leads[$]);
    int lead;
    leads.delete();
    lead = 0;
    foreach (classes[i]) begin
      if (i == 0) begin
        lead = 0;
      end else if (d + i <= dispatch_at) begin
        if (i <= k) begin
          if (classes[i] == ACC_WORDS) lead--;
        end else if (classes[i] == ACC_PROGRESS) begin
          lead++;
        end
      end else if (classes[i] == ACC_WORDS) begin
        lead--;
      end else if (classes[i] == ACC_ROOM) begin
        lead = (lead > 0) ? lead - 1 : 0;
      end
      leads.push_back(lead);
    end
  endfunction

  // First cycle from `from` in which a release is not held: outside the hold
  // of a commit at the front (front to in_hand, both included) and after a
  // cycle that ends with a lead of zero or more
  function automatic longint free_cycle(longint from, longint d, int leads[$], longint front,
                                        longint in_hand);
    for (longint c = from; c < d + leads.size(); c++) begin
      if ((c >= front) && (c <= in_hand)) continue;
      if ((c > d) && (leads[c-1-d] < 0)) continue;
      return c;
    end
    return -1;
  endfunction

  // Wait in negedges until the bench has handed over `count` lines
  task automatic wait_lines(int count, string what);
    int limit;
    limit = 200;
    while ((line_cycles.size() < count) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (line_cycles.size() < count) fail($sformatf("%s: line %0d never handed over", what, count - 1));
  endtask

  // Take the release of the job's only PATTERN and compare its cycle
  task automatic expect_release(longint want, string what);
    int limit;
    limit = 200;
    while ((release_cycles.size() == 0) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (release_cycles.size() == 0) begin
      fail($sformatf("%s: no release, expected one in cycle %0d", what, want));
    end else if (release_cycles[0] != want) begin
      fail($sformatf("%s: released in cycle %0d, expected %0d", what, release_cycles[0], want));
    end else begin
      $display("  %s: released in cycle %0d as expected", what, want);
    end
  endtask

  // The example of Pattern boundaries: a commit in t finds the decode waiting
  // at the front for the line behind a PATTERN whose start rule it completes,
  // the line is taken in t + 3, every committed line from t + 4, and the lead
  // is never negative, so the PATTERN is released in t + 5. Lines 0 and 1 are
  // committed at the start and line 2 in t. Dispatch comes late, so the lead
  // only rises after its first cycles.
  task automatic release_front_commit(int base_word);
    sgi_prog_builder prog;
    acc_class_e      classes[$];
    int              leads  [$];
    longint          d;
    longint          t;
    longint          want;
    int              decodes;
    prog = new(MAX_PORT_W);
    prog.capture();
    repeat (5 - base_word) prog.select_wir(1'b1);
    prog.pattern(1);
    repeat (3) prog.capture();
    prog.finish();
    prog.set_line_counts(base_word, 0);
    set_traffic(100, 0, 100, 100, 100);
    dispatch_delay = 60;
    line_allow     = 2;
    start_job(prog, base_word, prog.words.size(), LEVEL_MAX);
    commit_count = 2;
    wait_lines(2, "front commit");

    // The PATTERN ends line 1: its start rule needs C = 3 and the decode
    // waits for line 2 from the cycle after its decode
    d = line_cycles[0] + 1;
    t = d + 12;
    while (cycle + 1 < t - 1) @(negedge clk);
    commit_count = 3;
    while (cycle + 1 < t + 2) @(negedge clk);
    line_allow = 3;

    // The decodes of lines 0 and 1 from d, word waits up to t + 3, then the
    // rest
    decodes = 7 - base_word;
    for (longint c = d; c < d + decodes; c++) classes.push_back(ACC_PROGRESS);
    for (longint c = d + decodes; c <= t + 3; c++) classes.push_back(ACC_WORDS);
    repeat (4) classes.push_back(ACC_PROGRESS);
    account_leads(3, d, t + 60, classes, leads);
    foreach (leads[i]) begin
      if ((i >= decodes - 1) && (leads[i] < 0)) fail("front commit: the account's lead is negative");
    end
    want = free_cycle(t, d, leads, t, t + 4);
    if (want != t + 5) fail($sformatf("front commit: the account releases in t + %0d", want - t));
    expect_release(want, $sformatf("commit at the front, base word %0d", base_word));
    if (dispatch_cycle >= 0) fail("front commit: dispatched before the release");
    if (line_cycles[2] != t + 3) fail("front commit: line 2 not taken in t + 3");
    line_allow = -1;
    end_job(prog);
    dispatch_delay = -1;
  endtask

  // A negative lead after dispatch: the decode waits for line 3 after
  // dispatch, so the PATTERN at its start is held although its start rule
  // holds, until the step queue is full and the decode waits for room.
  task automatic release_negative_lead();
    sgi_prog_builder prog;
    acc_class_e      classes[$];
    int              leads  [$];
    longint          d;
    longint          a;
    longint          want;
    prog = new(MAX_PORT_W);
    prog.capture();
    repeat (11) prog.select_wir(1'b0);
    prog.pattern(2);
    repeat (10) prog.capture();
    prog.finish();
    prog.set_line_counts(0, 0);
    set_traffic(100, 0, 100, 100, 100);
    dispatch_delay = 0;
    line_allow     = 3;
    hold_steps     = 1'b1;
    start_job(prog, 0, prog.words.size(), LEVEL_MAX);
    commit_count = num_lines;
    wait_lines(3, "negative lead");
    d = line_cycles[0] + 1;

    // Lines 0 to 2 hold the first step and eleven SELECTs; line 3 waits
    a = d + 22;
    while (cycle + 1 < a - 1) @(negedge clk);
    line_allow = 4;
    @(negedge clk);
    line_allow = -1;
    if (behind) fail("negative lead: the first commit still holds");
    if ((dispatch_cycle < 0) || (dispatch_cycle > d + 11)) begin
      fail($sformatf("negative lead: dispatch in cycle d + %0d", dispatch_cycle - d));
    end

    // Twelve decodes from d, word waits to a, the PATTERN and seven steps,
    // then the first wait for a place in the step queue
    for (longint c = d; c < d + 12; c++) classes.push_back(ACC_PROGRESS);
    for (longint c = d + 12; c <= a; c++) classes.push_back(ACC_WORDS);
    repeat (1 + QUEUE_STEPS - 1) classes.push_back(ACC_PROGRESS);
    repeat (3) classes.push_back(ACC_ROOM);
    account_leads(3, d, dispatch_cycle, classes, leads);
    if (leads[a-d] >= 0) fail("negative lead: the account's lead is not negative");
    want = free_cycle(a + 1, d, leads, -1, -1);
    if (want != a + 1 + QUEUE_STEPS + 1) begin
      fail($sformatf("negative lead: the account releases in a + %0d", want - a));
    end
    expect_release(want, "negative lead");
    if (line_cycles[3] != a) fail("negative lead: line 3 not taken in a");
    hold_steps = 1'b0;
    end_job(prog);
    dispatch_delay = -1;
  endtask

  // First steps of the K table of Delivery figures
  typedef enum int {
    FIRST_CAPTURE,
    FIRST_UPDATE,
    FIRST_IDLE,
    FIRST_LOC,
    FIRST_POLL,
    FIRST_LOS,
    FIRST_SHIFT_ONE,
    FIRST_SHIFT_LONG,
    FIRST_SHIFT_END,
    FIRST_LBIST_ONE,
    FIRST_LBIST_LONG
  } first_kind_e;

  // Decode cycles seen on pc_o, by byte offset. At a negedge pc_o shows the
  // instruction decoded in the cycle that has just ended.
  bit     watch_decodes;
  longint decoded_at    [int];

  always @(negedge clk) begin
    if (watch_decodes && !decoded_at.exists(int'(pc))) decoded_at[int'(pc)] = cycle;
  end

  function automatic string first_name(first_kind_e kind);
    case (kind)
      FIRST_CAPTURE:    return "CAPTURE";
      FIRST_UPDATE:     return "UPDATE";
      FIRST_IDLE:       return "IDLE";
      FIRST_LOC:        return "LOC capture";
      FIRST_POLL:       return "POLL";
      FIRST_LOS:        return "LOS capture";
      FIRST_SHIFT_ONE:  return "SHIFT of 1";
      FIRST_SHIFT_LONG: return "SHIFT of 2";
      FIRST_SHIFT_END:  return "SHIFT near the end";
      FIRST_LBIST_ONE:  return "LBIST with L = 1";
      default:          return "LBIST with L = 2";
    endcase
  endfunction

  // K of the specification's table
  function automatic int first_k(first_kind_e kind);
    case (kind)
      FIRST_POLL:                                   return 4;
      FIRST_LOS, FIRST_SHIFT_ONE:                   return 5;
      FIRST_SHIFT_LONG, FIRST_LBIST_ONE:            return 6;
      FIRST_SHIFT_END, FIRST_LBIST_LONG:            return 7;
      default:                                      return 3;
    endcase
  endfunction

  // Cycles from d to the decode of the next instruction, with the queues
  // free, from the decode timing of the interpreter
  function automatic int first_busy(first_kind_e kind);
    case (kind)
      FIRST_POLL, FIRST_LOS, FIRST_SHIFT_ONE: return 2;
      FIRST_SHIFT_LONG:                       return 3;
      FIRST_SHIFT_END, FIRST_LBIST_ONE:       return 5;
      FIRST_LBIST_LONG:                       return 7;
      default:                                return 1;
    endcase
  endfunction

  // Append the first step. The SHIFTs stream one stimulus lane, so that
  // every record takes bits at the cursor. Only the SHIFT of 4 is near the
  // program end, with the tail that k_sweep_case puts behind it.
  task automatic add_first(sgi_prog_builder prog, first_kind_e kind);
    case (kind)
      FIRST_CAPTURE:    prog.capture();
      FIRST_UPDATE:     prog.update();
      FIRST_IDLE:       prog.idle(5);
      FIRST_LOC:        prog.atspeed(1, 1'b0, 0, 20, 32'h0);
      FIRST_POLL:       prog.poll(1'b0, 3, 0, 1, $urandom(), $urandom(), $urandom());
      FIRST_LOS:        prog.atspeed(2, 1'b1, 3, 20, $urandom());
      FIRST_SHIFT_ONE:  prog.shift(1, 1'b0, 0, 1'b0, 0, 1'b0);
      FIRST_SHIFT_LONG: prog.shift(2, 1'b0, 0, 1'b0, 0, 1'b0);
      FIRST_SHIFT_END:  prog.shift(4, 1'b0, 0, 1'b0, 0, 1'b0);
      FIRST_LBIST_ONE:  prog.lbist(1, 1, 0, 1'b0, 1'b0, 1, 0, 0);
      default:          prog.lbist(1, 2, 0, 1'b0, 1'b0, 1, 0, 0);
    endcase
  endtask

  // Release of the first PATTERN by the account for a K of `k`
  function automatic longint account_release(int k, longint d, acc_class_e classes[$],
                                             longint from);
    int leads[$];
    account_leads(k, d, d + classes.size(), classes, leads);
    return free_cycle(from, d, leads, -1, -1);
  endfunction

  // One case of the K sweep. The first step is decoded in d and the
  // sequencer goes on without a wait up to the end of line 3. Line 4, which
  // begins with the PATTERN, is handed over in cycle w, so the decode waits
  // for words in w alone and the PATTERN is decoded in w + 1. With w = d + K
  // the lead ends w at -1 and the release waits one cycle. With w = d + K + 1
  // the wait is outside the K cycles and the release is not held. Every line
  // is committed at the start and dispatch comes 60 cycles after ready.
  task automatic k_sweep_case(first_kind_e kind, bit outside, output bit [8:0] apart);
    sgi_prog_builder prog;
    sgi_prog_builder probe;
    acc_class_e      classes[$];
    int              k;
    int              base_word;
    int              pads;
    int              selects;
    int              first_byte;
    int              last_byte;
    int              pattern_byte;
    longint          d;
    longint          w;
    longint          want;
    longint          seen;
    longint          other;
    int              limit;
    string           what;
    k         = first_k(kind);
    base_word = int'(kind) % 4;
    what      = $sformatf("%s, wait in d + %0d", first_name(kind), k + int'(outside));

    // Lay out pads, the first step and SELECTs up to the end of line 3
    probe = new(MAX_PORT_W);
    add_first(probe, kind);
    selects = k - first_busy(kind) + int'(outside);
    pads    = 16 - base_word - probe.words.size() - selects;
    prog    = new(MAX_PORT_W);
    repeat (pads) prog.select_wir(1'b1);
    first_byte = prog.words.size() * 4;
    add_first(prog, kind);
    repeat (selects) prog.select_wir(1'b0);
    last_byte    = prog.words.size() * 4 - 4;
    pattern_byte = prog.words.size() * 4;
    if ((base_word + prog.words.size()) != 16) fail($sformatf("%s: PATTERN not at line 4", what));
    prog.pattern(1);
    repeat (4) prog.capture();
    prog.finish();
    prog.set_line_counts(base_word, 0);

    // Run with line 4 held back
    set_traffic(100, 0, 100, 100, 100);
    dispatch_delay = 60;
    line_allow     = 4;
    start_job(prog, base_word, prog.words.size(), LEVEL_MAX);
    decoded_at.delete();
    watch_decodes = 1'b1;
    commit_count  = num_lines;
    wait_lines(1, what);
    d = line_cycles[0] + 1 + pads;
    w = d + k + int'(outside);
    while (cycle + 1 < w - 1) @(negedge clk);
    line_allow = 5;
    @(negedge clk);
    line_allow = -1;
    if (behind) fail($sformatf("%s: the commit at the start still holds", what));

    // Work out the release by the account and the K values it tells apart
    for (longint c = d; c < w; c++) classes.push_back(ACC_PROGRESS);
    classes.push_back(ACC_WORDS);
    repeat (2) classes.push_back(ACC_PROGRESS);
    want = account_release(k, d, classes, w + 1);
    if (want != w + 1 + int'(!outside)) begin
      fail($sformatf("%s: the account releases in w + %0d", what, want - w));
    end
    apart = '0;
    for (int other_k = 0; other_k <= 8; other_k++) begin
      apart[other_k] = (account_release(other_k, d, classes, w + 1) != want);
    end
    other = account_release(outside ? k + 1 : k - 1, d, classes, w + 1);

    // Take the release seen at the port
    limit = 200;
    while ((release_cycles.size() == 0) && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    seen = (release_cycles.size() == 0) ? -1 : release_cycles[0];
    if (seen < 0) begin
      fail($sformatf("%s: no release, expected one in d + %0d", what, want - d));
    end else if (seen != want) begin
      fail($sformatf("%s: released in d + %0d, expected d + %0d", what, seen - d, want - d));
    end
    $display("  %s, K = %0d, wait in d + %0d: release expected in d + %0d, seen in d + %0d (K = %0d gives d + %0d)",
             first_name(kind), k, w - d, want - d, (seen < 0) ? -1 : seen - d,
             outside ? k + 1 : k - 1, other - d);

    // Check the layout that the account stands on
    if (dispatch_cycle >= 0) fail($sformatf("%s: dispatched before the release", what));
    if ((line_cycles.size() < 5) || (line_cycles[4] != w)) begin
      fail($sformatf("%s: line 4 not taken in w", what));
    end
    if (!decoded_at.exists(first_byte) || (decoded_at[first_byte] != d)) begin
      fail($sformatf("%s: first step not decoded in d", what));
    end
    if ((selects > 0) && (!decoded_at.exists(last_byte) || (decoded_at[last_byte] != w - 1))) begin
      fail($sformatf("%s: the SELECT in front of line 4 not decoded in w - 1", what));
    end
    if (!decoded_at.exists(pattern_byte) || (decoded_at[pattern_byte] != w + 1)) begin
      fail($sformatf("%s: PATTERN not decoded in w + 1", what));
    end
    watch_decodes = 1'b0;
    end_job(prog);
    dispatch_delay = -1;
  endtask

  // Every kind in and just outside its K cycles. Each case tells apart the
  // K values on one side of the table's, so the pair must cover both.
  task automatic k_sweep();
    $display("directed: K sweep, one wait for words at the end of the K cycles and one after");
    for (int index = 0; index <= int'(FIRST_LBIST_LONG); index++) begin
      first_kind_e kind;
      bit [8:0]    inside_apart;
      bit [8:0]    outside_apart;
      bit [8:0]    need;
      kind = first_kind_e'(index);
      k_sweep_case(kind, 1'b0, inside_apart);
      k_sweep_case(kind, 1'b1, outside_apart);
      need = ~(9'b1 << first_k(kind));
      if ((inside_apart | outside_apart) != need) begin
        fail($sformatf("%s: the two cases do not tell every other K apart", first_name(kind)));
      end
    end
  endtask

  task automatic release_holds();
    $display("directed: release holds of a commit at the front and of a negative lead");
    for (int base_word = 0; base_word < 4; base_word++) begin
      release_front_commit(base_word);
    end
    release_negative_lead();
    k_sweep();
    if ((front_holds == 0) || (lead_holds == 0)) fail("a release hold was never seen");
  endtask
