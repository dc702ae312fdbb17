// Compare and diagnosis

`include "sgi_assert.svh"

module sgi_cmp
  import sgi_pkg::*;
#(
    parameter int unsigned CHANNEL = 0
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        job_start_i,
    input resolution_e mode_i,

    // Sampled responses, no back-pressure
    input logic  beat_valid_i,
    input beat_t beat_i,

    // Response operations from the interpreter
    input  logic    op_valid_i,
    input  rsp_op_t op_i,
    output logic    op_ready_o,

    // MISR
    output logic              misr_taps_load_o,
    output logic              misr_seed_load_o,
    output logic [MISR_W-1:0] misr_value_o,
    output logic              misr_step_o,
    output logic [PORT_W-1:0] misr_data_o,
    input  logic [MISR_W-1:0] misr_sig_i,

    // Fail records, no back-pressure
    output logic      rec_valid_o,
    output fail_rec_t rec_o,

    output verdict_e               verdict_o,
    output logic     [COUNT_W-1:0] fail_count_o,
    output logic                   idle_o
);

  localparam int unsigned BEAT_DEPTH = 4;
  localparam int unsigned OP_DEPTH = 4;
  localparam int unsigned BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned BEAT_FILL_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned OP_PTR_W = $clog2(OP_DEPTH);
  localparam int unsigned OP_FILL_W = $clog2(OP_DEPTH + 1);
  localparam logic [3:0] CHANNEL_ID = 4'(CHANNEL);

  // Beat queue
  beat_t                         beat_mem_q    [BEAT_DEPTH];
  logic        [ BEAT_PTR_W-1:0] beat_wr_q;
  logic        [ BEAT_PTR_W-1:0] beat_rd_q;
  logic        [BEAT_FILL_W-1:0] beat_fill_q;
  logic                          beat_push;
  logic                          beat_pop;
  beat_t                         beat_head;

  // Operation queue
  rsp_op_t                       op_mem_q      [  OP_DEPTH];
  logic        [   OP_PTR_W-1:0] op_wr_q;
  logic        [   OP_PTR_W-1:0] op_rd_q;
  logic        [  OP_FILL_W-1:0] op_fill_q;
  logic                          op_push;
  logic                          op_pop;
  rsp_op_t                       op_head;

  // Issue
  logic        [    COUNT_W-1:0] beats_taken_q;
  logic                          op_due;
  resolution_e                   mode_q;

  // Execute stage
  logic                          ex_valid_q;
  logic                          ex_is_beat_q;
  beat_t                         ex_beat_q;
  rsp_op_e                       ex_op_q;
  logic        [     MISR_W-1:0] ex_arg_q;
  logic        [  PATTERN_W-1:0] ex_pattern_q;
  logic        [     MISR_W-1:0] seed_q;
  logic                          ex_beat;
  logic                          ex_taps;
  logic                          ex_seed;
  logic                          ex_check;
  logic        [     PORT_W-1:0] fail_lanes;
  logic                          check_fail;
  logic                          bit_fail;

  // Report stage
  logic                          fail_q;
  logic                          failed_q;
  logic        [    COUNT_W-1:0] fail_count_q;
  logic                          rec_valid_q;
  fail_rec_t                     rec_q;

  // Issue an operation at its tag, else a beat. The interpreter queues an operation before
  // the port engine can produce the beat behind it, so the operation is always here in time.
  assign beat_head = beat_mem_q[beat_rd_q];
  assign op_head = op_mem_q[op_rd_q];
  assign op_due = (op_fill_q != '0) && (op_head.tag == beats_taken_q);

  assign op_pop = op_due && !job_start_i;
  assign beat_pop = !op_due && (beat_fill_q != '0) && !job_start_i;

  assign beat_push = beat_valid_i && !job_start_i;
  assign op_ready_o = (op_fill_q != OP_FILL_W'(OP_DEPTH)) && !job_start_i;
  assign op_push = op_valid_i && op_ready_o;

  // Store queued beats and operations
  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      beat_mem_q[beat_wr_q] <= beat_i;
    end
    if (op_push) begin
      op_mem_q[op_wr_q] <= op_i;
    end
  end

  // Advance queue pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_wr_q   <= '0;
      beat_rd_q   <= '0;
      beat_fill_q <= '0;
      op_wr_q     <= '0;
      op_rd_q     <= '0;
      op_fill_q   <= '0;
    end else if (job_start_i) begin
      beat_wr_q   <= '0;
      beat_rd_q   <= '0;
      beat_fill_q <= '0;
      op_wr_q     <= '0;
      op_rd_q     <= '0;
      op_fill_q   <= '0;
    end else begin
      if (beat_push) begin
        beat_wr_q <= beat_wr_q + 1'b1;
      end
      if (beat_pop) begin
        beat_rd_q <= beat_rd_q + 1'b1;
      end
      beat_fill_q <= beat_fill_q + BEAT_FILL_W'(beat_push) - BEAT_FILL_W'(beat_pop);
      if (op_push) begin
        op_wr_q <= op_wr_q + 1'b1;
      end
      if (op_pop) begin
        op_rd_q <= op_rd_q + 1'b1;
      end
      op_fill_q <= op_fill_q + OP_FILL_W'(op_push) - OP_FILL_W'(op_pop);
    end
  end

  // Count beats and latch the mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_taken_q <= '0;
      mode_q        <= RES_CORE;
    end else if (job_start_i) begin
      beats_taken_q <= '0;
      mode_q        <= mode_i;
    end else if (beat_pop) begin
      beats_taken_q <= beats_taken_q + 1'b1;
    end
  end

  // Hand the issued item to the execute stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ex_valid_q   <= 1'b0;
      ex_is_beat_q <= 1'b0;
    end else begin
      ex_valid_q   <= op_pop || beat_pop;
      ex_is_beat_q <= beat_pop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_pop) begin
      ex_beat_q <= beat_head;
    end
    if (op_pop) begin
      ex_op_q      <= op_head.op;
      ex_arg_q     <= op_head.arg;
      ex_pattern_q <= op_head.pattern;
    end
  end

  // Decode the execute stage
  assign ex_beat = ex_valid_q && ex_is_beat_q && !job_start_i;
  assign ex_taps = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_TAPS) && !job_start_i;
  assign ex_seed = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_SEED) && !job_start_i;
  assign ex_check = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_CHECK) && !job_start_i;

  // Drive the MISR. A job start loads zero taps and signature.
  assign misr_step_o = ex_beat;
  assign misr_data_o = ex_beat_q.resp & ~ex_beat_q.mask;
  assign misr_taps_load_o = ex_taps || job_start_i;
  assign misr_seed_load_o = ex_seed || (ex_check && (mode_q == RES_PATTERN)) || job_start_i;

  always_comb begin
    if (job_start_i) begin
      misr_value_o = '0;
    end else if (ex_taps || ex_seed) begin
      misr_value_o = ex_arg_q;
    end else begin
      misr_value_o = seed_q;
    end
  end

  // Remember the seed for pattern-mode reloads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= '0;
    end else if (job_start_i) begin
      seed_q <= '0;
    end else if (ex_seed) begin
      seed_q <= ex_arg_q;
    end
  end

  // Compare signature or failing lanes
  assign fail_lanes = (ex_beat_q.resp ^ ex_beat_q.expect_bits) & ~ex_beat_q.mask;
  assign check_fail = ex_check && (misr_sig_i != ex_arg_q);
  assign bit_fail = ex_beat && (mode_q == RES_BIT) && ex_beat_q.expect_valid && (fail_lanes != '0);

  // Register the failure and its record
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q      <= 1'b0;
      rec_valid_q <= 1'b0;
      rec_q       <= '0;
    end else begin
      fail_q      <= check_fail || bit_fail;
      rec_valid_q <= bit_fail || (check_fail && (mode_q == RES_PATTERN));
      if (bit_fail) begin
        rec_q.payload  <= {ex_beat_q.resp, fail_lanes};
        rec_q.position <= ex_beat_q.position;
        rec_q.kind     <= REC_BIT;
        rec_q.pattern  <= ex_beat_q.pattern;
      end else if (check_fail) begin
        rec_q.payload  <= misr_sig_i;
        rec_q.position <= '0;
        rec_q.kind     <= REC_PATTERN;
        rec_q.pattern  <= ex_pattern_q;
      end
      rec_q.channel  <= CHANNEL_ID;
      rec_q.reserved <= '0;
    end
  end

  // Count failures, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_count_q <= '0;
      failed_q     <= 1'b0;
    end else if (job_start_i) begin
      fail_count_q <= '0;
      failed_q     <= 1'b0;
    end else if (fail_q) begin
      failed_q <= 1'b1;
      if (fail_count_q != '1) begin
        fail_count_q <= fail_count_q + 1'b1;
      end
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign fail_count_o = fail_count_q;
  assign verdict_o = failed_q ? VERDICT_FAIL : VERDICT_PASS;

  // Report idle. An operation whose beats never come after an abort must not hold idle low,
  // so only a due operation counts.
  assign idle_o = (beat_fill_q == '0) && !beat_valid_i && !op_valid_i && !op_due && !ex_valid_q
                  && !fail_q && !rec_valid_q;

  // Check inputs, queues and outputs
  `SGI_ASSERT_KNOWN(job_start_known_a, job_start_i)
  `SGI_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i)
  `SGI_ASSERT_KNOWN(op_valid_known_a, op_valid_i)
  `SGI_ASSERT(beat_known_a, beat_valid_i |-> !$isunknown(beat_i))
  `SGI_ASSERT(op_known_a, op_valid_i |-> !$isunknown(op_i))
  `SGI_ASSERT(beat_no_overflow_a,
              beat_push |-> (beat_fill_q != BEAT_FILL_W'(BEAT_DEPTH)) || beat_pop)
  `SGI_ASSERT(beat_fill_range_a, 32'(beat_fill_q) <= BEAT_DEPTH)
  `SGI_ASSERT(op_fill_range_a, 32'(op_fill_q) <= OP_DEPTH)
  `SGI_ASSERT(beat_pointer_gap_a, beat_wr_q == beat_rd_q + BEAT_PTR_W'(beat_fill_q))
  `SGI_ASSERT(op_pointer_gap_a, op_wr_q == op_rd_q + OP_PTR_W'(op_fill_q))
  `SGI_ASSERT(op_tag_order_a, (op_fill_q != '0) |-> (op_head.tag >= beats_taken_q))
  `SGI_ASSERT(op_in_tag_order_a,
              op_push && (op_fill_q != '0) |-> op_i.tag >= op_mem_q[op_wr_q-1'b1].tag)
  `SGI_ASSERT(one_issue_a, !(op_pop && beat_pop))
  `SGI_ASSERT(misr_exclusive_a, $onehot0({misr_step_o, misr_taps_load_o || misr_seed_load_o}))
  `SGI_ASSERT(rec_kind_a, rec_valid_o |-> (rec_o.kind == REC_BIT) || (rec_o.kind == REC_PATTERN))
  `SGI_ASSERT(rec_mode_a, rec_valid_o && (rec_o.kind == REC_BIT) |-> mode_q == RES_BIT)
  `SGI_ASSERT(fail_counted_a, fail_q |=> failed_q)
  `SGI_ASSERT(idle_empty_a, idle_o |-> (beat_fill_q == '0) && !ex_valid_q && !rec_valid_o)

endmodule
