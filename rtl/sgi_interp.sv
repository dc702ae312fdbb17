// Program interpreter

`include "sgi_assert.svh"

module sgi_interp
  import sgi_pkg::*;
(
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

    // Program CRC check
    input  logic        crc_en_i,
    input  logic [31:0] prog_crc_i,
    input  logic        verify_i,
    input  logic        verify_start_i,
    output logic        crc_done_o,
    output logic        crc_match_o,
    output logic [31:0] crc_value_o,

    // Program lines
    input  logic                    line_valid_i,
    input  logic [  AXI_DATA_W-1:0] line_data_i,
    output logic                    line_ready_o,
    input  logic [PROG_LINES_W-1:0] committed_i,

    // Port engine and compare side
    output logic           step_valid_o,
    output step_t          step_o,
    input  logic           step_ready_i,
    output logic           rec_valid_o,
    output record_t        rec_o,
    input  logic           rec_ready_i,
    output logic           op_valid_o,
    output rsp_op_t        op_o,
    input  logic           op_ready_i,
    output logic           pattern_release_o,
    output logic           ready_o,
    output logic    [31:0] pc_o,

    // POLL parameters, taken by the port engine as a POLL step begins
    output poll_param_t poll_param_o,
    input  logic        poll_taken_i,

    // PRPG taps and seed, taken by the port engine in the first cycle of the
    // step that carries prpg_load
    output prpg_param_t prpg_param_o,
    input  logic        prpg_taken_i
);

  // Program geometry
  localparam int unsigned WORD_W = 32;
  localparam int unsigned LINE_WORDS = AXI_DATA_W / WORD_W;
  localparam int unsigned WINDOW_WORDS = 3;
  localparam int unsigned LINES_W = 16;
  localparam int unsigned WORD_SEL_W = $clog2(LINE_WORDS);
  localparam int unsigned BIT_SEL_W = $clog2(WORD_W);
  localparam int unsigned CURSOR_W = WORD_SEL_W + BIT_SEL_W;
  localparam int unsigned SUM_W = CURSOR_W + 1;
  localparam int unsigned USED_W = 3;
  localparam int unsigned PAIR_W = 2 * AXI_DATA_W;
  localparam int unsigned BUF_LINES = 3;
  localparam int unsigned BUF_COUNT_W = $clog2(BUF_LINES + 1);
  localparam int unsigned INSTR_WORDS_W = 3;
  localparam int unsigned STREAMS_W = 2;
  localparam int unsigned REC_BITS_W = $clog2(3 * PORT_W);
  localparam int unsigned REL_W = PROG_LINES_W + 1;
  localparam int unsigned PRODUCT_W = SHIFT_COUNT_W + WIDTH_W;
  localparam int unsigned DATA_BITS_W = PRODUCT_W + STREAMS_W;
  localparam int unsigned CHECK_STAGES = 3;
  localparam int unsigned MIN_WINDOW = 4;
  localparam int unsigned PC_W = 32;

  // Queue depths
  localparam int unsigned STEP_DEPTH = 8;
  localparam int unsigned REC_DEPTH = 8;
  localparam int unsigned OP_DEPTH = 4;
  localparam int unsigned REL_DEPTH = 8;

  // Instruction word and operand layouts
  typedef struct packed {
    logic [7:0]  opcode;
    logic [23:0] operand;
  } instr_t;

  typedef struct packed {
    logic [11:0] reserved_hi;
    logic [3:0]  div_m1;
    logic [1:0]  reserved_lo;
    logic        parallel;
    logic [4:0]  width_m1;
  } port_arg_t;

  typedef struct packed {
    logic [22:0] reserved;
    logic        select_wir;
  } select_arg_t;

  typedef struct packed {
    logic [11:0]       reserved_hi;
    logic [DCMP_W-1:0] follow;
    logic [3:0]        reserved_lo;
    logic [DCMP_W-1:0] level;
  } dcmp_arg_t;

  typedef struct packed {
    logic [16:0] reserved;
    logic        prpg;
    logic        collect;
    logic        respond;
    mask_mode_e  mask_mode;
    logic        expect_data;
    logic        stim_fill;
  } shift_arg_t;

  typedef struct packed {
    logic [7:0] reserved_hi;
    logic [7:0] spacing;
    logic [4:0] reserved_lo;
    logic       los;
    logic [1:0] pulses_m1;
  } atspeed_arg_t;

  typedef struct packed {
    logic [7:0]               reserved;
    logic [SHIFT_COUNT_W-1:0] count;
  } count_word_t;

  typedef struct packed {
    logic [7:0] reserved_hi;
    logic [7:0] spacing;
    logic       reserved_lo;
    logic [1:0] pulses_m1;
    logic       los;
    logic       at_speed;
    logic       collect;
    mask_mode_e mask_mode;
  } lbist_arg_t;

  typedef struct packed {
    logic [22:0] reserved;
    logic        update;
  } poll_arg_t;

  typedef struct packed {
    logic [ATTEMPT_W-1:0]  limit;
    logic [INTERVAL_W-1:0] interval;
  } poll_rate_t;

  // Sequencer states
  typedef enum logic [2:0] {
    SEQ_IDLE   = 3'd0,
    SEQ_DECODE = 3'd1,
    SEQ_SEED   = 3'd2,
    SEQ_RECORD = 3'd3,
    SEQ_STOP   = 3'd4,
    SEQ_POLL   = 3'd5,
    SEQ_LBIST  = 3'd6
  } seq_e;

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
  logic         [ PROG_WORDS_W-1:0]                 prog_words_q;
  logic         [ PROG_LINES_W-1:0]                 num_lines_q;
  logic         [      LEVEL_W-1:0]                 start_level_q;
  logic         [     PROG_LEN_W:0]                 end_bytes;
  logic         [ PROG_LINES_W-1:0]                 num_lines;

  // Line buffer
  logic         [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_q;
  logic         [    BUF_LINES-1:0][AXI_DATA_W-1:0] buf_shifted;
  logic         [  BUF_COUNT_W-1:0]                 buf_count_q;
  logic         [  BUF_COUNT_W-1:0]                 fill_slot;
  logic                                             line_take;
  logic                                             line_pop;
  logic         [ PROG_LINES_W-1:0]                 line_index_next;
  logic                                             have_first;
  logic                                             have_second;
  logic         [       PAIR_W-1:0]                 pair;

  // Program CRC
  logic                                             sizing;
  logic                                             crc_clear;
  logic                                             crc_feed;
  logic         [   WORD_SEL_W-1:0]                 base_word_q;
  logic         [   WORD_SEL_W-1:0]                 end_word_q;
  logic         [ PROG_LINES_W-1:0]                 crc_lines_q;
  logic                                             crc_first;
  logic                                             crc_last;
  logic         [   WORD_SEL_W-1:0]                 crc_from;
  logic         [   WORD_SEL_W-1:0]                 crc_to;
  logic         [   LINE_WORDS-1:0]                 crc_mask;
  logic                                             crc_unit_done;
  logic         [       WORD_W-1:0]                 crc_value;
  logic                                             crc_run_q;
  logic                                             crc_known_q;
  logic                                             crc_match_q;
  logic                                             crc_pass_done_q;
  logic                                             crc_ready;
  logic         [       WORD_W-1:0]                 crc_result_q;
  logic                                             crc_end;
  logic                                             end_early;
  logic                                             crc_hold;
  logic                                             crc_error;
  logic                                             end_error;

  // Cursor and sequencer
  seq_e                                             seq_q;
  seq_e                                             seq_d;
  logic         [     CURSOR_W-1:0]                 cursor_q;
  logic         [ PROG_LINES_W-1:0]                 line_index_q;
  logic         [ PROG_WORDS_W-1:0]                 left_q;
  logic         [   WORD_SEL_W-1:0]                 word_sel;
  logic         [        SUM_W-1:0]                 advance_sum;
  logic         [       USED_W-1:0]                 used_words;
  logic                                             advance;
  logic         [INSTR_WORDS_W-1:0]                 advance_words;

  // Decode
  logic         [ WINDOW_WORDS-1:0][    WORD_W-1:0] window;
  instr_t                                           instr;
  port_arg_t                                        port_arg;
  select_arg_t                                      select_arg;
  dcmp_arg_t                                        dcmp_arg;
  shift_arg_t                                       shift_arg;
  atspeed_arg_t                                     atspeed_arg;
  poll_arg_t                                        poll_arg;
  poll_rate_t                                       poll_rate;
  count_word_t                                      count_word;
  count_word_t                                      length_word;
  lbist_arg_t                                       lbist_arg;
  logic                                             count_ok;
  logic         [     WINDOW_W-1:0]                 capture_window;
  logic         [      LINES_W-1:0]                 pattern_lines;
  logic         [INSTR_WORDS_W-1:0]                 instr_words;
  logic         [INSTR_WORDS_W-1:0]                 instr_need;
  logic                                             head_ok;
  logic                                             ext_ok;
  logic                                             instr_step;
  logic                                             instr_op;
  logic                                             instr_mark;
  logic                                             instr_poll;
  logic                                             instr_prpg;
  logic                                             decode_go;
  logic                                             words_here;
  logic                                             need_ok;
  logic                                             left_zero;
  logic                                             room;
  logic                                             length_error;
  logic                                             illegal_error;
  logic                                             error_push;
  logic                                             decode_fire;
  logic                                             seed_fire;
  logic                                             poll_fire;
  logic                                             is_shift;
  logic                                             is_los;
  logic                                             is_lbist;
  logic                                             no_stim;
  logic         [    STREAMS_W-1:0]                 streams;
  logic         [   REC_BITS_W-1:0]                 record_bits;
  logic         [   REC_BITS_W-1:0]                 expect_offset;
  logic                                             fast_fit;
  step_t                                            decode_step;

  // Port state
  port_cfg_t                                        cfg_q;
  logic         [       PORT_W-1:0]                 static_mask_q;
  logic         [    PATTERN_W-1:0]                 pattern_q;
  logic         [      COUNT_W-1:0]                 tag_q;
  logic         [         PC_W-1:0]                 pc_q;

  // Current SHIFT and its records
  logic         [SHIFT_COUNT_W-1:0]                 shift_count_q;
  logic                                             shift_rsp_q;
  logic                                             shift_collect_q;
  logic                                             shift_prpg_q;
  logic         [    STREAMS_W-1:0]                 shift_streams_q;
  logic         [ PROG_WORDS_W-1:0]                 shift_left_q;
  logic                                             shift_pending_q;
  logic                                             shift_fast_q;
  logic         [SHIFT_COUNT_W-1:0]                 rec_left_q;
  logic         [   REC_BITS_W-1:0]                 rec_bits_q;
  logic                                             rec_fill_q;
  logic         [       PORT_W-1:0]                 rec_fill_value_q;
  logic                                             rec_expect_q;
  mask_mode_e                                       rec_mask_mode_q;
  logic         [   REC_BITS_W-1:0]                 rec_expect_offset_q;
  logic         [   REC_BITS_W-1:0]                 rec_mask_offset_q;
  logic         [        SUM_W-1:0]                 rec_sum;
  logic         [        SUM_W-1:0]                 rec_sum_up;
  logic         [        SUM_W-1:0]                 rec_end_bit;
  logic         [       USED_W-1:0]                 rec_words;
  logic                                             rec_last;
  logic                                             rec_have;
  logic                                             rec_fire;

  // Data length check of a SHIFT
  logic         [ CHECK_STAGES-1:0]                 check_valid_q;
  logic         [ CHECK_STAGES-1:0]                 check_fast_q;
  logic         [    PRODUCT_W-1:0]                 product_q;
  logic         [    STREAMS_W-1:0]                 product_streams_q;
  logic         [ PROG_WORDS_W-1:0]                 product_left_q;
  logic         [  DATA_BITS_W-1:0]                 data_bits_q;
  logic         [ PROG_WORDS_W-1:0]                 data_left_q;
  logic                                             fits_q;
  logic                                             slow_done_q;
  logic                                             shift_ready;
  logic                                             shift_fits;
  logic                                             shift_push;
  step_t                                            shift_step;

  // POLL register
  poll_param_t                                      poll_param_q;
  logic         [SHIFT_COUNT_W-1:0]                 poll_count_q;
  logic                                             poll_busy_q;
  logic                                             poll_push;
  step_t                                            poll_step;

  // PRPG register and LBIST blocks
  prpg_param_t                                      prpg_param_q;
  logic                                             prpg_pending_q;
  logic                                             prpg_busy_q;
  logic                                             seed_prpg_q;
  logic                                             lbist_busy;
  logic                                             lbist_window_wait;
  logic                                             lbist_window_fire;
  logic                                             lbist_push;
  step_t                                            lbist_step;
  logic                                             lbist_issue;
  logic                                             lbist_done;
  logic                                             lbist_error;
  logic                                             real_push;

  // Queue side
  logic                                             out_busy;
  logic                                             step_push;
  step_t                                            step_value;
  logic                                             step_room;
  logic                                             rec_push;
  record_t                                          rec_value;
  logic                                             rec_inflight;
  logic                                             rec_credit;
  logic                                             op_push;
  rsp_op_t                                          op_value;
  logic                                             op_room;
  logic                                             rel_push;
  logic         [        REL_W-1:0]                 rel_lines;
  logic         [        REL_W-1:0]                 rel_level;
  logic                                             rel_room;
  logic         [          REL_W:0]                 rel_ahead;
  logic                                             rel_holds;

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
  assign line_ready_o = verify_i || ((seq_q != SEQ_IDLE) && (buf_count_q != BUF_COUNT_W'(BUF_LINES)));
  assign line_take = line_valid_i && line_ready_o && !verify_i;
  assign fill_slot = buf_count_q - BUF_COUNT_W'(line_pop);
  assign have_first = (buf_count_q != '0);
  assign have_second = (buf_count_q >= BUF_COUNT_W'(2));
  assign buf_shifted = {{AXI_DATA_W{1'b0}}, buf_q[BUF_LINES-1:1]};
  assign pair = {buf_q[1], buf_q[0]};

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < BUF_LINES; i++) begin
      if (line_take && (fill_slot == BUF_COUNT_W'(i))) begin
        buf_q[i] <= line_data_i;
      end else if (line_pop) begin
        buf_q[i] <= buf_shifted[i];
      end
    end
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

  // Select the words at the cursor
  assign word_sel       = cursor_q[CURSOR_W-1:BIT_SEL_W];
  assign window         = (WINDOW_WORDS * WORD_W)'(pair >> {word_sel, BIT_SEL_W'(0)});
  assign instr          = window[0];
  assign port_arg       = instr.operand;
  assign select_arg     = instr.operand;
  assign dcmp_arg       = instr.operand;
  assign shift_arg      = instr.operand;
  assign atspeed_arg    = instr.operand;
  assign poll_arg       = instr.operand;
  assign poll_rate      = window[2];
  assign count_word     = window[1];
  assign length_word    = window[2];
  assign lbist_arg      = instr.operand;
  assign capture_window = window[1][WINDOW_W-1:0];
  assign pattern_lines  = window[1][LINES_W-1:0];
  assign count_ok       = (count_word.reserved == '0) && (count_word.count != '0);

  // Classify the instruction
  always_comb begin
    instr_words = INSTR_WORDS_W'(1);
    instr_need  = INSTR_WORDS_W'(1);
    head_ok     = 1'b0;
    ext_ok      = 1'b1;
    instr_step  = 1'b0;
    instr_op    = 1'b0;
    instr_mark  = 1'b0;
    instr_poll  = 1'b0;
    instr_prpg  = 1'b0;
    case (instr.opcode)
      OP_PORT: begin
        head_ok = (port_arg.reserved_hi == '0) && (port_arg.reserved_lo == '0)
                  && (32'(port_arg.width_m1) < MAX_PORT_W)
                  && (port_arg.parallel || (port_arg.width_m1 == '0))
                  && (port_arg.div_m1 != '0);
      end
      OP_SELECT: begin
        head_ok = (select_arg.reserved == '0);
      end
      OP_DCMP: begin
        head_ok = (dcmp_arg.reserved_hi == '0) && (dcmp_arg.reserved_lo == '0);
      end
      OP_MASK: begin
        instr_words = INSTR_WORDS_W'(2);
        instr_need  = INSTR_WORDS_W'(2);
        head_ok     = (instr.operand == '0);
      end
      OP_SHIFT: begin
        instr_words = INSTR_WORDS_W'(2) + INSTR_WORDS_W'(shift_arg.stim_fill);
        instr_need  = instr_words;
        head_ok     = (shift_arg.reserved == '0) && !(shift_arg.stim_fill && shift_arg.prpg);
        ext_ok      = count_ok;
      end
      OP_LBIST: begin
        instr_words = INSTR_WORDS_W'(3);
        instr_need = INSTR_WORDS_W'(4);
        head_ok     = (lbist_arg.reserved_hi == '0) && !lbist_arg.reserved_lo && !lbist_arg.los
                      && (lbist_arg.mask_mode != MASK_STREAM);
        ext_ok = count_ok && (length_word.reserved == '0) && (length_word.count != '0);
      end
      OP_PRPG: begin
        instr_words = INSTR_WORDS_W'(3);
        instr_need  = INSTR_WORDS_W'(5);
        head_ok     = (instr.operand == '0);
        instr_prpg  = 1'b1;
      end
      OP_CAPTURE, OP_UPDATE, OP_END: begin
        head_ok    = (instr.operand == '0);
        instr_step = 1'b1;
      end
      OP_ATSPEED: begin
        instr_words = INSTR_WORDS_W'(2);
        instr_need  = INSTR_WORDS_W'(2) + INSTR_WORDS_W'(atspeed_arg.los);
        head_ok     = (atspeed_arg.reserved_hi == '0) && (atspeed_arg.reserved_lo == '0);
        ext_ok      = (capture_window >= WINDOW_W'(MIN_WINDOW));
        instr_step  = 1'b1;
      end
      OP_IDLE: begin
        head_ok    = (instr.operand != '0);
        instr_step = 1'b1;
      end
      OP_POLL: begin
        instr_words = INSTR_WORDS_W'(3);
        instr_need  = INSTR_WORDS_W'(6);
        head_ok     = (poll_arg.reserved == '0);
        ext_ok      = count_ok && (poll_rate.limit != '0);
        instr_poll  = 1'b1;
      end
      OP_PATTERN: begin
        instr_words = INSTR_WORDS_W'(2);
        instr_need  = INSTR_WORDS_W'(2);
        head_ok     = 1'b1;
        instr_step  = 1'b1;
        instr_mark  = 1'b1;
      end
      OP_MISR: begin
        instr_words = INSTR_WORDS_W'(3);
        instr_need  = INSTR_WORDS_W'(5);
        head_ok     = (instr.operand == '0);
        instr_op    = 1'b1;
      end
      OP_CHECK: begin
        instr_words = INSTR_WORDS_W'(3);
        instr_need  = INSTR_WORDS_W'(3);
        head_ok     = (instr.operand == '0);
        instr_op    = 1'b1;
      end
      default: begin
        head_ok = 1'b0;
      end
    endcase
  end

  // Decide the decode cycle
  // The header is checked first, then the word count against PROG_LEN, then
  // the extension words, so each bad program has one cause.
  assign decode_go = (seq_q == SEQ_DECODE) && !shift_pending_q && !out_busy && !crc_hold;
  assign left_zero = (left_q == '0);
  assign need_ok = (left_q >= PROG_WORDS_W'(instr_need));
  assign words_here = ((32'(word_sel) + 32'(instr_words)) <= LINE_WORDS) ? have_first : have_second;
  assign room = (!instr_step || step_room) && (!instr_op || op_room) && (!instr_mark || rel_room)
                && (!instr_poll || (step_room && !poll_busy_q)) && (!instr_prpg || !prpg_busy_q);
  assign length_error = decode_go && (left_zero || (have_first && head_ok && !need_ok));
  assign illegal_error = decode_go && !left_zero && have_first
                         && (!head_ok || (need_ok && words_here && !ext_ok));
  assign end_error = decode_go && !left_zero && have_first && end_early;
  assign crc_error = decode_go && !left_zero && have_first && crc_end && !end_early && !crc_match_q;
  assign error_push = (length_error || illegal_error || end_error || crc_error) && step_room;
  assign decode_fire   = decode_go && !left_zero && have_first && head_ok && need_ok
                         && words_here && ext_ok && room && !end_error && !crc_error;
  assign seed_fire     = (seq_q == SEQ_SEED) && !out_busy && (seed_prpg_q || op_room)
                         && (((32'(word_sel) + 2) <= LINE_WORDS) ? have_first : have_second);
  assign lbist_window_fire = (seq_q == SEQ_LBIST) && lbist_window_wait && !out_busy && have_first;
  assign poll_fire     = (seq_q == SEQ_POLL) && !out_busy && step_room
                         && (((32'(word_sel) + 3) <= LINE_WORDS) ? have_first : have_second);

  // Size the records of a SHIFT or an LOS capture
  assign is_shift = (instr.opcode == OP_SHIFT);
  assign is_los = (instr.opcode == OP_ATSPEED) && atspeed_arg.los;
  assign is_lbist = (instr.opcode == OP_LBIST);
  assign no_stim = shift_arg.stim_fill || shift_arg.prpg;
  assign streams  = is_los ? STREAMS_W'(1)
                  : STREAMS_W'(!no_stim) + STREAMS_W'(shift_arg.expect_data)
                    + STREAMS_W'(shift_arg.mask_mode == MASK_STREAM);

  always_comb begin
    unique case (streams)
      STREAMS_W'(0): record_bits = '0;
      STREAMS_W'(1): record_bits = REC_BITS_W'(cfg_q.width);
      STREAMS_W'(2): record_bits = REC_BITS_W'({cfg_q.width, 1'b0});
      default:       record_bits = REC_BITS_W'(cfg_q.width) + REC_BITS_W'({cfg_q.width, 1'b0});
    endcase
  end

  assign expect_offset = no_stim ? '0 : REC_BITS_W'(cfg_q.width);

  // Records of at most 128 bits each fit if count < left / 4, which needs no
  // multiply; otherwise the exact check decides a few cycles later.
  assign fast_fit = (record_bits == '0) || (32'(count_word.count) < 32'(left_q >> 2));

  // Build the decoded step
  always_comb begin
    decode_step         = '0;
    decode_step.kind    = STEP_END;
    decode_step.port    = cfg_q;
    decode_step.pattern = pattern_q;
    decode_step.error   = CAUSE_DONE;
    if (length_error || illegal_error) begin
      decode_step.kind  = STEP_ERROR;
      decode_step.error = length_error ? CAUSE_LENGTH_ERROR : CAUSE_ILLEGAL_INSTR;
    end else if (end_error || crc_error) begin
      decode_step.kind  = STEP_ERROR;
      decode_step.error = end_error ? CAUSE_LENGTH_ERROR : CAUSE_CRC_ERROR;
    end else begin
      case (instr.opcode)
        OP_CAPTURE: begin
          decode_step.kind = STEP_CAPTURE;
        end
        OP_UPDATE: begin
          decode_step.kind = STEP_UPDATE;
        end
        OP_IDLE: begin
          decode_step.kind  = STEP_IDLE;
          decode_step.count = instr.operand;
        end
        OP_ATSPEED: begin
          decode_step.kind    = STEP_ATSPEED;
          decode_step.pulses  = atspeed_arg.pulses_m1;
          decode_step.los     = atspeed_arg.los;
          decode_step.spacing = atspeed_arg.spacing;
          decode_step.window  = capture_window;
        end
        OP_PATTERN: begin
          decode_step.kind    = STEP_BOUNDARY;
          decode_step.pattern = instr.operand;
        end
        default: begin
          decode_step.kind = STEP_END;
        end
      endcase
    end
  end

  // Issue records
  assign rec_sum = SUM_W'(cursor_q) + SUM_W'(rec_bits_q);
  assign rec_last = (rec_left_q == SHIFT_COUNT_W'(1));
  assign rec_sum_up = (rec_last && (rec_sum[BIT_SEL_W-1:0] != '0))
                      ? {rec_sum[SUM_W-1:BIT_SEL_W] + 1'b1, BIT_SEL_W'(0)} : rec_sum;

  // Count the words a record uses from its bit offset in the word, which
  // needs no cursor sum, and round the last record of a SHIFT up
  assign rec_end_bit = SUM_W'(cursor_q[BIT_SEL_W-1:0]) + SUM_W'(rec_bits_q)
                       + (rec_last ? SUM_W'(WORD_W - 1) : '0);
  assign rec_words = USED_W'(rec_end_bit >> BIT_SEL_W);

  assign rec_have   = ((rec_bits_q == '0) || have_first)
                      && ((rec_sum <= SUM_W'(AXI_DATA_W)) || have_second);
  assign rec_fire = (seq_q == SEQ_RECORD) && !out_busy && rec_credit && rec_have;

  // Feed every program line taken to the CRC
  assign crc_clear = sizing || flush_i;
  assign crc_feed = line_valid_i && line_ready_o && !crc_clear && (verify_i || crc_run_q)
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
                     && (crc_unit_done || ((num_lines_q == '0) && (crc_run_q || verify_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_run_q       <= 1'b0;
      crc_known_q     <= 1'b0;
      crc_match_q     <= 1'b0;
      crc_pass_done_q <= 1'b0;
    end else if (crc_clear) begin
      crc_run_q       <= job_start_i && crc_en_i;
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
    end else if (crc_ready && verify_i && !flush_i) begin
      crc_result_q <= crc_value;
    end
  end

  assign crc_done_o = crc_pass_done_q && verify_i;
  assign crc_match_o = crc_match_q;
  assign crc_value_o = crc_result_q;

  // Check END against the CRC in a run
  // The END must be the last word, and waits for the last line's fold.
  assign crc_end = crc_run_q && (instr.opcode == OP_END) && (instr.operand == '0);
  assign end_early = crc_end && (left_q != PROG_WORDS_W'(1));
  assign crc_hold = crc_end && have_first && (left_q == PROG_WORDS_W'(1)) && !crc_known_q;

  // Move the cursor
  always_comb begin
    advance_words = '0;
    if (decode_fire) begin
      advance_words = instr_words;
    end else if (seed_fire) begin
      advance_words = INSTR_WORDS_W'(2);
    end else if (poll_fire) begin
      advance_words = INSTR_WORDS_W'(3);
    end else if (lbist_window_fire) begin
      advance_words = INSTR_WORDS_W'(1);
    end
  end

  assign used_words = rec_fire ? rec_words : USED_W'(advance_words);

  assign advance = decode_fire || seed_fire || poll_fire || lbist_window_fire || rec_fire;
  assign advance_sum = rec_fire ? rec_sum_up : SUM_W'(cursor_q) + SUM_W'({advance_words, BIT_SEL_W'(0)});
  assign line_pop = advance && advance_sum[CURSOR_W];

  // Step the sequencer
  always_comb begin
    seq_d = seq_q;
    unique case (seq_q)
      SEQ_DECODE: begin
        if (error_push) begin
          seq_d = SEQ_STOP;
        end else if (decode_fire) begin
          if (is_shift || is_los) begin
            seq_d = SEQ_RECORD;
          end else if ((instr.opcode == OP_MISR) || instr_prpg) begin
            seq_d = SEQ_SEED;
          end else if (is_lbist) begin
            seq_d = SEQ_LBIST;
          end else if (instr_poll) begin
            seq_d = SEQ_POLL;
          end else if (instr.opcode == OP_END) begin
            seq_d = SEQ_STOP;
          end
        end
      end
      SEQ_SEED: begin
        if (seed_fire) begin
          seq_d = SEQ_DECODE;
        end
      end
      SEQ_POLL: begin
        if (poll_fire) begin
          seq_d = SEQ_DECODE;
        end
      end
      SEQ_LBIST: begin
        if (lbist_done) begin
          seq_d = SEQ_DECODE;
        end else if (lbist_error) begin
          seq_d = SEQ_STOP;
        end
      end
      SEQ_RECORD: begin
        if (rec_fire && rec_last) begin
          seq_d = SEQ_DECODE;
        end
      end
      default: begin
        seq_d = seq_q;
      end
    endcase
    if (shift_push && !shift_fits) begin
      seq_d = SEQ_STOP;
    end
    if (job_start_i) begin
      seq_d = SEQ_DECODE;
    end
    if (flush_i || verify_start_i) begin
      seq_d = SEQ_IDLE;
    end
  end

  // Count the next line ahead of the pop, which settles late in the cycle
  assign line_index_next = line_index_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q        <= SEQ_IDLE;
      cursor_q     <= '0;
      line_index_q <= '0;
      left_q       <= '0;
    end else begin
      seq_q <= seq_d;
      if (job_start_i) begin
        cursor_q     <= {prog_base_i[LINE_OFF_W-1:2], BIT_SEL_W'(0)};
        line_index_q <= '0;
        left_q       <= prog_len_i[PROG_LEN_W-1:2];
      end else if (advance) begin
        cursor_q <= advance_sum[CURSOR_W-1:0];
        left_q   <= take_words(left_q, used_words);
        if (line_pop) begin
          line_index_q <= line_index_next;
        end
      end
    end
  end

  // Apply set-up instructions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q         <= '0;
      static_mask_q <= '0;
      pattern_q     <= '0;
      tag_q         <= '0;
      pc_q          <= '0;
    end else if (job_start_i) begin
      cfg_q.parallel    <= 1'b0;
      cfg_q.width       <= WIDTH_W'(1);
      cfg_q.div         <= DIV_W'(2);
      cfg_q.select_wir  <= 1'b0;
      cfg_q.dcmp_level  <= '0;
      cfg_q.dcmp_follow <= '0;
      static_mask_q     <= '0;
      pattern_q         <= '0;
      tag_q             <= '0;
      pc_q              <= '0;
    end else begin
      if (decode_fire || error_push) begin
        pc_q <= PC_W'({prog_words_q - left_q, 2'b00});
      end
      if (decode_fire) begin
        case (instr.opcode)
          OP_PORT: begin
            cfg_q.parallel <= port_arg.parallel;
            cfg_q.width    <= WIDTH_W'(port_arg.width_m1) + 1'b1;
            cfg_q.div      <= DIV_W'(port_arg.div_m1) + 1'b1;
          end
          OP_SELECT: begin
            cfg_q.select_wir <= select_arg.select_wir;
          end
          OP_DCMP: begin
            cfg_q.dcmp_level  <= dcmp_arg.level;
            cfg_q.dcmp_follow <= dcmp_arg.follow;
          end
          OP_MASK: begin
            static_mask_q <= window[1];
          end
          OP_PATTERN: begin
            pattern_q <= instr.operand;
          end
          default: begin
          end
        endcase
      end
      if (shift_push && shift_fits && (shift_rsp_q || shift_collect_q)) begin
        tag_q <= tag_q + COUNT_W'(shift_count_q);
      end else if (lbist_push && lbist_step.respond) begin
        tag_q <= tag_q + COUNT_W'(lbist_step.count);
      end
    end
  end

  // Load the record format of a SHIFT or an LOS capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_left_q          <= '0;
      rec_bits_q          <= '0;
      rec_fill_q          <= 1'b0;
      rec_expect_q        <= 1'b0;
      rec_mask_mode_q     <= MASK_NONE;
      rec_expect_offset_q <= '0;
      rec_mask_offset_q   <= '0;
    end else if (decode_fire && is_shift) begin
      rec_left_q <= count_word.count;
      rec_bits_q <= record_bits;
      rec_fill_q <= no_stim;
      rec_expect_q <= shift_arg.expect_data;
      rec_mask_mode_q <= shift_arg.mask_mode;
      rec_expect_offset_q <= expect_offset;
      rec_mask_offset_q <= expect_offset + (shift_arg.expect_data ? REC_BITS_W'(cfg_q.width) : '0);
    end else if (decode_fire && is_los) begin
      rec_left_q          <= SHIFT_COUNT_W'(1);
      rec_bits_q          <= record_bits;
      rec_fill_q          <= 1'b0;
      rec_expect_q        <= 1'b0;
      rec_mask_mode_q     <= MASK_NONE;
      rec_expect_offset_q <= '0;
      rec_mask_offset_q   <= '0;
    end else if (decode_fire && is_lbist) begin
      rec_fill_q      <= 1'b1;
      rec_expect_q    <= 1'b0;
      rec_mask_mode_q <= lbist_arg.mask_mode;
    end else if (rec_fire) begin
      rec_left_q <= rec_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_fire && (is_lbist || shift_arg.prpg)) begin
      rec_fill_value_q <= '0;
    end else if (decode_fire && is_shift) begin
      rec_fill_value_q <= window[2];
    end
    if (decode_fire && is_shift) begin
      shift_count_q   <= count_word.count;
      shift_rsp_q     <= shift_arg.respond;
      shift_collect_q <= shift_arg.collect;
      shift_prpg_q    <= shift_arg.prpg;
      shift_streams_q <= streams;
      shift_left_q    <= take_words(left_q, USED_W'(instr_words));
    end
  end

  // Check the data length of a SHIFT
  // Stage 0 is the decode register set, read in the cycle after the decode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q   <= '0;
      check_fast_q    <= '0;
      shift_pending_q <= 1'b0;
      shift_fast_q    <= 1'b0;
      slow_done_q     <= 1'b0;
      fits_q          <= 1'b0;
    end else if (job_start_i || flush_i) begin
      check_valid_q   <= '0;
      check_fast_q    <= '0;
      shift_pending_q <= 1'b0;
      shift_fast_q    <= 1'b0;
      slow_done_q     <= 1'b0;
    end else begin
      check_valid_q <= {check_valid_q[CHECK_STAGES-2:0], decode_fire && is_shift};
      check_fast_q  <= {check_fast_q[CHECK_STAGES-2:0], decode_fire && is_shift && fast_fit};
      if (check_valid_q[CHECK_STAGES-1]) begin
        fits_q <= (data_bits_q <= DATA_BITS_W'({data_left_q, BIT_SEL_W'(0)}));
        if (!check_fast_q[CHECK_STAGES-1]) begin
          slow_done_q <= 1'b1;
        end
      end
      if (decode_fire && is_shift) begin
        shift_pending_q <= 1'b1;
        shift_fast_q    <= fast_fit;
      end else if (shift_push) begin
        shift_pending_q <= 1'b0;
        slow_done_q     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (check_valid_q[0]) begin
      product_q         <= PRODUCT_W'(shift_count_q) * PRODUCT_W'(cfg_q.width);
      product_streams_q <= shift_streams_q;
      product_left_q    <= shift_left_q;
    end
    if (check_valid_q[1]) begin
      data_bits_q <= (product_streams_q[0] ? DATA_BITS_W'(product_q) : '0)
                     + (product_streams_q[1] ? DATA_BITS_W'({product_q, 1'b0}) : '0);
      data_left_q <= product_left_q;
    end
  end

  // Push the SHIFT step once its data is known to fit
  assign shift_ready = shift_pending_q && (shift_fast_q || slow_done_q);
  assign shift_fits  = shift_fast_q || fits_q;
  assign shift_push  = shift_ready && step_room && !out_busy;

  always_comb begin
    shift_step         = '0;
    shift_step.kind    = shift_fits ? STEP_SHIFT : STEP_ERROR;
    shift_step.port    = cfg_q;
    shift_step.pattern = pattern_q;
    shift_step.count   = shift_count_q;
    shift_step.respond = shift_rsp_q;
    shift_step.collect = shift_collect_q;
    shift_step.prpg    = shift_fits && shift_prpg_q;
    shift_step.error   = shift_fits ? CAUSE_DONE : CAUSE_LENGTH_ERROR;
  end

  // Fill the POLL register over the two decode cycles
  // The step goes out with the second half, so the port engine can never take
  // it before FILL, EXPECT and MASK are in place.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_param_q <= '0;
    end else begin
      if (decode_fire && instr_poll) begin
        poll_param_q.interval <= poll_rate.interval;
        poll_param_q.limit    <= poll_rate.limit;
        poll_param_q.update   <= poll_arg.update;
      end
      if (poll_fire) begin
        poll_param_q.fill        <= window[0];
        poll_param_q.expect_bits <= window[1];
        poll_param_q.mask        <= window[2];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (decode_fire && instr_poll) begin
      poll_count_q <= count_word.count;
    end
  end

  // Hold the register until the port engine takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll_busy_q <= 1'b0;
    end else if (job_start_i || flush_i) begin
      poll_busy_q <= 1'b0;
    end else if (poll_push) begin
      poll_busy_q <= 1'b1;
    end else if (poll_taken_i) begin
      poll_busy_q <= 1'b0;
    end
  end

  assign poll_push = poll_fire;

  always_comb begin
    poll_step         = '0;
    poll_step.kind    = STEP_POLL;
    poll_step.port    = cfg_q;
    poll_step.pattern = pattern_q;
    poll_step.count   = poll_count_q;
    poll_step.error   = CAUSE_DONE;
  end

  // Fill the PRPG register over the two decode cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_param_q <= '0;
    end else begin
      if (decode_fire && instr_prpg) begin
        prpg_param_q.taps <= {window[2], window[1]};
      end
      if (seed_fire && seed_prpg_q) begin
        prpg_param_q.seed <= {window[1], window[0]};
      end
    end
  end

  // Mark the next step, then hold the register until the port engine takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_prpg_q    <= 1'b0;
      prpg_pending_q <= 1'b0;
      prpg_busy_q    <= 1'b0;
    end else if (job_start_i || flush_i) begin
      seed_prpg_q    <= 1'b0;
      prpg_pending_q <= 1'b0;
      prpg_busy_q    <= 1'b0;
    end else begin
      if (decode_fire) begin
        seed_prpg_q <= instr_prpg;
      end
      if (seed_fire && seed_prpg_q) begin
        prpg_pending_q <= 1'b1;
      end else if (real_push) begin
        prpg_pending_q <= 1'b0;
      end
      if (real_push && prpg_pending_q) begin
        prpg_busy_q <= 1'b1;
      end else if (prpg_taken_i) begin
        prpg_busy_q <= 1'b0;
      end
    end
  end

  sgi_lbist u_lbist (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (job_start_i || flush_i || verify_start_i),
      .load_i       (decode_fire && is_lbist),
      .collect_i    (lbist_arg.collect),
      .at_speed_i   (lbist_arg.at_speed),
      .pulses_i     (lbist_arg.pulses_m1),
      .spacing_i    (lbist_arg.spacing),
      .patterns_i   (count_word.count),
      .length_i     (length_word.count),
      .window_take_i(lbist_window_fire),
      .window_i     (window[0][WINDOW_W-1:0]),
      .window_wait_o(lbist_window_wait),
      .port_i       (cfg_q),
      .pattern_i    (pattern_q),
      .step_room_i  (step_room && !out_busy),
      .rec_credit_i (rec_credit && !out_busy),
      .step_push_o  (lbist_push),
      .step_o       (lbist_step),
      .rec_issue_o  (lbist_issue),
      .busy_o       (lbist_busy),
      .done_o       (lbist_done),
      .error_o      (lbist_error)
  );

  // Test the start rule of a PATTERN in its decode cycle
  // C - P is taken from registers, so the line count from the window meets
  // only a compare on its way to the release register.
  assign rel_ahead = (REL_W + 1)'(committed_i) - (REL_W + 1)'(line_index_q);
  always_comb begin
    rel_holds = committed_i >= num_lines_q;
    if (!rel_ahead[REL_W]) begin
      rel_holds |= (rel_ahead[REL_W-1:0] >= REL_W'(pattern_lines));
      rel_holds |= (rel_ahead[REL_W-1:0] >= REL_W'(start_level_q));
    end
  end

  // Feed the queues
  assign step_push  = shift_push || error_push || poll_push || lbist_push || (decode_fire && instr_step);
  assign real_push = step_push && (step_value.kind != STEP_BOUNDARY);

  always_comb begin
    step_value = shift_push ? shift_step : (poll_push ? poll_step : decode_step);
    if (lbist_push) begin
      step_value = lbist_step;
    end
    step_value.prpg_load = prpg_pending_q && (step_value.kind != STEP_BOUNDARY);
  end

  assign op_push   = (seed_fire && !seed_prpg_q) || (decode_fire && instr_op);
  assign rel_push  = decode_fire && instr_mark;
  assign rel_lines = REL_W'(line_index_q) + REL_W'(pattern_lines);
  assign rel_level = REL_W'(line_index_q) + REL_W'(start_level_q);

  always_comb begin
    op_value         = '0;
    op_value.pattern = pattern_q;
    op_value.tag     = tag_q;
    if (seed_fire) begin
      op_value.op  = RSP_SEED;
      op_value.arg = {window[1], window[0]};
    end else begin
      op_value.op  = (instr.opcode == OP_MISR) ? RSP_TAPS : RSP_CHECK;
      op_value.arg = {window[2], window[1]};
    end
  end

  sgi_interp_extract u_extract (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .issue_i        (rec_fire || lbist_issue),
      .pair_i         (pair),
      .offset_i       (cursor_q),
      .width_i        (cfg_q.width),
      .stim_fill_i    (rec_fill_q),
      .fill_i         (rec_fill_value_q),
      .expect_i       (rec_expect_q),
      .mask_mode_i    (rec_mask_mode_q),
      .static_mask_i  (static_mask_q),
      .expect_offset_i(rec_expect_offset_q),
      .mask_offset_i  (rec_mask_offset_q),
      .push_o         (rec_push),
      .rec_o          (rec_value)
  );

  assign rec_inflight = rec_push;

  sgi_interp_out #(
      .STEP_DEPTH(STEP_DEPTH),
      .REC_DEPTH (REC_DEPTH),
      .OP_DEPTH  (OP_DEPTH),
      .REL_DEPTH (REL_DEPTH)
  ) u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start_i),
      .flush_i          (flush_i),
      .num_lines_i      (num_lines_q),
      .committed_i      (committed_i),
      .busy_o           (out_busy),
      .step_push_i      (step_push),
      .step_i           (step_value),
      .step_room_o      (step_room),
      .rec_push_i       (rec_push),
      .rec_i            (rec_value),
      .rec_inflight_i   (rec_inflight),
      .rec_credit_o     (rec_credit),
      .op_push_i        (op_push),
      .op_i             (op_value),
      .op_room_o        (op_room),
      .rel_push_i       (rel_push),
      .rel_lines_i      (rel_lines),
      .rel_level_i      (rel_level),
      .rel_holds_i      (rel_holds),
      .rel_room_o       (rel_room),
      .step_valid_o     (step_valid_o),
      .step_o           (step_o),
      .step_ready_i     (step_ready_i),
      .rec_valid_o      (rec_valid_o),
      .rec_o            (rec_o),
      .rec_ready_i      (rec_ready_i),
      .op_valid_o       (op_valid_o),
      .op_o             (op_o),
      .op_ready_i       (op_ready_i),
      .pattern_release_o(pattern_release_o),
      .ready_o          (ready_o)
  );

  assign pc_o         = pc_q;
  assign poll_param_o = poll_param_q;
  assign prpg_param_o = prpg_param_q;

  `SGI_ASSERT_KNOWN(job_start_known_a, job_start_i)
  `SGI_ASSERT_KNOWN(flush_known_a, flush_i)
  `SGI_ASSERT_KNOWN(line_valid_known_a, line_valid_i)
  `SGI_ASSERT_KNOWN(poll_taken_known_a, poll_taken_i)
  `SGI_ASSERT(start_flush_apart_a, !(job_start_i && flush_i))
  `SGI_ASSERT(line_known_a, line_take |-> !$isunknown(line_data_i))
  `SGI_ASSERT(one_advance_a, $onehot0({decode_fire, seed_fire, poll_fire, lbist_window_fire,
                                       rec_fire, lbist_issue}))
  `SGI_ASSERT(one_step_source_a, $onehot0({shift_push, error_push, poll_push, lbist_push,
                                           decode_fire && instr_step}))
  `SGI_ASSERT(pop_has_line_a, line_pop |-> have_first)
  `SGI_ASSERT(reads_committed_a, (seq_q == SEQ_DECODE) |-> (committed_i >= line_index_q))
  `SGI_ASSERT(buffer_range_a, 32'(buf_count_q) <= BUF_LINES)
  `SGI_ASSERT(used_words_a,
              advance |-> 32'(used_words) == 32'(advance_sum >> BIT_SEL_W) - 32'(word_sel))
  `SGI_ASSERT(record_count_a, (seq_q == SEQ_RECORD) |-> (rec_left_q != '0))
  `SGI_ASSERT(fast_is_exact_a,
              check_valid_q[CHECK_STAGES-1] && check_fast_q[CHECK_STAGES-1] |=> fits_q)
  `SGI_ASSERT(format_stable_a, rec_fire && !flush_i |=> $stable(cfg_q.width) && $stable(rec_fill_q)
                               && $stable(rec_fill_value_q) && $stable(rec_expect_q) && $stable
                               (rec_mask_mode_q) && $stable(static_mask_q) && $stable
                               (rec_expect_offset_q) && $stable(rec_mask_offset_q))
  `SGI_ASSERT(stop_is_quiet_a, (seq_q == SEQ_STOP) |-> !advance && !op_push && !rel_push)
  `SGI_ASSERT(idle_is_quiet_a, (seq_q == SEQ_IDLE) |-> !step_push && !rec_fire && !op_push)
  `SGI_ASSERT(pc_known_a, !$isunknown(pc_o))

  // Program CRC
  `SGI_ASSERT_KNOWN(verify_known_a, {verify_i, verify_start_i})
  `SGI_ASSERT(verify_start_apart_a, !(verify_start_i && (job_start_i || flush_i)))
  `SGI_ASSERT(run_not_in_pass_a, verify_i |-> !job_start_i)
  `SGI_ASSERT(
      pass_decodes_nothing_a,
      verify_i |-> !line_take && !advance && !step_push && !rec_fire && !op_push && !rel_push)
  `SGI_ASSERT(pass_sequencer_idle_a, verify_i && !verify_start_i |-> (seq_q == SEQ_IDLE))
  `SGI_ASSERT(compare_at_last_word_a,
              crc_error || (decode_fire && crc_end) |-> crc_known_q && (left_q == PROG_WORDS_W'(1)))
  `SGI_ASSERT(compare_in_run_a, crc_error || end_error |-> crc_run_q)
  `SGI_ASSERT(one_error_a, $onehot0({length_error, illegal_error, end_error, crc_error}))
  `SGI_ASSERT(feed_in_program_a, crc_feed |-> (crc_lines_q < num_lines_q))
  `SGI_ASSERT(pass_done_known_a, crc_done_o |-> !$isunknown({crc_match_o, crc_value_o}))

  // POLL register
  `SGI_ASSERT(poll_decode_free_a, decode_fire && instr_poll |-> !poll_busy_q)
  `SGI_ASSERT(poll_taken_busy_a, poll_taken_i |-> poll_busy_q)
  `SGI_ASSERT(poll_held_stable_a, poll_busy_q |=> $stable(poll_param_q))
  `SGI_ASSERT(poll_second_free_a, (seq_q == SEQ_POLL) |-> !poll_busy_q)
  `SGI_ASSERT(poll_step_legal_a, poll_push |-> (poll_count_q != '0) && (poll_param_q.limit != '0))
  `SGI_ASSERT(poll_known_a, !$isunknown({poll_busy_q, poll_param_o}))

  // PRPG register and LBIST blocks
  `SGI_ASSERT_KNOWN(prpg_taken_known_a, prpg_taken_i)
  `SGI_ASSERT(prpg_decode_free_a, decode_fire && instr_prpg |-> !prpg_busy_q)
  `SGI_ASSERT(prpg_source_shift_a, step_push && step_value.prpg |-> (step_value.kind == STEP_SHIFT))
  `SGI_ASSERT(prpg_taken_busy_a, prpg_taken_i |-> prpg_busy_q)
  `SGI_ASSERT(prpg_held_stable_a, prpg_busy_q |=> $stable(prpg_param_q))
  `SGI_ASSERT(lbist_busy_a, lbist_busy == (seq_q == SEQ_LBIST))
  `SGI_ASSERT(lbist_in_turn_a,
              lbist_push || lbist_issue || lbist_window_fire |-> (seq_q == SEQ_LBIST))
  `SGI_ASSERT(
      lbist_records_plain_a,
      lbist_issue |-> rec_fill_q && (rec_fill_value_q == '0) && !rec_expect_q && (rec_mask_mode_q != MASK_STREAM))

endmodule
