// Shift record extractor

`include "sgi_assert.svh"

module sgi_interp_extract
  import sgi_pkg::*;
#(
    localparam int unsigned PAIR_W = 2 * AXI_DATA_W,
    localparam int unsigned OFFSET_W = $clog2(AXI_DATA_W),
    localparam int unsigned FIELDS = 3,
    localparam int unsigned ALIGNED_W = FIELDS * PORT_W,
    localparam int unsigned FIELD_OFF_W = $clog2(ALIGNED_W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // Record issue: the current line pair and the record's first bit
    input logic                issue_i,
    input logic [  PAIR_W-1:0] pair_i,
    input logic [OFFSET_W-1:0] offset_i,

    // Record format, held from the issue cycle through the next cycle
    input logic       [    WIDTH_W-1:0] width_i,
    input logic                         stim_fill_i,
    input logic       [     PORT_W-1:0] fill_i,
    input logic                         expect_i,
    input mask_mode_e                   mask_mode_i,
    input logic       [     PORT_W-1:0] static_mask_i,
    input logic       [FIELD_OFF_W-1:0] expect_offset_i,
    input logic       [FIELD_OFF_W-1:0] mask_offset_i,

    // Finished record, pushed into the record queue
    output logic    push_o,
    output record_t rec_o
);

  logic                 aligned_valid_q;
  logic [ALIGNED_W-1:0] aligned_q;
  logic [ALIGNED_W-1:0] aligned_next;
  logic [   PORT_W-1:0] lanes;
  logic [   PORT_W-1:0] expect_field;
  logic [   PORT_W-1:0] mask_stream;
  logic [   PORT_W-1:0] mask_field;

  // Align the record to bit 0
  assign aligned_next = ALIGNED_W'(pair_i >> offset_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aligned_valid_q <= 1'b0;
    end else begin
      aligned_valid_q <= issue_i && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      aligned_q <= aligned_next;
    end
  end

  // Split the fields
  assign lanes        = ~({PORT_W{1'b1}} << width_i);
  assign expect_field = PORT_W'(aligned_q >> expect_offset_i);
  assign mask_stream  = PORT_W'(aligned_q >> mask_offset_i);

  always_comb begin
    unique case (mask_mode_i)
      MASK_NONE:   mask_field = '0;
      MASK_STATIC: mask_field = static_mask_i;
      MASK_STREAM: mask_field = mask_stream;
      default:     mask_field = '1;
    endcase
  end

  always_comb begin
    rec_o              = '0;
    rec_o.stim         = (stim_fill_i ? fill_i : aligned_q[PORT_W-1:0]) & lanes;
    rec_o.expect_bits  = expect_i ? (expect_field & lanes) : '0;
    rec_o.mask         = mask_field | ~lanes;
    rec_o.expect_valid = expect_i;
  end

  assign push_o = aligned_valid_q && !flush_i;

  `SGI_ASSERT_KNOWN(issue_known_a, issue_i)
  `SGI_ASSERT(width_range_a, issue_i |-> (width_i != '0) && (32'(width_i) <= PORT_W))
  `SGI_ASSERT(push_follows_issue_a, push_o |-> $past(issue_i))
  `SGI_ASSERT(record_known_a, push_o |-> !$isunknown(rec_o))
  `SGI_ASSERT(
      offsets_range_a,
      issue_i |-> (32'(expect_offset_i) <= 2 * PORT_W) && (32'(mask_offset_i) <= 2 * PORT_W))

endmodule
