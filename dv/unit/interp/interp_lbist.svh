// Interpreter tests of PRPG, SHIFT from the PRPG and LBIST

  // Issue order of one block, watched cycle by cycle against the queues' room
  typedef enum int {
    LB_SHIFT,   // SHIFT step with its first record
    LB_RECORD,  // a further record
    LB_CAPTURE  // capture step
  } lb_entry_e;

  typedef enum int {
    WATCH_OFF,
    WATCH_DECODE,
    WATCH_BLOCK,
    WATCH_AFTER
  } watch_e;

  watch_e    watch_phase = WATCH_OFF;
  int        watch_pc;
  lb_entry_e watch_entries    [$];
  longint    watch_decode;
  longint    watch_first;
  longint    watch_last;
  longint    watch_next_push;
  bit        watch_issue_due;
  bit        watch_pushed_before;
  int        watch_blocks;
  int        watch_held;

  function automatic void watch_block(int pc_byte, int patterns, int length);
    watch_entries.delete();
    for (int p = 0; p <= patterns; p++) begin
      watch_entries.push_back(LB_SHIFT);
      repeat (length - 1) watch_entries.push_back(LB_RECORD);
      if (p < patterns) watch_entries.push_back(LB_CAPTURE);
    end
    watch_pc        = pc_byte;
    watch_first     = -1;
    watch_last      = -1;
    watch_next_push = -1;
    watch_issue_due = 1'b0;
    watch_phase     = WATCH_DECODE;
  endfunction

  // Each entry goes out in the first cycle from d + 2 on in which its queue
  // has room, one a cycle, and the instruction behind the block is decoded
  // in the cycle after the last record. A record issued in cycle c is pushed
  // into the queue in c + 1.
  always @(posedge clk) begin
    if (rst_n && job_on && (watch_phase != WATCH_OFF)) begin
      bit step_pushed;
      bit step_room_now;
      bit credit_now;
      step_pushed   = dut.u_issue.u_out.step_push_i && (dut.u_issue.u_out.step_i.kind != STEP_BOUNDARY);
      step_room_now = dut.u_issue.u_out.step_room_o;
      credit_now    = dut.u_issue.u_out.rec_credit_o;
      if (dut.u_issue.u_out.rec_push_i !== watch_issue_due) begin
        fail($sformatf("LBIST record push %b, expected %b", dut.u_issue.u_out.rec_push_i, watch_issue_due));
      end
      watch_issue_due = 1'b0;
      case (watch_phase)
        WATCH_DECODE: begin
          if (pc == 32'(watch_pc)) begin
            watch_decode = cycle - 1;
            watch_phase  = WATCH_BLOCK;
            if (step_pushed || watch_pushed_before) fail("step pushed in the LBIST's decode cycles");
          end
          watch_pushed_before = step_pushed;
        end
        WATCH_BLOCK: begin
          bit due;
          due = 1'b0;
          if (cycle >= watch_decode + 2) begin
            unique case (watch_entries[0])
              LB_SHIFT:  due = step_room_now && credit_now;
              LB_RECORD: due = credit_now;
              default:   due = step_room_now;
            endcase
            if (!due) watch_held++;
          end
          if (step_pushed !== (due && (watch_entries[0] != LB_RECORD))) begin
            fail($sformatf("LBIST entry %s: step push %b in cycle d + %0d", watch_entries[0].name(),
                           step_pushed, cycle - watch_decode));
          end
          if (due) begin
            if (watch_first < 0) watch_first = cycle;
            watch_issue_due = (watch_entries[0] != LB_CAPTURE);
            void'(watch_entries.pop_front());
            if (watch_entries.size() == 0) begin
              watch_last  = cycle;
              watch_phase = WATCH_AFTER;
            end
          end
        end
        WATCH_AFTER: begin
          // The instruction behind the block pushes a step in its decode cycle
          if (step_pushed && (watch_next_push < 0)) watch_next_push = cycle;
          if ((watch_next_push < 0) && step_room_now && (cycle == watch_last + 1)) begin
            fail("no decode in the cycle after the block's last record");
          end
          if (watch_next_push >= 0) begin
            watch_blocks++;
            watch_phase = WATCH_OFF;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Exact issue cycles of blocks at L = 1, 2, 5 and K = 1, 3
  task automatic lbist_timing();
    int ls[] = '{1, 2, 5};
    int ks[] = '{1, 3};
    $display("directed: LBIST issue cycles");
    foreach (ks[i])
    foreach (ls[j])
    for (int variant = 0; variant < 4; variant++) begin
      sgi_prog_builder prog;
      int              at;
      int              lanes;
      lanes = 1 + (variant * 5 + ls[j]) % MAX_PORT_W;
      prog  = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2 + variant);
      prog.static_mask($urandom());
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.capture();
      prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
      at = prog.words.size();
      prog.lbist(ks[i], ls[j], (variant == 2) ? 3 : variant % 2, variant[0], variant[1],
                 1 + variant, 16 * variant, 4 + 7 * variant);
      prog.capture();
      prog.check({$urandom(), $urandom()});
      prog.finish();
      // Full rate first, then consumers that leave the queues full at times
      if (variant < 2) set_traffic(100, 100, 100, 100, 100);
      else set_traffic(100, 100, 10 * variant, 8 * variant, 100);
      watch_block(4 * at, ks[i], ls[j]);
      run_job(prog, variant, prog.words.size(), 24);
      if (watch_phase != WATCH_OFF) begin
        fail($sformatf("LBIST K %0d L %0d: the block was not seen to its end", ks[i], ls[j]));
        watch_phase = WATCH_OFF;
      end else begin
        $display("  K %0d L %0d variant %0d: decode d, first SHIFT d + %0d, last record d + %0d, next decode d + %0d",
                 ks[i], ls[j], variant, watch_first - watch_decode, watch_last - watch_decode,
                 watch_next_push - watch_decode);
        if (variant < 2) begin
          longint want_last;
          want_last = 2 + longint'(ks[i] + 1) * ls[j] + ks[i] - 1;
          if ((watch_first != watch_decode + 2) || (watch_last != watch_decode + want_last) ||
              (watch_next_push != watch_last + 1)) begin
            fail($sformatf("LBIST K %0d L %0d at full rate: first d + %0d, last d + %0d, expected d + 2 and d + %0d",
                           ks[i], ls[j], watch_first - watch_decode, watch_last - watch_decode,
                           want_last));
          end
        end
      end
    end

    // Blocks of one-cycle patterns issue the three entries of a pattern in two cycles
    begin
      sgi_prog_builder prog;
      longint          span;
      prog = new(MAX_PORT_W);
      prog.prpg(64'h1B, 64'h1);
      prog.lbist(100, 1, 0, 1'b0, 1'b0, 1, 0, 0);
      prog.finish();
      set_traffic(100, 100, 100, 100, 100);
      run_job(prog, 0, prog.words.size(), 24);
      span = last_step_cycle - first_step_cycle + 1;
      $display("  LBIST of 100 patterns at L = 1: 201 steps and 101 records in %0d cycles", span);
      if (span > 2 * 100 + 1 + 4) fail($sformatf("the block took %0d cycles", span));
    end
    $display("  %0d blocks watched, %0d cycles in which the next entry waited for room", watch_blocks,
             watch_held);
    if (watch_blocks != 4 * ks.size() * ls.size() || watch_held == 0)
      fail($sformatf("%0d blocks watched, %0d held cycles", watch_blocks, watch_held));
  endtask

  // Every ILLEGAL_INSTR case and the LENGTH_ERROR of a cut block or PRPG
  task automatic lbist_errors();
    int runs;
    runs = 0;
    $display("directed: illegal LBIST, PRPG and SHIFT from the PRPG, and the order of the checks");
    for (int variant = 0; variant < 14; variant++) begin
      for (int base_word = 0; base_word < 4; base_word++) begin
        sgi_prog_builder prog;
        int              at;
        prog = new(MAX_PORT_W);
        prog.port(1'b1, (MAX_PORT_W < 4) ? MAX_PORT_W : 4, 2);
        prog.capture();
        at = prog.words.size();
        case (variant)
          0: prog.lbist(0, 5, 0, 1'b0, 1'b0, 1, 0, 9);
          1: prog.lbist(4, 0, 1, 1'b1, 1'b1, 2, 3, 9);
          2: begin
            prog.lbist(4, 5, 0, 1'b0, 1'b0, 1, 0, 9);
            prog.words[at+1][31:24] = 8'h01 << $urandom_range(7);
          end
          3: begin
            prog.lbist(4, 5, 0, 1'b0, 1'b0, 1, 0, 9);
            prog.words[at+2][31:24] = 8'h01 << $urandom_range(7);
          end
          4: prog.lbist(2, 3, 2, 1'b0, 1'b0, 1, 0, 9);
          5: begin
            prog.lbist(2, 3, 0, 1'b0, 1'b1, 1, 0, 9);
            prog.words[at][4] = 1'b1;
          end
          6, 7, 8, 9: prog.lbist(2, 3, 3, 1'b0, 1'b1, 3, 200, variant - 6);
          10: begin
            prog.lbist(2, 3, 0, 1'b0, 1'b0, 1, 0, 9);
            prog.words[at][7] = 1'b1;
          end
          11: begin
            prog.lbist(2, 3, 0, 1'b0, 1'b0, 1, 0, 9);
            prog.words[at][16+base_word*2+$urandom_range(1)] = 1'b1;
          end
          12: prog.shift(4, 1'b1, $urandom(), 1'b1, 0, 1'b1, 1'b0, 1'b1);
          default: begin
            prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
            prog.words[at][$urandom_range(23)] = 1'b1;
          end
        endcase
        prog.capture();
        prog.finish();
        random_traffic();
        run_job(prog, base_word, prog.words.size(), 24);
        expect_stop($sformatf("illegal variant %0d", variant), CAUSE_ILLEGAL_INSTR, at);
        runs++;
      end
    end

    // Window words below 4 and with noise above bit 15 are legal with AT = 0
    for (int window = 0; window < 4; window++) begin
      sgi_prog_builder prog;
      prog = new(MAX_PORT_W);
      prog.lbist(2, 2, 1, 1'b1, 1'b0, 1, 0, window);
      prog.lbist(1, 3, 0, 1'b0, 1'b1, 4, 9, 4);
      prog.finish();
      random_traffic();
      run_job(prog, window, prog.words.size(), 24);
      expect_end($sformatf("LBIST with AT = 0 and window %0d", window), STEP_END, prog.end_at);
      runs++;
    end

    // Cut inside the block and the PRPG, with the checks in their order:
    // an operand error comes before a missing word, a missing word before a
    // bad extension word
    for (int kind = 0; kind < 6; kind++) begin
      for (int cut = 0; cut <= 5; cut++) begin
        sgi_prog_builder prog;
        int              at;
        int              size;
        cause_e          want;
        prog = new(MAX_PORT_W);
        prog.port(1'b1, (MAX_PORT_W < 3) ? MAX_PORT_W : 3, 3);
        at = prog.words.size();
        case (kind)
          0: prog.lbist(3, 2, 0, 1'b1, 1'b1, 2, 1, 12);
          1: prog.lbist(3, 2, 2, 1'b0, 1'b0, 1, 0, 0);
          2: prog.lbist(0, 2, 0, 1'b0, 1'b0, 1, 0, 0);
          3: prog.lbist(2, 2, 0, 1'b0, 1'b1, 1, 0, 2);
          4: prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
          default: begin
            prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
            prog.words[at][0] = 1'b1;
          end
        endcase
        size = (kind >= 4) ? 5 : 4;
        if (cut > size) continue;
        prog.update();
        prog.finish();
        if (cut == 0) want = CAUSE_LENGTH_ERROR;
        else if (kind == 1 || kind == 5) want = CAUSE_ILLEGAL_INSTR;
        else if (cut < size) want = CAUSE_LENGTH_ERROR;
        else if (kind == 2 || kind == 3) want = CAUSE_ILLEGAL_INSTR;
        else want = CAUSE_LENGTH_ERROR;
        random_traffic();
        run_job(prog, (kind + cut) % 4, at + cut, 24);
        expect_stop($sformatf("kind %0d cut %0d words into it", kind, cut), want,
                    ((want == CAUSE_LENGTH_ERROR) && (cut == size)) ? at + size : at);
        runs++;
      end
    end

    // A SHIFT from the PRPG with streamed expected data and mask, cut at each
    // of its data words: the STEP_ERROR in its place is no PRPG step
    begin
      sgi_prog_builder prog;
      int              at;
      int              after;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, (MAX_PORT_W < 5) ? MAX_PORT_W : 5, 2);
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      at = prog.words.size();
      prog.shift(9, 1'b0, 0, 1'b1, 2, 1'b1, 1'b0, 1'b1);
      after = prog.words.size();
      prog.capture();
      prog.finish();
      for (int cut = at + 2; cut < after; cut++) begin
        random_traffic();
        run_job(prog, cut % 4, cut, 24);
        expect_stop($sformatf("PRPG SHIFT cut %0d words into its data", cut - at - 2),
                    CAUSE_LENGTH_ERROR, at);
        runs++;
      end
    end
    $display("  %0d jobs", runs);
  endtask

  // The PRPG register goes with the first step behind it and holds the decode
  // of the next PRPG until the port engine has taken it
  task automatic prpg_handoff(int rounds);
    int held;
    int takes;
    held  = held_prpgs;
    takes = total_prpg_takes;
    $display("directed: PRPG register hand-off, %0d rounds", rounds);
    for (int round = 0; round < rounds; round++) begin
      sgi_prog_builder prog;
      int              base_word;
      base_word = round % 4;
      prog      = new(MAX_PORT_W);
      prog.port(1'b1, (MAX_PORT_W < 6) ? MAX_PORT_W : 6, 2);
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.shift(3, 1'b0, 0, 1'b1, 2, 1'b1, 1'b0, 1'b1);
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.pattern(round);
      prog.capture();
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.lbist(2, 1 + round % 3, round % 2, 1'b0, 1'b0, 1, 0, 0);
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.random_poll();
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.shift(2, 1'b0, 0, 1'b0, 3, 1'b0, 1'b1, 1'b1);
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.finish();
      prog.set_line_counts(base_word, 0);
      set_traffic(100, 100, 100, 100, 100);
      prpg_take_max = (round % 3 == 0) ? 0 : 10 + $urandom_range(50);
      take_max      = 3;
      run_job(prog, base_word, prog.words.size(), 24);
      if (model.prpgs.size() != 6) fail("PRPG hand-off: the model did not make six loads");
    end
    $display("  %0d loads taken, %0d PRPGs decoded in the cycle after a take", total_prpg_takes -
             takes, held_prpgs - held);
    if (held_prpgs == held) fail("no PRPG waited on the register");
  endtask

  // PRPG and a step back to back, each register taken as its step is queued
  task automatic prpg_rate();
    sgi_prog_builder prog;
    longint          span;
    $display("directed: PRPG rate");
    prog = new(MAX_PORT_W);
    for (int k = 0; k < 50; k++) begin
      prog.prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.capture();
    end
    prog.finish();
    set_traffic(100, 100, 100, 100, 100);
    take_at_once = 1'b1;
    run_job(prog, 1, prog.words.size(), 24);
    take_at_once = 1'b0;
    span         = last_step_cycle - first_step_cycle + 1;
    $display("  50 PRPG and CAPTURE pairs and END, each load taken as it is queued, in %0d cycles",
             span);
    if (span > 4 * 50 + 4) fail($sformatf("50 PRPG and CAPTURE pairs took %0d cycles", span));
  endtask
