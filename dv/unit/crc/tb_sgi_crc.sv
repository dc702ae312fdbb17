// CRC unit testbench

module tb_sgi_crc;
  import sgi_pkg::*;

  localparam int unsigned WORDS = AXI_DATA_W / 32;

  logic                  clk;
  logic                  rst_n;
  logic                  clear;
  logic                  valid;
  logic [AXI_DATA_W-1:0] data;
  logic [     WORDS-1:0] mask;
  logic                  last;
  logic                  done;
  logic [          31:0] value;

  sgi_crc dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .clear_i(clear),
      .valid_i(valid),
      .data_i (data),
      .mask_i (mask),
      .last_i (last),
      .done_o (done),
      .value_o(value)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int           errors;
  int           programs;
  int           gap_percent;
  longint       cycle;
  int           done_count;
  bit     [3:0] first_seen;
  bit     [3:0] last_seen;
  int           one_line_programs;
  int           gapped_lines;
  int           back_to_back_lines;

  always @(posedge clk) begin
    cycle++;
    if (done) done_count++;
  end

  function automatic void fail(string text);
    errors++;
    $error("program %0d cycle %0d: %s", programs, cycle, text);
  endfunction

  // CRC-32 of IEEE 802.3 over bytes, bit by bit as the standard defines it
  function automatic bit [31:0] reference_crc(byte unsigned bytes[$]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  // Feed one program from a word offset in its first line
  task automatic run_program(bit [31:0] words[$], int base_word);
    byte unsigned        bytes       [$];
    bit           [31:0] want;
    int                  num_lines;
    int                  end_word;
    int                  index;
    int                  done_before;
    bit                  prev_gap;

    foreach (words[i]) begin
      for (int k = 0; k < 4; k++) bytes.push_back(words[i][8*k+:8]);
    end
    want                  = reference_crc(bytes);
    num_lines             = (base_word + words.size() + WORDS - 1) / WORDS;
    end_word              = (base_word + words.size() - 1) % WORDS;
    first_seen[base_word] = 1'b1;
    last_seen[end_word]   = 1'b1;
    if (num_lines == 1) one_line_programs++;

    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear       = 1'b0;
    done_before = done_count;
    index       = 0;
    prev_gap    = 1'b0;
    for (int line = 0; line < num_lines; line++) begin
      int from;
      int to;
      while ($urandom_range(
          99
      ) < gap_percent) begin
        valid = 1'b0;
        data = {$urandom, $urandom, $urandom, $urandom};
        mask = 4'($urandom);
        last = 1'($urandom);
        prev_gap = 1'b1;
        @(negedge clk);
      end
      if (line > 0) begin
        if (prev_gap) gapped_lines++;
        else back_to_back_lines++;
      end
      prev_gap = 1'b0;
      from = (line == 0) ? base_word : 0;
      to = (line == num_lines - 1) ? end_word : WORDS - 1;
      valid = 1'b1;
      last = (line == num_lines - 1);
      mask = '0;
      // Fill the words outside the program with noise, which must not count
      data = {$urandom, $urandom, $urandom, $urandom};
      for (int w = from; w <= to; w++) begin
        data[32*w+:32] = words[index++];
        mask[w] = 1'b1;
      end
      @(negedge clk);
    end
    valid = 1'b0;
    last  = 1'b0;

    // Expect the result two cycles after the last line
    repeat (3) begin
      if (done_count != done_before) break;
      @(negedge clk);
    end
    if (done_count != done_before + 1) begin
      fail($sformatf(
           "%0d done pulses for %0d words from word %0d, expected 1",
           done_count - done_before,
           words.size(),
           base_word
           ));
    end else if (value !== want) begin
      fail($sformatf(
           "CRC %08h for %0d words from word %0d, expected %08h",
           value,
           words.size(),
           base_word,
           want
           ));
    end
    repeat ($urandom_range(2)) @(negedge clk);
    if (value !== want) fail("CRC did not hold after its done pulse");
    programs++;
  endtask

  function automatic void random_words(ref bit [31:0] words[$], input int count);
    words.delete();
    repeat (count) words.push_back($urandom);
  endfunction

  initial begin
    bit [31:0] words[$];
    int        jobs;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 400;
    errors = 0;
    rst_n  = 1'b0;
    clear  = 1'b0;
    valid  = 1'b0;
    data   = '0;
    mask   = '0;
    last   = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Check the standard check value, "123456789" gives CBF43926
    $display("directed: check value and alignments");
    gap_percent = 0;
    begin
      automatic byte unsigned text[$] = '{"1", "2", "3", "4", "5", "6", "7", "8", "9"};
      if (reference_crc(text) != 32'hCBF4_3926) fail("reference model misses the check value");
    end
    words = '{32'h3433_3231, 32'h3837_3635};
    run_program(words, 0);
    begin
      automatic byte unsigned text[$] = '{"1", "2", "3", "4", "5", "6", "7", "8"};
      if (value !== reference_crc(text)) fail("\"12345678\" gives the wrong CRC");
    end

    // Sweep every alignment of short programs
    for (int base_word = 0; base_word < WORDS; base_word++) begin
      for (int count = 1; count <= 3 * WORDS; count++) begin
        random_words(words, count);
        run_program(words, base_word);
      end
    end

    // Random lengths, alignments and gaps
    $display("random: %0d programs", jobs);
    for (int job = 0; job < jobs; job++) begin
      gap_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(60);
      random_words(words, (job % 4 == 0) ? $urandom_range(1, 4) : $urandom_range(1, 300));
      run_program(words, $urandom_range(WORDS - 1));
      if ((job + 1) % 100 == 0) $display("  %0d programs done, %0d errors", job + 1, errors);
    end

    $display("programs %0d, one-line %0d, lines after a gap %0d, back to back %0d", programs,
             one_line_programs, gapped_lines, back_to_back_lines);
    if (first_seen != 4'hF) fail($sformatf("first-line offsets seen %b", first_seen));
    if (last_seen != 4'hF) fail($sformatf("last-line ends seen %b", last_seen));
    if (gapped_lines == 0 || back_to_back_lines == 0)
      fail("lines were not both gapped and back to back");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #50ms;
    $error("watchdog: the test did not finish");
    $finish;
  end
endmodule
