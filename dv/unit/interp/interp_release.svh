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

  task automatic release_holds();
    $display("directed: release holds of a commit at the front and of a negative lead");
    for (int base_word = 0; base_word < 4; base_word++) begin
      release_front_commit(base_word);
    end
    release_negative_lead();
    if ((front_holds == 0) || (lead_holds == 0)) fail("a release hold was never seen");
  endtask
