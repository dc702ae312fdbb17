// One job of one channel: set-up, prediction and observed results

typedef struct packed {
  logic        wrck;
  logic        wrstn;
  logic        sel;
  logic        shift;
  logic        capt;
  logic        upd;
  logic        wsi;
  logic [31:0] wpi;
  logic [3:0]  dcmp;
  logic        occ_req;
  logic [1:0]  pulses;
  logic [7:0]  spacing;
  logic        los;
  logic        qreq;
  logic        ireq;
  logic        wso;
  logic [31:0] wpo;
  logic        occ_ack;
  logic        qack;
  logic        iack;
} tb_frame_t;

// Expected wrapper outputs of one cycle, with the lanes that are checked
typedef struct {
  bit        wrck;
  bit        shift;
  bit        capt;
  bit        upd;
  bit        sel;
  bit        occ_req;
  bit        occ_care;
  bit        wsi;
  bit        wsi_care;
  bit [31:0] wpi;
  bit [31:0] wpi_care;
  bit [3:0]  dcmp;
} tb_expect_t;

class sgi_job;
  string                    name;
  int                       channel;
  sgi_program               prog;
  bit                [39:0] base;
  int                       prog_len;
  int                       mode;
  int                       weight;
  int                       prio;
  int                       start_level         = TB_START_LEVEL_MAX < 24 ? TB_START_LEVEL_MAX : 24;
  int                       log_cap             = 'hFFFF;
  tb_cause_vec_t            cause_en;
  bit                       timed;
  bit                       periodic;
  bit                [63:0] start_time;
  bit                [31:0] period;
  // Start time relative to the arming write, when not negative
  int                       start_in            = -1;
  // Program CRC check: the pass reads prog.words, the run reads run_words when any are given
  bit                       crc_en;
  bit                [31:0] prog_crc;
  bit                [31:0] verify_lead;
  bit                [31:0] run_words           [$];
  // MODE.SELF_TEST: responses are the stimulus, and the PRM and OCC are never asked
  bit                       self_test;
  // The pass of this job reached its result, so CRC_RESULT holds it
  bit                       pass_result         = 1;
  sgi_wrapper_model         wrapper_at_start;
  sgi_job_prediction        pred;

  // Test expectations where the program alone does not decide
  int                       expect_outcome      = -1;
  int                       expect_cause        = -1;
  bit                       skip_results;
  tb_cause_vec_t            allow_extra;
  // A line of the job was corrected, so ECC_CORRECTED is posted with the outcome
  bit                       expect_corrected;
  bit                       skip_pins;
  // The test judges the boundary waits itself, because the job's lines can reach the
  // interpreter later than the decode budget takes them to be in hand
  bit                       waits_judged_by_test;

  // Timing seen by the testbench
  longint                   start_cycle         = -1;
  longint                   wait_cycle          = -1;
  longint                   abort_cycle         = -1;
  longint                   dispatch_cycle      = -1;
  longint                   first_step_cycle    = -1;
  longint                   end_cycle           = -1;
  longint                   post_cycle          = -1;
  longint                   wrstn_release_cycle = -1;
  longint                   park_cycle          = -1;
  int                       waits_seen;
  int                       boundary_count;
  int                       shift_periods_seen;
  int                       pin_mismatches;
  int                       pin_cycles_checked;
  // Cycles in which WSI or WPI changed during a self-test job
  int                       data_moves;
  // Cycles whose WSI and WPI were compared with the schedule in a self-test job
  int                       data_cycles_checked;
  int                       effective_cause     = -1;
  bit                       dispatched;
  int                       abort_step          = -1;
  // STATUS.STATE in which the test aborted the job, when it aimed at one
  int                       abort_state         = -1;
  // Decompressor control bits seen high and low on matching frames in RUN
  bit                [ 3:0] dcmp_seen_high;
  bit                [ 3:0] dcmp_seen_low;
  // Capture-follow seen on CAPTURE, ATSPEED LOC and ATSPEED LOS
  bit                [ 2:0] follow_seen;
  // Collect hold on the pins: held cycles and the periods that held
  int                       holds_seen;
  int                       hold_events;

  // Registers read after the job
  bit                [31:0] status;
  bit                [31:0] cause_reg;
  bit                [63:0] start_stamp;
  bit                [63:0] end_stamp;
  bit                [63:0] sig;
  bit                [31:0] fail_count;
  bit                [31:0] overflow_count;
  bit                [31:0] bwait_count;
  bit                [31:0] underrun_count;
  bit                [31:0] poll_attempts;
  bit                [31:0] poll_resp;
  bit                [31:0] hold_count;
  bit                [31:0] crc_result;
  // PRPG_HI and PRPG_LO read after the job, read for every job that uses the PRPG and for
  // jobs whose test asks for it
  bit                [63:0] prpg_state;
  bit                       prpg_read;
  bit                       check_prpg;
  int                       logged;
  // Log split: records logged as a plain prefix, and DATA records logged behind the first
  // fail record that was left out
  int                       log_prefix;
  int                       data_after_drop;
  // LOG_RPTR as the testbench last wrote it before the job was armed
  bit                [31:0] log_rptr_at_arm;

  function new(string name, int channel);
    this.name = name;
    this.channel = channel;
  endfunction

  function int state();
    return int'(status[2:0]);
  endfunction

  function int outcome();
    return int'(status[5:4]);
  endfunction

  function int verdict();
    return int'(status[7:6]);
  endfunction

  function int cause();
    return int'(status[12:8]);
  endfunction

  function bit truncated();
    return status[16];
  endfunction

  // PROG_CRC that matches the program as placed
  function void set_crc();
    crc_en   = 1;
    prog_crc = crc32_words(prog.words, prog_len);
  endfunction

  function void predict();
    bit [31:0] image[$] = run_words.size() > 0 ? run_words : prog.words;
    pred = sgi_ref_model::predict(image, prog_len, prog.base_offset, channel, mode,
                                  wrapper_at_start.clone(), crc_en, prog_crc, self_test);

    // A pass that does not match ends the job in VERIFY
    if (crc_en) begin
      pred.pass_crc   = crc32_words(prog.words, prog_len);
      pred.pass_match = pred.pass_crc == prog_crc;
      if (!pred.pass_match) begin
        pred.final_kind = SK_ERROR;
        pred.cause = CA_CRC_ERROR;
        pred.last_step = -1;
      end
    end
  endfunction
endclass
