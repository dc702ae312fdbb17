// Interpreter line intake and program CRC

`include "sgi_assert.svh"

module sgi_interp_intake
  import sgi_pkg::*;
#(
    localparam int unsigned WORD_W = 32,
    localparam int unsigned LINES_W = 16,
    localparam int unsigned CURSOR_W = $clog2(AXI_DATA_W),
    localparam int unsigned SUM_W = CURSOR_W + 1,
    localparam int unsigned USED_W = 3,
    localparam int unsigned PAIR_W = 2 * AXI_DATA_W,
    localparam int unsigned INSTR_WORDS_W = 3,
    localparam int unsigned REL_W = PROG_LINES_W + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input logic                  job_start_i,
    input logic                  flush_i,
    // Only the base's offset in its line and whole words of the length are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [AXI_ADDR_W-1:0] prog_base_i,
    input logic [PROG_LEN_W-1:0] prog_len_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   LEVEL_W-1:0] start_level_i,

    // Program size, taken at job start or at the entry to a pass
    output logic [PROG_WORDS_W-1:0] prog_words_o,
    output logic [PROG_LINES_W-1:0] num_lines_o,

    // Program CRC check
    input  logic        crc_run_i,
    input  logic [31:0] prog_crc_i,
    input  logic        verify_i,
    input  logic        verify_start_i,
    output logic        crc_known_o,
    output logic        crc_done_o,
    output logic        crc_match_o,
    output logic [31:0] crc_value_o,

    // Program lines
    input  logic                  line_valid_i,
    input  logic [AXI_DATA_W-1:0] line_data_i,
    output logic                  line_ready_o,

    // Line buffer, read at the cursor
    input  logic              decoding_i,
    output logic [PAIR_W-1:0] pair_o,
    output logic              have_first_o,
    output logic              have_second_o,

    // Cursor moves of the sequencer
    input  logic                     advance_i,
    input  logic                     decode_fire_i,
    input  logic                     seed_fire_i,
    input  logic                     poll_fire_i,
    input  logic                     lbist_window_fire_i,
    input  logic                     rec_fire_i,
    input  logic [INSTR_WORDS_W-1:0] instr_words_i,
    input  logic [       USED_W-1:0] rec_words_i,
    input  logic [        SUM_W-1:0] rec_sum_up_i,
    output logic [     CURSOR_W-1:0] cursor_o,
    output logic [ PROG_WORDS_W-1:0] left_o,
    output logic [ PROG_WORDS_W-1:0] left_next_o,
    output logic [ PROG_LINES_W-1:0] line_index_o,

    // Start rule of a decoded PATTERN
    input  logic [PROG_LINES_W-1:0] committed_i,
    input  logic [     LINES_W-1:0] pattern_lines_i,
    output logic [       REL_W-1:0] rel_lines_o,
    output logic [       REL_W-1:0] rel_level_o,
    output logic                    rel_holds_o,

    // Commits that the interpreter meets at the front of its lines
    output logic commit_front_o,
    output logic lines_in_hand_o
);

  localparam int unsigned LINE_WORDS = AXI_DATA_W / WORD_W;
  localparam int unsigned WORD_SEL_W = $clog2(LINE_WORDS);
  localparam int unsigned BIT_SEL_W = $clog2(WORD_W);
  localparam int unsigned BUF_LINES = 3;
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_LINES + 1);

  // Words left after taking up to seven, with the upper bits borrow-selected
  function automatic logic [PROG_WORDS_W-1:0] take_words(logic [PROG_WORDS_W-1:0] left,
                                                         logic [USED_W-1:0] words);
    logic [USED_W:0] low;
    low = {1'b0, left[USED_W-1:0]} - {1'b0, words};
    return {
      (low[USED_W] ? left[PROG_WORDS_W-1:USED_W] - 1'b1 : left[PROG_WORDS_W-1:USED_W]),
      low[USED_W-1:0]
    };
  endfunction

  // Job set-up
  logic [ PROG_WORDS_W-1:0]                 prog_words_q;
  logic [ PROG_LINES_W-1:0]                 num_lines_q;
  logic [      LEVEL_W-1:0]                 start_level_q;
  logic [     PROG_LEN_W:0]                 end_bytes;
  logic [ PROG_LINES_W-1:0]                 num_lines;

  // Line buffer
  logic [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_q;
  logic [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_shifted;
  logic [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_held;
  logic [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_popped;
  logic [  BUF_COUNT_W-1:0]                 buf_count_q;
  logic                                     line_take;
  logic                                     have_first;
  logic                                     have_second;
  logic [       PAIR_W-1:0]                 pair;

  // Program CRC
  logic                                     sizing;
  logic                                     crc_clear;
  logic                                     crc_feed;
  logic [   WORD_SEL_W-1:0]                 base_word_q;
  logic [   WORD_SEL_W-1:0]                 end_word_q;
  logic [ PROG_LINES_W-1:0]                 crc_lines_q;
  logic                                     crc_first;
  logic                                     crc_last;
  logic [   WORD_SEL_W-1:0]                 crc_from;
  logic [   WORD_SEL_W-1:0]                 crc_to;
  logic [   LINE_WORDS-1:0]                 crc_mask;
  logic                                     crc_unit_done;
  logic [       WORD_W-1:0]                 crc_value;
  logic                                     crc_known_q;
  logic                                     crc_match_q;
  logic                                     crc_pass_done_q;
  logic                                     crc_ready;
  logic [       WORD_W-1:0]                 crc_result_q;

  // Cursor
  logic [     CURSOR_W-1:0]                 cursor_q;
  logic [ PROG_LINES_W-1:0]                 line_index_q;
  logic [ PROG_WORDS_W-1:0]                 left_q;
  logic [ PROG_WORDS_W-1:0]                 left_next;
  logic [   WORD_SEL_W-1:0]                 word_sel;
  logic [        SUM_W-1:0]                 advance_sum;
  logic [       USED_W-1:0]                 used_words;
  logic [INSTR_WORDS_W-1:0]                 advance_words;
  logic                                     line_pop;
  logic [ PROG_LINES_W-1:0]                 line_index_next;

  // Start rule
  logic [          REL_W:0]                 rel_ahead;
  logic                                     rel_holds;

  // Lines taken against lines committed
  logic [ PROG_LINES_W-1:0]                 committed_prev_q;
  logic [        REL_W-1:0]                 taken;

  // Size the program at job start
  assign end_bytes = (PROG_LEN_W + 1)'(prog_base_i[LINE_OFF_W-1:0])
                     + (PROG_LEN_W + 1)'({prog_len_i[PROG_LEN_W-1:2], 2'b00})
                     + (PROG_LEN_W + 1)'(LINE_BYTES - 1);
  assign num_lines = (prog_len_i[PROG_LEN_W-1:2] == '0) ? '0 : PROG_LINES_W'(end_bytes >> LINE_OFF_W);

  // A pass sizes the program as a run does
  assign sizing = job_start_i || verify_start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_words_q  <= '0;
      num_lines_q   <= '0;
      start_level_q <= '0;
      base_word_q   <= '0;
      end_word_q    <= '0;
    end else if (sizing) begin
      prog_words_q  <= prog_len_i[PROG_LEN_W-1:2];
      num_lines_q   <= num_lines;
      start_level_q <= start_level_i;
      base_word_q   <= prog_base_i[LINE_OFF_W-1:2];
      end_word_q    <= prog_base_i[LINE_OFF_W-1:2] + prog_len_i[WORD_SEL_W+1:2] - 1'b1;
    end
  end

  // Take lines into the buffer, or into the CRC alone in a pass
  assign line_ready_o = verify_i || (decoding_i && (buf_count_q != BUF_COUNT_W'(BUF_LINES)));
  assign line_take = line_valid_i && line_ready_o && !verify_i;
  assign have_first = (buf_count_q != '0);
  assign have_second = (buf_count_q >= BUF_COUNT_W'(2));
  assign buf_shifted = {{AXI_DATA_W{1'b0}}, buf_q[BUF_LINES-1:1]};
  assign pair = {buf_q[1], buf_q[0]};

  // Form the next buffer with and without a pop, and let the pop select
  // last, because it settles late behind the cursor's carry.
  always_comb begin
    for (int i = 0; i < BUF_LINES; i++) begin
      buf_held[i] = (line_take && (buf_count_q == BUF_COUNT_W'(i))) ? line_data_i : buf_q[i];
      buf_popped[i] = (line_take && (buf_count_q == BUF_COUNT_W'(i + 1))) ? line_data_i
                                                                          : buf_shifted[i];
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= line_pop ? buf_popped : buf_held;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_count_q <= '0;
    end else if (sizing || flush_i) begin
      buf_count_q <= '0;
    end else begin
      buf_count_q <= buf_count_q - BUF_COUNT_W'(line_pop) + BUF_COUNT_W'(line_take);
    end
  end

  // Feed every program line taken to the CRC
  assign crc_clear = sizing || flush_i;
  assign crc_feed = line_valid_i && line_ready_o && !crc_clear && (verify_i || crc_run_i)
                    && (crc_lines_q != num_lines_q);
  assign crc_first = (crc_lines_q == '0);
  assign crc_last = (crc_lines_q == num_lines_q - 1'b1);
  assign crc_from = crc_first ? base_word_q : '0;
  assign crc_to = crc_last ? end_word_q : WORD_SEL_W'(LINE_WORDS - 1);

  always_comb begin
    for (int i = 0; i < LINE_WORDS; i++) begin
      crc_mask[i] = (WORD_SEL_W'(i) >= crc_from) && (WORD_SEL_W'(i) <= crc_to);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_lines_q <= '0;
    end else if (crc_clear) begin
      crc_lines_q <= '0;
    end else if (crc_feed) begin
      crc_lines_q <= crc_lines_q + 1'b1;
    end
  end

  sgi_crc u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(crc_clear),
      .valid_i(crc_feed),
      .data_i (line_data_i),
      .mask_i (crc_mask),
      .last_i (crc_last),
      .done_o (crc_unit_done),
      .value_o(crc_value)
  );

  // Register the compare, so the END decode and the scheduler see flops
  // A program of no words has nothing to read and its value is known at once.
  assign crc_ready = !crc_known_q
                     && (crc_unit_done || ((num_lines_q == '0) && (crc_run_i || verify_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_known_q     <= 1'b0;
      crc_match_q     <= 1'b0;
      crc_pass_done_q <= 1'b0;
    end else if (crc_clear) begin
      crc_known_q     <= 1'b0;
      crc_match_q     <= 1'b0;
      crc_pass_done_q <= 1'b0;
    end else begin
      if (crc_ready) begin
        crc_known_q <= 1'b1;
        crc_match_q <= (crc_value == prog_crc_i);
      end
      crc_pass_done_q <= crc_ready && verify_i;
    end
  end

  // Hold the pass's value for CRC_RESULT, since the run folds again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_result_q <= '0;
    end else if (crc_ready && verify_i && !crc_clear) begin
      crc_result_q <= crc_value;
    end
  end

  assign crc_done_o  = crc_pass_done_q && verify_i;
  assign crc_match_o = crc_match_q;
  assign crc_value_o = crc_result_q;


  // Move the cursor
  always_comb begin
    advance_words = '0;
    if (decode_fire_i) begin
      advance_words = instr_words_i;
    end else if (seed_fire_i) begin
      advance_words = INSTR_WORDS_W'(2);
    end else if (poll_fire_i) begin
      advance_words = INSTR_WORDS_W'(3);
    end else if (lbist_window_fire_i) begin
      advance_words = INSTR_WORDS_W'(1);
    end
  end

  assign used_words = rec_fire_i ? rec_words_i : USED_W'(advance_words);

  assign advance_sum = rec_fire_i ? rec_sum_up_i : SUM_W'(cursor_q) + SUM_W'({advance_words, BIT_SEL_W'(0)});
  assign line_pop = advance_i && advance_sum[CURSOR_W];

  // Count the next line ahead of the pop, which settles late in the cycle
  assign line_index_next = line_index_q + 1'b1;

  assign left_next = take_words(left_q, used_words);
  assign word_sel = cursor_q[CURSOR_W-1:BIT_SEL_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cursor_q     <= '0;
      line_index_q <= '0;
      left_q       <= '0;
    end else if (job_start_i) begin
      cursor_q     <= {prog_base_i[LINE_OFF_W-1:2], BIT_SEL_W'(0)};
      line_index_q <= '0;
      left_q       <= prog_len_i[PROG_LEN_W-1:2];
    end else if (advance_i) begin
      cursor_q <= advance_sum[CURSOR_W-1:0];
      left_q   <= left_next;
      if (line_pop) begin
        line_index_q <= line_index_next;
      end
    end
  end

  // Test the start rule of a PATTERN in its decode cycle
  // C - P is taken from registers, so the line count from the window meets
  // only a compare on its way to the release register.
  assign rel_ahead = (REL_W + 1)'(committed_i) - (REL_W + 1)'(line_index_q);
  always_comb begin
    rel_holds = committed_i >= num_lines_q;
    if (!rel_ahead[REL_W]) begin
      rel_holds |= (rel_ahead[REL_W-1:0] >= REL_W'(pattern_lines_i));
      rel_holds |= (rel_ahead[REL_W-1:0] >= REL_W'(start_level_q));
    end
  end

  assign rel_lines_o   = REL_W'(line_index_q) + REL_W'(pattern_lines_i);
  assign rel_level_o   = REL_W'(line_index_q) + REL_W'(start_level_q);

  assign prog_words_o  = prog_words_q;
  assign num_lines_o   = num_lines_q;
  assign crc_known_o   = crc_known_q;
  assign pair_o        = pair;
  assign have_first_o  = have_first;
  assign have_second_o = have_second;
  assign cursor_o      = cursor_q;
  assign left_o        = left_q;
  assign left_next_o   = left_next;
  assign line_index_o  = line_index_q;
  assign rel_holds_o   = rel_holds;

  // Compare the lines taken with the commits of this and the last cycle
  // Every term is a register, so the compares stay off the decode paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_prev_q <= '0;
    end else begin
      committed_prev_q <= committed_i;
    end
  end

  assign taken = REL_W'(line_index_q) + REL_W'(buf_count_q);
  assign commit_front_o = (committed_i != committed_prev_q) && (taken == REL_W'(committed_prev_q));
  assign lines_in_hand_o = (taken == REL_W'(committed_i)) || (buf_count_q == BUF_COUNT_W'(BUF_LINES));

  `SGI_ASSERT_KNOWN(line_valid_known_a, line_valid_i)
  `SGI_ASSERT(line_known_a, line_take |-> !$isunknown(line_data_i))
  `SGI_ASSERT(pop_has_line_a, line_pop |-> have_first)
  `SGI_ASSERT(buffer_range_a, 32'(buf_count_q) <= BUF_LINES)
  `SGI_ASSERT(used_words_a,
              advance_i |-> 32'(used_words) == 32'(advance_sum >> BIT_SEL_W) - 32'(word_sel))

  // Program CRC
  `SGI_ASSERT_KNOWN(verify_known_a, {verify_i, verify_start_i})
  `SGI_ASSERT(verify_start_apart_a, !(verify_start_i && job_start_i))

  // A pass can end in its entry cycle, for START and ABORT in one write or a
  // START_TIME already reached, and must then leave nothing behind
  `SGI_ASSERT(
      entry_exit_clean_a,
      verify_start_i && flush_i |=> (buf_count_q == '0) && (crc_lines_q == '0) && !crc_known_q && !crc_pass_done_q)

  // CRC_RESULT changes only with the result of a pass
  `SGI_ASSERT(result_from_pass_a, $changed(crc_result_q) |-> crc_done_o)

  `SGI_ASSERT(run_not_in_pass_a, verify_i |-> !job_start_i)
  `SGI_ASSERT(pass_takes_no_line_a, verify_i |-> !line_take)
  `SGI_ASSERT(feed_in_program_a, crc_feed |-> (crc_lines_q < num_lines_q))
  `SGI_ASSERT(pass_done_known_a, crc_done_o |-> !$isunknown({crc_match_o, crc_value_o}))

endmodule
