// Ring ECC model and RAM access

// Hsiao (72,64) code of one half line, built from the H matrix of the specification
class sgi_ecc_model;
  static bit [7:0] columns[64];
  static bit       built;

  // Weight-3 columns in increasing order, then the complements of {i, i+1, i+3 mod 8}
  static function void build();
    int j = 0;
    if (built) return;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3) columns[j++] = 8'(value);
    end
    for (int i = 0; i < 8; i++) begin
      bit [7:0] base = 0;
      base[i] = 1;
      base[(i+1)%8] = 1;
      base[(i+3)%8] = 1;
      columns[j++] = ~base;
    end
    built = 1;
  endfunction

  // Column of codeword position 0 to 71
  static function bit [7:0] column(int position);
    build();
    if (position < 64) return columns[position];
    return 8'(1 << (position - 64));
  endfunction

  static function bit [7:0] encode(bit [63:0] data);
    bit [7:0] check = 0;
    for (int j = 0; j < 64; j++) if (data[j]) check ^= column(j);
    return check;
  endfunction

  // Syndrome of a codeword whose listed positions were flipped
  static function bit [7:0] syndrome(int positions[$]);
    bit [7:0] value = 0;
    foreach (positions[i]) value ^= column(positions[i]);
    return value;
  endfunction

  // 0 clean, 1 corrected, 2 uncorrectable
  static function int classify(bit [7:0] value);
    if (value == 0) return 0;
    if ($countones(value) == 1) return 1;
    for (int j = 0; j < 64; j++) if (column(j) == value) return 1;
    return 2;
  endfunction

  // Line outcome from the syndromes of both halves
  static function int classify_line(bit [15:0] value);
    int low = classify(value[7:0]);
    int high = classify(value[15:8]);
    if (low == 2 || high == 2) return 2;
    return (low == 1 || high == 1) ? 1 : 0;
  endfunction

  // Data mask and check mask of a flip at a codeword position of one half
  static function void masks(int half, int position, ref bit [127:0] data_mask,
                             ref bit [31:0] check_mask);
    if (position < 64) data_mask[64*half+position] = 1;
    else check_mask[8*half+position-64] = 1;
  endfunction
endclass

// Ring placement of program lines in the prefetch banks
class sgi_ring_map;
  static function int bank_of(int line);
    return (line % TB_RING_LINES) % sgi_pkg::NUM_BANKS;
  endfunction

  static function int row_of(int channel, int line);
    int ring_line = line % TB_RING_LINES;
    return (TB_RING_LINES / sgi_pkg::NUM_BANKS) * channel + ring_line / sgi_pkg::NUM_BANKS;
  endfunction
endclass

// Hierarchical access to the RAM models of the prefetch banks, given by the testbench top
virtual class sgi_ram_port;
  pure virtual function void flip_stored(int bank, bit check, int row, bit [127:0] mask);
  pure virtual function void flip_next_write(int bank, bit check, int row, bit [127:0] mask);
  pure virtual function int unsigned read_count(int bank, bit check, int row);
  pure virtual function int unsigned write_count(int bank, bit check, int row);
endclass

sgi_ram_port ram_port;
