// AXI4 read memory model

class fetch_mem;
  fetch_knobs            knobs;
  mailbox #(fetch_burst) ar_box;
  fetch_burst            active       [        $];
  fetch_burst            by_id        [NUM_SLOTS];
  fetch_burst            previous;
  fetch_burst            urgent;
  int unsigned           bursts_taken;
  int unsigned           beats_sent;
  int unsigned           errors_sent;

  function new(fetch_knobs knobs);
    this.knobs = knobs;
    ar_box     = new();
  endfunction

  // Drop everything, as a reset of the interconnect does
  function void reset();
    fetch_burst burst;
    while (ar_box.try_get(
        burst
    )) begin
    end
    active.delete();
    foreach (by_id[i]) by_id[i] = null;
    previous = null;
    urgent   = null;
  endfunction

  function bit arready();
    if (knobs.ar_block) return 1'b0;
    return $urandom_range(99) < knobs.arready_percent;
  endfunction

  // Take the bursts of accepted ARs and give each its latency and error
  function void take(longint cycle);
    fetch_burst burst;
    while (ar_box.try_get(
        burst
    )) begin
      burst.ready_cycle   = cycle + longint'($urandom_range(knobs.lat_max, knobs.lat_min));
      burst.hold          = burst.job.hold_bursts;
      burst.hold_last     = burst.job.hold_last;
      burst.job.hold_last = 1'b0;
      if ((burst.job.force_errors != 0) || ($urandom_range(999) < knobs.error_permille)) begin
        burst.error_beat = burst.job.error_last ? int'(burst.len - 1) :
            burst.job.error_first ? 0 : int'($urandom_range(burst.len - 1));
        burst.error_resp = $urandom_range(1) ? 2'b10 : 2'b11;
        if (burst.job.force_errors != 0) burst.job.force_errors--;
      end
      burst.serial = bursts_taken;
      by_id[burst.id] = burst;
      active.push_back(burst);
      bursts_taken++;
    end
  endfunction

  function bit can_send(fetch_burst burst, longint cycle);
    if (burst.hold || (burst.ready_cycle > cycle)) return 1'b0;
    if ((burst.beat == burst.len - 1) && (burst.hold_last || (burst.last_release > cycle))) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Choose the burst of the next beat: random interleaving, or lockstep,
  // which serves the ready bursts one beat each in turn, oldest first
  function fetch_burst pick(longint cycle);
    fetch_burst ready  [$];
    fetch_burst chosen;
    foreach (active[i]) begin
      if (can_send(active[i], cycle)) ready.push_back(active[i]);
    end
    if (ready.size() == 0) return null;
    if ((urgent != null) && can_send(urgent, cycle)) return urgent;
    if (knobs.lockstep) begin
      chosen = null;
      foreach (ready[i]) begin
        if ((previous != null) && (ready[i].serial > previous.serial)
            && ((chosen == null) || (ready[i].serial < chosen.serial))) begin
          chosen = ready[i];
        end
      end
      if (chosen == null) begin
        chosen = ready[0];
        foreach (ready[i]) begin
          if (ready[i].serial < chosen.serial) chosen = ready[i];
        end
      end
      return chosen;
    end
    if ($urandom_range(99) < knobs.rgap_percent) return null;
    if ((previous != null) && can_send(
            previous, cycle
        ) && !previous.done && ($urandom_range(
            99
        ) < knobs.stick_percent)) begin
      return previous;
    end
    return ready[$urandom_range(ready.size()-1)];
  endfunction

  function line_t beat_data(fetch_burst burst);
    line_t value;
    value = line_value(burst.line + line_addr_t'(burst.beat));
    return (burst.beat == burst.error_beat) ? ~value : value;
  endfunction

  function logic [1:0] beat_resp(fetch_burst burst);
    return (burst.beat == burst.error_beat) ? burst.error_resp : 2'b00;
  endfunction

  // Step a beat that was accepted; the burst ends with its last beat
  function void sent(fetch_burst burst);
    if (burst.beat == burst.error_beat) begin
      burst.error = 1'b1;
      errors_sent++;
    end
    burst.beat++;
    beats_sent++;
    previous = burst;
    if (burst.beat == burst.len) begin
      burst.done = 1'b1;
      if (urgent == burst) urgent = null;
      by_id[burst.id] = null;
      foreach (active[i]) begin
        if (active[i] == burst) begin
          active.delete(i);
          break;
        end
      end
    end
  endfunction

  function bit idle();
    return active.size() == 0;
  endfunction
endclass
