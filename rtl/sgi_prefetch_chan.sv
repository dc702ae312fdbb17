// Prefetch ring of one channel

`include "sgi_assert.svh"

module sgi_prefetch_chan
  import sgi_pkg::*;
#(
    parameter int unsigned LIST_DEPTH = 8,
    parameter int unsigned BUFFER_LINES = 4,
    localparam int unsigned LIST_W = $clog2(LIST_DEPTH),
    localparam int unsigned LINE_ADDR_W = AXI_ADDR_W - LINE_OFF_W,
    localparam int unsigned BANK_BITS = $clog2(NUM_BANKS),
    localparam int unsigned BANK_W = (NUM_BANKS > 1) ? BANK_BITS : 1,
    localparam int unsigned INDEX_W = RING_W - BANK_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // Job control
    input logic [AXI_ADDR_W-1:0] prog_base_i,
    input logic [PROG_LEN_W-1:0] prog_len_i,
    input logic                  start_i,
    input logic                  flush_i,
    input logic                  run_i,
    input logic                  fill_i,
    input logic                  verify_i,
    input logic                  decode_wait_i,

    // Burst requests to the read manager
    output logic                   req_o,
    output logic                   req_run_o,
    output logic [LINE_ADDR_W-1:0] req_line_o,
    output logic [     BEAT_W-1:0] req_beats_o,
    output logic [     RING_W-1:0] req_ring_o,
    output logic [     LIST_W-1:0] req_entry_o,
    input  logic                   alloc_i,
    input  logic                   discard_busy_i,

    // Returns from the read manager
    input logic              write_i,
    input logic [RING_W-1:0] write_ring_i,
    input logic              done_i,
    input logic [LIST_W-1:0] done_entry_i,
    input logic              error_i,

    // Ring reads
    output logic                                 read_req_o,
    output logic [   BANK_W-1:0]                 read_bank_o,
    output logic [  INDEX_W-1:0]                 read_index_o,
    input  logic                                 read_gnt_i,
    input  logic [NUM_BANKS-1:0][AXI_DATA_W-1:0] bank_data_i,
    input  logic [NUM_BANKS-1:0]                 bank_corrected_i,
    input  logic [NUM_BANKS-1:0]                 bank_uncorrectable_i,
    output logic                                 take_o,
    output logic [   BANK_W-1:0]                 take_bank_o,

    // Line delivery
    output logic                  line_valid_o,
    output logic [AXI_DATA_W-1:0] line_data_o,
    input  logic                  line_ready_i,

    output fetch_status_t status_o
);

  localparam int unsigned PTR_W = RING_W + 1;
  localparam int unsigned PAGE_LINES = 4096 / LINE_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_LINES);
  localparam int unsigned BUF_PTR_W = $clog2(BUFFER_LINES);
  localparam int unsigned BUF_COUNT_W = $clog2(BUFFER_LINES + 1);
  localparam int unsigned SPAN_W = PROG_LEN_W + 1;

  // Job
  logic                                    clear;
  logic                                    active_q;
  logic [ LINE_ADDR_W-1:0]                 line_q;
  logic [PROG_LINES_W-1:0]                 left_q;
  logic [PROG_LINES_W-1:0]                 prog_lines;
  logic [      SPAN_W-1:0]                 prog_span;

  // Next burst
  logic [        PAGE_W:0]                 page_room;
  logic [      BEAT_W-1:0]                 beats_next;
  logic [      BEAT_W-1:0]                 beats_q;
  logic                                    beats_ok_q;
  logic [         PTR_W:0]                 credit;
  logic                                    req_q;
  logic                                    req_run_q;

  // Ring pointers and in-order list
  logic [       PTR_W-1:0]                 alloc_q;
  logic [       PTR_W-1:0]                 commit_q;
  logic [       PTR_W-1:0]                 read_q;
  logic [       PTR_W-1:0]                 used;
  logic [        LIST_W:0]                 head_q;
  logic [        LIST_W:0]                 tail_q;
  logic [  LIST_DEPTH-1:0][    BEAT_W-1:0] count_q;
  logic [  LIST_DEPTH-1:0]                 done_q;
  logic                                    list_empty;
  logic                                    list_full;
  logic                                    commit;
  logic [      BEAT_W-1:0]                 commit_lines;

  // Status
  logic [PROG_LINES_W-1:0]                 committed_q;
  logic                                    buf_settled;
  logic                                    fill_cond;
  logic                                    fill_done_q;
  logic                                    error_seen_q;
  logic                                    bus_error_q;
  logic                                    ecc_error_q;
  logic                                    ecc_corrected_q;

  // Ring reads in flight
  logic                                    issue_q;
  logic [      BANK_W-1:0]                 issue_bank_q;
  logic                                    return_q;
  logic [      BANK_W-1:0]                 return_bank_q;
  logic                                    line_bad;
  logic                                    line_corrected;
  logic                                    take;
  logic                                    take_bad;
  logic                                    take_corrected;
  logic                                    stopped_q;
  logic                                    stop;

  // Line buffer
  logic [BUFFER_LINES-1:0][AXI_DATA_W-1:0] buffer_q;
  logic [   BUF_PTR_W-1:0]                 buf_write_q;
  logic [   BUF_PTR_W-1:0]                 buf_read_q;
  logic [ BUF_COUNT_W-1:0]                 buf_count_q;
  logic                                    buf_push;
  logic                                    buf_pop;
  logic [ BUF_COUNT_W+1:0]                 buf_claimed;

  // A start also clears, so that a job never inherits another's ring
  assign clear = start_i || flush_i;

  // Count program lines: the first and last can be partly used
  assign prog_span  = SPAN_W'(prog_base_i[LINE_OFF_W-1:0]) + SPAN_W'(prog_len_i)
                      + SPAN_W'(LINE_BYTES - 1);
  assign prog_lines = (prog_len_i == '0) ? '0 : PROG_LINES_W'(prog_span >> LINE_OFF_W);

  // Size the next burst: the burst limit, the lines left or the 4 KB page
  assign page_room = (PAGE_W + 1)'(PAGE_LINES) - (PAGE_W + 1)'(line_q[PAGE_W-1:0]);

  always_comb begin
    beats_next = BEAT_W'(MAX_BURST_BEATS);
    if (left_q < PROG_LINES_W'(MAX_BURST_BEATS)) begin
      beats_next = BEAT_W'(left_q);
    end
    if (page_room < (PAGE_W + 1)'(beats_next)) begin
      beats_next = BEAT_W'(page_room);
    end
  end

  // Credit is the unallocated ring space
  assign used = alloc_q - read_q;
  assign credit = (PTR_W + 1)'(RING_LINES) - (PTR_W + 1)'(used);
  assign list_empty = (head_q == tail_q);
  assign list_full  = (head_q[LIST_W] != tail_q[LIST_W])
                      && (head_q[LIST_W-1:0] == tail_q[LIST_W-1:0]);

  // Hold the job and the next burst
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      line_q     <= '0;
      left_q     <= '0;
      beats_q    <= '0;
      beats_ok_q <= 1'b0;
      req_q      <= 1'b0;
      req_run_q  <= 1'b0;
    end else begin
      if (start_i) begin
        active_q <= 1'b1;
        line_q   <= prog_base_i[AXI_ADDR_W-1:LINE_OFF_W];
        left_q   <= prog_lines;
      end else if (flush_i) begin
        active_q <= 1'b0;
        left_q   <= '0;
      end else if (alloc_i) begin
        line_q <= line_q + LINE_ADDR_W'(beats_q);
        left_q <= left_q - PROG_LINES_W'(beats_q);
      end

      // Resize the next burst a cycle after every change of the job
      if (clear || alloc_i) begin
        beats_ok_q <= 1'b0;
      end else begin
        beats_q    <= beats_next;
        beats_ok_q <= active_q;
      end

      // Ask for the next burst once credit covers it and old slots are gone.
      // A complete first fill asks for nothing more until dispatch, although
      // the decode ahead goes on freeing ring space, because a burst granted
      // from the reserve must not still be outstanding in RUN.
      req_q <= active_q && beats_ok_q && (left_q != '0)
               && (credit >= (PTR_W + 1)'(beats_q)) && !list_full && !discard_busy_i
               && ((fill_i && !fill_done_q) || verify_i || run_i)
               && !clear && !alloc_i && !stop;
      req_run_q <= run_i;
    end
  end

  assign req_o        = req_q;
  assign req_run_o    = req_run_q;
  assign req_line_o   = line_q;
  assign req_beats_o  = beats_q;
  assign req_ring_o   = alloc_q[RING_W-1:0];
  assign req_entry_o  = tail_q[LIST_W-1:0];

  // Commit finished bursts from the head of the list
  assign commit       = !list_empty && done_q[head_q[LIST_W-1:0]];
  assign commit_lines = count_q[head_q[LIST_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q     <= '0;
      commit_q    <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      count_q     <= '0;
      done_q      <= '0;
      committed_q <= '0;
    end else if (clear) begin
      alloc_q     <= '0;
      commit_q    <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      done_q      <= '0;
      committed_q <= '0;
    end else begin
      if (alloc_i) begin
        alloc_q                     <= alloc_q + PTR_W'(beats_q);
        count_q[tail_q[LIST_W-1:0]] <= beats_q;
        done_q[tail_q[LIST_W-1:0]]  <= 1'b0;
        tail_q                      <= tail_q + 1'b1;
      end
      if (done_i) begin
        done_q[done_entry_i] <= 1'b1;
      end
      if (commit) begin
        commit_q    <= commit_q + PTR_W'(commit_lines);
        committed_q <= committed_q + PROG_LINES_W'(commit_lines);
        head_q      <= head_q + 1'b1;
      end
    end
  end

  // Read committed lines into the line buffer, in ring order
  assign buf_claimed  = (BUF_COUNT_W + 2)'(buf_count_q) + (BUF_COUNT_W + 2)'(issue_q)
                        + (BUF_COUNT_W + 2)'(return_q);
  assign read_req_o = (commit_q != read_q) && (buf_claimed < (BUF_COUNT_W + 2)'(BUFFER_LINES))
                      && !stopped_q;
  assign read_bank_o = BANK_W'(read_q[RING_W-1:0] & RING_W'(NUM_BANKS - 1));
  assign read_index_o = INDEX_W'(read_q[RING_W-1:0] >> BANK_BITS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= '0;
      issue_q       <= 1'b0;
      issue_bank_q  <= '0;
      return_q      <= 1'b0;
      return_bank_q <= '0;
    end else begin
      if (clear) begin
        read_q <= '0;
      end else if (read_gnt_i) begin
        read_q <= read_q + 1'b1;
      end
      issue_q       <= read_gnt_i && !clear;
      issue_bank_q  <= read_bank_o;
      return_q      <= issue_q && !clear;
      return_bank_q <= issue_bank_q;
    end
  end

  // Check the returning line. A line in a clear cycle or after an
  // uncorrectable one is dropped without a look.
  // The mask keeps the index inside the bank vectors when there is one bank.
  assign line_bad       = bank_uncorrectable_i[return_bank_q&BANK_W'(NUM_BANKS-1)];
  assign line_corrected = bank_corrected_i[return_bank_q&BANK_W'(NUM_BANKS-1)];
  assign take           = return_q && !clear && !stopped_q;
  assign take_bad       = take && line_bad;
  assign take_corrected = take && line_corrected;
  assign stop           = stopped_q || take_bad;
  assign take_o         = take;
  assign take_bank_o    = return_bank_q & BANK_W'(NUM_BANKS - 1);

  // Stop the job's reads at an uncorrectable line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= !clear && stop;
    end
  end

  // Line buffer, emptied by a job start or exit
  assign buf_push     = take && !take_bad;
  assign buf_pop      = line_valid_o && line_ready_i;
  assign line_valid_o = (buf_count_q != '0);
  assign line_data_o  = buffer_q[buf_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_write_q <= '0;
      buf_read_q  <= '0;
      buf_count_q <= '0;
    end else if (clear) begin
      buf_write_q <= '0;
      buf_read_q  <= '0;
      buf_count_q <= '0;
    end else begin
      if (buf_push) begin
        buf_write_q <= (buf_write_q == BUF_PTR_W'(BUFFER_LINES - 1)) ? '0 : buf_write_q + 1'b1;
      end
      if (buf_pop) begin
        buf_read_q <= (buf_read_q == BUF_PTR_W'(BUFFER_LINES - 1)) ? '0 : buf_read_q + 1'b1;
      end
      buf_count_q <= buf_count_q + BUF_COUNT_W'(buf_push) - BUF_COUNT_W'(buf_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (buf_push) begin
      buffer_q[buf_write_q] <= bank_data_i[return_bank_q&BANK_W'(NUM_BANKS-1)];
    end
  end

  // First fill: all requested bursts committed and no room for the next.
  // It also waits for the line buffer to top up, so that the first line
  // reads after dispatch do not meet a bank busy with another fill.
  // It waits for the decode ahead as well, because no burst is asked for
  // once it is complete, and a first step beyond the lines of one ring
  // would then never be reached.
  assign buf_settled = (buf_count_q == BUF_COUNT_W'(BUFFER_LINES))
                       || ((commit_q == read_q) && !issue_q && !return_q);
  assign fill_cond   = active_q && list_empty && buf_settled && !decode_wait_i
                       && ((left_q == '0) || (beats_ok_q && (credit < (PTR_W + 1)'(beats_q))));

  // Status, with one bus error per job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_done_q     <= 1'b0;
      error_seen_q    <= 1'b0;
      bus_error_q     <= 1'b0;
      ecc_error_q     <= 1'b0;
      ecc_corrected_q <= 1'b0;
    end else begin
      fill_done_q     <= !clear && (fill_done_q || fill_cond);
      error_seen_q    <= !clear && (error_seen_q || error_i);
      bus_error_q     <= !clear && error_i && !error_seen_q;
      ecc_error_q     <= take_bad;
      ecc_corrected_q <= take_corrected;
    end
  end

  assign status_o.first_fill_done = fill_done_q;
  assign status_o.committed       = committed_q;
  assign status_o.bus_error       = bus_error_q;
  assign status_o.discard_busy    = discard_busy_i;
  assign status_o.ecc_error       = ecc_error_q;
  assign status_o.ecc_corrected   = ecc_corrected_q;

`ifdef SGI_ASSERTIONS_ON
  logic                  pass_taken;
  logic [     PTR_W-1:0] uncommitted;
  logic [     PTR_W-1:0] unread;
  logic [    RING_W-1:0] write_offset;
  logic [      LIST_W:0] listed;
  logic [    LIST_W-1:0] done_offset;
  logic [RING_LINES-1:0] written_q;
  logic [RING_LINES-1:0] alloc_lines;

  assign uncommitted = alloc_q - commit_q;
  assign unread = commit_q - read_q;
  assign write_offset = write_ring_i - commit_q[RING_W-1:0];
  assign listed = tail_q - head_q;
  assign done_offset = done_entry_i - head_q[LIST_W-1:0];

  // Lines written since their allocation in this job
  always_comb begin
    for (int i = 0; i < RING_LINES; i++) begin
      alloc_lines[i] = alloc_i && (PTR_W'(RING_W'(i) - alloc_q[RING_W-1:0]) < PTR_W'(beats_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else begin
      written_q <= written_q & ~alloc_lines;
      if (write_i) begin
        written_q[write_ring_i] <= 1'b1;
      end
    end
  end

  // Every line of the job read from the ring and taken
  assign pass_taken = active_q && (left_q == '0) && list_empty && (read_q == commit_q)
                      && !issue_q && !return_q && (buf_count_q == '0);

  // Note a job exit until the next start
  logic flushed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flushed_q <= 1'b1;
    end else if (start_i) begin
      flushed_q <= 1'b0;
    end else if (flush_i) begin
      flushed_q <= 1'b1;
    end
  end
`endif

  // Ring pointers: read <= commit <= alloc, and the credit never negative
  `SGI_ASSERT(ring_used_a, 32'(used) <= RING_LINES)
  `SGI_ASSERT(ring_order_a, unread <= used)
  `SGI_ASSERT(credit_positive_a, !credit[PTR_W])
  `SGI_ASSERT(alloc_credit_a, alloc_i && !clear |-> credit >= (PTR_W + 1)'(beats_q))
  `SGI_ASSERT(alloc_requested_a, alloc_i |-> req_q)
  `SGI_ASSERT(alloc_beats_a, alloc_i |-> beats_q != '0 && PROG_LINES_W'(beats_q) <= left_q)

  // In-order list
  `SGI_ASSERT(list_size_a, 32'(listed) <= LIST_DEPTH)
  `SGI_ASSERT(list_lines_a, list_empty |-> uncommitted == '0)
  `SGI_ASSERT(done_listed_a, done_i && !clear |-> (LIST_W + 1)'(done_offset) < listed)
  `SGI_ASSERT(done_once_a, done_i && !clear |-> !done_q[done_entry_i])

  // Writes land only in lines allocated and not yet committed
  `SGI_ASSERT(write_allocated_a, write_i && !clear |-> PTR_W'(write_offset) < uncommitted)

  // Reads and delivery
  `SGI_ASSERT(read_granted_a, read_gnt_i |-> read_req_o)

  // Commit rule: no line is read before its beat is in the RAM
  `SGI_ASSERT(read_written_a, read_gnt_i && !clear |-> written_q[read_q[RING_W-1:0]])

  // An uncorrectable line ends the job's reads and never enters the buffer
  `SGI_ASSERT(bad_line_kept_out_a, take_bad |=> buf_count_q == $past
                                   (buf_count_q - BUF_COUNT_W'(buf_pop)))
  `SGI_ASSERT(stopped_no_push_a, stopped_q |-> !buf_push && !read_req_o)
  `SGI_ASSERT(stopped_no_alloc_a, stopped_q |-> !req_q)
  `SGI_ASSERT(stopped_sticky_a, stopped_q && !clear |=> stopped_q)
  `SGI_ASSERT(ecc_flags_a, take |-> !(line_corrected && line_bad))
  `SGI_ASSERT(buffer_room_a, buf_push |-> 32'(buf_count_q) < BUFFER_LINES)
  `SGI_ASSERT(committed_step_a, !clear |=> committed_q >= $past(committed_q))
  `SGI_ASSERT(fill_sticky_a, fill_done_q && !clear |=> fill_done_q)

  // A complete first fill asks for no further burst before RUN, so that no
  // reserved ID is still held when the job is dispatched
  `SGI_ASSERT(filled_no_request_a, fill_done_q && fill_i && !run_i && !clear |-> !req_q)
  `SGI_ASSERT(line_stable_a, line_valid_o && !line_ready_i && !clear |=> line_valid_o && $stable
                             (line_data_o))
  `SGI_ASSERT_KNOWN(line_valid_known_a, line_valid_o)

  // A pass frees every line it reads, so its flush after the last line
  // discards nothing. Reads of an earlier job can still be outstanding behind
  // an empty program, which asks for nothing.
  `SGI_ASSERT(pass_line_taken_a, verify_i && line_valid_o && !clear |-> line_ready_i)
  `SGI_ASSERT(pass_flush_clean_a,
              verify_i && flush_i && pass_taken && !discard_busy_i |=> !discard_busy_i)
  `SGI_ASSERT(line_data_known_a, line_valid_o |-> !$isunknown(line_data_o))

  // Nothing runs for a channel after its job exit: no burst is asked for or
  // returns, no ring line is read and no line or event is shown
  `SGI_ASSERT(
      flushed_quiet_a,
      flushed_q |-> !req_q && !write_i && !done_i && !read_req_o && !issue_q && !return_q && !line_valid_o && (committed_q == '0) && !bus_error_q && !ecc_error_q)

  // A start and a flush in one cycle keep nothing of the old job. They meet
  // when a job is restarted, and when a pass ends in its entry cycle, where
  // the channel then raises no class line, so nothing is asked for.
  `SGI_ASSERT(
      start_flush_empty_a,
      start_i && flush_i |=> !req_q && (used == '0) && list_empty && !issue_q && !return_q && !line_valid_o && (committed_q == '0))
  `SGI_ASSERT(classless_no_request_a, !(fill_i || verify_i || run_i) |=> !req_q)

endmodule
