// Fail-log test knobs

class faillog_knobs;
  // Ring and software
  rand int unsigned size_log2;
  rand int unsigned read_permille;
  rand int unsigned restart_wait_max;

  // Records: runs of records separated by gaps, jobs of a random length
  rand int unsigned gap_min;
  rand int unsigned gap_max;
  rand int unsigned run_min;
  rand int unsigned run_max;
  rand int unsigned spacing_min;
  rand int unsigned spacing_max;
  rand int unsigned job_min;
  rand int unsigned job_max;
  rand int unsigned idle_max;
  rand int unsigned cap_small_percent;
  rand int unsigned cap_max_small;
  rand int unsigned active_percent;

  // DATA records, alone or behind a fail record of the same cycle, and two DATA records
  rand int unsigned data_percent;
  rand int unsigned pair_percent;

  // Write channel
  rand int unsigned aw_ready_percent;
  rand int unsigned w_ready_percent;
  rand int unsigned stall_permille;
  rand int unsigned stall_min;
  rand int unsigned stall_max;
  rand int unsigned b_latency_min;
  rand int unsigned b_latency_max;
  rand int unsigned b_error_permille;

  // Set by the test: jobs whose log the model predicts exactly
  bit calm;
  bit hold_reads;

  constraint ranges_c {
    size_log2 inside {[4 : 12]};
    read_permille <= 1000;
    restart_wait_max inside {[1 : 400]};
    gap_min <= gap_max;
    gap_max <= 3000;
    run_min >= 1;
    run_min <= run_max;
    run_max <= 64;
    spacing_min >= 1;
    spacing_min <= spacing_max;
    spacing_max <= 200;
    job_min <= job_max;
    job_max <= 1000;
    idle_max inside {[1 : 200]};
    cap_small_percent <= 100;
    cap_max_small <= 40;
    active_percent inside {[1 : 100]};
    data_percent <= 100;
    pair_percent <= 100;
    aw_ready_percent inside {[5 : 100]};
    w_ready_percent inside {[5 : 100]};
    stall_permille <= 10;
    stall_min <= stall_max;
    stall_max <= 4000;
    b_latency_min <= b_latency_max;
    b_latency_max <= 300;
    b_error_permille <= 100;
  }

  function string describe();
    return $sformatf(
        {
          "ring 2^%0d, reads %0d/1000, gaps %0d..%0d, runs %0d..%0d at %0d..%0d, ",
          "jobs %0d..%0d, small caps %0d%%, DATA %0d%%, pairs %0d%%, AW %0d%%, W %0d%%, ",
          "stalls %0d/1000 of ",
          "%0d..%0d, B latency %0d..%0d, B errors %0d/1000%s"
        },
        size_log2,
        read_permille,
        gap_min,
        gap_max,
        run_min,
        run_max,
        spacing_min,
        spacing_max,
        job_min,
        job_max,
        cap_small_percent,
        data_percent,
        pair_percent,
        aw_ready_percent,
        w_ready_percent,
        stall_permille,
        stall_min,
        stall_max,
        b_latency_min,
        b_latency_max,
        b_error_permille,
        calm ? ", exact" : ""
    );
  endfunction
endclass
