// AXI4 read manager

`include "sgi_assert.svh"

module sgi_axi_rd
  import sgi_pkg::*;
#(
    parameter int unsigned LIST_DEPTH = 8,
    localparam int unsigned LIST_W = $clog2(LIST_DEPTH),
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFF_W
) (
    input logic clk_i,
    input logic rst_ni,

    // Job exits and starts that discard the channel's slots
    input logic [NUM_CHANNELS-1:0] drop_i,

    // Test flips of the next ring write of one channel
    input  ecc_inject_t ecc_inject_i,
    output logic        inject_applied_o,

    // Burst requests, one per channel
    input  logic [NUM_CHANNELS-1:0]                  req_i,
    input  logic [NUM_CHANNELS-1:0]                  req_run_i,
    input  logic [NUM_CHANNELS-1:0][LINE_ADDR_W-1:0] req_line_i,
    input  logic [NUM_CHANNELS-1:0][     BEAT_W-1:0] req_beats_i,
    input  logic [NUM_CHANNELS-1:0][     RING_W-1:0] req_ring_i,
    input  logic [NUM_CHANNELS-1:0][     LIST_W-1:0] req_entry_i,
    output logic [NUM_CHANNELS-1:0]                  alloc_o,
    output logic [NUM_CHANNELS-1:0]                  discard_busy_o,

    // AXI4 read address
    output logic                  m_axi_arvalid_o,
    input  logic                  m_axi_arready_i,
    output logic [  AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [           7:0] m_axi_arlen_o,
    output logic [           2:0] m_axi_arsize_o,
    output logic [           1:0] m_axi_arburst_o,
    output logic [           3:0] m_axi_arcache_o,
    output logic [           2:0] m_axi_arprot_o,

    // AXI4 read data
    input  logic                  m_axi_rvalid_i,
    output logic                  m_axi_rready_o,
    input  logic [  AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [           1:0] m_axi_rresp_i,
    input  logic                  m_axi_rlast_i,

    // Beats for the ring
    output logic                    write_o,
    output logic [      CHAN_W-1:0] write_chan_o,
    output logic [      RING_W-1:0] write_ring_o,
    output logic [  AXI_DATA_W-1:0] write_data_o,
    output logic [LINE_CHECK_W-1:0] write_check_o,

    // Completed bursts and bus errors
    output logic                    done_o,
    output logic [      CHAN_W-1:0] done_chan_o,
    output logic [      LIST_W-1:0] done_entry_o,
    output logic [NUM_CHANNELS-1:0] error_o
);

  localparam int unsigned RUN_SLOTS = NUM_SLOTS - FILL_SLOTS;
  localparam int unsigned AR_QUEUE_DEPTH = 2;
  localparam logic [2:0] AR_SIZE_LINE = 3'(LINE_OFF_W);
  localparam logic [1:0] AR_BURST_INCR = 2'b01;
  localparam logic [3:0] AR_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [2:0] AR_PROT_DATA = 3'b000;
  localparam int unsigned PAGE_LINES = 4096 / LINE_BYTES;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    logic [LINE_ADDR_W-1:0] line;
    logic [BEAT_W-1:0]      beats;
  } ar_req_t;

  // Slot table
  logic    [                 NUM_SLOTS-1:0]             slot_busy_q;
  logic    [                 NUM_SLOTS-1:0]             slot_discard_q;
  logic    [                 NUM_SLOTS-1:0][CHAN_W-1:0] slot_chan_q;
  logic    [                 NUM_SLOTS-1:0][RING_W-1:0] slot_ring_q;
  logic    [                 NUM_SLOTS-1:0][LIST_W-1:0] slot_entry_q;
  logic    [                 NUM_SLOTS-1:0][BEAT_W-1:0] slot_beats_q;

  // Arbitration
  logic    [              NUM_CHANNELS-1:0]             run_req;
  logic    [              NUM_CHANNELS-1:0]             fill_req;
  logic    [              NUM_CHANNELS-1:0]             run_gnt;
  logic    [              NUM_CHANNELS-1:0]             fill_gnt;
  logic    [              NUM_CHANNELS-1:0]             gnt;
  logic                                                 run_ok;
  logic                                                 fill_ok;
  logic                                                 use_run;
  logic                                                 use_fill;
  logic                                                 fill_turn_q;
  logic                                                 grant;
  logic                                                 run_free;
  logic                                                 fill_free;
  logic    [                    SLOT_W-1:0]             run_slot;
  logic    [                    SLOT_W-1:0]             fill_slot;
  logic    [                    SLOT_W-1:0]             free_slot;

  // Granted request
  logic    [                    CHAN_W-1:0]             gnt_chan;
  logic    [               LINE_ADDR_W-1:0]             gnt_line;
  logic    [                    BEAT_W-1:0]             gnt_beats;
  logic    [                    RING_W-1:0]             gnt_ring;
  logic    [                    LIST_W-1:0]             gnt_entry;
  logic                                                 gnt_drop;

  // Address queue
  ar_req_t                                              ar_push;
  ar_req_t                                              ar_head;
  logic                                                 ar_push_ready;
  logic    [$clog2(AR_QUEUE_DEPTH + 1)-1:0]             ar_count;

  // Read data input stage
  logic                                                 rready_q;
  logic                                                 beat_q;
  logic    [                  AXI_ID_W-1:0]             beat_id_q;
  logic    [                AXI_DATA_W-1:0]             beat_data_q;
  logic    [                           1:0]             beat_resp_q;
  logic                                                 beat_last_q;

  // Slot lookup stage
  logic    [                    SLOT_W-1:0]             beat_slot;
  logic    [                    CHAN_W-1:0]             beat_chan;
  logic                                                 beat_discard;
  logic                                                 beat_error;
  logic                                                 beat_keep;
  logic                                                 beat_write;

  // Check bits and test flips of the beat
  logic    [              LINE_CHECK_W-1:0]             beat_check;
  logic                                                 inject;
  logic    [                ECC_CODE_W-1:0]             inject_flips;
  logic    [                AXI_DATA_W-1:0]             data_flips;
  logic    [              LINE_CHECK_W-1:0]             check_flips;

  // Ring write and completion stage
  logic                                                 write_q;
  logic    [                    CHAN_W-1:0]             write_chan_q;
  logic    [                    RING_W-1:0]             write_ring_q;
  logic    [                AXI_DATA_W-1:0]             write_data_q;
  logic    [              LINE_CHECK_W-1:0]             write_check_q;
  logic                                                 inject_applied_q;
  logic                                                 done_q;
  logic    [                    CHAN_W-1:0]             done_chan_q;
  logic    [                    LIST_W-1:0]             done_entry_q;
  logic    [              NUM_CHANNELS-1:0]             error_q;

  // Split requests by class. RUN takes IDs below RUN_SLOTS only, and fills
  // and passes take the reserve above it only.
  assign run_req  = req_i & req_run_i;
  assign fill_req = req_i & ~req_run_i;
  assign run_ok   = (run_req != '0) && run_free && ar_push_ready;
  assign fill_ok  = (fill_req != '0) && fill_free && ar_push_ready;

  // Serve RUN first, but give a fill passed over in the last cycle its turn
  assign use_fill = fill_ok && (!run_ok || fill_turn_q);
  assign use_run  = run_ok && !use_fill;
  assign grant    = use_run || use_fill;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_turn_q <= 1'b0;
    end else begin
      fill_turn_q <= fill_ok && use_run;
    end
  end

  sgi_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_run_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (run_req),
      .gnt_o    (run_gnt),
      .advance_i(use_run)
  );

  sgi_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_fill_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fill_req),
      .gnt_o    (fill_gnt),
      .advance_i(use_fill)
  );

  assign gnt     = use_run ? run_gnt : (use_fill ? fill_gnt : '0);
  assign alloc_o = gnt;

  // Find the lowest free slot of each pool
  always_comb begin
    run_free  = 1'b0;
    run_slot  = '0;
    fill_free = 1'b0;
    fill_slot = SLOT_W'(RUN_SLOTS);
    for (int s = RUN_SLOTS - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        run_free = 1'b1;
        run_slot = SLOT_W'(s);
      end
    end
    for (int s = NUM_SLOTS - 1; s >= RUN_SLOTS; s--) begin
      if (!slot_busy_q[s]) begin
        fill_free = 1'b1;
        fill_slot = SLOT_W'(s);
      end
    end
  end

  assign free_slot = use_run ? run_slot : fill_slot;

  // Select the granted request
  always_comb begin
    gnt_chan  = '0;
    gnt_line  = '0;
    gnt_beats = '0;
    gnt_ring  = '0;
    gnt_entry = '0;
    gnt_drop  = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      gnt_chan |= gnt[c] ? CHAN_W'(c) : '0;
      gnt_line |= gnt[c] ? req_line_i[c] : '0;
      gnt_beats |= gnt[c] ? req_beats_i[c] : '0;
      gnt_ring |= gnt[c] ? req_ring_i[c] : '0;
      gnt_entry |= gnt[c] ? req_entry_i[c] : '0;
      gnt_drop |= gnt[c] && drop_i[c];
    end
  end

  // Queue the address. The slot is taken at the grant, so that an exit
  // discards it even while its AR still waits for ARREADY.
  assign ar_push = '{slot: free_slot, line: gnt_line, beats: gnt_beats};

  sgi_fifo #(
      .WIDTH($bits(ar_req_t)),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(grant),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push),
      .pop_valid_o (m_axi_arvalid_o),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (ar_head),
      .count_o     (ar_count)
  );

  assign m_axi_arid_o    = AXI_ID_W'(ar_head.slot);
  assign m_axi_araddr_o  = {ar_head.line, {LINE_OFF_W{1'b0}}};
  assign m_axi_arlen_o   = 8'(ar_head.beats - 1'b1);
  assign m_axi_arsize_o  = AR_SIZE_LINE;
  assign m_axi_arburst_o = AR_BURST_INCR;
  assign m_axi_arcache_o = AR_CACHE_MODIFIABLE;
  assign m_axi_arprot_o  = AR_PROT_DATA;

  // Register the read data, with RREADY high from the first edge out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q    <= 1'b0;
      beat_q      <= 1'b0;
      beat_id_q   <= '0;
      beat_resp_q <= '0;
      beat_last_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
      beat_q   <= m_axi_rvalid_i && rready_q;
      if (m_axi_rvalid_i && rready_q) begin
        beat_id_q   <= m_axi_rid_i;
        beat_resp_q <= m_axi_rresp_i;
        beat_last_q <= m_axi_rlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && rready_q) begin
      beat_data_q <= m_axi_rdata_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  // Look the beat up by its ID, taking a drop in this cycle as a discard
  assign beat_slot      = SLOT_W'(beat_id_q);
  assign beat_chan      = slot_chan_q[beat_slot];
  assign beat_discard   = slot_discard_q[beat_slot] || drop_i[beat_chan];
  assign beat_error     = beat_resp_q[1];
  assign beat_keep      = beat_q && !beat_discard;
  assign beat_write     = beat_keep && !beat_error;

  // Encode both halves of the beat for the bank write
  for (genvar h = 0; h < ECC_HALVES; h++) begin : g_encode
    sgi_ecc_enc u_enc (
        .data_i (beat_data_q[h*ECC_DATA_W+:ECC_DATA_W]),
        .check_o(beat_check[h*ECC_CHECK_W+:ECC_CHECK_W])
    );
  end

  // Flip the armed positions in the first written beat of the channel. The
  // register clears ARMED a cycle after the applied pulse, so the pulse
  // itself blocks a second beat of the channel in that cycle. A write of
  // ECC_INJECT at the edge before arms it anew, and lifts the block.
  assign inject = ecc_inject_i.armed && beat_write && (beat_chan == ecc_inject_i.channel)
                  && !(inject_applied_q && !ecc_inject_i.written);

  always_comb begin
    for (int p = 0; p < ECC_CODE_W; p++) begin
      inject_flips[p] = (32'(ecc_inject_i.position0) == p)
                        || (ecc_inject_i.two && 32'(ecc_inject_i.position1) == p);
    end
    data_flips  = '0;
    check_flips = '0;
    if (inject && !ecc_inject_i.codeword) begin
      data_flips[ECC_DATA_W-1:0]   = inject_flips[ECC_DATA_W-1:0];
      check_flips[ECC_CHECK_W-1:0] = inject_flips[ECC_CODE_W-1:ECC_DATA_W];
    end
    if (inject && ecc_inject_i.codeword) begin
      data_flips[AXI_DATA_W-1:ECC_DATA_W]     = inject_flips[ECC_DATA_W-1:0];
      check_flips[LINE_CHECK_W-1:ECC_CHECK_W] = inject_flips[ECC_CODE_W-1:ECC_DATA_W];
    end
  end

  // Update the slot table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q    <= '0;
      slot_discard_q <= '0;
      slot_chan_q    <= '0;
      slot_ring_q    <= '0;
      slot_entry_q   <= '0;
      slot_beats_q   <= '0;
    end else begin
      // Mark every slot of a leaving job
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot_busy_q[s] && drop_i[slot_chan_q[s]]) begin
          slot_discard_q[s] <= 1'b1;
        end
      end

      // Step the slot of the beat, and discard the rest of a burst after an error
      if (beat_q) begin
        slot_ring_q[beat_slot]  <= slot_ring_q[beat_slot] + 1'b1;
        slot_beats_q[beat_slot] <= slot_beats_q[beat_slot] - 1'b1;
        if (beat_keep && beat_error) begin
          slot_discard_q[beat_slot] <= 1'b1;
        end
        if (beat_last_q) begin
          slot_busy_q[beat_slot] <= 1'b0;
        end
      end

      // Take a free slot for the granted burst
      if (grant) begin
        slot_busy_q[free_slot]    <= 1'b1;
        slot_discard_q[free_slot] <= gnt_drop;
        slot_chan_q[free_slot]    <= gnt_chan;
        slot_ring_q[free_slot]    <= gnt_ring;
        slot_entry_q[free_slot]   <= gnt_entry;
        slot_beats_q[free_slot]   <= gnt_beats;
      end
    end
  end

  // Report discarded slots per channel
  always_comb begin
    discard_busy_o = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (slot_busy_q[s] && slot_discard_q[s]) begin
        discard_busy_o[slot_chan_q[s]] = 1'b1;
      end
    end
  end

  // Pass kept beats to the ring, RLAST to the in-order list and errors up
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q          <= 1'b0;
      write_chan_q     <= '0;
      write_ring_q     <= '0;
      done_q           <= 1'b0;
      done_chan_q      <= '0;
      done_entry_q     <= '0;
      error_q          <= '0;
      inject_applied_q <= 1'b0;
    end else begin
      write_q          <= beat_write;
      write_chan_q     <= beat_chan;
      write_ring_q     <= slot_ring_q[beat_slot];
      done_q           <= beat_write && beat_last_q;
      inject_applied_q <= inject;
      done_chan_q      <= beat_chan;
      done_entry_q     <= slot_entry_q[beat_slot];
      error_q          <= '0;
      if (beat_keep && beat_error) begin
        error_q[beat_chan] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_write) begin
      write_data_q  <= beat_data_q ^ data_flips;
      write_check_q <= beat_check ^ check_flips;
    end
  end

  assign write_o          = write_q;
  assign write_chan_o     = write_chan_q;
  assign write_ring_o     = write_ring_q;
  assign write_data_o     = write_data_q;
  assign write_check_o    = write_check_q;
  assign inject_applied_o = inject_applied_q;
  assign done_o           = done_q;
  assign done_chan_o      = done_chan_q;
  assign done_entry_o     = done_entry_q;
  assign error_o          = error_q;

  // Address handshake
  `SGI_ASSERT(ar_stable_a, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                           ({m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o}))
  `SGI_ASSERT(ar_burst_len_a, m_axi_arvalid_o |-> 32'(m_axi_arlen_o) < MAX_BURST_BEATS)
  `SGI_ASSERT(
      ar_page_a,
      m_axi_arvalid_o |-> 32'(m_axi_araddr_o[11:LINE_OFF_W]) + 32'(m_axi_arlen_o) < PAGE_LINES)
  `SGI_ASSERT(ar_slot_busy_a, m_axi_arvalid_o |-> slot_busy_q[ar_head.slot])
  `SGI_ASSERT(ar_queue_slots_a, 32'(ar_count) <= $countones(slot_busy_q))
  `SGI_ASSERT_KNOWN(ar_valid_known_a, m_axi_arvalid_o)

  // Grants
  `SGI_ASSERT(gnt_onehot_a, $onehot0(gnt))
  `SGI_ASSERT(gnt_requested_a, (gnt & ~req_i) == '0)
  `SGI_ASSERT(gnt_run_first_a, grant && use_run |-> (gnt & ~req_run_i) == '0)
  `SGI_ASSERT(gnt_fill_class_a, grant && !use_run |-> (gnt & req_run_i) == '0)
  `SGI_ASSERT(fill_turn_a, fill_turn_q && fill_ok |-> use_fill)
  `SGI_ASSERT(gnt_beats_a, grant |-> gnt_beats != '0 && 32'(gnt_beats) <= MAX_BURST_BEATS)
  `SGI_ASSERT(alloc_free_slot_a, grant |-> !slot_busy_q[free_slot])

  // Reserve: RUN never takes a reserved ID, fills and passes take nothing else
  `SGI_ASSERT(reserve_run_a, grant && ((gnt & req_run_i) != '0) |-> 32'(free_slot) < RUN_SLOTS)
  `SGI_ASSERT(reserve_fill_a, grant && ((gnt & ~req_run_i) != '0) |-> 32'(free_slot) >= RUN_SLOTS)

  // Slots
  `SGI_ASSERT(beat_slot_busy_a, beat_q |-> slot_busy_q[beat_slot])
  `SGI_ASSERT(beat_in_burst_a, beat_q |-> slot_beats_q[beat_slot] != '0)
  `SGI_ASSERT(beat_last_a, beat_q |-> beat_last_q == (slot_beats_q[beat_slot] == BEAT_W'(1)))
  `SGI_ASSERT(beat_id_range_a, beat_q |-> 32'(beat_id_q) < NUM_SLOTS)
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot_check
    `SGI_ASSERT(discard_sticky_a,
                slot_busy_q[s] && slot_discard_q[s] |=> !slot_busy_q[s] || slot_discard_q[s])
    `SGI_ASSERT(drop_marks_a,
                slot_busy_q[s] && drop_i[slot_chan_q[s]] |=> !slot_busy_q[s] || slot_discard_q[s])
  end

  // Commit rule: a burst is done in the cycle its last beat is written
  `SGI_ASSERT(done_with_write_a, done_q |-> write_q && done_chan_q == write_chan_q)

  // Test flips: one written beat of the armed channel per arming
  `SGI_ASSERT(inject_written_a, inject_applied_q |-> write_q && write_chan_q == $past
                                (ecc_inject_i.channel))
  `SGI_ASSERT(inject_once_a, inject_applied_q && !ecc_inject_i.written |=> !inject_applied_q)
  `SGI_ASSERT(inject_position0_a, ecc_inject_i.armed |-> 32'(ecc_inject_i.position0) < ECC_CODE_W)
  `SGI_ASSERT(inject_position1_a,
              ecc_inject_i.armed && ecc_inject_i.two |-> 32'(ecc_inject_i.position1) < ECC_CODE_W)
  `SGI_ASSERT_KNOWN(inject_known_a, ecc_inject_i.armed)

  `SGI_ASSERT(rresp_known_a, beat_q |-> !$isunknown({beat_id_q, beat_resp_q, beat_last_q}))

endmodule
