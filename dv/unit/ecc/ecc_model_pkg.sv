// SECDED reference model of the ring code

package ecc_model_pkg;

  typedef logic [63:0] word_t;
  typedef logic [7:0] check_t;

  typedef struct {
    word_t  data;
    check_t syndrome;
    bit     corrected;
    bit     uncorrectable;
  } decode_t;

  // Columns built from the specification's rule; the package table is only
  // compared with them, so that an error in it shows
  check_t columns[64];
  bit     built;

  function automatic void build();
    int unsigned count;
    int unsigned ones;
    check_t      low;
    if (built) return;
    count = 0;

    // Take the weight-3 columns in increasing order
    for (int value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        columns[count] = 8'(value);
        count++;
      end
    end

    // Add the complements of {i, i+1, i+3 mod 8}
    for (int i = 0; i < 8; i++) begin
      low = (8'd1 << i) | (8'd1 << ((i + 1) % 8)) | (8'd1 << ((i + 3) % 8));
      columns[count] = ~low;
      count++;
    end
    built = 1'b1;

    // Check the stated properties of the matrix
    if (count != 64) $error("ecc model: %0d data columns", count);
    for (int row = 0; row < 8; row++) begin
      ones = 0;
      foreach (columns[j]) ones += columns[j][row];
      if (ones != 26) $error("ecc model: row %0d holds %0d ones", row, ones);
    end
  endfunction

  function automatic check_t column(int unsigned position);
    build();
    if (position < 64) return columns[position];
    return 8'd1 << (position - 64);
  endfunction

  function automatic check_t encode(word_t data);
    check_t check;
    build();
    check = '0;
    for (int j = 0; j < 64; j++) begin
      if (data[j]) check ^= columns[j];
    end
    return check;
  endfunction

  function automatic check_t syndrome(word_t data, check_t check);
    return check ^ encode(data);
  endfunction

  // Decode one stored codeword
  function automatic decode_t decode(word_t data, check_t check);
    decode_t result;
    build();
    result.data          = data;
    result.syndrome      = syndrome(data, check);
    result.corrected     = 1'b0;
    result.uncorrectable = 1'b0;
    if (result.syndrome == '0) return result;
    if ($countones(result.syndrome) == 1) begin
      result.corrected = 1'b1;
      return result;
    end
    for (int j = 0; j < 64; j++) begin
      if (columns[j] == result.syndrome) begin
        result.data[j]   = ~result.data[j];
        result.corrected = 1'b1;
        return result;
      end
    end
    result.uncorrectable = 1'b1;
    return result;
  endfunction

  // Flip one codeword position: 0 to 63 data bit, 64 to 71 check bit
  function automatic void flip(inout word_t data, inout check_t check, input int unsigned position);
    if (position < 64) data[position] = ~data[position];
    else check[position-64] = ~check[position-64];
  endfunction

endpackage
