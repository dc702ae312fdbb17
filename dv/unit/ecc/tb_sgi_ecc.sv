// ECC encoder and decoder testbench

module tb_sgi_ecc;
  import sgi_pkg::*;
  import ecc_model_pkg::*;

  logic [ECC_DATA_W-1:0]  enc_data;
  logic [ECC_CHECK_W-1:0] enc_check;
  logic [ECC_DATA_W-1:0]  dec_data_in;
  logic [ECC_CHECK_W-1:0] dec_check_in;
  logic [ECC_DATA_W-1:0]  dec_data;
  logic [ECC_CHECK_W-1:0] dec_syndrome;
  logic                   dec_corrected;
  logic                   dec_uncorrectable;

  int unsigned            errors;
  int unsigned            checks;
  int unsigned            words;

  sgi_ecc_enc u_enc (
      .data_i (enc_data),
      .check_o(enc_check)
  );

  sgi_ecc_dec u_dec (
      .data_i         (dec_data_in),
      .check_i        (dec_check_in),
      .data_o         (dec_data),
      .syndrome_o     (dec_syndrome),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable)
  );

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("%s", text);
  endfunction

  function automatic word_t random_word();
    return {$urandom(), $urandom()};
  endfunction

  // Encode one word and compare the check bits with the model
  task automatic encode_check(word_t data);
    enc_data = data;
    #1;
    checks++;
    if (enc_check !== encode(data)) begin
      fail($sformatf("encoder: data %h gives check %h, model %h", data, enc_check, encode(data)));
    end
  endtask

  // Decode a stored codeword. Corrected data is compared only where the
  // specification defines it (clean and corrected codewords).
  task automatic decode_check(word_t data, check_t check, string what);
    decode_t expected;
    expected     = decode(data, check);
    dec_data_in  = data;
    dec_check_in = check;
    #1;
    checks++;
    if ((dec_syndrome !== expected.syndrome) || (dec_corrected !== expected.corrected)
        || (dec_uncorrectable !== expected.uncorrectable)) begin
      fail($sformatf(
           "decoder, %s: data %h check %h gives syndrome %h corrected %b uncorrectable %b, model %h %b %b",
           what, data, check, dec_syndrome, dec_corrected, dec_uncorrectable, expected.syndrome,
           expected.corrected, expected.uncorrectable));
    end else if (!expected.uncorrectable && (dec_data !== expected.data)) begin
      fail($sformatf("decoder, %s: data %h check %h gives data %h, model %h", what, data, check,
                     dec_data, expected.data));
    end
  endtask

  // Compare the package's column table with the model's
  task automatic table_check();
    for (int j = 0; j < ECC_DATA_W; j++) begin
      checks++;
      if (ECC_COLUMNS[j] !== column(j)) begin
        fail($sformatf("sgi_pkg::ECC_COLUMNS[%0d] is %h, the specification's rule gives %h", j,
                       ECC_COLUMNS[j], column(j)));
      end
    end
    $display("column table: 64 columns compared");
  endtask

  // Clean codewords: check bits, no flag and zero syndrome
  task automatic clean_words(int unsigned count);
    word_t data;
    for (int unsigned i = 0; i < count + 2; i++) begin
      data = (i == 0) ? '0 : ((i == 1) ? '1 : random_word());
      encode_check(data);
      decode_check(data, encode(data), "clean");
      if ((dec_syndrome !== '0) || dec_corrected || dec_uncorrectable) begin
        fail($sformatf("clean word %h flagged", data));
      end
    end
    for (int j = 0; j < ECC_DATA_W; j++) encode_check(word_t'(1) << j);
    $display("clean words: %0d random and the 64 one-hot words", count);
  endtask

  // Every single-bit error of many words is corrected
  task automatic single_errors(int unsigned count);
    word_t   data;
    word_t   stored;
    check_t  check;
    for (int unsigned i = 0; i < count; i++) begin
      data = (i == 0) ? '0 : ((i == 1) ? '1 : random_word());
      for (int unsigned position = 0; position < ECC_CODE_W; position++) begin
        stored = data;
        check  = encode(data);
        flip(stored, check, position);
        decode_check(stored, check, $sformatf("position %0d", position));
        if (!dec_corrected || dec_uncorrectable || (dec_data !== data)
            || (dec_syndrome !== column(position))) begin
          fail($sformatf("single error at %0d of %h not corrected", position, data));
        end
      end
    end
    $display("single errors: 72 positions of %0d words", count);
  endtask

  // Every double-bit error is detected and never corrected
  task automatic double_errors(int unsigned count);
    word_t       data;
    word_t       stored;
    check_t      check;
    int unsigned pairs;
    for (int unsigned i = 0; i < count; i++) begin
      data  = (i == 0) ? '0 : random_word();
      pairs = 0;
      for (int unsigned first = 0; first < ECC_CODE_W; first++) begin
        for (int unsigned second = first + 1; second < ECC_CODE_W; second++) begin
          stored = data;
          check  = encode(data);
          flip(stored, check, first);
          flip(stored, check, second);
          decode_check(stored, check, $sformatf("positions %0d and %0d", first, second));
          if (dec_corrected || !dec_uncorrectable) begin
            fail($sformatf("double error at %0d and %0d of %h not detected", first, second, data));
          end
          pairs++;
        end
      end
      if (pairs != 2556) fail($sformatf("%0d pairs swept", pairs));
    end
    $display("double errors: 2556 pairs of %0d words", count);
  endtask

  // Triple errors never decode clean
  task automatic triple_errors(int unsigned count);
    word_t       data;
    word_t       stored;
    check_t      check;
    int unsigned position[3];
    int unsigned wrong;
    wrong = 0;
    for (int unsigned i = 0; i < count; i++) begin
      data = random_word();
      position[0] = $urandom_range(ECC_CODE_W - 1);
      do position[1] = $urandom_range(ECC_CODE_W - 1); while (position[1] == position[0]);
      do position[2] = $urandom_range(ECC_CODE_W - 1);
      while ((position[2] == position[0]) || (position[2] == position[1]));
      stored = data;
      check  = encode(data);
      foreach (position[k]) flip(stored, check, position[k]);
      decode_check(stored, check, $sformatf("positions %0d, %0d and %0d", position[0],
                                             position[1], position[2]));
      if ((dec_syndrome === '0) || (!dec_corrected && !dec_uncorrectable)) begin
        fail($sformatf("triple error at %0d, %0d and %0d of %h decoded clean", position[0],
                       position[1], position[2], data));
      end
      if (dec_corrected) wrong++;
    end
    $display("triple errors: %0d random, %0d miscorrected as the code allows", count, wrong);
  endtask

  // Every syndrome value against the model's classification
  task automatic all_syndromes(int unsigned count);
    word_t data;
    for (int unsigned i = 0; i < count; i++) begin
      data = random_word();
      for (int s = 0; s < 256; s++) begin
        decode_check(data, encode(data) ^ 8'(s), $sformatf("syndrome %h", 8'(s)));
      end
    end
    $display("syndromes: all 256 on %0d words", count);
  endtask

  // Checks made by the sweeps below
  function automatic int unsigned expected_checks(int unsigned count);
    return ECC_DATA_W + (count * 10 + 2) * 2 + ECC_DATA_W + count * ECC_CODE_W + 3 * 2556 + count * 20 + 8 * 256;
  endfunction

  initial begin
    int unsigned seed_words;
    if (!$value$plusargs("WORDS=%d", seed_words)) seed_words = 200;
    $display("test ecc_enc_dec: Hsiao (%0d,%0d), %0d random words a sweep", ECC_CODE_W,
             ECC_DATA_W, seed_words);
    build();
    table_check();
    clean_words(seed_words * 10);
    single_errors(seed_words);
    double_errors(3);
    triple_errors(seed_words * 20);
    all_syndromes(8);
    $display("%0d checks, %0d failed", checks, errors);
    if ((errors == 0) && (checks == expected_checks(seed_words))) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
