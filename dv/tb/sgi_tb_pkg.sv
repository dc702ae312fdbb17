// Top-level testbench package

package sgi_tb_pkg;

  `include "sgi_tb_types.svh"
  `include "sgi_core_model.svh"
  `include "sgi_program.svh"
  `include "sgi_ref_model.svh"
  `include "sgi_scan_gen.svh"
  `include "sgi_axi_mem.svh"
  `include "sgi_chan_agent.svh"
  `include "sgi_apb.svh"
  `include "sgi_job.svh"
  `include "sgi_replay.svh"
  `include "sgi_coverage.svh"
  `include "sgi_env.svh"
  `include "sgi_test_base.svh"
  `include "sgi_tests_regs.svh"
  `include "sgi_tests_jobs.svh"
  `include "sgi_tests_errors.svh"
  `include "sgi_tests_aborts.svh"
  `include "sgi_tests_cores.svh"
  `include "sgi_tests_review.svh"
  `include "sgi_tests_buserr.svh"
  `include "sgi_tests_fetch.svh"
  `include "sgi_tests_boundary.svh"
  `include "sgi_tests_dcmp.svh"
  `include "sgi_tests.svh"
endpackage
