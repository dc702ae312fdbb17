// Directed ring ECC tests of the fetch path

module tb_fetch_ecc_d;
  import sgi_pkg::*;

  localparam int unsigned CHANNEL = 0;
  localparam int unsigned ROWS_PER_CHANNEL = RING_LINES / NUM_BANKS;
  localparam logic [AXI_ADDR_W-1:0] PROG_BASE = 40'h00_0001_0000;
  localparam int unsigned PROG_LINES = 24;
  localparam int unsigned AR_QUEUE = 64;

  typedef logic [ECC_DATA_W-1:0][ECC_CHECK_W-1:0] columns_t;

  logic                                             clk;
  logic                                             rst_n;
  chan_cfg_t     [NUM_CHANNELS-1:0]                 chan_cfg;
  fetch_ctl_t    [NUM_CHANNELS-1:0]                 ctl;
  fetch_status_t [NUM_CHANNELS-1:0]                 status;
  logic          [NUM_CHANNELS-1:0]                 line_valid;
  logic          [NUM_CHANNELS-1:0][AXI_DATA_W-1:0] line_data;
  logic          [NUM_CHANNELS-1:0]                 line_ready;
  ecc_inject_t                                      inject;
  logic                                             inject_applied;
  ecc_event_t    [   NUM_BANKS-1:0]                 ecc_event;

  logic                                             arvalid;
  logic                                             arready;
  logic          [    AXI_ID_W-1:0]                 arid;
  logic          [  AXI_ADDR_W-1:0]                 araddr;
  logic          [             7:0]                 arlen;
  logic          [             2:0]                 arsize;
  logic          [             1:0]                 arburst;
  logic          [             3:0]                 arcache;
  logic          [             2:0]                 arprot;
  logic                                             rvalid;
  logic                                             rready;
  logic          [    AXI_ID_W-1:0]                 rid;
  logic          [  AXI_DATA_W-1:0]                 rdata;
  logic          [             1:0]                 rresp;
  logic                                             rlast;

  sgi_fetch dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .chan_cfg_i          (chan_cfg),
      .ctl_i               (ctl),
      .status_o            (status),
      .ecc_inject_i        (inject),
      .ecc_inject_applied_o(inject_applied),
      .ecc_event_o         (ecc_event),
      .line_valid_o        (line_valid),
      .line_data_o         (line_data),
      .line_ready_i        (line_ready),
      .m_axi_arvalid_o     (arvalid),
      .m_axi_arready_i     (arready),
      .m_axi_arid_o        (arid),
      .m_axi_araddr_o      (araddr),
      .m_axi_arlen_o       (arlen),
      .m_axi_arsize_o      (arsize),
      .m_axi_arburst_o     (arburst),
      .m_axi_arcache_o     (arcache),
      .m_axi_arprot_o      (arprot),
      .m_axi_rvalid_i      (rvalid),
      .m_axi_rready_o      (rready),
      .m_axi_rid_i         (rid),
      .m_axi_rdata_i       (rdata),
      .m_axi_rresp_i       (rresp),
      .m_axi_rlast_i       (rlast)
  );

  // Scoreboard of the running job
  int unsigned cycle;
  int unsigned errors;
  int unsigned lines_taken;
  int unsigned applied_count;
  int unsigned applied_cycle;
  int unsigned error_count;
  int unsigned error_cycle;
  int unsigned corrected_count;
  int unsigned event_count;
  ecc_event_t events[$];
  int unsigned event_banks[$];
  int unsigned event_cycles[$];

  // Accesses of one watched row, by the cycle in which their count rose
  int unsigned watch_bank;
  int unsigned watch_row;
  int unsigned watch_reads;
  int unsigned watch_writes;
  int unsigned read_cycle;
  int unsigned write_cycle;

  // ECC_INJECT writes
  ecc_inject_t arm_value;
  int unsigned arm_calls;
  int unsigned arm_seen;

  // Read bursts waiting for their data
  logic [AXI_ADDR_W-1:0] burst_addr[AR_QUEUE];
  logic [AXI_ID_W-1:0] burst_id[AR_QUEUE];
  int unsigned burst_beats[AR_QUEUE];
  int unsigned burst_head;
  int unsigned burst_tail;
  int unsigned beat;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Build the H matrix from its definition, apart from the package table
  function automatic columns_t reference_columns();
    columns_t    columns;
    int unsigned next = 0;
    columns = '0;
    for (int value = 1; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        columns[next] = 8'(value);
        next++;
      end
    end
    for (int i = 0; i < 8; i++) begin
      columns[56+i] = ~(8'(1 << i) | 8'(1 << ((i + 1) % 8)) | 8'(1 << ((i + 3) % 8)));
    end
    return columns;
  endfunction

  columns_t COLUMNS;

  // Memory contents: every line differs from its neighbours in both halves
  function automatic logic [AXI_DATA_W-1:0] line_word(logic [AXI_ADDR_W-1:0] addr);
    logic [31:0] a;
    a = addr[31:0];
    return {a ^ 32'hA5A5_0F0F, ~a, a * 32'h9E37_79B9, a + 32'h1234_5678};
  endfunction

  function automatic int unsigned line_bank(int unsigned line);
    return (line % RING_LINES) % NUM_BANKS;
  endfunction

  function automatic int unsigned line_row(int unsigned line);
    return ROWS_PER_CHANNEL * CHANNEL + (line % RING_LINES) / NUM_BANKS;
  endfunction

  // Reach one bank's RAMs; the hierarchical names need constant banks
  task automatic flip_data(int unsigned bank, int unsigned row, logic [AXI_DATA_W-1:0] mask);
    case (bank)
      0: dut.u_prefetch.g_bank[0].u_bank.u_ram.flip_stored(BANK_ROW_W'(row), mask);
`ifndef SGI_SMALL
      1: dut.u_prefetch.g_bank[1].u_bank.u_ram.flip_stored(BANK_ROW_W'(row), mask);
      2: dut.u_prefetch.g_bank[2].u_bank.u_ram.flip_stored(BANK_ROW_W'(row), mask);
      3: dut.u_prefetch.g_bank[3].u_bank.u_ram.flip_stored(BANK_ROW_W'(row), mask);
`endif
      default: $fatal(1, "no bank %0d", bank);
    endcase
  endtask

  task automatic flip_check(int unsigned bank, int unsigned row, logic [CHECK_RAM_W-1:0] mask);
    case (bank)
      0: dut.u_prefetch.g_bank[0].u_bank.u_check_ram.flip_stored(BANK_ROW_W'(row), mask);
`ifndef SGI_SMALL
      1: dut.u_prefetch.g_bank[1].u_bank.u_check_ram.flip_stored(BANK_ROW_W'(row), mask);
      2: dut.u_prefetch.g_bank[2].u_bank.u_check_ram.flip_stored(BANK_ROW_W'(row), mask);
      3: dut.u_prefetch.g_bank[3].u_bank.u_check_ram.flip_stored(BANK_ROW_W'(row), mask);
`endif
      default: $fatal(1, "no bank %0d", bank);
    endcase
  endtask

  task automatic flip_write(int unsigned bank, int unsigned row, logic [AXI_DATA_W-1:0] mask);
    case (bank)
      0: dut.u_prefetch.g_bank[0].u_bank.u_ram.flip_next_write(BANK_ROW_W'(row), mask);
`ifndef SGI_SMALL
      1: dut.u_prefetch.g_bank[1].u_bank.u_ram.flip_next_write(BANK_ROW_W'(row), mask);
      2: dut.u_prefetch.g_bank[2].u_bank.u_ram.flip_next_write(BANK_ROW_W'(row), mask);
      3: dut.u_prefetch.g_bank[3].u_bank.u_ram.flip_next_write(BANK_ROW_W'(row), mask);
`endif
      default: $fatal(1, "no bank %0d", bank);
    endcase
  endtask

  function automatic int unsigned reads_of(int unsigned bank, int unsigned row);
    case (bank)
      0: return dut.u_prefetch.g_bank[0].u_bank.u_ram.read_count(BANK_ROW_W'(row));
`ifndef SGI_SMALL
      1: return dut.u_prefetch.g_bank[1].u_bank.u_ram.read_count(BANK_ROW_W'(row));
      2: return dut.u_prefetch.g_bank[2].u_bank.u_ram.read_count(BANK_ROW_W'(row));
      3: return dut.u_prefetch.g_bank[3].u_bank.u_ram.read_count(BANK_ROW_W'(row));
`endif
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned writes_of(int unsigned bank, int unsigned row);
    case (bank)
      0: return dut.u_prefetch.g_bank[0].u_bank.u_ram.write_count(BANK_ROW_W'(row));
`ifndef SGI_SMALL
      1: return dut.u_prefetch.g_bank[1].u_bank.u_ram.write_count(BANK_ROW_W'(row));
      2: return dut.u_prefetch.g_bank[2].u_bank.u_ram.write_count(BANK_ROW_W'(row));
      3: return dut.u_prefetch.g_bank[3].u_bank.u_ram.write_count(BANK_ROW_W'(row));
`endif
      default: return 0;
    endcase
  endfunction

  task automatic fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
  endtask

  // Answer every burst in order, one beat per cycle, with OKAY
  always @(negedge clk) begin
    if (!rst_n) begin
      burst_head = 0;
      burst_tail = 0;
      beat       = 0;
      rvalid <= 1'b0;
    end else begin
      if (rvalid && rready) begin
        beat++;
        if (beat == burst_beats[burst_head%AR_QUEUE]) begin
          beat = 0;
          burst_head++;
        end
      end
      if (arvalid && arready) begin
        burst_addr[burst_tail%AR_QUEUE]  = araddr;
        burst_id[burst_tail%AR_QUEUE]    = arid;
        burst_beats[burst_tail%AR_QUEUE] = 32'(arlen) + 1;
        burst_tail++;
      end
      rvalid <= (burst_head != burst_tail);
      rid    <= burst_id[burst_head%AR_QUEUE];
      rdata  <= line_word(burst_addr[burst_head%AR_QUEUE] + AXI_ADDR_W'(beat * LINE_BYTES));
      rlast  <= (beat + 1 == burst_beats[burst_head%AR_QUEUE]);
    end
  end

  assign arready = 1'b1;
  assign rresp   = 2'b00;

  // Check every delivered line at the edge that takes it
  always @(posedge clk) begin
    if (rst_n && line_valid[CHANNEL] && line_ready[CHANNEL]) begin
      if (line_data[CHANNEL] !== line_word(PROG_BASE + AXI_ADDR_W'(lines_taken * LINE_BYTES))) begin
        fail($sformatf("line %0d is %h", lines_taken, line_data[CHANNEL]));
      end
      lines_taken++;
    end
  end

  // Record the ECC outputs and the watched row's accesses
  always @(negedge clk) begin
    cycle++;
    if (rst_n) begin
      if (read_cycle == 0 && reads_of(watch_bank, watch_row) != watch_reads) read_cycle = cycle;
      if (write_cycle == 0 && writes_of(watch_bank, watch_row) != watch_writes) begin
        write_cycle = cycle;
      end
      if (inject_applied) begin
        applied_count++;
        applied_cycle = cycle;
      end
      if (status[CHANNEL].ecc_error) begin
        error_count++;
        error_cycle = cycle;
      end
      if (status[CHANNEL].ecc_corrected) corrected_count++;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (ecc_event[b].corrected || ecc_event[b].uncorrectable) begin
          events.push_back(ecc_event[b]);
          event_banks.push_back(b);
          event_cycles.push_back(cycle);
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (c != CHANNEL && (status[c].ecc_error || status[c].ecc_corrected)) begin
          fail($sformatf("channel %0d reports an ECC event", c));
        end
      end
    end
  end

  // Hold ECC_INJECT as the register does: a write sets it, and ARMED
  // clears a cycle after the applied pulse
  always @(posedge clk) begin
    if (!rst_n) begin
      inject   <= '0;
      arm_seen <= 0;
    end else begin
      inject.written <= 1'b0;
      if (arm_calls != arm_seen) begin
        inject         <= arm_value;
        inject.written <= 1'b1;
        arm_seen       <= arm_calls;
      end else if (inject_applied && !inject.written) begin
        inject.armed <= 1'b0;
      end
    end
  end

  task automatic write_inject(ecc_inject_t value);
    arm_value = value;
    arm_calls++;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Start a job in RUN, watching the row of its first line
  task automatic start_job();
    watch_bank      = line_bank(0);
    watch_row       = line_row(0);
    watch_reads     = reads_of(watch_bank, watch_row);
    watch_writes    = writes_of(watch_bank, watch_row);
    read_cycle      = 0;
    write_cycle     = 0;
    lines_taken     = 0;
    applied_count   = 0;
    error_count     = 0;
    corrected_count = 0;
    events.delete();
    event_banks.delete();
    event_cycles.delete();
    @(negedge clk);
    ctl[CHANNEL].start <= 1'b1;
    ctl[CHANNEL].run   <= 1'b1;
    @(negedge clk);
    ctl[CHANNEL].start <= 1'b0;
  endtask

  task automatic end_job();
    @(negedge clk);
    ctl[CHANNEL].flush <= 1'b1;
    ctl[CHANNEL].run <= 1'b0;
    line_ready[CHANNEL] <= 1'b0;
    @(negedge clk);
    ctl[CHANNEL].flush <= 1'b0;
    while (status[CHANNEL].discard_busy || burst_head != burst_tail) @(negedge clk);
    wait_cycles(4);
  endtask

  task automatic expect_event(int unsigned index, int unsigned bank, int unsigned row,
                              logic uncorrectable, logic [LINE_CHECK_W-1:0] syndrome);
    if (index >= events.size()) begin
      fail($sformatf("event %0d missing", index));
    end else if (event_banks[index] != bank || 32'(events[index].row) != row
                 || events[index].uncorrectable != uncorrectable
                 || events[index].corrected != !uncorrectable
                 || events[index].syndrome != syndrome) begin
      fail($sformatf(
           "event %0d: bank %0d row %0d corrected %b uncorrectable %b syndrome %h, expected bank %0d row %0d uncorrectable %b syndrome %h",
           index,
           event_banks[index],
           events[index].row,
           events[index].corrected,
           events[index].uncorrectable,
           events[index].syndrome,
           bank,
           row,
           uncorrectable,
           syndrome
           ));
    end
  endtask

  task automatic expect_counts(string name, int unsigned lines, int unsigned applied,
                               int unsigned corrected, int unsigned uncorrectable,
                               int unsigned event_total);
    $display("%s: %0d lines, %0d applied, %0d corrected, %0d uncorrectable, %0d events", name,
             lines_taken, applied_count, corrected_count, error_count, events.size());
    if (lines_taken != lines || applied_count != applied || corrected_count != corrected
        || error_count != uncorrectable || events.size() != event_total) begin
      fail($sformatf(
           "%s: expected %0d lines, %0d applied, %0d corrected, %0d uncorrectable, %0d events",
           name,
           lines,
           applied,
           corrected,
           uncorrectable,
           event_total
           ));
    end
  endtask

  // Stored single flips: one data bit and one check bit, both corrected
  task automatic case_stored_flips();
    int unsigned data_line = 6;
    int unsigned check_line = 7;
    int unsigned data_bit = 64 + 45;
    int unsigned check_bit = 3;
    $display("case stored_flips");
    start_job();
    wait_cycles(400);
    if (32'(status[CHANNEL].committed) <= check_line) fail("ring not filled");
    flip_data(line_bank(data_line), line_row(data_line), AXI_DATA_W'(1) << data_bit);
    flip_check(line_bank(check_line), line_row(check_line), CHECK_RAM_W'(1) << check_bit);
    wait_cycles(2);
    line_ready[CHANNEL] <= 1'b1;
    wait_cycles(400);
    expect_counts("stored_flips", PROG_LINES, 0, 2, 0, 2);
    expect_event(0, line_bank(data_line), line_row(data_line), 1'b0, {COLUMNS[data_bit-64], 8'h00});
    expect_event(1, line_bank(check_line), line_row(check_line), 1'b0, {8'h00, 8'(1 << check_bit)});
    end_job();
  endtask

  // ECC_INJECT of one position: the first line of the job is corrected
  task automatic case_inject_one();
    $display("case inject_one");
    write_inject('{armed: 1'b1, channel: CHAN_W'(CHANNEL), codeword: 1'b1, position0: 7'd37,
                 position1: 7'd0, two: 1'b0, written: 1'b0});
    line_ready[CHANNEL] <= 1'b1;
    start_job();
    wait_cycles(400);

    $display("inject_one: applied pulse at cycle %0d, row write counted from cycle %0d",
             applied_cycle, write_cycle);

    // The row's write count rises at the edge that ends the write cycle
    if (applied_cycle + 1 != write_cycle) begin
      fail($sformatf("applied pulse at %0d, write counted at %0d", applied_cycle, write_cycle));
    end
    expect_counts("inject_one", PROG_LINES, 1, 1, 0, 1);
    expect_event(0, line_bank(0), line_row(0), 1'b0, {COLUMNS[37], 8'h00});
    end_job();
  endtask

  // ECC_INJECT of two positions, a data bit and a check bit of codeword 0
  task automatic case_inject_two();
    int unsigned later_reads;
    $display("case inject_two");
    write_inject('{armed: 1'b1, channel: CHAN_W'(CHANNEL), codeword: 1'b0, position0: 7'd5,
                 position1: 7'd66, two: 1'b1, written: 1'b0});
    line_ready[CHANNEL] <= 1'b1;
    start_job();
    while (error_count == 0) @(negedge clk);
    wait_cycles(1);
    later_reads = 0;
    for (int line = 1; line < 8; line++) later_reads += reads_of(line_bank(line), line_row(line));
    wait_cycles(400);
    expect_counts("inject_two", 0, 1, 0, 1, 1);
    expect_event(0, line_bank(0), line_row(0), 1'b1, {8'h00, COLUMNS[5] ^ 8'(1 << 2)});

    $display("inject_two: row read counted from cycle %0d, ecc_error at cycle %0d", read_cycle,
             error_cycle);

    // Read in g, counted from g + 1, pulse and event in g + 3
    if (error_cycle != read_cycle + 2 || (events.size() != 0 && event_cycles[0] != error_cycle)) begin
      fail($sformatf("read counted at %0d, ecc_error at %0d", read_cycle, error_cycle));
    end
    for (int line = 1; line < 8; line++) later_reads -= reads_of(line_bank(line), line_row(line));
    if (later_reads != 0) fail("ring reads after the uncorrectable line");
    end_job();
  endtask

  // A two-bit write fault on line 3: lines 0 to 2 arrive, then the channel stops
  task automatic case_write_fault();
    int unsigned line = 3;
    $display("case write_fault");
    flip_write(line_bank(line), line_row(line), (AXI_DATA_W'(1) << 70) | (AXI_DATA_W'(1) << 90));
    line_ready[CHANNEL] <= 1'b1;
    start_job();
    wait_cycles(400);
    expect_counts("write_fault", line, 0, 0, 1, 1);
    expect_event(0, line_bank(line), line_row(line), 1'b1, {COLUMNS[6] ^ COLUMNS[26], 8'h00});
    end_job();
  endtask

  initial begin
    chan_cfg   = '0;
    ctl        = '0;
    line_ready = '0;
    arm_calls  = 0;
    rst_n      = 1'b0;
    cycle      = 0;
    errors     = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_cfg[c].prog_base = PROG_BASE + AXI_ADDR_W'(c * 'h10000);
      chan_cfg[c].prog_len  = PROG_LEN_W'(PROG_LINES * LINE_BYTES);
    end
    COLUMNS = reference_columns();
    $display("fetch ECC tests on %0d banks, rings of %0d lines", NUM_BANKS, RING_LINES);
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);

    case_stored_flips();
    case_inject_one();
    case_inject_two();
    case_write_fault();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d checks failed", errors);
    end
  end

  // Stop a test that hangs
  initial begin
    repeat (20000) @(posedge clk);
    $display("TEST FAILED");
    $fatal(1, "watchdog: no end after 20000 cycles");
  end

endmodule
