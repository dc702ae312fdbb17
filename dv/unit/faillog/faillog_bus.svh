// AXI4 write memory with back-pressure, response delay and errors

typedef bit [AXI_DATA_W-1:0] rec_bits_t;

typedef struct {
  longint unsigned addr;
  int unsigned     beats;
  int unsigned     index;
} bus_aw_t;

typedef struct {
  rec_bits_t data;
  bit        last;
} bus_beat_t;

typedef struct {
  int unsigned     index;
  longint unsigned due;
  bit [1:0]        resp;
} bus_b_t;

class faillog_bus;
  faillog_knobs          knobs;

  // Ready state and forced stalls
  int unsigned           aw_stall_left;
  int unsigned           w_stall_left;
  int unsigned           b_stall_left;
  bit                    hold_aw;
  bit                    hold_w;
  bit                    hold_b;
  bit                    aw_ready;
  bit                    w_ready;
  bit                    b_valid;
  bit              [1:0] b_resp;

  // Accepted traffic
  bus_aw_t               aw_queue              [$];
  bus_beat_t             beat_queue            [$];
  bus_b_t                b_queue               [$];
  int unsigned           aw_count;
  rec_bits_t             mem[longint unsigned];

  // Protocol errors seen by the memory
  string                 problems              [$];
  longint unsigned       w_stalled_cycles;

  function new(faillog_knobs knobs);
    this.knobs = knobs;
    reset();
  endfunction

  function void reset();
    clear_stalls();
    aw_ready = 1'b0;
    w_ready  = 1'b0;
    b_valid  = 1'b0;
    b_resp   = 2'b00;
    aw_queue.delete();
    beat_queue.delete();
    b_queue.delete();
    aw_count = 0;
  endfunction

  // End the stalls of an earlier phase
  function void clear_stalls();
    aw_stall_left = 0;
    w_stall_left  = 0;
    b_stall_left  = 0;
  endfunction

  // Start long stalls at random
  function void start_stalls();
    if ((aw_stall_left == 0) && ($urandom_range(999) < knobs.stall_permille)) begin
      aw_stall_left = $urandom_range(knobs.stall_max, knobs.stall_min);
    end
    if ((w_stall_left == 0) && ($urandom_range(999) < knobs.stall_permille)) begin
      w_stall_left = $urandom_range(knobs.stall_max, knobs.stall_min);
    end
    if ((b_stall_left == 0) && ($urandom_range(999) < knobs.stall_permille)) begin
      b_stall_left = $urandom_range(knobs.stall_max, knobs.stall_min) / 4;
    end
  endfunction

  // Choose this cycle's ready and response signals
  function void drive(longint unsigned cycle);
    start_stalls();
    aw_ready = !hold_aw && (aw_stall_left == 0) && ($urandom_range(99) < knobs.aw_ready_percent);
    w_ready  = !hold_w && (w_stall_left == 0) && ($urandom_range(99) < knobs.w_ready_percent);
    if (aw_stall_left != 0) aw_stall_left--;
    if (w_stall_left != 0) w_stall_left--;
    if (b_stall_left != 0) b_stall_left--;

    // Present the oldest response once it is due; it stays until taken
    if (!b_valid && (b_queue.size() != 0) && !hold_b && (b_stall_left == 0) &&
        (b_queue[0].due <= cycle)) begin
      b_valid = 1'b1;
      b_resp  = b_queue[0].resp;
    end
  endfunction

  function bit w_stalled();
    return hold_w || (w_stall_left != 0);
  endfunction

  function void accept_aw(longint unsigned addr, int unsigned beats);
    bus_aw_t aw;
    aw.addr  = addr;
    aw.beats = beats;
    aw.index = aw_count;
    aw_count++;
    aw_queue.push_back(aw);
  endfunction

  function void accept_w(rec_bits_t data, bit last);
    bus_beat_t beat;
    beat.data = data;
    beat.last = last;
    beat_queue.push_back(beat);
  endfunction

  // Pair the beats with their address; returns the records of a finished burst
  function bit complete(longint unsigned cycle, output int unsigned index,
                        output rec_bits_t records[$], output bit [1:0] resp);
    bus_aw_t aw;
    bus_b_t  b;
    records.delete();
    index = 0;
    resp  = 2'b00;
    if ((aw_queue.size() == 0) || (beat_queue.size() < aw_queue[0].beats)) begin
      return 1'b0;
    end
    aw = aw_queue.pop_front();
    for (int unsigned i = 0; i < aw.beats; i++) begin
      bus_beat_t beat = beat_queue.pop_front();
      if (beat.last != (i == aw.beats - 1)) begin
        problems.push_back(
            $sformatf("burst %0d: WLAST %0b on beat %0d of %0d", aw.index, beat.last, i, aw.beats));
      end
      records.push_back(beat.data);
    end

    // Answer with an error now and then; only good bursts reach the memory
    if ($urandom_range(999) < knobs.b_error_permille) begin
      resp = $urandom_range(1) ? 2'b10 : 2'b11;
    end else begin
      for (int unsigned i = 0; i < aw.beats; i++) begin
        mem[aw.addr+16*i] = records[i];
      end
    end
    b.index = aw.index;
    b.due   = cycle + $urandom_range(knobs.b_latency_max, knobs.b_latency_min);
    b.resp  = resp;
    b_queue.push_back(b);
    index = aw.index;
    return 1'b1;
  endfunction

  // A response handed over; returns its burst
  function bus_b_t take_b();
    bus_b_t b = b_queue.pop_front();
    b_valid = 1'b0;
    return b;
  endfunction

  // Nothing accepted is still waiting
  function bit idle();
    return (aw_queue.size() == 0) && (beat_queue.size() == 0) && (b_queue.size() == 0) && !b_valid;
  endfunction
endclass
