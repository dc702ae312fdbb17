// Response side testbench

interface rsp_if (
    input logic clk
);
  import sgi_pkg::*;

  logic                      rst_n;
  logic                      job_start;
  resolution_e               mode;
  logic                      beat_valid;
  beat_t                     beat;
  logic                      op_valid;
  rsp_op_t                   op;
  logic                      op_ready;
  logic                      rec_valid;
  fail_rec_t                 rec;
  verdict_e                  verdict;
  logic        [COUNT_W-1:0] fail_count;
  logic                      idle;
  logic        [ MISR_W-1:0] sig;
endinterface

package rsp_tb_pkg;
  import sgi_pkg::*;

  localparam int unsigned CHANNEL = 5;

  // One response beat or one operation, in program order
  typedef struct {
    bit      is_beat;
    beat_t   beat;
    rsp_op_t op;
  } item_t;

  // Reference of the MISR and compare, from the response compaction rules
  class rsp_ref;
    resolution_e mode;
    bit [63:0] sig;
    bit [63:0] taps;
    bit [63:0] seed;
    int unsigned fails;
    fail_rec_t recs[$];

    function void start(resolution_e mode);
      this.mode = mode;
      sig       = '0;
      taps      = '0;
      seed      = '0;
      fails     = 0;
      recs.delete();
    endfunction

    function void apply_op(rsp_op_t op);
      fail_rec_t rec;
      case (op.op)
        RSP_TAPS: taps = op.arg;
        RSP_SEED: begin
          sig  = op.arg;
          seed = op.arg;
        end
        RSP_CHECK: begin
          if (sig != op.arg) begin
            fails++;
            if (mode == RES_PATTERN) begin
              rec          = '0;
              rec.pattern  = op.pattern;
              rec.channel  = 4'(CHANNEL);
              rec.kind     = REC_PATTERN;
              rec.position = '0;
              rec.payload  = sig;
              recs.push_back(rec);
            end
          end
          if (mode == RES_PATTERN) sig = seed;
        end
        default:  ;
      endcase
    endfunction

    function void apply_beat(beat_t beat);
      bit [31:0] data;
      bit [31:0] failing;
      fail_rec_t rec;
      data = beat.resp & ~beat.mask;
      sig  = {sig[62:0], 1'b0} ^ (sig[63] ? taps : 64'd0) ^ {32'd0, data};
      if (mode == RES_BIT && beat.expect_valid) begin
        failing = (beat.resp ^ beat.expect_bits) & ~beat.mask;
        if (failing != '0) begin
          fails++;
          rec          = '0;
          rec.pattern  = beat.pattern;
          rec.channel  = 4'(CHANNEL);
          rec.kind     = REC_BIT;
          rec.position = beat.position;
          rec.payload  = {beat.resp, failing};
          recs.push_back(rec);
        end
      end
    endfunction
  endclass

  // A random job: items with the reference state after each of them
  class rsp_job;
    resolution_e        mode;
    int unsigned        width;
    item_t              items          [$];
    bit          [63:0] sig_after      [$];
    int unsigned        fails_after    [$];
    int unsigned        recs_after     [$];
    fail_rec_t          recs           [$];
    int unsigned        beat_count;
    int unsigned        masked_beats;
    int unsigned        checks;
    int unsigned        failing_checks;
    bit                 dense;
    int unsigned        longest_burst;

    rsp_ref             ref_model;

    function new();
      ref_model = new();
    endfunction

    function void add_op(rsp_op_e kind, bit [63:0] arg, bit [23:0] pattern);
      item_t item;
      item.is_beat    = 1'b0;
      item.beat       = '0;
      item.op         = '0;
      item.op.op      = kind;
      item.op.arg     = arg;
      item.op.pattern = pattern;
      item.op.tag     = beat_count;
      items.push_back(item);
      ref_model.apply_op(item.op);
      record_state();
    endfunction

    function void add_beat(beat_t beat);
      item_t item;
      item.is_beat = 1'b1;
      item.beat    = beat;
      item.op      = '0;
      items.push_back(item);
      beat_count++;
      ref_model.apply_beat(beat);
      record_state();
    endfunction

    function void record_state();
      sig_after.push_back(ref_model.sig);
      fails_after.push_back(ref_model.fails);
      recs_after.push_back(ref_model.recs.size());
    endfunction

    function bit [63:0] random64();
      return {$urandom(), $urandom()};
    endfunction

    // Build a program: MISR set-up, patterns of shifts with checks, extra operations
    function void generate_job();
      bit          [23:0] pattern;
      bit          [31:0] static_mask;
      bit          [31:0] lanes;
      int unsigned        segments;
      int unsigned        mask_mode;
      bit                 expect_on;
      int unsigned        flip_percent;
      beat_t              beat;
      bit          [63:0] arg;
      int unsigned        pick;
      int unsigned        burst;
      int unsigned        beats_in_segment;

      pick = $urandom_range(2);
      case (pick)
        0: mode = RES_CORE;
        1: mode = RES_PATTERN;
        default: mode = RES_BIT;
      endcase

      // Dense jobs put bursts of operations between closely spaced beats
      dense         = ($urandom_range(5) == 0);
      longest_burst = 0;
      width         = $urandom_range(1, 32);
      lanes         = (width == 32) ? '1 : ((32'd1 << width) - 1);
      items.delete();
      sig_after.delete();
      fails_after.delete();
      recs_after.delete();
      beat_count     = 0;
      masked_beats   = 0;
      checks         = 0;
      failing_checks = 0;
      ref_model.start(mode);
      pattern     = '0;
      static_mask = $urandom() & $urandom();

      // Most programs set up the MISR first
      if ($urandom_range(9) != 0) begin
        add_op(RSP_TAPS, random64() | 64'h1, pattern);
        add_op(RSP_SEED, ($urandom_range(3) == 0) ? 64'd0 : random64(), pattern);
      end

      segments = $urandom_range(1, 8);
      for (int s = 0; s < segments; s++) begin
        if ($urandom_range(3) != 0) begin
          pattern = 24'($urandom());
        end
        mask_mode    = $urandom_range(3);
        expect_on    = (mode == RES_BIT) ? ($urandom_range(5) != 0) : ($urandom_range(3) == 0);
        flip_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 30);
        beats_in_segment = dense ? $urandom_range(8, 12) : $urandom_range(1, 14);
        for (int position = 0; position < beats_in_segment; position++) begin
          beat          = '0;
          beat.resp     = $urandom() & lanes;
          beat.pattern  = pattern;
          beat.position = 24'(position);
          case (mask_mode)
            0: beat.mask = '0;
            1: beat.mask = static_mask;
            2: beat.mask = $urandom() & $urandom();
            default: beat.mask = '1;
          endcase
          beat.mask |= ~lanes;
          if (beat.mask == '1) masked_beats++;
          beat.expect_valid = expect_on;
          if (expect_on) begin
            beat.expect_bits = beat.resp;
            if ($urandom_range(99) < flip_percent) begin
              beat.expect_bits ^= $urandom() & lanes;
            end
          end
          add_beat(beat);
        end

        // A check after the unload, sometimes behind the next PATTERN; wrong now and then
        if (mode == RES_PATTERN || $urandom_range(2) == 0 || s == segments - 1) begin
          if ($urandom_range(3) == 0) begin
            pattern = 24'($urandom());
          end
          arg = ref_model.sig;
          if ($urandom_range(3) == 0) begin
            arg ^= random64() | 64'h1;
            failing_checks++;
          end
          checks++;
          add_op(RSP_CHECK, arg, pattern);
        end

        // Operations between shifts: a new seed or new taps
        if ($urandom_range(5) == 0) begin
          add_op(RSP_SEED, random64(), pattern);
        end
        if ($urandom_range(7) == 0) begin
          add_op(RSP_TAPS, random64(), pattern);
          add_op(RSP_SEED, random64(), pattern);
        end

        // Fill a dense job's gap with up to eight operations, then give the queue 8 beats to drain
        if (dense) begin
          burst = 0;
          for (int i = items.size() - 1; i >= 0 && !items[i].is_beat; i--) burst++;
          for (int i = burst, n = $urandom_range(burst, 8); i < n; i++) begin
            pick = $urandom_range(2);
            case (pick)
              0: add_op(RSP_TAPS, random64(), pattern);
              1: add_op(RSP_SEED, random64(), pattern);
              default:
              add_op(RSP_CHECK, ($urandom_range(1) == 0) ? ref_model.sig : random64(), pattern);
            endcase
            burst = i + 1;
          end
          if (burst > longest_burst) longest_burst = burst;
        end
      end
      recs = ref_model.recs;
    endfunction
  endclass

  class rsp_env;
    virtual rsp_if vif;
    rsp_job        job;
    int unsigned   errors;
    longint        now;

    // Delivery progress of the current job
    int unsigned   released;  // operations handed to the offer queue
    int unsigned   accepted;  // operations taken by the DUT
    int unsigned   beats_sent;
    int unsigned   next_beat_item;
    int unsigned   gap;
    int unsigned   rec_index;
    int unsigned   stop_at;  // beats after which an aborted job stops
    bit            aborted;
    int unsigned   beat_spacing;
    int unsigned   release_percent;
    int unsigned   beat_percent;
    bit            start_now;
    int unsigned   kept_ops;

    // Coverage
    int unsigned   jobs;
    int unsigned   jobs_by_mode                                       [3];
    int unsigned   beats;
    int unsigned   masked;
    int unsigned   records;
    int unsigned   records_by_kind                                    [4];
    int unsigned   failing_checks;
    int unsigned   aborts;
    int unsigned   resets;
    int unsigned   idle_checks;
    int unsigned   arriving_holds;
    int unsigned   op_full_cycles;
    int unsigned   dense_jobs;
    int unsigned   longest_burst;

    function new(virtual rsp_if vif);
      this.vif = vif;
      job      = new();
      errors   = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", now, text);
      end
    endfunction

    // Items delivered so far form the prefix the DUT can finish
    function int unsigned prefix();
      int unsigned p;
      int unsigned ops_seen;
      int unsigned beats_seen;
      p          = 0;
      ops_seen   = 0;
      beats_seen = 0;
      while (p < job.items.size()) begin
        if (job.items[p].is_beat) begin
          if (beats_seen >= beats_sent) break;
          beats_seen++;
        end else begin
          if (ops_seen >= accepted) break;
          ops_seen++;
        end
        p++;
      end
      return p;
    endfunction

    function void check_record();
      fail_rec_t want;
      if (rec_index >= job.recs.size()) begin
        fail($sformatf("unexpected record %h", vif.rec));
        return;
      end
      want = job.recs[rec_index];
      if (vif.rec !== want) begin
        fail($sformatf("record %0d is %h, expected %h", rec_index, vif.rec, want));
      end
      records_by_kind[int'(want.kind)]++;
      records++;
      rec_index++;
    endfunction

    // At idle the DUT has finished exactly the delivered prefix
    function void check_idle();
      int unsigned p;
      bit [63:0] want_sig;
      int unsigned want_fails;
      int unsigned want_recs;
      p = prefix();
      if (p == 0) begin
        want_sig   = '0;
        want_fails = 0;
        want_recs  = 0;
      end else begin
        want_sig   = job.sig_after[p-1];
        want_fails = job.fails_after[p-1];
        want_recs  = job.recs_after[p-1];
      end
      idle_checks++;
      if (vif.sig !== want_sig)
        fail($sformatf("idle after %0d items: signature %h, expected %h", p, vif.sig, want_sig));
      if (vif.fail_count !== want_fails)
        fail($sformatf(
             "idle after %0d items: fail count %0d, expected %0d", p, vif.fail_count, want_fails));
      if (vif.verdict !== ((want_fails != 0) ? VERDICT_FAIL : VERDICT_PASS))
        fail($sformatf("verdict %s with %0d failures", vif.verdict.name(), want_fails));
      if (rec_index != want_recs)
        fail($sformatf("idle after %0d items: %0d records, expected %0d", p, rec_index, want_recs));
    endfunction

    // Drive the operation and beat streams for the cycle that has just begun
    function void drive();
      int unsigned total_ops;
      int unsigned preceding;
      bit          needed;
      bit          released_now;
      vif.job_start  = 1'b0;
      vif.beat_valid = 1'b0;
      // An aborted job drops every operation behind the last beat sent
      if (aborted) begin
        vif.op_valid = (accepted < kept_ops);
        if (accepted < kept_ops) begin
          vif.op = op_at(accepted);
        end
        return;
      end

      // Queue one operation per cycle at most, as the decoder does, sooner when a beat waits
      total_ops    = ops_before(job.items.size());
      preceding    = ops_before(next_beat_item);
      released_now = 1'b0;
      if (released < total_ops) begin
        needed = (next_beat_item < job.items.size()) && (preceding > released);
        if ($urandom_range(99) < release_percent || (needed && $urandom_range(1) == 1)) begin
          released++;
          released_now = 1'b1;
        end
      end

      // Offer the oldest queued operation
      vif.op_valid = (released > accepted);
      if (released > accepted) begin
        vif.op = op_at(accepted);
      end

      // A beat comes only once every operation before it has been queued
      if (gap > 0) begin
        gap--;
      end else if (next_beat_item < job.items.size() && beats_sent < stop_at
                   && preceding <= released && $urandom_range(
              99
          ) < beat_percent) begin
        vif.beat_valid = 1'b1;
        vif.beat       = job.items[next_beat_item].beat;
        beats_sent++;
        beats++;
        if (vif.beat.mask == '1) masked++;
        if (released_now && preceding == released) arriving_holds++;
        next_beat_item = next_beat_index(next_beat_item + 1);
        gap            = beat_spacing - 1;
        if (!job.dense && $urandom_range(3) == 0) gap += $urandom_range(6);
      end
    endfunction

    function int unsigned ops_before(int unsigned item);
      int unsigned count;
      count = 0;
      for (int i = 0; i < item; i++) begin
        if (!job.items[i].is_beat) count++;
      end
      return count;
    endfunction

    // Released count after one more operation, or unchanged if none is left
    function int unsigned next_op_after(int unsigned count);
      if (count < ops_before(job.items.size())) return count + 1;
      return count;
    endfunction

    // Index of the last beat before an item
    function int unsigned last_beat_item(int unsigned item);
      int i;
      for (i = int'(item) - 1; i > 0 && !job.items[i].is_beat; i--) begin
      end
      return (i < 0) ? 0 : i;
    endfunction

    function int unsigned next_beat_index(int unsigned from);
      int unsigned i;
      i = from;
      while (i < job.items.size() && !job.items[i].is_beat) i++;
      return i;
    endfunction

    function rsp_op_t op_at(int unsigned index);
      int unsigned count;
      count = 0;
      foreach (job.items[i]) begin
        if (!job.items[i].is_beat) begin
          if (count == index) return job.items[i].op;
          count++;
        end
      end
      return '0;
    endfunction

    task automatic run_job(int unsigned max_cycles);
      int unsigned cycles;
      int unsigned quiet;
      bit          reset_now;
      int unsigned reset_cycle;

      job.generate_job();
      jobs++;
      jobs_by_mode[int'(job.mode)]++;
      if (job.dense) dense_jobs++;
      if (job.longest_burst > longest_burst) longest_burst = job.longest_burst;
      failing_checks += job.failing_checks;
      released        = 0;
      accepted        = 0;
      beats_sent      = 0;
      rec_index       = 0;
      gap             = 0;
      aborted         = 1'b0;
      next_beat_item  = next_beat_index(0);
      beat_spacing    = job.dense ? 2 : $urandom_range(2, 4);
      beat_percent    = job.dense ? 100 : 60;
      release_percent = (job.dense || $urandom_range(1) == 0) ? 100 : $urandom_range(5, 60);
      stop_at         = ($urandom_range(5) == 0) ? $urandom_range(job.beat_count) : job.beat_count;
      reset_now       = ($urandom_range(19) == 0);
      reset_cycle     = $urandom_range(5, 60);

      // Start the job, in the first cycle after a reset if there was one
      if (!start_now) begin
        @(posedge vif.clk);
        #1;
      end
      start_now      = 1'b0;
      vif.mode       = job.mode;
      vif.job_start  = 1'b1;
      vif.op_valid   = 1'b0;
      vif.beat_valid = 1'b0;

      cycles         = 0;
      quiet          = 0;
      forever begin
        @(posedge vif.clk);
        now++;
        cycles++;

        // Observe this edge
        if (vif.rec_valid === 1'b1) check_record();
        if (vif.op_valid === 1'b1 && vif.op_ready === 1'b1) accepted++;
        if (vif.op_valid === 1'b1 && vif.op_ready !== 1'b1) op_full_cycles++;
        if (vif.idle === 1'b1 && vif.job_start !== 1'b1) check_idle();
        if (vif.idle === 1'b1 && vif.beat_valid === 1'b1) fail("idle with a beat arriving");
        if (vif.idle === 1'b1 && vif.op_valid === 1'b1) fail("idle with an operation offered");

        // The job ends once everything is delivered, or it is cut short
        if (beats_sent >= stop_at && !aborted && stop_at < job.beat_count) begin
          aborted  = 1'b1;
          kept_ops = (next_beat_item == 0) ? 0 : ops_before(last_beat_item(next_beat_item));
          aborts++;
        end
        if (vif.idle === 1'b1 && (aborted || (beats_sent == job.beat_count && accepted == ops_before(
                job.items.size()
            )))) begin
          quiet++;
          if (quiet >= 3) break;
        end else begin
          quiet = 0;
        end
        if (cycles > max_cycles) begin
          fail("job did not reach idle");
          break;
        end

        #1;
        if (reset_now && cycles == reset_cycle) begin
          pulse_reset();
          return;
        end
        drive();
      end
    endtask

    // Reset in mid-traffic; the next job starts in the first cycle after it
    task automatic pulse_reset();
      vif.rst_n      = 1'b0;
      vif.beat_valid = 1'b0;
      vif.op_valid   = 1'b0;
      vif.job_start  = 1'b0;
      resets++;
      repeat ($urandom_range(1, 3)) @(posedge vif.clk);
      repeat ($urandom_range(1, 3)) #1;
      if (vif.sig !== '0 || vif.fail_count !== '0 || vif.rec_valid !== 1'b0) begin
        fail("state not cleared by reset");
      end
      vif.rst_n = 1'b1;
      start_now = 1'b1;
    endtask

    task automatic run(int unsigned job_count);
      vif.rst_n      = 1'b0;
      vif.job_start  = 1'b0;
      vif.beat_valid = 1'b0;
      vif.beat       = '0;
      vif.op_valid   = 1'b0;
      vif.op         = '0;
      vif.mode       = RES_CORE;
      repeat (3) @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
      for (int j = 0; j < job_count; j++) begin
        run_job(2000);
      end
    endtask

    function bit report();
      bit ok;
      ok = 1'b1;
      $display("rsp: %0d jobs (core %0d, pattern %0d, bit %0d), %0d beats, %0d fully masked", jobs,
               jobs_by_mode[int'(RES_CORE)], jobs_by_mode[int'(RES_PATTERN)],
               jobs_by_mode[int'(RES_BIT)], beats, masked);
      $display("rsp: %0d records (pattern %0d, bit %0d), %0d failing checks planned", records,
               records_by_kind[int'(REC_PATTERN)], records_by_kind[int'(REC_BIT)], failing_checks);
      $display("rsp: %0d jobs cut short, %0d resets, %0d idle checks", aborts, resets, idle_checks);
      $display("rsp: %0d beats with their operation just queued, %0d cycles with the queue full",
               arriving_holds, op_full_cycles);
      $display("rsp: %0d dense jobs, longest burst of operations between beats %0d", dense_jobs,
               longest_burst);
      if (jobs_by_mode[int'(RES_CORE)] < 20 || jobs_by_mode[int'(RES_PATTERN)] < 20 || jobs_by_mode[int'(RES_BIT)] < 20
          || masked < 50 || records_by_kind[int'(REC_PATTERN)] < 20 || records_by_kind[int'(REC_BIT)] < 50
          || aborts < 10 || resets < 5 || arriving_holds < 5 || op_full_cycles < 5
          || dense_jobs < 20 || longest_burst < 8) begin
        ok = 1'b0;
        $error("too little traffic for a verdict");
      end
      return ok;
    endfunction
  endclass
endpackage

module tb_sgi_rsp;
  import sgi_pkg::*;
  import rsp_tb_pkg::*;

  localparam int unsigned JOBS = 400;
  localparam int unsigned MAX_CYCLES = 2_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  rsp_if bus (.clk(clk));

  logic              misr_taps_load;
  logic              misr_seed_load;
  logic [MISR_W-1:0] misr_value;
  logic              misr_step;
  logic [PORT_W-1:0] misr_data;

  sgi_cmp #(
      .CHANNEL(CHANNEL)
  ) u_cmp (
      .clk_i           (clk),
      .rst_ni          (bus.rst_n),
      .job_start_i     (bus.job_start),
      .mode_i          (bus.mode),
      .beat_valid_i    (bus.beat_valid),
      .beat_i          (bus.beat),
      .op_valid_i      (bus.op_valid),
      .op_i            (bus.op),
      .op_ready_o      (bus.op_ready),
      .misr_taps_load_o(misr_taps_load),
      .misr_seed_load_o(misr_seed_load),
      .misr_value_o    (misr_value),
      .misr_step_o     (misr_step),
      .misr_data_o     (misr_data),
      .misr_sig_i      (bus.sig),
      .rec_valid_o     (bus.rec_valid),
      .rec_o           (bus.rec),
      .verdict_o       (bus.verdict),
      .fail_count_o    (bus.fail_count),
      .idle_o          (bus.idle)
  );

  sgi_misr u_misr (
      .clk_i      (clk),
      .rst_ni     (bus.rst_n),
      .taps_load_i(misr_taps_load),
      .seed_load_i(misr_seed_load),
      .value_i    (misr_value),
      .step_i     (misr_step),
      .data_i     (misr_data),
      .sig_o      (bus.sig)
  );

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    rsp_env      env;
    bit          covered;
    int unsigned jobs;
    env = new(bus);
    if (!$value$plusargs("JOBS=%d", jobs)) begin
      jobs = JOBS;
    end
    $display("rsp: running %0d jobs", jobs);
    env.run(jobs);
    covered = env.report();
    if (env.errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
