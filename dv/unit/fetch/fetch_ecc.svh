// Ring RAM scoreboard and ECC checks

localparam int unsigned CHAN_ROWS = RING_LINES / NUM_BANKS;
localparam int unsigned CHECK_BITS = ECC_HALVES * ECC_CHECK_W;

typedef logic [CHECK_BITS-1:0] line_check_t;

// One enabled cycle of a bank, sampled at the clock edge
typedef struct {
  longint                 cycle;
  int unsigned            bank;
  bit                     write;
  int unsigned            row;
  line_t                  data;
  logic [CHECK_RAM_W-1:0] check;
  bit                     ports_match;
} ram_access_t;

typedef enum {
  FLIP_STORED,
  FLIP_NEXT_WRITE
} flip_kind_e;

// A request to a RAM model, and the cycle whose closing edge it acts on
typedef struct {
  flip_kind_e  kind;
  int unsigned bank;
  bit          check_ram;
  int unsigned row;
  line_t       mask;
  longint      cycle;
} ram_flip_t;

// Filled by the testbench module
ram_access_t ram_accesses[$];
ram_flip_t   ram_requests[$];
ram_flip_t   ram_flips[$];

// A line read from a bank, checked in the cycle it reaches its channel
typedef struct {
  longint      grant;
  int unsigned bank;
  int unsigned row;
  int unsigned channel;
  int unsigned index;
  line_t       data;
  line_check_t check;
  bit          alternate;
  line_t       alt_data;
  line_check_t alt_check;
  bit          written;
  longint      write_cycle;
} ring_read_t;

typedef struct {
  bit          any;
  bit          corrected;
  bit          uncorrectable;
  line_t       data;
  line_check_t syndrome;
} line_decode_t;

class fetch_ecc_board;
  fetch_checker     check;

  // Stored contents of every bank row, as the RAM models hold them
  line_t            stored_data    [NUM_BANKS][BANK_ROWS];
  line_check_t      stored_check   [NUM_BANKS][BANK_ROWS];
  bit               written        [NUM_BANKS][BANK_ROWS];
  longint           write_cycle    [NUM_BANKS][BANK_ROWS];
  bit               next_armed     [NUM_BANKS][2];
  int unsigned      next_row       [NUM_BANKS][2];
  line_t            next_mask      [NUM_BANKS][2];

  // Reads on their way to the channels, and the channel state
  ring_read_t       reads          [$];
  longint           last_clear     [NUM_CHANNELS];
  bit               cleared_at     [NUM_CHANNELS][longint];
  bit               stopped        [NUM_CHANNELS];
  longint           stop_take      [NUM_CHANNELS];
  int unsigned      taken          [NUM_CHANNELS];

  // Injection as driven, and the pulses seen
  ecc_inject_t      inject_driven  [longint];
  bit               applied_at     [longint];
  bit               applied_write  [longint];
  int unsigned      write_channel  [longint];

  // What was checked
  int unsigned      writes_checked;
  int unsigned      reads_checked;
  int unsigned      strict_takes;
  int unsigned      clear_drops;
  int unsigned      stopped_drops;
  int unsigned      corrected_data;
  int unsigned      corrected_check;
  int unsigned      corrected_both;
  int unsigned      uncorrectable;
  int unsigned      multi_bank;
  int unsigned      multi_bank_mixed;
  int unsigned      inject_one;
  int unsigned      inject_two;
  int unsigned      flips_done;
  longint           margin_min = 1000000;

  function new(fetch_checker check);
    this.check = check;
    foreach (last_clear[c]) last_clear[c] = -100;
  endfunction

  // Decode a stored line with the reference model
  function automatic line_decode_t decode_line(line_t data, line_check_t check_bits);
    line_decode_t result;
    decode_t      half;
    bit           bad;
    result.any = 1'b0;
    bad        = 1'b0;
    result.corrected = 1'b0;
    for (int h = 0; h < ECC_HALVES; h++) begin
      half = ecc_model_pkg::decode(data[64*h+:64], check_bits[8*h+:8]);
      result.data[64*h+:64]    = half.data;
      result.syndrome[8*h+:8] = half.syndrome;
      if (half.corrected) result.corrected = 1'b1;
      if (half.uncorrectable) bad = 1'b1;
    end
    result.uncorrectable = bad;
    if (bad) result.corrected = 1'b0;
    result.any = result.corrected || result.uncorrectable;
    return result;
  endfunction

  function automatic int unsigned row_channel(int unsigned row);
    return row / CHAN_ROWS;
  endfunction

  function automatic int unsigned ring_index(int unsigned bank, int unsigned row);
    return (row % CHAN_ROWS) * NUM_BANKS + bank;
  endfunction

  // Both halves of a row decode clean and nothing waits to flip it
  function automatic bit row_clean(int unsigned bank, int unsigned row);
    line_decode_t result;
    if (!written[bank][row]) return 1'b0;
    result = decode_line(stored_data[bank][row], stored_check[bank][row]);
    if (result.syndrome != '0) return 1'b0;
    foreach (next_armed[bank][r]) begin
      if (next_armed[bank][r] && (next_row[bank][r] == row)) return 1'b0;
    end
    foreach (ram_requests[i]) begin
      if ((ram_requests[i].bank == bank) && (ram_requests[i].row == row)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // The channel's start or exit pulse, and a reset of the block
  function void clear(int c, longint cycle);
    last_clear[c]         = cycle;
    cleared_at[c][cycle]  = 1'b1;
    stopped[c]            = 1'b0;
    taken[c]              = 0;
  endfunction

  function void reset(longint cycle);
    foreach (last_clear[c]) clear(c, cycle);
    reads.delete();
  endfunction

  function void note_inject(longint cycle, ecc_inject_t inject);
    inject_driven[cycle] = inject;
    if (inject_driven.exists(cycle - 16)) inject_driven.delete(cycle - 16);
  endfunction

  // Take the flips and RAM cycles of every closed cycle before now
  function void take_ram(longint now);
    ram_flip_t   stored_flips[$];
    ram_access_t access;
    longint      cycle;
    while ((ram_flips.size() != 0) || (ram_accesses.size() != 0)) begin
      cycle = (ram_flips.size() != 0) ? ram_flips[0].cycle : ram_accesses[0].cycle;
      if ((ram_accesses.size() != 0) && (ram_accesses[0].cycle < cycle)) cycle = ram_accesses[0].cycle;
      if (cycle >= now) break;

      // Arm next-write flips first, and hold the stored flips of the edge
      stored_flips.delete();
      while ((ram_flips.size() != 0) && (ram_flips[0].cycle == cycle)) begin
        if (ram_flips[0].kind == FLIP_NEXT_WRITE) begin
          next_armed[ram_flips[0].bank][ram_flips[0].check_ram] = 1'b1;
          next_row[ram_flips[0].bank][ram_flips[0].check_ram]   = ram_flips[0].row;
          next_mask[ram_flips[0].bank][ram_flips[0].check_ram]  = ram_flips[0].mask;
        end else begin
          stored_flips.push_back(ram_flips[0]);
        end
        flips_done++;
        void'(ram_flips.pop_front());
      end
      while ((ram_accesses.size() != 0) && (ram_accesses[0].cycle == cycle)) begin
        access = ram_accesses.pop_front();
        if (access.write) write(access, stored_flips);
        else read(access, stored_flips);
      end

      // A write at the same edge wins over a stored flip
      foreach (stored_flips[i]) apply_stored(stored_flips[i]);
    end

    // Check that the pulse of the cycle before came with a bank write
    if (applied_at.exists(now - 1) && !applied_write.exists(now - 1)) begin
      check.fail($sformatf("ECC injection applied in cycle %0d, which wrote no bank", now - 1));
    end
  endfunction

  function void apply_stored(ram_flip_t flip);
    if (flip.check_ram) begin
      stored_check[flip.bank][flip.row] ^= line_check_t'(flip.mask);
    end else begin
      stored_data[flip.bank][flip.row] ^= flip.mask;
    end
  endfunction

  // A bank write: check bits of the model, or the armed injection
  function void write(ram_access_t access, ref ram_flip_t stored_flips[$]);
    line_check_t  syndrome;
    line_check_t  expected;
    ecc_inject_t  inject;
    int unsigned  channel;
    writes_checked++;
    channel = row_channel(access.row);
    write_channel[access.cycle] = channel;
    if (write_channel.exists(access.cycle - 20000)) write_channel.delete(access.cycle - 20000);
    if (!access.ports_match) begin
      check.fail($sformatf("bank %0d row %0d: data and check RAMs not written together", access.bank,
                           access.row));
    end
    if (access.check[CHECK_RAM_W-1:CHECK_BITS] !== '0) begin
      check.fail($sformatf("bank %0d row %0d: check word %h has unused bits set", access.bank,
                           access.row, access.check));
    end
    for (int h = 0; h < ECC_HALVES; h++) begin
      syndrome[8*h+:8] = ecc_model_pkg::syndrome(access.data[64*h+:64], access.check[8*h+:8]);
    end
    if (applied_at.exists(access.cycle)) begin
      applied_write[access.cycle] = 1'b1;
      inject = inject_driven.exists(access.cycle - 1) ? inject_driven[access.cycle-1] : '0;
      expected = '0;
      expected[8*inject.codeword+:8] = column(inject.position0) ^
          (inject.two ? column(inject.position1) : 8'h00);
      if (inject.two) inject_two++;
      else inject_one++;
      if (channel != int'(inject.channel)) begin
        check.fail($sformatf("ECC injection for channel %0d applied to row %0d of channel %0d",
                             inject.channel, access.row, channel));
      end
      if (syndrome !== expected) begin
        check.fail($sformatf("injected write to bank %0d row %0d has syndrome %h, expected %h",
                             access.bank, access.row, syndrome, expected));
      end
    end else if (syndrome !== '0) begin
      check.fail($sformatf("write to bank %0d row %0d: data %h check %h, syndrome %h by the model",
                           access.bank, access.row, access.data, access.check, syndrome));
    end

    // Store, with any flip armed for this row
    stored_data[access.bank][access.row]  = access.data;
    stored_check[access.bank][access.row] = line_check_t'(access.check);
    for (int r = 0; r < 2; r++) begin
      if (next_armed[access.bank][r] && (next_row[access.bank][r] == access.row)) begin
        if (r == 1) begin
          stored_check[access.bank][access.row] ^= line_check_t'(next_mask[access.bank][r]);
        end else begin
          stored_data[access.bank][access.row] ^= next_mask[access.bank][r];
        end
        next_armed[access.bank][r] = 1'b0;
      end
    end
    written[access.bank][access.row]     = 1'b1;
    write_cycle[access.bank][access.row] = access.cycle;
    for (int i = stored_flips.size() - 1; i >= 0; i--) begin
      if ((stored_flips[i].bank == access.bank) && (stored_flips[i].row == access.row)) begin
        stored_flips.delete(i);
      end
    end
  endfunction

  // A line read: remember what it holds, and what it holds after a flip at
  // the same edge, whose order against the read is not defined
  function void read(ram_access_t access, ref ram_flip_t stored_flips[$]);
    ring_read_t item;
    if (!access.ports_match) begin
      check.fail($sformatf("bank %0d row %0d: data and check RAMs not read together", access.bank,
                           access.row));
    end
    item.grant       = access.cycle;
    item.bank        = access.bank;
    item.row         = access.row;
    item.channel     = row_channel(access.row);
    item.index       = ring_index(access.bank, access.row);
    item.data        = stored_data[access.bank][access.row];
    item.check       = stored_check[access.bank][access.row];
    item.written     = written[access.bank][access.row];
    item.write_cycle = write_cycle[access.bank][access.row];
    item.alternate   = 1'b0;
    item.alt_data    = item.data;
    item.alt_check   = item.check;
    foreach (stored_flips[i]) begin
      if ((stored_flips[i].bank == access.bank) && (stored_flips[i].row == access.row)) begin
        item.alternate = 1'b1;
        if (stored_flips[i].check_ram) item.alt_check ^= line_check_t'(stored_flips[i].mask);
        else item.alt_data ^= stored_flips[i].mask;
      end
    end
    reads.push_back(item);
  endfunction

  function automatic bit same_event(ecc_event_t seen, line_decode_t expected, int unsigned row);
    if (!expected.any) return !seen.corrected && !seen.uncorrectable;
    return (seen.corrected === expected.corrected) && (seen.uncorrectable === expected.uncorrectable)
        && (seen.row === BANK_ROW_W'(row)) && (seen.syndrome === expected.syndrome);
  endfunction

  // Events and status pulses of this cycle, from the lines that reached
  // their channels in the cycle before
  function void check_events(longint now, ecc_event_t events[NUM_BANKS],
                             fetch_status_t status[NUM_CHANNELS], fetch_job current[NUM_CHANNELS]);
    ring_read_t   item;
    line_decode_t expected;
    line_decode_t other;
    bit           have       [NUM_BANKS];
    bit           lenient    [NUM_BANKS];
    line_decode_t want       [NUM_BANKS];
    line_decode_t want_other [NUM_BANKS];
    int unsigned  row        [NUM_BANKS];
    bit           corrected  [NUM_CHANNELS];
    bit           bad        [NUM_CHANNELS];
    int unsigned  count;
    bit           mixed;
    fetch_job     job;
    foreach (have[b]) have[b] = 1'b0;
    while ((reads.size() != 0) && (reads[0].grant + 3 <= now)) begin
      item = reads.pop_front();
      if (item.grant + 3 < now) continue;
      reads_checked++;

      // Drop a line returning in a clear cycle or after the job's uncorrectable line
      if (cleared_at[item.channel].exists(item.grant + 2)) begin
        clear_drops++;
        continue;
      end
      if (stopped[item.channel]) begin
        // Reads granted once the stop is registered are new reads
        if (item.grant >= stop_take[item.channel] + 2) begin
          check.fail($sformatf("channel %0d read ring line %0d in cycle %0d after its uncorrectable line in cycle %0d",
                               item.channel, item.index, item.grant, stop_take[item.channel]));
        end
        stopped_drops++;
        continue;
      end
      expected = decode_line(item.data, item.check);
      other    = decode_line(item.alt_data, item.alt_check);
      have[item.bank]       = 1'b1;
      row[item.bank]        = item.row;
      want[item.bank]       = expected;
      want_other[item.bank] = item.alternate ? other : expected;
      lenient[item.bank]    = cleared_at[item.channel].exists(item.grant)
          || cleared_at[item.channel].exists(item.grant + 1);
      if (lenient[item.bank]) continue;

      // Check that the line was written in this job, two cycles or more before its read
      strict_takes++;
      job = current[item.channel];
      if (!item.written || (item.write_cycle <= last_clear[item.channel])) begin
        check.fail($sformatf("channel %0d read bank %0d row %0d in cycle %0d, not written in this job",
                             item.channel, item.bank, item.row, item.grant));
      end else begin
        if (item.grant - item.write_cycle < margin_min) margin_min = item.grant - item.write_cycle;
        if (item.grant < item.write_cycle + 2) begin
          check.fail($sformatf("channel %0d read bank %0d row %0d in cycle %0d, written in cycle %0d",
                               item.channel, item.bank, item.row, item.grant, item.write_cycle));
        end
      end
      if (item.index != taken[item.channel] % RING_LINES) begin
        check.fail($sformatf("channel %0d read ring line %0d, its next is %0d", item.channel,
                             item.index, taken[item.channel] % RING_LINES));
      end
      if (item.alternate ? (events[item.bank].uncorrectable === 1'b1) : expected.uncorrectable) begin
        stopped[item.channel]   = 1'b1;
        stop_take[item.channel] = item.grant + 2;
        if (job != null) begin
          job.ecc_bad       = 1'b1;
          job.ecc_bad_index = taken[item.channel];
        end
      end else begin
        taken[item.channel]++;
      end
    end

    // Compare every bank's event
    count = 0;
    mixed = 1'b0;
    foreach (corrected[c]) begin
      corrected[c] = 1'b0;
      bad[c]       = 1'b0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ($isunknown({events[b].corrected, events[b].uncorrectable})) begin
        check.fail($sformatf("ECC event of bank %0d unknown", b));
        continue;
      end
      if (!have[b] || (!want[b].any && !want_other[b].any)) begin
        if (events[b].corrected || events[b].uncorrectable) begin
          check.fail($sformatf("ECC event of bank %0d (row %0d, syndrome %h) for no checked line", b,
                               events[b].row, events[b].syndrome));
        end
        continue;
      end
      if (!events[b].corrected && !events[b].uncorrectable && lenient[b]) continue;
      if (!same_event(events[b], want[b], row[b]) && !same_event(events[b], want_other[b], row[b]))
      begin
        check.fail($sformatf(
                   "ECC event of bank %0d: corrected %b uncorrectable %b row %0d syndrome %h, expected %b %b %0d %h",
                   b, events[b].corrected, events[b].uncorrectable, events[b].row,
                   events[b].syndrome, want[b].corrected, want[b].uncorrectable, row[b],
                   want[b].syndrome));
        continue;
      end
      if (!events[b].corrected && !events[b].uncorrectable) continue;
      count++;
      if (events[b].uncorrectable) begin
        uncorrectable++;
        mixed = 1'b1;
        bad[row_channel(events[b].row)] = 1'b1;
      end else begin
        corrected[row_channel(events[b].row)] = 1'b1;
        if ((events[b].syndrome[7:0] != '0) && (events[b].syndrome[15:8] != '0)) corrected_both++;
        if (($countones(events[b].syndrome[7:0]) > 1) || ($countones(events[b].syndrome[15:8]) > 1))
          corrected_data++;
        else corrected_check++;
      end
    end
    if (count > 1) begin
      multi_bank++;
      if (mixed) multi_bank_mixed++;
    end

    // Check the status pulses against the events
    foreach (corrected[c]) begin
      if ((status[c].ecc_corrected !== corrected[c]) || (status[c].ecc_error !== bad[c])) begin
        check.fail($sformatf("channel %0d shows ecc_corrected %b ecc_error %b, its events %b %b", c,
                             status[c].ecc_corrected, status[c].ecc_error, corrected[c], bad[c]));
      end
    end
  endfunction

  function void report();
    $display("ECC: %0d writes and %0d reads checked, %0d lines taken in order, %0d dropped at a clear,",
             writes_checked, reads_checked, strict_takes, clear_drops);
    $display("     %0d dropped after an uncorrectable line, %0d flips, corrected %0d data and %0d check,",
             stopped_drops, flips_done, corrected_data, corrected_check);
    $display("     %0d with both halves, %0d uncorrectable, %0d cycles with several banks (%0d mixed),",
             corrected_both, uncorrectable, multi_bank, multi_bank_mixed);
    $display("     %0d injections of one position and %0d of two, shortest write to read %0d cycles",
             inject_one, inject_two, margin_min);
  endfunction
endclass
