// Response side testbench

interface rsp_if (
    input logic clk
);
  import sgi_pkg::*;

  logic                          rst_n;
  logic                          job_start;
  resolution_e                   mode;
  logic                          beat_valid;
  beat_t                         beat;
  logic        [ RSP_FREE_W-1:0] rsp_free;
  logic                          op_valid;
  rsp_op_t                       op;
  logic                          op_ready;
  logic        [    STAGE_W-1:0] log_staged;
  logic        [STAGE_DEPTH-1:0] rec_valid;
  fail_rec_t   [STAGE_DEPTH-1:0] rec;
  verdict_e                      verdict;
  logic        [    COUNT_W-1:0] fail_count;
  logic                          idle;
  logic        [     MISR_W-1:0] sig;
endinterface

package rsp_tb_pkg;
  import sgi_pkg::*;

  localparam int unsigned CHANNEL = 5;

  typedef enum {
    SEG_RESPOND,
    SEG_COLLECT,
    SEG_BOTH
  } segment_e;

  // One response beat or one operation, in program order
  typedef struct {
    bit      is_beat;
    beat_t   beat;
    rsp_op_t op;
  } item_t;

  // Reference of the MISR, the compare and the DATA packing, from the interface document
  class rsp_ref;
    resolution_e mode;
    bit [63:0] sig;
    bit [63:0] taps;
    bit [63:0] seed;
    int unsigned fails;
    fail_rec_t recs[$];
    int unsigned rec_item[$];  // item that made each record
    bit rec_collected[$];  // record of a collected cycle

    // Collected bits of the open SHIFT in shift-bit order, and its DATA records made so far
    bit shift_bits[$];
    int unsigned shift_records;

    function void start(resolution_e mode);
      this.mode = mode;
      sig       = '0;
      taps      = '0;
      seed      = '0;
      fails     = 0;
      recs.delete();
      rec_item.delete();
      rec_collected.delete();
      shift_bits.delete();
      shift_records = 0;
    endfunction

    function void add_record(fail_rec_t rec, int unsigned item, bit collected);
      recs.push_back(rec);
      rec_item.push_back(item);
      rec_collected.push_back(collected);
    endfunction

    function void apply_op(rsp_op_t op, int unsigned item);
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
              add_record(rec, item, 1'b0);
            end
          end
          if (mode == RES_PATTERN) sig = seed;
        end
        default:  ;
      endcase
    endfunction

    // Response cycles step the MISR and, in bit mode, are compared
    function void respond(beat_t beat, int unsigned item);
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
          add_record(rec, item, beat.collect);
        end
      end
    endfunction

    // Bit b = p * W + l of the SHIFT; record r holds bits 64r up, at POSITION 64r / W
    function void collect(beat_t beat, int unsigned item);
      int unsigned width = beat.width;
      int unsigned total;
      int unsigned first;
      int unsigned count;
      fail_rec_t   rec;
      for (int l = 0; l < width; l++) shift_bits.push_back(beat.resp[l]);
      total = shift_bits.size();
      while ((64 * (shift_records + 1) <= total) || (beat.last && (64 * shift_records < total))) begin
        first        = 64 * shift_records;
        count        = (total - first < 64) ? total - first : 64;
        rec          = '0;
        rec.pattern  = beat.pattern;
        rec.channel  = 4'(CHANNEL);
        rec.kind     = REC_DATA;
        rec.position = 24'(first / width);
        rec.reserved = 8'(count);
        for (int i = 0; i < count; i++) rec.payload[i] = shift_bits[first+i];
        add_record(rec, item, 1'b1);
        shift_records++;
      end
      if (beat.last) begin
        shift_bits.delete();
        shift_records = 0;
      end
    endfunction

    function void apply_beat(beat_t beat, int unsigned item);
      if (beat.respond) respond(beat, item);
      if (beat.collect) collect(beat, item);
    endfunction
  endclass

  // A job: items with the reference state after each of them
  class rsp_job;
    resolution_e        mode;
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
    bit          [23:0] pattern;

    rsp_ref             ref_model;

    function new();
      ref_model = new();
    endfunction

    function void clear(resolution_e mode);
      this.mode = mode;
      items.delete();
      sig_after.delete();
      fails_after.delete();
      recs_after.delete();
      beat_count     = 0;
      masked_beats   = 0;
      checks         = 0;
      failing_checks = 0;
      dense          = 1'b0;
      longest_burst  = 0;
      pattern        = '0;
      ref_model.start(mode);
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
      ref_model.apply_op(item.op, items.size() - 1);
      record_state();
    endfunction

    function void add_beat(beat_t beat);
      item_t item;
      item.is_beat = 1'b1;
      item.beat    = beat;
      item.op      = '0;
      items.push_back(item);
      beat_count++;
      ref_model.apply_beat(beat, items.size() - 1);
      record_state();
    endfunction

    function void record_state();
      sig_after.push_back(ref_model.sig);
      fails_after.push_back(ref_model.fails);
      recs_after.push_back(ref_model.recs.size());
    endfunction

    function void finish();
      recs = ref_model.recs;
    endfunction

    function bit [63:0] random64();
      return {$urandom(), $urandom()};
    endfunction

    // One SHIFT of count beats. Beats listed in fail_at fail on one lane whatever flip_percent.
    function void add_segment(segment_e kind, int unsigned width, int unsigned count,
                              int unsigned mask_mode, bit [31:0] static_mask, bit expect_on,
                              int unsigned flip_percent, bit noisy, int fail_at[$] = {});
      bit    [31:0] lanes;
      beat_t        beat;
      lanes = (width == 32) ? '1 : ((32'd1 << width) - 1);
      for (int position = 0; position < count; position++) begin
        beat          = '0;
        beat.resp     = $urandom() & (noisy ? '1 : lanes);
        beat.pattern  = pattern;
        beat.position = 24'(position);
        beat.respond  = (kind != SEG_COLLECT);
        beat.collect  = (kind != SEG_RESPOND);
        beat.last     = (position == count - 1);
        beat.width    = 6'(width);
        case (mask_mode)
          0: beat.mask = '0;
          1: beat.mask = static_mask;
          2: beat.mask = $urandom() & $urandom();
          default: beat.mask = '1;
        endcase
        beat.mask |= ~lanes;
        if (beat.mask == '1 && beat.respond) masked_beats++;
        beat.expect_valid = expect_on;
        if (expect_on) begin
          beat.expect_bits = beat.resp;
          if ($urandom_range(99) < flip_percent) begin
            beat.expect_bits ^= $urandom() & lanes;
          end
          foreach (fail_at[i]) begin
            if (fail_at[i] == position) begin
              beat.mask &= ~lanes;
              beat.expect_bits ^= 32'd1 << $urandom_range(width - 1);
            end
          end
        end
        add_beat(beat);
      end
    endfunction

    // Build a program: MISR set-up, patterns of shifts with checks, extra operations
    function void generate_job();
      bit          [31:0] static_mask;
      int unsigned        segments;
      int unsigned        mask_mode;
      bit                 expect_on;
      int unsigned        flip_percent;
      bit          [63:0] arg;
      int unsigned        pick;
      int unsigned        burst;
      int unsigned        width;
      segment_e           kind;
      int unsigned        count;
      int unsigned        collect_percent;

      pick = $urandom_range(2);
      case (pick)
        0: clear(RES_CORE);
        1: clear(RES_PATTERN);
        default: clear(RES_BIT);
      endcase

      // Dense jobs put bursts of operations between closely spaced beats
      dense           = ($urandom_range(5) == 0);
      width           = $urandom_range(1, 32);
      static_mask     = $urandom() & $urandom();
      collect_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(20, 80);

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

        // A PORT between SHIFTs may change the width
        if ($urandom_range(5) == 0) width = $urandom_range(1, 32);
        if ($urandom_range(99) < collect_percent) begin
          kind = ($urandom_range(2) == 0) ? SEG_BOTH : SEG_COLLECT;
        end else begin
          kind = SEG_RESPOND;
        end
        mask_mode    = $urandom_range(3);
        expect_on    = (mode == RES_BIT) ? ($urandom_range(5) != 0) : ($urandom_range(3) == 0);
        flip_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(1, 30);
        if (dense) begin
          count = $urandom_range(8, 12);
        end else if (kind != SEG_RESPOND) begin
          count = $urandom_range(1, (width <= 4) ? 150 : 30);
        end else begin
          count = $urandom_range(1, 14);
        end
        add_segment(kind, width, count, mask_mode, static_mask, expect_on, flip_percent,
                    $urandom_range(4) == 0);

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
      finish();
    endfunction
  endclass

  // Delivery of one job
  typedef struct {
    int unsigned beat_spacing;
    int unsigned beat_percent;
    int unsigned release_percent;
    int unsigned move_percent;     // chance that the staging passes a record on in a cycle
    bit          may_stop;
    bit          may_reset;
  } pace_t;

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
    pace_t         pace;
    bit            start_now;
    int unsigned   kept_ops;
    bit            started;

    // The channel's staging in the fail log, as the compare unit sees it
    int unsigned   staged;
    longint        freeze_until;
    int unsigned   least_free;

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
    int unsigned   fail_data_pairs;
    int unsigned   data_pairs;
    int unsigned   third_records;
    int unsigned   short_records;
    int unsigned   tight_arrivals;
    int unsigned   dropped_fails;
    int unsigned   held_cycles;
    int unsigned   mark_beats;
    int unsigned   held_at_mark;

    function new(virtual rsp_if vif);
      this.vif = vif;
      job = new();
      errors = 0;
      pace = '{
          beat_spacing: 2,
          beat_percent: 60,
          release_percent: 100,
          move_percent: 100,
          may_stop: 1'b1,
          may_reset: 1'b1
      };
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

    function void check_one(fail_rec_t seen);
      fail_rec_t want;
      if (rec_index >= job.recs.size()) begin
        fail($sformatf("unexpected record %h", seen));
        return;
      end
      want = job.recs[rec_index];
      if (seen !== want) begin
        fail($sformatf("record %0d is %h, expected %h", rec_index, seen, want));
      end
      records_by_kind[int'(want.kind)]++;
      if (want.kind == REC_DATA && want.reserved != 8'd64) short_records++;
      records++;
      rec_index++;
    endfunction

    // Records of one cycle: one item's, slot 0 first, its first two together
    function void check_records();
      int unsigned first;
      int unsigned item;
      bit          opens;
      bit          has_second;
      if (vif.rec_valid[1] === 1'b1 && vif.rec_valid[0] !== 1'b1)
        fail("slot 1 valid without slot 0");
      if (vif.rec_valid[0] !== 1'b1) return;
      first = rec_index;
      if (first < job.recs.size()) begin
        item       = job.ref_model.rec_item[first];
        opens      = (first == 0) || (job.ref_model.rec_item[first-1] != item);
        has_second = (first + 1 < job.recs.size()) && (job.ref_model.rec_item[first+1] == item);
        if (opens && has_second && vif.rec_valid[1] !== 1'b1) begin
          fail($sformatf("record %0d leaves without the next record of its item", first));
        end
        if (vif.rec_valid[1] === 1'b1 && !has_second) begin
          fail($sformatf("record %0d leaves beside a record of another item", first));
        end
        if (!opens) third_records++;
        if (vif.rec_valid[1] === 1'b1 && vif.rec[0].kind == REC_BIT) fail_data_pairs++;
        if (vif.rec_valid[1] === 1'b1 && vif.rec[0].kind == REC_DATA) data_pairs++;
      end
      check_one(vif.rec[0]);
      if (vif.rec_valid[1] === 1'b1) check_one(vif.rec[1]);
    endfunction

    // The staging passes at most one record on per cycle, and that place is free at once.
    // A record of a collected cycle must find a place.
    function void step_staging(int unsigned first);
      int unsigned room;
      int unsigned stored;
      bit          moved;
      moved  = (staged > 0) && (now >= freeze_until) && ($urandom_range(99) < pace.move_percent);
      room   = STAGE_DEPTH - staged + moved;
      stored = 0;
      for (int k = 0; k < STAGE_DEPTH; k++) begin
        if (vif.rec_valid[k] === 1'b1 && first + k < job.recs.size()) begin
          if (job.ref_model.rec_collected[first+k] && staged + stored + 1 == STAGE_DEPTH) begin
            tight_arrivals++;
          end
          if (room > 0) begin
            room--;
            stored++;
          end else if (job.ref_model.rec_collected[first+k]) begin
            fail($sformatf("record %0d of a collected cycle meets a full staging", first + k));
          end else begin
            dropped_fails++;
          end
        end
      end
      staged = staged - moved + stored;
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
      if (vif.rsp_free !== RSP_FREE_W'(RSP_QUEUE_DEPTH))
        fail($sformatf("idle with %0d free queue entries", vif.rsp_free));
    endfunction

    // Drive the operation and beat streams for the cycle that has just begun
    function void drive();
      int unsigned total_ops;
      int unsigned preceding;
      bit          needed;
      bit          released_now;
      vif.job_start  = 1'b0;
      vif.beat_valid = 1'b0;
      vif.log_staged = STAGE_W'(staged);
      if (vif.rsp_free > RSP_FREE_W'(RSP_QUEUE_DEPTH)) begin
        fail($sformatf("%0d free queue entries", vif.rsp_free));
      end
      if (vif.rsp_free < least_free) least_free = vif.rsp_free;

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
        if ($urandom_range(99) < pace.release_percent || (needed && $urandom_range(1) == 1)) begin
          released++;
          released_now = 1'b1;
        end
      end

      // Offer the oldest queued operation
      vif.op_valid = (released > accepted);
      if (released > accepted) begin
        vif.op = op_at(accepted);
      end

      // A beat comes only once every operation before it has been queued, and, as the port
      // engine holds, only while the queue shows a free entry
      if (gap > 0) begin
        gap--;
      end else if (next_beat_item < job.items.size() && beats_sent < stop_at
                   && preceding <= released && $urandom_range(
              99
          ) < pace.beat_percent) begin
        if (vif.rsp_free == '0) begin
          held_cycles++;
          return;
        end
        vif.beat_valid = 1'b1;
        vif.beat       = job.items[next_beat_item].beat;
        beats_sent++;
        beats++;
        if (beats_sent == mark_beats) held_at_mark = held_cycles;
        if (vif.beat.mask == '1 && vif.beat.respond) masked++;
        if (released_now && preceding == released) arriving_holds++;
        next_beat_item = next_beat_index(next_beat_item + 1);
        gap            = pace.beat_spacing - 1;
        if (!job.dense && pace.beat_percent < 100 && $urandom_range(3) == 0) begin
          gap += $urandom_range(6);
        end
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

    // Start a job that is already built
    task automatic begin_job();
      jobs++;
      jobs_by_mode[int'(job.mode)]++;
      if (job.dense) dense_jobs++;
      if (job.longest_burst > longest_burst) longest_burst = job.longest_burst;
      failing_checks += job.failing_checks;
      released = 0;
      accepted = 0;
      beats_sent = 0;
      rec_index = 0;
      gap = 0;
      aborted = 1'b0;
      next_beat_item = next_beat_index(0);
      least_free = RSP_QUEUE_DEPTH;
      stop_at = (pace.may_stop && $urandom_range(5) == 0) ? $urandom_range(job.beat_count) :
          job.beat_count;

      // Start the job, in the first cycle after a reset if there was one
      if (!start_now) begin
        @(posedge vif.clk);
        now++;
        step_staging(rec_index);
        #1;
      end
      start_now      = 1'b0;
      vif.mode       = job.mode;
      vif.job_start  = 1'b1;
      vif.op_valid   = 1'b0;
      vif.beat_valid = 1'b0;
      vif.log_staged = STAGE_W'(staged);
    endtask

    task automatic run_job(int unsigned max_cycles, bit may_reset);
      begin_job();
      finish_job(max_cycles, may_reset, 1'b0);
    endtask

    // Run the started job to idle, or for max_cycles if it may pause there
    task automatic finish_job(int unsigned max_cycles, bit may_reset, bit pause);
      int unsigned cycles;
      int unsigned quiet;
      bit          reset_now;
      int unsigned reset_cycle;
      int unsigned first;

      reset_now   = may_reset && ($urandom_range(19) == 0);
      reset_cycle = $urandom_range(5, 60);
      cycles      = 0;
      quiet       = 0;
      forever begin
        @(posedge vif.clk);
        now++;
        cycles++;

        // Observe this edge
        first = rec_index;
        check_records();
        step_staging(first);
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
        if (cycles >= max_cycles && pause) begin
          #1;
          drive();
          return;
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
      staged         = 0;
      vif.log_staged = '0;
      resets++;
      repeat ($urandom_range(1, 3)) @(posedge vif.clk);
      repeat ($urandom_range(1, 3)) #1;
      if (vif.sig !== '0 || vif.fail_count !== '0 || vif.rec_valid !== '0 ||
          vif.rsp_free !== RSP_FREE_W'(RSP_QUEUE_DEPTH)) begin
        fail("state not cleared by reset");
      end
      vif.rst_n = 1'b1;
      start_now = 1'b1;
    endtask

    task automatic reset_block();
      vif.rst_n      = 1'b0;
      vif.job_start  = 1'b0;
      vif.beat_valid = 1'b0;
      vif.beat       = '0;
      vif.op_valid   = 1'b0;
      vif.op         = '0;
      vif.mode       = RES_CORE;
      vif.log_staged = '0;
      staged         = 0;
      freeze_until   = 0;
      repeat (3) @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
    endtask

    function int unsigned budget();
      return 2000 + 12 * job.items.size();
    endfunction

    task automatic run_random(int unsigned job_count);
      for (int j = 0; j < job_count; j++) begin
        job.generate_job();
        pace.beat_spacing    = job.dense ? 2 : $urandom_range(2, 4);
        pace.beat_percent    = job.dense ? 100 : 60;
        pace.release_percent = (job.dense || $urandom_range(1) == 0) ? 100 : $urandom_range(5, 60);
        pace.move_percent    = ($urandom_range(2) == 0) ? 100 : $urandom_range(10, 90);
        pace.may_stop        = 1'b1;
        if ($urandom_range(7) == 0) freeze_until = now + $urandom_range(20, 200);
        run_job(budget(), 1'b1);
        if ((j + 1) % 100 == 0) begin
          $display("rsp: %0d jobs done at cycle %0d, %0d records, %0d errors", j + 1, now, records,
                   errors);
        end
      end
    endtask

    function bit report_common();
      $display("rsp: %0d jobs (core %0d, pattern %0d, bit %0d), %0d beats, %0d fully masked", jobs,
               jobs_by_mode[int'(RES_CORE)], jobs_by_mode[int'(RES_PATTERN)],
               jobs_by_mode[int'(RES_BIT)], beats, masked);
      $display("rsp: %0d records (pattern %0d, bit %0d, DATA %0d, DATA short of 64 bits %0d)",
               records, records_by_kind[int'(REC_PATTERN)], records_by_kind[int'(REC_BIT)],
               records_by_kind[int'(REC_DATA)], short_records);
      $display("rsp: %0d fail and DATA pairs, %0d DATA pairs, %0d third records of a beat",
               fail_data_pairs, data_pairs, third_records);
      $display(
          "rsp: %0d collected records that just fit, %0d fail records dropped, %0d held cycles",
          tight_arrivals, dropped_fails, held_cycles);
      $display("rsp: %0d failing checks planned, %0d jobs cut short, %0d resets, %0d idle checks",
               failing_checks, aborts, resets, idle_checks);
      return idle_checks > 0;
    endfunction

    function bit report_random();
      bit ok;
      ok = report_common();
      $display("rsp: %0d beats with their operation just queued, %0d cycles with the queue full",
               arriving_holds, op_full_cycles);
      $display("rsp: %0d dense jobs, longest burst of operations between beats %0d", dense_jobs,
               longest_burst);
      if (jobs_by_mode[int'(RES_CORE)] < 20 || jobs_by_mode[int'(RES_PATTERN)] < 20 || jobs_by_mode[int'(RES_BIT)] < 20
          || masked < 50 || records_by_kind[int'(REC_PATTERN)] < 20 || records_by_kind[int'(REC_BIT)] < 50
          || records_by_kind[int'(REC_DATA)] < 200 || short_records < 20 || fail_data_pairs < 5
          || data_pairs < 5 || tight_arrivals < 20 || held_cycles < 20
          || aborts < 10 || resets < 5 || arriving_holds < 5 || op_full_cycles < 5
          || dense_jobs < 20 || longest_burst < 8) begin
        ok = 1'b0;
        $error("too little traffic for a verdict");
      end
      return ok;
    endfunction
  endclass

  // Directed jobs
  class rsp_directed;
    rsp_env env;

    function new(rsp_env env);
      this.env = env;
    endfunction

    function void expect_data(int unsigned position[$], int unsigned count[$]);
      int unsigned n;
      n = 0;
      foreach (env.job.recs[i]) begin
        if (env.job.recs[i].kind != REC_DATA) continue;
        if (n >= position.size()) begin
          env.fail($sformatf(
                   "reference makes DATA record %0d, the hand count has %0d", n, position.size()));
          return;
        end
        if (env.job.recs[i].position != position[n] || env.job.recs[i].reserved != count[n]) begin
          env.fail($sformatf(
                   "reference DATA record %0d at %0d with %0d bits, by hand %0d and %0d",
                   n,
                   env.job.recs[i].position,
                   env.job.recs[i].reserved,
                   position[n],
                   count[n]
                   ));
        end
        n++;
      end
      if (n != position.size())
        env.fail($sformatf("%0d DATA records, by hand %0d", n, position.size()));
    endfunction

    function void steady(int unsigned move_percent);
      env.pace = '{
          beat_spacing: 2,
          beat_percent: 100,
          release_percent: 100,
          move_percent: move_percent,
          may_stop: 1'b0,
          may_reset: 1'b0
      };
    endfunction

    // SHIFTs at W = 1, 3, 32 and widths that split beats, each with positions and counts
    // worked out by hand from the record rules
    task automatic pack();
      $display("pack: W = 1, 3, 32, 24, 5 and 7, collect only and with responses");
      for (int round = 0; round < 4; round++) begin
        env.job.clear((round == 3) ? RES_BIT : RES_CORE);
        env.job.pattern = 24'h00_0A01;
        // 150 bits: records at 0, 64, 128 with 64, 64 and 22 bits
        env.job.add_segment(SEG_COLLECT, 1, 150, 0, '0, 1'b0, 0, round[0]);
        env.job.pattern = 24'h00_0A02;
        // 90 bits: bit 63 and bits 64, 65 come in cycle 21, so record 1 is at 21 with 26 bits
        env.job.add_segment(SEG_COLLECT, 3, 30, 0, '0, 1'b0, 0, round[0]);
        // 160 bits: two cycles per record, the last closed by the last cycle at 4
        env.job.add_segment(SEG_BOTH, 32, 5, 1, 32'h0000_FF00, round == 3, 20, round[0]);
        // 72 bits: cycle 2 closes record 0 and, being last, record 1 at 2 with 8 bits
        env.job.add_segment(SEG_COLLECT, 24, 3, 0, '0, 1'b0, 0, round[0]);
        // 65 bits: cycle 12 closes record 0 and makes record 1 of one bit at 12
        env.job.add_segment(SEG_BOTH, 5, 13, 2, '0, round == 3, 30, round[0]);
        // 63 bits: one record closed by the last cycle, short of one bit
        env.job.add_segment(SEG_COLLECT, 7, 9, 0, '0, 1'b0, 0, round[0]);
        env.job.add_op(RSP_CHECK, '0, env.job.pattern);
        env.job.finish();
        expect_data('{0, 64, 128, 0, 21, 0, 2, 4, 0, 2, 0, 12, 0},
                    '{64, 64, 22, 64, 26, 64, 64, 32, 64, 8, 64, 1, 63});
        steady((round == 1) ? 30 : 100);
        env.pace.beat_spacing = 2 + round;
        env.run_job(env.budget(), 1'b0);
        $display("pack: round %0d done at cycle %0d, %0d records, %0d errors", round, env.now,
                 env.records, env.errors);
      end
    endtask

    // Bit mode with responses collected: a failing cycle that closes a record gives both
    // records in one cycle, the fail record first, and a failing last cycle that splits
    // gives a third record after them
    task automatic pair();
      $display("pair: failing cycles that close DATA records");
      for (int round = 0; round < 6; round++) begin
        env.job.clear(RES_BIT);
        env.job.pattern = 24'(round);
        env.job.add_segment(SEG_BOTH, 32, 6, 0, '0, 1'b1, 0, 1'b0, '{1, 2, 3, 5});
        env.job.add_segment(SEG_BOTH, 24, 3, 0, '0, 1'b1, 0, 1'b0, '{2});
        env.job.add_op(RSP_CHECK, env.job.random64(), env.job.pattern);
        env.job.add_op(RSP_SEED, env.job.random64(), env.job.pattern);
        env.job.add_segment(SEG_BOTH, 5, 13, 0, '0, 1'b1, 0, 1'b0, '{0, 12});
        env.job.add_op(RSP_CHECK, env.job.ref_model.sig, env.job.pattern);
        env.job.add_segment(SEG_RESPOND, 16, 4, 0, '0, 1'b1, 50, 1'b0, '{1});
        env.job.add_segment(SEG_BOTH, 3, 43, 0, '0, 1'b1, 10, 1'b0, '{21, 42});
        env.job.finish();
        steady((round < 2) ? 100 : 25 * (round - 1));
        env.run_job(env.budget(), 1'b0);
        $display("pair: round %0d done at cycle %0d, %0d records, %0d errors", round, env.now,
                 env.records, env.errors);
      end
      if (env.third_records < 12) env.fail($sformatf("%0d third records", env.third_records));
      if (env.fail_data_pairs < 30)
        env.fail($sformatf("%0d fail and DATA pairs", env.fail_data_pairs));
    endtask

    // A full staging that passes nothing on: the second beat of a W = 32 SHIFT closes a
    // record and waits, the queue fills behind it, and the port engine is held. A response
    // SHIFT that collects nothing is never held, and its fail records are dropped.
    task automatic wait_full();
      int unsigned beats_before;
      $display("wait: collected beats against a full staging");
      for (int round = 0; round < 3; round++) begin
        env.job.clear(RES_BIT);
        env.job.add_segment(SEG_RESPOND, 8, 20, 0, '0, 1'b1, 60, 1'b0);
        env.job.add_segment(SEG_COLLECT, 32, 20, 0, '0, 1'b0, 0, 1'b0);
        env.job.finish();
        steady(100);
        env.pace.beat_spacing = 1 + round;
        env.staged            = STAGE_DEPTH;
        env.freeze_until      = env.now + 300;
        env.mark_beats        = 20;
        beats_before          = env.held_cycles;
        env.begin_job();
        env.finish_job(250, 1'b0, 1'b1);
        if (env.held_at_mark != beats_before) env.fail("response beats held by the collect wait");
        if (env.beats_sent != 29) begin
          env.fail($sformatf("%0d beats taken with the staging full, expected 29", env.beats_sent));
        end
        if (env.vif.rsp_free !== '0) begin
          env.fail($sformatf("%0d free queue entries, expected 0", env.vif.rsp_free));
        end
        for (int i = 0; i < env.rec_index; i++) begin
          if (env.job.recs[i].kind == REC_DATA) env.fail("DATA record sent to a full staging");
        end
        if (env.rec_index == 0) env.fail("no fail record of the response SHIFT");
        if (env.held_cycles == beats_before) env.fail("the port engine was never held");
        env.finish_job(env.budget(), 1'b0, 1'b0);
        $display("wait: round %0d done at cycle %0d, %0d records, %0d errors", round, env.now,
                 env.records, env.errors);
      end
    endtask

    // W = 32 at D = 2 collecting with the writer always ready: a beat every two cycles and a
    // DATA record every four, and no beat ever waits in the queue
    task automatic pace_check();
      $display("pace: W = 32, D = 2, writer always ready");
      for (int round = 0; round < 3; round++) begin
        env.job.clear(RES_CORE);
        env.job.add_segment(SEG_COLLECT, 32, 200, 0, '0, 1'b0, 0, 1'b0);
        env.job.add_segment(SEG_COLLECT, 32, 77, 0, '0, 1'b0, 0, 1'b0);
        env.job.finish();
        steady(100);
        env.run_job(env.budget(), 1'b0);
        $display("pace: round %0d done at cycle %0d, %0d records, %0d errors", round, env.now,
                 env.records, env.errors);
        if (env.least_free < RSP_QUEUE_DEPTH - 1) begin
          env.fail($sformatf("queue fell to %0d free entries", env.least_free));
        end
        if (env.held_cycles != 0) env.fail("port engine held");
      end
    endtask
  endclass
endpackage

module tb_sgi_rsp;
  import sgi_pkg::*;
  import rsp_tb_pkg::*;

  localparam int unsigned JOBS = 400;
  localparam int unsigned MAX_CYCLES = 4_000_000;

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
      .rsp_free_o      (bus.rsp_free),
      .op_valid_i      (bus.op_valid),
      .op_i            (bus.op),
      .op_ready_o      (bus.op_ready),
      .misr_taps_load_o(misr_taps_load),
      .misr_seed_load_o(misr_seed_load),
      .misr_value_o    (misr_value),
      .misr_step_o     (misr_step),
      .misr_data_o     (misr_data),
      .misr_sig_i      (bus.sig),
      .log_staged_i    (bus.log_staged),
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
    $display("TEST FAILED");
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    rsp_env      env;
    rsp_directed directed;
    bit          covered;
    int unsigned jobs;
    string       name;
    env      = new(bus);
    directed = new(env);
    if (!$value$plusargs("JOBS=%d", jobs)) jobs = JOBS;
    if (!$value$plusargs("TEST=%s", name)) name = "random";
    env.reset_block();
    case (name)
      "random": begin
        $display("rsp: running %0d random jobs", jobs);
        env.run_random(jobs);
        covered = env.report_random();
      end
      "pack": begin
        directed.pack();
        covered = env.report_common();
      end
      "pair": begin
        directed.pair();
        covered = env.report_common();
      end
      "wait": begin
        directed.wait_full();
        covered = env.report_common();
      end
      "pace": begin
        directed.pace_check();
        covered = env.report_common();
      end
      default: begin
        $display("rsp: unknown test %s", name);
        covered = 1'b0;
      end
    endcase
    if (env.errors == 0 && covered) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
