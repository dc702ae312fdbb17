// Test by name

`include "sgi_tests_crc_load.svh"
`include "sgi_tests_ecc.svh"
`include "sgi_tests_selftest.svh"
`include "sgi_tests_selftest_causes.svh"
`include "sgi_tests_lbist.svh"
`include "sgi_tests_exits.svh"
`include "sgi_tests_first_fill.svh"
`include "sgi_tests_fill_decode.svh"
`include "sgi_tests_fill_random.svh"

function automatic sgi_test_base make_test(sgi_env env, string name);
  env.coverage.attach(env);
  case (name)
    "model_check", "reg_map": begin
      sgi_test_regs test = new(env, name);
      return test;
    end
    "main_path", "all_channels", "random_programs", "diagnosis": begin
      sgi_test_jobs test = new(env, name);
      return test;
    end
    "illegal", "timed", "periodic", "power": begin
      sgi_test_sched test = new(env, name);
      return test;
    end
    "abort_states", "abort_reads", "handshakes", "reset_traffic", "random_state",
        "log_overflow", "delivery", "boundary_waits": begin
      sgi_test_aborts test = new(env, name);
      return test;
    end
    "r2_stale_reads", "r2_abort_timed", "r2_los", "r2_fill_starve", "r2_underrun",
        "r2_occ_late_fall", "abort_drain", "cause_collision", "never_answers": begin
      sgi_test_review test = new(env, name);
      return test;
    end
    "bus_error": begin
      sgi_test_buserr test = new(env, name);
      return test;
    end
    "worst_bank_run": begin
      sgi_test_fetch test = new(env, name);
      return test;
    end
    "boundary_runs", "lone_bounds", "lone_long", "boundary_late_pattern",
        "boundary_record_edge", "boundary_run_gaps", "long_runs": begin
      sgi_test_boundary test = new(env, name);
      return test;
    end
    "refill_records", "refill_steps", "refill_random": begin
      sgi_test_boundary_refill test = new(env, name);
      return test;
    end
    "hold_worked", "hold_random", "hold_shapes": begin
      sgi_test_hold_budget test = new(env, name);
      return test;
    end
    "dcmp_follow", "dcmp_first_step", "dcmp_boundary", "dcmp_illegal", "dcmp_abort",
        "dcmp_isolation", "dcmp_boundary_wait": begin
      sgi_test_dcmp test = new(env, name);
      return test;
    end
    "cores_pass", "cores_faulty", "cores_bit_faults", "comp_bypass", "comp_no_update": begin
      sgi_test_cores test = new(env, name);
      return test;
    end
    "cores_lbist_core", "cores_lbist_pattern", "cores_lbist_bit", "cores_lbist_faulty",
        "cores_lbist_faults": begin
      sgi_test_cores_lbist test = new(env, name);
      return test;
    end
    "comp_abort", "comp_isolation": begin
      sgi_test_comp test = new(env, name);
      return test;
    end
    "bist_pass", "bist_repair", "bist_unrepairable", "bist_timeout", "bist_abort_poll",
        "bist_collect_load", "bist_beside_scan", "bist_model", "bist_log_off",
        "bist_dump_after_drop": begin
      sgi_test_bist test = new(env, name);
      return test;
    end
    "poll_serial_done", "poll_last_bit", "poll_timeout", "poll_update", "poll_illegal",
        "collect_bit_records", "collect_log_off", "collect_cap", "collect_write_error",
        "collect_hold", "random_bist": begin
      sgi_test_poll test = new(env, name);
      return test;
    end
    "crc_match", "crc_flip", "crc_changed", "crc_end_early", "crc_exits", "crc_collision",
        "crc_periodic", "crc_random", "crc_pass_bound", "crc_same_cycle",
        "crc_timed_entry": begin
      sgi_test_crc test = new(env, name);
      return test;
    end
    "crc_budget", "crc_reserve", "crc_delivery": begin
      sgi_test_crc_load test = new(env, name);
      return test;
    end
    "ecc_model", "ecc_regs", "ecc_single", "ecc_double", "ecc_crc", "ecc_banks", "ecc_inject",
        "ecc_dr20", "ecc_abort_meet", "ecc_inject_rewrite", "ecc_positions", "ecc_run_meet",
        "ecc_behind_end": begin
      sgi_test_ecc test = new(env, name);
      return test;
    end
    "selftest_known_answer", "selftest_mission", "selftest_mission_outputs", "selftest_abort",
        "selftest_beside_real", "selftest_timed", "selftest_crc", "selftest_causes",
        "selftest_random", "selftest_fault_causes": begin
      sgi_test_selftest test = new(env, name);
      return test;
    end
    "selftest_underrun", "selftest_release_timeout", "selftest_start_missed": begin
      sgi_test_selftest_causes test = new(env, name);
      return test;
    end
    "prpg_stimulus", "prpg_torn_read", "lbist_timing", "lbist_diagnosis", "lbist_collect_hold",
        "lbist_illegal", "lbist_abort", "lbist_selftest", "lbist_delivery", "lbist_random", "lbist_budget": begin
      sgi_test_lbist test = new(env, name);
      return test;
    end
    "periodic_abort", "crc_entry_exit", "lbist_window_sweep": begin
      sgi_test_exits test = new(env, name);
      return test;
    end
    "fill_hold_prep", "fill_hold_armed": begin
      sgi_test_first_fill test = new(env, name);
      return test;
    end
    "fill_decode_beyond", "fill_decode_timed": begin
      sgi_test_fill_decode test = new(env, name);
      return test;
    end
    "fill_random": begin
      sgi_test_fill_random test = new(env, name);
      return test;
    end
    default: begin
      sgi_test_base test = new(env, name);
      return test;
    end
  endcase
endfunction
