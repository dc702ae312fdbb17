// Fail-log writer

`include "sgi_assert.svh"

module sgi_faillog
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Set-up
    input glob_cfg_t                    glob_cfg_i,
    input chan_cfg_t [NUM_CHANNELS-1:0] chan_cfg_i,
    input logic      [NUM_CHANNELS-1:0] job_start_i,

    // Records from the compare units, slot 0 first, without back-pressure
    input logic      [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec_valid_i,
    input fail_rec_t [NUM_CHANNELS-1:0][STAGE_DEPTH-1:0] rec_i,

    // Status
    output log_status_t [NUM_CHANNELS-1:0] log_status_o,
    output logic        [            31:0] wptr_o,
    output logic                           error_o,

    // AXI4 write address
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,

    // AXI4 write data
    output logic                    m_axi_wvalid_o,
    input  logic                    m_axi_wready_i,
    output logic [  AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                    m_axi_wlast_o,

    // AXI4 write response
    input  logic                m_axi_bvalid_i,
    output logic                m_axi_bready_o,
    input  logic [AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [         1:0] m_axi_bresp_i
);

  localparam int unsigned REC_W = $bits(fail_rec_t);
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned CAP_W = 16;

  // Record queue between the staging registers and the W channel
  localparam int unsigned REC_DEPTH = 32;
  localparam int unsigned REC_COUNT_W = $clog2(REC_DEPTH + 1);

  // Write bursts
  localparam int unsigned BURST_RECORDS = 16;
  localparam int unsigned BURST_LEN_W = $clog2(BURST_RECORDS + 1);
  localparam int unsigned BURST_OFF_W = $clog2(BURST_RECORDS);
  localparam int unsigned MAX_BURSTS = 16;
  localparam int unsigned BURST_COUNT_W = $clog2(MAX_BURSTS + 1);

  // Below this many bursts in flight a burst leaves with what is queued;
  // above it the writer waits for a burst that reaches the 256-byte boundary
  localparam int unsigned EAGER_BURSTS = 8;

  // Channel of every reserved record not yet acknowledged, by sequence number
  localparam int unsigned TAG_DEPTH = 512;
  localparam int unsigned TAG_W = $clog2(TAG_DEPTH);
  localparam int unsigned IN_FLIGHT_MAX = REC_DEPTH + MAX_BURSTS * BURST_RECORDS;

  // Distance between a channel's last record and the acknowledged pointer
  localparam int unsigned DIST_W = TAG_W + 1;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_16 = 3'd4;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  // Sum of two words and a carry in, with the carries from a parallel-prefix
  // tree, because synthesis maps a plain add to a ripple chain
  function automatic logic [SEQ_W-1:0] prefix_add(logic [SEQ_W-1:0] a, logic [SEQ_W-1:0] b,
                                                  logic carry_in);
    logic [SEQ_W-1:0] carry_out;
    logic [SEQ_W-1:0] propagate;
    carry_out    = a & b;
    propagate    = a ^ b;
    carry_out[0] = carry_out[0] | (propagate[0] & carry_in);
    for (int span = 1; span < SEQ_W; span = span * 2) begin
      for (int i = SEQ_W - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (propagate[i] & carry_out[i-span]);
        propagate[i] = propagate[i] & propagate[i-span];
      end
    end
    return (a ^ b) ^ {carry_out[SEQ_W-2:0], carry_in};
  endfunction

  // Carries of an increment: a bit flips when every bit below it is set
  function automatic logic [SEQ_W-1:0] increment_carries(logic [SEQ_W-1:0] count);
    logic [SEQ_W-1:0] carries;
    carries[0] = 1'b1;
    for (int i = 1; i < SEQ_W; i++) begin
      carries[i] = carries[i-1] & count[i-1];
    end
    return carries;
  endfunction

  // Configuration
  logic                                                            log_en;
  logic                                                            log_en_q;
  logic                                                            enable_edge;
  logic      [        SEQ_W-1:0]                                   ring_mask_q;
  logic      [        SEQ_W-1:0]                                   ring_used_q;
  logic      [        SEQ_W-1:0]                                   ring_used_d;
  logic      [        SEQ_W-1:0]                                   rptr_inverse;
  logic      [        SEQ_W-1:0]                                   moved_sum;
  logic      [        SEQ_W-2:0]                                   moved_majority;
  logic      [        SEQ_W-1:0]                                   moved_carry;
  logic      [        SEQ_W-1:0]                                   used_held;
  logic      [        SEQ_W-1:0]                                   used_moved;
  logic      [        SEQ_W-1:0]                                   used_restart;
  logic      [        SEQ_W-1:0]                                   used_enable;
  logic      [        SEQ_W-1:0]                                   used_enable_moved;
  logic                                                            ring_space;

  // Sequence pointers: reserved, in a burst, acknowledged, counted as lost
  logic      [        SEQ_W-1:0]                                   reserved_q;
  logic      [        SEQ_W-1:0]                                   formed_q;
  logic      [        SEQ_W-1:0]                                   wptr_q;
  logic      [        SEQ_W-1:0]                                   walk_ptr_q;
  logic      [        SEQ_W-1:0]                                   counted_q;
  logic      [        SEQ_W-1:0]                                   done_ptr;
  logic      [       DIST_W-1:0]                                   done_d;
  logic      [        SEQ_W-1:0]                                   reserved_d;
  logic      [        SEQ_W-1:0]                                   reserved_carry;
  logic      [        SEQ_W-1:0]                                   reserved_moved;
  logic      [       DIST_W-1:0]                                   move_seq;
  logic      [        SEQ_W-1:0]                                   formed_d;
  logic      [        SEQ_W-1:0]                                   wptr_d;
  logic      [        SEQ_W-1:0]                                   walk_ptr_d;
  logic      [        SEQ_W-1:0]                                   counted_d;
  logic                                                            error_d;
  logic                                                            walk_valid_d;

  // Stop after a write error
  logic                                                            error_q;
  logic                                                            walk_valid_q;
  logic      [       CHAN_W-1:0]                                   walk_chan_q;
  logic                                                            walk_data_q;
  logic                                                            walk_done;
  logic                                                            restart;

  // Staging, two records per channel with the oldest in place 0
  logic      [ NUM_CHANNELS-1:0][    STAGE_W-1:0]                  staged_q;
  fail_rec_t [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  staged_rec_q;
  logic      [ NUM_CHANNELS-1:0]                                   skip;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  arrival_valid;
  fail_rec_t [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  arrival_rec;
  logic      [ NUM_CHANNELS-1:0][      CAP_W-1:0]                  accepted_q;
  logic      [ NUM_CHANNELS-1:0][        CAP_W:0]                  accepted_next_q;
  logic      [ NUM_CHANNELS-1:0][        CAP_W:0]                  accepted_plus2;
  logic      [ NUM_CHANNELS-1:0][        CAP_W:0]                  accepted_plus3;
  logic      [ NUM_CHANNELS-1:0]                                   has_staged;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  take;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  arrival_data;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  disabled_data;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  cap_reached;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  no_place;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  stage;
  logic      [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  drop_arrival;
  logic      [ NUM_CHANNELS-1:0]                                   purge;
  logic      [ NUM_CHANNELS-1:0]                                   error_head;
  logic      [ NUM_CHANNELS-1:0][    STAGE_W-1:0]                  drop_staged;
  logic      [ NUM_CHANNELS-1:0][    STAGE_W-1:0]                  removed;
  logic      [ NUM_CHANNELS-1:0][    STAGE_W-1:0]                  kept;
  logic      [ NUM_CHANNELS-1:0][    STAGE_W-1:0]                  staged_d;
  fail_rec_t [ NUM_CHANNELS-1:0][STAGE_DEPTH-1:0]                  staged_rec_d;
  logic      [ NUM_CHANNELS-1:0]                                   drop_walk;
  logic      [ NUM_CHANNELS-1:0]                                   data_dropped;
  logic      [ NUM_CHANNELS-1:0][            1:0]                  data_drop_if;
  logic      [ NUM_CHANNELS-1:0]                                   staged_data;
  logic      [              1:0]                                   move_if;
  logic      [              1:0]                                   purge_if;
  logic      [ NUM_CHANNELS-1:0][            1:0][STAGE_DEPTH-1:0] drop_if;
  logic      [ NUM_CHANNELS-1:0][            1:0][    STAGE_W-1:0] purged_if;
  logic      [ NUM_CHANNELS-1:0][            1:0][            2:0] low_if;
  logic      [ NUM_CHANNELS-1:0]                                   error_loss;

  // Per-channel results
  logic      [ NUM_CHANNELS-1:0]                                   truncated_q;
  logic      [ NUM_CHANNELS-1:0]                                   closed_q;
  logic      [ NUM_CHANNELS-1:0]                                   error_drop_q;
  logic      [ NUM_CHANNELS-1:0][    COUNT_W-1:0]                  overflow_q;
  logic      [ NUM_CHANNELS-1:0][    COUNT_W-3:0]                  overflow_upper_inc_q;
  logic      [ NUM_CHANNELS-1:0][            2:0]                  overflow_low;
  logic      [ NUM_CHANNELS-1:0][    COUNT_W-1:0]                  overflow_add;
  logic      [ NUM_CHANNELS-1:0]                                   outstanding_q;
  logic      [ NUM_CHANNELS-1:0][     DIST_W-1:0]                  last_seq_q;
  logic      [ NUM_CHANNELS-1:0][     DIST_W-1:0]                  past_last;

  // Arbitration into the record queue
  logic      [ NUM_CHANNELS-1:0]                                   arb_req;
  logic      [ NUM_CHANNELS-1:0]                                   arb_gnt;
  logic                                                            arb_any;
  logic                                                            arb_resolve;
  logic      [ NUM_CHANNELS-1:0]                                   move;
  logic      [ NUM_CHANNELS-1:0]                                   no_space;
  logic                                                            move_any;
  fail_rec_t                                                       move_rec;
  logic      [       CHAN_W-1:0]                                   move_chan;
  logic      [       CHAN_W-1:0]                                   tag_q                [TAG_DEPTH];
  logic                                                            tag_data_q           [TAG_DEPTH];
  logic                                                            move_data;

  // Record queue
  logic                                                            rec_push_ready;
  logic                                                            rec_pop_valid;
  logic                                                            rec_pop;
  logic      [        REC_W-1:0]                                   rec_pop_data;
  logic      [  REC_COUNT_W-1:0]                                   rec_count;

  // Burst formation
  logic      [  REC_COUNT_W-1:0]                                   unformed;
  logic      [  BURST_LEN_W-1:0]                                   to_boundary;
  logic                                                            reaches_boundary;
  logic      [  BURST_LEN_W-1:0]                                   burst_len;
  logic                                                            form;
  logic                                                            b_error_now;
  logic      [        SEQ_W-1:0]                                   formed_offset;

  // Write address register
  logic                                                            awvalid_q;
  logic      [   AXI_ADDR_W-1:0]                                   awaddr_q;
  logic      [              7:0]                                   awlen_q;

  // Write data
  logic                                                            wlen_push_ready;
  logic                                                            wlen_valid;
  logic                                                            wlen_pop;
  logic      [  BURST_LEN_W-1:0]                                   wlen_head;
  logic      [BURST_COUNT_W-1:0]                                   wlen_count;
  logic      [  BURST_OFF_W-1:0]                                   beat_q;
  logic                                                            beat_last;
  logic                                                            w_load;
  logic                                                            w_discard;
  logic                                                            wvalid_q;
  logic      [        REC_W-1:0]                                   wdata_q;
  logic                                                            wlast_q;
  logic      [BURST_COUNT_W-1:0]                                   w_done_q;

  // Write responses
  logic                                                            bready_q;
  logic                                                            b_fire;
  logic                                                            b_error;
  logic                                                            blen_push_ready;
  logic                                                            blen_valid;
  logic      [  BURST_LEN_W-1:0]                                   blen_head;
  logic      [BURST_COUNT_W-1:0]                                   bursts_out;

  logic                                                            unused_inputs;

  assign log_en = glob_cfg_i.log_en;
  assign enable_edge = log_en && !log_en_q && !error_q;

  // Track the ring size
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_en_q    <= 1'b0;
      ring_mask_q <= '0;
    end else begin
      log_en_q    <= log_en;
      ring_mask_q <= ~({SEQ_W{1'b1}} << glob_cfg_i.log_size_log2);
    end
  end

  // Count reserved places that software has not read. The count is registered,
  // so a LOG_RPTR write frees places from the cycle after it is seen.
  // Every candidate count is added from flops, because the move and a restart
  // are decided late in the cycle, and they only select a candidate.
  assign rptr_inverse = ~glob_cfg_i.log_rptr;
  assign used_held = prefix_add(reserved_q, rptr_inverse, 1'b1);
  assign used_restart = prefix_add(wptr_q, rptr_inverse, 1'b1);
  assign used_enable = prefix_add('0, rptr_inverse, 1'b1);
  assign used_enable_moved = prefix_add(SEQ_W'(1), rptr_inverse, 1'b1);

  // Reduce reserved, inverse and one to two words
  assign moved_sum = reserved_q ^ rptr_inverse ^ SEQ_W'(1);
  assign moved_majority = (reserved_q[SEQ_W-2:0] & rptr_inverse[SEQ_W-2:0]) |
      ((reserved_q[SEQ_W-2:0] | rptr_inverse[SEQ_W-2:0]) & (SEQ_W - 1)'(1));
  assign moved_carry = {moved_majority, 1'b0};
  assign used_moved = prefix_add(moved_sum, moved_carry, 1'b1);

  // Select as reserved_d does
  always_comb begin
    if (enable_edge) begin
      ring_used_d = move_any ? used_enable_moved : used_enable;
    end else if (restart) begin
      ring_used_d = used_restart;
    end else if (move_any) begin
      ring_used_d = used_moved;
    end else begin
      ring_used_d = used_held;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_used_q <= '0;
    end else begin
      ring_used_q <= ring_used_d;
    end
  end

  // Check for a free ring place
  assign ring_space = (ring_used_q & ~ring_mask_q) == '0;

  // Find channels with staged records. This stays apart from the drop logic
  // below, which depends on the grant, so the simulator sees no loop.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      has_staged[c] = staged_q[c] != '0;
    end
  end

  // Arbitrate the staged records
  assign arb_req = error_q ? '0 : has_staged;

  sgi_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (arb_req),
      .gnt_o    (arb_gnt),
      .advance_i(arb_resolve)
  );

  assign arb_any     = arb_gnt != '0;
  assign move_any    = arb_any && ring_space && rec_push_ready;
  assign arb_resolve = arb_any && (!ring_space || rec_push_ready);
  assign move        = (move_any) ? arb_gnt : '0;
  assign no_space    = (arb_any && !ring_space) ? arb_gnt : '0;

  // Select the granted record
  always_comb begin
    move_rec  = '0;
    move_chan = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (arb_gnt[c]) begin
        move_rec  = move_rec | staged_rec_q[c][0];
        move_chan = move_chan | CHAN_W'(c);
      end
    end
  end

  assign move_data = move_rec.kind == REC_DATA;

  // Drop staged records: every one behind a record that finds the ring full, and one per
  // cycle once the log has stopped
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      purge[c]       = no_space[c];
      error_head[c]  = has_staged[c] && error_q;
      drop_staged[c] = purge[c] ? staged_q[c] : STAGE_W'(error_head[c]);
      removed[c]     = (move[c] || error_head[c]) ? STAGE_W'(1) : drop_staged[c];
      kept[c]        = staged_q[c] - removed[c];
    end
  end

  // Leave out a fail record that arrives after a drop in the job. A DATA record of the same
  // cycle takes its slot and is decided as if it had arrived alone. Slot 1 only ever holds a
  // DATA record, and the choice comes from flops, so it sits ahead of every drop decision.
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      skip[c] = log_en && rec_valid_i[c][0] && (rec_i[c][0].kind != REC_DATA) && truncated_q[c];
      arrival_valid[c][0] = skip[c] ? rec_valid_i[c][1] : rec_valid_i[c][0];
      arrival_valid[c][1] = rec_valid_i[c][1] && !skip[c];
      arrival_rec[c][0] = skip[c] ? rec_i[c][1] : rec_i[c][0];
      arrival_rec[c][1] = rec_i[c][1];
    end
  end

  // Decide every arriving record in slot order. The second of two is checked against the
  // cap and the free places that the first leaves. Both checks only tighten from slot 0 to
  // slot 1, so the second record drops whenever the first does. Every decision and the low
  // bits of the overflow count are worked out for both values of the channel's grant, which
  // comes late from the arbiter and then only selects one of them.
  assign move_if  = {ring_space && rec_push_ready, 1'b0};
  assign purge_if = {!ring_space, 1'b0};

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cap_reached[c][0] = accepted_q[c] >= chan_cfg_i[c].log_cap;
      cap_reached[c][1] = (accepted_q[c] >= chan_cfg_i[c].log_cap) ||
                          (accepted_next_q[c] == {1'b0, chan_cfg_i[c].log_cap});
      drop_walk[c] = walk_valid_q && (walk_chan_q == CHAN_W'(c));
      staged_data[c] = ((staged_q[c] != '0) && (staged_rec_q[c][0].kind == REC_DATA)) ||
                       ((staged_q[c] == STAGE_W'(2)) && (staged_rec_q[c][1].kind == REC_DATA));
      for (int k = 0; k < STAGE_DEPTH; k++) begin
        arrival_data[c][k]  = arrival_rec[c][k].kind == REC_DATA;
        take[c][k]          = arrival_valid[c][k] && log_en;
        disabled_data[c][k] = arrival_valid[c][k] && !log_en && arrival_data[c][k];
      end

      for (int g = 0; g < 2; g++) begin
        for (int k = 0; k < STAGE_DEPTH; k++) begin
          drop_if[c][g][k] = take[c][k] && (closed_q[c] || error_q || purge_if[g] ||
                                            cap_reached[c][k] ||
                                            (32'(staged_q[c]) + 32'(k) >=
                                             STAGE_DEPTH + 32'(move_if[g])));
        end
        purged_if[c][g] = purge_if[g] ? staged_q[c] : STAGE_W'(error_head[c]);
        low_if[c][g] = {1'b0, overflow_q[c][1:0]} +
                       3'(skip[c] || drop_if[c][g][0] || disabled_data[c][0]) +
                       3'(drop_if[c][g][1] || disabled_data[c][1] ||
                          (skip[c] && drop_if[c][g][0])) + 3'(purged_if[c][g]) +
                       3'(drop_walk[c]);
        data_drop_if[c][g] = (drop_if[c][g][0] && arrival_data[c][0]) ||
                             (drop_if[c][g][1] && arrival_data[c][1]) ||
                             (purge_if[g] && staged_data[c]);
      end

      for (int k = 0; k < STAGE_DEPTH; k++) begin
        no_place[c][k]     = 32'(staged_q[c]) + 32'(k) >= STAGE_DEPTH + 32'(move[c]);
        drop_arrival[c][k] = drop_if[c][arb_gnt[c]][k];
        stage[c][k]        = take[c][k] && !drop_arrival[c][k];
      end
      error_loss[c] = (take[c][0] && error_q && !closed_q[c]) || error_head[c] || drop_walk[c];
      overflow_add[c] = COUNT_W'(drop_arrival[c][0] || disabled_data[c][0] || skip[c]) +
                        COUNT_W'(drop_arrival[c][1] || disabled_data[c][1]) +
                        COUNT_W'(skip[c] && drop_arrival[c][0]) + COUNT_W'(drop_staged[c]) +
                        COUNT_W'(drop_walk[c]);
      overflow_low[c] = low_if[c][arb_gnt[c]];

      // Close the log of the job at its first dropped DATA record
      data_dropped[c] = data_drop_if[c][arb_gnt[c]] || disabled_data[c][0] ||
                        disabled_data[c][1] ||
                        (error_head[c] && (staged_rec_q[c][0].kind == REC_DATA)) ||
                        (drop_walk[c] && walk_data_q);
    end
  end

  // Keep the cap count one and two records ahead
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      accepted_plus2[c] = accepted_next_q[c] + 1'b1;
      accepted_plus3[c] = accepted_next_q[c] + (CAP_W + 1)'(2);
    end
  end

  // Close up the staging and append the staged arrivals
  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      staged_d[c] = kept[c] + STAGE_W'(stage[c][0]) + STAGE_W'(stage[c][1]);
      staged_rec_d[c] = staged_rec_q[c];
      if (kept[c] != '0) begin
        staged_rec_d[c][0] = (removed[c] != '0) ? staged_rec_q[c][1] : staged_rec_q[c][0];
      end
      if (kept[c] == '0) begin
        staged_rec_d[c][0] = arrival_rec[c][0];
        staged_rec_d[c][1] = arrival_rec[c][1];
      end else if (kept[c] == STAGE_W'(1)) begin
        staged_rec_d[c][1] = arrival_rec[c][0];
      end
      staged_rec_d[c][0].channel = 4'(c);
      staged_rec_d[c][1].channel = 4'(c);
    end
  end

  // Hold staged records
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((removed[c] != '0) || (stage[c] != '0)) begin
        staged_rec_q[c] <= staged_rec_d[c];
      end
    end
  end

  // Count and flag per channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q     <= '0;
      accepted_q   <= '0;
      truncated_q  <= '0;
      closed_q     <= '0;
      error_drop_q <= '0;
      overflow_q   <= '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        accepted_next_q[c]      <= (CAP_W + 1)'(1);
        overflow_upper_inc_q[c] <= (COUNT_W - 2)'(1);
      end
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        staged_q[c] <= staged_d[c];

        if (job_start_i[c]) begin
          accepted_q[c]           <= '0;
          accepted_next_q[c]      <= (CAP_W + 1)'(1);
          truncated_q[c]          <= 1'b0;
          closed_q[c]             <= 1'b0;
          error_drop_q[c]         <= 1'b0;
          overflow_q[c]           <= '0;
          overflow_upper_inc_q[c] <= (COUNT_W - 2)'(1);
        end else begin
          // Count the staged records by selecting a sum kept ready, so that the
          // late staging decision does not ripple through an adder
          if (stage[c][1]) begin
            accepted_q[c]      <= accepted_next_q[c][CAP_W-1:0] + 1'b1;
            accepted_next_q[c] <= accepted_plus3[c];
          end else if (stage[c][0]) begin
            accepted_q[c]      <= accepted_next_q[c][CAP_W-1:0];
            accepted_next_q[c] <= accepted_plus2[c];
          end
          truncated_q[c] <= truncated_q[c] || (overflow_add[c] != '0);
          closed_q[c] <= closed_q[c] || data_dropped[c];
          error_drop_q[c] <= error_drop_q[c] || error_loss[c];
          // Add 0 to 4: the late carry out of the low two bits only selects
          // the upper bits plus one, which a register holds ready, because
          // synthesis turned every combinational form of this add back
          // into a chain behind the drop decision.
          overflow_q[c] <= {
            overflow_low[c][2] ? overflow_upper_inc_q[c] : overflow_q[c][COUNT_W-1:2],
            overflow_low[c][1:0]
          };
          if (overflow_low[c][2]) begin
            overflow_upper_inc_q[c] <= overflow_upper_inc_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // Find channels whose records are all acknowledged or counted, as of the next cycle
  assign done_ptr = error_q ? counted_q : wptr_q;
  assign done_d   = error_d ? counted_d[DIST_W-1:0] : wptr_d[DIST_W-1:0];

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      past_last[c] = done_d - last_seq_q[c] - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      last_seq_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (move[c]) begin
          outstanding_q[c] <= 1'b1;
          last_seq_q[c]    <= move_seq;
        end else if (!past_last[c][DIST_W-1]) begin
          outstanding_q[c] <= 1'b0;
        end
      end
    end
  end

  // Record the channel and kind of each reserved place
  always_ff @(posedge clk_i) begin
    if (move_any) begin
      tag_q[move_seq[TAG_W-1:0]]      <= move_chan;
      tag_data_q[move_seq[TAG_W-1:0]] <= move_data;
    end
  end

  // Queue accepted records
  sgi_fifo #(
      .WIDTH(REC_W),
      .DEPTH(REC_DEPTH)
  ) u_rec_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(move_any),
      .push_ready_o(rec_push_ready),
      .push_data_i (move_rec),
      .pop_valid_o (rec_pop_valid),
      .pop_ready_i (rec_pop),
      .pop_data_o  (rec_pop_data),
      .count_o     (rec_count)
  );

  // Size the next burst; the ring is aligned to at least 256 bytes
  assign unformed = reserved_q[REC_COUNT_W-1:0] - formed_q[REC_COUNT_W-1:0];
  assign to_boundary = BURST_LEN_W'(BURST_RECORDS) - BURST_LEN_W'(formed_q[BURST_OFF_W-1:0]);
  assign reaches_boundary = REC_COUNT_W'(to_boundary) <= unformed;
  assign burst_len = reaches_boundary ? to_boundary : BURST_LEN_W'(unformed);

  // Form a burst once the address register and a response place are free
  assign b_fire = m_axi_bvalid_i && bready_q;
  assign b_error = m_axi_bresp_i[1];
  assign b_error_now = b_fire && b_error;
  assign form = !error_q && !b_error_now && (unformed != '0) && (!awvalid_q || m_axi_awready_i) &&
                blen_push_ready && wlen_push_ready &&
                (reaches_boundary || (bursts_out < BURST_COUNT_W'(EAGER_BURSTS)));
  assign formed_offset = formed_q & ring_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q <= 1'b0;
      awaddr_q  <= '0;
      awlen_q   <= '0;
    end else begin
      if (form) begin
        awvalid_q <= 1'b1;
        awaddr_q  <= glob_cfg_i.log_base + AXI_ADDR_W'({formed_offset, 4'b0000});
        awlen_q   <= 8'(burst_len - 1'b1);
      end else if (m_axi_awready_i) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  // Queue burst lengths for the W channel and for the responses
  sgi_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(MAX_BURSTS)
  ) u_wlen_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(form),
      .push_ready_o(wlen_push_ready),
      .push_data_i (burst_len),
      .pop_valid_o (wlen_valid),
      .pop_ready_i (wlen_pop),
      .pop_data_o  (wlen_head),
      .count_o     (wlen_count)
  );

  sgi_fifo #(
      .WIDTH(BURST_LEN_W),
      .DEPTH(MAX_BURSTS)
  ) u_blen_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(form),
      .push_ready_o(blen_push_ready),
      .push_data_i (burst_len),
      .pop_valid_o (blen_valid),
      .pop_ready_i (b_fire),
      .pop_data_o  (blen_head),
      .count_o     (bursts_out)
  );

  // Load W beats of formed bursts; after an error drop whatever was never formed
  assign beat_last = BURST_LEN_W'(beat_q) == wlen_head - 1'b1;
  assign w_load    = wlen_valid && rec_pop_valid && (!wvalid_q || m_axi_wready_i);
  assign wlen_pop  = w_load && beat_last;
  assign w_discard = error_q && !wlen_valid && rec_pop_valid;
  assign rec_pop   = w_load || w_discard;

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      wdata_q <= rec_pop_data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wlast_q  <= 1'b0;
      beat_q   <= '0;
    end else begin
      if (w_load) begin
        wvalid_q <= 1'b1;
        wlast_q  <= beat_last;
        beat_q   <= beat_last ? '0 : beat_q + 1'b1;
      end else if (m_axi_wready_i) begin
        wvalid_q <= 1'b0;
      end
    end
  end

  // Count bursts whose data is complete and whose response is due
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_done_q <= '0;
    end else begin
      w_done_q <= w_done_q + BURST_COUNT_W'(wvalid_q && m_axi_wready_i && wlast_q) -
                  BURST_COUNT_W'(b_fire);
    end
  end

  // Stop on a write error and count every record that was not acknowledged
  assign walk_done = (walk_ptr_q == reserved_q) && !walk_valid_q;
  assign restart = glob_cfg_i.log_restart && error_q && (bursts_out == '0) && walk_done &&
                   !rec_pop_valid && !wvalid_q;

  always_ff @(posedge clk_i) begin
    if (walk_valid_d) begin
      walk_chan_q <= tag_q[walk_ptr_q[TAG_W-1:0]];
      walk_data_q <= tag_data_q[walk_ptr_q[TAG_W-1:0]];
    end
  end

  // Add the moved record to the reserved count. The carries come from the
  // count alone, so the late move only gates the bits that it flips.
  assign reserved_carry = increment_carries(reserved_q);
  assign reserved_moved = reserved_q ^ (reserved_carry & {SEQ_W{move_any}});

  // Number a record that moves as the log is enabled as the new log's first
  assign move_seq = reserved_q[DIST_W-1:0] & {DIST_W{!enable_edge}};

  always_comb begin
    reserved_d   = reserved_moved;
    formed_d     = form ? formed_q + SEQ_W'(burst_len) : formed_q;
    wptr_d       = (b_fire && !error_q && !b_error) ? wptr_q + SEQ_W'(blen_head) : wptr_q;
    error_d      = error_q;
    walk_valid_d = error_q && (walk_ptr_q != reserved_q);
    walk_ptr_d   = walk_valid_d ? walk_ptr_q + 1'b1 : walk_ptr_q;
    counted_d    = walk_valid_q ? counted_q + 1'b1 : counted_q;

    // Restart the pointers when the log is enabled or restarted
    if (enable_edge) begin
      reserved_d = SEQ_W'(move_any);
      formed_d   = '0;
      wptr_d     = '0;
    end else if (restart) begin
      reserved_d = wptr_q;
      formed_d   = wptr_q;
    end

    // Walk the lost records once, one per cycle
    if (b_error_now && !error_q) begin
      error_d      = 1'b1;
      walk_ptr_d   = wptr_q;
      counted_d    = wptr_q;
      walk_valid_d = 1'b0;
    end else if (restart) begin
      error_d      = 1'b0;
      walk_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q     <= 1'b0;
      error_q      <= 1'b0;
      walk_valid_q <= 1'b0;
      walk_ptr_q   <= '0;
      counted_q    <= '0;
      reserved_q   <= '0;
      formed_q     <= '0;
      wptr_q       <= '0;
    end else begin
      bready_q     <= 1'b1;
      error_q      <= error_d;
      walk_valid_q <= walk_valid_d;
      walk_ptr_q   <= walk_ptr_d;
      counted_q    <= counted_d;
      reserved_q   <= reserved_d;
      formed_q     <= formed_d;
      wptr_q       <= wptr_d;
    end
  end

  // Drive the ports
  assign m_axi_awvalid_o = awvalid_q;
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = awlen_q;
  assign m_axi_awsize_o  = AXI_SIZE_16;
  assign m_axi_awburst_o = AXI_BURST_INCR;
  assign m_axi_awcache_o = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot_o  = 3'b000;
  assign m_axi_wvalid_o  = wvalid_q;
  assign m_axi_wdata_o   = wdata_q;
  assign m_axi_wstrb_o   = '1;
  assign m_axi_wlast_o   = wlast_q;
  assign m_axi_bready_o  = bready_q;
  assign wptr_o          = wptr_q;
  assign error_o         = error_q;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      log_status_o[c].pending        = has_staged[c] || outstanding_q[c];
      log_status_o[c].truncated      = truncated_q[c];
      log_status_o[c].error_drop     = error_drop_q[c];
      log_status_o[c].overflow_count = overflow_q[c];
      log_status_o[c].staged         = staged_q[c];
    end
  end

  assign unused_inputs = ^{m_axi_bid_i, m_axi_bresp_i[0], rec_count, wlen_count, glob_cfg_i.budget, glob_cfg_i.prep_lead,
                           glob_cfg_i.hs_timeout, chan_cfg_i};

  // Interface rules
  `SGI_ASSERT(aw_stable_a, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                           ({m_axi_awaddr_o, m_axi_awlen_o}))
  `SGI_ASSERT(w_stable_a, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                          ({m_axi_wdata_o, m_axi_wlast_o}))
  `SGI_ASSERT(b_expected_a, b_fire |-> blen_valid && (w_done_q != '0))
  `SGI_ASSERT(b_id_a, m_axi_bvalid_i |-> m_axi_bid_i == '0)
  `SGI_ASSERT(aw_in_block_a,
              m_axi_awvalid_o |-> {1'b0, m_axi_awaddr_o[7:4]} + {1'b0, m_axi_awlen_o[3:0]} < 5'd16)
  `SGI_ASSERT(aw_len_a, m_axi_awvalid_o |-> m_axi_awlen_o < 8'(BURST_RECORDS))
  `SGI_ASSERT(size_range_a,
              log_en |-> (glob_cfg_i.log_size_log2 >= 5'd4) && (glob_cfg_i.log_size_log2 <= 5'd20))

  // Queues and pointers
  `SGI_ASSERT(rec_push_room_a, move_any |-> rec_push_ready)
  `SGI_ASSERT(rec_in_queue_a, !error_q |-> 32'(unformed) <= 32'(rec_count))
  `SGI_ASSERT(bursts_bound_a, 32'(bursts_out) <= MAX_BURSTS)
  `SGI_ASSERT(w_done_bound_a, w_done_q <= bursts_out)
  `SGI_ASSERT(pointer_order_a, (formed_q - wptr_q) <= (reserved_q - wptr_q))
  `SGI_ASSERT(tags_bound_a, (reserved_q - done_ptr) <= SEQ_W'(IN_FLIGHT_MAX))
  `SGI_ASSERT(no_aw_after_error_a, error_q |-> !form)
  `SGI_ASSERT(restart_unstaged_a, restart |-> has_staged == '0)
  `SGI_ASSERT(walk_bound_a, error_q |-> (walk_ptr_q - counted_q) <= 32'd1)

  // Match the reserved and ring counts to the plain sums
  `SGI_ASSERT(reserved_form_a, reserved_moved == reserved_q + SEQ_W'(move_any))
  `SGI_ASSERT(ring_used_form_a, ring_used_d == reserved_d - glob_cfg_i.log_rptr)

  // Reserve only free ring places
  `SGI_ASSERT(ring_reserve_a, move_any |-> ring_used_q < (ring_mask_q + 1'b1))

  // The log is enabled with nothing queued or written, and a record that moves in that
  // cycle takes the first place
  `SGI_ASSERT(enable_quiet_a,
              enable_edge |-> (rec_count == '0) && (bursts_out == '0) && !awvalid_q && !wvalid_q)
  `SGI_ASSERT(enable_move_a, enable_edge && move_any |=> (reserved_q == SEQ_W'(1)))

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_channel_checks
    // Stage no fail record after a drop of the job, and nothing after a dropped DATA record
    `SGI_ASSERT(fail_prefix_a, stage[c][0] && !arrival_data[c][0] |-> !truncated_q[c])
    `SGI_ASSERT(closed_a,
                (stage[c] != '0) |-> !closed_q[c] && (drop_staged[c] == '0) && !drop_walk[c])

    // A DATA record is not dropped for an earlier dropped fail record
    `SGI_ASSERT(data_kept_a,
                take[c][0] && arrival_data[c][0] && truncated_q[c] && !closed_q[c] && !error_q &&
                !purge[c] && !cap_reached[c][0] |-> stage[c][0])
    `SGI_ASSERT(skip_counted_a, skip[c] |-> (overflow_add[c] != '0))

    `SGI_ASSERT(stage_in_order_a, stage[c][1] |-> stage[c][0])
    `SGI_ASSERT(slot_order_a, rec_valid_i[c][1] |-> rec_valid_i[c][0])
    `SGI_ASSERT(slot1_data_a, rec_valid_i[c][1] |-> rec_i[c][1].kind == REC_DATA)
    `SGI_ASSERT(staging_bound_a, 32'(staged_q[c]) <= STAGE_DEPTH)
    `SGI_ASSERT(staging_no_overflow_a,
                32'(kept[c]) + 32'(stage[c][0]) + 32'(stage[c][1]) <= STAGE_DEPTH)
    `SGI_ASSERT(remove_bound_a, removed[c] <= staged_q[c])
    `SGI_ASSERT(drop_marks_a, (overflow_add[c] != '0) && !job_start_i[c] |=> truncated_q[c])
    `SGI_ASSERT(overflow_add_bound_a, overflow_add[c] <= COUNT_W'(4))
    `SGI_ASSERT(overflow_low_a,
                overflow_low[c] == {1'b0, overflow_q[c][1:0]} + overflow_add[c][2:0])
    `SGI_ASSERT(grant_cases_a,
                (move[c] == move_if[arb_gnt[c]]) && (no_space[c] == purge_if[arb_gnt[c]]))
    `SGI_ASSERT(accepted_next_a, accepted_next_q[c] == {1'b0, accepted_q[c]} + 1'b1)
    `SGI_ASSERT(cap_second_a,
                rec_valid_i[c][1] |-> cap_reached[c][1] ==
                ({1'b0, accepted_q[c]} + 1'b1 >= {1'b0, chan_cfg_i[c].log_cap}))
    `SGI_ASSERT(overflow_upper_inc_a, overflow_upper_inc_q[c] == overflow_q[c][COUNT_W-1:2] + 1'b1)
    `SGI_ASSERT(overflow_count_a,
                !job_start_i[c] |=> overflow_q[c] == $past(overflow_q[c] + overflow_add[c]))
    `SGI_ASSERT(start_quiet_a, job_start_i[c] |-> (rec_valid_i[c] == '0) && !has_staged[c])
    `SGI_ASSERT(pending_known_a, !$isunknown(log_status_o[c].pending))

    // The records of a collected cycle always find a free place: a DATA record, and a
    // fail record that arrives with one
    `SGI_ASSERT(collected_place0_a,
                take[c][0] && (arrival_data[c][0] || arrival_valid[c][1]) && !closed_q[c] &&
                !error_q && !purge[c] && !cap_reached[c][0] |-> !no_place[c][0])
    `SGI_ASSERT(collected_place1_a,
                take[c][1] && stage[c][0] && !cap_reached[c][1] |-> !no_place[c][1])
  end

`ifdef SGI_ASSERTIONS_ON
  // Check W beats per burst against the lengths the AW channel showed
  logic [7:0] sva_len_q[MAX_BURSTS];
  logic [BURST_COUNT_W-1:0] sva_wr_q;
  logic [BURST_COUNT_W-1:0] sva_rd_q;
  logic [7:0] sva_beats_q;
  logic sva_aw_held_q;
  logic sva_aw_new;

  assign sva_aw_new = m_axi_awvalid_o && !sva_aw_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_wr_q      <= '0;
      sva_rd_q      <= '0;
      sva_beats_q   <= '0;
      sva_aw_held_q <= 1'b0;
    end else begin
      sva_aw_held_q <= m_axi_awvalid_o && !m_axi_awready_i;
      if (sva_aw_new) begin
        sva_len_q[sva_wr_q[BURST_COUNT_W-2:0]] <= m_axi_awlen_o;
        sva_wr_q                               <= sva_wr_q + 1'b1;
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        sva_beats_q <= m_axi_wlast_o ? '0 : sva_beats_q + 1'b1;
        if (m_axi_wlast_o) begin
          sva_rd_q <= sva_rd_q + 1'b1;
        end
      end
    end
  end

  `SGI_ASSERT(w_after_aw_a, m_axi_wvalid_o |-> (sva_wr_q != sva_rd_q) || sva_aw_new)

  // Number the staged records of each channel and check that they leave in that order
  logic      [NUM_CHANNELS-1:0][1:0] sva_in_q;
  logic      [NUM_CHANNELS-1:0][1:0] sva_out_q;
  fail_rec_t [NUM_CHANNELS-1:0][3:0] sva_ring_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sva_in_q  <= '0;
      sva_out_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (stage[c][0]) begin
          sva_ring_q[c][sva_in_q[c]] <= arrival_rec[c][0];
        end
        if (stage[c][1]) begin
          sva_ring_q[c][sva_in_q[c]+2'd1] <= arrival_rec[c][1];
        end
        sva_in_q[c]  <= sva_in_q[c] + 2'(stage[c][0]) + 2'(stage[c][1]);
        sva_out_q[c] <= sva_out_q[c] + 2'(removed[c]);
      end
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_order_checks
    `SGI_ASSERT(staged_count_a, sva_in_q[c] - sva_out_q[c] == 2'(staged_q[c]))
    `SGI_ASSERT(leave_in_order_a,
                move[c] |-> move_rec == {sva_ring_q[c][sva_out_q[c]][REC_W-1:28], 4'(c),
                                         sva_ring_q[c][sva_out_q[c]][23:0]})
  end
  `SGI_ASSERT(
      w_beats_a,
      m_axi_wvalid_o && (sva_wr_q != sva_rd_q) |-> (sva_beats_q <= sva_len_q[sva_rd_q[BURST_COUNT_W-2:0]]) && (m_axi_wlast_o == (sva_beats_q == sva_len_q[sva_rd_q[BURST_COUNT_W-2:0]])))
`endif

endmodule
