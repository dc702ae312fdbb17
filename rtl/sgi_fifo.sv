// Synchronous FIFO

`include "sgi_assert.svh"

module sgi_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Push side
    input  logic             push_valid_i,
    output logic             push_ready_o,
    input  logic [WIDTH-1:0] push_data_i,

    // Pop side, one cycle behind the push
    output logic             pop_valid_o,
    input  logic             pop_ready_i,
    output logic [WIDTH-1:0] pop_data_o,

    output logic [COUNT_W-1:0] count_o
);

  logic [  WIDTH-1:0] storage_q   [DEPTH];
  logic [  PTR_W-1:0] write_ptr_q;
  logic [  PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic               push;
  logic               pop;

  // Check the size
  if (DEPTH < 2) begin : gen_depth_check
    $error("sgi_fifo needs DEPTH of at least 2");
  end

  assign push_ready_o = (count_q != COUNT_W'(DEPTH));
  assign pop_valid_o  = (count_q != '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign count_o      = count_q;

  // Read the head. A depth that is not a power of two reads the last place
  // for the pointer values past it, which never occur, so that no read falls
  // outside the storage.
  if (DEPTH == (1 << PTR_W)) begin : gen_read_whole
    assign pop_data_o = storage_q[read_ptr_q];
  end else begin : gen_read_part
    always_comb begin
      pop_data_o = storage_q[DEPTH-1];
      for (int place = 0; place < DEPTH - 1; place++) begin
        if (read_ptr_q == PTR_W'(place)) begin
          pop_data_o = storage_q[place];
        end
      end
    end
  end

  // Store the push side's word in the free place at the write pointer in
  // every cycle with room. Only the pointer waits for the push, so the late
  // push valid never drives the enables of the whole storage.
  always_ff @(posedge clk_i) begin
    if (push_ready_o) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == PTR_W'(DEPTH - 1)) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  `SGI_ASSERT_KNOWN(push_valid_known_a, push_valid_i)
  `SGI_ASSERT_KNOWN(pop_ready_known_a, pop_ready_i)
  `SGI_ASSERT(push_data_known_a, push |-> !$isunknown(push_data_i))
  `SGI_ASSERT(pop_data_known_a, pop_valid_o |-> !$isunknown(pop_data_o))
  `SGI_ASSERT(count_range_a, 32'(count_q) <= DEPTH)
  `SGI_ASSERT(count_step_a, 1'b1 |=> count_q == $past(count_q) + $past(push) - $past(pop))
  `SGI_ASSERT(pointer_match_a, (write_ptr_q == read_ptr_q) == (!pop_valid_o || !push_ready_o))
  `SGI_ASSERT(pop_hold_a, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(pop_data_o))
  `SGI_ASSERT(full_hold_a, !push_ready_o && !pop_ready_i |=> !push_ready_o)

endmodule
