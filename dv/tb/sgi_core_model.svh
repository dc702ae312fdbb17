// Scan core and IEEE 1500 wrapper models

// Scan core: parallel chains and a capture function. A gate-level core
// replaces capture() and keeps the chain storage.
virtual class sgi_core_base;
  int chain_len  [$];
  bit chain      [$] [$];
  int fault_bit  [$];
  bit fault_value[$];

  pure virtual function void capture_function();
  pure virtual function sgi_core_base clone();

  function int num_chains();
    return chain_len.size();
  endfunction

  function int total_bits();
    int total = 0;
    foreach (chain_len[i]) total += chain_len[i];
    return total;
  endfunction

  function int max_len();
    int longest = 0;
    foreach (chain_len[i]) if (chain_len[i] > longest) longest = chain_len[i];
    return longest;
  endfunction

  function void set_lengths(int lengths[$]);
    chain_len = lengths;
    chain.delete();
    foreach (lengths[i]) begin
      bit row[$];
      repeat (lengths[i]) row.push_back(1'b0);
      chain.push_back(row);
    end
  endfunction

  function void copy_into(sgi_core_base other);
    other.chain_len = chain_len;
    other.chain = chain;
    other.fault_bit = fault_bit;
    other.fault_value = fault_value;
  endfunction

  // Flat bit j: chains in order, bit 0 of each chain first
  function bit get_flat(int j);
    foreach (chain_len[c]) begin
      if (j < chain_len[c]) return chain[c][j];
      j -= chain_len[c];
    end
    return 1'b0;
  endfunction

  function void set_flat(int j, bit value);
    foreach (chain_len[c]) begin
      if (j < chain_len[c]) begin
        chain[c][j] = value;
        return;
      end
      j -= chain_len[c];
    end
  endfunction

  function void capture();
    capture_function();
    foreach (fault_bit[i]) set_flat(fault_bit[i], fault_value[i]);
  endfunction

  function void add_fault(int flat_bit, bit value);
    fault_bit.push_back(flat_bit);
    fault_value.push_back(value);
  endfunction

  function void clear_faults();
    fault_bit.delete();
    fault_value.delete();
  endfunction

  // Chain c shifts one bit: in at the top, out of bit 0
  function bit shift_chain(int c, bit in_bit);
    bit out_bit;
    out_bit = chain[c][0];
    void'(chain[c].pop_front());
    chain[c].push_back(in_bit);
    return out_bit;
  endfunction

  function bit chain_out(int c);
    return chain[c][0];
  endfunction
endclass

// Behavioural core: a fixed mixing function of the loaded state
class sgi_core_behav extends sgi_core_base;
  int unsigned salt;

  function new(int unsigned salt = 1);
    this.salt = salt;
  endfunction

  virtual function void capture_function();
    bit old[$];
    int total;
    int j = 0;
    foreach (chain[c]) foreach (chain[c][i]) old.push_back(chain[c][i]);
    total = old.size();
    foreach (chain[c]) begin
      foreach (chain[c][i]) begin
        int a = (j * 7 + 3 + salt) % total;
        int b = (j * 13 + 5 + salt * 3) % total;
        chain[c][i] = old[j] ^ (old[a] & ~old[b]) ^ (((j + salt) % 3) == 0);
        j++;
      end
    end
  endfunction

  virtual function sgi_core_base clone();
    sgi_core_behav other = new(salt);
    copy_into(other);
    return other;
  endfunction
endclass

// Decompressor and space compactor of a compressed core, four chains on three lanes
class sgi_codec_model;
  // Bits of dcmp_o that the codec uses
  localparam int UPDATE = 0;
  localparam int ENABLE = 1;
  // Channel lanes on WPI and compactor lanes on WPO
  localparam int LANES = 3;

  bit [11:0] state;

  function sgi_codec_model clone();
    sgi_codec_model other = new();
    other.state = state;
    return other;
  endfunction

  // Phase shifter outputs p0 to p3 from the current state
  function bit [3:0] phase();
    return {
      state[3] ^ state[4] ^ state[8],
      state[2] ^ state[7] ^ state[10],
      state[1] ^ state[6] ^ state[11],
      state[0] ^ state[5] ^ state[9]
    };
  endfunction

  // Next state with the channel bits x0 to x2 injected
  function void advance(bit [2:0] x);
    bit [11:0] s = state;
    state[0]  = s[11] ^ x[0];
    state[1]  = s[0];
    state[2]  = s[1];
    state[3]  = s[2];
    state[4]  = s[3] ^ s[11] ^ x[1];
    state[5]  = s[4];
    state[6]  = s[5] ^ s[11];
    state[7]  = s[6];
    state[8]  = s[7] ^ x[2];
    state[9]  = s[8];
    state[10] = s[9];
    state[11] = s[10] ^ s[11];
  endfunction

  // Outputs o0 to o2 from the scan outputs c0 to c3
  function bit [2:0] compact(bit [3:0] c);
    return {c[2] ^ c[3], c[1] ^ c[3], c[0] ^ c[3]};
  endfunction
endclass

// IEEE 1500 wrapper state: WIR, WBY, WBR and the core chains
class sgi_wrapper_model;
  string               name;
  sgi_core_base        core;
  int                  wir_len;
  bit           [31:0] op_bypass;
  bit           [31:0] op_extest;
  bit           [31:0] op_intest_serial;
  bit           [31:0] op_intest_parallel;
  // Compressed INTEST, only for a core with a codec
  sgi_codec_model      codec;
  bit           [31:0] op_intest_compressed;
  bit           [31:0] wir_capture_value;
  // Memory BIST status register: serial, or one bit on each WPO lane. A 32-bit update of
  // the start command starts the engine, and a capture then loads the busy status until
  // the engine has seen ready_at captures, the done status from then on.
  bit                  has_status;
  bit           [31:0] op_status_serial;
  bit           [31:0] op_status_parallel;
  bit           [31:0] status_start_command;
  bit           [31:0] status_busy;
  bit           [31:0] status_done;
  int                  status_ready_at;
  bit                  status_started;
  int                  status_captures;
  bit           [31:0] status_reg;
  int                  status_starts;
  bit           [31:0] wir;
  bit           [31:0] wir_shift;
  bit                  wby;
  bit                  wbr                [$];
  // Drive lanes that no chain uses with a state-dependent pattern
  bit                  junk_lanes;
  bit                  wso;
  bit           [31:0] wpo;
  // Pins of the previous cycle, for edge detection
  bit                  pin_wrck;
  bit                  pin_upd;
  int                  shifts;
  int                  captures;
  int                  updates;
  int                  atspeed_count;

  function new(string name, sgi_core_base core, int wir_len, int wbr_len);
    this.name = name;
    this.core = core;
    this.wir_len = wir_len;
    repeat (wbr_len) wbr.push_back(1'b0);
    op_bypass = 0;
    wir_capture_value = 32'h1;
  endfunction

  // Pick distinct non-zero opcodes for this core
  function void random_opcodes();
    bit [31:0] used[$];
    bit [31:0] limit = low_mask(wir_len);
    used.push_back(0);
    op_extest = pick_opcode(used, limit);
    op_intest_serial = pick_opcode(used, limit);
    op_intest_parallel = pick_opcode(used, limit);
  endfunction

  // Status register with opcodes of its own, distinct from the scan opcodes
  function void add_status_register(bit [31:0] busy, bit [31:0] done, int ready_at);
    bit [31:0] used[$];
    bit [31:0] limit = low_mask(wir_len);
    used = '{0, op_extest, op_intest_serial, op_intest_parallel};
    if (codec != null) used.push_back(op_intest_compressed);
    op_status_serial = pick_opcode(used, limit);
    op_status_parallel = pick_opcode(used, limit);
    status_start_command = 32'h5A00_00C3;
    status_busy = busy;
    status_done = done;
    status_ready_at = ready_at;
    has_status = 1;
  endfunction

  function bit status_selected();
    return has_status && (wir == op_status_serial || wir == op_status_parallel);
  endfunction

  local function bit [31:0] pick_opcode(ref bit [31:0] used[$], input bit [31:0] limit);
    bit [31:0] value;
    do value = urand(1, limit); while (value inside {used});
    used.push_back(value);
    return value;
  endfunction

  virtual function sgi_wrapper_model clone();
    sgi_wrapper_model other = new(name, core.clone(), wir_len, 0);
    copy_state(other);
    return other;
  endfunction

  // Opcodes and register state, for the clone of a derived wrapper too
  function void copy_state(sgi_wrapper_model other);
    other.op_bypass = op_bypass;
    other.op_extest = op_extest;
    other.op_intest_serial = op_intest_serial;
    other.op_intest_parallel = op_intest_parallel;
    if (codec != null) other.codec = codec.clone();
    other.op_intest_compressed = op_intest_compressed;
    other.wir_capture_value = wir_capture_value;
    other.wir = wir;
    other.wir_shift = wir_shift;
    other.wby = wby;
    other.wbr = wbr;
    other.junk_lanes = junk_lanes;
    other.wso = wso;
    other.wpo = wpo;
    other.pin_wrck = pin_wrck;
    other.pin_upd = pin_upd;
    other.has_status = has_status;
    other.op_status_serial = op_status_serial;
    other.op_status_parallel = op_status_parallel;
    other.status_start_command = status_start_command;
    other.status_busy = status_busy;
    other.status_done = status_done;
    other.status_ready_at = status_ready_at;
    other.status_started = status_started;
    other.status_captures = status_captures;
    other.status_reg = status_reg;
    other.status_starts = status_starts;
  endfunction

  virtual function void wrapper_reset();
    wir = op_bypass;
    wir_shift = 0;
    if (codec != null) codec.state = 0;
  endfunction

  function bit is_parallel();
    return wir == op_intest_parallel;
  endfunction

  function bit is_compressed();
    return codec != null && wir == op_intest_compressed;
  endfunction

  // Capture clock of the core: UPDATE clears the decompressor in every WIR mode
  function void capture_clock(bit [3:0] dcmp);
    if (codec != null && dcmp[sgi_codec_model::UPDATE]) codec.state = 0;
  endfunction

  // Serial register between WSI and WSO
  function int serial_target();
    if (wir == op_extest) return 1;
    if (wir == op_intest_serial) return 2;
    return 0;
  endfunction

  virtual function void refresh(bit select_wir);
    if (select_wir) wso = wir_shift[0];
    else if (status_selected()) wso = wir == op_status_serial ? status_reg[0] : wby;
    else
      case (serial_target())
        1: wso = wbr.size() > 0 ? wbr[0] : 1'b0;
        2: wso = core.num_chains() > 0 ? core.chain_out(0) : 1'b0;
        default: wso = wby;
      endcase
    wpo = 0;
    if (is_parallel() && !select_wir) begin
      for (int c = 0; c < core.num_chains() && c < 32; c++) wpo[c] = core.chain_out(c);
    end
    if (is_compressed() && !select_wir) wpo[2:0] = codec.compact(chain_outputs());
    if (status_selected() && !select_wir && wir == op_status_parallel) begin
      wpo = status_reg;
      return;
    end
    if (junk_lanes) begin
      bit [31:0] used_lanes = is_parallel() && !select_wir ? low_mask(core.num_chains()) :
          is_compressed() && !select_wir ? low_mask(sgi_codec_model::LANES) : 0;
      bit [31:0] junk = {wir_shift[7:0], wir[7:0], 15'h5A3C, wby} ^ {32{core.chain_out(0)}};
      wpo |= junk & ~used_lanes;
    end
  endfunction

  // Falling WRCK: update stage, then new outputs
  virtual function void fall(bit updatewr, bit select_wir);
    if (updatewr) begin
      updates++;
      if (select_wir) wir = wir_shift & low_mask(wir_len);
      else if (status_selected() && status_reg == status_start_command) begin
        status_started = 1;
        status_captures = 0;
        status_starts++;
      end
    end
    refresh(select_wir);
  endfunction

  function bit [3:0] chain_outputs();
    bit [3:0] outputs = 0;
    for (int c = 0; c < core.num_chains() && c < 4; c++) outputs[c] = core.chain_out(c);
    return outputs;
  endfunction

  function void shift_core_path(bit wsi, bit [31:0] wpi, bit [3:0] dcmp);
    if (is_compressed()) begin
      bit [3:0] fill = codec.phase();
      for (int c = 0; c < core.num_chains() && c < 4; c++) void'(core.shift_chain(c, fill[c]));
      if (dcmp[sgi_codec_model::ENABLE]) codec.advance(wpi[2:0]);
    end else if (is_parallel()) begin
      for (int c = 0; c < core.num_chains(); c++)
      void'(core.shift_chain(c, c < 32 ? wpi[c] : 1'b0));
    end else begin
      bit carry = wsi;
      for (int c = core.num_chains() - 1; c >= 0; c--) carry = core.shift_chain(c, carry);
    end
  endfunction

  // Rising WRCK: shift or capture the selected register
  virtual function void rise(bit shiftwr, bit capturewr, bit select_wir, bit wsi, bit [31:0] wpi,
                     bit [3:0] dcmp = 0);
    if (shiftwr) begin
      shifts++;
      if (select_wir) begin
        wir_shift = (wir_shift >> 1) & low_mask(wir_len - 1);
        wir_shift[wir_len-1] = wsi;
      end else if (status_selected()) begin
        if (wir == op_status_parallel) status_reg = wpi;
        else status_reg = {wsi, status_reg[31:1]};
      end else begin
        case (serial_target())
          1: begin
            if (wbr.size() > 0) begin
              void'(wbr.pop_front());
              wbr.push_back(wsi);
            end
          end
          2: shift_core_path(wsi, wpi, dcmp);
          default: begin
            wby = wsi;
            if (is_parallel() || is_compressed()) shift_core_path(wsi, wpi, dcmp);
          end
        endcase
      end
    end else if (capturewr) begin
      captures++;
      if (select_wir) wir_shift = wir_capture_value & low_mask(wir_len);
      else if (status_selected()) begin
        if (status_started) status_captures++;
        status_reg = status_started && status_captures >= status_ready_at ? status_done :
            status_busy;
      end else
        case (serial_target())
          1: begin
            foreach (wbr[i]) wbr[i] = wbr[i] ^ core.get_flat(i % core.total_bits());
          end
          2: core.capture();
          default: begin
            if (is_parallel() || is_compressed()) core.capture();
            else wby = 1'b0;
          end
        endcase
      capture_clock(dcmp);
    end
  endfunction

  // One clk cycle of wrapper pins: falling and rising WRCK edges
  function void pin_cycle(bit wrstn, bit wrck, bit sel, bit shift, bit capt, bit upd, bit wsi,
                          bit [31:0] wpi, bit [3:0] dcmp = 0);
    if (!wrstn) wrapper_reset();
    else begin
      if (!wrck && pin_wrck) fall(pin_upd, sel);
      if (wrck && !pin_wrck) rise(shift, capt, sel, wsi, wpi, dcmp);
    end
    pin_wrck = wrstn && wrck;
    pin_upd  = wrstn && upd;
    clock_cycles(1);
  endfunction

  // Functional clock of the core: cycles of clk_i that pass after the latest WRCK edge. A
  // core whose registers change on that clock (a memory BIST engine) overrides it.
  virtual function void clock_cycles(int cycles);
  endfunction

  // At-speed pulses from the OCC: launch shift for LOS, then captures. Every pulse is a
  // capture clock of the decompressor, the launch pulse after its shift.
  function void atspeed(int pulses, bit los, bit wsi, bit [31:0] wpi, bit select_wir,
                        bit [3:0] dcmp = 0);
    atspeed_count++;
    for (int p = 0; p < pulses; p++) begin
      if (p == 0 && los) shift_core_path(wsi, wpi, dcmp);
      else core.capture();
      capture_clock(dcmp);
    end
    refresh(select_wir);
  endfunction
endclass
