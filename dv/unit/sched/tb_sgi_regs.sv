// Register file testbench

interface regs_if (
    input logic clk
);
  import sgi_pkg::*;

  logic                                         rst_n;
  logic                                         psel;
  logic                                         penable;
  logic                                         pwrite;
  logic         [  APB_ADDR_W-1:0]              paddr;
  logic         [  APB_DATA_W-1:0]              pwdata;
  logic         [             3:0]              pstrb;
  logic         [  APB_DATA_W-1:0]              prdata;
  logic                                         pready;
  logic                                         pslverr;
  logic                                         irq;
  glob_cfg_t                                    glob_cfg;
  chan_cfg_t    [NUM_CHANNELS-1:0]              chan_cfg;
  logic                                         budget_write;
  logic         [NUM_CHANNELS-1:0]              start_time_write;
  logic         [NUM_CHANNELS-1:0]              start;
  logic         [NUM_CHANNELS-1:0]              host_abort;
  logic         [     TIMER_W-1:0]              timer;
  logic         [    BUDGET_W-1:0]              admitted;
  chan_state_e  [NUM_CHANNELS-1:0]              chan_state;
  logic         [NUM_CHANNELS-1:0]              in_verify;
  logic         [NUM_CHANNELS-1:0][TIMER_W-1:0] start_time;
  logic         [NUM_CHANNELS-1:0][COUNT_W-1:0] missed_count;
  logic         [NUM_CHANNELS-1:0]              timed_clear;
  logic         [NUM_CHANNELS-1:0]              dispatch;
  job_end_t     [NUM_CHANNELS-1:0]              sched_end;
  cause_vec_t   [NUM_CHANNELS-1:0]              sched_cause;
  job_end_t     [NUM_CHANNELS-1:0]              chan_end;
  cause_vec_t   [NUM_CHANNELS-1:0]              cause_set;
  chan_result_t [NUM_CHANNELS-1:0]              result;
  log_status_t  [NUM_CHANNELS-1:0]              log_status;
  logic         [            31:0]              log_wptr;
  logic                                         log_error;
  ecc_event_t   [   NUM_BANKS-1:0]              ecc_event;
  logic                                         ecc_inject_applied;
  logic         [NUM_CHANNELS-1:0]              ecc_corrected;
endinterface

package regs_tb_pkg;
  import sgi_pkg::*;

  `include "regs_model.svh"

  // Drives the APB target and the channel side, and checks every cycle
  class regs_bench;
    virtual regs_if         vif;
    regs_model              model;
    regs_side               side;
    regs_expect             expected;
    apb_transfer            current;
    apb_transfer            queue                                           [$];
    int unsigned            phase_of_transfer;  // 0 idle, 1 setup, 2 access
    int unsigned            errors;
    int unsigned            checks;
    int unsigned            transfers;
    longint unsigned        cycle;
    int unsigned            hits[string];
    int unsigned            event_permille;
    bit                     quiet;  // no random side events or transfers
    bit                     ecc_focus;  // dense ring ECC events and ECC register traffic
    int unsigned            completions;
    bit                     prpg_stepping;  // step every channel's PRPG state in every cycle
    int                     prpg_follow_page;  // page of the last PRPG_LO read made, or 0
    bit              [63:0] prpg_history     [$];  // channel 0's state, one entry a cycle
    bit              [31:0] last_prdata;
    bit                     last_pslverr;

    // Ring ECC inputs of a directed cycle, applied by the next cycle or by the completing cycle
    // of the next write
    bit                     ecc_next;
    bit                     ecc_next_at_write;
    ecc_event_t             ecc_next_event     [NUM_BANKS];
    bit                     ecc_next_applied;
    bit                     ecc_next_after_inject;
    bit                     inject_armed_before;
    bit                     inject_armed_now;
    bit                     ecc_next_corrected [NUM_CHANNELS];

    function new(virtual regs_if vif);
      this.vif       = vif;
      model          = new();
      side           = new();
      expected       = new();
      event_permille = 20;
      reset_side();
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) $error("cycle %0d: %s", cycle, text);
    endfunction

    function void reset_side();
      side.admitted  = 0;
      side.timer     = 0;
      side.log_wptr  = 0;
      side.log_error = 0;
      clear_ecc_side();
      ecc_next = 0;
      ecc_next_after_inject = 0;
      inject_armed_before = 0;
      inject_armed_now = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        side.state[c]        = CH_IDLE;
        side.below_verify[c] = CH_IDLE;
        side.start_time[c]   = 0;
        side.missed_count[c] = 0;
        side.result[c]       = '0;
        side.log_status[c]   = '0;
        side.timed_clear[c]  = 0;
        side.dispatch[c]     = 0;
        side.sched_end[c]    = '0;
        side.chan_end[c]     = '0;
        side.sched_cause[c]  = '0;
        side.cause_set[c]    = '0;
      end
    endfunction

    function bit chance(int unsigned permille);
      return $urandom_range(999) < permille;
    endfunction

    function void clear_ecc_side();
      for (int b = 0; b < NUM_BANKS; b++) side.ecc_event[b] = '0;
      for (int c = 0; c < NUM_CHANNELS; c++) side.ecc_corrected[c] = 0;
      side.ecc_inject_applied = 0;
    endfunction

    // A random line taken from one bank: clean, corrected or uncorrectable
    function ecc_event_t random_event(int unsigned permille);
      ecc_event_t line;
      line = '0;
      if (chance(permille)) begin
        line.uncorrectable = $urandom_range(2) == 0;
        line.corrected     = !line.uncorrectable;
        line.row           = BANK_ROW_W'($urandom());
        line.syndrome      = LINE_CHECK_W'($urandom());
      end
      return line;
    endfunction

    // Ring ECC inputs of this cycle: a directed set if one is due, random ones otherwise
    function void make_ecc_side();
      clear_ecc_side();
      if (ecc_next && (ecc_next_after_inject ? model.ecc_inject_written : (!ecc_next_at_write ||
                       (phase_of_transfer == 2 && current != null && current.write)))) begin
        for (int b = 0; b < NUM_BANKS; b++) side.ecc_event[b] = ecc_next_event[b];
        for (int c = 0; c < NUM_CHANNELS; c++) side.ecc_corrected[c] = ecc_next_corrected[c];
        side.ecc_inject_applied = ecc_next_applied;
        ecc_next = 0;
        ecc_next_after_inject = 0;
        return;
      end
      if (quiet) return;
      for (int b = 0; b < NUM_BANKS; b++) begin
        side.ecc_event[b] = random_event(ecc_focus ? 250 : event_permille);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) side.ecc_corrected[c] = chance(event_permille / 2);
      // The fetch path applies an injection only after a cycle in which it was armed
      side.ecc_inject_applied = inject_armed_before && chance(100);

      // Meet a counter or ECC_INJECT write with events now and then
      if (phase_of_transfer == 2 && current != null && current.write && (current.addr >> 8) == 0 &&
          $urandom_range(3) == 0) begin
        if ((current.addr & 8'hFF) inside {'h48, 'h4C}) begin
          side.ecc_event[0] = random_event(1000);
        end
        if ((current.addr & 8'hFF) == 'h54) side.ecc_inject_applied = inject_armed_before;
      end
    endfunction

    // Random channel-side events for this cycle
    // Step the state as the port engine's PRPG does with the recommended taps
    function bit [63:0] prpg_step(bit [63:0] value);
      return {value[62:0], 1'b0} ^ (value[63] ? 64'h1B : 64'h0);
    endfunction

    function void make_side();
      make_ecc_side();
      if (prpg_stepping) begin
        for (int c = 0; c < NUM_CHANNELS; c++) side.result[c].prpg = prpg_step(side.result[c].prpg);
        prpg_history.push_back(side.result[0].prpg);
      end
      if (quiet) return;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        side.timed_clear[c] = chance(event_permille / 2);
        side.dispatch[c]    = chance(event_permille / 2);
        side.sched_end[c]   = '0;
        side.chan_end[c]    = '0;
        side.sched_cause[c] = '0;
        side.cause_set[c]   = '0;
        if (chance(event_permille)) begin
          job_end_t end_info;
          end_info.valid   = 1;
          end_info.outcome = outcome_e'($urandom_range(3));
          end_info.verdict = verdict_e'($urandom_range(2));
          end_info.cause   = cause_e'($urandom_range(NUM_CAUSES - 1));
          if ($urandom_range(1)) side.sched_end[c] = end_info;
          else side.chan_end[c] = end_info;
        end
        if (chance(event_permille / 2)) side.sched_cause[c][CAUSE_START_MISSED] = 1;
        if (chance(event_permille / 2)) side.cause_set[c][$urandom_range(NUM_CAUSES-1)] = 1;
        if (chance(50)) begin
          // Mostly IDLE, so that set-up writes and START are accepted often
          side.state[c] = $urandom_range(2) != 0 ? CH_IDLE : chan_state_e'($urandom_range(7));
        end
        if (chance(50)) begin
          // The scheduler shows IDLE under VERIFY, but in_verify_i must win over any state
          side.below_verify[c] = $urandom_range(3) != 0 ? CH_IDLE : chan_state_e'($urandom_range(6));
        end
        if (chance(30)) side.start_time[c] = {$urandom(), $urandom()};
        if (chance(30)) side.missed_count[c] += $urandom_range(3);
        if (chance(30)) begin
          side.result[c].pc          = $urandom();
          side.result[c].signature   = {$urandom(), $urandom()};
          side.result[c].fail_count  = $urandom();
          side.result[c].bwait_count = $urandom();
        end
        if (chance(30)) begin
          side.result[c].poll_attempts = 16'($urandom());
          side.result[c].poll_resp     = $urandom();
          side.result[c].hold_count    = $urandom();
        end
        if (chance(30)) side.result[c].crc_result = $urandom();
        if (chance(20) || side.result[c].prpg == '0) side.result[c].prpg = {$urandom(), $urandom()};
        else if (chance(500)) side.result[c].prpg = prpg_step(side.result[c].prpg);
        if (chance(30)) begin
          side.log_status[c].truncated      = $urandom_range(1);
          side.log_status[c].error_drop     = $urandom_range(1);
          side.log_status[c].pending        = $urandom_range(1);
          side.log_status[c].overflow_count = $urandom();
        end
      end
      // Put a channel into VERIFY or WAIT just as its STATUS is read
      if (phase_of_transfer == 1 && !current.write && (current.addr & 8'hFF) == 'h04 &&
          (current.addr >> 8) > 0 && (current.addr >> 8) <= NUM_CHANNELS && $urandom_range(
              1
          )) begin
        int ch;
        ch = int'(current.addr >> 8) - 1;
        if ($urandom_range(1)) begin
          if (side.state[ch] != CH_WAIT && model.outcome[ch] != 0)
            hits["status_read_entering_wait"]++;
          side.state[ch] = CH_WAIT;
        end else begin
          if (side.state[ch] != CH_VERIFY && model.outcome[ch] != 0)
            hits["status_read_entering_verify"]++;
          side.state[ch] = CH_VERIFY;
        end
      end
      if (chance(100)) side.log_wptr = $urandom();
      if (chance(20)) side.log_error = $urandom_range(1);

      // ADMITTED stays within the budget that the model holds for this cycle
      if (chance(100)) side.admitted = BUDGET_W'($urandom_range(int'(model.budget)));
    endfunction

    // A random address, mostly mapped
    function bit [APB_ADDR_W-1:0] pick_address();
      int unsigned kind;
      kind = $urandom_range(99);
      if (kind < 60) begin
        return
            APB_ADDR_W'(((($urandom_range(NUM_CHANNELS - 1)) + 1) << 8) | ($urandom_range(31) * 4));
      end else if (kind < 85) begin
        int unsigned words[$] = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21,
                                  21, 21};
        return APB_ADDR_W'(words[$urandom_range(words.size()-1)] * 4);
      end else if (kind < 90) begin
        return APB_ADDR_W'(($urandom_range(31, NUM_CHANNELS + 1) << 8) | ($urandom_range(31) * 4));
      end else if (kind < 94) begin
        return APB_ADDR_W'((($urandom_range(NUM_CHANNELS)) << 8) | ($urandom_range(63, 32) * 4));
      end else if (kind < 96) begin
        return APB_ADDR_W'($urandom_range(11, 9) * 4);
      end else if (kind < 97) begin
        return APB_ADDR_W'($urandom_range(63, 22) * 4);
      end
      return APB_ADDR_W'((($urandom_range(NUM_CHANNELS)) << 8) | $urandom_range(255)) | 1;
    endfunction

    function apb_transfer make_transfer();
      apb_transfer t;
      int offset;
      t       = new();
      t.addr  = pick_address();
      t.write = $urandom_range(1);
      t.strb  = ($urandom_range(19) == 0) ? 4'($urandom_range(14)) : 4'hF;
      t.wdata = $urandom();
      if (ecc_focus && $urandom_range(2) == 0) t.addr = APB_ADDR_W'($urandom_range(21, 18) * 4);
      // Clear every cause of a channel now and then
      if ($urandom_range(9) == 0) begin
        t.addr  = APB_ADDR_W'(((($urandom_range(NUM_CHANNELS - 1)) + 1) << 8) | 'h08);
        t.write = 1;
        t.strb  = 4'hF;
      end

      // Read PRPG_LO now and then, and often PRPG_HI of the same page after it
      if (prpg_follow_page != 0 && $urandom_range(1) == 0) begin
        t.addr  = APB_ADDR_W'((prpg_follow_page << 8) | 'h84);
        t.write = 0;
        t.strb  = 4'hF;
      end else if ($urandom_range(19) == 0) begin
        t.addr  = APB_ADDR_W'(((($urandom_range(NUM_CHANNELS - 1)) + 1) << 8) | 'h80);
        t.write = 0;
        t.strb  = 4'hF;
      end
      prpg_follow_page = 0;
      if (!t.write && (t.addr & 8'hFF) == 'h80 && (t.addr >> 8) > 0 &&
          (t.addr >> 8) <= NUM_CHANNELS) begin
        prpg_follow_page = int'(t.addr >> 8);
      end
      offset = int'(t.addr & 8'hFF);
      if ((t.addr >> 8) == 0) begin
        case (offset)
          'h08:
          t.wdata = $urandom_range(1) ? 32'(side.admitted) + $urandom_range(8) - 4 :
              32'($urandom_range(4095));
          'h38:
          t.wdata = {
            $urandom_range(65535), 3'b0, 5'($urandom_range(31)), 7'b0, 1'($urandom_range(1))
          };
          'h54: begin
            // Mostly accepted: a channel that exists and positions within the codeword
            t.wdata = $urandom();
            if ($urandom_range(3) != 0) begin
              t.wdata[3:0]   = 4'($urandom_range(NUM_CHANNELS - 1));
              t.wdata[14:8]  = 7'($urandom_range(71));
              t.wdata[22:16] = 7'($urandom_range(71));
              t.wdata[31]    = $urandom_range(3) != 0;
            end
          end
          default: ;
        endcase
      end else begin
        case (offset)
          'h00: t.wdata = 32'($urandom_range(15)) | ($urandom_range(3) == 0 ? 32'hF0 : 0);
          'h08: t.wdata = $urandom_range(1) ? 32'hF_FFFF : $urandom();
          'h1C: t.wdata = $urandom_range(1) ? 32'($urandom_range(31)) : $urandom();
          'h30: t.wdata = 32'($urandom_range(63));
          default: ;
        endcase
      end
      return t;
    endfunction

    // APB master: one transfer at a time, random gaps
    function void drive_bus();
      if (phase_of_transfer == 0) begin
        if (queue.size() == 0 && !quiet && $urandom_range(2) == 0) queue.push_back(make_transfer());
        if (queue.size() > 0 && $urandom_range(3) != 0) begin
          current           = queue.pop_front();
          phase_of_transfer = 1;
        end
      end else if (phase_of_transfer == 1) begin
        phase_of_transfer = 2;
      end
      vif.psel    = (phase_of_transfer != 0);
      vif.penable = (phase_of_transfer == 2);
      if (phase_of_transfer != 0) begin
        vif.pwrite = current.write;
        vif.paddr  = current.addr;
        vif.pwdata = current.wdata;
        vif.pstrb  = current.strb;
      end else begin
        vif.pwrite = $urandom_range(1);
        vif.paddr  = $urandom();
        vif.pwdata = $urandom();
        vif.pstrb  = $urandom();
      end
    endfunction

    function void apply_side();
      vif.timer     = side.timer;
      vif.admitted  = side.admitted;
      vif.log_wptr  = side.log_wptr;
      vif.log_error = side.log_error;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        vif.chan_state[c]   = (side.state[c] == CH_VERIFY) ? side.below_verify[c] : side.state[c];
        vif.in_verify[c]    = (side.state[c] == CH_VERIFY);
        vif.start_time[c]   = side.start_time[c];
        vif.missed_count[c] = side.missed_count[c];
        vif.timed_clear[c]  = side.timed_clear[c];
        vif.dispatch[c]     = side.dispatch[c];
        vif.sched_end[c]    = side.sched_end[c];
        vif.sched_cause[c]  = side.sched_cause[c];
        vif.chan_end[c]     = side.chan_end[c];
        vif.cause_set[c]    = side.cause_set[c];
        vif.result[c]       = side.result[c];
        vif.log_status[c]   = side.log_status[c];
        vif.ecc_corrected[c] = side.ecc_corrected[c];
      end
      for (int b = 0; b < NUM_BANKS; b++) vif.ecc_event[b] = side.ecc_event[b];
      vif.ecc_inject_applied = side.ecc_inject_applied;
    endfunction

    // Set-up outputs must match the model's registers
    function void compare_config();
      checks++;
      if (vif.glob_cfg.budget !== model.budget || vif.glob_cfg.prep_lead !== model.prep_lead ||
          vif.glob_cfg.hs_timeout !== model.hs_timeout || vif.glob_cfg.log_en !== model.log_en ||
          vif.glob_cfg.log_size_log2 !== model.log_size ||
          vif.glob_cfg.log_base !== {model.log_base_hi, model.log_base_lo[31:4], 4'b0} ||
          vif.glob_cfg.log_rptr !== model.log_rptr) begin
        fail("global set-up differs from the model");
      end
      checks++;
      if (vif.glob_cfg.ecc_inject.armed !== model.ecc_inject[31] ||
          vif.glob_cfg.ecc_inject.channel !== CHAN_W'(model.ecc_inject[3:0]) ||
          vif.glob_cfg.ecc_inject.codeword !== model.ecc_inject[4] ||
          vif.glob_cfg.ecc_inject.two !== model.ecc_inject[5] ||
          vif.glob_cfg.ecc_inject.position0 !== model.ecc_inject[14:8] ||
          vif.glob_cfg.ecc_inject.position1 !== model.ecc_inject[22:16] ||
          vif.glob_cfg.ecc_inject.written !== model.ecc_inject_written) begin
        fail($sformatf("ecc_inject %p, expected ECC_INJECT %h, written %0b", vif.glob_cfg.ecc_inject,
                       model.ecc_inject, model.ecc_inject_written));
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        chan_cfg_t cfg;
        cfg = vif.chan_cfg[c];
        checks++;
        if (cfg.prog_base !== {model.prog_base_hi[c], model.prog_base_lo[c][31:2], 2'b0} ||
            cfg.prog_len !== model.prog_len[c][23:0] >> 2 << 2 ||
            cfg.mode !== model.mode[c] || cfg.weight !== model.weight[c] ||
            cfg.priority_level !== model.priority_level[c] ||
            cfg.timed_en !== model.timed_en[c] || cfg.periodic !== model.periodic[c] ||
            cfg.start_time !== model.start_time[c] || cfg.period !== model.period[c] ||
            cfg.start_level !== model.start_level[c] || cfg.log_cap !== model.log_cap[c] ||
            cfg.crc_en !== model.crc_en[c] || cfg.self_test !== model.self_test[c] ||
            cfg.prog_crc !== model.prog_crc[c] ||
            cfg.verify_lead !== model.verify_lead[c]) begin
          fail($sformatf("channel %0d set-up differs from the model", c));
        end
      end
    endfunction

    function void compare();
      checks++;
      if (vif.pready !== expected.pready) begin
        fail($sformatf("pready %b, expected %b", vif.pready, expected.pready));
      end
      if (expected.pready) begin
        checks++;
        if (vif.prdata !== expected.prdata || vif.pslverr !== expected.pslverr) begin
          fail($sformatf(
               "%s %h: prdata %h pslverr %b, expected %h %b",
               current.write ? "write" : "read",
               current.addr,
               vif.prdata,
               vif.pslverr,
               expected.prdata,
               expected.pslverr
               ));
        end
      end
      checks += 5;
      if (vif.irq !== expected.irq) fail($sformatf("irq %b, expected %b", vif.irq, expected.irq));
      if (vif.budget_write !== expected.budget_write) fail("budget_write differs");
      if (vif.start !== expected.start)
        fail($sformatf("start %b, expected %b", vif.start, expected.start));
      if (vif.host_abort !== expected.abort) begin
        fail($sformatf("abort %b, expected %b", vif.host_abort, expected.abort));
      end
      if (vif.start_time_write !== expected.start_time_write) fail("start_time_write differs");
    endfunction

    // Tally what this cycle exercised
    function void count_cases();
      if (expected.pready) begin
        int offset;
        offset = int'(current.addr & 8'hFF);
        transfers++;
        if (expected.pslverr) hits[current.write?"write_refused" : "read_refused"]++;
        else hits[current.write?"write_done" : "read_done"]++;
        if (current.write && expected.pslverr && current.strb != 4'hF) hits["refused_strobe"]++;
        if (current.write && (current.addr >> 8) == 0 && offset == 'h08) begin
          hits[expected.pslverr?"budget_refused" : "budget_written"]++;
        end
        if (current.write && (current.addr >> 8) > 0 && (current.addr >> 8) <= NUM_CHANNELS &&
            current.strb == 4'hF) begin
          if (offset == 'h00 && current.wdata[0])
            hits[expected.pslverr?"start_refused" : "start_done"]++;
          if (model.is_setup(offset) && expected.pslverr) begin
            hits["setup_refused_busy"]++;
            if (side.state[int'(current.addr >> 8)-1] == CH_VERIFY) hits["setup_refused_verify"]++;
            if (offset >= 'h74) hits["crc_setup_refused"]++;
          end
          if (offset >= 'h74 && offset <= 'h78 && !expected.pslverr) hits["crc_setup_written"]++;
          if (offset == 'h1C && current.wdata[4] && !expected.pslverr) hits["crc_en_written"]++;
          if (offset == 'h1C && current.wdata[5])
            hits[expected.pslverr ? "self_test_refused" : "self_test_written"]++;
          if (offset == 'h30 && current.wdata[5:0] > START_LEVEL_MAX) hits["start_level_refused"]++;
        end
        if (!current.write && current.addr == 'h1C) hits["timer_hi_read"]++;
        if ((current.addr >> 8) == 0 && offset >= 'h48 && offset <= 'h54) begin
          if (!current.write && offset == 'h50 && expected.prdata[31]) hits["ecc_event_read"]++;
          if (current.write && offset inside {'h48, 'h4C}) hits["ecc_count_cleared"]++;
          if (current.write && offset == 'h54) begin
            if (expected.pslverr) hits["ecc_inject_refused"]++;
            else if (current.wdata[31]) hits["ecc_inject_armed"]++;
            else hits["ecc_inject_cancelled"]++;
          end
        end
        if ((current.addr >> 8) > 0 && (current.addr >> 8) <= NUM_CHANNELS && !expected.pslverr) begin
          int ch;
          ch = int'(current.addr >> 8) - 1;
          if (current.write && offset == 'h08) begin
            bit [NUM_CAUSES-1:0] set;
            set = side.sched_cause[ch] | side.cause_set[ch];
            if (side.sched_end[ch].valid) set[side.sched_end[ch].cause] = 1;
            if (side.chan_end[ch].valid) set[side.chan_end[ch].cause] = 1;
            if ((set & current.wdata[NUM_CAUSES-1:0]) != 0) hits["cause_set_meets_clear"]++;
            if (current.wdata[CAUSE_POLL_TIMEOUT]) hits["poll_timeout_written"]++;
            if (current.wdata[CAUSE_CRC_ERROR]) hits["crc_error_written"]++;
          end
          if (!current.write && offset inside {'h68, 'h6C, 'h70} && expected.prdata != 0)
            hits["poll_register_read"]++;
          if (current.write && offset == 'h64) hits["missed_count_cleared"]++;
          if (current.write && (offset == 'h24 || offset == 'h28)) hits["start_time_written"]++;
          if (!current.write && offset == 'h04 && side.state[ch] == CH_WAIT)
            hits["status_read_in_wait"]++;
          if (!current.write && offset == 'h04 && side.state[ch] == CH_VERIFY)
            hits["status_read_in_verify"]++;
          if (!current.write && offset == 'h7C && expected.prdata != 0) hits["crc_result_read"]++;
          if (!current.write && offset == 'h80) hits["prpg_lo_read"]++;
          if (!current.write && offset == 'h84 && expected.prdata != side.result[ch].prpg[63:32])
            hits["prpg_hi_torn"]++;
        end
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (expected.start[c] && current.wdata[1]) hits["start_with_abort"]++;
        if (expected.abort[c]) hits["abort"]++;
      end
      if (expected.irq) hits["irq_high"]++;
      if (model.corr_events != 0) hits["ecc_corr_counted"]++;
      if (model.err_events != 0) hits["ecc_err_counted"]++;
      if (model.corr_events + model.err_events > 1) hits["ecc_events_several_banks"]++;
      if (model.count_write_met_event) hits["ecc_count_write_meets_event"]++;
      if (model.inject_write_met_applied) hits["ecc_inject_write_meets_applied"]++;
      if (model.inject_applied_met_written) hits["ecc_inject_applied_after_write"]++;
      if (side.ecc_inject_applied) hits["ecc_inject_applied"]++;
      if (model.corrected_posted) hits["ecc_corrected_posted"]++;
      if (model.corrected_dropped) hits["ecc_corrected_dropped_at_entry"]++;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if ((model.cause[c] & model.cause_en[c]) == (NUM_CAUSES'(1) << CAUSE_POLL_TIMEOUT))
          hits["irq_from_poll_timeout"]++;
        if ((model.cause[c] & model.cause_en[c]) == (NUM_CAUSES'(1) << CAUSE_CRC_ERROR))
          hits["irq_from_crc_error"]++;
      end
    endfunction

    task automatic pulse_reset(bit hold_transfer);
      $display("[%0t] reset%s", $time, hold_transfer ? " with a transfer held across it" : "");
      @(negedge vif.clk);
      #2 vif.rst_n = 1'b0;
      model.reset();
      reset_side();
      repeat ($urandom_range(
          4, 1
      )) begin
        @(negedge vif.clk);
        apply_side();
        #1;
        checks += 2;
        if (vif.pready !== 1'b0) fail("pready high in reset");
        if (vif.irq !== 1'b0) fail("irq high in reset");
      end
      if (!hold_transfer) begin
        phase_of_transfer = 0;
        vif.psel          = 0;
        vif.penable       = 0;
      end else begin
        // The transfer waits in its access phase across the reset
        if (phase_of_transfer == 0) begin
          current = make_transfer();
        end
        phase_of_transfer = 2;
        vif.psel          = 1;
        vif.penable       = 1;
        vif.pwrite        = current.write;
        vif.paddr         = current.addr;
        vif.pwdata        = current.wdata;
        vif.pstrb         = current.strb;
        hits["transfer_across_reset"]++;
      end
      @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
    endtask

    task automatic run(int unsigned cycles);
      for (int unsigned n = 0; n < cycles; n++) begin
        @(negedge vif.clk);
        inject_armed_before = inject_armed_now;
        inject_armed_now    = model.ecc_inject[31];
        make_side();
        apply_side();
        drive_bus();
        #1;
        compare_config();
        model.step(vif.psel ? current : null, vif.psel, vif.penable, side, expected);
        compare();
        count_cases();
        if (vif.pready === 1'b1) begin
          phase_of_transfer = 0;
          last_prdata       = vif.prdata;
          last_pslverr      = vif.pslverr;
          completions++;
        end
        side.timer++;
        cycle++;
      end
    endtask

    // One transfer on a quiet bus
    task automatic access (bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata,
                           output bit [31:0] rdata, output bit error);
      apb_transfer t;
      int unsigned done;
      t       = new();
      t.write = write;
      t.addr  = addr;
      t.wdata = wdata;
      t.strb  = 4'hF;
      queue.push_back(t);
      done = completions;
      while (completions == done) run(1);
      rdata = last_prdata;
      error = last_pslverr;
    endtask

    task automatic expect_read(bit [APB_ADDR_W-1:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      bit        error;
      access (0, addr, 0, data, error);
      checks++;
      if (data !== value || error !== 1'b0)
        fail($sformatf("%s reads %h (error %b), expected %h", what, data, error, value));
    endtask

    task automatic expect_write(bit [APB_ADDR_W-1:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      bit        error;
      access (1, addr, value, data, error);
      checks++;
      if (error !== 1'b0) fail($sformatf("%s write of %h refused", what, value));
    endtask

    // Pulse channel-side causes for one cycle
    task automatic pulse_side(int c, cause_vec_t causes, job_end_t end_info);
      side.cause_set[c] = causes;
      side.chan_end[c]  = end_info;
      run(1);
      side.cause_set[c] = '0;
      side.chan_end[c]  = '0;
    endtask

    // The registers and the cause bit of memory BIST dispatch, values from the map
    task automatic poll_registers();
      bit       [31:0] data;
      bit              error;
      job_end_t        poll_end;
      quiet = 1;
      $display("[%0t] ID, POLL_ATTEMPTS, POLL_RESP, HOLD_COUNT and POLL_TIMEOUT", $time);
      expect_read('h000, 32'h5347_4916, "ID");

      // Read zero from every channel after reset, and ignore writes
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        expect_read(page | 'h68, 0, $sformatf("ch%0d POLL_ATTEMPTS after reset", c));
        expect_read(page | 'h6C, 0, $sformatf("ch%0d POLL_RESP after reset", c));
        expect_read(page | 'h70, 0, $sformatf("ch%0d HOLD_COUNT after reset", c));
        expect_write(page | 'h68, 32'hFFFF_FFFF, "POLL_ATTEMPTS");
        expect_write(page | 'h6C, 32'hFFFF_FFFF, "POLL_RESP");
        expect_write(page | 'h70, 32'hFFFF_FFFF, "HOLD_COUNT");
        expect_read(page | 'h68, 0, $sformatf("ch%0d POLL_ATTEMPTS after a write", c));
        expect_read(page | 'h6C, 0, $sformatf("ch%0d POLL_RESP after a write", c));
        expect_read(page | 'h70, 0, $sformatf("ch%0d HOLD_COUNT after a write", c));
        access (0, page | 'h88, 0, data, error);
        checks++;
        if (error !== 1'b1) fail($sformatf("ch%0d offset 0x88 read without an error", c));
      end

      // Show the channel's counts as they are
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        side.result[c].poll_attempts = 16'hBEEF - 16'(c);
        side.result[c].poll_resp     = 32'hA5C3_0F96 ^ 32'(c);
        side.result[c].hold_count    = 32'h8000_0001 + 32'(c);
        expect_read(page | 'h68, 32'h0000_BEEF - 32'(c), $sformatf("ch%0d POLL_ATTEMPTS", c));
        expect_read(page | 'h6C, 32'hA5C3_0F96 ^ 32'(c), $sformatf("ch%0d POLL_RESP", c));
        expect_read(page | 'h70, 32'h8000_0001 + 32'(c), $sformatf("ch%0d HOLD_COUNT", c));
        expect_write(page | 'h68, 0, "POLL_ATTEMPTS");
        expect_read(page | 'h68, 32'h0000_BEEF - 32'(c), $sformatf("ch%0d POLL_ATTEMPTS kept", c));
      end

      // Set bit 16 of CAUSE, enable it, clear it with one
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        pulse_side(c, cause_vec_t'(1) << CAUSE_POLL_TIMEOUT, '0);
        expect_read(page | 'h08, 32'h0001_0000, $sformatf("ch%0d CAUSE with POLL_TIMEOUT", c));
        run(2);
        checks++;
        if (vif.irq !== 1'b0) fail("irq_o high with CAUSE_EN clear");
        expect_write(page | 'h0C, 32'h0001_0000, "CAUSE_EN");
        expect_read(page | 'h0C, 32'h0001_0000, $sformatf("ch%0d CAUSE_EN", c));
        checks++;
        if (vif.irq !== 1'b1) fail("irq_o low with POLL_TIMEOUT enabled");
        expect_read('h020, 32'(1) << c, "IRQ_STATUS with POLL_TIMEOUT enabled");
        expect_write(page | 'h08, 32'h0000_FFFF, "CAUSE");
        expect_read(page | 'h08, 32'h0001_0000, $sformatf("ch%0d CAUSE after clearing 15:0", c));
        expect_write(page | 'h08, 32'h0001_0000, "CAUSE");
        expect_read(page | 'h08, 0, $sformatf("ch%0d CAUSE after clearing bit 16", c));
        checks++;
        if (vif.irq !== 1'b0) fail("irq_o high after POLL_TIMEOUT was cleared");
        expect_read('h020, 0, "IRQ_STATUS after the clear");
        expect_write(page | 'h0C, 0, "CAUSE_EN");
      end

      // Post a job that a POLL ended, with a record not logged
      poll_end.valid = 1;
      poll_end.outcome = OUT_ABORTED;
      poll_end.verdict = VERDICT_NONE;
      poll_end.cause = CAUSE_POLL_TIMEOUT;
      side.log_status[0].truncated = 1;
      pulse_side(0, '0, poll_end);
      expect_read('h104, 32'h0001_1020, "STATUS after POLL_TIMEOUT");
      expect_read('h108, 32'h0001_4000, "CAUSE after POLL_TIMEOUT with a record lost");
      expect_write('h108, 32'h0001_FFFF, "CAUSE");
      expect_read('h108, 0, "CAUSE after clearing every bit");
      side.log_status[0].truncated = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) side.result[c] = '0;
      quiet = 0;
    endtask

    task automatic expect_refused(bit [APB_ADDR_W-1:0] addr, bit [31:0] value, string what);
      bit [31:0] data;
      bit        error;
      access (1, addr, value, data, error);
      checks++;
      if (error !== 1'b1) fail($sformatf("%s write of %h accepted", what, value));
    endtask

    // MODE.CRC_EN, PROG_CRC, VERIFY_LEAD, CRC_RESULT, VERIFY and CRC_ERROR, values from the map
    task automatic crc_registers();
      job_end_t crc_end;
      job_end_t bus_end;
      quiet = 1;
      $display("[%0t] MODE.CRC_EN, PROG_CRC, VERIFY_LEAD, CRC_RESULT and the VERIFY state", $time);

      // Reset values, access and reserved bits
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        expect_read(page | 'h1C, 0, $sformatf("ch%0d MODE after reset", c));
        expect_read(page | 'h74, 0, $sformatf("ch%0d PROG_CRC after reset", c));
        expect_read(page | 'h78, 0, $sformatf("ch%0d VERIFY_LEAD after reset", c));
        expect_read(page | 'h7C, 0, $sformatf("ch%0d CRC_RESULT after reset", c));
        expect_write(page | 'h1C, 32'hFFFF_FFFF, "MODE");
        expect_read(page | 'h1C, 32'h0000_0033, $sformatf("ch%0d MODE with every bit written", c));
        expect_write(page | 'h1C, 32'h0000_0011, "MODE");
        expect_read(page | 'h1C, 32'h0000_0011, $sformatf("ch%0d MODE with CRC_EN", c));
        expect_write(page | 'h74, 32'hCBF4_3926 ^ 32'(c), "PROG_CRC");
        expect_read(page | 'h74, 32'hCBF4_3926 ^ 32'(c), $sformatf("ch%0d PROG_CRC", c));
        expect_write(page | 'h78, 32'h8000_0000 | 32'(c), "VERIFY_LEAD");
        expect_read(page | 'h78, 32'h8000_0000 | 32'(c), $sformatf("ch%0d VERIFY_LEAD", c));
        checks++;
        if (vif.chan_cfg[c].crc_en !== 1'b1 || vif.chan_cfg[c].prog_crc !== (32'hCBF4_3926 ^ 32'(c)) ||
            vif.chan_cfg[c].verify_lead !== (32'h8000_0000 | 32'(c)))
          fail($sformatf("ch%0d CRC set-up not passed to the channel", c));
        side.result[c].crc_result = 32'h1234_5678 + 32'(c);
        expect_read(page | 'h7C, 32'h1234_5678 + 32'(c), $sformatf("ch%0d CRC_RESULT", c));
        expect_write(page | 'h7C, 0, "CRC_RESULT");
        expect_read(page | 'h7C, 32'h1234_5678 + 32'(c), $sformatf("ch%0d CRC_RESULT kept", c));
      end

      // Refuse set-up and START in VERIFY, take ABORT
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        side.state[c] = CH_VERIFY;
        side.below_verify[c] = CH_IDLE;
        expect_read(page | 'h04, 32'h0000_0007, $sformatf("ch%0d STATUS in VERIFY", c));
        expect_refused(page | 'h1C, 0, "MODE in VERIFY");
        expect_refused(page | 'h74, 0, "PROG_CRC in VERIFY");
        expect_refused(page | 'h78, 0, "VERIFY_LEAD in VERIFY");
        expect_refused(page | 'h18, 32'h100, "PROG_LEN in VERIFY");
        expect_refused(page | 'h00, 32'h1, "START in VERIFY");
        expect_refused('h038, 32'h0000_0401, "LOG_CTRL with a channel in VERIFY");
        expect_read(page | 'h1C, 32'h0000_0011, $sformatf("ch%0d MODE kept in VERIFY", c));
        expect_read(page | 'h74, 32'hCBF4_3926 ^ 32'(c), $sformatf("ch%0d PROG_CRC kept", c));
        expect_read(page | 'h78, 32'h8000_0000 | 32'(c), $sformatf("ch%0d VERIFY_LEAD kept", c));
        expect_write(page | 'h00, 32'h2, "ABORT in VERIFY");
        side.state[c] = CH_IDLE;
        side.result[c] = '0;
        expect_write(page | 'h1C, 0, "MODE");
        expect_write(page | 'h74, 0, "PROG_CRC");
        expect_write(page | 'h78, 0, "VERIFY_LEAD");
      end

      // Clear the last outcome on entry to VERIFY
      bus_end.valid   = 1;
      bus_end.outcome = OUT_ABORTED;
      bus_end.verdict = VERDICT_NONE;
      bus_end.cause   = CAUSE_BUS_ERROR;
      pulse_side(1, '0, bus_end);
      expect_read('h204, 32'h0000_0420, "STATUS after BUS_ERROR");
      side.state[1] = CH_VERIFY;
      side.below_verify[1] = CH_WAIT;
      expect_read('h204, 32'h0000_0007, "STATUS on entry to VERIFY");
      side.state[1] = CH_IDLE;
      expect_read('h204, 0, "STATUS after a VERIFY with no outcome");
      expect_write('h208, 32'h0003_FFFF, "CAUSE");

      // End a VERIFY with CRC_ERROR, raise and clear the interrupt
      side.state[1] = CH_VERIFY;
      run(2);
      crc_end.valid   = 1;
      crc_end.outcome = OUT_ABORTED;
      crc_end.verdict = VERDICT_NONE;
      crc_end.cause   = CAUSE_CRC_ERROR;
      side.sched_end[1] = crc_end;
      run(1);
      side.sched_end[1] = '0;
      side.state[1] = CH_IDLE;
      expect_read('h204, 32'h0000_1120, "STATUS after CRC_ERROR");
      expect_read('h208, 32'h0002_0000, "CAUSE after CRC_ERROR");
      expect_write('h20C, 32'h0002_0000, "CAUSE_EN");
      run(2);
      checks++;
      if (vif.irq !== 1'b1) fail("irq_o low with CRC_ERROR enabled");
      expect_read('h020, 32'h2, "IRQ_STATUS with CRC_ERROR enabled");
      expect_write('h208, 32'h0001_FFFF, "CAUSE");
      expect_read('h208, 32'h0002_0000, "CAUSE after clearing 16:0");
      expect_write('h208, 32'h0002_0000, "CAUSE");
      expect_read('h208, 0, "CAUSE after clearing bit 17");
      run(2);
      checks++;
      if (vif.irq !== 1'b0) fail("irq_o high after CRC_ERROR was cleared");
      expect_write('h20C, 0, "CAUSE_EN");
      quiet = 0;
    endtask

    // Check the channel set-up that the register file passes on
    function void check_mode_cfg(int c, bit self_test, bit crc_en, bit [1:0] mode, string what);
      checks++;
      if (vif.chan_cfg[c].self_test !== self_test || vif.chan_cfg[c].crc_en !== crc_en ||
          vif.chan_cfg[c].mode !== resolution_e'(mode))
        fail($sformatf("ch%0d %s: self_test %b crc_en %b mode %0d, expected %b %b %0d", c, what,
                       vif.chan_cfg[c].self_test, vif.chan_cfg[c].crc_en, vif.chan_cfg[c].mode,
                       self_test, crc_en, mode));
    endfunction

    // MODE.SELF_TEST, values from the map
    // PRPG_LO and PRPG_HI, values from the map and the PRPG_LO latch rule
    task automatic prpg_registers();
      bit [APB_ADDR_W-1:0] page0;
      bit [          31:0] low;
      bit [          31:0] high;
      bit                  error;
      int unsigned         read_at;
      quiet = 1;
      $display("[%0t] PRPG_LO and PRPG_HI", $time);

      // Zero after reset, and writes ignored
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        expect_read(page | 'h80, 0, $sformatf("ch%0d PRPG_LO after reset", c));
        expect_read(page | 'h84, 0, $sformatf("ch%0d PRPG_HI after reset", c));
        expect_write(page | 'h80, 32'hFFFF_FFFF, "PRPG_LO");
        expect_write(page | 'h84, 32'hFFFF_FFFF, "PRPG_HI");
        expect_read(page | 'h84, 0, $sformatf("ch%0d PRPG_HI after writes", c));
      end

      // Latch the high half with PRPG_LO, and only the page's own
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        side.result[c].prpg = 64'h0123_4567_89AB_CDEF ^ {32'(c), 32'(c)};
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);
        expect_read(page | 'h84, 0, $sformatf("ch%0d PRPG_HI before a PRPG_LO read", c));
        expect_read(page | 'h80, 32'h89AB_CDEF ^ 32'(c), $sformatf("ch%0d PRPG_LO", c));
        side.result[c].prpg = 64'hFEDC_BA98_7654_3210;
        expect_read(page | 'h84, 32'h0123_4567 ^ 32'(c),
                    $sformatf("ch%0d PRPG_HI of the state read by PRPG_LO", c));
        expect_read(page | 'h84, 32'h0123_4567 ^ 32'(c), $sformatf("ch%0d PRPG_HI read again", c));
        if (c + 1 < NUM_CHANNELS) begin
          expect_read(APB_ADDR_W'((c + 2) << 8) | 'h84, 0,
                      $sformatf("ch%0d PRPG_HI after a PRPG_LO read of another channel", c + 1));
        end
        expect_read(page | 'h80, 32'h7654_3210, $sformatf("ch%0d PRPG_LO of the new state", c));
        expect_read(page | 'h84, 32'hFEDC_BA98, $sformatf("ch%0d PRPG_HI of the new state", c));
      end

      // Torn read: the state steps in every cycle, also in the cycles of the
      // PRPG_LO transfer, and the pair still gives the state of its first
      // access cycle
      page0 = APB_ADDR_W'(1 << 8);
      side.result[0].prpg = 64'h7FFF_FFFF_8000_0001;
      prpg_history.delete();
      prpg_stepping = 1;
      for (int n = 0; n < 8; n++) begin
        bit [63:0] pair;
        bit        found;
        access (0, page0 | 'h80, 0, low, error);
        read_at = prpg_history.size();
        run(n);
        access (0, page0 | 'h84, 0, high, error);
        pair  = {high, low};
        found = 0;
        // The first access cycle of the PRPG_LO read is the one before its
        // completing cycle, and each cycle adds one history entry
        checks++;
        if (read_at < 2 || prpg_history[read_at-2] !== pair) begin
          fail($sformatf("torn read %0d: PRPG_HI:PRPG_LO %016h is not the state of the PRPG_LO read",
                         n, pair));
        end
        checks++;
        if (side.result[0].prpg[63:32] == high) begin
          fail($sformatf("torn read %0d: the high half did not move between the reads", n));
        end else begin
          hits["prpg_hi_torn"]++;
        end
      end
      prpg_stepping = 0;
      for (int c = 0; c < NUM_CHANNELS; c++) side.result[c] = '0;
      quiet = 0;
    endtask

    task automatic self_test_registers();
      chan_state_e busy[$];
      quiet = 1;
      busy  = '{CH_WAIT, CH_VERIFY, CH_PREP, CH_ARMED, CH_RUN, CH_DRAIN, CH_RELEASE};
      $display("[%0t] MODE.SELF_TEST", $time);
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        bit [APB_ADDR_W-1:0] page = APB_ADDR_W'((c + 1) << 8);

        // Write the bit alone and beside the other MODE fields
        expect_read(page | 'h1C, 0, $sformatf("ch%0d MODE before SELF_TEST", c));
        check_mode_cfg(c, 0, 0, 0, "before SELF_TEST");
        expect_write(page | 'h1C, 32'h0000_0020, "MODE");
        expect_read(page | 'h1C, 32'h0000_0020, $sformatf("ch%0d MODE with SELF_TEST", c));
        check_mode_cfg(c, 1, 0, 0, "SELF_TEST alone");
        expect_write(page | 'h1C, 32'h0000_0032, "MODE");
        expect_read(page | 'h1C, 32'h0000_0032, $sformatf("ch%0d MODE with SELF_TEST and CRC_EN", c));
        check_mode_cfg(c, 1, 1, 2, "SELF_TEST with CRC_EN in bit mode");
        expect_write(page | 'h1C, 32'hFFFF_FFD1, "MODE");
        expect_read(page | 'h1C, 32'h0000_0011, $sformatf("ch%0d MODE with SELF_TEST cleared", c));
        check_mode_cfg(c, 0, 1, 1, "SELF_TEST cleared");
        expect_write(page | 'h1C, 32'h0000_0021, "MODE");

        // Refuse a change in every state but IDLE, in both directions, and keep the bit
        foreach (busy[i]) begin
          side.state[c] = busy[i];
          side.below_verify[c] = CH_IDLE;
          expect_refused(page | 'h1C, 0, $sformatf("MODE clear in %s", busy[i].name()));
          expect_refused(page | 'h1C, 32'h0000_0001, $sformatf("MODE keeping the mode in %s",
                                                               busy[i].name()));
          expect_read(page | 'h1C, 32'h0000_0021, $sformatf("ch%0d MODE kept in %s", c,
                                                            busy[i].name()));
          check_mode_cfg(c, 1, 0, 1, $sformatf("SELF_TEST kept in %s", busy[i].name()));
          side.state[c] = CH_IDLE;
          expect_write(page | 'h1C, 32'h0000_0001, "MODE");
          side.state[c] = busy[i];
          expect_refused(page | 'h1C, 32'h0000_0021, $sformatf("MODE set in %s", busy[i].name()));
          expect_read(page | 'h1C, 32'h0000_0001, $sformatf("ch%0d MODE left clear in %s", c,
                                                            busy[i].name()));
          check_mode_cfg(c, 0, 0, 1, $sformatf("SELF_TEST left clear in %s", busy[i].name()));
          side.state[c] = CH_IDLE;
          expect_write(page | 'h1C, 32'h0000_0021, "MODE");
        end

        // Clear the bit once the channel is back in IDLE
        expect_write(page | 'h1C, 0, "MODE");
        expect_read(page | 'h1C, 0, $sformatf("ch%0d MODE after SELF_TEST", c));
        check_mode_cfg(c, 0, 0, 0, "after SELF_TEST");
      end
      quiet = 0;
    endtask

    // Row and syndrome of a directed line in bank b
    function bit [BANK_ROW_W-1:0] ecc_row(int b);
      return BANK_ROW_W'(8'h35 + 8'(b * 61));
    endfunction

    function bit [LINE_CHECK_W-1:0] ecc_syndrome(int b);
      return {8'(8'h0B << b), 8'(8'hC1 - 8'(b))};
    endfunction

    // ECC_EVENT as it must read after a directed line of bank b
    function bit [31:0] ecc_event_word(int b, bit uncorrectable);
      bit [31:0] word;
      word        = 0;
      word[15:0]  = ecc_syndrome(b);
      word[23:16] = 8'(ecc_row(b));
      word[25:24] = 2'(b);
      word[30]    = uncorrectable;
      word[31]    = 1;
      return word;
    endfunction

    // Plan the ring ECC inputs of the next cycle, or of the completing cycle of the next write
    function void ecc_plan(bit at_write, bit [NUM_BANKS-1:0] corrected,
                           bit [NUM_BANKS-1:0] uncorrectable, bit applied,
                           bit [NUM_CHANNELS-1:0] chan_corrected);
      ecc_next          = 1;
      ecc_next_at_write = at_write;
      ecc_next_applied  = applied;
      for (int b = 0; b < NUM_BANKS; b++) begin
        ecc_next_event[b]               = '0;
        ecc_next_event[b].corrected     = corrected[b];
        ecc_next_event[b].uncorrectable = uncorrectable[b];
        ecc_next_event[b].row           = ecc_row(b);
        ecc_next_event[b].syndrome      = ecc_syndrome(b);
      end
      for (int c = 0; c < NUM_CHANNELS; c++) ecc_next_corrected[c] = chan_corrected[c];
    endfunction

    // Plan an applying pulse for the cycle after the next ECC_INJECT write
    function void ecc_plan_after_inject_write();
      ecc_plan(0, '0, '0, 1, '0);
      ecc_next_after_inject = 1;
    endfunction

    function void check_ecc_plan_used(string what);
      checks++;
      if (ecc_next) fail($sformatf("%s: the planned ECC inputs were never applied", what));
      ecc_next = 0;
    endfunction

    function void check_inject(bit armed, int channel, bit codeword, bit two, int position0,
                               int position1, string what);
      checks++;
      if (vif.glob_cfg.ecc_inject.armed !== armed ||
          vif.glob_cfg.ecc_inject.channel !== CHAN_W'(channel) ||
          vif.glob_cfg.ecc_inject.codeword !== codeword || vif.glob_cfg.ecc_inject.two !== two ||
          vif.glob_cfg.ecc_inject.position0 !== ECC_POS_W'(position0) ||
          vif.glob_cfg.ecc_inject.position1 !== ECC_POS_W'(position1))
        fail($sformatf("%s: ecc_inject %p", what, vif.glob_cfg.ecc_inject));
    endfunction

    // ECC_CORR_COUNT, ECC_ERR_COUNT, ECC_EVENT and ECC_INJECT, values from the map
    task automatic ecc_registers();
      bit [NUM_BANKS-1:0] all_banks;
      quiet     = 1;
      all_banks = '1;
      $display("[%0t] ECC_CORR_COUNT, ECC_ERR_COUNT, ECC_EVENT and ECC_INJECT", $time);
      expect_read('h000, 32'h5347_4916, "ID");
      expect_read('h048, 0, "ECC_CORR_COUNT after reset");
      expect_read('h04C, 0, "ECC_ERR_COUNT after reset");
      expect_read('h050, 0, "ECC_EVENT after reset");
      expect_read('h054, 0, "ECC_INJECT after reset");
      check_inject(0, 0, 0, 0, 0, 0, "after reset");

      // Refuse injections that name no channel, or no one or two distinct flips
      if (NUM_CHANNELS < 16) begin
        expect_refused('h054, 32'h8000_0000 | 32'(NUM_CHANNELS), "ECC_INJECT of a missing channel");
      end
      expect_refused('h054, 32'h8000_4800, "ECC_INJECT at position 72");
      expect_refused('h054, 32'h8000_7F00, "ECC_INJECT at position 127");
      expect_refused('h054, 32'h8048_0520, "ECC_INJECT of two with position 72");
      expect_refused('h054, 32'h8005_0520, "ECC_INJECT of two at one position");
      expect_read('h054, 0, "ECC_INJECT after refused writes");
      check_inject(0, 0, 0, 0, 0, 0, "after refused writes");

      // Take the limits; POSITION1 is free while TWO is clear
      expect_write('h054, 32'h807F_4700 | 32'(NUM_CHANNELS - 1), "ECC_INJECT");
      expect_read('h054, 32'h807F_4700 | 32'(NUM_CHANNELS - 1), "ECC_INJECT at the limits");
      check_inject(1, NUM_CHANNELS - 1, 0, 0, 71, 127, "at the limits");
      expect_write('h054, 32'hFFC7_8030, "ECC_INJECT with reserved bits");
      expect_read('h054, 32'h8047_0030, "ECC_INJECT of two in codeword 1");
      check_inject(1, 0, 1, 1, 0, 71, "two in codeword 1");

      // Clear ARMED with the applying pulse, keep the fields
      ecc_plan(0, '0, '0, 1, '0);
      run(1);
      check_ecc_plan_used("applying pulse");
      expect_read('h054, 32'h0047_0030, "ECC_INJECT after the applying pulse");
      check_inject(0, 0, 1, 1, 0, 71, "after the applying pulse");

      // Let a write in the cycle of the pulse stand, whether it arms or cancels
      expect_write('h054, 32'h8000_0300, "ECC_INJECT");
      ecc_plan(1, '0, '0, 1, '0);
      expect_write('h054, 32'h8000_0401, "ECC_INJECT with the applying pulse");
      check_ecc_plan_used("ECC_INJECT write with the pulse");
      expect_read('h054, 32'h8000_0401, "ECC_INJECT armed in the cycle of the pulse");
      check_inject(1, 1 % NUM_CHANNELS, 0, 0, 4, 0, "armed in the cycle of the pulse");
      ecc_plan(1, '0, '0, 1, '0);
      expect_write('h054, 32'h0000_0400, "ECC_INJECT cancel with the applying pulse");
      check_ecc_plan_used("ECC_INJECT cancel with the pulse");
      expect_read('h054, 32'h0000_0400, "ECC_INJECT cancelled");
      expect_write('h054, 32'h8000_0501, "ECC_INJECT");
      expect_write('h054, 32'h0000_0501, "ECC_INJECT cancel");
      expect_read('h054, 32'h0000_0501, "ECC_INJECT cancelled before any write");
      check_inject(0, 1 % NUM_CHANNELS, 0, 0, 5, 0, "cancelled");

      // Keep a new arming through the pulse of a beat that read the value before it
      expect_write('h054, 32'h8000_0300, "ECC_INJECT");
      run(2);
      ecc_plan_after_inject_write();
      expect_write('h054, 32'h8000_0601, "ECC_INJECT rewritten");
      for (int n = 0; n < 4 && ecc_next; n++) run(1);
      check_ecc_plan_used("pulse in the cycle after the ECC_INJECT write");
      expect_read('h054, 32'h8000_0601, "ECC_INJECT after the pulse of the earlier arming");
      check_inject(1, 1 % NUM_CHANNELS, 0, 0, 6, 0, "kept through the earlier pulse");
      ecc_plan(0, '0, '0, 1, '0);
      run(1);
      check_ecc_plan_used("pulse of the new arming");
      expect_read('h054, 32'h0000_0601, "ECC_INJECT after the pulse of the new arming");

      // Count lines and keep the latest event
      ecc_plan(0, 1, '0, 0, '0);
      run(1);
      expect_read('h048, 1, "ECC_CORR_COUNT after one line");
      expect_read('h050, ecc_event_word(0, 0), "ECC_EVENT of a corrected line");
      if (NUM_BANKS > 1) begin
        // An uncorrectable line goes before a corrected one, then the lowest bank
        ecc_plan(0, NUM_BANKS'(4'b0110), NUM_BANKS'(4'b1000), 0, '0);
        run(1);
        expect_read('h048, 3, "ECC_CORR_COUNT after two banks");
        expect_read('h04C, 1, "ECC_ERR_COUNT after one bank");
        expect_read('h050, ecc_event_word(3, 1), "ECC_EVENT of banks 1 to 3");
        ecc_plan(0, NUM_BANKS'(4'b0001), NUM_BANKS'(4'b1010), 0, '0);
        run(1);
        expect_read('h048, 4, "ECC_CORR_COUNT");
        expect_read('h04C, 3, "ECC_ERR_COUNT");
        expect_read('h050, ecc_event_word(1, 1), "ECC_EVENT of two uncorrectable lines");
        ecc_plan(0, NUM_BANKS'(4'b1100), '0, 0, '0);
        run(1);
        expect_read('h048, 6, "ECC_CORR_COUNT");
        expect_read('h050, ecc_event_word(2, 0), "ECC_EVENT of two corrected lines");
      end else begin
        ecc_plan(0, '0, 1, 0, '0);
        run(1);
        expect_read('h04C, 1, "ECC_ERR_COUNT after one line");
        expect_read('h050, ecc_event_word(0, 1), "ECC_EVENT of an uncorrectable line");
        ecc_plan(0, 1, '0, 0, '0);
        run(1);
        expect_read('h048, 2, "ECC_CORR_COUNT after two lines");
        expect_read('h050, ecc_event_word(0, 0), "ECC_EVENT of the latest line");
      end
      expect_write('h050, 0, "ECC_EVENT");
      expect_read('h050, model.ecc_event, "ECC_EVENT after a write");

      // Clear on any write; the events of the write's cycle make the new count
      expect_write('h048, 32'hFFFF_FFFF, "ECC_CORR_COUNT");
      expect_read('h048, 0, "ECC_CORR_COUNT after a write");
      expect_write('h04C, 32'h1234_5678, "ECC_ERR_COUNT");
      expect_read('h04C, 0, "ECC_ERR_COUNT after a write");
      ecc_plan(1, all_banks, '0, 0, '0);
      expect_write('h048, 0, "ECC_CORR_COUNT with lines in every bank");
      check_ecc_plan_used("ECC_CORR_COUNT write with lines");
      expect_read('h048, NUM_BANKS, "ECC_CORR_COUNT restarted from the write's cycle");
      ecc_plan(1, '0, 1, 0, '0);
      expect_write('h04C, 32'hFFFF_FFFF, "ECC_ERR_COUNT with a line");
      check_ecc_plan_used("ECC_ERR_COUNT write with a line");
      expect_read('h04C, 1, "ECC_ERR_COUNT restarted from the write's cycle");
      quiet = 0;
    endtask

    // Both counters stop at the top; the caller has deposited values just below it
    task automatic ecc_saturation();
      bit [NUM_BANKS-1:0] all_banks;
      quiet     = 1;
      all_banks = '1;
      $display("[%0t] ECC counters saturate from %h and %h", $time, model.ecc_corr_count,
               model.ecc_err_count);
      expect_read('h048, 32'hFFFF_FFFE, "ECC_CORR_COUNT deposited");
      ecc_plan(0, 1, '0, 0, '0);
      run(1);
      expect_read('h048, 32'hFFFF_FFFF, "ECC_CORR_COUNT at the top");
      ecc_plan(0, all_banks, '0, 0, '0);
      run(1);
      expect_read('h048, 32'hFFFF_FFFF, "ECC_CORR_COUNT held at the top");
      ecc_plan(0, '0, all_banks, 0, '0);
      run(1);
      expect_read('h04C, 32'hFFFF_FFFF, "ECC_ERR_COUNT past the top");
      expect_write('h048, 0, "ECC_CORR_COUNT");
      expect_write('h04C, 0, "ECC_ERR_COUNT");
      expect_read('h048, 0, "ECC_CORR_COUNT cleared from the top");
      expect_read('h04C, 0, "ECC_ERR_COUNT cleared from the top");
      quiet = 0;
    endtask

    // ECC_CORRECTED with the outcome, and ECC_ERROR, values from the map
    task automatic ecc_causes();
      job_end_t job_end;
      bit [NUM_CHANNELS-1:0] one_channel;
      int c;
      bit [APB_ADDR_W-1:0] page;
      quiet       = 1;
      c           = NUM_CHANNELS - 1;
      page        = APB_ADDR_W'((c + 1) << 8);
      one_channel = '0;
      one_channel[c] = 1;
      $display("[%0t] ECC_CORRECTED and ECC_ERROR causes of channel %0d", $time, c);

      // A job that took a corrected line posts ECC_CORRECTED with its outcome
      side.state[c] = CH_WAIT;
      run(2);
      ecc_plan(0, '0, '0, 0, one_channel);
      run(1);
      side.state[c] = CH_RUN;
      run(3);
      side.state[c]   = CH_RELEASE;
      job_end.valid   = 1;
      job_end.outcome = OUT_DONE;
      job_end.verdict = VERDICT_PASS;
      job_end.cause   = CAUSE_DONE;
      pulse_side(c, '0, job_end);
      side.state[c] = CH_IDLE;
      expect_read(page | 'h08, 32'h0008_0001, "CAUSE of a job with a corrected line");
      expect_read(page | 'h04, 32'h0000_0050, "STATUS of a job with a corrected line");
      expect_write(page | 'h08, 32'h000F_FFFF, "CAUSE");

      // The next job starts without it
      side.state[c] = CH_VERIFY;
      run(2);
      job_end.outcome = OUT_ABORTED;
      job_end.verdict = VERDICT_NONE;
      job_end.cause   = CAUSE_BUS_ERROR;
      side.sched_end[c] = job_end;
      run(1);
      side.sched_end[c] = '0;
      side.state[c] = CH_IDLE;
      expect_read(page | 'h08, 32'h0000_0010, "CAUSE of the next job");
      expect_write(page | 'h08, 32'h000F_FFFF, "CAUSE");

      // Drop a correction seen between jobs, also when the new job posts in its entry cycle
      ecc_plan(0, '0, '0, 0, one_channel);
      run(1);
      side.state[c]     = CH_WAIT;
      job_end.cause     = CAUSE_HOST_ABORT;
      side.sched_end[c] = job_end;
      run(1);
      side.sched_end[c] = '0;
      side.state[c] = CH_IDLE;
      expect_read(page | 'h08, 32'h0000_0002, "CAUSE of a job aborted in its entry cycle");
      expect_write(page | 'h08, 32'h000F_FFFF, "CAUSE");

      // Count a correction in the posting cycle, and keep STATUS.CAUSE at the outcome's cause
      side.state[c] = CH_VERIFY;
      run(2);
      job_end.cause     = CAUSE_CRC_ERROR;
      side.sched_end[c] = job_end;
      ecc_plan(0, '0, '0, 0, one_channel);
      run(1);
      side.sched_end[c] = '0;
      side.state[c] = CH_IDLE;
      expect_read(page | 'h08, 32'h000A_0000, "CAUSE with a correction in the posting cycle");
      expect_read(page | 'h04, 32'h0000_1120, "STATUS after CRC_ERROR with a correction");
      expect_write(page | 'h08, 32'h000F_FFFF, "CAUSE");

      // Post ECC_ERROR and raise the interrupt with it
      side.state[c] = CH_WAIT;
      run(1);
      side.state[c] = CH_RELEASE;
      job_end.cause = CAUSE_ECC_ERROR;
      pulse_side(c, '0, job_end);
      side.state[c] = CH_IDLE;
      expect_read(page | 'h04, 32'h0000_1220, "STATUS after ECC_ERROR");
      expect_read(page | 'h08, 32'h0004_0000, "CAUSE after ECC_ERROR");
      expect_write(page | 'h0C, 32'h0004_0000, "CAUSE_EN");
      run(2);
      checks++;
      if (vif.irq !== 1'b1) fail("irq_o low with ECC_ERROR enabled");
      expect_write(page | 'h08, 32'h0004_0000, "CAUSE");
      expect_read(page | 'h08, 0, "CAUSE after clearing bit 18");
      expect_write(page | 'h0C, 32'h0008_0000, "CAUSE_EN");
      expect_read(page | 'h0C, 32'h0008_0000, "CAUSE_EN bit 19");
      expect_write(page | 'h0C, 0, "CAUSE_EN");
      quiet = 0;
    endtask
  endclass

endpackage

module tb_sgi_regs;
  import sgi_pkg::*;
  import regs_tb_pkg::*;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  regs_if vif (.clk(clk));

  sgi_regs dut (
      .clk_i             (clk),
      .rst_ni            (vif.rst_n),
      .psel_i            (vif.psel),
      .penable_i         (vif.penable),
      .pwrite_i          (vif.pwrite),
      .paddr_i           (vif.paddr),
      .pwdata_i          (vif.pwdata),
      .pstrb_i           (vif.pstrb),
      .pprot_i           (3'b000),
      .prdata_o          (vif.prdata),
      .pready_o          (vif.pready),
      .pslverr_o         (vif.pslverr),
      .irq_o             (vif.irq),
      .glob_cfg_o        (vif.glob_cfg),
      .chan_cfg_o        (vif.chan_cfg),
      .budget_write_o    (vif.budget_write),
      .start_time_write_o(vif.start_time_write),
      .start_o           (vif.start),
      .abort_o           (vif.host_abort),
      .timer_i           (vif.timer),
      .admitted_i        (vif.admitted),
      .chan_state_i      (vif.chan_state),
      .in_verify_i       (vif.in_verify),
      .start_time_i      (vif.start_time),
      .missed_count_i    (vif.missed_count),
      .timed_clear_i     (vif.timed_clear),
      .dispatch_i        (vif.dispatch),
      .sched_end_i       (vif.sched_end),
      .sched_cause_i     (vif.sched_cause),
      .chan_end_i        (vif.chan_end),
      .cause_set_i       (vif.cause_set),
      .result_i          (vif.result),
      .log_status_i      (vif.log_status),
      .log_wptr_i        (vif.log_wptr),
      .log_error_i       (vif.log_error),
      .ecc_event_i         (vif.ecc_event),
      .ecc_inject_applied_i(vif.ecc_inject_applied),
      .ecc_corrected_i     (vif.ecc_corrected)
  );

  // Deposit counter values into the design's flops, between two cycles without ECC events
  task automatic set_ecc_counts(regs_bench bench, bit [31:0] corrected, bit [31:0] uncorrectable);
    dut.ecc_corr_count_q        = corrected;
    dut.ecc_err_count_q         = uncorrectable;
    bench.model.ecc_corr_count = corrected;
    bench.model.ecc_err_count  = uncorrectable;
  endtask

  initial begin
    regs_bench bench;
    string     required[$];
    bit        missing;

    bench = new(vif);
    bench.ecc_focus = $test$plusargs("ECC");
    $display("[%0t] register file test, %0d channels%s", $time, NUM_CHANNELS,
             bench.ecc_focus ? ", ring ECC traffic" : "");
    vif.psel    = 0;
    vif.penable = 0;
    vif.rst_n   = 0;
    bench.apply_side();
    repeat (3) @(posedge clk);
    #1 vif.rst_n = 1;
    bench.poll_registers();
    bench.crc_registers();
    bench.self_test_registers();
    bench.prpg_registers();
    bench.ecc_registers();
    bench.ecc_causes();
    bench.quiet = 1;
    bench.run(2);
    set_ecc_counts(bench, 32'hFFFF_FFFE, 32'hFFFF_FFFF - 32'(NUM_BANKS - 1));
    bench.ecc_saturation();

    // Random traffic with quiet and busy channel sides
    for (int phase = 0; phase < 8; phase++) begin
      bench.event_permille = (phase % 2 == 0) ? 5 : 60;
      $display("[%0t] phase %0d, channel events %0d per mille", $time, phase, bench.event_permille);
      bench.run(6000);
      bench.pulse_reset(phase % 2 == 0);
    end
    bench.run(2000);

    required = '{
        "read_done",
        "write_done",
        "read_refused",
        "write_refused",
        "refused_strobe",
        "budget_refused",
        "budget_written",
        "start_done",
        "start_refused",
        "setup_refused_busy",
        "start_level_refused",
        "timer_hi_read",
        "start_with_abort",
        "abort",
        "irq_high",
        "transfer_across_reset",
        "cause_set_meets_clear",
        "missed_count_cleared",
        "start_time_written",
        "status_read_in_wait",
        "status_read_entering_wait",
        "poll_timeout_written",
        "poll_register_read",
        "irq_from_poll_timeout",
        "status_read_in_verify",
        "status_read_entering_verify",
        "setup_refused_verify",
        "crc_setup_refused",
        "crc_setup_written",
        "crc_en_written",
        "self_test_written",
        "self_test_refused",
        "crc_error_written",
        "crc_result_read",
        "prpg_lo_read",
        "prpg_hi_torn",
        "irq_from_crc_error",
        "ecc_corr_counted",
        "ecc_err_counted",
        "ecc_count_cleared",
        "ecc_count_write_meets_event",
        "ecc_event_read",
        "ecc_inject_refused",
        "ecc_inject_armed",
        "ecc_inject_cancelled",
        "ecc_inject_applied",
        "ecc_inject_write_meets_applied",
        "ecc_inject_applied_after_write",
        "ecc_corrected_posted",
        "ecc_corrected_dropped_at_entry"
    };
    if (NUM_BANKS > 1) required.push_back("ecc_events_several_banks");
    missing = 0;
    foreach (bench.hits[name]) $display("  %-24s %0d", name, bench.hits[name]);
    foreach (required[i]) begin
      if (!bench.hits.exists(required[i])) begin
        $error("case never reached: %s", required[i]);
        missing = 1;
      end
    end
    $display("%0d transfers, %0d checks, %0d errors", bench.transfers, bench.checks, bench.errors);
    if (bench.errors == 0 && !missing && bench.transfers > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (200000) @(posedge clk);
    $error("watchdog: test did not finish");
    $display("TEST FAILED");
    $finish;
  end

endmodule
