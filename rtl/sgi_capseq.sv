// At-speed capture sequencer

`include "sgi_assert.svh"

module sgi_capseq
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control
    input logic isolated_i,
    input logic run_i,
    input logic self_test_i,

    // At-speed step from the port engine
    input logic                start_i,
    input logic [         1:0] pulses_i,
    input logic [         7:0] spacing_i,
    input logic                los_i,
    input logic [WINDOW_W-1:0] window_i,

    // Clock controller
    output logic       occ_req_o,
    input  logic       occ_ack_i,
    output logic [1:0] occ_pulses_o,
    output logic [7:0] occ_spacing_o,
    output logic       occ_los_o,

    // Status
    output logic timeout_o,
    output logic idle_o
);

  logic                req_q;
  logic                fall_wait_q;
  logic [WINDOW_W-1:0] window_q;
  logic                owned_q;
  logic                closed_q;
  logic                timeout_q;
  logic [         1:0] pulses_q;
  logic [         7:0] spacing_q;
  logic                los_q;
  logic                handshake_open;
  logic                raise;
  logic                ack_taken;
  logic                close;
  logic                window_last;

  // Raise only on a low acknowledge; a handshake that closes in this cycle
  // counts as closed, so a window can follow one whose acknowledge fell last
  assign handshake_open = req_q || fall_wait_q;
  assign raise          = start_i && run_i && isolated_i && !occ_ack_i && !req_q;
  assign ack_taken      = req_q && occ_ack_i;
  assign close          = fall_wait_q && !occ_ack_i;
  assign window_last    = (window_q == WINDOW_W'(1));

  // Four-phase handshake; isolation loss drops the request at once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= 1'b0;
      fall_wait_q <= 1'b0;
    end else begin
      req_q <= isolated_i && (raise || (req_q && !occ_ack_i));
      if (ack_taken) begin
        fall_wait_q <= 1'b1;
      end else if (close) begin
        fall_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulses_q  <= '0;
      spacing_q <= '0;
      los_q     <= 1'b0;
    end else if (raise) begin
      pulses_q  <= pulses_i;
      spacing_q <= spacing_i;
      los_q     <= los_i;
    end
  end

  // Time the window; a handshake counts only if this window raised it. A self-test job has no
  // clock controller to wait for, so its window runs out without a timeout.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      owned_q   <= 1'b0;
      closed_q  <= 1'b0;
      timeout_q <= 1'b0;
    end else begin
      timeout_q <= run_i && !self_test_i && window_last && !closed_q && !(owned_q && close);
      if (!run_i) begin
        window_q <= '0;
        owned_q  <= 1'b0;
        closed_q <= 1'b0;
      end else if (start_i) begin
        window_q <= window_i;
        owned_q  <= raise;
        closed_q <= 1'b0;
      end else begin
        if (window_q != '0) begin
          window_q <= window_q - 1'b1;
        end
        if (owned_q && close) begin
          closed_q <= 1'b1;
        end
      end
    end
  end

  assign occ_req_o     = req_q;
  assign occ_pulses_o  = pulses_q;
  assign occ_spacing_o = spacing_q;
  assign occ_los_o     = los_q;
  assign timeout_o     = timeout_q;
  assign idle_o        = !handshake_open;

  // Four-phase rules
  `SGI_ASSERT_KNOWN(ack_known_a, occ_ack_i)
  `SGI_ASSERT_KNOWN(control_known_a, {start_i, run_i, isolated_i, self_test_i})
  `SGI_ASSERT(raise_after_low_ack_a, $rose(occ_req_o) |-> !$past(occ_ack_i))
  `SGI_ASSERT(hold_until_ack_a, $fell(occ_req_o) |-> $past(occ_ack_i) || !$past(isolated_i))
  `SGI_ASSERT(drop_after_ack_a, occ_req_o && occ_ack_i |=> !occ_req_o)
  `SGI_ASSERT(request_isolated_a, occ_req_o |-> $past(isolated_i))
  `SGI_ASSERT(fields_stable_a, occ_req_o && $past(occ_req_o) |-> $stable
                               ({occ_pulses_o, occ_spacing_o, occ_los_o}))
  `SGI_ASSERT(window_length_a, start_i |-> window_i >= WINDOW_W'(4))
  `SGI_ASSERT(timeout_pulse_a, timeout_o |=> !timeout_o)
  `SGI_ASSERT(not_both_phases_a, !(req_q && fall_wait_q))

  // No handshake and no timeout in a self-test job
  `SGI_ASSERT(self_test_isolated_a, self_test_i && run_i |-> !isolated_i)
  `SGI_ASSERT(self_test_quiet_a, self_test_i && run_i |-> !occ_req_o && !timeout_o && idle_o)

`ifdef FORMAL
  // No request without isolation in the cycle before
  logic isolated_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      isolated_seen_q <= 1'b0;
    end else begin
      isolated_seen_q <= isolated_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      request_isolated_f : assert (!occ_req_o || isolated_seen_q);
    end
  end
`endif

endmodule
