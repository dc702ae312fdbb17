// Port engine step intake

`include "sgi_assert.svh"

module sgi_wport_intake
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic job_start_i,

    // Steps and shift records from the interpreter
    input  logic    step_valid_i,
    input  step_t   step_i,
    output logic    step_ready_o,
    input  logic    rec_valid_i,
    input  record_t rec_i,
    output logic    rec_ready_o,
    input  logic    pattern_release_i,

    // Sequencer
    input  logic    pop_enable_i,
    input  logic    prestart_i,
    input  logic    take_i,
    input  logic    load_stim_i,
    output logic    go_o,
    output logic    pending_o,
    output logic    record_gate_o,
    output logic    rec_valid_o,
    output record_t rec_o,

    // Fields of the step that begins next
    output step_kind_e                     cand_kind_o,
    output port_cfg_t                      cand_port_o,
    output logic       [SHIFT_COUNT_W-1:0] cand_count_o,
    output logic                           cand_respond_o,
    output logic                           cand_collect_o,
    output logic                           cand_los_o,
    output logic       [     WINDOW_W-1:0] cand_window_o,
    output logic       [    PATTERN_W-1:0] cand_pattern_o,
    output cause_e                         cand_error_o,
    output logic                           cand_prpg_o,
    output logic                           cand_prpg_load_o,

    // At-speed capture
    output logic                cap_start_o,
    output logic [         1:0] cap_pulses_o,
    output logic [         7:0] cap_spacing_o,
    output logic                cap_los_o,
    output logic [WINDOW_W-1:0] cap_window_o
);

  // Credits never exceed the PATTERNs of one program, fewer than 2^BOUND_W.
  // The boundaries that a step needs are those of one run, so they fit
  // BOUND_W too.
  localparam int unsigned CREDIT_W = BOUND_W + 1;

  // Test credit >= pend + bounds with no add in front of the compare, which
  // lies on the path from the step queue head to the sequencer. A carry-save
  // stage forms credit + ~pend + ~bounds, and one carry tree adds the 2 that
  // completes both subtractions. That sum reaches 2^(CREDIT_W + 1) exactly
  // when the credits cover both counts.
  function automatic logic covers(logic [CREDIT_W-1:0] credit, logic [BOUND_W-1:0] pend,
                                  logic [BOUND_W-1:0] bounds);
    logic [CREDIT_W-1:0] pend_inverse;
    logic [CREDIT_W-1:0] bounds_inverse;
    logic [CREDIT_W-1:0] sum;
    logic [CREDIT_W-1:0] carry;
    logic [CREDIT_W-1:0] addend;
    logic [CREDIT_W-1:0] generate_bits;
    logic [CREDIT_W-1:0] propagate;
    pend_inverse = ~CREDIT_W'(pend);
    bounds_inverse = ~CREDIT_W'(bounds);
    sum = credit ^ pend_inverse ^ bounds_inverse;
    carry = (credit & pend_inverse) | (credit & bounds_inverse) | (pend_inverse & bounds_inverse);

    // Add the sum, the carries moved up with a one below them, and a carry in
    addend = {carry[CREDIT_W-2:0], 1'b1};
    generate_bits = sum & addend;
    propagate = sum | addend;
    generate_bits[0] = generate_bits[0] | propagate[0];
    for (int span = 1; span < CREDIT_W; span = 2 * span) begin
      for (int i = CREDIT_W - 1; i >= span; i--) begin
        generate_bits[i] = generate_bits[i] | (propagate[i] & generate_bits[i-span]);
        propagate[i]     = propagate[i] & propagate[i-span];
      end
    end
    return carry[CREDIT_W-1] & generate_bits[CREDIT_W-1];
  endfunction

  // Intake
  logic    [CREDIT_W-1:0] credit_q;
  logic    [CREDIT_W-1:0] credit_d;
  logic    [ BOUND_W-1:0] pend_q;
  logic                   pend_seen_q;
  logic                   next_valid_q;
  step_t                  next_step_q;
  logic    [ BOUND_W-1:0] next_needs_q;
  logic                   next_record_gate_q;
  logic                   rec_valid_q;
  record_t                rec_q;
  logic                   head_bound;
  logic                   head_real;
  logic                   pop_bound;
  logic                   pop_real;
  logic    [ BOUND_W-1:0] head_needs;
  logic                   head_record_gate;

  // Step selection
  logic                   cand_valid;
  step_t                  cand_step;
  logic    [ BOUND_W-1:0] cand_needs;
  logic                   cand_record_gate;
  logic                   record_at_hand;
  logic                   next_covered;
  logic                   head_covered;
  logic                   go;
  logic                   go_next;
  logic                   go_head;

  // Capture request
  logic                   cap_go;
  logic                   cap_start_q;
  logic    [         1:0] cap_pulses_q;
  logic    [         7:0] cap_spacing_q;
  logic                   cap_los_q;
  logic    [WINDOW_W-1:0] cap_window_q;

  // Classify the queue head
  assign head_bound = step_valid_i && (step_i.kind == STEP_BOUNDARY);
  assign head_real = step_valid_i && (step_i.kind != STEP_BOUNDARY);

  // Add the boundaries folded into the head to those already popped
  assign head_needs = pend_q + step_i.bounds;

  // Hold a SHIFT or LOS capture behind a boundary at the boundary until its
  // first record is at hand. Without a boundary in front a late record
  // underruns instead, because only a boundary may move the schedule.
  assign head_record_gate = (pend_seen_q || (step_i.bounds != '0))
                         && ((step_i.kind == STEP_SHIFT)
                             || ((step_i.kind == STEP_ATSPEED) && step_i.los));

  // Pick the next step: the held step, or the queue head when nothing is held
  assign cand_valid = next_valid_q || head_real;
  assign cand_step = next_valid_q ? next_step_q : step_i;
  assign cand_needs = next_valid_q ? next_needs_q : head_needs;
  assign cand_record_gate = next_valid_q ? next_record_gate_q : head_record_gate;
  assign record_at_hand = rec_valid_q || rec_valid_i;

  // Select the held step from registers alone, so that the pops and the
  // holding register never wait for the compare of the queue head
  assign next_covered = covers(credit_q, '0, next_needs_q);
  assign head_covered = covers(credit_q, pend_q, step_i.bounds);
  assign go_next = take_i && next_valid_q && next_covered && (!next_record_gate_q || record_at_hand);
  assign go_head = take_i && !next_valid_q && head_real && head_covered
                && (!head_record_gate || record_at_hand);
  assign go = go_next || go_head;

  // Wait rather than underrun while a step or boundary is on its way
  assign pending_o = cand_valid || pend_seen_q || head_bound;

  // Pop boundaries at once; pop a real step when it has a place
  assign pop_bound = (pop_enable_i || prestart_i) && head_bound;
  assign pop_real = pop_enable_i && head_real && (!next_valid_q || go_next);
  assign step_ready_o = pop_bound || pop_real;
  assign rec_ready_o = pop_enable_i && rec_valid_i && (!rec_valid_q || load_stim_i);

  // Count release credits against the boundaries passed
  always_comb begin
    credit_d = credit_q + CREDIT_W'(pattern_release_i);
    if (go) begin
      credit_d = credit_d - CREDIT_W'(cand_needs);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q           <= '0;
      pend_q             <= '0;
      pend_seen_q        <= 1'b0;
      next_valid_q       <= 1'b0;
      next_needs_q       <= '0;
      next_record_gate_q <= 1'b0;
      rec_valid_q        <= 1'b0;
    end else if (job_start_i) begin
      credit_q           <= '0;
      pend_q             <= '0;
      pend_seen_q        <= 1'b0;
      next_valid_q       <= 1'b0;
      next_needs_q       <= '0;
      next_record_gate_q <= 1'b0;
      rec_valid_q        <= 1'b0;
    end else begin
      credit_q <= credit_d;

      // Hold one step ahead, with the boundaries in front of it
      if (pop_real) begin
        pend_q      <= '0;
        pend_seen_q <= 1'b0;
      end else if (pop_bound) begin
        pend_q      <= head_needs;
        pend_seen_q <= 1'b1;
      end
      if (pop_real && !go_head) begin
        next_valid_q <= 1'b1;
      end else if (go_next) begin
        next_valid_q <= 1'b0;
      end
      if (pop_real) begin
        next_needs_q       <= head_needs;
        next_record_gate_q <= head_record_gate;
      end

      // Hold one record ahead
      if (rec_ready_o) begin
        rec_valid_q <= 1'b1;
      end else if (load_stim_i) begin
        rec_valid_q <= 1'b0;
      end
    end
  end

  // Load the holding register on every pop of a real step. A step that
  // begins at once leaves it unused, because next_valid_q stays clear.
  always_ff @(posedge clk_i) begin
    if (pop_real) begin
      next_step_q <= step_i;
    end
    if (rec_ready_o) begin
      rec_q <= rec_i;
    end
  end

  // Announce an at-speed step the cycle before it begins. An LOS step whose
  // launch record is not at hand now will underrun, so it raises no request.
  assign cap_go = go && (cand_step.kind == STEP_ATSPEED)
               && (!cand_step.los || rec_valid_q || rec_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_start_q   <= 1'b0;
      cap_pulses_q  <= '0;
      cap_spacing_q <= '0;
      cap_los_q     <= 1'b0;
      cap_window_q  <= '0;
    end else begin
      cap_start_q <= cap_go;
      if (cap_go) begin
        cap_pulses_q  <= cand_step.pulses;
        cap_spacing_q <= cand_step.spacing;
        cap_los_q     <= cand_step.los;
        cap_window_q  <= cand_step.window;
      end
    end
  end

  assign go_o             = go;
  assign cand_kind_o      = cand_step.kind;
  assign cand_port_o      = cand_step.port;
  assign cand_count_o     = cand_step.count;
  assign cand_respond_o   = cand_step.respond;
  assign cand_collect_o   = cand_step.collect;
  assign cand_los_o       = cand_step.los;
  assign cand_window_o    = cand_step.window;
  assign cand_pattern_o   = cand_step.pattern;
  assign cand_error_o     = cand_step.error;
  assign cand_prpg_o      = cand_step.prpg;
  assign cand_prpg_load_o = cand_step.prpg_load;
  assign rec_valid_o      = rec_valid_q;
  assign rec_o            = rec_q;
  assign cap_start_o      = cap_start_q;
  assign cap_pulses_o     = cap_pulses_q;
  assign cap_spacing_o    = cap_spacing_q;
  assign cap_los_o        = cap_los_q;
  assign cap_window_o     = cap_window_q;

  // Show the selected step's record gate to the engine's checks
  assign record_gate_o    = cand_record_gate;

  // Queue handshakes
  `SGI_ASSERT_KNOWN(step_valid_known_a, step_valid_i)
  `SGI_ASSERT_KNOWN(rec_valid_known_a, rec_valid_i)
  `SGI_ASSERT(step_pop_valid_a, step_ready_o |-> step_valid_i)
  `SGI_ASSERT(rec_pop_valid_a, rec_ready_o |-> rec_valid_i)
  `SGI_ASSERT(step_known_a, step_valid_i |-> !$isunknown({step_i.kind, step_i.bounds}))
  `SGI_ASSERT(credit_no_wrap_a, credit_q != '1)
  `SGI_ASSERT(next_real_a, next_valid_q |-> next_step_q.kind != STEP_BOUNDARY)

  // Folded boundaries and their credits
  `SGI_ASSERT(boundary_count_a, head_bound |-> step_i.bounds != '0)
  `SGI_ASSERT(pend_seen_a, (pend_q != '0) |-> pend_seen_q)
  `SGI_ASSERT(cand_needs_a, cand_valid |-> cand_needs >= cand_step.bounds)
  `SGI_ASSERT(run_fits_a, step_valid_i |-> 32'(pend_q) + 32'(step_i.bounds) < (1 << BOUND_W))
  `SGI_ASSERT(covers_next_a, next_covered == (credit_q >= CREDIT_W'(next_needs_q)))
  `SGI_ASSERT(
      covers_head_a,
      step_valid_i |-> head_covered == (credit_q >= CREDIT_W'(pend_q) + CREDIT_W'(step_i.bounds)))
  `SGI_COVER(folded_go_c, go_head && (step_i.bounds > BOUND_W'(1)))
  `SGI_COVER(long_run_go_c, go && (cand_needs > BOUND_W'(255)))

  // A step held at a boundary for its first record is a SHIFT or an LOS
  // capture
  `SGI_ASSERT(
      record_gate_kind_a,
      cand_valid && cand_record_gate |-> (cand_step.kind == STEP_SHIFT) || ((cand_step.kind == STEP_ATSPEED) && cand_step.los))
  `SGI_COVER(
      record_wait_c,
      take_i && cand_valid && cand_record_gate && !record_at_hand && (credit_q >= CREDIT_W'(cand_needs)))

  // A boundary entry at the queue head is taken at once, so entries never
  // pile up in the step queue
  `SGI_ASSERT(bound_head_pop_a, (pop_enable_i || prestart_i) && head_bound |-> step_ready_o)

  // Step fields the interpreter guarantees
  `SGI_ASSERT(
      step_div_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_CAPTURE, STEP_UPDATE, STEP_POLL}) |-> (step_i.port.div >= DIV_W'(2)) && (step_i.port.div <= DIV_W'(16)))
  `SGI_ASSERT(
      step_width_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_POLL}) |-> (step_i.port.width >= WIDTH_W'(1)) && (32'(step_i.port.width) <= MAX_PORT_W) && (step_i.port.parallel || (step_i.port.width == WIDTH_W'(1))))
  `SGI_ASSERT(
      step_count_range_a,
      head_real && (step_i.kind inside {STEP_SHIFT, STEP_IDLE, STEP_POLL}) |-> step_i.count != '0)
  `SGI_ASSERT(step_window_range_a,
              head_real && (step_i.kind == STEP_ATSPEED) |-> step_i.window >= WINDOW_W'(4))
  `SGI_ASSERT(step_prpg_shift_a, head_real && step_i.prpg |-> step_i.kind == STEP_SHIFT)

  // Capture request
  `SGI_ASSERT(cap_start_pulse_a, cap_start_o |=> !cap_start_o)

endmodule
