// Program CRC-32

`include "sgi_assert.svh"

module sgi_crc
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_i,

    // One line, the words of the program in mask_i
    input logic                     valid_i,
    input logic [   AXI_DATA_W-1:0] data_i,
    input logic [AXI_DATA_W/32-1:0] mask_i,
    input logic                     last_i,

    output logic        done_o,
    output logic [31:0] value_o
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS = AXI_DATA_W / WORD_W;
  localparam logic [WORD_W-1:0] POLY = 32'hEDB8_8320;

  typedef logic [WORD_W-1:0][WORD_W-1:0] matrix_t;

  // Advance a CRC register by the given number of zero bits
  // This and the next two functions run only at elaboration, to build the
  // constant maps, so simulation never counts their lines as run.
  function automatic logic [WORD_W-1:0] shift_bits(logic [WORD_W-1:0] value, int unsigned bits);
    logic [WORD_W-1:0] result;
    result = value;
    for (int unsigned shift = 0; shift < bits; shift++) begin
      result = result[0] ? ((result >> 1) ^ POLY) : (result >> 1);
    end
    return result;
  endfunction

  // Rows of the map that advances the register by a number of words
  // Row j holds the input bits that feed bit j, so each output bit is one
  // XOR tree over constant taps.
  function automatic matrix_t advance_matrix(int unsigned words);
    matrix_t              rows;
    logic    [WORD_W-1:0] column;
    rows = '0;
    for (int unsigned b = 0; b < WORD_W; b++) begin
      column = shift_bits(WORD_W'(1) << b, words * WORD_W);
      for (int unsigned j = 0; j < WORD_W; j++) begin
        rows[j][b] = column[j];
      end
    end
    return rows;
  endfunction

  // Maps by words to go, index k advancing by k + 1 words
  function automatic matrix_t [WORDS-1:0] advance_table();
    matrix_t [WORDS-1:0] table_rows;
    for (int unsigned k = 0; k < WORDS; k++) begin
      table_rows[k] = advance_matrix(k + 1);
    end
    return table_rows;
  endfunction

  localparam matrix_t [WORDS-1:0] ADVANCE = advance_table();

  // Multiply a value by a map
  function automatic logic [WORD_W-1:0] apply(matrix_t rows, logic [WORD_W-1:0] value);
    logic [WORD_W-1:0] result;
    for (int unsigned j = 0; j < WORD_W; j++) begin
      result[j] = ^(rows[j] & value);
    end
    return result;
  endfunction

  // A run of ones, as the words of a program in one line must be
  function automatic logic contiguous(logic [WORDS-1:0] mask);
    logic [WORDS-1:0] lowest;
    lowest = mask & (~mask + 1'b1);
    return ((mask + lowest) & mask) == '0;
  endfunction

  // Input stage
  logic                                 valid_q;
  logic [        WORDS-1:0][WORD_W-1:0] data_q;
  logic [        WORDS-1:0]             mask_q;
  logic                                 last_q;

  // Fold
  logic [        WORDS-1:0][WORD_W-1:0] aligned;
  logic [        WORDS-1:0]             aligned_mask;
  logic [$clog2(WORDS)-1:0]             top_word;
  logic [  $clog2(WORDS):0]             count;
  logic [       WORD_W-1:0]             state_term;
  logic [       WORD_W-1:0]             data_term;
  logic [       WORD_W-1:0]             state_q;
  logic                                 done_q;

  // Register the line, so the fold starts from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      mask_q  <= '0;
      last_q  <= 1'b0;
    end else if (clear_i) begin
      valid_q <= 1'b0;
      mask_q  <= '0;
      last_q  <= 1'b0;
    end else begin
      valid_q <= valid_i;
      mask_q  <= valid_i ? mask_i : '0;
      last_q  <= valid_i && last_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_q <= data_i;
    end
  end

  // Find the last word and the number of words
  always_comb begin
    top_word = '0;
    count    = '0;
    for (int unsigned i = 0; i < WORDS; i++) begin
      if (mask_q[i]) begin
        top_word = ($clog2(WORDS))'(i);
      end
      count += ($clog2(WORDS) + 1)'(mask_q[i]);
    end
  end

  // Move the words up so the last one is at the top, and drop the others
  // Word p then advances by WORDS - p words whatever the alignment.
  always_comb begin
    aligned      = '0;
    aligned_mask = '0;
    for (int unsigned p = 0; p < WORDS; p++) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        if ((32'(i) + WORDS - 1 - 32'(top_word) == p) && mask_q[i]) begin
          aligned[p]      = data_q[i];
          aligned_mask[p] = 1'b1;
        end
      end
    end
  end

  // Fold the words and the register in one level of XOR trees
  always_comb begin
    data_term = '0;
    for (int unsigned p = 0; p < WORDS; p++) begin
      data_term ^= apply(ADVANCE[WORDS-1-p], aligned_mask[p] ? aligned[p] : '0);
    end
    state_term = state_q;
    for (int unsigned k = 1; k <= WORDS; k++) begin
      if (32'(count) == k) begin
        state_term = apply(ADVANCE[k-1], state_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '1;
      done_q  <= 1'b0;
    end else if (clear_i) begin
      state_q <= '1;
      done_q  <= 1'b0;
    end else begin
      if (valid_q) begin
        state_q <= state_term ^ data_term;
      end
      done_q <= valid_q && last_q;
    end
  end

  assign done_o  = done_q;
  assign value_o = ~state_q;

  // Handshake
`ifdef SGI_ASSERTIONS_ON
  logic ended_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ended_q <= 1'b0;
    end else if (clear_i) begin
      ended_q <= 1'b0;
    end else if (valid_i && last_i) begin
      ended_q <= 1'b1;
    end
  end

  `SGI_ASSERT(nothing_after_last_a, valid_i |-> !ended_q)
`endif

  `SGI_ASSERT_KNOWN(clear_known_a, clear_i)
  `SGI_ASSERT_KNOWN(valid_known_a, valid_i)
  `SGI_ASSERT(clear_valid_apart_a, !(clear_i && valid_i))
  `SGI_ASSERT(line_known_a, valid_i |-> !$isunknown({data_i, mask_i, last_i}))
  `SGI_ASSERT(mask_contiguous_a, valid_i |-> (mask_i != '0) && contiguous(mask_i))
  `SGI_ASSERT(done_after_last_a, done_q |-> $past(valid_q && last_q))
  `SGI_ASSERT(done_pulse_a, done_q |=> !done_q)

endmodule
