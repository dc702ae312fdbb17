// Scheduler start time of one channel

`include "sgi_assert.svh"

module sgi_sched_time
  import sgi_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Timer halves, with the carries precomputed
    input logic [31:0] timer_lo_i,
    input logic [31:0] timer_hi_i,
    input logic [32:0] timer_hi_inc_i,
    input logic [33:0] timer_hi_inc2_i,
    input logic [31:0] next_lo_i,
    input logic [31:0] next_hi_i,

    // Set-up
    input logic [       31:0] prep_lead_i,
    input logic               crc_en_i,
    input logic [       31:0] verify_lead_i,
    input logic               timed_en_i,
    input logic               periodic_i,
    input logic [       31:0] period_i,
    input logic [TIMER_W-1:0] start_time_i,
    input logic               start_time_write_i,

    // Channel
    input logic        idle_i,
    input chan_state_e iso_state_i,
    input logic        start_i,
    input logic        abort_i,
    input logic        release_i,

    // Events of this cycle
    output logic entry_o,
    output logic own_due_o,
    output logic owned_o,
    output logic lead_reached_o,
    output logic dispatch_o,
    output logic missed_o,
    output logic busy_missed_o,
    output logic timed_clear_o,

    output logic [TIMER_W-1:0] start_time_o,
    output logic [COUNT_W-1:0] missed_count_o
);

  // Sum of two words and a carry in, with the carries from a parallel-prefix
  // tree. Synthesis maps a plain add to a ripple chain, which is too slow for
  // the advance.
  function automatic logic [TIMER_W:0] prefix_add(logic [TIMER_W-1:0] a, logic [TIMER_W-1:0] b,
                                                  logic carry_in);
    logic [TIMER_W-1:0] carry_out;
    logic [TIMER_W-1:0] propagate;
    carry_out    = a & b;
    propagate    = a ^ b;
    carry_out[0] = carry_out[0] | (propagate[0] & carry_in);
    for (int span = 1; span < TIMER_W; span = 2 * span) begin
      for (int i = TIMER_W - 1; i >= span; i--) begin
        carry_out[i] = carry_out[i] | (propagate[i] & carry_out[i-span]);
        propagate[i] = propagate[i] & propagate[i-span];
      end
    end
    return {carry_out[TIMER_W-1], (a ^ b) ^ {carry_out[TIMER_W-2:0], carry_in}};
  endfunction

  logic [TIMER_W-1:0] start_time_q;
  logic [TIMER_W-1:0] start_time;
  logic [TIMER_W-1:0] start_time_next;
  logic [COUNT_W-1:0] missed_count_q;
  logic               owned_q;
  logic               own_periodic_q;
  logic               catchup_q;
  logic               hit_q;

  logic               hi_gt;
  logic               hi_eq;
  logic               hi_ge_dec;
  logic               lo_ge;
  logic [       31:0] start_lo_inv;
  logic [       31:0] lead_sum_bits;
  logic [       31:0] lead_carry_bits;
  logic [        1:0] lead_carry;
  logic               reached;
  logic               lead_reached;
  logic [       31:0] verify_sum_bits;
  logic [       31:0] verify_carry_bits;
  logic [       31:0] verify_sum;
  logic [       31:0] verify_carry;
  logic [        1:0] verify_high;
  logic               verify_reached;
  logic               entry_reached;

  logic               periodic;
  logic               periodic_on;
  logic               own_end;
  logic               skip;
  logic               busy;
  logic               advance;
  logic [TIMER_W-1:0] own_sum;
  logic [TIMER_W-1:0] written_sum;
  logic [       32:0] own_low;
  logic [       32:0] written_low;
  logic [       31:0] start_hi_inc_q;
  logic [       31:0] start_hi_inc_next;
  logic [       31:0] hi_inc_plain;
  logic [       31:0] hi_inc_carried;
  logic               hi_carry;
  logic [       31:0] own_hi_inc2;
  logic [       31:0] written_hi_inc;
  logic [       31:0] written_hi_inc2;

  // Take a fresh START_TIME in the cycle after its write
  assign start_time = start_time_write_i ? start_time_i : start_time_q;

  // Compare timer >= START_TIME by halves. Each magnitude compare is the
  // carry out of a subtraction in a prefix tree, because synthesis maps a
  // plain compare to a ripple chain behind the write select.
  assign hi_gt = prefix_add(TIMER_W'(timer_hi_i), TIMER_W'({~start_time[63:32]}), 1'b0) [32];
  assign hi_eq = timer_hi_i == start_time[63:32];
  assign lo_ge = prefix_add(TIMER_W'(timer_lo_i), TIMER_W'({~start_time[31:0]}), 1'b1) [32];
  assign reached = hi_gt || (hi_eq && lo_ge);

  // Compare timer + PREP_LEAD >= START_TIME
  // The low sum is timer_lo + PREP_LEAD - start_lo + 2^32, so its bits 33:32
  // (0 to 2) are the carry into the high half plus one. The high half then
  // needs timer_hi >= start_hi + 1 - carry, taken from three parallel compares.
  // The three terms are reduced to two in carry-save form first, so the one
  // add left is a prefix tree.
  assign start_lo_inv = ~start_time[31:0];
  assign lead_sum_bits = timer_lo_i ^ prep_lead_i ^ start_lo_inv;
  assign lead_carry_bits = (timer_lo_i & prep_lead_i) | (timer_lo_i & start_lo_inv)
                           | (prep_lead_i & start_lo_inv);
  assign lead_carry = 2'(prefix_add(
      TIMER_W'(lead_sum_bits), TIMER_W'({lead_carry_bits, 1'b0}), 1'b1
  ) >> 32);
  assign hi_ge_dec = prefix_add(
      TIMER_W'(timer_hi_inc_i), TIMER_W'({1'b1, ~start_time[63:32]}), 1'b1
  ) [33];

  always_comb begin
    unique case (lead_carry)
      2'd0:    lead_reached = hi_gt;
      2'd1:    lead_reached = hi_gt || hi_eq;
      default: lead_reached = hi_ge_dec;
    endcase
  end

  // Compare timer + PREP_LEAD + VERIFY_LEAD >= START_TIME
  // The low sum with VERIFY_LEAD as a fourth term has bits 33:32 from 0 to 3,
  // so the high half needs timer_hi >= start_hi + 1 - carry with the carry up
  // to 2. A second carry-save stage keeps the one add a prefix tree, and the
  // timer keeps timer_hi + 2 in a register beside timer_hi + 1.
  assign verify_sum_bits = lead_sum_bits ^ verify_lead_i ^ {lead_carry_bits[30:0], 1'b1};
  assign verify_carry_bits = (lead_sum_bits & verify_lead_i)
                             | (lead_sum_bits & {lead_carry_bits[30:0], 1'b1})
                             | (verify_lead_i & {lead_carry_bits[30:0], 1'b1});
  assign verify_sum = verify_sum_bits;
  assign verify_carry = {verify_carry_bits[30:0], 1'b0};
  assign verify_high = 2'(prefix_add(
      TIMER_W'(verify_sum), TIMER_W'(verify_carry), 1'b0
  ) >> 32) + 2'(lead_carry_bits[31]) + 2'(verify_carry_bits[31]);

  always_comb begin
    unique case (verify_high)
      2'd0: verify_reached = hi_gt;
      2'd1: verify_reached = hi_gt || hi_eq;
      2'd2: verify_reached = hi_ge_dec;
      default:
      verify_reached =
          prefix_add(TIMER_W'(timer_hi_inc2_i), TIMER_W'({2'b11, ~start_time[63:32]}), 1'b1) [34];
    endcase
  end

  assign entry_reached = crc_en_i ? verify_reached : lead_reached;

  // Classify the occurrence
  assign periodic = periodic_i && (period_i != '0);
  assign periodic_on = timed_en_i && periodic;

  assign own_due_o = owned_q && reached;
  assign dispatch_o = (iso_state_i == CH_ARMED) && (!owned_q || hit_q);
  assign missed_o   = owned_q && reached &&
                      ((iso_state_i == CH_PREP) || ((iso_state_i == CH_ARMED) && !hit_q));
  assign own_end = owned_q && (dispatch_o || missed_o || release_i);

  assign skip = catchup_q && reached && periodic_on;
  assign busy = !idle_i && !owned_q && !catchup_q && timed_en_i && reached;

  assign entry_o = idle_i && timed_en_i && entry_reached && !skip && !abort_i && !start_i;
  assign busy_missed_o = busy;
  assign timed_clear_o = (entry_o || busy) && !periodic;

  // Advance by one PERIOD
  // Each candidate gets its own adder fed straight from flops, and the write
  // select follows the adders. An advance can fall in the very cycle that
  // brings a new START_TIME or PERIOD, so no sum can be made a cycle early.
  // PERIOD has 32 bits, so only the low half is added. The carry out of it
  // selects the high half or the high half plus one, which the live start
  // time keeps in a register and the written one takes from an increment of
  // its register, both ready when the carry arrives.
  assign advance = (own_end && own_periodic_q) || skip || (busy && periodic);
  assign own_low = 33'(prefix_add(TIMER_W'(start_time_q[31:0]), TIMER_W'(period_i), 1'b0));
  assign written_low = 33'(prefix_add(TIMER_W'(start_time_i[31:0]), TIMER_W'(period_i), 1'b0));
  assign own_hi_inc2 = 32'(prefix_add(TIMER_W'(start_hi_inc_q), TIMER_W'(0), 1'b1));
  assign written_hi_inc = 32'(prefix_add(TIMER_W'(start_time_i[63:32]), TIMER_W'(0), 1'b1));
  assign written_hi_inc2 = 32'(prefix_add(TIMER_W'(start_time_i[63:32]), TIMER_W'(1), 1'b1));
  assign own_sum = {own_low[32] ? start_hi_inc_q : start_time_q[63:32], own_low[31:0]};
  assign written_sum = {written_low[32] ? written_hi_inc : start_time_i[63:32], written_low[31:0]};

  always_comb begin
    unique case ({
      advance, start_time_write_i
    })
      2'b11:   start_time_next = written_sum;
      2'b10:   start_time_next = own_sum;
      2'b01:   start_time_next = start_time_i;
      default: start_time_next = start_time_q;
    endcase
  end

  // Keep the high half plus one beside the start time
  // The low half's carry is the last select, because it arrives last: both
  // candidates are chosen first, by the write and the advance.
  always_comb begin
    unique case ({
      advance, start_time_write_i
    })
      2'b11: begin
        hi_inc_plain   = written_hi_inc;
        hi_inc_carried = written_hi_inc2;
      end
      2'b10: begin
        hi_inc_plain   = start_hi_inc_q;
        hi_inc_carried = own_hi_inc2;
      end
      2'b01: begin
        hi_inc_plain   = written_hi_inc;
        hi_inc_carried = written_hi_inc;
      end
      default: begin
        hi_inc_plain   = start_hi_inc_q;
        hi_inc_carried = start_hi_inc_q;
      end
    endcase
  end

  assign hi_carry = start_time_write_i ? written_low[32] : own_low[32];
  assign start_hi_inc_next = hi_carry ? hi_inc_carried : hi_inc_plain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_time_q   <= '0;
      start_hi_inc_q <= 32'd1;
      missed_count_q <= '0;
      owned_q        <= 1'b0;
      own_periodic_q <= 1'b0;
      catchup_q      <= 1'b0;
      hit_q          <= 1'b0;
    end else begin
      start_time_q   <= start_time_next;
      start_hi_inc_q <= start_hi_inc_next;
      catchup_q      <= advance;

      // Count skipped and busy occurrences
      if (skip || (busy && periodic)) begin
        missed_count_q <= missed_count_q + 1'b1;
      end

      // Track the occurrence the job was started for
      // Its class is kept from the entry cycle, because every CTRL write, an
      // ABORT included, rewrites PERIODIC before an end in DRAIN.
      if (entry_o) begin
        owned_q        <= 1'b1;
        own_periodic_q <= periodic;
      end else if (own_end) begin
        owned_q <= 1'b0;
      end

      // Precompute timer == START_TIME for the next cycle
      hit_q <= ({next_hi_i, next_lo_i} == start_time);
    end
  end

  assign owned_o        = owned_q;
  assign lead_reached_o = lead_reached;
  assign start_time_o   = start_time_q;
  assign missed_count_o = missed_count_q;

  `SGI_ASSERT(catchup_not_owned_a, !(catchup_q && owned_q))
  `SGI_ASSERT(entry_from_idle_a, entry_o |-> idle_i && !owned_q)
  `SGI_ASSERT(dispatch_armed_a, dispatch_o |-> iso_state_i == CH_ARMED)
  `SGI_ASSERT(missed_before_run_a,
              missed_o |-> (iso_state_i == CH_PREP) || (iso_state_i == CH_ARMED))
  `SGI_ASSERT(not_both_a, !(dispatch_o && missed_o))
  `SGI_ASSERT(armed_time_stable_a,
              owned_q && (iso_state_i == CH_ARMED) |-> !start_time_write_i && $stable(start_time_q))
  `SGI_ASSERT(
      lead_carry_a,
      lead_carry == 2'((34'(timer_lo_i) + 34'(prep_lead_i) + 34'(start_lo_inv) + 34'd1) >> 32))
  `SGI_ASSERT(
      verify_high_a,
      verify_high == 2'((34'(timer_lo_i) + 34'(prep_lead_i) + 34'(verify_lead_i) + 34'(start_lo_inv) + 34'd1) >> 32))
  `SGI_ASSERT(own_advance_class_a, own_end |-> advance == own_periodic_q)
  `SGI_ASSERT(own_class_held_a, owned_q && $past(owned_q) |-> $stable(own_periodic_q))
  `SGI_ASSERT(own_period_held_a, owned_q && $past(owned_q) |-> $stable(period_i))
  `SGI_ASSERT(advance_sum_a, advance |=> start_time_q == $past(start_time) + TIMER_W'($past
                             (period_i)))
  `SGI_ASSERT(hi_inc_a, start_hi_inc_q == start_time_q[63:32] + 32'd1)
  `SGI_ASSERT(
      compare_a,
      {hi_gt, lo_ge, hi_ge_dec} == {timer_hi_i > start_time[63:32], timer_lo_i >= start_time[31:0], timer_hi_inc_i >= {1'b0, start_time[63:32]}})
  `SGI_ASSERT(
      hit_exact_a,
      owned_q && (iso_state_i == CH_ARMED) |-> hit_q == ({timer_hi_i, timer_lo_i} == start_time))

endmodule
