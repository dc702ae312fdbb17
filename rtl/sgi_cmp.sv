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

    // Sampled responses into the response queue
    input  logic                   beat_valid_i,
    input  beat_t                  beat_i,
    output logic  [RSP_FREE_W-1:0] rsp_free_o,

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

    // Records to the channel's staging in the fail log
    input  logic      [    STAGE_W-1:0] log_staged_i,
    output logic      [STAGE_DEPTH-1:0] rec_valid_o,
    output fail_rec_t [STAGE_DEPTH-1:0] rec_o,

    output verdict_e               verdict_o,
    output logic     [COUNT_W-1:0] fail_count_o,
    output logic                   idle_o
);

  localparam int unsigned BEAT_DEPTH = RSP_QUEUE_DEPTH;
  localparam int unsigned OP_DEPTH = 4;
  localparam int unsigned BEAT_PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned BEAT_FILL_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned OP_PTR_W = $clog2(OP_DEPTH);
  localparam int unsigned OP_FILL_W = $clog2(OP_DEPTH + 1);
  localparam logic [3:0] CHANNEL_ID = 4'(CHANNEL);

  // Bits of the open DATA record, and the sum of a record's bits and one beat
  localparam int unsigned FILL_W = $clog2(DATA_BITS);
  localparam int unsigned BITS_W = $clog2(DATA_BITS + PORT_W);
  localparam logic [BITS_W-1:0] FULL_BITS = BITS_W'(DATA_BITS);

  // Records of one item, and records that may still reach the staging
  localparam int unsigned RECS_W = 2;
  localparam int unsigned ROOM_W = 4;

  // Response queue
  beat_t                              beat_mem_q      [BEAT_DEPTH];
  logic        [      BEAT_DEPTH-1:0] beat_fails_q;
  logic        [      BEAT_PTR_W-1:0] beat_wr_q;
  logic        [      BEAT_PTR_W-1:0] beat_rd_q;
  logic        [     BEAT_FILL_W-1:0] beat_fill_q;
  logic        [      RSP_FREE_W-1:0] rsp_free_q;
  logic                               beat_push;
  logic                               beat_pop;
  logic                               beat_fails;
  beat_t                              beat_head;

  // Operation queue
  rsp_op_t                            op_mem_q        [  OP_DEPTH];
  logic        [        OP_PTR_W-1:0] op_wr_q;
  logic        [        OP_PTR_W-1:0] op_rd_q;
  logic        [       OP_FILL_W-1:0] op_fill_q;
  logic                               op_push;
  logic                               op_pop;
  rsp_op_t                            op_head;

  // Issue
  logic        [         COUNT_W-1:0] beats_taken_q;
  logic                               op_due;
  resolution_e                        mode_q;
  logic        [          FILL_W-1:0] pack_fill_q;
  logic        [          BITS_W-1:0] head_bits;
  logic                               head_close;
  logic                               head_split;
  logic        [          RECS_W-1:0] head_records;
  logic        [          RECS_W-1:0] head_need;
  logic        [          RECS_W-1:0] op_records;
  logic        [          ROOM_W-1:0] records_ahead;
  logic                               head_waits;
  logic                               issue_blocked;

  // Execute stage
  logic                               ex_valid_q;
  logic                               ex_is_beat_q;
  beat_t                              ex_beat_q;
  logic        [          FILL_W-1:0] ex_fill_q;
  logic        [          RECS_W-1:0] ex_records_q;
  rsp_op_e                            ex_op_q;
  logic        [          MISR_W-1:0] ex_arg_q;
  logic        [       PATTERN_W-1:0] ex_pattern_q;
  logic        [          MISR_W-1:0] seed_q;
  logic                               ex_beat;
  logic                               ex_taps;
  logic                               ex_seed;
  logic                               ex_check;
  logic        [          PORT_W-1:0] fail_lanes;
  logic                               check_fail;
  logic                               bit_fail;

  // DATA packing
  logic        [       DATA_BITS-1:0] pack_acc_q;
  logic        [   SHIFT_COUNT_W-1:0] pack_position_q;
  logic                               ex_collect;
  logic        [          PORT_W-1:0] lane_bits;
  logic        [DATA_BITS+PORT_W-1:0] placed;
  logic        [          BITS_W-1:0] ex_bits;
  logic                               data_close;
  logic                               data_split;
  fail_rec_t                          data_rec;
  fail_rec_t                          rest_rec;
  fail_rec_t                          fail_rec;
  logic                               ex_tail;

  // Report stage
  logic                               fail_q;
  logic                               failed_q;
  logic        [         COUNT_W-1:0] fail_count_q;
  logic        [     STAGE_DEPTH-1:0] rec_valid_q;
  fail_rec_t   [     STAGE_DEPTH-1:0] rec_q;
  logic                               rec_collected_q;
  logic        [          RECS_W-1:0] rec_count;
  logic                               tail_q;
  logic                               tail_send;

  // Issue an operation at its tag, else a beat. The interpreter queues an operation before
  // the port engine can produce the beat behind it, so the operation is always here in time.
  assign beat_head = beat_mem_q[beat_rd_q];
  assign op_head = op_mem_q[op_rd_q];
  assign op_due = (op_fill_q != '0) && (op_head.tag == beats_taken_q);

  // Count the records of the head beat: its fail record, the DATA record it closes, and
  // the rest of its bits when it ends its SHIFT past a record boundary
  assign head_bits = BITS_W'(pack_fill_q) + BITS_W'(beat_head.width);
  assign head_close = beat_head.collect && ((head_bits >= FULL_BITS) || beat_head.last);
  assign head_split = beat_head.collect && beat_head.last && (head_bits > FULL_BITS);
  assign head_records = RECS_W'(beat_fails_q[beat_rd_q]) + RECS_W'(head_close) +
                        RECS_W'(head_split);
  assign head_need = (head_records > RECS_W'(STAGE_DEPTH)) ? RECS_W'(STAGE_DEPTH) : head_records;
  assign op_records = RECS_W'((op_head.op == RSP_CHECK) && (mode_q == RES_PATTERN));

  // Hold a collected beat until the staging surely has room for its records, counting
  // every record that is still on its way as staged and none as leaving
  assign rec_count = RECS_W'(rec_valid_q[0]) + RECS_W'(rec_valid_q[1]);
  assign records_ahead = ROOM_W'(log_staged_i) + ROOM_W'(ex_valid_q ? ex_records_q : '0) +
                         ROOM_W'(rec_count);
  assign head_waits = beat_head.collect && (head_need != '0) &&
                      (records_ahead + ROOM_W'(head_need) > ROOM_W'(STAGE_DEPTH));

  // Stop issuing while a beat's third record waits for room
  assign issue_blocked = tail_q || (ex_valid_q && ex_is_beat_q && (ex_records_q == 2'd3));

  assign op_pop = op_due && !issue_blocked && !job_start_i;
  assign beat_pop = !op_due && (beat_fill_q != '0) && !head_waits && !issue_blocked && !job_start_i;

  assign beat_push = beat_valid_i && !job_start_i;
  assign op_ready_o = (op_fill_q != OP_FILL_W'(OP_DEPTH)) && !job_start_i;
  assign op_push = op_valid_i && op_ready_o;

  // Note a bit-mode failure as the beat is queued
  assign beat_fails = beat_i.respond && beat_i.expect_valid && (mode_q == RES_BIT) &&
                      (((beat_i.resp ^ beat_i.expect_bits) & ~beat_i.mask) != '0);

  // Store queued beats and operations
  always_ff @(posedge clk_i) begin
    if (beat_push) begin
      beat_mem_q[beat_wr_q]   <= beat_i;
      beat_fails_q[beat_wr_q] <= beat_fails;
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
      rsp_free_q  <= RSP_FREE_W'(BEAT_DEPTH);
      op_wr_q     <= '0;
      op_rd_q     <= '0;
      op_fill_q   <= '0;
    end else if (job_start_i) begin
      beat_wr_q   <= '0;
      beat_rd_q   <= '0;
      beat_fill_q <= '0;
      rsp_free_q  <= RSP_FREE_W'(BEAT_DEPTH);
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
      rsp_free_q  <= rsp_free_q - RSP_FREE_W'(beat_push) + RSP_FREE_W'(beat_pop);
      if (op_push) begin
        op_wr_q <= op_wr_q + 1'b1;
      end
      if (op_pop) begin
        op_rd_q <= op_rd_q + 1'b1;
      end
      op_fill_q <= op_fill_q + OP_FILL_W'(op_push) - OP_FILL_W'(op_pop);
    end
  end

  // Count beats, track the open DATA record and latch the mode
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_taken_q <= '0;
      pack_fill_q   <= '0;
      mode_q        <= RES_CORE;
    end else if (job_start_i) begin
      beats_taken_q <= '0;
      pack_fill_q   <= '0;
      mode_q        <= mode_i;
    end else if (beat_pop) begin
      beats_taken_q <= beats_taken_q + 1'b1;
      if (beat_head.collect) begin
        pack_fill_q <= beat_head.last ? '0 : FILL_W'(head_bits);
      end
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
      ex_beat_q    <= beat_head;
      ex_fill_q    <= pack_fill_q;
      ex_records_q <= head_records;
    end
    if (op_pop) begin
      ex_op_q      <= op_head.op;
      ex_arg_q     <= op_head.arg;
      ex_pattern_q <= op_head.pattern;
      ex_records_q <= op_records;
    end
  end

  // Decode the execute stage
  assign ex_beat = ex_valid_q && ex_is_beat_q && !job_start_i;
  assign ex_taps = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_TAPS) && !job_start_i;
  assign ex_seed = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_SEED) && !job_start_i;
  assign ex_check = ex_valid_q && !ex_is_beat_q && (ex_op_q == RSP_CHECK) && !job_start_i;

  // Drive the MISR. A job start loads zero taps and signature.
  assign misr_step_o = ex_beat && ex_beat_q.respond;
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
  assign bit_fail = ex_beat && ex_beat_q.respond && (mode_q == RES_BIT) &&
                    ex_beat_q.expect_valid && (fail_lanes != '0);

  // Place the beat's lanes behind the bits of the open record
  assign ex_collect = ex_beat && ex_beat_q.collect;
  assign lane_bits = ex_beat_q.resp & ~(PORT_W'({PORT_W{1'b1}}) << ex_beat_q.width);
  assign placed = (DATA_BITS + PORT_W)'(lane_bits) << ex_fill_q;
  assign ex_bits = BITS_W'(ex_fill_q) + BITS_W'(ex_beat_q.width);
  assign data_close = ex_collect && ((ex_bits >= FULL_BITS) || ex_beat_q.last);
  assign data_split = ex_collect && ex_beat_q.last && (ex_bits > FULL_BITS);
  assign ex_tail = bit_fail && data_split;

  // Form the records of the execute stage
  always_comb begin
    fail_rec         = '0;
    fail_rec.channel = CHANNEL_ID;
    if (check_fail) begin
      fail_rec.payload  = misr_sig_i;
      fail_rec.position = '0;
      fail_rec.kind     = REC_PATTERN;
      fail_rec.pattern  = ex_pattern_q;
    end else begin
      fail_rec.payload  = {ex_beat_q.resp, fail_lanes};
      fail_rec.position = ex_beat_q.position;
      fail_rec.kind     = REC_BIT;
      fail_rec.pattern  = ex_beat_q.pattern;
    end

    data_rec          = '0;
    data_rec.payload  = pack_acc_q | placed[DATA_BITS-1:0];
    data_rec.reserved = (ex_bits >= FULL_BITS) ? 8'(DATA_BITS) : 8'(ex_bits);
    data_rec.position = (ex_fill_q == '0) ? ex_beat_q.position : pack_position_q;
    data_rec.kind     = REC_DATA;
    data_rec.channel  = CHANNEL_ID;
    data_rec.pattern  = ex_beat_q.pattern;

    rest_rec          = '0;
    rest_rec.payload  = DATA_BITS'(placed[DATA_BITS+:PORT_W]);
    rest_rec.reserved = 8'(ex_bits - FULL_BITS);
    rest_rec.position = ex_beat_q.position;
    rest_rec.kind     = REC_DATA;
    rest_rec.channel  = CHANNEL_ID;
    rest_rec.pattern  = ex_beat_q.pattern;
  end

  // Keep the open record's bits and the shift cycle of its first bit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_acc_q      <= '0;
      pack_position_q <= '0;
    end else if (job_start_i) begin
      pack_acc_q      <= '0;
      pack_position_q <= '0;
    end else if (ex_collect) begin
      if (ex_beat_q.last) begin
        pack_acc_q <= '0;
      end else if (ex_bits >= FULL_BITS) begin
        pack_acc_q <= DATA_BITS'(placed[DATA_BITS+:PORT_W]);
      end else begin
        pack_acc_q <= data_rec.payload;
      end
      if ((ex_fill_q == '0) || (ex_bits >= FULL_BITS)) begin
        pack_position_q <= ex_beat_q.position;
      end
    end
  end

  // Send a beat's third record once the staging has room for it. The execute stage keeps
  // the beat until then, because nothing is issued behind it.
  assign tail_send = tail_q && (ROOM_W'(log_staged_i) + ROOM_W'(rec_count) < ROOM_W'(STAGE_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= 1'b0;
    end else if (job_start_i) begin
      tail_q <= 1'b0;
    end else if (ex_tail) begin
      tail_q <= 1'b1;
    end else if (tail_send) begin
      tail_q <= 1'b0;
    end
  end

  // Register the failure and up to two records, the fail record first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fail_q          <= 1'b0;
      rec_valid_q     <= '0;
      rec_collected_q <= 1'b0;
      rec_q           <= '0;
    end else begin
      fail_q <= check_fail || bit_fail;
      if (tail_send) begin
        rec_valid_q     <= 2'b01;
        rec_collected_q <= 1'b1;
        rec_q[0]        <= rest_rec;
      end else begin
        rec_valid_q[0]  <= bit_fail || (check_fail && (mode_q == RES_PATTERN)) || data_close;
        rec_valid_q[1]  <= (bit_fail && data_close) || (!bit_fail && data_split);
        rec_collected_q <= ex_collect;
        if (bit_fail || check_fail) begin
          rec_q[0] <= fail_rec;
        end else if (data_close) begin
          rec_q[0] <= data_rec;
        end
        if (bit_fail && data_close) begin
          rec_q[1] <= data_rec;
        end else if (data_split) begin
          rec_q[1] <= rest_rec;
        end
      end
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

  assign rsp_free_o = rsp_free_q;
  assign rec_valid_o = rec_valid_q;
  assign rec_o = rec_q;
  assign fail_count_o = fail_count_q;
  assign verdict_o = failed_q ? VERDICT_FAIL : VERDICT_PASS;

  // Report idle. An operation whose beats never come after an abort must not hold idle low,
  // so only a due operation counts. A DATA record left open by an abort is never sent.
  assign idle_o = (beat_fill_q == '0) && !beat_valid_i && !op_valid_i && !op_due && !ex_valid_q
                  && !fail_q && (rec_valid_q == '0) && !tail_q;

  // Check inputs, queues and outputs
  `SGI_ASSERT_KNOWN(job_start_known_a, job_start_i)
  `SGI_ASSERT_KNOWN(beat_valid_known_a, beat_valid_i)
  `SGI_ASSERT_KNOWN(op_valid_known_a, op_valid_i)
  `SGI_ASSERT_KNOWN(log_staged_known_a, log_staged_i)
  `SGI_ASSERT(beat_known_a, beat_valid_i |-> !$isunknown(beat_i))
  `SGI_ASSERT(op_known_a, op_valid_i |-> !$isunknown(op_i))
  `SGI_ASSERT(beat_width_a, beat_valid_i |-> (beat_i.width != '0) && (32'(beat_i.width) <= PORT_W))
  `SGI_ASSERT(beat_no_overflow_a,
              beat_push |-> (beat_fill_q != BEAT_FILL_W'(BEAT_DEPTH)) || beat_pop)
  `SGI_ASSERT(beat_fill_range_a, 32'(beat_fill_q) <= BEAT_DEPTH)
  `SGI_ASSERT(rsp_free_a, 32'(rsp_free_q) + 32'(beat_fill_q) == BEAT_DEPTH)
  `SGI_ASSERT(op_fill_range_a, 32'(op_fill_q) <= OP_DEPTH)
  `SGI_ASSERT(beat_pointer_gap_a, beat_wr_q == beat_rd_q + BEAT_PTR_W'(beat_fill_q))
  `SGI_ASSERT(op_pointer_gap_a, op_wr_q == op_rd_q + OP_PTR_W'(op_fill_q))
  `SGI_ASSERT(op_tag_order_a, (op_fill_q != '0) |-> (op_head.tag >= beats_taken_q))
  `SGI_ASSERT(op_in_tag_order_a,
              op_push && (op_fill_q != '0) |-> op_i.tag >= op_mem_q[op_wr_q-1'b1].tag)
  `SGI_ASSERT(one_issue_a, !(op_pop && beat_pop))
  `SGI_ASSERT(misr_exclusive_a, $onehot0({misr_step_o, misr_taps_load_o || misr_seed_load_o}))

  // Records leave in slot order, and only as the item's issue count said
  `SGI_ASSERT(rec_slot_order_a, rec_valid_o[1] |-> rec_valid_o[0])
  `SGI_ASSERT(rec_mode_a, rec_valid_o[0] && (rec_o[0].kind == REC_BIT) |-> mode_q == RES_BIT)
  `SGI_ASSERT(rec_slot1_data_a, rec_valid_o[1] |-> rec_o[1].kind == REC_DATA)
  `SGI_ASSERT(
      rec_data_count_a,
      rec_valid_o[0] && (rec_o[0].kind == REC_DATA) |-> (rec_o[0].reserved != '0) && (rec_o[0].reserved <= 8'(DATA_BITS)))
  `SGI_ASSERT(
      beat_records_a,
      ex_beat |-> ex_records_q == RECS_W'(bit_fail) + RECS_W'(data_close) + RECS_W'(data_split))
  `SGI_ASSERT(
      op_records_a,
      ex_valid_q && !ex_is_beat_q |-> ex_records_q >= RECS_W'(check_fail && (mode_q == RES_PATTERN)))
  `SGI_ASSERT(tail_alone_a, tail_q |-> !ex_valid_q)

  // No record of a collected beat meets a full staging, even if nothing leaves it
  `SGI_ASSERT(
      collected_room_a,
      rec_collected_q && (rec_valid_q != '0) |-> 32'(log_staged_i) + 32'(rec_count) <= STAGE_DEPTH)

  // A collected beat alone never reaches the MISR or the failure count
  `SGI_ASSERT(collect_no_misr_a, misr_step_o |-> ex_beat_q.respond)
  `SGI_ASSERT(data_no_failure_a, rec_valid_o[0] && (rec_o[0].kind == REC_DATA) |-> !fail_q)
  `SGI_ASSERT(fail_counted_a, fail_q |=> failed_q)
  `SGI_ASSERT(idle_empty_a, idle_o |-> (beat_fill_q == '0) && !ex_valid_q && (rec_valid_o == '0))

`ifdef SGI_ASSERTIONS_ON
  // Follow the DATA records of each SHIFT: the first starts at shift cycle 0, and
  // positions rise until the record that the SHIFT's last beat closes
  logic                     sva_last_q;
  logic                     sva_open_q;
  logic [SHIFT_COUNT_W-1:0] sva_position_q;
  logic                     sva_data0;
  logic                     sva_data1;
  logic [             23:0] sva_first;
  logic [             23:0] sva_final;

  assign sva_data0 = rec_valid_o[0] && (rec_o[0].kind == REC_DATA);
  assign sva_data1 = rec_valid_o[1] && (rec_o[1].kind == REC_DATA);
  assign sva_first = sva_data0 ? rec_o[0].position : rec_o[1].position;
  assign sva_final = sva_data1 ? rec_o[1].position : rec_o[0].position;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_last_q     <= 1'b0;
      sva_open_q     <= 1'b0;
      sva_position_q <= '0;
    end else begin
      sva_last_q <= tail_send || (ex_collect && ex_beat_q.last && !ex_tail);
      if (job_start_i) begin
        sva_open_q <= 1'b0;
      end else if (sva_data0 || sva_data1) begin
        sva_open_q     <= !sva_last_q;
        sva_position_q <= sva_final;
      end
    end
  end

  `SGI_ASSERT(data_first_position_a, (sva_data0 || sva_data1) && !sva_open_q |-> sva_first == '0)
  `SGI_ASSERT(data_position_rises_a,
              (sva_data0 || sva_data1) && sva_open_q |-> sva_first > sva_position_q)
  `SGI_ASSERT(data_pair_rises_a, sva_data0 && sva_data1 |-> rec_o[1].position > rec_o[0].position)
`endif

endmodule
