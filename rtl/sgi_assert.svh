// Assertion macros

`ifndef SGI_ASSERT_SVH
`define SGI_ASSERT_SVH

// Empty under synthesis and for tools without concurrent assertions
`ifndef SYNTHESIS
`ifndef SGI_NO_SVA
`define SGI_ASSERTIONS_ON
`endif
`endif

`ifdef SGI_ASSERTIONS_ON

`define SGI_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define SGI_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig));

`define SGI_ASSERT_ALWAYS(name, prop) \
  name : assert property (@(posedge clk_i) (prop));

`define SGI_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`define SGI_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

`else

`define SGI_ASSERT(name, prop)
`define SGI_ASSERT_KNOWN(name, sig)
`define SGI_ASSERT_ALWAYS(name, prop)
`define SGI_ASSUME(name, prop)
`define SGI_COVER(name, prop)

`endif

`endif
