// Interpreter decode lead

`include "sgi_assert.svh"

module sgi_interp_lead #(
    localparam int unsigned LEAD_W = 8,
    localparam int unsigned K_W = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,
    input logic flush_i,
    input logic dispatch_i,

    // Decode of the first step, and what K depends on
    input logic step_decode_i,
    input logic error_push_i,
    input logic poll_i,
    input logic los_i,
    input logic shift_i,
    input logic shift_fast_i,
    input logic lbist_i,
    input logic count_one_i,
    input logic length_one_i,

    // Class of the cycle
    input logic stopped_i,
    input logic advance_i,
    input logic goes_on_i,
    input logic words_wait_i,

    output logic late_o
);

  localparam logic signed [LEAD_W-1:0] LEAD_MAX = {1'b0, {(LEAD_W - 1) {1'b1}}};
  localparam logic signed [LEAD_W-1:0] LEAD_MIN = {1'b1, {(LEAD_W - 1) {1'b0}}};

  logic                     restart;
  logic                     progress;
  logic                     started_q;
  logic                     dispatched_q;
  logic        [   K_W-1:0] k_q;
  logic        [   K_W-1:0] age_q;
  logic                     early;
  logic signed [LEAD_W-1:0] lead_q;
  logic signed [LEAD_W-1:0] lead_d;
  logic        [   K_W-1:0] first_k;
  logic signed [LEAD_W-1:0] lead_up;
  logic signed [LEAD_W-1:0] lead_down;
  logic signed [LEAD_W-1:0] lead_room;
  logic signed [LEAD_W-1:0] lead_go;
  logic signed [LEAD_W-1:0] lead_wait;

  // K of the first step
  always_comb begin
    if (poll_i) begin
      first_k = K_W'(4);
    end else if (los_i) begin
      first_k = K_W'(5);
    end else if (shift_i) begin
      first_k = !shift_fast_i ? K_W'(7) : (count_one_i ? K_W'(5) : K_W'(6));
    end else if (lbist_i) begin
      first_k = length_one_i ? K_W'(6) : K_W'(7);
    end else begin
      first_k = K_W'(3);
    end
  end

  // Values for progress and for each wait
  assign lead_up = (lead_q == LEAD_MAX) ? LEAD_MAX : lead_q + 1'b1;
  assign lead_down = (lead_q == LEAD_MIN) ? LEAD_MIN : lead_q - 1'b1;
  assign lead_room = (lead_q[LEAD_W-1] || (lead_q == '0)) ? '0 : lead_q - 1'b1;

  // Before dispatch the account is taken to dispatch as early as the first
  // step allows: it moves with the decode for K cycles and then stands, and
  // it waits for room where the decode does
  assign early = (age_q < k_q);
  assign lead_go = (dispatched_q || early) ? lead_q : lead_up;
  assign lead_wait = (words_wait_i && (dispatched_q || early)) ? lead_down
                     : (dispatched_q ? lead_room : lead_q);

  // The cursor's advance settles late, so it picks last
  assign restart = job_start_i || flush_i;
  assign progress = advance_i || goes_on_i;

  always_comb begin
    lead_d = lead_q;
    if (restart) begin
      lead_d = '0;
    end else if (!started_q) begin
      lead_d = '0;
    end else if (!stopped_i) begin
      lead_d = progress ? lead_go : lead_wait;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_q       <= '0;
      started_q    <= 1'b0;
      dispatched_q <= 1'b0;
      k_q          <= '0;
      age_q        <= '0;
    end else begin
      lead_q <= lead_d;
      if (restart) begin
        started_q    <= 1'b0;
        dispatched_q <= 1'b0;
        k_q          <= '0;
        age_q        <= '0;
      end else begin
        if (!started_q && (step_decode_i || error_push_i)) begin
          started_q <= 1'b1;
          k_q       <= step_decode_i ? first_k : K_W'(3);
        end
        if (started_q && early) begin
          age_q <= age_q + 1'b1;
        end
        if (dispatch_i) begin
          dispatched_q <= 1'b1;
        end
      end
    end
  end

  assign late_o = lead_q[LEAD_W-1];

  `SGI_ASSERT_KNOWN(lead_known_a, {lead_q, started_q, dispatched_q})
  `SGI_ASSERT(zero_before_start_a, !started_q |-> (lead_q == '0))
  `SGI_ASSERT(
      start_value_a,
      !started_q && !restart && (step_decode_i || error_push_i) |=> (lead_q == '0) && (k_q >= K_W'(3)))
  `SGI_ASSERT(stopped_holds_a, started_q && stopped_i && !restart |=> $stable(lead_q))
  `SGI_ASSERT(early_falls_a, started_q && !dispatched_q && early && !restart |=> (lead_q <= $past
                             (lead_q)))
  `SGI_ASSERT(late_rises_a, started_q && !dispatched_q && !early && !restart |=> (lead_q >= $past
                            (lead_q)))
  `SGI_ASSERT(dispatch_not_early_a,
              dispatch_i && !restart && !stopped_i |-> started_q && ((32'(age_q) + 1) >= 32'(k_q)))
  `SGI_ASSERT(progress_holds_a, started_q && dispatched_q && progress && !restart |=> $stable
                                (lead_q))
  `SGI_ASSERT(
      room_wait_clears_a,
      started_q && dispatched_q && !stopped_i && !progress && !words_wait_i && !restart |=> (lead_q >= 0))
  `SGI_ASSERT(top_holds_a, (lead_q == LEAD_MAX) && !restart |=> (lead_q != LEAD_MIN))
  `SGI_ASSERT(bottom_holds_a, (lead_q == LEAD_MIN) && !restart |=> (lead_q != LEAD_MAX))

endmodule
