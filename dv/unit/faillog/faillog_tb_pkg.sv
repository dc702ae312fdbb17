// Fail-log testbench classes

package faillog_tb_pkg;
  import sgi_pkg::*;

  `include "faillog_knobs.svh"
  `include "faillog_bus.svh"
  `include "faillog_model.svh"
  `include "faillog_env.svh"
  `include "faillog_tests.svh"
endpackage
