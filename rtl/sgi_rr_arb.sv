// Round-robin arbiter

`include "sgi_assert.svh"

module sgi_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    output logic [N-1:0] gnt_o,
    input  logic         advance_i
);

  logic [  N-1:0] first_q;
  logic [2*N-1:0] req_twice;
  logic [2*N-1:0] first_low;
  logic [2*N-1:0] gnt_twice;
  logic [  N-1:0] first_next;

  // Pick the first request at or above first_q, wrapping around
  assign req_twice  = {req_i, req_i};
  assign first_low  = {{N{1'b0}}, first_q};
  assign gnt_twice  = req_twice & ~(req_twice - first_low);
  assign gnt_o      = gnt_twice[N-1:0] | gnt_twice[2*N-1:N];

  // Rotate the grant by one place
  assign first_next = N'({gnt_o, gnt_o} >> (N - 1));

  // Move past the grant when it is used
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= N'(1);
    end else if (advance_i && (req_i != '0)) begin
      first_q <= first_next;
    end
  end

  `SGI_ASSERT_KNOWN(req_known_a, req_i)
  `SGI_ASSERT_KNOWN(advance_known_a, advance_i)
  `SGI_ASSERT(first_onehot_a, $onehot(first_q))
  `SGI_ASSERT(gnt_onehot_a, $onehot0(gnt_o))
  `SGI_ASSERT(gnt_requested_a, (gnt_o & ~req_i) == '0)
  `SGI_ASSERT(gnt_any_a, (req_i != '0) == (gnt_o != '0))
  `SGI_ASSERT(advance_granted_a, advance_i |-> gnt_o != '0)

endmodule
