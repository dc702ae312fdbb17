// Ring ECC

// One planned bit error in a program line of a job, and what the RAM models showed of it
class sgi_ecc_flip;
  int     channel;
  int     line;
  int     half;
  int     positions  [$];
  // Positions flipped in the other half of the same line
  int     other      [$];
  int     bank;
  int     row;
  bit     written;
  bit     cancelled;
  longint write_cycle     = -1;
  longint read_cycle      = -1;

  function new(int channel, int line, int half, int positions[$]);
    this.channel = channel;
    this.line = line;
    this.half = half;
    this.positions = positions;
    bank = sgi_ring_map::bank_of(line);
    row = sgi_ring_map::row_of(channel, line);
  endfunction

  function bit [15:0] syndrome();
    bit [7:0] value = sgi_ecc_model::syndrome(positions);
    bit [7:0] value_other = sgi_ecc_model::syndrome(other);
    return half == 1 ? {value, value_other} : {value_other, value};
  endfunction

  function bit uncorrectable();
    return sgi_ecc_model::classify_line(syndrome()) == 2;
  endfunction

  function bit check_bit();
    foreach (positions[i]) if (positions[i] >= 64) return 1;
    foreach (other[i]) if (other[i] >= 64) return 1;
    return 0;
  endfunction

  // ECC_EVENT as the specification lays it out
  function bit [31:0] event_value();
    bit [15:0] value = syndrome();
    return {1'b1, uncorrectable(), 4'h0, 2'(bank), 8'(row), value[15:8], value[7:0]};
  endfunction

  function string describe();
    string text = "";
    foreach (positions[i]) text = {text, $sformatf(" %0d", positions[i])};
    if (other.size() > 0) begin
      text = {text, $sformatf(", half %0d positions", 1 - half)};
      foreach (other[i]) text = {text, $sformatf(" %0d", other[i])};
    end
    return $sformatf(
        "ch%0d line %0d half %0d positions%s (bank %0d row %0d)",
        channel,
        line,
        half,
        text,
        bank,
        row
    );
  endfunction
endclass

class sgi_test_ecc extends sgi_test_base;
  sgi_ecc_flip flips[$];

  function new(sgi_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    if (ram_port == null) begin
      sgi_report::fail(name, "no access to the RAM models");
      return;
    end
    case (name)
      "ecc_model": test_model();
      "ecc_regs": test_regs();
      "ecc_single": test_single();
      "ecc_double": test_double();
      "ecc_crc": test_crc();
      "ecc_banks": test_banks();
      "ecc_inject": test_inject();
      "ecc_dr20": test_dr20();
      "ecc_abort_meet": test_abort_meet();
      "ecc_inject_rewrite": test_inject_rewrite();
      "ecc_positions": test_positions();
      "ecc_run_meet": test_run_meet();
      "ecc_behind_end": test_behind_end();
      default: super.body();
    endcase
  endtask

  // Flip the stored line right after the write that fills it, and follow it to its read. The
  // RAM model keeps one pending flip_next_write per RAM, which several planned lines of one bank
  // would overwrite, so the flip is made with flip_stored in the cycle after the write. The line
  // commits no earlier than that cycle and is read a cycle later at the soonest.
  task automatic follow_flip(sgi_ecc_flip flip);
    bit [127:0] data_mask = 0;
    bit [31:0] check_mask = 0;
    int unsigned target = ram_port.write_count(
        flip.bank, 0, flip.row
    ) + 32'(flip.line / TB_RING_LINES) + 1;
    int unsigned reads_after;
    foreach (flip.positions[i]) begin
      sgi_ecc_model::masks(flip.half, flip.positions[i], data_mask, check_mask);
    end
    foreach (flip.other[i]) begin
      sgi_ecc_model::masks(1 - flip.half, flip.other[i], data_mask, check_mask);
    end

    // Wait for the write of the line
    while (ram_port.write_count(
        flip.bank, 0, flip.row
    ) < target) begin
      @(negedge env.apb_vif.clk);
      if (flip.cancelled) return;
    end
    if (ram_port.write_count(flip.bank, 0, flip.row) != target) begin
      sgi_report::fail(name, {"row written twice in one cycle: ", flip.describe()});
      return;
    end
    reads_after = ram_port.read_count(flip.bank, 0, flip.row);
    if (data_mask != 0) ram_port.flip_stored(flip.bank, 0, flip.row, data_mask);
    if (check_mask != 0) ram_port.flip_stored(flip.bank, 1, flip.row, 128'(check_mask));
    flip.written = 1;
    flip.write_cycle = now_cycle() - 1;

    // Record the first read after it
    while (ram_port.read_count(
        flip.bank, 0, flip.row
    ) == reads_after) begin
      @(negedge env.apb_vif.clk);
      if (flip.cancelled || ram_port.write_count(flip.bank, 0, flip.row) != target) return;
    end
    flip.read_cycle = now_cycle() - 1;
    sgi_report::check(flip.read_cycle >= flip.write_cycle + 2, name, $sformatf(
                      "line read in cycle %0d, written in %0d, before the flip could land: %s",
                      flip.read_cycle,
                      flip.write_cycle,
                      flip.describe()
                      ));
  endtask

  function sgi_ecc_flip plan(int c, int line, int half, int positions[$]);
    sgi_ecc_flip flip = new(c, line, half, positions);
    flips.push_back(flip);
    fork
      follow_flip(flip);
    join_none
    return flip;
  endfunction

  // Single-bit error of a given kind: 0 data bit, 1 check bit
  function sgi_ecc_flip plan_single(int c, int line, int half, int kind);
    int positions[$];
    positions.push_back(kind == 0 ? urand(0, 63) : urand(64, 71));
    return plan(c, line, half, positions);
  endfunction

  // Two distinct positions of one codeword
  function sgi_ecc_flip plan_double(int c, int line, int half);
    int positions[$];
    int first = urand(0, 71);
    int second = urand(0, 70);
    if (second >= first) second++;
    positions = '{first, second};
    return plan(c, line, half, positions);
  endfunction

  // Plans of finished jobs arm nothing more
  function void drop_plans();
    foreach (flips[i]) flips[i].cancelled = 1;
    flips.delete();
  endfunction

  // Program lines of a job, counted from the line of its base
  function int job_lines(sgi_job job);
    return (job.prog.base_offset + job.prog_len + 15) / 16;
  endfunction

  function int step_line(sgi_job job, sgi_step step);
    return (job.prog.base_offset / 4 + step.word_index) / 4;
  endfunction

  task automatic read_counters(output bit [31:0] corrected, output bit [31:0] uncorrectable,
                               output bit [31:0] last_event);
    env.read(A_ECC_CORR_COUNT, corrected);
    env.read(A_ECC_ERR_COUNT, uncorrectable);
    env.read(A_ECC_EVENT, last_event);
  endtask

  task automatic clear_counters();
    env.wr(A_ECC_CORR_COUNT, $urandom());
    env.wr(A_ECC_ERR_COUNT, $urandom());
  endtask

  // Latest event of the taken lines: an uncorrectable line before a corrected one, then the
  // lowest bank
  function sgi_ecc_flip latest(sgi_ecc_flip taken[$], output int same_cycle);
    sgi_ecc_flip best;
    same_cycle = 0;
    foreach (taken[i]) begin
      sgi_ecc_flip flip = taken[i];
      if (best == null || flip.read_cycle > best.read_cycle) begin
        best = flip;
        continue;
      end
      if (flip.read_cycle < best.read_cycle) continue;
      if (flip.uncorrectable() > best.uncorrectable() ||
          (flip.uncorrectable() == best.uncorrectable() && flip.bank < best.bank)) begin
        best = flip;
      end
    end
    foreach (taken[i]) if (best != null && taken[i].read_cycle == best.read_cycle) same_cycle++;
    return best;
  endfunction

  // Counters and ECC_EVENT against the taken lines
  task automatic check_counters(sgi_ecc_flip taken[$], string what);
    bit          [31:0] corrected;
    bit          [31:0] uncorrectable;
    bit          [31:0] last_event;
    int                 exp_corrected = 0;
    int                 exp_uncorrectable = 0;
    int                 same_cycle;
    sgi_ecc_flip        best = latest(taken, same_cycle);
    foreach (taken[i]) begin
      if (taken[i].uncorrectable()) exp_uncorrectable++;
      else exp_corrected++;
    end
    read_counters(corrected, uncorrectable, last_event);
    sgi_report::check(corrected == 32'(exp_corrected), name, $sformatf(
                      "%s: ECC_CORR_COUNT %0d, expected %0d", what, corrected, exp_corrected));
    sgi_report::check(uncorrectable == 32'(exp_uncorrectable), name, $sformatf(
                      "%s: ECC_ERR_COUNT %0d, expected %0d", what, uncorrectable, exp_uncorrectable
                      ));
    if (best != null) begin
      sgi_report::check(last_event == best.event_value(), name, $sformatf(
                        "%s: ECC_EVENT %h, expected %h from %s read in cycle %0d (%0d lines read in that cycle)",
                        what,
                        last_event,
                        best.event_value(),
                        best.describe(),
                        best.read_cycle,
                        same_cycle
                        ));
      if (same_cycle > 1)
        result($sformatf("%s: last event cycle read %0d flipped lines", what, same_cycle));
    end
    foreach (taken[i]) begin
      if (taken[i].uncorrectable()) env.coverage.sample_ecc(ECC_UNCORRECTABLE);
      else env.coverage.sample_ecc(taken[i].check_bit() ? ECC_CHECK_BIT : ECC_DATA_BIT);
    end
  endtask

  // Every planned line was written and read
  function void require_read(sgi_ecc_flip planned[$]);
    foreach (planned[i]) begin
      require(planned[i].read_cycle >= 0, {"flipped line written and read: ", planned[i].describe()
              });
    end
  endfunction

  // Lines read in one cycle, for the coverage of several events at once
  function int most_in_one_cycle(sgi_ecc_flip taken[$]);
    int per_cycle[longint];
    int most = 0;
    foreach (taken[i]) begin
      if (taken[i].read_cycle < 0) continue;
      if (per_cycle.exists(taken[i].read_cycle)) per_cycle[taken[i].read_cycle]++;
      else per_cycle[taken[i].read_cycle] = 1;
    end
    foreach (per_cycle[cycle]) if (per_cycle[cycle] > most) most = per_cycle[cycle];
    return most;
  endfunction

  // A program of at least the given number of lines
  function sgi_program program_of_lines(int c, int mode, string prog_name, int lines);
    int         patterns = 2;
    sgi_gen_cfg cfg = random_cfg(mode);
    sgi_program prog;
    cfg.atspeed_pct = 0;
    cfg.wbr_access = 0;
    cfg.divide = urand(2, 4);
    forever begin
      cfg.num_patterns = patterns;
      prog = scan_program(c, cfg, prog_name);
      if (prog.length_bytes() >= 16 * lines || patterns >= 256) return prog;
      patterns *= 2;
    end
  endfunction

  // Fail records are checked in the log, so the core gets faults
  task automatic log_on(bit [39:0] ring_base, int size_log2);
    env.wr(A_LOG_BASE_LO, ring_base[31:0]);
    env.wr(A_LOG_BASE_HI, 32'(ring_base[39:32]));
    env.wr(A_LOG_CTRL, 32'h1 | (32'(size_log2) << 8));
    env.mem.ring_base  = ring_base;
    env.mem.ring_bytes = 16 << size_log2;
  endtask

  function void add_faults(int c, int count);
    env.agent[c].wrapper.core.clear_faults();
    repeat (count) begin
      env.agent[c].wrapper.core.add_fault(urand(0, env.agent[c].wrapper.core.total_bits() - 1),
                                          urand(0, 1));
    end
  endfunction

  // H matrix of the specification: the listed columns, row weights and the code's distances
  task automatic test_model();
    // Data columns as the specification's table prints them
    // verilog_format: off
    bit [7:0] table_columns[64] = '{
        8'h07, 8'h0B, 8'h0D, 8'h0E, 8'h13, 8'h15, 8'h16, 8'h19,
        8'h1A, 8'h1C, 8'h23, 8'h25, 8'h26, 8'h29, 8'h2A, 8'h2C,
        8'h31, 8'h32, 8'h34, 8'h38, 8'h43, 8'h45, 8'h46, 8'h49,
        8'h4A, 8'h4C, 8'h51, 8'h52, 8'h54, 8'h58, 8'h61, 8'h62,
        8'h64, 8'h68, 8'h70, 8'h83, 8'h85, 8'h86, 8'h89, 8'h8A,
        8'h8C, 8'h91, 8'h92, 8'h94, 8'h98, 8'hA1, 8'hA2, 8'hA4,
        8'hA8, 8'hB0, 8'hC1, 8'hC2, 8'hC4, 8'hC8, 8'hD0, 8'hE0,
        8'hF4, 8'hE9, 8'hD3, 8'hA7, 8'h4F, 8'h9E, 8'h3D, 8'h7A
    };
    // verilog_format: on
    int row_weight[8];
    bit seen[bit [7:0]];
    sgi_report::info(name, "columns");
    foreach (table_columns[j]) begin
      sgi_report::check(sgi_ecc_model::column(j) == table_columns[j], name, $sformatf(
                        "column of data bit %0d %h, the specification's table gives %h",
                        j,
                        sgi_ecc_model::column(
                            j
                        ),
                        table_columns[j]
                        ));
    end
    for (int position = 0; position < 72; position++) begin
      bit [7:0] column = sgi_ecc_model::column(position);
      sgi_report::check(!seen.exists(column) && column != 0, name, $sformatf(
                        "column of position %0d (%h) zero or repeated", position, column));
      seen[column] = 1;
      if (position < 64) for (int r = 0; r < 8; r++) row_weight[r] += column[r];
    end
    foreach (row_weight[r]) begin
      sgi_report::check(row_weight[r] == 26, name, $sformatf(
                        "row %0d has %0d ones among the data columns, expected 26", r, row_weight[r]
                        ));
    end

    // The package table was generated from the same rule
    for (int j = 0; j < 64; j++) begin
      sgi_report::check(sgi_pkg::ECC_COLUMNS[j] == sgi_ecc_model::column(j), name, $sformatf(
                        "ECC_COLUMNS[%0d] %h, the specification's rule gives %h",
                        j,
                        sgi_pkg::ECC_COLUMNS[j],
                        sgi_ecc_model::column(
                            j
                        )
                        ));
    end

    // Every single error is corrected, every double error detected
    sgi_report::info(name, "distances");
    for (int a = 0; a < 72; a++) begin
      int one[$] = '{a};
      sgi_report::check(sgi_ecc_model::classify(sgi_ecc_model::syndrome(one)) == 1, name, $sformatf(
                        "single error at %0d not corrected", a));
      for (int b = a + 1; b < 72; b++) begin
        int two[$] = '{a, b};
        sgi_report::check(sgi_ecc_model::classify(sgi_ecc_model::syndrome(two)) == 2, name,
                          $sformatf("double error at %0d and %0d not detected", a, b));
      end
    end

    // Encode and decode of random words
    repeat (200) begin
      bit [63:0] data = {$urandom(), $urandom()};
      bit [ 7:0] check = sgi_ecc_model::encode(data);
      int        bit_index = urand(0, 63);
      bit [63:0] bad = data;
      bad[bit_index] ^= 1'b1;
      sgi_report::check((sgi_ecc_model::encode(bad) ^ check) == sgi_ecc_model::column(bit_index),
                        name, $sformatf("syndrome of data bit %0d", bit_index));
    end
    require(sgi_report::checks > 2000, "model checks ran");
  endtask

  // ID, the ECC registers and refused ECC_INJECT writes
  task automatic test_regs();
    bit [31:0] value;
    bit [31:0] bad                   [$];
    int        c = urand(0, NCH - 1);
    env.expect_reg(A_ID, TB_ID_VALUE, "ID");
    env.expect_reg(A_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after reset");
    env.expect_reg(A_ECC_ERR_COUNT, 0, "ECC_ERR_COUNT after reset");
    env.expect_reg(A_ECC_EVENT, 0, "ECC_EVENT after reset");
    env.expect_reg(A_ECC_INJECT, 0, "ECC_INJECT after reset");

    // Counters clear on any write, ECC_EVENT ignores writes
    sgi_report::info(name, "counters and ECC_EVENT");
    env.wr(A_ECC_CORR_COUNT, 32'hFFFF_FFFF);
    env.wr(A_ECC_ERR_COUNT, $urandom());
    env.wr(A_ECC_EVENT, 32'hFFFF_FFFF);
    env.expect_reg(A_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after a write");
    env.expect_reg(A_ECC_ERR_COUNT, 0, "ECC_ERR_COUNT after a write");
    env.expect_reg(A_ECC_EVENT, 0, "ECC_EVENT after a write");

    // Legal ECC_INJECT values read back, reserved bits zero
    sgi_report::info(name, "ECC_INJECT");
    repeat (20) begin
      bit two = chance(50);
      int p0 = urand(0, 71);
      int p1 = two ? urand(0, 70) : urand(0, 127);
      if (two && p1 >= p0) p1++;
      value = 32'(urand(0, NCH - 1)) | (32'(urand(0, 1)) << 4) | (32'(two) << 5) | (32'(p0) << 8) |
          (32'(p1) << 16) | ($urandom() & 32'h7F80_8080);
      env.wr(A_ECC_INJECT, value);
      env.expect_reg(A_ECC_INJECT, value & 32'h007F_7F3F, "ECC_INJECT");
    end
    value = 32'(c) | (32'd1 << 4) | (32'd1 << 5) | (32'd5 << 8) | (32'd36 << 16);
    env.wr(A_ECC_INJECT, value);
    env.expect_reg(A_ECC_INJECT, value, "ECC_INJECT with positions 5 and 36 of codeword 1");

    // Refused writes leave the register as it was
    bad = '{
        32'(c) | (32'(urand(72, 127)) << 8),
        32'(c) | (32'd1 << 5) | (32'd3 << 8) | (32'(urand(72, 127)) << 16),
        32'(c) | (32'd1 << 5) | (32'd40 << 8) | (32'd40 << 16),
        32'(c) | (32'd1 << 5) | (32'd71 << 8) | (32'd71 << 16) | 32'h8000_0000,
        32'(c) | (32'd72 << 8) | 32'h8000_0000
    };
    if (NCH < 16) bad.push_back(32'(urand(NCH, 15)) | (32'd3 << 8) | 32'h8000_0000);
    foreach (bad[i]) begin
      env.wr(A_ECC_INJECT, bad[i], 1);
      env.expect_reg(A_ECC_INJECT, value, $sformatf("ECC_INJECT after the refused write %h", bad[i]
                     ));
    end

    // One position with POSITION1 out of range is legal
    value = 32'(c) | (32'd70 << 8) | (32'd127 << 16);
    env.wr(A_ECC_INJECT, value);
    env.expect_reg(A_ECC_INJECT, value, "ECC_INJECT with TWO clear and POSITION1 127");

    // ARMED stays set while the channel writes no line, and a write of zero cancels it
    env.wr(A_ECC_INJECT, value | 32'h8000_0000);
    env.wait_cycles(200);
    env.expect_reg(A_ECC_INJECT, value | 32'h8000_0000, "ECC_INJECT armed on an idle channel");
    env.wr(A_ECC_INJECT, value);
    env.expect_reg(A_ECC_INJECT, value, "ECC_INJECT after a write that cancels");
    env.wr(A_ECC_INJECT, 0);

    // CAUSE_EN has 20 bits
    env.chan_wr(c, R_CAUSE_EN, 32'hFFFF_FFFF);
    env.expect_reg(chan_addr(c, R_CAUSE_EN), ALL_CAUSES, "CAUSE_EN with every bit written");
    env.chan_wr(c, R_CAUSE_EN, 0);
    require(sgi_report::checks > 40, "register checks ran");
  endtask

  // Single-bit errors in lines of a running job, data and check bits of both halves
  task automatic test_single();
    int         c = urand(0, NCH - 1);
    int         mode = urand(1, 2);
    sgi_program prog = program_of_lines(c, mode, "single", 2 * TB_RING_LINES + 4);
    sgi_job     job;
    sgi_job     jobs                                                              [$];
    int         lines;
    int         count = urand(6, 10);
    int         used                                                              [int];
    log_on(40'h0300_0000, 10);
    add_faults(c, 6);
    prog.base_offset = 4 * urand(0, 3);
    prog.pack();
    job = new_job("single", c, prog, 40'h31_0000_0000, mode);
    job.cause_en = ALL_CAUSES;
    job.expect_corrected = 1;
    lines = job_lines(job);
    sgi_report::info(name, $sformatf(
                     "channel %0d, %0d program lines, %0d single-bit errors", c, lines, count));
    clear_counters();

    // The first four cover both halves and both kinds of bit, the rest are random
    for (int i = 0; i < count; i++) begin
      int line;
      do line = urand(0, lines - 1); while (used.exists(line));
      used[line] = 1;
      void'(plan_single(c, line, i < 4 ? i % 2 : urand(0, 1), i < 4 ? i / 2 : urand(0, 1)));
    end
    require(used.num() == count, "distinct lines");
    foreach (flips[i]) sgi_report::info(name, {"planned ", flips[i].describe()});

    env.start_job(job);
    env.wait_job(job, 400000);
    env.check_job(job);
    jobs.push_back(job);
    env.check_log(jobs, 40'h0300_0000, 10, 0, 1);
    require(job.dispatched && job.pin_cycles_checked > 100, "pins compared against the model");
    require(job.pred.rsp.records.size() > 0, "fail records predicted");
    require_read(flips);
    check_counters(flips, "single");
    begin
      int beyond = 0;
      foreach (flips[i]) if (flips[i].line >= TB_RING_LINES) beyond++;
      result($sformatf(
             "%0d corrected lines, %0d of them beyond the first ring turn", flips.size(), beyond));
    end

    // A counter write restarts the count
    env.wr(A_ECC_CORR_COUNT, 32'h1234);
    env.expect_reg(A_ECC_CORR_COUNT, 0, "ECC_CORR_COUNT after a write");
  endtask

  // Shift periods on the pins against the steps that lie before a line
  function void check_stimulus_before(sgi_job job, int bad_line);
    int allowed = 0;
    int total = 0;
    int seen = env.replayer.count_shift_periods(
        job.channel, job.start_cycle, job.post_cycle >= 0 ? job.post_cycle : env.last_cycle()
    );
    foreach (job.pred.steps[i]) begin
      sgi_step step = job.pred.steps[i];
      if (step.kind != SK_SHIFT) continue;
      total += step.count;
      if (step_line(job, step) < bad_line) allowed += step.count;
    end
    sgi_report::check(
        seen <= allowed, job.name, $sformatf(
        "%0d shift periods on the pins, the steps before line %0d have %0d", seen, bad_line, allowed
        ));
    require(allowed < total, "steps behind the uncorrectable line");
    result($sformatf(
           "%s: %0d shift periods on the pins, %0d in the steps before line %0d, %0d in the program",
           job.name,
           seen,
           allowed,
           bad_line,
           total
           ));
  endfunction

  // WRSTN after the RAM read of the uncorrectable line
  function void check_read_to_wrstn(sgi_job job, sgi_ecc_flip flip);
    int latency;
    if (flip.read_cycle < 0) return;
    latency = wrstn_latency(job.channel, flip.read_cycle);
    sgi_report::check(
        latency >= 0 && latency <= 7, job.name, $sformatf(
        "WRSTN low %0d cycles after the RAM read in cycle %0d, bound 7", latency, flip.read_cycle));
    sgi_report::check(latency >= 0 && latency <= 64, job.name, $sformatf(
                      "WRSTN low %0d cycles after the RAM read, requirement 64", latency));
    if (latency > env.worst_abort_latency) env.worst_abort_latency = latency;
    result($sformatf("%s: WRSTN low %0d cycles after the RAM read of the line", job.name, latency));
  endfunction

  // Pins after an uncorrectable line read in RUN in cycle g: dcmp_o zero from g + 4, and
  // strobes and WRCK low and WRSTN asserted from g + 7, all held up to the posting
  function void check_abort_pins(sgi_job job, sgi_ecc_flip flip);
    longint g = flip.read_cycle;
    longint limit = job_last(job);
    int     bad_dcmp = 0;
    int     bad_park = 0;
    require(job.post_cycle > g + 7, $sformatf("%s: posting after cycle g + 7", job.name));
    for (longint cycle = g + 4; cycle <= limit; cycle++) begin
      tb_frame_t f = env.frame(job.channel, cycle);
      if (f.dcmp !== 4'h0 && bad_dcmp++ == 0) begin
        sgi_report::fail(job.name, $sformatf(
                         "dcmp_o %h in cycle %0d, g + %0d after the uncorrectable line's read",
                         f.dcmp,
                         cycle,
                         cycle - g
                         ));
      end
      if (cycle < g + 7) continue;
      if ({f.wrck, f.sel, f.shift, f.capt, f.upd, f.wrstn} !== 6'b0 && bad_park++ == 0) begin
        sgi_report::fail(job.name, $sformatf(
                         "cycle %0d, g + %0d: wrck %b sel %b shift %b capt %b upd %b wrstn %b, expected parked and reset",
                         cycle,
                         cycle - g,
                         f.wrck,
                         f.sel,
                         f.shift,
                         f.capt,
                         f.upd,
                         f.wrstn
                         ));
      end
    end
    sgi_report::checks++;
    result($sformatf(
           "%s: parked from g + 7 and dcmp_o zero from g + 4 up to the posting in g + %0d",
           job.name,
           job.post_cycle - g
           ));
  endfunction

  // Double-bit error in a line read in RUN, then a clean job on the channel
  task automatic test_double();
    int                 c = urand(0, NCH - 1);
    sgi_program         prog = program_of_lines(c, RES_CORE_MODE, "double", 3 * TB_RING_LINES);
    sgi_job             job;
    sgi_job             next;
    sgi_ecc_flip        flip;
    int                 lines;
    int                 line;
    bit          [31:0] data;
    prog.pack();
    job = new_job("double", c, prog, 40'h32_0000_0000, RES_CORE_MODE);
    job.cause_en = ALL_CAUSES;
    job.expect_cause = CA_ECC_ERROR;
    job.skip_pins = 1;
    lines = job_lines(job);
    line = urand(TB_RING_LINES + 2, lines - 2);
    clear_counters();
    flip = plan_double(c, line, urand(0, 1));
    sgi_report::info(name, $sformatf(
                     "channel %0d, %0d program lines, planned %s", c, lines, flip.describe()));
    require(flip.uncorrectable(), "two flips make an uncorrectable codeword");

    env.start_job(job);
    env.wait_job(job, 400000);
    env.check_job(job);
    require(job.dispatched, "job dispatched before the line was read");
    require_read(flips);
    if (flip.read_cycle >= 0) begin
      require(flip.read_cycle > job.dispatch_cycle, "line read in RUN");
      check_read_to_wrstn(job, flip);
      check_abort_pins(job, flip);
    end
    check_stimulus_before(job, line);
    check_counters(flips, "double");
    env.coverage.sample_ecc(ECC_ERROR_RUN);

    // The next job of the channel runs clean
    drop_plans();
    next = new_job(
        "after_double",
        c,
        short_scan(
            c, RES_CORE_MODE, "after_double"
        ),
        40'h33_0000_0000,
        RES_CORE_MODE
    );
    next.cause_en = ALL_CAUSES;
    env.start_job(next);
    env.wait_job(next, 100000);
    env.check_job(next);
    require(next.dispatched, "job after the uncorrectable line dispatched");
    env.read(A_ECC_ERR_COUNT, data);
    sgi_report::check(data == 1, name, $sformatf("ECC_ERR_COUNT %0d after the clean job", data));
  endtask

  // CRC job with a pass line planned
  function sgi_job crc_job(string job_name, int c, bit [39:0] base);
    int         mode = urand(0, 2);
    sgi_gen_cfg cfg = random_cfg(mode);
    sgi_program prog;
    sgi_job     job;
    cfg.num_patterns = 2;
    cfg.divide = urand(2, 4);
    cfg.atspeed_pct = 0;
    cfg.wbr_access = 0;
    prog = scan_program(c, cfg, job_name);
    prog.base_offset = 4 * urand(0, 3);
    prog.pack();
    job = new_job(job_name, c, prog, base, mode);
    job.set_crc();
    job.cause_en = ALL_CAUSES;
    return job;
  endfunction

  // Errors in lines of the CRC pass
  task automatic test_crc();
    int          c = urand(0, NCH - 1);
    sgi_job      job;
    sgi_ecc_flip flip;
    int          line;
    clear_counters();

    // Single-bit: corrected in the pass, the run reads the line again from memory
    job = crc_job("crc_single", c, 40'h34_0000_0000);
    line = urand(0, (job_lines(job) < TB_RING_LINES ? job_lines(job) : TB_RING_LINES) - 1);
    flip = plan_single(c, line, urand(0, 1), urand(0, 1));
    job.expect_corrected = 1;
    sgi_report::info(name, {"single-bit error in the pass: ", flip.describe()});
    env.start_job(job);
    env.wait_job(job, 200000);
    env.check_job(job);
    require(job.dispatched, "job with a corrected pass line dispatched");
    require_read(flips);
    if (flip.read_cycle >= 0) begin
      require(flip.read_cycle < quiesce_rise(c, job.start_cycle), "line read in the pass");
    end
    check_counters(flips, "crc_single");
    env.coverage.sample_ecc(ECC_CORRECTED_VERIFY);

    // Double-bit: VERIFY ends with ECC_ERROR, not CRC_ERROR, and the core is untouched
    drop_plans();
    clear_counters();
    job = crc_job("crc_double", c, 40'h35_0000_0000);
    line = urand(0, (job_lines(job) < TB_RING_LINES ? job_lines(job) : TB_RING_LINES) - 1);
    flip = plan_double(c, line, urand(0, 1));
    job.expect_cause = CA_ECC_ERROR;
    job.pass_result = 0;
    sgi_report::info(name, {"double-bit error in the pass: ", flip.describe()});
    env.start_job(job);
    env.wait_job(job, 200000);
    env.check_job(job);
    require(!job.dispatched, "job ended in VERIFY");
    require(job.post_cycle >= 0, "posting cycle of the VERIFY exit found from irq_o");
    sgi_report::check(job.cause() == CA_ECC_ERROR && !job.cause_reg[CA_CRC_ERROR], name, $sformatf(
                      "pass with an uncorrectable line: STATUS.CAUSE %s, CAUSE %h",
                      cause_name(
                          job.cause()
                      ),
                      job.cause_reg
                      ));
    require_read(flips);
    if (flip.read_cycle >= 0 && job.post_cycle >= 0) begin
      sgi_report::check(job.post_cycle == flip.read_cycle + 3, name, $sformatf(
                        "ECC_ERROR of the pass posted in cycle %0d, the line was read in %0d",
                        job.post_cycle,
                        flip.read_cycle
                        ));
    end
    check_counters(flips, "crc_double");
    env.coverage.sample_ecc(ECC_ERROR_VERIFY);
  endtask

  // ECC_EVENT read back to back while jobs run
  bit            watch_stop;
  longint        event_cycles[$];
  bit     [31:0] event_values[$];

  task automatic watch_events();
    while (!watch_stop) begin
      bit     [31:0] value;
      longint        last;
      env.read_at(A_ECC_EVENT, value, last);
      event_cycles.push_back(last - 1);
      event_values.push_back(value);
    end
  endtask

  // Start jobs with back-to-back CTRL writes, read ECC_EVENT until they end, then check them
  task automatic run_together(sgi_job jobs[$]);
    foreach (jobs[k]) begin
      env.setup_job(jobs[k]);
      env.clear_cause(jobs[k].channel);
      env.arm_job(jobs[k]);
    end
    foreach (jobs[k]) begin
      longint last;
      env.write(chan_addr(jobs[k].channel, R_CTRL), CTRL_START, 0, last);
      jobs[k].start_cycle = last;
      jobs[k].wait_cycle  = last + 1;
    end
    watch_stop = 0;
    event_cycles.delete();
    event_values.delete();
    fork
      watch_events();
    join_none
    foreach (jobs[k]) env.wait_job(jobs[k], 200000);
    watch_stop = 1;
    env.wait_cycles(8);
    foreach (jobs[k]) env.check_job(jobs[k]);
  endtask

  // Each ECC_EVENT read against the latest line of those taken two cycles or more before the
  // first cycle of its access phase. A line read in cycle g is taken in g + 2.
  function void check_event_reads(sgi_ecc_flip history[$], output int tie_reads);
    int mismatches = 0;
    tie_reads = 0;
    foreach (event_cycles[i]) begin
      sgi_ecc_flip        seen_by_read[$];
      sgi_ecc_flip        best;
      int                 same_cycle;
      bit          [31:0] expected;
      foreach (history[k]) begin
        if (history[k].read_cycle >= 0 && history[k].read_cycle + 4 <= event_cycles[i])
          seen_by_read.push_back(history[k]);
      end
      best = latest(seen_by_read, same_cycle);
      expected = best == null ? 0 : best.event_value();
      if (best != null && same_cycle > 1) tie_reads++;
      sgi_report::checks++;
      if (event_values[i] != expected && mismatches++ < 5) begin
        sgi_report::fail(name, $sformatf(
                         "ECC_EVENT %h read in cycle %0d, expected %h%s",
                         event_values[i],
                         event_cycles[i],
                         expected,
                         best == null ? "" : $sformatf(
                             " from %s read in cycle %0d (%0d lines read in that cycle)",
                             best.describe(),
                             best.read_cycle,
                             same_cycle
                         )
                         ));
      end
    end
  endfunction

  // Errors in lines that several channels read in the same cycles
  task automatic test_banks();
    sgi_job      jobs      [$];
    sgi_ecc_flip taken     [$];
    int          channels  [$];
    int          most;
    int          cutoff;
    sgi_ecc_flip bad;
    sgi_ecc_flip history   [$];
    int          tie_reads;
    int          all_reads;
    env.mem.lat_min = 40;
    env.mem.lat_max = 60;
    for (int c = 0; c < NCH; c++) channels.push_back(c);
    channels.shuffle();
    if (channels.size() > 4) channels = channels[0:3];

    // Every line of four jobs corrected
    sgi_report::info(name, "single-bit errors in every line of four jobs");
    clear_counters();
    foreach (channels[k]) begin
      int c = channels[k];
      sgi_job job = new_job(
          $sformatf(
              "banks%0d", k
          ),
          c,
          short_scan(
              c, RES_CORE_MODE, "banks", 3
          ),
          40'h36_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.cause_en = ALL_CAUSES;
      job.expect_corrected = 1;
      for (int line = 0; line < job_lines(job); line++) begin
        void'(plan_single(c, line, urand(0, 1), urand(0, 1)));
      end
      jobs.push_back(job);
    end
    run_together(jobs);
    require_read(flips);
    foreach (flips[i]) history.push_back(flips[i]);
    check_event_reads(history, tie_reads);
    all_reads = event_cycles.size();
    most = most_in_one_cycle(flips);
    require(most >= 2, "two or more flipped lines read in one cycle");
    if (most >= 2) env.coverage.sample_ecc(ECC_SEVERAL);
    check_counters(flips, "every line");
    result($sformatf("%0d corrected lines, at most %0d read in one cycle", flips.size(), most));

    // An uncorrectable line among corrected ones
    sgi_report::info(name, "a double-bit error among single-bit errors");
    drop_plans();
    jobs.delete();
    clear_counters();
    foreach (channels[k]) begin
      int c = channels[k];
      sgi_job job = new_job(
          $sformatf(
              "mixed%0d", k
          ),
          c,
          short_scan(
              c, RES_CORE_MODE, "mixed", 3
          ),
          40'h37_0000_0000 + 40'(k) * 40'h10_0000,
          RES_CORE_MODE
      );
      job.cause_en = ALL_CAUSES;
      if (k == 0) begin
        int line = urand(1, job_lines(job) - 1);
        bad = plan_double(c, line, urand(0, 1));
        job.expect_cause = CA_ECC_ERROR;
        job.skip_pins = 1;
      end else begin
        job.expect_corrected = 1;
        for (int line = 0; line < job_lines(job); line++) begin
          void'(plan_single(c, line, urand(0, 1), urand(0, 1)));
        end
      end
      jobs.push_back(job);
    end
    run_together(jobs);
    require_read(flips);
    foreach (flips[i]) if (flips[i].read_cycle >= 0) taken.push_back(flips[i]);
    foreach (taken[i]) history.push_back(taken[i]);
    begin
      int more_ties;
      check_event_reads(history, more_ties);
      tie_reads += more_ties;
    end
    require(event_cycles.size() > 100 && all_reads > 100, "ECC_EVENT read while the jobs ran");
    result($sformatf(
           "%0d ECC_EVENT reads checked, %0d of them with several lines in the latest cycle",
           event_cycles.size() + all_reads,
           tie_reads
           ));
    cutoff = 0;
    foreach (taken[i]) if (taken[i] != bad && taken[i].read_cycle == bad.read_cycle) cutoff++;
    if (cutoff > 0) env.coverage.sample_ecc(ECC_SEVERAL);
    check_counters(taken, "mixed");
    result($sformatf("uncorrectable line read with %0d corrected lines in its cycle", cutoff));
  endtask

  // ECC_INJECT value for one or two positions
  function bit [31:0] inject_value(int c, int codeword, int p0, int p1 = -1);
    bit [31:0] value = 32'h8000_0000 | 32'(c) | (32'(codeword) << 4) | (32'(p0) << 8);
    if (p1 >= 0) value |= (32'd1 << 5) | (32'(p1) << 16);
    return value;
  endfunction

  // Ring line of the first write into a channel's ring. Bursts can return out of order, so
  // this is not always ring line 0.
  int first_line_written;

  task automatic watch_first_write(int c);
    int unsigned counts[int];
    first_line_written = -1;
    for (int line = 0; line < TB_RING_LINES; line++) begin
      counts[line] =
          ram_port.write_count(sgi_ring_map::bank_of(line), 0, sgi_ring_map::row_of(c, line));
    end
    while (first_line_written < 0) begin
      @(negedge env.apb_vif.clk);
      for (int line = 0; line < TB_RING_LINES && first_line_written < 0; line++) begin
        if (ram_port.write_count(
                sgi_ring_map::bank_of(line), 0, sgi_ring_map::row_of(c, line)
            ) != counts[line])
          first_line_written = line;
      end
    end
  endtask

  // Expected event of an injection into the first line written for a job
  function sgi_ecc_flip injected(int c, int codeword, int positions[$]);
    sgi_ecc_flip flip = new(
        c, first_line_written < 0 ? 0 : first_line_written, codeword, positions
    );
    require(first_line_written >= 0, "first ring write of the job seen");
    if (first_line_written != 0)
      result($sformatf("injection taken by ring line %0d", first_line_written));
    return flip;
  endfunction

  task automatic expect_disarmed(string what);
    bit [31:0] data;
    env.read(A_ECC_INJECT, data);
    sgi_report::check(!data[31], name, $sformatf("%s: ECC_INJECT %h, ARMED still set", what, data));
  endtask

  // Injections: one position, two positions, a cancelled one and one in a CRC pass
  task automatic test_inject();
    int                 c = urand(0, NCH - 1);
    sgi_job             job;
    sgi_ecc_flip        flip;
    sgi_ecc_flip        events                 [$];
    int                 p0 = urand(0, 71);
    int                 codeword = urand(0, 1);
    bit          [31:0] data;

    // One position: corrected, counted, the job passes, ARMED clears
    sgi_report::info(name, $sformatf("one position: codeword %0d position %0d", codeword, p0));
    clear_counters();
    env.wr(A_ECC_INJECT, inject_value(c, codeword, p0));
    env.expect_reg(A_ECC_INJECT, inject_value(c, codeword, p0), "ECC_INJECT armed");
    job = new_job("inject_one", c, short_scan(c, RES_CORE_MODE, "inject_one"), 40'h38_0000_0000,
                  RES_CORE_MODE);
    job.cause_en = ALL_CAUSES;
    job.expect_corrected = 1;
    fork
      watch_first_write(c);
    join_none
    env.start_job(job);
    env.wait_job(job, 100000);
    env.check_job(job);
    expect_disarmed("one position");
    flip = injected(c, codeword, '{p0});
    flip.read_cycle = 0;
    events = '{flip};
    check_counters(events, "inject_one");
    env.coverage.sample_ecc(ECC_INJECT_ONE);

    // Positions 5 and 36 of codeword 1: uncorrectable, the job aborts in PREP
    sgi_report::info(name, "two positions: codeword 1 positions 5 and 36");
    clear_counters();
    env.wr(A_ECC_INJECT, inject_value(c, 1, 5, 36));
    job = new_job("inject_two", c, short_scan(c, RES_CORE_MODE, "inject_two"), 40'h39_0000_0000,
                  RES_CORE_MODE);
    job.cause_en = ALL_CAUSES;
    job.expect_cause = CA_ECC_ERROR;
    fork
      watch_first_write(c);
    join_none
    env.start_job(job);
    env.wait_job(job, 100000);
    env.check_job(job);
    require(!job.dispatched, "job with an uncorrectable first line not dispatched");
    expect_disarmed("two positions");
    flip = injected(c, 1, '{5, 36});
    flip.read_cycle = 0;
    events = '{flip};
    check_counters(events, "inject_two");
    env.coverage.sample_ecc(ECC_INJECT_TWO);

    // Two random positions of a random codeword, one of them a check bit
    begin
      int q0 = urand(0, 63);
      int q1 = urand(64, 71);
      codeword = urand(0, 1);
      sgi_report::info(name, $sformatf(
                       "two positions: codeword %0d positions %0d and %0d", codeword, q0, q1));
      clear_counters();
      env.wr(A_ECC_INJECT, inject_value(c, codeword, q1, q0));
      job = new_job(
          "inject_check",
          c,
          short_scan(
              c, RES_CORE_MODE, "inject_check"
          ),
          40'h3A_0000_0000,
          RES_CORE_MODE
      );
      job.cause_en = ALL_CAUSES;
      job.expect_cause = CA_ECC_ERROR;
      fork
        watch_first_write(c);
      join_none
      env.start_job(job);
      env.wait_job(job, 100000);
      env.check_job(job);
      expect_disarmed("two positions with a check bit");
      flip = injected(c, codeword, '{q1, q0});
      flip.read_cycle = 0;
      events = '{flip};
      check_counters(events, "inject_check");
    end

    // Cancelled: nothing is flipped
    sgi_report::info(name, "cancelled injection");
    clear_counters();
    env.wr(A_ECC_INJECT, inject_value(c, 0, 3));
    env.wr(A_ECC_INJECT, inject_value(c, 0, 3) & 32'h7FFF_FFFF);
    job = new_job(
        "inject_cancelled",
        c,
        short_scan(
            c, RES_CORE_MODE, "inject_cancelled"
        ),
        40'h3B_0000_0000,
        RES_CORE_MODE
    );
    job.cause_en = ALL_CAUSES;
    env.start_job(job);
    env.wait_job(job, 100000);
    env.check_job(job);
    env.read(A_ECC_CORR_COUNT, data);
    sgi_report::check(data == 0, name, $sformatf(
                      "ECC_CORR_COUNT %0d after a cancelled injection", data));

    // Another channel's injection leaves this job alone and stays armed
    if (NCH > 1) begin
      int other = (c + 1) % NCH;
      sgi_report::info(name, $sformatf("injection armed for channel %0d", other));
      env.wr(A_ECC_INJECT, inject_value(other, 0, 7));
      job = new_job(
          "inject_other",
          c,
          short_scan(
              c, RES_CORE_MODE, "inject_other"
          ),
          40'h3C_0000_0000,
          RES_CORE_MODE
      );
      job.cause_en = ALL_CAUSES;
      env.start_job(job);
      env.wait_job(job, 100000);
      env.check_job(job);
      env.expect_reg(A_ECC_INJECT, inject_value(other, 0, 7),
                     "ECC_INJECT armed for another channel");
      env.wr(A_ECC_INJECT, 0);
    end

    // In a CRC pass: corrected there, and the job passes with ECC_CORRECTED
    sgi_report::info(name, "one position in a CRC pass");
    clear_counters();
    p0 = urand(0, 71);
    env.wr(A_ECC_INJECT, inject_value(c, 0, p0));
    job = crc_job("inject_pass", c, 40'h3D_0000_0000);
    job.expect_corrected = 1;
    fork
      watch_first_write(c);
    join_none
    env.start_job(job);
    env.wait_job(job, 200000);
    env.check_job(job);
    require(job.dispatched, "job with an injected pass line dispatched");
    expect_disarmed("CRC pass");
    flip = injected(c, 0, '{p0});
    flip.read_cycle = 0;
    events = '{flip};
    check_counters(events, "inject_pass");
  endtask

  // One-line first burst at a 4 KB split and a one-line last burst
  function sgi_job split_job(string job_name, int c, bit [39:0] page);
    sgi_program prog = short_scan(c, RES_CORE_MODE, job_name, 2);
    sgi_job     job;
    int         lines;
    prog.base_offset = 4;
    prog.pack();
    job   = new_job(job_name, c, prog, page + 40'h0FF0, RES_CORE_MODE);
    lines = 2;
    while (16 * (lines - 1) < job.prog_len || (lines - 2) % sgi_pkg::MAX_BURST_BEATS != 0) lines++;
    job.prog_len = 16 * (lines - 1);
    job.cause_en = ALL_CAUSES;
    return job;
  endfunction

  // Bursts of a job: the first and last are one line long
  function void check_split_bursts(sgi_job job);
    bit [39:0] last_byte = job.base + 40'(job.prog_len) - 1;
    tb_ar_t    bursts[$];
    foreach (env.mem.ar_log[i]) begin
      tb_ar_t ar = env.mem.ar_log[i];
      if (ar.cycle < job.start_cycle || ar.addr > last_byte || ar.addr + 40'(16 * (ar.len + 1)) <=
          job.base)
        continue;
      bursts.push_back(ar);
    end
    require(bursts.size() >= 3, $sformatf("%s: three bursts or more", job.name));
    if (bursts.size() < 3) return;
    require(bursts[0].len == 0 && bursts[0].addr[11:0] == 12'hFF0, $sformatf(
            "%s: one-line first burst below the 4 KB boundary", job.name));
    require(bursts[$].len == 0 && bursts[$].addr[39:4] == last_byte[39:4], $sformatf(
            "%s: one-line last burst", job.name));
  endfunction

  task automatic expect_no_events(string what);
    bit [31:0] corrected;
    bit [31:0] uncorrectable;
    bit [31:0] last_event;
    read_counters(corrected, uncorrectable, last_event);
    sgi_report::check(corrected == 0 && uncorrectable == 0 && last_event == 0, name, $sformatf(
                      "%s: ECC_CORR_COUNT %0d, ECC_ERR_COUNT %0d, ECC_EVENT %h, expected none",
                      what,
                      corrected,
                      uncorrectable,
                      last_event
                      ));
  endtask

  // Ring rows of one channel from a job's start: every read must come two cycles or more after
  // the latest write of its row in the same job
  bit ring_stop;
  int ring_reads;
  int ring_faults;
  int ring_margin;

  task automatic watch_ring(int c, string job_name);
    int unsigned writes    [int];
    int unsigned reads     [int];
    longint      written_at[int];
    ring_stop   = 0;
    ring_reads  = 0;
    ring_faults = 0;
    ring_margin = -1;
    for (int line = 0; line < TB_RING_LINES; line++) begin
      int bank = sgi_ring_map::bank_of(line);
      int row = sgi_ring_map::row_of(c, line);
      writes[line] = ram_port.write_count(bank, 0, row);
      reads[line] = ram_port.read_count(bank, 0, row);
      written_at[line] = -1;
    end
    while (!ring_stop) begin
      @(negedge env.apb_vif.clk);
      for (int line = 0; line < TB_RING_LINES; line++) begin
        int          bank = sgi_ring_map::bank_of(line);
        int          row = sgi_ring_map::row_of(c, line);
        int unsigned write_now = ram_port.write_count(bank, 0, row);
        int unsigned read_now = ram_port.read_count(bank, 0, row);
        longint      cycle = now_cycle() - 1;
        if (write_now != writes[line]) begin
          writes[line] = write_now;
          written_at[line] = cycle;
        end
        if (read_now == reads[line]) continue;
        reads[line] = read_now;
        ring_reads++;
        if (written_at[line] < 0 || cycle < written_at[line] + 2) begin
          if (ring_faults++ < 5) begin
            sgi_report::fail(name, $sformatf(
                             "%s: ring line %0d (bank %0d row %0d) read in cycle %0d, %s",
                             job_name,
                             line,
                             bank,
                             row,
                             cycle,
                             written_at[line] < 0 ? "not written in this job" : $sformatf(
                                 "written in cycle %0d", written_at[line]
                             )
                             ));
          end
        end else if (ring_margin < 0 || cycle - written_at[line] < ring_margin) begin
          ring_margin = int'(cycle - written_at[line]);
        end
      end
    end
  endtask

  // A job with the ring watched from before its start to its posting
  task automatic run_watched(sgi_job job);
    fork
      watch_ring(job.channel, job.name);
    join_none
    env.start_job(job);
    env.wait_job(job, 100000);
    ring_stop = 1;
    env.wait_cycles(2);
    env.check_job(job);
    check_split_bursts(job);
    // Every line up to END must be read; lines behind it up to PROG_LEN may not be
    sgi_report::checks++;
    require(ring_reads >= (job.prog.base_offset + job.prog.length_bytes() + 15) / 16,
            $sformatf("%s: ring reads watched", job.name));
    result(
        $sformatf(
        "%s: %0d ring reads, shortest write to read %0d cycles", job.name, ring_reads, ring_margin
        ));
  endtask

  // The commit rule: no line is read before its beat is in the RAM, after power-up and after
  // an earlier job left other valid lines in the same rows
  task automatic test_dr20();
    int     c = urand(0, NCH - 1);
    sgi_job job;
    sgi_job filler;
    env.mem.lat_min = 20;
    env.mem.lat_max = 400;

    // After power-up
    job = split_job("split_first", c, 40'h40_0000_1000 + 40'(c) * 40'h10_0000);
    sgi_report::info(name, $sformatf("channel %0d, base %h, PROG_LEN %0d", c, job.base, job.prog_len
                     ));
    run_watched(job);
    expect_no_events("after power-up");

    // A longer job fills every row of the ring with other lines
    filler = new_job(
        "filler",
        c,
        program_of_lines(
            c, RES_CORE_MODE, "filler", TB_RING_LINES + 4
        ),
        40'h41_0000_0000,
        RES_CORE_MODE
    );
    filler.cause_en = ALL_CAUSES;
    env.start_job(filler);
    env.wait_job(filler, 200000);
    env.check_job(filler);

    // The same split again, with slow and fast reads
    env.mem.lat_min = 150;
    env.mem.lat_max = 150;
    job = split_job("split_again", c, 40'h42_0000_1000);
    run_watched(job);
    env.mem.lat_min = 4;
    env.mem.lat_max = 8;
    job = split_job("split_fast", c, 40'h43_0000_1000);
    run_watched(job);
    expect_no_events("after the earlier job");
    require(env.jobs_checked == 4, "four jobs checked");
  endtask

  // First beat of a job's first line on the R channel after its START, and the beats of the same
  // burst that follow it back to back
  function longint first_beat(sgi_job job, output int run);
    bit [35:0] line = job.base[39:4];
    longint    cycle = -1;
    int        burst = -1;
    run = 0;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t beat = env.mem.r_log[i];
      if (cycle < 0) begin
        if (beat.cycle > job.start_cycle && beat.line == line) begin
          cycle = beat.cycle;
          burst = beat.burst;
          run   = 1;
        end
      end else if (beat.burst == burst && beat.cycle == cycle + longint'(run)) begin
        run++;
      end
    end
    return cycle;
  endfunction

  // ECC_INJECT written again 1, 2 and 3 cycles after the first beat of a pass, which takes the
  // pending injection, once with the channel's beats back to back and once with no beat of the
  // channel for REWRITE_GAP cycles after the first. A probe pass gives the cycle of the first beat
  // after the START write. The new arming is expected on the first beat of the channel on the bus
  // from the cycle in which its write completes.
  localparam int REWRITE_GAP = 40;

  task automatic test_inject_rewrite();
    int                 c = urand(0, NCH - 1);
    sgi_job             probe;
    longint             issue_lead;
    longint             offset;
    longint             last;
    longint             beat;
    int                 run;
    int                 cases;
    env.mem.lat_min = 100;
    env.mem.lat_max = 100;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.mem.interleave_pct = 0;

    // Cycles from the call of a write to its last access cycle
    begin
      longint called = now_cycle();
      env.write(A_ECC_CORR_COUNT, 0, 0, last);
      issue_lead = last - called;
    end

    // Probe: the first beat of the pass, counted from the START write
    probe = crc_job("rewrite_probe", c, 40'h46_0000_0000);
    env.start_job(probe);
    env.wait_job(probe, 200000);
    env.check_job(probe);
    beat = first_beat(probe, run);
    require(beat >= 0 && run >= 4, "probe: four beats of the first burst back to back");
    if (beat < 0 || run < 4) return;
    offset = beat - probe.start_cycle;
    sgi_report::info(name, $sformatf("channel %0d: first beat %0d cycles after the START write",
                     c, offset));

    // Sweep the rewrite over b + 1 to b + 3, with and without the channel's next beats
    for (int delay = 1; delay <= 3; delay++) begin
      for (int gap = 0; gap <= 1; gap++) begin
        rewrite_case(c, probe, offset, issue_lead, delay, gap ? REWRITE_GAP : 0);
        cases++;
      end
    end
    result($sformatf("%0d rewrite cases on channel %0d", cases, c));
  endtask

  // Program line of the first beat of a job's channel on the bus in cycle from or later
  function longint beat_from(sgi_job job, longint from, output int line);
    bit [35:0] first = job.base[39:4];
    line = -1;
    foreach (env.mem.r_log[i]) begin
      tb_rbeat_t rbeat = env.mem.r_log[i];
      if (rbeat.cycle >= from && rbeat.line >= first && rbeat.line < first + 36'((job.prog_len + 3) / 4 + 1)) begin
        line = int'(rbeat.line - first);
        return rbeat.cycle;
      end
    end
    return -1;
  endfunction

  // One pass with an injection pending, and ECC_INJECT written again delay cycles after the
  // first beat. With gap, the bus has no beat in the gap cycles after the first beat.
  task automatic rewrite_case(int c, sgi_job probe, longint offset, longint issue_lead, int delay,
                              int gap);
    sgi_job             job;
    sgi_ecc_flip        flip;
    longint             last;
    longint             planned;
    longint             target;
    longint             beat;
    longint             taker;
    longint             read_cycle;
    int                 run;
    int                 line;
    int                 p0 = urand(0, 71);
    int                 p1 = urand(0, 71);
    int                 codeword = urand(0, 1);
    int                 expected;
    bit          [31:0] value;
    bit          [31:0] data;
    bit          [31:0] corrected;
    bit          [31:0] uncorrectable;
    bit          [31:0] last_event;
    string              what = $sformatf("rewrite in b + %0d, %0d-cycle gap", delay, gap);

    // Start the pass with the first injection pending
    clear_counters();
    env.wr(A_ECC_INJECT, inject_value(c, 0, p0));
    job = new_job($sformatf("rewrite_%0d_%0d", delay, gap), c, probe.prog, probe.base, probe.mode);
    job.prog_len = probe.prog_len;
    job.set_crc();
    job.cause_en = ALL_CAUSES;
    job.expect_corrected = 1;
    env.setup_job(job);
    env.clear_cause(c);
    env.arm_job(job);
    env.write(chan_addr(c, R_CTRL), CTRL_START, 0, last);
    job.start_cycle = last;
    job.wait_cycle = last + 1;
    planned = last + offset;
    if (gap != 0) begin
      env.mem.rd_stall_first = planned + 1;
      env.mem.rd_stall_last  = planned + gap;
    end

    // Write the second injection so that it completes in cycle b + delay
    target = planned + delay;
    value  = inject_value(c, codeword, p1);
    env.wait_until_cycle(target - issue_lead);
    env.write(A_ECC_INJECT, value, 0, last);
    require(last == target, {what, ": second ECC_INJECT write in the planned cycle"});

    // In the gap the new arming is pending, and ECC_INJECT reads it back armed
    if (gap != 0) begin
      env.read_at(A_ECC_INJECT, data, read_cycle);
      require(read_cycle < planned + gap, {what, ": ECC_INJECT read inside the gap"});
      sgi_report::check(data == value, name, $sformatf(
                        "%s: ECC_INJECT reads %h in the gap, expected %h", what, data, value));
    end
    env.wait_job(job, 200000);
    env.check_job(job);
    env.mem.rd_stall_first = -1;
    env.mem.rd_stall_last  = -1;
    beat = first_beat(job, run);
    require(beat == planned, {what, ": first beat in the cycle of the probe"});
    if (gap == 0) require(run > delay, {what, ": beats back to back after the first"});
    else require(run == 1, {what, ": no beat in the gap"});

    // The first beat takes the first injection, and the first beat from the completing cycle on
    // takes the second
    taker    = beat_from(job, target, line);
    expected = (taker >= 0) ? 2 : 1;
    sgi_report::info(name, $sformatf(
                     "%s: first beat in cycle %0d, write in cycle %0d, next beat in cycle %0d (line %0d)",
                     what, beat, target, taker, line));
    read_counters(corrected, uncorrectable, last_event);
    sgi_report::check(corrected == expected && uncorrectable == 0, name, $sformatf(
                      "%s: ECC_CORR_COUNT %0d and ECC_ERR_COUNT %0d, expected %0d and 0", what,
                      corrected, uncorrectable, expected));
    if (taker >= 0) begin
      int positions[$];
      positions.push_back(p1);
      flip = new(c, line, codeword, positions);
      sgi_report::check(last_event == flip.event_value(), name, $sformatf(
                        "%s: ECC_EVENT %h, expected %h for %s", what, last_event,
                        flip.event_value(), flip.describe()));
      expect_disarmed(what);
    end else begin
      env.expect_reg(A_ECC_INJECT, value, {what, ": ECC_INJECT with no beat to take it"});
      env.wr(A_ECC_INJECT, value & 32'h7FFF_FFFF);
    end
  endtask

  // A new uncorrectable pair for the same line. Its ECC_EVENT value differs from the one before
  // the run, so a line that was not counted cannot pass for one that was.
  function sgi_ecc_flip plan_double_new_event(int c, int line, int half, bit [31:0] event_before);
    forever begin
      int          first = urand(0, 71);
      int          second = urand(0, 70);
      int          positions             [$];
      sgi_ecc_flip candidate;
      if (second >= first) second++;
      positions = '{first, second};
      candidate = new(c, line, half, positions);
      if (candidate.uncorrectable() && candidate.event_value() != event_before) begin
        return plan(c, line, half, positions);
      end
    end
  endfunction

  // An ABORT write meets an uncorrectable line read in cycle g. The line returns in g + 2 and is
  // taken only if that comes before the channel's exit, which is the abort cycle in VERIFY and
  // the cycle after it in RUN. A taken line raises ECC_ERROR in g + 3, and HOST_ABORT stays the
  // cause when its own abort cycle is no later, by coming first or by its lower code.
  function void check_meet(sgi_job job, sgi_ecc_flip flip, bit in_run, int counted,
                           bit [31:0] event_before, bit [31:0] event_after);
    longint g = flip.read_cycle;
    longint abort_cycle = job.abort_cycle;
    longint exit_cycle = in_run ? abort_cycle + 1 : abort_cycle;
    bit taken = g >= 0 && g + 2 < exit_cycle;
    int exp_cause = taken && g + 3 < abort_cycle ? CA_ECC_ERROR : CA_HOST_ABORT;
    string where = g >= 0 ? $sformatf(
        "%s: ABORT with abort cycle %0d, line read in g = %0d (g + %0d)",
        job.name,
        abort_cycle,
        g,
        abort_cycle - g
    ) : $sformatf(
        "%s: ABORT with abort cycle %0d, line not read", job.name, abort_cycle
    );

    sgi_report::check(counted == int'(taken), name, $sformatf(
                      "%s: ECC_ERR_COUNT grew by %0d, expected %0d (line %s)",
                      where,
                      counted,
                      taken,
                      taken ? "taken in g + 2" : "dropped"
                      ));
    sgi_report::check(job.outcome() == OC_ABORTED && job.cause() == exp_cause, name, $sformatf(
                      "%s: OUTCOME %s with STATUS.CAUSE %s, expected ABORTED with %s",
                      where,
                      outcome_name(
                          job.outcome()
                      ),
                      cause_name(
                          job.cause()
                      ),
                      cause_name(
                          exp_cause
                      )
                      ));
    sgi_report::check(
        job.cause_reg[CA_HOST_ABORT] == (exp_cause == CA_HOST_ABORT) &&
        job.cause_reg[CA_ECC_ERROR] == (exp_cause == CA_ECC_ERROR),
        name, $sformatf(
        "%s: CAUSE %h, expected %s set and %s clear",
        where,
        job.cause_reg,
        cause_name(
            exp_cause
        ),
        cause_name(
            exp_cause == CA_HOST_ABORT ? CA_ECC_ERROR : CA_HOST_ABORT
        )
        ));
    sgi_report::check(event_after == (taken ? flip.event_value() : event_before), name, $sformatf(
                      "%s: ECC_EVENT %h, expected %h (%s)",
                      where,
                      event_after,
                      taken ? flip.event_value() : event_before,
                      taken ? "the line" : "unchanged"
                      ));
  endfunction

  // First abort cycle from g to g + 3 that no run of a sweep has reached, or -1
  function int first_unreached(bit counted_at[int]);
    for (int distance = 0; distance <= 3; distance++) begin
      if (!counted_at.exists(distance)) return distance;
    end
    return -1;
  endfunction

  // Abort cycles reached in a sweep, relative to g, and whether the line was counted
  function string meet_summary(bit counted_at[int]);
    string text = "";
    int    lowest = 0;
    int    highest = 0;
    foreach (counted_at[distance]) begin
      if (distance < lowest) lowest = distance;
      if (distance > highest) highest = distance;
    end

    // List in cycle order. The coverage build's simulator walked this array's keys out of order.
    for (int distance = lowest; distance <= highest; distance++) begin
      if (!counted_at.exists(distance)) continue;
      text = {
        text,
        text == "" ? "" : ", ",
        $sformatf(
            "g %s %0d %s",
            distance < 0 ? "-" : "+",
            distance < 0 ? -distance : distance,
            counted_at[distance] ? "counted" : "dropped"
        )
      };
    end
    return text;
  endfunction

  // An uncorrectable line in VERIFY meets a host ABORT: the ABORT write is swept across the
  // abort cycle of the line, which a first run measures, from g to g + 6
  task automatic test_abort_meet();
    int                 c = urand(0, NCH - 1);
    sgi_job             job;
    sgi_job             probe;
    sgi_ecc_flip        flip;
    int                 line;
    longint             read_offset;
    longint             issue_lead;
    bit          [31:0] errors_before;
    bit          [31:0] errors_after;
    bit          [31:0] event_before;
    bit          [31:0] event_after;
    bit                 counted_at            [int];
    env.mem.lat_min = 100;
    env.mem.lat_max = 100;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.mem.interleave_pct = 0;

    // Cycles from the call of a write to its last access cycle
    begin
      longint called = now_cycle();
      longint last;
      env.write(A_ECC_CORR_COUNT, 0, 0, last);
      issue_lead = last - called;
    end

    // Probe: the read cycle of the line relative to the start
    probe = crc_job("meet_probe", c, 40'h44_0000_0000);
    line = urand(1, (job_lines(probe) < TB_RING_LINES ? job_lines(probe) : TB_RING_LINES) - 1);
    flip = plan_double(c, line, urand(0, 1));
    probe.expect_cause = CA_ECC_ERROR;
    probe.pass_result = 0;
    env.start_job(probe);
    env.wait_job(probe, 100000);
    env.check_job(probe);
    require(flip.read_cycle >= 0, "probe line read");
    if (flip.read_cycle < 0) return;
    read_offset = flip.read_cycle - probe.start_cycle;
    sgi_report::info(name, $sformatf("line %0d read %0d cycles after the start", line, read_offset
                     ));

    // Sweep the ABORT write from the line's read cycle to three cycles past its abort cycle
    for (int distance = 0; distance <= 6; distance++) begin
      longint last;
      longint target;
      int     counted;
      drop_plans();
      job = new_job($sformatf("meet%0d", distance), c, probe.prog, probe.base, probe.mode);
      job.prog_len = probe.prog_len;
      job.set_crc();
      job.cause_en = ALL_CAUSES;
      job.pass_result = 0;
      env.read(A_ECC_ERR_COUNT, errors_before);
      env.read(A_ECC_EVENT, event_before);
      flip = plan_double_new_event(c, line, flip.half, event_before);
      env.setup_job(job);
      env.clear_cause(c);
      env.arm_job(job);
      env.write(chan_addr(c, R_CTRL), CTRL_START, 0, last);
      job.start_cycle = last;
      job.wait_cycle = last + 1;
      target = last + read_offset + distance;
      env.wait_until_cycle(target - issue_lead);
      env.write(chan_addr(c, R_CTRL), CTRL_ABORT, 0, last);
      job.abort_cycle = last;
      env.agent[c].relaxed = 1;
      env.wait_job(job, 100000);
      env.read(A_ECC_ERR_COUNT, errors_after);
      env.read(A_ECC_EVENT, event_after);
      counted = int'(errors_after - errors_before);
      env.read_results(job);
      sgi_report::info(name, $sformatf(
                       "ABORT in cycle %0d, line read in %0d (abort cycle %0d): %s, line counted %0d",
                       last,
                       flip.read_cycle,
                       flip.read_cycle + 3,
                       cause_name(
                           job.cause()
                       ),
                       counted
                       ));
      require(last == target, $sformatf("%s: ABORT write in the planned cycle", job.name));
      if (distance >= 1) begin
        require(flip.read_cycle == last - distance, $sformatf(
                "%s: line read in the cycle of the probe", job.name));
      end
      check_meet(job, flip, 0, counted, event_before, event_after);
      if (flip.read_cycle >= 0) counted_at[int'(last-flip.read_cycle)] = counted != 0;
    end

    // Abort cycles g to g + 3 are where the rule changes
    for (int distance = 0; distance <= 3; distance++) begin
      require(counted_at.exists(distance), $sformatf(
              "an ABORT with its abort cycle in g + %0d", distance));
    end
    if (counted_at.exists(3)) env.coverage.sample_ecc(ECC_MEETS_ABORT);
    result($sformatf("VERIFY, abort cycle of the ABORT at %s", meet_summary(counted_at)));
  endtask

  // Every position of both halves, through every bank: line NUM_BANKS * i + b flips position i
  // of half 0 and position (i + 36) mod 72 of half 1, so each half shows its own column
  task automatic test_positions();
    int         c = urand(0, NCH - 1);
    int         banks = sgi_pkg::NUM_BANKS;
    sgi_program prog = program_of_lines(c, RES_CORE_MODE, "positions", 72 * banks + 2);
    sgi_job     job;
    sgi_job     jobs                                                                   [$];
    int         tie_reads;
    int         seen                                                                   [int];
    int         lines;
    prog.base_offset = 4 * urand(0, 3);
    prog.pack();
    job = new_job("positions", c, prog, 40'h45_0000_0000, RES_CORE_MODE);
    job.cause_en = ALL_CAUSES;
    job.expect_corrected = 1;
    lines = job_lines(job);
    require(lines >= 72 * banks, "program long enough for every position in every bank");
    sgi_report::info(
        name, $sformatf(
        "channel %0d, %0d program lines, %0d lines with a flip in each half", c, lines, 72 * banks
        ));
    clear_counters();

    // Plan one line per bank and position
    for (int i = 0; i < 72; i++) begin
      for (int b = 0; b < banks; b++) begin
        sgi_ecc_flip flip = new(c, banks * i + b, 0, '{i});
        flip.other = '{(i + 36) % 72};
        flips.push_back(flip);
        require(flip.bank == b, "line of the planned bank");
        fork
          follow_flip(flip);
        join_none
      end
    end

    jobs.push_back(job);
    run_together(jobs);
    require(job.dispatched && job.pin_cycles_checked > 100, "pins compared against the model");
    require_read(flips);
    check_event_reads(flips, tie_reads);
    check_counters(flips, "positions");

    // Lines whose own event an ECC_EVENT read showed
    foreach (event_values[k]) begin
      foreach (flips[i]) begin
        if (event_values[k] == flips[i].event_value()) seen[i] = 1;
      end
    end
    require(event_cycles.size() > 100, "ECC_EVENT read while the job ran");
    require(2 * seen.num() >= flips.size(), "half of the lines or more seen in ECC_EVENT");
    result($sformatf(
           "%0d lines corrected in both halves, %0d of them seen in ECC_EVENT by %0d reads",
           flips.size(),
           seen.num(),
           event_cycles.size()
           ));
  endtask

  // An uncorrectable line in RUN meets a host ABORT: as test_abort_meet, with the line read
  // after the dispatch, and with fixed memory latency and handshake delays
  task automatic test_run_meet();
    int c = urand(0, NCH - 1);
    sgi_program prog = program_of_lines(c, RES_CORE_MODE, "run_meet", 3 * TB_RING_LINES);
    sgi_job probe;
    sgi_job job;
    sgi_ecc_flip flip;
    sgi_ecc_flip corrected;
    int line;
    longint read_offset;
    longint issue_lead;
    bit [31:0] errors_before;
    bit [31:0] errors_after;
    bit [31:0] event_before;
    bit [31:0] event_after;
    bit counted_at[int];
    int drifted = 0;
    int runs = 0;
    env.mem.lat_min = 100;
    env.mem.lat_max = 100;
    env.mem.arready_pct = 100;
    env.mem.rgap_pct = 0;
    env.mem.interleave_pct = 0;
    env.agent[c].quiesce.rise_min = 3;
    env.agent[c].quiesce.rise_max = 3;
    env.agent[c].quiesce.fall_min = 2;
    env.agent[c].quiesce.fall_max = 2;
    env.agent[c].isolate.rise_min = 3;
    env.agent[c].isolate.rise_max = 3;
    env.agent[c].isolate.fall_min = 2;
    env.agent[c].isolate.fall_max = 2;
    env.agent[c].occ.rise_min = 3;
    env.agent[c].occ.rise_max = 3;
    env.agent[c].occ.fall_min = 2;
    env.agent[c].occ.fall_max = 2;

    // Cycles from the call of a write to its last access cycle
    begin
      longint called = now_cycle();
      longint last;
      env.write(A_ECC_CORR_COUNT, 0, 0, last);
      issue_lead = last - called;
    end

    // Probe: ECC_ERROR in RUN, the pins after it, and the read cycle of the line
    prog.pack();
    probe = new_job("run_probe", c, prog, 40'h46_0000_0000, RES_CORE_MODE);
    probe.cause_en = ALL_CAUSES;
    probe.expect_cause = CA_ECC_ERROR;
    probe.skip_pins = 1;
    line = urand(TB_RING_LINES + 2, job_lines(probe) - 2);

    // A corrected line ahead of it, so the job posts ECC_CORRECTED beside ECC_ERROR
    probe.expect_corrected = 1;
    clear_counters();
    corrected = plan_single(c, urand(0, TB_RING_LINES - 1), urand(0, 1), urand(0, 1));
    flip = plan_double(c, line, urand(0, 1));
    sgi_report::info(name, $sformatf(
                     "channel %0d, planned %s and %s", c, corrected.describe(), flip.describe()));
    env.start_job(probe);
    env.wait_job(probe, 400000);
    env.check_job(probe);
    require_read(flips);
    check_counters(flips, "probe");
    if (flip.read_cycle < 0) return;
    require(probe.dispatched && flip.read_cycle > probe.dispatch_cycle, "probe line read in RUN");
    check_read_to_wrstn(probe, flip);
    check_abort_pins(probe, flip);
    read_offset = flip.read_cycle - probe.start_cycle;
    sgi_report::info(name, $sformatf("line %0d read %0d cycles after the start", line, read_offset
                     ));

    // Sweep the ABORT write from the line's read cycle to three cycles past its abort cycle. The
    // read cycle can move by a cycle or two from run to run, so each run aims with the latest
    // one seen, and further runs aim at each abort cycle from g to g + 3 not reached yet.
    for (int run = 0; run < 7 + 24 && !(run >= 7 && first_unreached(counted_at) < 0); run++) begin
      int     distance = run < 7 ? run : first_unreached(counted_at);
      longint last;
      longint target;
      int     counted;
      drop_plans();
      job = new_job($sformatf("run_meet%0d", run), c, probe.prog, probe.base, probe.mode);
      job.prog_len = probe.prog_len;
      job.cause_en = ALL_CAUSES;
      env.read(A_ECC_ERR_COUNT, errors_before);
      env.read(A_ECC_EVENT, event_before);
      flip = plan_double_new_event(c, line, flip.half, event_before);
      env.setup_job(job);
      env.clear_cause(c);
      env.arm_job(job);
      env.write(chan_addr(c, R_CTRL), CTRL_START, 0, last);
      job.start_cycle = last;
      job.wait_cycle = last + 1;
      target = last + read_offset + distance;
      env.wait_until_cycle(target - issue_lead);
      env.write(chan_addr(c, R_CTRL), CTRL_ABORT, 0, last);
      job.abort_cycle = last;
      env.agent[c].relaxed = 1;
      env.wait_job(job, 400000);
      env.read(A_ECC_ERR_COUNT, errors_after);
      env.read(A_ECC_EVENT, event_after);
      counted = int'(errors_after - errors_before);
      env.read_results(job);
      job.post_cycle   = env.find_post_cycle(job);
      env.last_post[c] = job.post_cycle >= 0 ? job.post_cycle : now_cycle() - 1;
      sgi_report::info(name, $sformatf(
                       "ABORT in cycle %0d, line read in %0d (abort cycle %0d, %0d cycles after the START write): %s, line counted %0d",
                       last,
                       flip.read_cycle,
                       flip.read_cycle + 3,
                       flip.read_cycle - job.start_cycle,
                       cause_name(
                           job.cause()
                       ),
                       counted
                       ));
      require(last == target, $sformatf("%s: ABORT write in the planned cycle", job.name));
      if (flip.read_cycle >= 0) begin
        if (flip.read_cycle - job.start_cycle != read_offset) drifted++;
        read_offset = flip.read_cycle - job.start_cycle;
        counted_at[int'(last-flip.read_cycle)] = counted != 0;
      end
      check_meet(job, flip, 1, counted, event_before, event_after);

      // Either abort comes no later than g + 3, so the pins follow the ECC_ERROR timing
      if (flip.read_cycle >= 0) check_abort_pins(job, flip);
      runs++;
    end

    // Abort cycles g to g + 3 are where the rule changes
    for (int distance = 0; distance <= 3; distance++) begin
      require(counted_at.exists(distance), $sformatf(
              "an ABORT with its abort cycle in g + %0d in RUN", distance));
    end
    if (counted_at.exists(3)) env.coverage.sample_ecc(ECC_MEETS_ABORT);
    result($sformatf(
           "%0d runs, the read cycle moved in %0d; RUN, abort cycle of the ABORT at %s",
           runs,
           drifted,
           meet_summary(
               counted_at
           )
           ));
  endtask

  // An uncorrectable line that holds only words behind END but lies inside PROG_LEN. The channel
  // takes it ahead of the interpreter, so the job ends ABORTED with ECC_ERROR, not DONE. The
  // program is longer than the ring, so that the line is taken in RUN.
  task automatic test_behind_end();
    int          c = urand(0, NCH - 1);
    sgi_program  prog = program_of_lines(c, RES_CORE_MODE, "behind_end", TB_RING_LINES + 8);
    sgi_job      job;
    sgi_ecc_flip flip;
    int          end_line;
    prog.base_offset = 4 * urand(0, 3);
    prog.pack();
    job = new_job("behind_end", c, prog, 40'h47_0000_0000, RES_CORE_MODE);
    end_line = job_lines(job) - 1;
    job.prog_len = 16 * (end_line + 4) - prog.base_offset;
    job.cause_en = ALL_CAUSES;
    job.expect_cause = CA_ECC_ERROR;
    job.skip_pins = 1;
    clear_counters();
    flip = plan_double(c, end_line + 1, urand(0, 1));
    sgi_report::info(name, $sformatf(
                     "channel %0d, END in line %0d, PROG_LEN %0d, planned %s",
                     c,
                     end_line,
                     job.prog_len,
                     flip.describe()
                     ));

    env.start_job(job);
    env.wait_job(job, 200000);
    env.check_job(job);
    require(job.dispatched, "job dispatched");
    require_read(flips);
    if (flip.read_cycle >= 0) begin
      require(flip.read_cycle > job.dispatch_cycle, "line read in RUN");
      check_read_to_wrstn(job, flip);
      check_abort_pins(job, flip);
    end
    check_counters(flips, "behind_end");
  endtask
endclass
