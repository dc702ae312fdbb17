// Stimulus order proof

module order_harness
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Channel control
    input logic job_start_i,
    input logic run_i,
    input logic start_i,
    input logic isolated_i,
    input logic job_abort_i,

    // Interpreter queues
    input logic    step_valid_i,
    input step_t   step_i,
    input logic    rec_valid_i,
    input record_t rec_i,
    input logic    pattern_release_i,

    // POLL parameters and the response queue's room, both free
    input poll_param_t                  poll_param_i,
    input logic        [RSP_FREE_W-1:0] rsp_free_i,

    // PRPG register, free
    input prpg_param_t prpg_param_i,

    // Wrapper responses
    input logic              wso_i,
    input logic [PORT_W-1:0] wpo_i,

    // Free choices: the record, lane and port mode to follow
    input logic                          pick_i,
    input logic                          parallel_i,
    input logic [$clog2(MAX_PORT_W)-1:0] lane_i
);

  localparam int unsigned HELD_W = 3;

  `include "prpg_lanes.svh"

  logic                   step_ready;
  logic                   rec_ready;
  logic                   wrck;
  logic                   selectwir;
  logic                   shiftwr;
  logic                   capturewr;
  logic                   updatewr;
  logic                   wsi;
  logic   [   PORT_W-1:0] wpi;
  logic                   beat_valid;
  beat_t                  beat;
  logic                   cap_start;
  logic   [          1:0] cap_pulses;
  logic   [          7:0] cap_spacing;
  logic                   cap_los;
  logic   [ WINDOW_W-1:0] cap_window;
  logic                   port_end;
  logic                   port_abort;
  cause_e                 port_abort_cause;
  logic   [  COUNT_W-1:0] bwait_count;
  logic                   poll_taken;
  logic   [ATTEMPT_W-1:0] poll_attempts;
  logic   [   POLL_W-1:0] poll_resp;
  logic   [  COUNT_W-1:0] hold_count;
  logic                   prpg_taken;
  logic   [   PRPG_W-1:0] prpg_state;
  logic   [   DCMP_W-1:0] dcmp;

  sgi_wport u_wport (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_start_i      (job_start_i),
      .run_i            (run_i),
      .start_i          (start_i),
      .isolated_i       (isolated_i),
      .self_test_i      (1'b0),
      .job_abort_i      (job_abort_i),
      .step_valid_i     (step_valid_i),
      .step_i           (step_i),
      .step_ready_o     (step_ready),
      .rec_valid_i      (rec_valid_i),
      .rec_i            (rec_i),
      .rec_ready_o      (rec_ready),
      .pattern_release_i(pattern_release_i),
      .poll_param_i     (poll_param_i),
      .poll_taken_o     (poll_taken),
      .rsp_free_i       (rsp_free_i),
      .prpg_param_i     (prpg_param_i),
      .prpg_taken_o     (prpg_taken),
      .prpg_state_o     (prpg_state),
      .wrck_o           (wrck),
      .selectwir_o      (selectwir),
      .shiftwr_o        (shiftwr),
      .capturewr_o      (capturewr),
      .updatewr_o       (updatewr),
      .wsi_o            (wsi),
      .wso_i            (wso_i),
      .wpi_o            (wpi),
      .wpo_i            (wpo_i),
      .dcmp_o           (dcmp),
      .beat_valid_o     (beat_valid),
      .beat_o           (beat),
      .cap_start_o      (cap_start),
      .cap_pulses_o     (cap_pulses),
      .cap_spacing_o    (cap_spacing),
      .cap_los_o        (cap_los),
      .cap_window_o     (cap_window),
      .end_o            (port_end),
      .abort_o          (port_abort),
      .abort_cause_o    (port_abort_cause),
      .bwait_count_o    (bwait_count),
      .poll_attempts_o  (poll_attempts),
      .poll_resp_o      (poll_resp),
      .hold_count_o     (hold_count)
  );

  // Lifecycle as the isolation controller drives it
  logic first_q = 1'b1;
  logic parallel_held_q;
  logic [$bits(lane_i)-1:0] lane_held_q;
  logic run_q;
  logic job_open_q;
  logic step_wait_q;
  logic rec_wait_q;
  step_t step_q;
  record_t rec_q;

  always_ff @(posedge clk_i) begin
    first_q         <= 1'b0;
    parallel_held_q <= parallel_i;
    lane_held_q     <= lane_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= 1'b0;
      job_open_q  <= 1'b0;
      step_wait_q <= 1'b0;
      rec_wait_q  <= 1'b0;
    end else begin
      run_q <= run_i;
      if (job_start_i) begin
        job_open_q <= 1'b1;
      end else if (run_q && !run_i) begin
        job_open_q <= 1'b0;
      end
      step_wait_q <= run_i && step_valid_i && !step_ready;
      rec_wait_q  <= run_i && rec_valid_i && !rec_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    step_q <= step_i;
    rec_q  <= rec_i;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume ((parallel_i == parallel_held_q) && (lane_i == lane_held_q));
    end
    if (rst_ni) begin
      // A job starts while parked, runs once, and stays isolated while it runs
      assume (!(job_start_i && run_i));
      assume (!run_i || run_q || job_open_q);
      assume (start_i == (run_i && !run_q));
      assume (!run_i || isolated_i);

      // Queue heads hold until popped
      if (step_wait_q && run_i) begin
        assume (step_valid_i && (step_i == step_q));
      end
      if (rec_wait_q && run_i) begin
        assume (rec_valid_i && (rec_i == rec_q));
      end

      // Steps carry a legal port configuration in the mode followed
      if (step_valid_i) begin
        assume ((step_i.port.div >= DIV_W'(2)) && (step_i.port.div <= DIV_W'(16)));
        assume ((step_i.port.width >= WIDTH_W'(1)) && (step_i.port.width <= WIDTH_W'(MAX_PORT_W)));
        assume (step_i.port.parallel == parallel_i);
        assume (step_i.port.parallel || (step_i.port.width == WIDTH_W'(1)));
        if (step_i.kind inside {STEP_SHIFT, STEP_IDLE, STEP_POLL}) begin
          assume (step_i.count != '0);
        end
        if (step_i.kind == STEP_ATSPEED) begin
          assume (step_i.window >= WINDOW_W'(4));
        end
      end
    end
  end

  // Points where a record reaches the chain: a WRCK rise under ShiftWR, or
  // the first cycle of a launch-off-shift window
  logic                wrck_q;
  logic                los_next_q;
  logic [WINDOW_W-1:0] los_left_q;
  logic                lane_q;
  logic                low_q;
  logic                in_los;
  logic                low;
  logic                lane_value;
  logic                shift_point;
  logic                los_point;
  logic                point;
  logic                pop;

  assign in_los = (los_left_q != '0);
`ifdef ORDER_TIMING
  logic los_step;
  logic running;

  assign los_step = (u_wport.u_seq.seq_q == WPORT_ATSPEED) && u_wport.u_seq.los_q;
  assign running  = u_wport.u_seq.wrck_step || u_wport.u_seq.timed_step
                  || (u_wport.u_seq.seq_q == WPORT_WAIT);
`endif
  assign low         = shiftwr && !wrck && !in_los;
  assign lane_value  = parallel_i ? wpi[lane_i] : wsi;
  // The shift periods of a POLL drive its fill and take no record
  assign shift_point = wrck && !wrck_q && shiftwr && !u_wport.poll_out_q;
  assign los_point   = los_next_q && run_q;
  assign point       = shift_point || los_point;
  assign pop         = rec_valid_i && rec_ready;

  // Follow WRCK, the lane and the launch-off-shift window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrck_q     <= 1'b0;
      los_next_q <= 1'b0;
      los_left_q <= '0;
      lane_q     <= 1'b0;
      low_q      <= 1'b0;
    end else begin
      wrck_q     <= wrck;
      los_next_q <= cap_start && cap_los;
      lane_q     <= lane_value;
      low_q      <= low;
      if (!run_i) begin
        los_left_q <= '0;
      end else if (cap_start && cap_los) begin
        los_left_q <= cap_window;
      end else if (in_los) begin
        los_left_q <= los_left_q - 1'b1;
      end
    end
  end

`ifndef ORDER_TIMING
  // Follow the PRPG sequence: a register of the harness loaded where the
  // engine loads its own, stepped by the specification's rule at each launch
  // of a PRPG SHIFT period, and the lane value that each launch owes to the
  // chain. The engine's sequencer runs a cycle ahead of the outputs, so its
  // SHIFT state and PRPG flag in the cycle before a point describe that
  // point's period.
  logic              prpg_period_q;
  logic              launched_q;
  logic              owed_q;
  logic [PRPG_W-1:0] shadow_taps_q;
  logic [PRPG_W-1:0] shadow_state_q;
  logic [PRPG_W-1:0] shadow_taps;
  logic [PRPG_W-1:0] shadow_state;
  logic [      31:0] shadow_lanes;
  logic              shadow_value;
  logic              launch;
  logic              prpg_point;

  assign launch       = u_wport.prpg_step;
  assign prpg_point   = shift_point && prpg_period_q;
  assign shadow_taps  = u_wport.prpg_load ? prpg_param_i.taps : shadow_taps_q;
  assign shadow_state = u_wport.prpg_load ? prpg_param_i.seed : shadow_state_q;
  assign shadow_lanes = prpg_lanes(shadow_state);
  assign shadow_value = !parallel_i ? shadow_lanes[0]
                      : ((32'(lane_i) < 32'(u_wport.u_seq.cfg_q.width)) && shadow_lanes[lane_i]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prpg_period_q  <= 1'b0;
      launched_q     <= 1'b0;
      owed_q         <= 1'b0;
      shadow_taps_q  <= '0;
      shadow_state_q <= '0;
    end else begin
      prpg_period_q <= u_wport.prpg_q && (u_wport.u_seq.seq_q == WPORT_SHIFT);
      if (job_start_i) begin
        launched_q     <= 1'b0;
        shadow_taps_q  <= '0;
        shadow_state_q <= '0;
      end else begin
        launched_q    <= launch || (launched_q && !prpg_point);
        shadow_taps_q <= shadow_taps;
        if (launch) begin
          shadow_state_q <= prpg_next(shadow_state, shadow_taps);
          owed_q         <= shadow_value;
        end else begin
          shadow_state_q <= shadow_state;
        end
      end
    end
  end
`endif

  // Records popped and not yet at a point, and the one followed
  logic [HELD_W-1:0] held_q;
  logic              follow_q;
  logic [HELD_W-1:0] ahead_q;
  logic              stim_q;
  logic [HELD_W-1:0] held_now;
  logic              due;

  assign held_now = held_q - HELD_W'(point);
  assign due      = follow_q && point && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      follow_q <= 1'b0;
      ahead_q  <= '0;
      stim_q   <= 1'b0;
    end else if (job_start_i) begin
      held_q   <= '0;
      follow_q <= 1'b0;
      ahead_q  <= '0;
    end else begin
      held_q <= held_now + HELD_W'(pop);
      if (follow_q && point) begin
        follow_q <= (ahead_q != '0);
        ahead_q  <= ahead_q - 1'b1;
      end
      if (!follow_q && pop && pick_i) begin
        follow_q <= 1'b1;
        ahead_q  <= held_now;
        stim_q   <= parallel_i ? rec_i.stim[lane_i] : rec_i.stim[0];
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
`ifdef ORDER_TIMING
      // A shift period changes the lane only in its first low WRCK cycle, and
      // WRCK rises after a low cycle of the same period
      rise_after_low : assert (!shift_point || low_q);
      still_while_low : assert (!(low && low_q) || (lane_value == lane_q));
      still_while_high : assert (!(shiftwr && wrck) || (lane_value == lane_q));

      // Port engine facts that make the proof inductive
      divide_range :
      assert ((u_wport.u_seq.phase_last_q >= DIV_W'(1))
              && (u_wport.u_seq.phase_last_q <= DIV_W'(15)));
      low_half : assert (u_wport.u_seq.low_last_q == (u_wport.u_seq.phase_last_q >> 1));
      held_divide :
      assert (!u_wport.u_intake.next_valid_q
                            || ((u_wport.u_intake.next_step_q.port.div >= DIV_W'(2))
                                && (u_wport.u_intake.next_step_q.port.div <= DIV_W'(16))));
      phase_range :
      assert (!u_wport.u_seq.wrck_step || (u_wport.u_seq.phase_q <= u_wport.u_seq.phase_last_q));
      high_phase :
      assert (!u_wport.u_seq.wrck_step
              || (u_wport.u_seq.high_q == (u_wport.u_seq.phase_q > u_wport.u_seq.low_last_q)));
      los_window :
      assert (!(los_step && !u_wport.u_seq.first_q && run_q)
                           || (32'(los_left_q) == 32'(u_wport.u_seq.remain_q) + 32'd1));
      los_over :
      assert (!running || los_step
                         || ((los_left_q <= WINDOW_W'(1)) && (u_wport.u_seq.first_q || !in_los)));
`else
      // Every point uses a record popped before it, and none is left behind
      point_has_record : assert (!point || (held_q != '0));
      held_bounded : assert (held_q <= HELD_W'(2));
      ahead_in_held : assert (!follow_q || (ahead_q < held_q));

      // The followed record reaches the chain at its own point, with ShiftWR
      // high; a PRPG period drives the next PRPG state's lane instead
      due_stimulus : assert (!due || prpg_period_q || (lane_value == stim_q));
      due_shift : assert (!due || shiftwr);
      due_stable : assert (!due || !shift_point || prpg_period_q || (lane_q == stim_q));
      // Each PRPG point follows exactly one launch and shows the lane it owes
      // The harness's PRPG is the engine's, cycle for cycle
      prpg_shadow_taps : assert (shadow_taps_q == u_wport.u_prpg.taps_q);
      prpg_shadow_state : assert (shadow_state_q == u_wport.u_prpg.state_q);
      prpg_launched : assert (!prpg_point || launched_q);
      prpg_launch_once : assert (!launch || !launched_q || prpg_point);
      prpg_lane : assert (!prpg_point || (lane_value == owed_q));
      prpg_stable : assert (!prpg_point || (lane_q == owed_q));
`endif
    end
  end

endmodule
