// Logic BIST: PRPG stimulus and LBIST blocks

// One LBIST block of a directed program
typedef struct {
  int      divide;
  int      patterns;
  int      length;
  int      mask_mode;
  bit      at;
  int      window;
  int      pulses;
  bit [7:0] spacing;
} tb_block_t;

class sgi_test_lbist extends sgi_test_base;
  localparam bit [39:0] LOG_BASE = 40'h0A00_0000;

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    case (name)
      "prpg_stimulus": test_stimulus();
      "prpg_torn_read": test_torn_read();
      "lbist_timing": test_timing();
      "lbist_diagnosis": test_diagnosis();
      "lbist_collect_hold": test_collect_hold();
      "lbist_illegal": test_illegal();
      "lbist_abort": test_abort();
      "lbist_selftest": test_selftest();
      "lbist_delivery": test_delivery();
      "lbist_random": test_random();
      "lbist_budget": test_budget();
      default: super.body();
    endcase
  endtask

  // Helpers

  function int narrower(int a, int b);
    return a < b ? a : b;
  endfunction

  // A core of its own for channel c, in place of the factory's
  function sgi_wrapper_model own_wrapper(int c, int chains, int min_len, int max_len);
    sgi_core_behav    core = new(c * 13 + 5);
    sgi_wrapper_model wrapper;
    int               lengths[$];
    for (int i = 0; i < chains; i++) lengths.push_back(urand(min_len, max_len));
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("lbist%0d", c), core, urand(3, 6), urand(4, 16));
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    env.agent[c].wrapper = wrapper;
    return wrapper;
  endfunction

  function sgi_program new_program(string prog_name);
    sgi_program prog = new(prog_name);
    prog.base_offset = 4 * urand(0, 3);
    return prog;
  endfunction

  // WIR load through the serial port at divide 2
  function void load_wir(sgi_program prog, sgi_wrapper_model wrapper, bit [31:0] opcode);
    sgi_instr instr;
    prog.port(1, 0, 2);
    prog.select(1);
    instr = prog.shift(wrapper.wir_len, 0, 0, 0, 0);
    foreach (instr.stim[i]) instr.stim[i] = 32'(opcode[i]);
    prog.update();
    prog.select(0);
  endfunction

  // Pack, then fill expected data and CHECK values from the model on the fault-free core. Every
  // CHECK value listed in flip is changed in that bit.
  function sgi_job_prediction complete(sgi_program prog, sgi_wrapper_model wrapper, int mode,
                                       int flip_check = -1, int flip_bit = 0);
    sgi_wrapper_model  good = wrapper.clone();
    sgi_job_prediction result;
    int                k = 0;
    int                check_index = 0;
    good.core.clear_faults();
    prog.pack();
    result = sgi_ref_model::predict(prog.words, prog.length_bytes(), prog.base_offset, 0, mode,
                                    good);
    foreach (prog.instrs[i]) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() > 0) continue;
      if (instr.opcode == OPC_LBIST) k += int'(instr.ext[0]) * int'(instr.ext[1]);
      if (instr.opcode == OPC_SHIFT && instr.rsp) begin
        for (int p = 0; p < instr.count; p++) instr.expv[p] = result.responses[k++];
      end
      if (instr.opcode == OPC_CHECK && check_index < result.check_sigs.size()) begin
        bit [63:0] value = result.check_sigs[check_index];
        if (check_index == flip_check) value ^= 64'h1 << flip_bit;
        instr.ext[0] = value[31:0];
        instr.ext[1] = value[63:32];
        check_index++;
      end
    end
    prog.pack();
    return result;
  endfunction

  task automatic log_on(int size_log2 = 14);
    env.wr(A_LOG_BASE_LO, LOG_BASE[31:0]);
    env.wr(A_LOG_CTRL, (32'(size_log2) << 8) | 32'h1);
    env.wr(A_LOG_RPTR, 0);
    env.mem.ring_base  = LOG_BASE;
    env.mem.ring_bytes = 16 * (longint'(1) << size_log2);
  endtask

  task automatic run_job(sgi_job job, int max_cycles = 200000);
    env.start_job(job);
    env.wait_job(job, max_cycles);
    env.check_job(job);
  endtask

  // First step of LBIST block b, and the first timed step behind its unload (-1 for none)
  function void block_bounds(sgi_job job, int b, output int first, output int next);
    first = -1;
    next  = -1;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (step.block == b && step.block_step == 0) first = i;
      if (first >= 0 && i > first && step.block != b && (step.timed() ||
                                                         step.kind inside {SK_END, SK_ERROR})) begin
        next = i;
        return;
      end
    end
  endfunction

  // Cycles of block b without waits: (K + 1) x L x D + K x C
  function longint block_cycles(sgi_job job, int b);
    int first;
    int next;
    int capture;
    sgi_step step;
    block_bounds(job, b, first, next);
    if (first < 0) return -1;
    step = job.pred.steps[first];
    capture = step.block_patterns > 0 ? job.pred.steps[first+1].length() : 0;
    return (longint'(step.block_patterns) + 1) * step.block_length * step.divide +
        longint'(step.block_patterns) * capture;
  endfunction

  // Cycles from the first cycle of block b to the first cycle behind it on the pins
  function longint block_seen(sgi_job job, int b);
    int first;
    int next;
    block_bounds(job, b, first, next);
    if (first < 0 || job.pred.steps[first].begin_cycle < 0) return -1;
    if (next >= 0 && job.pred.steps[next].begin_cycle >= 0) begin
      return job.pred.steps[next].begin_cycle - job.pred.steps[first].begin_cycle;
    end
    if (next >= 0 && job.pred.steps[next].kind inside {SK_END, SK_ERROR} && job.end_cycle >= 0) begin
      return job.end_cycle - job.pred.steps[first].begin_cycle;
    end
    return -1;
  endfunction

  // Stimulus of each shift period of a step on the pins, one per rising WRCK with ShiftWR
  function void period_stimulus(sgi_job job, sgi_step step, ref bit [31:0] seen[$]);
    int lanes = step.par ? step.width : 1;
    seen.delete();
    if (step.begin_cycle < 0) return;
    for (longint cycle = step.begin_cycle; cycle <= env.last_cycle() && seen.size() < step.count;
         cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      tb_frame_t p = env.frame(job.channel, cycle - 1);
      if (f.wrck === 1'b1 && p.wrck === 1'b0 && f.shift === 1'b1) begin
        seen.push_back(step.par ? (f.wpi & low_mask(lanes)) : {31'h0, f.wsi});
      end
    end
  endfunction

  // MISR update of the interface
  function bit [63:0] misr_next(bit [63:0] sig, bit [63:0] taps, bit [31:0] masked);
    return (sig << 1) ^ (sig[63] ? taps : 64'h0) ^ {32'h0, masked};
  endfunction
  // PRPG and phase shifter

  // Values worked out by hand from the step formula and the phase shifter table
  function void check_known_values();
    sgi_report::check(prpg_advance(64'h1, PRPG_TAPS, 63) == 64'h8000_0000_0000_0000, name,
                      "PRPG from state 1 not at bit 63 after 63 steps");
    sgi_report::check(prpg_advance(64'h1, PRPG_TAPS, 64) == PRPG_TAPS, name,
                      "PRPG from state 1 not at the taps after 64 steps");
    sgi_report::check(prpg_step(64'h0, PRPG_TAPS) == 64'h0, name, "zero state does not stay zero");
    sgi_report::check(phase_lanes(64'h1) == 32'h0001_0000, name, $sformatf(
                      "lanes of state bit 0: %h, expected lane 16 alone", phase_lanes(64'h1)));
    sgi_report::check(phase_lanes(64'h8000_0000_0000_0000) == 32'h0030_0200, name, $sformatf(
                      "lanes of state bit 63: %h, expected lanes 9, 20 and 21",
                      phase_lanes(64'h8000_0000_0000_0000)));
    check_example();
  endfunction

  // The logic BIST example of the interface: 26,024 cycles and 12,012 PRPG steps
  function void check_example();
    bit         [31:0] words[$];
    sgi_decoder        decoder = new();
    longint            cycles = 0;
    longint            steps = 0;
    words = '{
        32'h0100_0123, 32'h0500_0000, 32'h0000_001B, 32'h0, 32'h1, 32'h0, 32'h3000_0000,
        32'h0000_001B, 32'h0, 32'h0, 32'h0, 32'h1600_0000, 32'h0000_03E8, 32'h0000_000C,
        32'h0, 32'h3100_0000, 32'h0, 32'h0, 32'h3F00_0000
    };
    decoder.decode(words, 4 * words.size(), 0);
    foreach (decoder.steps[i]) begin
      if (!decoder.steps[i].timed()) continue;
      cycles += decoder.steps[i].length();
      if (decoder.steps[i].prpg) steps += decoder.steps[i].count;
    end
    sgi_report::check(cycles == 26024 && steps == 12012 && decoder.steps[$].kind == SK_END, name,
                      $sformatf("the example decodes to %0d cycles and %0d PRPG steps", cycles,
                                steps));
    sgi_report::check(decoder.prpg_state == prpg_advance(64'h1, PRPG_TAPS, 12012), name,
                      "the example leaves the PRPG elsewhere than the seed stepped 12,012 times");
  endfunction

  // SHIFTs from the PRPG at W = 1, 16 and 32 (the small build's widest port in place of the
  // two parallel widths): each period's stimulus on WSI or WPI against a PRPG stepped here
  task automatic test_stimulus();
    int         c = urand(0, NCH - 1);
    int         widths[$] = '{1, narrower(16, TB_MAX_PORT_W), TB_MAX_PORT_W};
    int         periods_checked = 0;
    sgi_job     jobs[$];
    check_known_values();
    log_on(12);
    foreach (widths[n]) begin
      int               width = widths[n];
      bit               par = n > 0;
      int               divide = n == 0 ? 2 : urand(2, 5);
      int               mode = n == 2 ? RES_BIT_MODE : RES_CORE_MODE;
      sgi_wrapper_model wrapper = own_wrapper(c, par ? width : urand(2, 4), 6, 14);
      int               depth = par ? wrapper.core.max_len() : wrapper.core.total_bits();
      sgi_program       prog = new_program($sformatf("stimulus_w%0d", width));
      bit        [63:0] taps_a = {$urandom(), $urandom()};
      bit        [63:0] seed_a = {$urandom(), $urandom()};
      bit        [63:0] taps_b = n == 0 ? PRPG_TAPS : ({$urandom(), $urandom()} | 64'h1);
      bit        [63:0] seed_b = {$urandom(), $urandom()};
      bit        [63:0] seed_c = {$urandom(), $urandom()};
      bit        [31:0] expected[$];
      bit        [63:0] state = 0;
      int               counts[$];
      bit        [63:0] seeds[$];
      sgi_job           job;
      sgi_job           after;
      int               shift_index = 0;
      sgi_report::info(name, $sformatf("W = %0d, D = %0d, %0d cycles per load", width, divide,
                                       depth));

      // Program: a SHIFT before any PRPG, two PRPGs with no step between, a streamed SHIFT
      // that leaves the PRPG alone, and a reload
      load_wir(prog, wrapper, par ? wrapper.op_intest_parallel : wrapper.op_intest_serial);
      prog.port(width, par, divide);
      prog.mask($urandom() & low_mask(width) & ~32'h1);
      prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
      void'(prog.prpg_shift(5, 0, 0, 0));
      prog.prpg(taps_a, seed_a);
      prog.prpg(taps_b, seed_b);
      void'(prog.prpg_shift(depth, 0, 0, 0));
      prog.capture();
      void'(prog.prpg_shift(depth, mode == RES_BIT_MODE, 1, 1));
      void'(prog.shift(3, 0, 0, 0, 0));
      prog.prpg(taps_b, seed_c);
      prog.capture();
      void'(prog.prpg_shift(depth + 7, mode == RES_BIT_MODE, 0, 1, n == 1));
      prog.capture();
      void'(prog.shift(depth, 1, mode == RES_BIT_MODE, 0, 1, $urandom()));
      void'(prog.check());

      // A PRPG right before END leaves its seed after the job
      if (n == 0) prog.prpg(taps_b, seed_a);
      prog.end_program();

      // The same periods stepped here: zero state, then seed b, then seed c
      counts = '{5, depth, depth, depth + 7};
      seeds = '{64'h0, seed_b, seed_b, seed_c};
      foreach (counts[i]) begin
        if (i != 2) state = seeds[i];
        for (int p = 0; p < counts[i]; p++) begin
          expected.push_back(phase_lanes(state) & low_mask(width));
          state = prpg_step(state, taps_b);
        end
      end

      // A fault on the core so that the bit-mode job reports failing bits
      if (mode == RES_BIT_MODE) begin
        wrapper.core.add_fault(urand(0, wrapper.core.total_bits() - 1), 1);
        wrapper.core.add_fault(urand(0, wrapper.core.total_bits() - 1), 0);
      end
      void'(complete(prog, wrapper, mode));
      job = new_job($sformatf("w%0d", width), c, prog, 40'h70_0000_0000 + 40'(n) * 40'h10_0000,
                    mode);
      job.cause_en = 32'h2001;
      run_job(job);
      jobs.push_back(job);
      sgi_report::check(job.cause() == CA_DONE, job.name, "job did not end DONE");
      sgi_report::check(job.prpg_read && job.pred.prpg_known, job.name,
                        "PRPG state not compared after the job");
      if (n == 0) begin
        sgi_report::check(job.prpg_state == seed_a, job.name, $sformatf(
                          "PRPG %h after a PRPG right before END, expected its seed %h",
                          job.prpg_state, seed_a));
      end

      // Each PRPG period on the pins
      foreach (job.pred.steps[i]) begin
        sgi_step   step = job.pred.steps[i];
        bit [31:0] seen[$];
        if (step.kind != SK_SHIFT || !step.prpg) continue;
        period_stimulus(job, step, seen);
        sgi_report::check(seen.size() == step.count, job.name, $sformatf(
                          "%0d of %0d periods of PRPG SHIFT %0d on the pins", seen.size(),
                          step.count, shift_index));
        foreach (seen[p]) begin
          bit [31:0] want = expected.size() > 0 ? expected.pop_front() : 32'hx;
          sgi_report::check(seen[p] == want, job.name, $sformatf(
                            "PRPG SHIFT %0d period %0d: stimulus %h, expected %h", shift_index, p,
                            seen[p], want));
          periods_checked++;
        end
        shift_index++;
      end
      require(shift_index == 4 && expected.size() == 0, $sformatf(
              "%s: every PRPG period compared", job.name));
      if (mode == RES_BIT_MODE) begin
        require(job.pred.rsp.fail_count > 0, "failing bits of a PRPG SHIFT with expected data");
      end

      // The next job on the channel starts from a cleared PRPG
      after = new_job($sformatf("after_w%0d", width), c, end_only(4 * urand(0, 3)),
                      40'h71_0000_0000 + 40'(n) * 40'h10_0000, RES_CORE_MODE);
      after.check_prpg = 1;
      run_job(after);
      sgi_report::check(after.prpg_read && after.prpg_state == 0, after.name, $sformatf(
                        "PRPG %h after a job without PRPG, expected zero from the admission",
                        after.prpg_state));
      env.agent[c].wrapper.core.clear_faults();
    end
    env.check_log(jobs, LOG_BASE, 12, 0, 1);
    result($sformatf("%0d PRPG periods compared on the pins at W = %0d, %0d and %0d",
                     periods_checked, widths[0], widths[1], widths[2]));
    require(periods_checked > 0, "PRPG periods compared");
  endtask

  // PRPG_LO and PRPG_HI read in pairs while the PRPG steps every second cycle. Each pair must
  // be one state of the sequence, the state of the first access cycle of the PRPG_LO read.
  task automatic test_torn_read();
    int               c = urand(0, NCH - 1);
    int               width = narrower(8, TB_MAX_PORT_W);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_program       prog = new_program("torn");
    bit        [63:0] taps = PRPG_TAPS;
    bit        [63:0] seed = {$urandom(), $urandom()} | 64'h8000_0000_0000_0000;
    bit        [31:0] lo_value[$];
    bit        [31:0] hi_value[$];
    longint           lo_cycle[$];
    longint           hi_cycle[$];
    bit        [31:0] hi_alone[$];
    int               hi_alone_after[$];
    sgi_job           job;
    int               torn_possible = 0;
    int               index[bit [63:0]];
    bit        [63:0] state = seed;
    bit               done = 0;
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.prpg(taps, seed);
    prog.idle(40);
    void'(prog.prpg_shift(3000, 0, 0, 0));
    prog.idle(20);
    prog.end_program();
    prog.pack();
    job = new_job("torn", c, prog, 40'h72_0000_0000, RES_CORE_MODE);
    env.start_job(job);
    fork
      begin
        env.wait_state(c, ST_RUN, 20000);
        while (!done) begin
          bit [31:0] lo;
          bit [31:0] hi;
          longint    lo_last;
          longint    hi_last;
          env.read_at(chan_addr(c, R_PRPG_LO), lo, lo_last);
          case (urand(0, 9))
            0: env.wait_cycles(urand(10, 120));
            1: begin
              bit [31:0] again;
              env.read(chan_addr(c, R_PRPG_HI), again);
              hi_alone.push_back(again);
              hi_alone_after.push_back(lo_value.size());
            end
            default: ;
          endcase
          env.read_at(chan_addr(c, R_PRPG_HI), hi, hi_last);
          lo_value.push_back(lo);
          hi_value.push_back(hi);
          lo_cycle.push_back(lo_last - 1);
          hi_cycle.push_back(hi_last - 1);
          if (lo_value.size() >= 2000) break;
        end
      end
      begin
        env.wait_job(job, 40000);
        done = 1;
      end
    join
    env.check_job(job);

    // States of the sequence
    index[seed] = 0;
    for (int k = 1; k <= 3000; k++) begin
      state = prpg_step(state, taps);
      index[state] = k;
    end
    foreach (lo_value[i]) begin
      bit [63:0] pair = {hi_value[i], lo_value[i]};
      bit [63:0] at_lo = state_at(job, lo_cycle[i], taps);
      bit [63:0] at_hi = state_at(job, hi_cycle[i], taps);
      if (at_hi[63:32] != at_lo[63:32]) torn_possible++;
      sgi_report::check(pair == 0 || index.exists(pair), job.name, $sformatf(
                        "PRPG_HI:PRPG_LO %h (reads in cycles %0d and %0d) is not a state of the sequence",
                        pair, lo_cycle[i], hi_cycle[i]));
      sgi_report::check(pair == at_lo, job.name, $sformatf(
                        "PRPG_HI:PRPG_LO %h, expected %h, the state of cycle %0d (PRPG_HI read in cycle %0d)",
                        pair, at_lo, lo_cycle[i], hi_cycle[i]));
    end
    foreach (hi_alone[i]) begin
      int k = hi_alone_after[i];
      sgi_report::check(k < lo_value.size() && hi_alone[i] == hi_value[k], job.name, $sformatf(
                        "PRPG_HI read twice after one PRPG_LO gave %h and %h", hi_alone[i],
                        k < hi_value.size() ? hi_value[k] : 32'hx));
    end
    result($sformatf(
           "%0d PRPG_LO/PRPG_HI pairs, %0d of them with the high half stepped between the reads, %0d repeated PRPG_HI reads",
           lo_value.size(), torn_possible, hi_alone.size()));
    require(lo_value.size() >= 100, "pairs read while the PRPG steps");
    require(torn_possible >= 10, "pairs whose live high half changed between the two reads");
  endtask

  // PRPG state in a cycle of a job, from the first cycles of its steps on the pins: a step
  // takes a pending PRPG in its first cycle, and the state steps in the first cycle of each
  // PRPG period
  function bit [63:0] state_at(sgi_job job, longint cycle, bit [63:0] taps);
    bit [63:0] state = 0;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      longint  periods;
      if (!step.timed() || step.begin_cycle < 0 || cycle < step.begin_cycle) continue;
      state = step.prpg_before;
      if (step.kind != SK_SHIFT || !step.prpg) continue;
      periods = (cycle - step.begin_cycle) / step.divide + 1;
      if (periods > step.count) periods = step.count;
      state = prpg_advance(step.prpg_before, taps, periods);
    end
    return state;
  endfunction
  // LBIST blocks

  // Blocks back to back at several divides, with WRCK captures and at-speed LOC captures: each
  // takes exactly (K + 1) x L x D + K x C cycles on the pins
  task automatic test_timing();
    int               c = urand(0, NCH - 1);
    int               width = narrower(urand(3, 8), TB_MAX_PORT_W);
    sgi_wrapper_model wrapper = own_wrapper(c, width, 4, 12);
    sgi_program       prog = new_program("timing");
    tb_block_t        blocks[$];
    sgi_job           job;
    int               measured = 0;
    longint           total = 0;
    blocks = '{
        '{2, 1, 1, 0, 0, 0, 1, 8'h0},
        '{2, 8, 1, 1, 0, 0, 1, 8'h0},
        '{2, 300, 1, 0, 0, 0, 1, 8'h0},
        '{3, 4, 5, 3, 0, 0, 1, 8'h0},
        '{4, 3, 7, 0, 0, 0, 1, 8'h0},
        '{7, 2, 3, 1, 0, 0, 1, 8'h0},
        '{16, 2, 2, 0, 0, 0, 1, 8'h0},
        '{2, 5, 1, 0, 1, 20, 2, 8'd3},
        '{2, 1, 4, 1, 1, 24, 1, 8'd0},
        '{5, 3, 4, 0, 1, 28, 4, 8'd200},
        '{16, 2, 1, 3, 1, 36, 3, 8'd77},
        '{3, 40, 2, 0, 0, 0, 1, 8'h0}
    };
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.mask($urandom() & low_mask(width));
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
    foreach (blocks[b]) begin
      tb_block_t block = blocks[b];
      prog.port(width, 1, block.divide);
      void'(prog.lbist(block.patterns, block.length, block.mask_mode, 0, block.at, block.pulses,
                       block.spacing, block.at ? block.window : $urandom()));
    end
    void'(prog.check());
    prog.end_program();
    void'(complete(prog, wrapper, RES_CORE_MODE));
    job = new_job("timing", c, prog, 40'h73_0000_0000, RES_CORE_MODE);
    job.cause_en = 32'h2001;
    run_job(job);
    sgi_report::check(job.cause() == CA_DONE && job.verdict() == VD_PASS, job.name,
                      "blocks on the good core did not end DONE with PASS");
    foreach (blocks[b]) begin
      tb_block_t block = blocks[b];
      longint    seen = block_seen(job, b);
      longint    want = block_cycles(job, b);
      sgi_report::check(seen == want, job.name, $sformatf(
                        "block %0d (K = %0d, L = %0d, D = %0d, %s): %0d cycles on the pins, expected %0d",
                        b, block.patterns, block.length, block.divide,
                        block.at ? $sformatf("LOC window %0d", block.window) : "WRCK capture",
                        seen, want));
      if (seen == want) measured++;
      total += seen;
      result($sformatf("block %0d: K = %0d, L = %0d, D = %0d, %s, %0d cycles", b,
                       block.patterns, block.length, block.divide,
                       block.at ? $sformatf("LOC window %0d", block.window) : "WRCK capture",
                       seen));
    end
    require(measured == blocks.size(), "every block measured at its exact length");
    require(job.pin_mismatches == 0 && job.bwait_count == 0, "blocks with no gap and no wait");
    begin
      int trains = 0;
      foreach (blocks[b]) if (blocks[b].at) trains += blocks[b].patterns;
      sgi_report::check(env.agent[c].occ.trains_complete == trains, job.name, $sformatf(
                        "%0d OCC handshakes closed, %0d LOC captures", 
                        env.agent[c].occ.trains_complete, trains));
    end
  endtask

  // Core, pattern and bit resolution with a faulty behavioral core
  task automatic test_diagnosis();
    int                c = urand(0, NCH - 1);
    int                width = narrower(urand(4, 8), TB_MAX_PORT_W);
    sgi_wrapper_model  wrapper = own_wrapper(c, width, 6, 16);
    int                divide = urand(2, 3);
    int                patterns = urand(6, 12);
    int                length = wrapper.core.max_len();
    int                num_blocks = 4;
    int                mask_mode = chance(50) ? 1 : 0;
    bit         [31:0] static_mask = $urandom() & low_mask(width) & ~32'h3;
    bit         [63:0] taps = PRPG_TAPS;
    bit         [63:0] seed = {$urandom(), $urandom()};
    bit         [63:0] misr_taps = {$urandom(), $urandom()} | 64'h1;
    bit         [63:0] misr_seed = {$urandom(), $urandom()};
    sgi_job            jobs[$];
    sgi_job            core_good;
    sgi_job            core_bad;
    sgi_job            pattern_job;
    sgi_job            bit_job;
    sgi_job            collect_job;
    int                failing[$];
    int                chosen;
    bit         [63:0] start_state;
    int                first_step;
    int                next_step;
    log_on(14);

    // Pattern mode: PATTERN b, LBIST, CHECK for each block; the PRPG runs on across blocks
    begin
      sgi_program prog = new_program("pattern");
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, divide);
      prog.mask(static_mask);
      prog.prpg(taps, seed);
      prog.misr(misr_taps, misr_seed);
      for (int b = 0; b < num_blocks; b++) begin
        prog.pattern(b);
        void'(prog.lbist(patterns, length, mask_mode));
        void'(prog.check());
      end
      prog.end_program();
      void'(complete(prog, wrapper, RES_PATTERN_MODE));
      pattern_job = new_job("pattern", c, prog, 40'h74_2000_0000, RES_PATTERN_MODE);
    end
    core_good = new_job("core_good", c, core_program("core", wrapper, divide, patterns * num_blocks,
                        length, mask_mode, static_mask, taps, seed, misr_taps, misr_seed),
                        40'h74_0000_0000, RES_CORE_MODE);
    core_bad = new_job("core_faulty", c, core_good.prog, 40'h74_1000_0000, RES_CORE_MODE);

    // Core mode on the good core
    run_job(core_good);
    sgi_report::check(core_good.verdict() == VD_PASS, core_good.name, "good core did not pass");

    // One stuck-at fault that fails the core-mode program and some blocks but not all, or
    // failing as many as it can
    begin
      int best_flat = -1;
      bit best_value;
      int best_blocks = 0;
      for (int tries = 0; tries < 80; tries++) begin
        int                flat = urand(0, wrapper.core.total_bits() - 1);
        bit                value = urand(0, 1);
        sgi_wrapper_model  trial = wrapper.clone();
        sgi_job_prediction by_pattern;
        sgi_job_prediction by_core;
        trial.core.clear_faults();
        trial.core.add_fault(flat, value);
        by_pattern = sgi_ref_model::predict(pattern_job.prog.words, pattern_job.prog_len,
                                            pattern_job.prog.base_offset, c, RES_PATTERN_MODE,
                                            trial.clone());
        by_core = sgi_ref_model::predict(core_bad.prog.words, core_bad.prog_len,
                                         core_bad.prog.base_offset, c, RES_CORE_MODE, trial);
        if (by_core.rsp.fail_count == 0 || by_pattern.rsp.fail_count == 0) continue;
        if (best_flat < 0 || (best_blocks == num_blocks && by_pattern.rsp.fail_count < num_blocks)) begin
          best_flat = flat;
          best_value = value;
          best_blocks = by_pattern.rsp.fail_count;
        end
        if (best_blocks < num_blocks) break;
      end
      if (best_flat >= 0) wrapper.core.add_fault(best_flat, best_value);
      sgi_report::info(name, $sformatf("stuck-at-%0d on core bit %0d fails %0d of %0d blocks",
                                       best_value, best_flat, best_blocks, num_blocks));
    end

    // Core mode with the faults, then pattern mode
    run_job(core_bad);
    sgi_report::check(core_bad.verdict() == VD_FAIL && core_bad.pred.rsp.fail_count > 0,
                      core_bad.name, "faulty core did not fail in core mode");
    run_job(pattern_job);
    jobs.push_back(pattern_job);
    foreach (pattern_job.pred.rsp.records[i]) begin
      bit [127:0] rec = pattern_job.pred.rsp.records[i];
      if (rec[31:28] == 1) failing.push_back(int'(rec[23:0]));
    end
    for (int b = 0; b < num_blocks; b++) begin
      block_bounds(pattern_job, b, first_step, next_step);
      sgi_report::check(first_step >= 0 && pattern_job.pred.steps[first_step].prpg_before ==
                        prpg_advance(seed, taps, longint'(b) * (patterns + 1) * length),
                        name, $sformatf("block %0d does not start from the seed stepped %0d times",
                                        b, b * (patterns + 1) * length));
    end
    result($sformatf("pattern mode: %0d of %0d blocks fail (%s), %0d PATTERN records", failing.size(),
                     num_blocks, blocks_text(failing), pattern_job.pred.rsp.records.size()));
    require(failing.size() > 0, "a failing block in pattern mode");
    if (failing.size() == 0) begin
      env.check_log(jobs, LOG_BASE, 14, 0, 1);
      return;
    end

    // Bit mode: the first failing block again, from its starting state, as PRPG SHIFTs with
    // streamed expected data
    chosen = failing[0];
    start_state = prpg_advance(seed, taps, longint'(chosen) * (patterns + 1) * length);
    begin
      sgi_program prog = new_program("bit_rerun");
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, divide);
      prog.mask(static_mask);
      prog.prpg(taps, start_state);
      prog.pattern(chosen);
      for (int i = 0; i <= patterns; i++) begin
        void'(prog.prpg_shift(length, i > 0, mask_mode, i > 0));
        if (i < patterns) prog.capture();
      end
      prog.end_program();
      void'(complete(prog, wrapper, RES_BIT_MODE));
      bit_job = new_job("bit_rerun", c, prog, 40'h74_3000_0000, RES_BIT_MODE);
      run_job(bit_job);
      jobs.push_back(bit_job);
    end

    // The same block with COLLECT, to be compared with the good core in software
    begin
      sgi_program prog = new_program("collect_rerun");
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, divide);
      prog.prpg(taps, start_state);
      prog.pattern(chosen);
      void'(prog.lbist(patterns, length, 0, 1));
      prog.end_program();
      void'(complete(prog, wrapper, RES_CORE_MODE));
      collect_job = new_job("collect_rerun", c, prog, 40'h74_4000_0000, RES_CORE_MODE);
      run_job(collect_job);
      jobs.push_back(collect_job);
    end
    env.check_log(jobs, LOG_BASE, 14, 0, 1);
    compare_reruns(pattern_job, bit_job, collect_job, chosen, patterns, length, width,
                   mask_mode == 1 ? static_mask : 32'h0);
  endtask

  // PRPG, MISR, one block of every pattern and CHECK, filled in for the good core
  function sgi_program core_program(string prog_name, sgi_wrapper_model wrapper, int divide,
                                    int patterns, int length, int mask_mode,
                                    bit [31:0] static_mask, bit [63:0] taps, bit [63:0] seed,
                                    bit [63:0] misr_taps, bit [63:0] misr_seed);
    sgi_program prog = new(prog_name);
    int         width = wrapper.core.num_chains();
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, divide);
    prog.mask(static_mask);
    prog.prpg(taps, seed);
    prog.misr(misr_taps, misr_seed);
    void'(prog.lbist(patterns, length, mask_mode));
    void'(prog.check());
    prog.end_program();
    void'(complete(prog, wrapper, RES_CORE_MODE));
    return prog;
  endfunction

  function string blocks_text(int list[$]);
    string text = "";
    foreach (list[i]) text = {text, i > 0 ? " " : "", $sformatf("%0d", list[i])};
    return text;
  endfunction

  // The re-runs of a failing block against the block in the pattern-mode job: the same
  // responses, BIT records where the DATA records differ from the good core
  function void compare_reruns(sgi_job pattern_job, sgi_job bit_job, sgi_job collect_job,
                               int chosen, int patterns, int length, int width,
                               bit [31:0] mask);
    bit [31:0] block_resp[$];
    bit [31:0] rerun_resp[$];
    bit [31:0] good_resp[$];
    bit [31:0] collected[$];
    bit [31:0] from_data[$];
    bit [31:0] from_bits[$];
    int        first_resp = 0;
    int        bit_index = 0;
    int        bit_records = 0;

    // Responses of the chosen block in the pattern-mode job
    foreach (pattern_job.pred.steps[i]) begin
      sgi_step step = pattern_job.pred.steps[i];
      if (step.kind != SK_SHIFT || !step.rsp) continue;
      if (step.block < chosen) first_resp += step.count;
    end
    for (int k = 0; k < patterns * length; k++) begin
      block_resp.push_back(pattern_job.pred.responses[first_resp+k]);
    end
    rerun_resp = bit_job.pred.responses;
    sgi_report::check(rerun_resp == block_resp, name, $sformatf(
                      "the bit-mode re-run of block %0d does not repeat its %0d responses",
                      chosen, block_resp.size()));

    // Good responses are the expected data of the re-run
    foreach (bit_job.prog.instrs[i]) begin
      sgi_instr instr = bit_job.prog.instrs[i];
      if (instr.opcode != OPC_SHIFT || !instr.rsp) continue;
      foreach (instr.expv[p]) good_resp.push_back(instr.expv[p]);
    end

    // Failing lanes from the DATA records, cycle by cycle
    foreach (collect_job.pred.rsp.records[i]) begin
      bit [127:0] rec = collect_job.pred.rsp.records[i];
      for (int b = 0; b < int'(rec[63:56]); b++) begin
        if (bit_index % width == 0) collected.push_back(0);
        collected[$][bit_index%width] = rec[64+b];
        bit_index++;
        if (bit_index == length * width) bit_index = 0;
      end
    end
    sgi_report::check(collected.size() == good_resp.size(), name, $sformatf(
                      "%0d collected cycles, %0d good responses", collected.size(),
                      good_resp.size()));
    foreach (collected[k]) begin
      if (k < good_resp.size()) from_data.push_back((collected[k] ^ good_resp[k]) & ~mask &
                                                    low_mask(width));
    end

    // Failing lanes from the BIT records
    foreach (from_data[k]) from_bits.push_back(0);
    foreach (bit_job.pred.rsp.records[i]) begin
      bit [127:0] rec = bit_job.pred.rsp.records[i];
      if (rec[31:28] != 2) continue;
      bit_records++;
      from_bits[bit_order(bit_job, i)] = rec[95:64];
    end
    sgi_report::check(from_bits == from_data, name,
                      "BIT records of the re-run differ from the DATA records against the good core");
    result($sformatf("block %0d re-run: %0d BIT records, the same failing bits in its DATA records",
                     chosen, bit_records));
    require(bit_records > 0, "BIT records of the failing block");
  endfunction

  // Response number of BIT record i of a job: the sampled cycle it came from
  function int bit_order(sgi_job job, int record);
    int seen = 0;
    int response = 0;
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (step.kind != SK_SHIFT || !step.rsp) continue;
      for (int p = 0; p < step.count; p++) begin
        bit [31:0] failing = (job.pred.responses[response] ^ step.expv[p]) & ~effective_mask(step, p);
        if (step.exp_en && failing != 0) begin
          if (seen == record) return response;
          seen++;
        end
        response++;
      end
    end
    return 0;
  endfunction

  function bit [31:0] effective_mask(sgi_step step, int p);
    bit [31:0] mask;
    case (step.mask_mode)
      0: mask = 0;
      1: mask = step.static_mask;
      2: mask = step.maskv[p];
      default: mask = 32'hFFFF_FFFF;
    endcase
    return mask | ~low_mask(step.width);
  endfunction
  // A collecting block at the widest port and D = 2 under a long WREADY stall: the collect
  // hold lengthens the block by exactly HOLD_COUNT and no DATA record is lost
  task automatic test_collect_hold();
    int               c = urand(0, NCH - 1);
    int               width = TB_MAX_PORT_W;
    sgi_wrapper_model wrapper = own_wrapper(c, width, 20, 40);
    sgi_program       prog = new_program("collect_hold");
    int               patterns = 6;
    int               length = 40;
    int               records = patterns * ((length * width + 63) / 64);
    sgi_job           job;
    sgi_job           jobs[$];
    longint           seen;
    longint           want;
    int               stall = 600;
    log_on(12);
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
    void'(prog.lbist(patterns, length, 0, 1));
    prog.idle(4);
    void'(prog.check());
    prog.end_program();
    void'(complete(prog, wrapper, RES_CORE_MODE));
    job = new_job("collect_hold", c, prog, 40'h75_0000_0000, RES_CORE_MODE);
    job.cause_en = 32'h2001;
    env.mem.awready_pct = 100;
    env.mem.wready_pct  = 100;
    env.start_job(job);

    // Stop W for a while once the block has begun to collect
    env.wait_state(c, ST_RUN, 20000);
    env.wait_cycles(length * 2 + 100);
    env.mem.wready_pct = 0;
    sgi_report::info(name, $sformatf("WREADY held low for %0d cycles", stall));
    env.wait_cycles(stall);
    env.mem.wready_pct = 100;
    env.wait_job(job, 100000);
    env.mem.awready_pct = 80;
    env.mem.wready_pct  = 80;
    env.check_job(job);
    jobs.push_back(job);
    env.check_log(jobs, LOG_BASE, 12, 0, 1);
    seen = block_seen(job, 0);
    want = block_cycles(job, 0);
    sgi_report::check(job.overflow_count == 0 && job.logged == records, job.name, $sformatf(
                      "%0d of %0d DATA records logged, OVERFLOW_COUNT %0d", job.logged, records,
                      job.overflow_count));
    sgi_report::check(seen == want + longint'(job.hold_count), job.name, $sformatf(
                      "block of %0d cycles, expected its %0d cycles plus HOLD_COUNT %0d", seen,
                      want, job.hold_count));
    result($sformatf(
           "W = %0d, D = 2: %0d DATA records, %0d cycles held in %0d periods, HOLD_COUNT %0d, block %0d = %0d + %0d cycles",
           width, records, job.holds_seen, job.hold_events, job.hold_count, seen, want,
           job.hold_count));
    require(job.holds_seen > 0 && job.hold_count > 0, "collect hold in the block");
  endtask

  // Illegal and truncated PRPG, LBIST and PRPG SHIFT instructions behind a block that runs in
  // full: the cause, PC at the instruction, and the outputs parked where it would have run
  task automatic test_illegal();
    sgi_job      jobs[$];
    string       labels[$];
    int          only;
    int          numbers[$];
    bit   [31:0] cases[$][$];
    int          causes[$];
    int          cuts[$];
    bit   [31:0] block = 32'h1600_0000;
    labels = '{
        "LBIST K = 0", "LBIST L = 0", "LBIST MASK mode 2", "LBIST LOS with AT",
        "LBIST LOS without AT", "LBIST AT, window 3", "LBIST AT, window 0",
        "LBIST AT, window 0x1_0003", "LBIST reserved bit 7", "LBIST reserved bit 16",
        "LBIST reserved bit 23", "LBIST K bit 24", "LBIST L bit 31", "PRPG operand bit 0",
        "PRPG operand bit 23", "SHIFT reserved bit 7", "SHIFT PRPG and STIM",
        "SHIFT PRPG count bit 24", "SHIFT PRPG count 0", "LBIST MASK mode 2 at the end",
        "SHIFT PRPG and STIM at the end", "LBIST K = 0, window beyond PROG_LEN",
        "PRPG with three words", "PRPG with one word", "PRPG alone", "LBIST with two words",
        "LBIST alone", "PRPG SHIFT with expected data past the end",
        "LBIST AT, window 0xFFFF_0018", "LBIST window 2 without AT",
        "LBIST pulses and spacing without AT"
    };
    cases = '{
        '{block, 0, 3, 0},
        '{block, 2, 0, 0},
        '{block | 2, 2, 3, 0},
        '{block | 32'h18, 2, 3, 8},
        '{block | 32'h10, 2, 3, 0},
        '{block | 32'h08, 2, 3, 3},
        '{block | 32'h08, 2, 3, 0},
        '{block | 32'h08, 2, 3, 32'h0001_0003},
        '{block | 32'h80, 2, 3, 0},
        '{block | 32'h1_0000, 2, 3, 0},
        '{block | 32'h80_0000, 2, 3, 0},
        '{block, 32'h0100_0002, 3, 0},
        '{block, 2, 32'h8000_0003, 0},
        '{32'h0500_0001, PRPG_TAPS[31:0], 0, 1, 0},
        '{32'h0580_0000, PRPG_TAPS[31:0], 0, 1, 0},
        '{32'h1000_0040 | 32'h80, 4},
        '{32'h1000_0041, 4, 0},
        '{32'h1000_0050, 32'h0100_0004},
        '{32'h1000_0050, 0},
        '{block | 2},
        '{32'h1000_0041},
        '{block, 0, 3},
        '{32'h0500_0000, PRPG_TAPS[31:0], 0, 1},
        '{32'h0500_0000, PRPG_TAPS[31:0]},
        '{32'h0500_0000},
        '{block, 2, 3},
        '{block},
        '{32'h1000_0052, 40},
        '{block | 32'h08, 2, 3, 32'hFFFF_0018},
        '{block, 2, 3, 2},
        '{block | 32'h0000_AB60, 2, 3, 0}
    };
    causes = '{
        CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR,
        CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR,
        CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR,
        CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR, CA_ILLEGAL_INSTR,
        CA_ILLEGAL_INSTR, CA_LENGTH_ERROR, CA_LENGTH_ERROR, CA_LENGTH_ERROR, CA_LENGTH_ERROR,
        CA_LENGTH_ERROR, CA_LENGTH_ERROR, CA_LENGTH_ERROR, CA_DONE, CA_DONE, CA_DONE
    };
    // Cases from "at the end" on hold the last words of the program, with no END
    cuts = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1,
             0, 0, 0};
    log_on(12);

    // +CASE=n runs one case alone
    if (!$value$plusargs("CASE=%d", only)) only = -1;
    foreach (cases[i]) begin
      int               c = i % NCH;
      sgi_wrapper_model wrapper = env.agent[c].wrapper;
      sgi_program       prog = new_program($sformatf("illegal%0d", i));
      sgi_instr         raw = new();
      sgi_job           job;
      int               width = narrower(wrapper.core.num_chains(), TB_MAX_PORT_W);
      if (only >= 0 && i != only) continue;
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, urand(2, 4));
      prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
      prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
      void'(prog.lbist(urand(1, 3), urand(1, 6), chance(50) ? 0 : 3, 0, chance(50), 2, 8'd5, 20));
      void'(prog.prpg_shift(urand(1, 4), 0, 0, 1));

      // Half of the cases load the PRPG right in front, which their abort point takes
      if (i % 2 == 1) prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
      raw.raw = cases[i];
      prog.instrs.push_back(raw);
      if (!cuts[i]) begin
        void'(prog.check());
        prog.end_program();
      end
      void'(complete(prog, wrapper, RES_CORE_MODE));
      job = new_job($sformatf("case%0d", i), c, prog, 40'h76_0000_0000 + 40'(i) * 40'h10_0000,
                    RES_CORE_MODE);
      job.cause_en = 32'h0000_2061;
      sgi_report::info(name, $sformatf("case %0d on ch%0d: %s", i, c, labels[i]));
      env.start_job(job);
      jobs.push_back(job);
      numbers.push_back(i);
      if (jobs.size() == NCH || i == cases.size() - 1 || i == only) begin
        finish_jobs(jobs, 100000);
        foreach (jobs[j]) check_illegal(jobs[j], labels[numbers[j]], causes[numbers[j]]);
        jobs.delete();
        numbers.delete();
      end
    end
    require(env.jobs_checked == (only >= 0 ? 1 : cases.size()), "every case checked");
  endtask

  // Cause, PC and the abort cycle of one case
  task automatic check_illegal(sgi_job job, string label, int cause);
    bit [31:0] pc;
    sgi_step   last = job.pred.steps[job.pred.last_step];
    env.chan_rd(job.channel, R_PC, pc);
    sgi_report::info(job.name, $sformatf("%s: dispatch in cycle %0d, abort point %0d, PC %h",
                                         label, job.dispatch_cycle, job.end_cycle, pc));
    sgi_report::check(job.pred.cause == cause, job.name, $sformatf(
                      "%s: the model gives %s, the specification %s", label,
                      cause_name(job.pred.cause), cause_name(cause)));
    sgi_report::check(job.cause() == cause, job.name, $sformatf("%s: cause %s, expected %s",
                      label, cause_name(job.cause()), cause_name(cause)));
    sgi_report::check(pc == 32'(4 * last.word_index), job.name, $sformatf(
                      "%s: PC %h, expected %h", label, pc, 4 * last.word_index));
    if (cause != CA_DONE && job.end_cycle >= 0) begin
      tb_frame_t f = env.frame(job.channel, job.end_cycle);
      sgi_report::check({f.wrck, f.sel, f.shift, f.capt, f.upd, f.occ_req, f.dcmp} === '0,
                        job.name, $sformatf("%s: strobes not parked in the abort cycle %0d",
                                            label, job.end_cycle));
    end
    if (cause == CA_ILLEGAL_INSTR) begin
      sgi_report::check(last.illegal != ILL_NONE, job.name, $sformatf(
                        "%s: the model's abort step gives no reason", label));
    end
  endtask

  // ABORT written inside blocks, and CAPTURE_TIMEOUT inside LOC blocks
  task automatic test_abort();
    int divides[$] = '{2, 7, 3};
    log_on(12);
    foreach (divides[n]) begin
      int               c = (3 * n + urand(0, 2)) % NCH;
      sgi_wrapper_model wrapper = env.agent[c].wrapper;
      int               width = narrower(wrapper.core.num_chains(), TB_MAX_PORT_W);
      sgi_program       prog = new_program($sformatf("abort%0d", n));
      sgi_job           job;
      int               first;
      int               next;
      bit               at = n == 2;
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, divides[n]);
      prog.dcmp(4'h5, 4'h2);
      prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
      prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
      void'(prog.lbist(200, 8, 0, 0, at, 3, 8'd9, 24));
      void'(prog.check());
      prog.end_program();
      void'(complete(prog, wrapper, RES_CORE_MODE));
      job = new_job($sformatf("abort_d%0d%s", divides[n], at ? "_loc" : ""), c, prog,
                    40'h77_0000_0000 + 40'(n) * 40'h10_0000, RES_CORE_MODE);
      job.expect_cause = CA_HOST_ABORT;
      env.start_job(job);
      env.wait_state(c, ST_RUN, 20000);
      env.wait_cycles(urand(300, 2000));
      env.abort_job(job);
      env.wait_job(job, 20000);
      env.check_job(job);
      check_latency(job);
      block_bounds(job, 0, first, next);
      sgi_report::check(first >= 0 && job.pred.steps[first].begin_cycle >= 0 &&
                        job.pred.steps[first].begin_cycle <= job.abort_cycle &&
                        job.abort_cycle < job.pred.steps[first].begin_cycle +
                        block_cycles(job, 0), job.name, "ABORT not written inside the block");
      check_zero_from(job, job.abort_cycle + 1, "the ABORT");
      result($sformatf("%s: ABORT %0d cycles into the block, WRSTN low %0d cycles later",
                       job.name, job.abort_cycle - job.pred.steps[first].begin_cycle,
                       wrstn_latency(c, job.abort_cycle)));
    end

    // The OCC answers too late from a chosen capture of an LOC block on, and behind a plain
    // ATSPEED followed by a sampled SHIFT, the same case written out
    for (int n = 0; n < 3; n++) begin
      int               c = (5 * n + 4) % NCH;
      sgi_wrapper_model wrapper = env.agent[c].wrapper;
      sgi_occ_model     occ = env.agent[c].occ;
      int               width = narrower(wrapper.core.num_chains(), TB_MAX_PORT_W);
      sgi_program       prog = new_program($sformatf("timeout%0d", n));
      sgi_job           job;
      int               late_from = n == 1 ? 2 : 0;
      int               trains_before = occ.trains_complete;
      load_wir(prog, wrapper, wrapper.op_intest_parallel);
      prog.port(width, 1, 2 + n);
      if (n < 2) prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
      prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
      if (n < 2) void'(prog.lbist(5, 6, 0, 0, 1, 2, 8'd40, 16));
      else begin
        void'(prog.shift(6, 0, 0, 0, 1));
        prog.atspeed(2, 0, 8'd40, 16);
        void'(prog.shift(6, 1, 0, 0, 1, $urandom()));
      end
      void'(prog.check());
      prog.end_program();
      void'(complete(prog, wrapper, RES_CORE_MODE));
      job = new_job($sformatf("capture_timeout%0d", n), c, prog,
                    40'h78_0000_0000 + 40'(n) * 40'h10_0000, RES_CORE_MODE);
      job.cause_en = 32'h80;
      if (late_from == 0) begin
        occ.rise_min = 30;
        occ.rise_max = 40;
      end
      env.start_job(job);
      if (late_from > 0) begin
        longint limit = now_cycle() + 5000;
        while (occ.trains_complete < trains_before + late_from && now_cycle() < limit) begin
          env.wait_cycles(1);
        end
        occ.rise_min = 30;
        occ.rise_max = 40;
      end
      env.wait_job(job, 20000);
      occ.rise_min = 2;
      occ.rise_max = 6;
      env.check_job(job);
      sgi_report::check(job.cause() == CA_CAPTURE_TIMEOUT, job.name, $sformatf(
                        "cause %s, expected CAPTURE_TIMEOUT", cause_name(job.cause())));
      if (n < 2) begin
        sgi_report::check(job.abort_step >= 0 && job.pred.steps[job.abort_step].block == 0 &&
                          job.pred.steps[job.abort_step].block_step == 2 * late_from + 1,
                          job.name, $sformatf("timeout not at capture %0d of the block",
                                              late_from));
      end
      if (job.end_cycle >= 0) begin
        int latency = wrstn_latency(c, job.end_cycle);
        sgi_report::check(latency >= 0 && latency <= 64, job.name, $sformatf(
                          "WRSTN low %0d cycles after the capture timeout", latency));
      end
    end
    require(env.jobs_checked == 6, "six abort jobs checked");
  endtask

  // LBIST in self-test jobs: every response is the phase shifter's stimulus, so the signature,
  // the PATTERN and BIT records and the DATA records are known without a core
  task automatic test_selftest();
    int         c = urand(0, NCH - 1);
    int         width = narrower(urand(2, 12), TB_MAX_PORT_W);
    bit  [63:0] taps = PRPG_TAPS;
    bit  [63:0] seed = {$urandom(), $urandom()};
    bit  [63:0] misr_taps = {$urandom(), $urandom()} | 64'h1;
    bit  [63:0] misr_seed = {$urandom(), $urandom()};
    bit  [31:0] static_mask = $urandom() & low_mask(width) & ~32'h1;
    sgi_job     jobs[$];
    log_on(12);

    // Pattern mode: two blocks, the second CHECK changed in one bit
    begin
      sgi_program prog = new_program("self_pattern");
      sgi_job     job;
      bit  [63:0] state = seed;
      bit  [63:0] sig = misr_seed;
      bit  [63:0] answer[$];
      bit  [63:0] answers[$];
      int         patterns[2] = '{3, 2};
      int         lengths[2] = '{5, 3};
      int         modes[2] = '{0, 1};
      prog.port(width, 1, 2);
      prog.mask(static_mask);
      prog.prpg(taps, seed);
      prog.misr(misr_taps, misr_seed);
      for (int b = 0; b < 2; b++) begin
        prog.pattern(b + 1);
        void'(prog.lbist(patterns[b], lengths[b], modes[b], 0, b == 1, 2, 8'd1, 6));
        void'(prog.check());

        // The answer: PRPG stepped here, responses equal to the stimulus
        for (int i = 0; i <= patterns[b]; i++) begin
          for (int p = 0; p < lengths[b]; p++) begin
            bit [31:0] response = phase_lanes(state) & low_mask(width);
            bit [31:0] mask = modes[b] == 1 ? static_mask : 32'h0;
            state = prpg_step(state, taps);
            if (i > 0) sig = misr_next(sig, misr_taps, response & ~mask);
          end
        end
        answer.push_back(sig);
        sig = misr_seed;
      end
      prog.end_program();
      prog.pack();
      answers = answer;
      foreach (prog.instrs[i]) begin
        if (prog.instrs[i].opcode != OPC_CHECK) continue;
        begin
          bit [63:0] value = answer.pop_front();
          if (answer.size() == 0) value ^= 64'h1 << 17;
          prog.instrs[i].ext[0] = value[31:0];
          prog.instrs[i].ext[1] = value[63:32];
        end
      end
      prog.pack();
      job = new_job("self_pattern", c, prog, 40'h79_0000_0000, RES_PATTERN_MODE);
      job.self_test = 1;
      job.weight = 0;
      job.cause_en = 32'h2001;
      run_job(job);
      jobs.push_back(job);
      sgi_report::check(job.pred.rsp.fail_count == 1 && job.pred.rsp.records.size() == 1, name,
                        "the model does not give the one PATTERN record of the changed CHECK");
      sgi_report::check(job.pred.check_sigs == answers, name,
                        "the model's signatures differ from the answer worked out here");
      sgi_report::check(job.fail_count == 1 && job.verdict() == VD_FAIL, job.name, $sformatf(
                        "FAIL_COUNT %0d, expected the changed CHECK alone", job.fail_count));
    end

    // Bit mode: a PRPG SHIFT whose expected data is the stimulus with chosen bits flipped,
    // then a collecting block
    begin
      sgi_program prog = new_program("self_bit");
      sgi_instr   shift;
      sgi_job     job;
      bit  [63:0] state = seed;
      bit  [31:0] flips[$];
      bit  [31:0] stimulus[$];
      int         count = 12;
      int         failing = 0;
      prog.port(width, 1, 2);
      prog.prpg(taps, seed);
      prog.misr(misr_taps, misr_seed);
      shift = prog.prpg_shift(count, 1, 0, 1);
      void'(prog.lbist(2, 4, 0, 1));
      prog.end_program();
      for (int p = 0; p < count; p++) begin
        bit [31:0] flip = chance(40) ? (32'h1 << urand(0, width - 1)) : 32'h0;
        stimulus.push_back(phase_lanes(state) & low_mask(width));
        state = prpg_step(state, taps);
        shift.expv[p] = stimulus[p] ^ flip;
        flips.push_back(flip);
        if (flip != 0) failing++;
      end
      prog.pack();
      job = new_job("self_bit", c, prog, 40'h79_1000_0000, RES_BIT_MODE);
      job.self_test = 1;
      job.weight = 0;
      job.cause_en = 32'h2001;
      run_job(job);
      jobs.push_back(job);
      begin
        int k = 0;
        foreach (job.pred.rsp.records[i]) begin
          bit [127:0] rec = job.pred.rsp.records[i];
          if (rec[31:28] != 2) continue;
          while (k < count && flips[k] == 0) k++;
          sgi_report::check(k < count && rec[55:32] == 24'(k) && rec[95:64] == flips[k] &&
                            (rec[96+:32] & low_mask(width)) == stimulus[k], name, $sformatf(
                            "BIT record %0d of the model is not the chosen flip of cycle %0d",
                            i, k));
          k++;
        end
      end
      sgi_report::check(job.pred.rsp.fail_count == failing && job.fail_count == failing,
                        job.name, $sformatf("FAIL_COUNT %0d, model %0d, chosen flips %0d",
                                            job.fail_count, job.pred.rsp.fail_count, failing));
    end
    env.check_log(jobs, LOG_BASE, 12, 0, 1);
    require(env.jobs_checked == 2, "two self-test jobs checked");
  endtask
  // One channel runs LBIST beside seven channels of the delivery set-up: the seven still
  // deliver 95% of the programmed rate over 20,000 cycles and the block runs with no gap
  task automatic test_delivery();
    sgi_job jobs[$];
    int     lbist_channel = urand(0, 7);
    int     worst_percent = 100;
    env.mem.lat_min = 100;
    env.mem.lat_max = 300;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    for (int c = 0; c < 8; c++) begin
      sgi_core_behav    core = new(c + 11);
      sgi_wrapper_model wrapper;
      sgi_program       prog;
      int               lengths[$];
      repeat (16) lengths.push_back(64);
      core.set_lengths(lengths);
      wrapper = new($sformatf("delivery%0d", c), core, 4, 8);
      wrapper.random_opcodes();
      wrapper.wrapper_reset();
      env.agent[c].wrapper = wrapper;
      if (c == lbist_channel) begin
        prog = new_program("lbist_beside");
        load_wir(prog, wrapper, wrapper.op_intest_parallel);
        prog.port(16, 1, 2);
        prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
        prog.misr({$urandom(), $urandom()} | 64'h1, {$urandom(), $urandom()});
        void'(prog.lbist(170, 64, 0));
        void'(prog.check());
        prog.end_program();
        void'(complete(prog, wrapper, RES_CORE_MODE));
      end else begin
        sgi_gen_cfg cfg = new();
        if (!cfg.randomize()) sgi_report::fail(name, "delivery settings did not randomize");
        cfg.mode = 0;
        cfg.divide = 2;
        cfg.extra_lanes = 0;
        cfg.wbr_access = 0;
        cfg.atspeed_pct = 0;
        cfg.mask_pct = 0;
        cfg.num_patterns = 175;
        cfg.overlap = 1;
        prog = scan_program(c, cfg, $sformatf("delivery%0d", c));
      end
      jobs.push_back(new_job($sformatf("%s%0d", c == lbist_channel ? "lbist" : "delivery", c), c,
                             prog, 40'hB0_0000_0000 + 40'(c) * 40'h100_0000, RES_CORE_MODE));
    end
    foreach (jobs[i]) env.setup_job(jobs[i]);
    foreach (jobs[i]) begin
      env.clear_cause(jobs[i].channel);
      env.arm_job(jobs[i]);
    end
    foreach (jobs[i]) begin
      longint last;
      env.write(chan_addr(jobs[i].channel, R_CTRL), CTRL_START, 0, last);
      jobs[i].start_cycle = last;
    end
    env.watchdog_limit = 400000;
    finish_jobs(jobs, 200000);
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      int seen = env.replayer.count_shift_periods(job.channel, job.first_step_cycle,
                                                  job.first_step_cycle + 20000);
      int ideal = ideal_shift_periods(job, 20000);
      int percent = ideal > 0 ? (100 * seen) / ideal : 0;
      sgi_report::check(job.cause() == CA_DONE, job.name, "job did not finish");
      sgi_report::check(job.underrun_count == 0 && job.bwait_count == 0, job.name, $sformatf(
                        "UNDERRUN_COUNT %0d, BWAIT_COUNT %0d", job.underrun_count,
                        job.bwait_count));
      if (job.channel == lbist_channel) begin
        sgi_report::check(seen == ideal && block_seen(job, 0) == block_cycles(job, 0), job.name,
                          $sformatf("LBIST channel: %0d of %0d shift cycles, block of %0d cycles, expected %0d",
                                    seen, ideal, block_seen(job, 0), block_cycles(job, 0)));
      end else begin
        sgi_report::check(100 * seen >= 95 * ideal, job.name, $sformatf(
                          "%0d of %0d programmed shift cycles in 20,000 cycles", seen, ideal));
        if (percent < worst_percent) worst_percent = percent;
      end
      result($sformatf("%s: %0d of %0d shift cycles delivered in 20,000 cycles (%0d.%0d%%)",
                       job.name, seen, ideal, ideal > 0 ? (1000 * seen / ideal) / 10 : 0,
                       ideal > 0 ? (1000 * seen / ideal) % 10 : 0));
    end
    result($sformatf(
           "delivery beside LBIST: worst channel %0d%% of the programmed rate (target 95%%)",
           worst_percent));
    require(env.jobs_checked == 8, "eight jobs checked");
  endtask

  // Random programs that mix stored patterns, LBIST blocks and loads from the PRPG, in every
  // resolution, some on faulty cores
  task automatic test_random();
    sgi_job jobs[$];
    int     blocks = 0;
    int     prpg_shifts = 0;
    int     in_ring = 0;
    int     budget_waits = 0;
    log_on(14);
    if (TB_RING_LINES < 64) begin
      env.mem.lat_min = 20;
      env.mem.lat_max = 60;
    end
    for (int c = 0; c < NCH; c++) begin
      env.agent[c].wrapper.add_status_register($urandom() & ~32'h1, $urandom() | 32'h1,
                                               urand(1, 4));
    end
    for (int round = 0; round < 4; round++) begin
      sgi_job round_jobs[$];
      int     active = urand(2, 6 < NCH ? 6 : NCH);
      int     first = urand(0, NCH - 1);
      for (int i = 0; i < active; i++) begin
        int         c = (first + i * 5) % NCH;
        sgi_gen_cfg cfg = random_cfg(urand(0, 2));
        sgi_job     job;
        cfg.random_steps = 1;
        cfg.fill_stim = 1;
        cfg.num_patterns = urand(2, 6);
        cfg.wbr_access = chance(20);
        cfg.serial_scan = chance(15);
        cfg.dcmp_pct = 30;
        cfg.poll_pct = 15;
        cfg.collect_pct = 25;
        cfg.lbist_pct = 50;
        cfg.prpg_shift_pct = 40;
        cfg.prpg_reload_pct = 25;
        cfg.lbist_max_k = urand(1, 6);
        env.agent[c].wrapper.core.clear_faults();
        if (chance(40)) begin
          repeat (urand(1, 3)) begin
            env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                                urand(0, 1));
          end
        end
        job = new_job($sformatf("r%0d_ch%0d", round, c), c,
                      scan_program(c, cfg, $sformatf("lbrand%0d_%0d", round, c)),
                      40'h80_0000_0000 + 40'(round) * 40'h100_0000 + 40'(c) * 40'h10_0000 +
                      40'(urand(0, 255) * 16), cfg.mode);
        job.cause_en = 32'(urand(0, 'hFFFF));
        job.weight = urand(1, 20);
        job.prio = urand(0, 15);
        round_jobs.push_back(job);

        // The decode budget of the program as built
        begin
          sgi_budget_top plan = sgi_budget_top::of_program(job.prog);
          if (job.prog.num_lines() <= TB_RING_LINES) begin
            in_ring++;
            budget_waits += plan.total_wait;
            if (plan.underrun_step() >= 0) begin
              sgi_report::fail(job.name, $sformatf(
                               "the decode budget gives the generated program an UNDERRUN at step %0d",
                               plan.underrun_step()));
            end
          end
        end
      end
      foreach (round_jobs[i]) env.start_job(round_jobs[i]);
      finish_jobs(round_jobs, 400000);
      foreach (round_jobs[i]) begin
        check_start_timing(round_jobs[i]);
        jobs.push_back(round_jobs[i]);
        blocks += round_jobs[i].pred.blocks;
        foreach (round_jobs[i].pred.steps[k]) begin
          sgi_step step = round_jobs[i].pred.steps[k];
          if (step.kind == SK_SHIFT && step.prpg && step.block < 0) prpg_shifts++;
        end
      end
    end
    env.check_log(jobs, LOG_BASE, 14, 0, 1);
    result($sformatf(
           "%0d jobs, %0d LBIST blocks, %0d SHIFTs from the PRPG; %0d programs held whole in the ring, %0d boundary wait cycles by the decode budget",
           jobs.size(), blocks, prpg_shifts, in_ring, budget_waits));
    require(blocks > 0 && prpg_shifts > 0, "LBIST blocks and PRPG SHIFTs in the programs");
    require(env.jobs_checked == jobs.size(), "every job checked");
  endtask
  // Decode budget

  // PRPG a, a step of the given kind (0 IDLE, 1 CAPTURE), PRPG b, maybe a PATTERN, then a SHIFT
  // from the PRPG at divide D. The second PRPG waits at decode until the step between begins,
  // so the SHIFT is decoded three cycles into that step.
  function sgi_program hold_program(int c, int divide, int kind, int idle, bit boundary,
                                    string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_program       prog = new_program(prog_name);
    int               width = narrower(wrapper.core.num_chains(), TB_MAX_PORT_W);
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, divide);
    prog.idle(24);
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    if (kind == 0) prog.idle(idle);
    else prog.capture();
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    if (boundary) prog.pattern(1);
    void'(prog.prpg_shift(8, 0, 0, 1));
    prog.idle(8);
    prog.end_program();
    prog.pack();
    return prog;
  endfunction

  // An LBIST behind a SHIFT of 24 cycles at D = 2, whose records run nine ahead, so that the
  // instruction behind the SHIFT is decoded 19 cycles before it ends. Padding words, short
  // steps and a PATTERN then move the LBIST's decode towards the end of the SHIFT.
  function sgi_program block_behind_program(int c, int pad, int short_steps, int kind,
                                            int length, bit boundary, string prog_name);
    sgi_wrapper_model wrapper = env.agent[c].wrapper;
    sgi_program       prog = new_program(prog_name);
    int               width = narrower(wrapper.core.num_chains(), TB_MAX_PORT_W);
    load_wir(prog, wrapper, wrapper.op_intest_parallel);
    prog.port(width, 1, 2);
    prog.prpg(PRPG_TAPS, {$urandom(), $urandom()});
    prog.idle(24);
    void'(prog.prpg_shift(24, 0, 0, 0));
    repeat (pad) prog.select(0);
    repeat (short_steps) begin
      if (kind == 0) prog.idle(1);
      else prog.capture();
    end
    if (boundary) prog.pattern(1);
    void'(prog.lbist(3, length, 0));
    if (boundary) prog.pattern(2);
    prog.capture();
    prog.end_program();
    prog.pack();
    return prog;
  endfunction

  // Programs on the edge of the decode budget: each must end as the budget gives, with its
  // waits, or with UNDERRUN where it gives one
  task automatic test_budget();
    sgi_program programs[$];
    string      labels[$];
    int         total = 0;
    int         matched = 0;
    int         underruns = 0;

    // PRPG held behind the step between two PRPGs: in time from D = 8 or IDLE 8 on
    for (int n = 0; n < 4; n++) begin
      int divides[4] = '{2, 3, 7, 8};
      for (int kind = 0; kind < 2; kind++) begin
        for (int boundary = 0; boundary < 2; boundary++) begin
          int    divide = divides[n];
          int    idle = kind == 0 ? divide : 0;
          string label = $sformatf("PRPG held behind %s at D = %0d%s",
                                   kind == 0 ? $sformatf("IDLE %0d", idle) : "CAPTURE", divide,
                                   boundary ? ", PATTERN" : "");
          sgi_program    prog = hold_program(programs.size() % NCH, divide, kind, idle, boundary,
                                             label);
          sgi_budget_top plan = sgi_budget_top::of_program(prog);
          if (!boundary) begin
            sgi_report::check(plan.budget.underrun == (divide < 8), label, $sformatf(
                              "the decode budget gives %s, worked out by hand %s",
                              plan.budget.underrun ? "an UNDERRUN" : "no UNDERRUN",
                              divide < 8 ? "an UNDERRUN" : "none"));
          end else begin
            // The PATTERN itself is decoded three cycles into the step in front of it
            sgi_report::check(plan.budget.underrun == (divide < 6) &&
                              (divide < 6 || plan.total_wait == 9 - divide), label, $sformatf(
                              "the decode budget gives %s, worked out by hand %s",
                              plan.budget.underrun ? "an UNDERRUN" :
                              $sformatf("%0d wait cycles", plan.total_wait),
                              divide < 6 ? "an UNDERRUN" : $sformatf("%0d wait cycles",
                                                                      9 - divide)));
          end
          programs.push_back(prog);
          labels.push_back(label);
          if (programs.size() == NCH) run_budget_batch(programs, labels, total, matched, underruns);
        end
      end
    end

    // LBIST decoded from 19 to 12 cycles before the SHIFT in front ends: its first record,
    // issued two cycles after the decode, is late from 14 padding words on, or from 13 with
    // the PATTERN's decode cycle, which then waits instead
    for (int pad = 10; pad <= 17; pad++) begin
      for (int boundary = 0; boundary < 2; boundary++) begin
        int            length = 1 + pad % 2;
        string         label = $sformatf("LBIST L = %0d behind %0d padding words%s", length, pad,
                                         boundary ? ", PATTERN" : "");
        sgi_program    prog = block_behind_program(programs.size() % NCH, pad, 0, 0, length,
                                                   boundary, label);
        sgi_budget_top plan = sgi_budget_top::of_program(prog);
        bit            late = boundary ? pad > 16 : pad > 13;
        int            wait_cycles = boundary && !late && pad > 12 ? pad - 12 : 0;
        sgi_report::check(plan.budget.underrun == late && plan.total_wait == wait_cycles, label,
                          $sformatf("the decode budget gives %s, worked out by hand %s",
                                    plan.budget.underrun ? "an UNDERRUN" :
                                    $sformatf("%0d wait cycles", plan.total_wait),
                                    late ? "an UNDERRUN" : $sformatf("%0d wait cycles",
                                                                     wait_cycles)));
        programs.push_back(prog);
        labels.push_back(label);
        if (programs.size() == NCH) run_budget_batch(programs, labels, total, matched, underruns);
      end
    end

    // Short steps between the padding and the LBIST
    for (int short_steps = 1; short_steps <= 2; short_steps++) begin
      for (int kind = 0; kind < 2; kind++) begin
        for (int boundary = 0; boundary < 2; boundary++) begin
          string      label = $sformatf("LBIST L = 1 behind 12 padding words and %0d %s%s",
                                        short_steps, kind == 0 ? "IDLE 1" : "CAPTURE",
                                        boundary ? ", PATTERN" : "");
          sgi_program prog = block_behind_program(programs.size() % NCH, 12, short_steps, kind,
                                                  1, boundary, label);
          programs.push_back(prog);
          labels.push_back(label);
          if (programs.size() == NCH) run_budget_batch(programs, labels, total, matched, underruns);
        end
      end
    end
    if (programs.size() > 0) run_budget_batch(programs, labels, total, matched, underruns);
    result($sformatf("%0d of %0d programs ran as the decode budget gives, %0d of them ending in UNDERRUN",
                     matched, total, underruns));
    require(total == 40 && matched == total, "every program as the decode budget gives");
    require(underruns > 0, "PRPGs held into an UNDERRUN");
  endtask

  task automatic run_budget_batch(ref sgi_program programs[$], ref string labels[$],
                                  ref int total, ref int matched, ref int underruns);
    sgi_job jobs[$];
    foreach (programs[i]) begin
      sgi_job        job = new_job(labels[i], i, programs[i],
                                   40'h7A_0000_0000 + 40'(total) * 40'h10_0000, RES_CORE_MODE);
      sgi_budget_top plan = sgi_budget_top::of_program(programs[i]);
      sgi_report::info(name, $sformatf("%s: the decode budget gives %s", labels[i],
                                       plan.budget.underrun ? "an UNDERRUN" :
                                       $sformatf("%0d wait cycles", plan.total_wait)));
      if (plan.budget.underrun) begin
        job.expect_cause = CA_UNDERRUN;
        env.underrun_expected[i]++;
        underruns++;
      end
      jobs.push_back(job);
      total++;
    end
    foreach (jobs[i]) env.start_job(jobs[i]);
    finish_jobs(jobs, 20000);
    foreach (jobs[i]) begin
      sgi_job job = jobs[i];
      int     expected = job.expect_cause >= 0 ? job.expect_cause : CA_DONE;
      require(env.replayer.plan_of(job) != null, $sformatf("%s: held to the decode budget",
                                                          job.name));
      if (job.cause() == expected && job.pin_mismatches == 0) matched++;
      else sgi_report::fail(job.name, $sformatf("ended %s, the decode budget gives %s",
                                                cause_name(job.cause()), cause_name(expected)));
    end
    programs.delete();
    labels.delete();
  endtask
endclass
