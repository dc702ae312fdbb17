// Reset synchronizer

`include "sgi_assert.svh"

module sgi_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  (* async_reg = "true" *) logic [1:0] sync_q;

  // Assert at once, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  `SGI_ASSERT_ALWAYS(assert_follows_a, !rst_ni |-> !rst_no)
  `SGI_ASSERT(release_delay_a, $rose(rst_no) |-> $past(rst_ni) && $past(rst_ni, 2))

endmodule
