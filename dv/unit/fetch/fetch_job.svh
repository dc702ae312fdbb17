// Jobs, bursts and traffic settings

typedef class fetch_job;

// Settings of the memory and the consumers
class fetch_knobs;
  int unsigned lat_min            = 100;
  int unsigned lat_max            = 300;
  int unsigned arready_percent    = 80;
  int unsigned rgap_percent       = 10;
  int unsigned stick_percent      = 50;
  bit          lockstep           = 1'b0;
  int unsigned error_permille     = 0;
  int unsigned ready_percent      = 70;
  int unsigned prep_lines_max     = 6;
  int unsigned period             = 0;
  int unsigned abort_percent      = 0;
  int unsigned late_abort_percent = 30;
  int unsigned arm_max            = 20;
  int unsigned idle_max           = 30;
  bit          ar_block           = 1'b0;
  // Jobs given a decode wait at random, and its longest time in cycles
  int unsigned decode_wait_percent = 0;
  int unsigned decode_wait_max     = 2000;
  // Levels drop in the exit cycle (0), the cycle after (1), or either (-1)
  int          exit_drop          = -1;
endclass

// One read burst as the memory sees it
class fetch_burst;
  fetch_job          job;
  int unsigned       serial;
  int unsigned       id;
  line_addr_t        line;
  int unsigned       len;
  int unsigned       beat;
  longint            ready_cycle;
  longint            ar_cycle;
  longint            present_cycle;
  longint            last_cycle;
  longint            last_release;
  int                error_beat    = -1;
  logic        [1:0] error_resp;
  bit                error;
  bit                done;
  bit                hold;
  bit                hold_last;
endclass

// One job of one channel, with what the checker has seen of it
class fetch_job;
  static int unsigned serials;

  rand int unsigned   word_offset;
  rand int unsigned   page_offset;
  rand int unsigned   len_words;

  int unsigned        serial;
  int unsigned        channel;
  line_addr_t         first_line;
  addr_t              base;
  int unsigned        nlines;

  // Progress
  bit                 started;
  bit                 flushed;
  bit                 dead;
  longint             start_cycle;
  longint             flush_cycle;
  int unsigned        ar_lines;
  int unsigned        delivered;
  longint             taken_cycle;
  int unsigned        committed_seen;
  int unsigned        in_flight;
  int unsigned        prefix_lines;
  int unsigned        prefix_index;
  longint             prefix_cycle;
  fetch_burst         bursts         [$];
  bit                 fill_done_seen;
  longint             fill_done_cycle;
  longint             run_cycle      = -1;
  bit                 error_sent;
  longint             error_cycle;
  bit                 bus_error_seen;
  bit                 verify;
  bit                 matched;
  bit                 ecc_bad;
  int unsigned        ecc_bad_index;
  bit                 ecc_error_seen;
  longint             ecc_error_cycle;
  longint             wait_fall_cycle     = -1;
  int unsigned        wait_fall_delivered;
  int unsigned        wait_fall_requested;
  bit                 wait_drained;

  // Directives for the memory
  bit                 hold_bursts;
  bit                 hold_last;
  int unsigned        force_errors;
  bit                 error_last;
  bit                 error_first;
  bit                 abort_late;

  // Decode wait in the fill class from the start, for a number of cycles or
  // until the consumer has taken a number of lines, with the consumer taking
  // lines at random meanwhile
  int unsigned        decode_wait_cycles;
  int unsigned        decode_wait_lines;
  int unsigned        wait_take_percent   = 50;

  constraint c_range {
    word_offset < 4;
    page_offset < PAGE_LINES;
    len_words < (1 << (PROG_LEN_W - 2));
  }

  function new();
    serial = serials++;
  endfunction

  // Place the program at a page, with its line offset and word offset
  function void place(longint unsigned page);
    first_line = line_addr_t'(page * PAGE_LINES + page_offset);
    base       = {first_line, LINE_OFF_W'(word_offset * 4)};
    nlines     = (len_words == 0) ? 0 : (word_offset + len_words + 3) / 4;
  endfunction

  // A new job on the same program, as the admission's refetch after a pass
  function fetch_job same_program();
    fetch_job job;
    job             = new();
    job.word_offset = word_offset;
    job.page_offset = page_offset;
    job.len_words   = len_words;
    job.first_line  = first_line;
    job.base        = base;
    job.nlines      = nlines;
    return job;
  endfunction

  // Bursts of the whole program: 16 beats at most, none across 4 KB
  function int unsigned burst_count();
    int unsigned count;
    int unsigned done;
    int unsigned room;
    int unsigned len;
    count = 0;
    done  = 0;
    while (done < nlines) begin
      room = PAGE_LINES - int'((first_line + line_addr_t'(done)) % PAGE_LINES);
      len  = MAX_BURST_BEATS;
      if (nlines - done < len) len = nlines - done;
      if (room < len) len = room;
      done += len;
      count++;
    end
    return count;
  endfunction

  function bit decode_waits();
    return (decode_wait_cycles != 0) || (decode_wait_lines != 0);
  endfunction

  function int unsigned len_bytes();
    return len_words * 4;
  endfunction

  function int unsigned pages();
    return (page_offset + nlines + PAGE_LINES - 1) / PAGE_LINES;
  endfunction

  // Next burst of the program: 16 beats, the lines left or the page
  function int unsigned next_len();
    int unsigned left;
    int unsigned room;
    int unsigned len;
    left = nlines - ar_lines;
    room = PAGE_LINES - int'((first_line + line_addr_t'(ar_lines)) % PAGE_LINES);
    len  = MAX_BURST_BEATS;
    if (left < len) len = left;
    if (room < len) len = room;
    return len;
  endfunction

  function line_addr_t next_line();
    return first_line + line_addr_t'(ar_lines);
  endfunction

  function void add_burst(fetch_burst burst);
    bursts.push_back(burst);
    ar_lines += burst.len;
    in_flight++;
  endfunction

  // Count the lines of the leading bursts that returned whole and without error
  function void finish_burst(longint cycle);
    in_flight--;
    while ((prefix_index < bursts.size()) && bursts[prefix_index].done
           && !bursts[prefix_index].error) begin
      prefix_lines += bursts[prefix_index].len;
      prefix_index++;
      prefix_cycle = cycle;
    end
  endfunction

  function int unsigned outstanding();
    return in_flight;
  endfunction

  function string name();
    return $sformatf("job %0d (channel %0d, base 0x%0h, %0d lines)", serial, channel, base, nlines);
  endfunction
endclass
