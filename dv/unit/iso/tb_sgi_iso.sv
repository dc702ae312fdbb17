// Isolation controller testbench

interface iso_if (
    input logic clk
);
  import sgi_pkg::*;

  logic               rst_n;
  logic        [23:0] hs_timeout;
  logic               self_test;
  logic               admit;
  logic               dispatch;
  logic               missed;
  logic               host_abort;
  logic               first_fill_done;
  logic               bus_error;
  logic               ecc_error;
  logic               interp_ready;
  logic               port_end;
  logic               port_abort;
  cause_e             port_abort_cause;
  logic               cap_timeout;
  logic               cap_idle;
  logic               rsp_idle;
  verdict_e           verdict;
  logic               log_pending;
  logic               log_truncated;
  logic               quiesce_req;
  logic               quiesce_ack;
  logic               isolate_req;
  logic               isolate_ack;
  chan_state_e        state;
  logic               isolated;
  logic               wrstn;
  logic               run;
  logic               run_start;
  logic               job_start;
  logic               job_exit;
  logic               drain_enter;
  job_end_t           job_end;
  cause_vec_t         cause_set;
endinterface

package iso_tb_pkg;
  import sgi_pkg::*;

  // Exits each abort cause must give
  localparam int unsigned EXIT_GOAL = 3;

  // ECC_ERROR exits each of PREP, ARMED and RUN must give, and ECC_ERROR inputs outranked
  localparam int unsigned ECC_GOAL = 2;

  // Inputs of one cycle as the model sees them
  typedef struct {
    bit          admit;
    bit          dispatch;
    bit          missed;
    bit          host_abort;
    bit          fill_done;
    bit          bus_error;
    bit          ecc_error;
    bit          interp_ready;
    bit          port_end;
    bit          port_abort;
    cause_e      port_cause;
    bit          cap_timeout;
    bit          cap_idle;
    bit          rsp_idle;
    verdict_e    verdict;
    bit          log_pending;
    bit          quiesce_ack;
    bit          isolate_ack;
    int unsigned timeout;
    bit          self_test;
  } iso_in_t;

  // Outputs of one cycle
  typedef struct {
    chan_state_e state;
    bit          quiesce_req;
    bit          isolate_req;
    bit          isolated;
    bit          wrstn;
    bit          run;
    bit          run_start;
    bit          job_start;
    bit          job_exit;
    bit          end_valid;
    outcome_e    outcome;
    verdict_e    verdict;
    cause_e      cause;
    bit          release_post;
  } iso_out_t;

  typedef enum int {
    PRM_NORMAL,
    PRM_NEVER,
    PRM_LATE,
    PRM_LOSE,
    PRM_STALE,
    PRM_SLOW_FALL,
    PRM_WILD
  } prm_mode_e;

  typedef enum int {
    ABORT_NONE,
    ABORT_HOST,
    ABORT_MISSED,
    ABORT_BUS,
    ABORT_ECC,
    ABORT_PORT,
    ABORT_CAPTURE,
    ABORT_MULTI
  } abort_kind_e;

  typedef enum int {
    WAIT_DRAIN,
    WAIT_RELEASE_ISOLATE,
    WAIT_RELEASE_QUIESCE
  } release_wait_e;

  // Cycle model of the channel lifecycle, written from the interface specification
  class iso_model;
    iso_out_t      out;
    bit            quiesce_acked;
    bit            isolate_acked;
    bit            releasing_isolate;
    longint        deadline;
    bit            posted;
    bit            drain_prev;
    outcome_e      outcome;
    cause_e        cause;

    // Events of the last step, for coverage
    bit            exited;
    chan_state_e   exit_state;
    int unsigned   exit_cause_count;
    bit            posted_now;
    release_wait_e posted_wait;
    bit            late_quiesce_ack;
    bit            late_isolate_ack;
    bit            held_quiesce;
    bit            held_isolate;

    function new();
      reset();
    endfunction

    function void reset();
      out.state         = CH_IDLE;
      out.quiesce_req   = 1'b0;
      out.isolate_req   = 1'b0;
      out.isolated      = 1'b0;
      out.wrstn         = 1'b0;
      out.run           = 1'b0;
      out.run_start     = 1'b0;
      out.job_start     = 1'b0;
      out.job_exit      = 1'b0;
      out.end_valid     = 1'b0;
      out.outcome       = OUT_NONE;
      out.verdict       = VERDICT_NONE;
      out.cause         = CAUSE_DONE;
      out.release_post  = 1'b0;
      quiesce_acked     = 1'b0;
      isolate_acked     = 1'b0;
      releasing_isolate = 1'b0;
      deadline          = 0;
      posted            = 1'b0;
      drain_prev        = 1'b0;
      outcome           = OUT_NONE;
      cause             = CAUSE_DONE;
      exited            = 1'b0;
      posted_now        = 1'b0;
    endfunction

    // Advance one cycle: out holds this cycle's outputs, in this cycle's inputs
    function void step(iso_in_t in, longint now);
      iso_out_t        n;
      bit              quiesce_seen;
      bit              isolate_seen;
      bit              live;
      bit       [31:0] causes;
      bit              aborting;
      bit              finish;
      bit              leave;
      bit              ready;

      n                = out;
      n.run_start      = 1'b0;
      n.job_start      = 1'b0;
      n.job_exit       = 1'b0;
      n.end_valid      = 1'b0;
      n.release_post   = 1'b0;
      exited           = 1'b0;
      posted_now       = 1'b0;
      late_quiesce_ack = 1'b0;
      late_isolate_ack = 1'b0;
      held_quiesce     = 1'b0;
      held_isolate     = 1'b0;

      quiesce_seen     = out.quiesce_req && in.quiesce_ack;
      isolate_seen     = out.isolate_req && in.isolate_ack;
      live             = out.state inside {CH_PREP, CH_ARMED, CH_RUN};

      // Abort causes of this cycle
      causes           = '0;
      if (live) begin
        if (in.host_abort) causes[CAUSE_HOST_ABORT] = 1'b1;
        if (in.missed && out.state != CH_RUN) causes[CAUSE_START_MISSED] = 1'b1;
        if (in.bus_error) causes[CAUSE_BUS_ERROR] = 1'b1;
        if (in.ecc_error) causes[CAUSE_ECC_ERROR] = 1'b1;
        if (in.port_abort) causes[in.port_cause] = 1'b1;
        if (in.cap_timeout) causes[CAUSE_CAPTURE_TIMEOUT] = 1'b1;
        if (out.state == CH_PREP && now >= deadline && !in.self_test) begin
          if (!quiesce_acked) begin
            causes[CAUSE_QUIESCE_TIMEOUT] = 1'b1;
          end else if (!isolate_acked) begin
            causes[CAUSE_ISOLATE_TIMEOUT] = 1'b1;
          end
        end
        if ((out.quiesce_req && quiesce_acked && !in.quiesce_ack)
            || (out.isolate_req && isolate_acked && !in.isolate_ack)) begin
          causes[CAUSE_ISOLATION_LOST] = 1'b1;
        end
      end
      aborting = (causes != '0);
      finish = (out.state == CH_RUN) && in.port_end && !aborting;
      leave = aborting || finish;

      // A DRAIN or RELEASE wait past its limit posts once. A self-test job waits only in DRAIN.
      if ((out.state == CH_DRAIN || (out.state == CH_RELEASE && !in.self_test))
          && now >= deadline && !posted) begin
        n.release_post = 1'b1;
        posted         = 1'b1;
        posted_now     = 1'b1;
        if (out.state == CH_DRAIN) begin
          posted_wait = WAIT_DRAIN;
        end else if (releasing_isolate) begin
          posted_wait = WAIT_RELEASE_ISOLATE;
        end else begin
          posted_wait = WAIT_RELEASE_QUIESCE;
        end
      end

      case (out.state)
        CH_IDLE: begin
          if (in.admit) begin
            n.state       = CH_PREP;
            n.job_start   = 1'b1;
            n.quiesce_req = !in.self_test && !in.quiesce_ack;
            held_quiesce  = !in.self_test && in.quiesce_ack;
            deadline      = now + 1 + longint'(in.timeout);
          end
        end
        CH_PREP: begin
          if (!leave) begin
            if (!in.self_test && !out.quiesce_req && !in.quiesce_ack) begin
              n.quiesce_req = 1'b1;
            end
            if ((quiesce_acked || quiesce_seen) && !out.isolate_req) begin
              if (in.isolate_ack) begin
                held_isolate = 1'b1;
              end else begin
                n.isolate_req = 1'b1;
              end
            end
            if (quiesce_seen && !quiesce_acked) begin
              deadline = now + 1 + longint'(in.timeout);
            end
            if ((out.isolated || in.self_test) && in.fill_done && in.interp_ready) begin
              n.state = CH_ARMED;
            end
          end
        end
        CH_ARMED: begin
          if (!leave && in.dispatch) begin
            n.state     = CH_RUN;
            n.run_start = 1'b1;
          end
        end
        CH_DRAIN: begin
          if (quiesce_seen && !quiesce_acked) late_quiesce_ack = 1'b1;
          if (isolate_seen && !isolate_acked) late_isolate_ack = 1'b1;
          ready = in.cap_idle && in.rsp_idle && !in.log_pending;
          if (ready && drain_prev) begin
            n.state           = CH_RELEASE;
            releasing_isolate = !in.self_test;
            deadline          = now + 1 + longint'(in.timeout);
            posted            = 1'b0;
            if (out.isolate_req && (isolate_acked || isolate_seen)) begin
              n.isolate_req = 1'b0;
            end
          end
          drain_prev = ready;
        end
        CH_RELEASE: begin
          if (releasing_isolate) begin
            if (out.isolate_req && (isolate_acked || isolate_seen)) begin
              n.isolate_req = 1'b0;
            end
            if (!out.isolate_req && (!isolate_acked || !in.isolate_ack)) begin
              releasing_isolate = 1'b0;
              deadline          = now + 1 + longint'(in.timeout);
              posted            = 1'b0;
              if (out.quiesce_req && (quiesce_acked || quiesce_seen)) begin
                n.quiesce_req = 1'b0;
              end
            end
          end else begin
            if (out.quiesce_req && (quiesce_acked || quiesce_seen)) begin
              n.quiesce_req = 1'b0;
            end
            if (!out.quiesce_req && (!quiesce_acked || !in.quiesce_ack)) begin
              n.state     = CH_IDLE;
              n.end_valid = 1'b1;
              n.outcome   = outcome;
              n.cause     = cause;
              n.verdict   = (outcome == OUT_DONE) ? in.verdict : VERDICT_NONE;
            end
          end
        end
        default: ;
      endcase

      // Every exit goes to DRAIN with its outcome
      if (leave) begin
        n.state          = CH_DRAIN;
        n.job_exit       = 1'b1;
        deadline         = now + 1 + longint'(in.timeout);
        posted           = 1'b0;
        drain_prev       = 1'b0;
        exited           = 1'b1;
        exit_state       = out.state;
        exit_cause_count = $countones(causes);
        if (aborting) begin
          for (int i = NUM_CAUSES - 1; i >= 1; i--) begin
            if (causes[i]) cause = cause_e'(i);
          end
          outcome = (cause == CAUSE_START_MISSED) ? OUT_MISSED : OUT_ABORTED;
        end else begin
          cause   = CAUSE_DONE;
          outcome = OUT_DONE;
        end
      end

      n.isolated = out.isolate_req && in.isolate_ack;
      n.wrstn    = out.isolate_req && in.isolate_ack && live && !leave;
      n.run      = (n.state == CH_RUN);

      // Acknowledges seen high count for the rest of the job
      if (out.state == CH_IDLE && in.admit) begin
        quiesce_acked = 1'b0;
        isolate_acked = 1'b0;
      end else begin
        quiesce_acked |= quiesce_seen;
        isolate_acked |= isolate_seen;
      end
      out = n;
    endfunction
  endclass

  // Behaviour of one PRM handshake partner, registered
  class prm_agent;
    string       name;
    bit          ack;
    prm_mode_e   mode;
    int unsigned rise;
    int unsigned fall;
    int unsigned lose_after;
    int unsigned hold;
    int unsigned wake;
    int unsigned count;
    int unsigned high_count;
    bit          lost_once;

    function new(string name);
      this.name = name;
      ack       = 1'b0;
      mode      = PRM_NORMAL;
      rise      = 1;
      fall      = 1;
    endfunction

    function void begin_job(prm_mode_e mode, int unsigned rise, int unsigned fall,
                            int unsigned lose_after, int unsigned hold, int unsigned wake);
      this.mode       = mode;
      this.rise       = rise;
      this.fall       = fall;
      this.lose_after = lose_after;
      this.hold       = hold;
      this.wake       = wake;
      count           = 0;
      high_count      = 0;
      lost_once       = 1'b0;
      if (mode == PRM_STALE) begin
        ack = 1'b1;
      end
    endfunction

    // Keep the acknowledge high for a while, as after a reset of the block alone
    function void hold_after_reset(int unsigned cycles);
      if (ack) begin
        mode = PRM_STALE;
        hold = cycles;
      end
    endfunction

    // Next acknowledge from the request seen this cycle
    function void tick(bit req, int unsigned release_cycles);
      if (mode == PRM_WILD) begin
        if ($urandom_range(2) == 0) ack = !ack;
        return;
      end
      if (mode == PRM_STALE) begin
        if (hold > 0) begin
          hold--;
          return;
        end
        ack  = 1'b0;
        mode = PRM_NORMAL;
        return;
      end
      if (mode == PRM_NEVER && release_cycles < wake) begin
        return;
      end
      if (mode == PRM_LOSE && req && ack) begin
        high_count++;
        if (high_count >= lose_after && !lost_once) begin
          ack       = 1'b0;
          lost_once = 1'b1;
          return;
        end
      end
      if (mode == PRM_LOSE && lost_once && req) begin
        return;
      end
      if (req && !ack) begin
        count++;
        if (count >= rise) begin
          ack   = 1'b1;
          count = 0;
        end
      end else if (!req && ack) begin
        count++;
        if (count >= fall) begin
          ack   = 1'b0;
          count = 0;
        end
      end else begin
        count = 0;
      end
    endfunction
  endclass

  // One job's stimulus
  class job_plan;
    rand int unsigned admit_delay;
    rand int unsigned timeout;
    rand int unsigned fill_delay;
    rand int unsigned ready_delay;
    rand int unsigned dispatch_delay;
    rand int unsigned run_cycles;
    rand bit          fail;
    rand bit          self_test;
    int unsigned      self_test_percent;
    rand prm_mode_e   quiesce_mode;
    rand prm_mode_e   isolate_mode;
    rand int unsigned quiesce_rise;
    rand int unsigned quiesce_fall;
    rand int unsigned isolate_rise;
    rand int unsigned isolate_fall;
    rand int unsigned lose_after;
    rand int unsigned stale_hold;
    rand int unsigned wake;
    rand abort_kind_e abort_kind;
    rand int unsigned abort_state;
    rand int unsigned abort_delay;
    rand int unsigned port_cause;
    rand int unsigned cap_busy;
    rand int unsigned rsp_busy;
    rand int unsigned log_busy;
    rand bit          drain_glitch;
    rand bit          reset_inside;
    rand int unsigned reset_at;
    rand bit          timeout_change;

    constraint c_delays {
      admit_delay inside {[0 : 6]};
      fill_delay inside {[0 : 30]};
      ready_delay inside {[0 : 30]};
      dispatch_delay dist {
        0 := 3,
        [1 : 12] :/ 2
      };
      run_cycles inside {[1 : 40]};
      timeout dist {
        [  0 :   1] :/ 1,
        [  2 :   7] :/ 2,
        [  8 :  40] :/ 10,
        [100 : 200] :/ 3
      };
    }
    constraint c_self_test {
      self_test dist {
        1'b1 := self_test_percent,
        1'b0 := 100 - self_test_percent
      };
    }
    constraint c_prm {
      quiesce_mode != PRM_WILD;
      isolate_mode != PRM_WILD;
      quiesce_mode dist {
        PRM_NORMAL := 12,
        PRM_NEVER := 1,
        PRM_LATE := 1,
        PRM_LOSE := 1,
        PRM_STALE := 2,
        PRM_SLOW_FALL := 1
      };
      isolate_mode dist {
        PRM_NORMAL := 12,
        PRM_NEVER := 1,
        PRM_LATE := 1,
        PRM_LOSE := 1,
        PRM_STALE := 2,
        PRM_SLOW_FALL := 1
      };
      quiesce_rise inside {[1 : 6]};
      quiesce_fall inside {[1 : 6]};
      isolate_rise inside {[1 : 6]};
      isolate_fall inside {[1 : 6]};
      lose_after inside {[1 : 40]};
      stale_hold inside {[1 : 50]};
      wake inside {[0 : 60]};
    }
    constraint c_abort {
      abort_kind dist {
        ABORT_NONE := 8,
        ABORT_HOST := 2,
        ABORT_MISSED := 2,
        ABORT_BUS := 2,
        ABORT_ECC := 2,
        ABORT_PORT := 4,
        ABORT_CAPTURE := 2,
        ABORT_MULTI := 2
      };
      abort_state inside {[0 : 5]};

      // The port engine raises its causes in RUN, so most port aborts go there
      (abort_kind == ABORT_PORT) -> abort_state dist {2 := 5, [0 : 1] :/ 2, [3 : 5] :/ 3};
      abort_delay dist {
        0 := 2,
        [1 : 10] :/ 3,
        [11 : 40] :/ 1
      };
      port_cause inside {[0 : 4]};
    }
    constraint c_drain {
      cap_busy dist {
        0 := 4,
        [1 : 10] :/ 4,
        [11 : 80] :/ 1
      };
      rsp_busy dist {
        0 := 4,
        [1 : 10] :/ 4,
        [11 : 80] :/ 1
      };
      log_busy dist {
        0 := 4,
        [1 : 10] :/ 4,
        [11 : 80] :/ 1
      };
    }
    constraint c_reset {
      reset_inside dist {
        1'b0 := 9,
        1'b1 := 1
      };
      reset_at inside {[1 : 150]};
      timeout_change dist {
        1'b0 := 9,
        1'b1 := 1
      };
    }
  endclass

  // Drives the controller's neighbours and checks it every cycle
  class iso_env;
    virtual iso_if vif;
    iso_model      model;
    prm_agent      quiesce;
    prm_agent      isolate;
    job_plan       plan;
    longint        now;
    int unsigned   errors;

    // Job progress
    bit            job_active;
    int unsigned   idle_cycles;
    int unsigned   job_cycles;
    int unsigned   state_cycles;
    int unsigned   release_cycles;
    chan_state_e   last_state;
    bit            injected;
    int unsigned   glitch_cycle;

    // Protocol checker state
    bit            quiesce_req_prev;
    bit            quiesce_ack_prev;
    bit            isolate_req_prev;
    bit            isolate_ack_prev;
    bit            quiesce_high_seen;
    bit            isolate_high_seen;
    bit            abort_input_prev;
    bit            in_reset_prev;
    bit            release_prev;

    // Coverage
    int unsigned   jobs;
    int unsigned   resets;
    int unsigned   resets_ack_high;
    int unsigned   exit_by_cause          [NUM_CAUSES];
    int unsigned   exit_by_state          [         8];
    int unsigned   injected_by_state      [         8];
    int unsigned   posted_by_wait         [         3];
    int unsigned   multi_cause;
    int unsigned   poll_timeout_outranked;
    int unsigned   poll_timeout_in_run;
    int unsigned   ecc_exit_by_state      [         8];
    int unsigned   ecc_outranked;
    bit            ecc_focus;
    int unsigned   job_target;
    int unsigned   planned_jobs;
    int unsigned   cycle_limit;
    string         unmet_goals            [$];
    int unsigned   abort_at_end;
    int unsigned   done_pass;
    int unsigned   done_fail;
    int unsigned   quiesce_held_back;
    int unsigned   isolate_held_back;
    int unsigned   late_quiesce;
    int unsigned   late_isolate;
    int unsigned   cycles_checked;

    // Coverage of self-test jobs
    int unsigned   st_jobs;
    int unsigned   st_exit_by_cause       [NUM_CAUSES];
    int unsigned   st_exit_by_state       [         8];
    int unsigned   st_injected_by_state   [         8];
    int unsigned   st_done_pass;
    int unsigned   st_done_fail;
    int unsigned   st_drain_timeout;
    int unsigned   st_prep_past_timeout;
    int unsigned   st_ack_changes;
    int unsigned   st_ack_fell_live;
    int unsigned   st_ack_high_release;
    bit            cov_quiesce_ack;
    bit            self_test_focus;
    bit            cov_isolate_ack;

    function new(virtual iso_if vif);
      this.vif = vif;
      model    = new();
      quiesce  = new("quiesce");
      isolate  = new("isolate");
      plan     = new();
      errors   = 0;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) begin
        $error("cycle %0d: %s", now, text);
      end
    endfunction

    function iso_in_t sample_inputs();
      iso_in_t in;
      in.admit        = vif.admit;
      in.dispatch     = vif.dispatch;
      in.missed       = vif.missed;
      in.host_abort   = vif.host_abort;
      in.fill_done    = vif.first_fill_done;
      in.bus_error    = vif.bus_error;
      in.ecc_error    = vif.ecc_error;
      in.interp_ready = vif.interp_ready;
      in.port_end     = vif.port_end;
      in.port_abort   = vif.port_abort;
      in.port_cause   = vif.port_abort_cause;
      in.cap_timeout  = vif.cap_timeout;
      in.cap_idle     = vif.cap_idle;
      in.rsp_idle     = vif.rsp_idle;
      in.verdict      = vif.verdict;
      in.log_pending  = vif.log_pending;
      in.quiesce_ack  = vif.quiesce_ack;
      in.isolate_ack  = vif.isolate_ack;
      in.timeout      = vif.hs_timeout;
      in.self_test    = vif.self_test;
      return in;
    endfunction

    // Compare every output with the model
    function void compare();
      iso_out_t e;
      e = model.out;
      if (vif.state !== e.state)
        fail($sformatf("state %s, expected %s", vif.state.name(), e.state.name()));
      if (vif.quiesce_req !== e.quiesce_req)
        fail($sformatf("quiesce request %b, expected %b", vif.quiesce_req, e.quiesce_req));
      if (vif.isolate_req !== e.isolate_req)
        fail($sformatf("isolate request %b, expected %b", vif.isolate_req, e.isolate_req));
      // The strobe enable also falls in the cycle a lost acknowledge is seen
      if (vif.isolated !== (e.isolated && vif.isolate_req && vif.isolate_ack))
        fail($sformatf(
             "isolated %b, expected %b",
             vif.isolated,
             e.isolated && vif.isolate_req && vif.isolate_ack
             ));
      if (vif.wrstn !== e.wrstn) fail($sformatf("WRSTN %b, expected %b", vif.wrstn, e.wrstn));
      if (vif.run !== e.run) fail($sformatf("run %b, expected %b", vif.run, e.run));
      if (vif.run_start !== e.run_start)
        fail($sformatf("run start %b, expected %b", vif.run_start, e.run_start));
      if (vif.job_start !== e.job_start)
        fail($sformatf("job start %b, expected %b", vif.job_start, e.job_start));
      if (vif.job_exit !== e.job_exit)
        fail($sformatf("job exit %b, expected %b", vif.job_exit, e.job_exit));
      if (vif.drain_enter !== e.job_exit)
        fail($sformatf("drain enter %b, expected %b", vif.drain_enter, e.job_exit));
      if (vif.job_end.valid !== e.end_valid)
        fail($sformatf("job end %b, expected %b", vif.job_end.valid, e.end_valid));
      if (e.end_valid && vif.job_end.valid === 1'b1) begin
        if (vif.job_end.outcome !== e.outcome || vif.job_end.cause !== e.cause
            || vif.job_end.verdict !== e.verdict) begin
          fail($sformatf(
               "job end %s %s %s, expected %s %s %s",
               vif.job_end.outcome.name(),
               vif.job_end.cause.name(),
               vif.job_end.verdict.name(),
               e.outcome.name(),
               e.cause.name(),
               e.verdict.name()
               ));
        end
      end
      if (vif.cause_set !== (e.release_post ? (cause_vec_t'(1) << CAUSE_RELEASE_TIMEOUT) : '0)) begin
        fail($sformatf("cause set %h, expected release timeout %b", vif.cause_set, e.release_post));
      end
    endfunction

    // Check the handshake rules and the abort latency from the pins alone
    function void check_protocol(bit in_reset);
      bit live;
      live = vif.state inside {CH_PREP, CH_ARMED, CH_RUN};
      if (in_reset) begin
        if (vif.quiesce_req !== 1'b0 || vif.isolate_req !== 1'b0 || vif.wrstn !== 1'b0) begin
          fail("request or WRSTN high in reset");
        end
      end else if (!in_reset_prev) begin
        // A request rises only after a cycle with its acknowledge low
        if (vif.quiesce_req && !quiesce_req_prev && quiesce_ack_prev)
          fail("quiesce request rose over a high acknowledge");
        if (vif.isolate_req && !isolate_req_prev && isolate_ack_prev)
          fail("isolate request rose over a high acknowledge");

        // A request falls only after its acknowledge was seen high, and only in RELEASE
        if (!vif.quiesce_req && quiesce_req_prev) begin
          if (!quiesce_high_seen) fail("quiesce request dropped before its acknowledge");
          if (vif.state != CH_RELEASE) fail("quiesce request dropped outside RELEASE");
        end
        if (!vif.isolate_req && isolate_req_prev) begin
          if (!isolate_high_seen) fail("isolate request dropped before its acknowledge");
          if (vif.state != CH_RELEASE) fail("isolate request dropped outside RELEASE");
        end

        // Isolation follows a cycle with request and acknowledge high
        if (vif.isolated && !(isolate_req_prev && isolate_ack_prev))
          fail("isolated without an acknowledged request");

        // An abort input in a live state resets the wrapper in the next cycle
        if (abort_input_prev && (vif.wrstn !== 1'b0 || vif.state != CH_DRAIN || vif.run !== 1'b0)) begin
          fail("abort latency: WRSTN, run or DRAIN late");
        end
      end
      if (vif.wrstn && !(model.out.isolated && live)) fail("WRSTN released without isolation");
      if (vif.isolate_req && !vif.quiesce_req) fail("isolate request without quiesce request");

      // A self-test job keeps the PRM and the wrapper out of it and releases in one cycle
      if (!in_reset && vif.self_test && vif.state != CH_IDLE) begin
        if (vif.quiesce_req || vif.isolate_req) fail("PRM request in a self-test job");
        if (vif.wrstn || vif.isolated) fail("WRSTN released or isolated in a self-test job");
        if (vif.state == CH_RELEASE && release_prev) fail("self-test RELEASE longer than one cycle");
      end
      if (vif.state == CH_IDLE && (vif.quiesce_req || vif.isolate_req))
        fail("request high in IDLE");

      // Track what the checker needs next cycle
      if (vif.quiesce_req && !quiesce_req_prev) quiesce_high_seen = 1'b0;
      if (vif.isolate_req && !isolate_req_prev) isolate_high_seen = 1'b0;
      if (vif.quiesce_req && vif.quiesce_ack) quiesce_high_seen = 1'b1;
      if (vif.isolate_req && vif.isolate_ack) isolate_high_seen = 1'b1;
      quiesce_req_prev = vif.quiesce_req;
      quiesce_ack_prev = vif.quiesce_ack;
      isolate_req_prev = vif.isolate_req;
      isolate_ack_prev = vif.isolate_ack;
      abort_input_prev = !in_reset && live
                         && (vif.host_abort || vif.bus_error || vif.ecc_error || vif.port_abort
                             || vif.cap_timeout
                             || (vif.missed && vif.state != CH_RUN));
      in_reset_prev = in_reset;
      release_prev  = !in_reset && (vif.state == CH_RELEASE);
    endfunction

    function void note_coverage(iso_in_t in, chan_state_e prior);
      if (in.self_test) note_self_test(in, prior);
      cov_quiesce_ack = in.quiesce_ack;
      cov_isolate_ack = in.isolate_ack;
      if (model.exited) begin
        exit_by_cause[int'(model.cause)]++;
        exit_by_state[int'(model.exit_state)]++;
        if (model.exit_cause_count > 1) multi_cause++;
        if (in.port_abort && in.port_cause == CAUSE_POLL_TIMEOUT && model.cause < CAUSE_POLL_TIMEOUT)
          poll_timeout_outranked++;
        if (model.exit_state == CH_RUN && model.cause == CAUSE_POLL_TIMEOUT) poll_timeout_in_run++;
        if (model.cause == CAUSE_ECC_ERROR) ecc_exit_by_state[int'(model.exit_state)]++;
        if (in.ecc_error && model.cause < CAUSE_ECC_ERROR) ecc_outranked++;
        if (model.exit_state == CH_RUN && in.port_end && model.outcome != OUT_DONE) abort_at_end++;
      end
      if (model.posted_now) posted_by_wait[model.posted_wait]++;
      if (model.held_quiesce) quiesce_held_back++;
      if (model.held_isolate) isolate_held_back++;
      if (model.late_quiesce_ack) late_quiesce++;
      if (model.late_isolate_ack) late_isolate++;
      if (model.out.end_valid && model.out.outcome == OUT_DONE) begin
        if (model.out.verdict == VERDICT_FAIL) done_fail++;
        else done_pass++;
      end
    endfunction

    // Self-test jobs: exits, acknowledges that would have mattered, and waits that cannot time out
    function void note_self_test(iso_in_t in, chan_state_e prior);
      bit live;
      live = prior inside {CH_PREP, CH_ARMED, CH_RUN};
      if (model.exited) begin
        st_exit_by_cause[int'(model.cause)]++;
        st_exit_by_state[int'(model.exit_state)]++;
      end
      if (model.out.end_valid) begin
        st_jobs++;
        if (model.out.outcome == OUT_DONE) begin
          if (model.out.verdict == VERDICT_FAIL) st_done_fail++;
          else st_done_pass++;
        end
      end
      if (model.posted_now && model.posted_wait == WAIT_DRAIN) st_drain_timeout++;

      // PREP outlived the quiesce wait of a normal job and still armed
      if (prior == CH_PREP && model.out.state == CH_ARMED && now >= model.deadline)
        st_prep_past_timeout++;
      if (prior != CH_IDLE && (in.quiesce_ack != cov_quiesce_ack || in.isolate_ack != cov_isolate_ack))
        st_ack_changes++;
      if (live && ((cov_quiesce_ack && !in.quiesce_ack) || (cov_isolate_ack && !in.isolate_ack)))
        st_ack_fell_live++;
      if (prior == CH_RELEASE && (in.quiesce_ack || in.isolate_ack)) st_ack_high_release++;
    endfunction

    // Idle values of every input
    function void drive_defaults();
      vif.admit            = 1'b0;
      vif.dispatch         = 1'b0;
      vif.missed           = 1'b0;
      vif.host_abort       = 1'b0;
      vif.bus_error        = 1'b0;
      vif.ecc_error        = 1'b0;
      vif.port_end         = 1'b0;
      vif.port_abort       = 1'b0;
      vif.port_abort_cause = CAUSE_ILLEGAL_INSTR;
      vif.cap_timeout      = 1'b0;
      vif.first_fill_done  = 1'b0;
      vif.interp_ready     = 1'b0;
      vif.cap_idle         = 1'b1;
      vif.rsp_idle         = 1'b1;
      vif.log_pending      = 1'b0;
      vif.log_truncated    = 1'b0;
    endfunction

    function cause_e port_cause_of(int unsigned pick);
      case (pick)
        0: return CAUSE_ILLEGAL_INSTR;
        1: return CAUSE_LENGTH_ERROR;
        2: return CAUSE_UNDERRUN;
        3: return CAUSE_POLL_TIMEOUT;
        default: return CAUSE_CRC_ERROR;
      endcase
    endfunction

    // Raise the planned abort causes for one cycle
    function void inject(chan_state_e st);
      abort_kind_e kind;
      kind = plan.abort_kind;
      if (kind == ABORT_MISSED && !(st inside {CH_PREP, CH_ARMED})) kind = ABORT_HOST;
      injected_by_state[st]++;
      if (plan.self_test) st_injected_by_state[st]++;
      case (kind)
        ABORT_HOST:    vif.host_abort = 1'b1;
        ABORT_MISSED:  vif.missed = 1'b1;
        ABORT_BUS:     vif.bus_error = 1'b1;
        ABORT_ECC:     vif.ecc_error = 1'b1;
        ABORT_PORT: begin
          vif.port_abort       = 1'b1;
          vif.port_abort_cause = port_cause_of(plan.port_cause);
        end
        ABORT_CAPTURE: vif.cap_timeout = 1'b1;
        ABORT_MULTI: begin
          vif.bus_error        = 1'($urandom_range(1));
          vif.ecc_error        = 1'($urandom_range(1));
          vif.cap_timeout      = !plan.self_test && ($urandom_range(1) == 1);
          vif.port_abort       = 1'b1;
          vif.port_abort_cause = port_cause_of($urandom_range(4));
          vif.host_abort       = ($urandom_range(3) == 0);
          vif.missed           = (st inside {CH_PREP, CH_ARMED}) && ($urandom_range(1) == 1);
        end
        default:       ;
      endcase
    endfunction

    // Aim the job at the first abort goal still unmet and keep it from leaving early
    function void aim_at_goal();
      cause_e cause;
      bit     aimed;
      aimed = 1'b0;

      // Raise ECC_ERROR alone in the first state short of its exits
      for (int s = CH_PREP; s <= CH_RUN && !aimed; s++) begin
        if (ecc_exit_by_state[s] < ECC_GOAL) begin
          plan.abort_kind  = ABORT_ECC;
          plan.abort_state = s - 2;
          aimed            = 1'b1;
        end
      end

      // Raise it beside lower codes to be outranked
      if (!aimed && ecc_outranked < ECC_GOAL) begin
        plan.abort_kind  = ABORT_MULTI;
        plan.abort_state = $urandom_range(2);
        aimed            = 1'b1;
      end

      // End a RUN with a port engine cause short of its exits
      for (int pick = 0; pick <= 4 && !aimed; pick++) begin
        cause = port_cause_of(pick);
        if (exit_by_cause[cause] < EXIT_GOAL) begin
          plan.abort_kind  = ABORT_PORT;
          plan.port_cause  = pick;
          plan.abort_state = 2;
          aimed            = 1'b1;
        end
      end
      if (!aimed) return;

      // Reach the state with a partner that answers in time, and abort before it is left
      plan.quiesce_mode   = PRM_NORMAL;
      plan.isolate_mode   = PRM_NORMAL;
      plan.reset_inside   = 1'b0;
      plan.timeout_change = 1'b0;
      if (plan.timeout < 8) plan.timeout = 8 + $urandom_range(32);
      case (plan.abort_state)
        0: plan.abort_delay = $urandom_range(plan.fill_delay > plan.ready_delay ?
                                             plan.fill_delay : plan.ready_delay);
        1: plan.abort_delay = $urandom_range(plan.dispatch_delay);
        default: plan.abort_delay = $urandom_range(plan.run_cycles);
      endcase
    endfunction

    function void start_job();
      if (plan.randomize() == 0) fail("plan randomize failed");

      // Weight uncorrectable lines up, alone and beside other causes, for the ECC test
      if (ecc_focus && $urandom_range(2) == 0) begin
        plan.abort_kind  = $urandom_range(2) == 0 ? ABORT_MULTI : ABORT_ECC;
        plan.abort_state = $urandom_range(2);
      end

      // Run on past the planned jobs while a goal is unmet, for at most a quarter more cycles
      if (planned_jobs != 0 && jobs >= job_target) begin
        find_unmet_goals();
        if (unmet_goals.size() != 0 && job_target == planned_jobs) begin
          cycle_limit = cycles_checked + cycles_checked / 4;
          foreach (unmet_goals[i]) $display("iso: after %0d jobs, %s", jobs, unmet_goals[i]);
          $display("iso: running on from cycle %0d up to cycle %0d", cycles_checked, cycle_limit);
        end
        if (unmet_goals.size() != 0 && cycles_checked < cycle_limit) begin
          job_target = jobs + 1;
          aim_at_goal();
        end else if (unmet_goals.size() != 0) begin
          $display("iso: cycle limit reached with a goal unmet");
        end
      end
      if (plan.quiesce_mode == PRM_LATE) plan.quiesce_rise = plan.timeout + 1 + $urandom_range(8);
      if (plan.isolate_mode == PRM_LATE) plan.isolate_rise = plan.timeout + 1 + $urandom_range(8);
      if (plan.quiesce_mode == PRM_SLOW_FALL)
        plan.quiesce_fall = plan.timeout + 1 + $urandom_range(8);
      if (plan.isolate_mode == PRM_SLOW_FALL)
        plan.isolate_fall = plan.timeout + 1 + $urandom_range(8);
      if (plan.abort_state == 2 && $urandom_range(3) == 0) plan.abort_delay = plan.run_cycles;

      // In a self-test job the acknowledges mostly toggle at random, and the capture
      // sequencer raises no timeout
      if (plan.self_test) begin
        if ($urandom_range(2) != 0) plan.quiesce_mode = PRM_WILD;
        if ($urandom_range(2) != 0) plan.isolate_mode = PRM_WILD;
        if (plan.abort_kind == ABORT_CAPTURE) plan.abort_kind = ABORT_HOST;
      end

      // Let an acknowledge left toggling by a self-test job settle before a normal job
      if (quiesce.mode == PRM_WILD) quiesce.mode = PRM_NORMAL;
      if (isolate.mode == PRM_WILD) isolate.mode = PRM_NORMAL;
      job_active     = 1'b0;
      idle_cycles    = 0;
      job_cycles     = 0;
      injected       = 1'b0;
      release_cycles = 0;
      glitch_cycle   = $urandom_range(1, 12);
      vif.verdict    = plan.fail ? VERDICT_FAIL : VERDICT_PASS;
      vif.self_test  = plan.self_test;
      if (plan.timeout_change == 1'b0) vif.hs_timeout = 24'(plan.timeout);
    endfunction

    // Inputs for the cycle that has just begun
    function void drive();
      chan_state_e st;
      bit          live;
      st = vif.state;
      if (st != last_state) state_cycles = 0;
      else state_cycles++;
      last_state = st;
      if (st == CH_RELEASE) release_cycles++;
      live = st inside {CH_PREP, CH_ARMED, CH_RUN};
      drive_defaults();

      // Move the timeout now and then in mid-job; a running wait keeps its count
      if (plan.timeout_change && job_cycles == plan.reset_at / 2)
        vif.hs_timeout = 24'(plan.timeout);

      case (st)
        CH_IDLE: begin
          if (job_active) begin
            start_job();
          end
          if (idle_cycles == plan.admit_delay) begin
            vif.admit  = 1'b1;
            job_active = 1'b1;
            quiesce.begin_job(plan.quiesce_mode, plan.quiesce_rise, plan.quiesce_fall,
                              plan.lose_after, plan.stale_hold, plan.timeout + plan.wake);
            isolate.begin_job(plan.isolate_mode, plan.isolate_rise, plan.isolate_fall,
                              plan.lose_after, plan.stale_hold, plan.timeout + plan.wake);
            vif.quiesce_ack = quiesce.ack;
            vif.isolate_ack = isolate.ack;
          end else if (plan.abort_state == 5 && idle_cycles == plan.abort_delay
                       && idle_cycles < plan.admit_delay && plan.abort_kind != ABORT_NONE) begin
            inject(st);
          end
          idle_cycles++;
        end
        CH_PREP: begin
          vif.first_fill_done = (state_cycles >= plan.fill_delay);
          vif.interp_ready    = (state_cycles >= plan.ready_delay);
        end
        CH_ARMED: begin
          vif.first_fill_done = 1'b1;
          vif.interp_ready    = 1'b1;
          vif.dispatch        = (state_cycles == plan.dispatch_delay);
        end
        CH_RUN: begin
          vif.first_fill_done = 1'b1;
          vif.interp_ready    = 1'b1;
          vif.port_end        = (state_cycles == plan.run_cycles);
        end
        CH_DRAIN: begin
          vif.cap_idle    = (state_cycles >= plan.cap_busy);
          vif.rsp_idle    = (state_cycles >= plan.rsp_busy);
          vif.log_pending = (state_cycles < plan.log_busy);
          if (plan.drain_glitch && state_cycles == glitch_cycle) begin
            vif.rsp_idle = 1'b0;
          end
        end
        default: ;
      endcase

      // Planned aborts in PREP, ARMED, RUN, DRAIN and RELEASE
      if (!injected && plan.abort_kind != ABORT_NONE && st != CH_IDLE
          && plan.abort_state == int'(st) - 2 && state_cycles == plan.abort_delay) begin
        inject(st);
        injected = 1'b1;
      end
      if (live || st inside {CH_DRAIN, CH_RELEASE}) job_cycles++;
    endfunction

    // Reset the block alone; the PRM keeps its acknowledges
    task automatic pulse_reset();
      repeat ($urandom_range(1, 3)) #1;
      vif.rst_n = 1'b0;
      drive_defaults();
      model.reset();
      resets++;
      if (quiesce.ack || isolate.ack) resets_ack_high++;
      quiesce.hold_after_reset($urandom_range(0, 20));
      isolate.hold_after_reset($urandom_range(0, 20));
      repeat ($urandom_range(
          1, 3
      )) begin
        @(posedge vif.clk);
        cycles_checked++;
        check_protocol(1'b1);
      end
      repeat ($urandom_range(1, 3)) #1;
      vif.rst_n    = 1'b1;
      last_state   = CH_IDLE;
      state_cycles = 0;
      start_job();

      // Admit in the first cycle after reset now and then, while acknowledges may be high
      plan.admit_delay = $urandom_range(0, 2);
      drive();
    endtask

    task automatic run(int unsigned job_count);
      iso_in_t     in;
      bit          in_reset;
      chan_state_e prior;
      planned_jobs    = job_count;
      job_target      = job_count;
      vif.rst_n       = 1'b0;
      vif.quiesce_ack = 1'b0;
      vif.isolate_ack = 1'b0;
      vif.hs_timeout  = 24'd20;
      drive_defaults();
      start_job();
      last_state = CH_IDLE;
      repeat (3) @(posedge vif.clk);
      #1 vif.rst_n = 1'b1;
      while (jobs < job_target) begin
        @(posedge vif.clk);
        cycles_checked++;

        // Check and step the model on this edge's samples
        in_reset = (vif.rst_n !== 1'b1);
        in = sample_inputs();
        check_protocol(in_reset);
        if (in_reset) begin
          model.reset();
        end else begin
          compare();
          prior = model.out.state;
          model.step(in, now);
          note_coverage(in, prior);
        end
        if (model.out.end_valid) jobs++;

        // Partners answer what they saw on this edge
        quiesce.tick(vif.quiesce_req === 1'b1, release_cycles);
        isolate.tick(vif.isolate_req === 1'b1, release_cycles);
        now++;

        #1;
        vif.quiesce_ack = quiesce.ack;
        vif.isolate_ack = isolate.ack;
        if (vif.rst_n === 1'b1) begin
          drive();
          if (plan.reset_inside && job_active && job_cycles == plan.reset_at) begin
            if (vif.state != CH_IDLE) begin
              jobs++;
            end
            pulse_reset();
          end
        end
      end
    endtask

    function bit report();
      cause_e cause;
      $display("iso: %0d jobs, %0d cycles, %0d resets (%0d with an acknowledge high)", jobs,
               cycles_checked, resets, resets_ack_high);
      for (int c = 1; c < NUM_CAUSES; c++) begin
        if (exit_by_cause[c] != 0) begin
          cause = cause_e'(c);
          $display("iso: exits by %s: %0d", cause.name(), exit_by_cause[c]);
        end
      end
      $display("iso: DONE pass %0d, fail %0d", done_pass, done_fail);
      $display("iso: exits from PREP %0d, ARMED %0d, RUN %0d", exit_by_state[CH_PREP],
               exit_by_state[CH_ARMED], exit_by_state[CH_RUN]);
      $display(
          "iso: aborts injected in IDLE %0d, PREP %0d, ARMED %0d, RUN %0d, DRAIN %0d, RELEASE %0d",
          injected_by_state[CH_IDLE], injected_by_state[CH_PREP], injected_by_state[CH_ARMED],
          injected_by_state[CH_RUN], injected_by_state[CH_DRAIN], injected_by_state[CH_RELEASE]);
      $display("iso: RELEASE_TIMEOUT in DRAIN %0d, isolate release %0d, quiesce release %0d",
               posted_by_wait[WAIT_DRAIN], posted_by_wait[WAIT_RELEASE_ISOLATE],
               posted_by_wait[WAIT_RELEASE_QUIESCE]);
      $display(
          "iso: several causes %0d, abort with END %0d, late acknowledges %0d/%0d, held back cycles %0d/%0d",
          multi_cause, abort_at_end, late_quiesce, late_isolate, quiesce_held_back,
          isolate_held_back);
      $display("iso: POLL_TIMEOUT exits from RUN %0d, outranked by a lower code %0d",
               poll_timeout_in_run, poll_timeout_outranked);
      $display("iso: ECC_ERROR exits from PREP %0d, ARMED %0d, RUN %0d, outranked by a lower code %0d",
               ecc_exit_by_state[CH_PREP], ecc_exit_by_state[CH_ARMED], ecc_exit_by_state[CH_RUN],
               ecc_outranked);
      $display("iso: self-test jobs %0d, DONE pass %0d, fail %0d, exits from PREP %0d, ARMED %0d, RUN %0d",
               st_jobs, st_done_pass, st_done_fail, st_exit_by_state[CH_PREP],
               st_exit_by_state[CH_ARMED], st_exit_by_state[CH_RUN]);
      for (int c = 1; c < NUM_CAUSES; c++) begin
        if (st_exit_by_cause[c] != 0) begin
          cause = cause_e'(c);
          $display("iso: self-test exits by %s: %0d", cause.name(), st_exit_by_cause[c]);
        end
      end
      $display(
          "iso: self-test aborts injected in IDLE %0d, PREP %0d, ARMED %0d, RUN %0d, DRAIN %0d, RELEASE %0d",
          st_injected_by_state[CH_IDLE], st_injected_by_state[CH_PREP],
          st_injected_by_state[CH_ARMED], st_injected_by_state[CH_RUN],
          st_injected_by_state[CH_DRAIN], st_injected_by_state[CH_RELEASE]);
      $display(
          "iso: self-test DRAIN timeouts %0d, armed after the quiesce wait %0d, acknowledge changes %0d, falls %0d, high in RELEASE %0d",
          st_drain_timeout, st_prep_past_timeout, st_ack_changes, st_ack_fell_live,
          st_ack_high_release);

      find_unmet_goals();
      foreach (unmet_goals[i]) $error("%s", unmet_goals[i]);
      return unmet_goals.size() == 0;
    endfunction

    // List the goals of the test that are still unmet
    function void find_unmet_goals();
      cause_e      cause;
      chan_state_e state;
      unmet_goals.delete();
      foreach (exit_by_cause[c]) begin
        if (c inside {CAUSE_HOST_ABORT, CAUSE_START_MISSED, CAUSE_BUS_ERROR, CAUSE_ILLEGAL_INSTR,
                      CAUSE_LENGTH_ERROR, CAUSE_CAPTURE_TIMEOUT, CAUSE_QUIESCE_TIMEOUT,
                      CAUSE_ISOLATE_TIMEOUT, CAUSE_ISOLATION_LOST, CAUSE_UNDERRUN,
                      CAUSE_POLL_TIMEOUT, CAUSE_CRC_ERROR, CAUSE_ECC_ERROR}
            && exit_by_cause[c] < EXIT_GOAL) begin
          cause = cause_e'(c);
          unmet_goals.push_back($sformatf("too few exits by %s", cause.name()));
        end
      end
      foreach (injected_by_state[s]) begin
        if (s inside {CH_IDLE, CH_PREP, CH_ARMED, CH_RUN, CH_DRAIN, CH_RELEASE}
            && injected_by_state[s] < 5) begin
          state = chan_state_e'(s);
          unmet_goals.push_back($sformatf("too few aborts injected in %s", state.name()));
        end
      end
      foreach (posted_by_wait[w]) begin
        if (posted_by_wait[w] < 3) begin
          unmet_goals.push_back($sformatf("too few release timeouts in wait %0d", w));
        end
      end
      if (ecc_exit_by_state[CH_PREP] < ECC_GOAL || ecc_exit_by_state[CH_ARMED] < ECC_GOAL
          || ecc_exit_by_state[CH_RUN] < ECC_GOAL || ecc_outranked < ECC_GOAL) begin
        unmet_goals.push_back(
            "too few ECC_ERROR exits from PREP, ARMED or RUN, or too few outranked");
      end

      // Demand every cause that a self-test job can end with, and the waits it must not time out
      if (self_test_focus) begin
        foreach (st_exit_by_cause[c]) begin
          if (c inside {CAUSE_HOST_ABORT, CAUSE_START_MISSED, CAUSE_BUS_ERROR, CAUSE_ILLEGAL_INSTR,
                        CAUSE_LENGTH_ERROR, CAUSE_UNDERRUN, CAUSE_POLL_TIMEOUT, CAUSE_CRC_ERROR,
                        CAUSE_ECC_ERROR}
              && st_exit_by_cause[c] < 2) begin
            cause = cause_e'(c);
            unmet_goals.push_back($sformatf("too few self-test exits by %s", cause.name()));
          end
        end
        foreach (st_injected_by_state[s]) begin
          if (s inside {CH_PREP, CH_ARMED, CH_RUN, CH_DRAIN, CH_RELEASE}
              && st_injected_by_state[s] < 3) begin
            state = chan_state_e'(s);
            unmet_goals.push_back($sformatf("too few aborts injected in %s of a self-test job",
                                            state.name()));
          end
        end
        if (st_done_pass < 5 || st_done_fail < 5 || st_drain_timeout < 3
            || st_prep_past_timeout < 3 || st_ack_changes < 100 || st_ack_fell_live < 20
            || st_ack_high_release < 3) begin
          unmet_goals.push_back("too little self-test traffic for a verdict");
        end
      end
      if (done_pass < 10 || done_fail < 10 || multi_cause < 5 || abort_at_end < 2
          || poll_timeout_in_run < 3 || poll_timeout_outranked < 2
          || late_quiesce < 2 || late_isolate < 2 || quiesce_held_back < 5 || isolate_held_back < 5
          || resets_ack_high < 3) begin
        unmet_goals.push_back("too little traffic for a verdict");
      end
    endfunction
  endclass
endpackage

module tb_sgi_iso;
  import sgi_pkg::*;
  import iso_tb_pkg::*;

  localparam int unsigned JOBS = 1500;
  localparam int unsigned MAX_CYCLES = 2_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  iso_if bus (.clk(clk));

  sgi_iso u_iso (
      .clk_i             (clk),
      .rst_ni            (bus.rst_n),
      .hs_timeout_i      (bus.hs_timeout),
      .self_test_i       (bus.self_test),
      .admit_i           (bus.admit),
      .dispatch_i        (bus.dispatch),
      .missed_i          (bus.missed),
      .host_abort_i      (bus.host_abort),
      .first_fill_done_i (bus.first_fill_done),
      .bus_error_i       (bus.bus_error),
      .ecc_error_i       (bus.ecc_error),
      .interp_ready_i    (bus.interp_ready),
      .port_end_i        (bus.port_end),
      .port_abort_i      (bus.port_abort),
      .port_abort_cause_i(bus.port_abort_cause),
      .cap_timeout_i     (bus.cap_timeout),
      .cap_idle_i        (bus.cap_idle),
      .rsp_idle_i        (bus.rsp_idle),
      .verdict_i         (bus.verdict),
      .log_pending_i     (bus.log_pending),
      .log_truncated_i   (bus.log_truncated),
      .prm_quiesce_req_o (bus.quiesce_req),
      .prm_quiesce_ack_i (bus.quiesce_ack),
      .prm_isolate_req_o (bus.isolate_req),
      .prm_isolate_ack_i (bus.isolate_ack),
      .state_o           (bus.state),
      .isolated_o        (bus.isolated),
      .wrstn_o           (bus.wrstn),
      .run_o             (bus.run),
      .run_start_o       (bus.run_start),
      .job_start_o       (bus.job_start),
      .job_exit_o        (bus.job_exit),
      .drain_enter_o     (bus.drain_enter),
      .job_end_o         (bus.job_end),
      .cause_set_o       (bus.cause_set)
  );

  // Stop a run that hangs
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  initial begin
    iso_env      env;
    bit          covered;
    int unsigned jobs;
    env = new(bus);
    env.ecc_focus = $test$plusargs("ECC");

    // Make most jobs self-test jobs with +SELF_TEST, and none without
    env.self_test_focus = $test$plusargs("SELF_TEST");
    env.plan.self_test_percent = env.self_test_focus ? 70 : 0;
    if (!$value$plusargs("JOBS=%d", jobs)) begin
      jobs = JOBS;
    end
    $display("iso: running %0d jobs", jobs);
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
