// Scan program generator: builds programs for a wrapper and fills in the
// expected data from a run of the model on the fault-free core

class sgi_gen_cfg;
  rand int mode;
  rand int num_patterns;
  rand int divide;
  rand int extra_lanes;
  rand bit wbr_access;
  rand bit overlap;
  rand int atspeed_pct;
  rand int los_pct;
  rand int mask_pct;
  rand int idle_pct;
  rand int base_offset;
  rand bit serial_scan;
  rand bit random_steps;
  rand bit fill_stim;
  // Percentage of CHECK values deliberately wrong
  int      bad_check_pct    = 0;
  // Percentage of random-step patterns entered through a run of PATTERNs behind short steps
  int      pattern_run_pct  = 35;
  // Lowest WRCK divide the delivery figures allow is applied on top
  int      min_divide       = 2;
  // Streams faster than the delivery figures, for boundary waits
  bit      beyond_delivery;
  // Percentage of the places offered that get a DCMP
  int      dcmp_pct         = 0;
  // Status POLLs after an unload, unloads that also collect, and POLLs left to time out.
  // At zero they draw nothing, so that older seeds give the programs they gave.
  int      poll_pct         = 0;
  int      collect_pct      = 0;
  int      poll_timeout_pct = 0;
  // Patterns replaced by an LBIST block, loads taken from the PRPG, and PRPG reloads between
  // patterns. Also drawn only when set.
  int      lbist_pct        = 0;
  int      prpg_shift_pct   = 0;
  int      prpg_reload_pct  = 0;
  int      lbist_max_k      = 4;

  constraint c_mode {mode inside {[0 : 2]};}
  constraint c_patterns {num_patterns inside {[1 : 6]};}
  constraint c_divide {
    divide inside {[2 : 16]};
    divide dist {
      2 := 4,
      [3 : 5] := 3,
      [6 : 16] := 2
    };
  }
  constraint c_lanes {extra_lanes inside {[0 : 3]};}
  constraint c_pct {
    atspeed_pct inside {[0 : 60]};
    los_pct inside {[0 : 100]};
    mask_pct inside {[0 : 60]};
    idle_pct inside {[0 : 40]};
  }
  constraint c_offset {base_offset inside {0, 4, 8, 12};}
  constraint c_defaults {
    soft serial_scan == 0;
    soft random_steps == 0;
    soft fill_stim == 0;
  }
endclass

class sgi_scan_gen;
  sgi_program              prog;
  sgi_gen_cfg              cfg;
  sgi_wrapper_model        wrapper;
  int                      step_lengths  [$];
  int                      width;
  int                      divide;
  bit                      par;
  bit                      sel;
  int                      pattern_index;
  bit               [63:0] taps;
  bit               [63:0] seed;
  bit               [31:0] dcmp_state;
  // POLLs whose EXPECT and LIMIT the good-core run sets, and which of them time out
  sgi_instr                polls         [$];
  bit                      poll_timeout  [$];

  function new(sgi_wrapper_model wrapper, sgi_gen_cfg cfg, string name);
    this.wrapper = wrapper;
    this.cfg = cfg;
    prog = new(name);
    prog.base_offset = cfg.base_offset;
  endfunction

  // Keep every eight consecutive steps at 32 cycles or more
  local function void note_step(int length);
    int recent = 0;
    int n = step_lengths.size();
    for (int i = (n > 7 ? n - 7 : 0); i < n; i++) recent += step_lengths[i];
    while (n >= 7 && recent + length < 32) begin
      prog.idle(8);
      step_lengths.push_back(8);
      n = step_lengths.size();
      recent = 0;
      for (int i = n - 7; i < n; i++) recent += step_lengths[i];
    end
    step_lengths.push_back(length);
  endfunction

  local function int min_divide_for(int bits);
    int d = cfg.beyond_delivery ? 2 : (bits + 7) / 8;
    if (d < 2) d = 2;
    if (d < cfg.min_divide) d = cfg.min_divide;
    return d;
  endfunction

  function void set_port(int new_width, bit new_par, int new_divide);
    prog.port(new_width, new_par, new_divide);
    width = new_width;
    par = new_par;
    divide = new_divide;
  endfunction

  function void set_select(bit value);
    prog.select(value);
    sel = value;
  endfunction

  function sgi_instr add_shift(int count, bit stim_fill, bit exp_en, int mask_mode, bit rsp,
                               bit [31:0] fill = 0, bit collect = 0, bit prpg = 0);
    sgi_instr instr;
    int bits = width * ((stim_fill || prpg ? 0 : 1) + (exp_en ? 1 : 0) + (mask_mode == 2 ? 1 : 0));
    int need = min_divide_for(bits);
    if (divide < need) set_port(width, par, need);
    instr = prog.shift(count, stim_fill, exp_en, mask_mode, rsp, fill, collect, prpg);
    foreach (instr.stim[i]) begin
      instr.stim[i]  = $urandom() & low_mask(width);
      instr.maskv[i] = mask_mode == 2 ? ($urandom() & $urandom() & low_mask(width)) : 0;
    end
    if (mask_mode == 2 && count > 2) instr.maskv[urand(0, count-1)] = low_mask(width);
    note_step(count * divide);
    return instr;
  endfunction

  function void add_capture();
    prog.capture();
    note_step(divide);
  endfunction

  function void add_update();
    prog.update();
    note_step(2 * divide);
  endfunction

  function void add_idle(int cycles);
    prog.idle(cycles);
    note_step(cycles);
  endfunction

  // Steps of one WRCK period or one cycle, kept out of note_step so that no IDLE lands behind them
  function void add_short_step();
    case (urand(0, 2))
      0: begin
        prog.idle(1);
        step_lengths.push_back(1);
      end
      1: begin
        prog.capture();
        step_lengths.push_back(divide);
      end
      default: begin
        void'(prog.shift(1, 1, 0, 0, 0, $urandom()));
        step_lengths.push_back(divide);
      end
    endcase
  endfunction

  // PATTERNs with no step between them, reached right behind short steps. The IDLE in front
  // pays for the decode of the run and of the instructions that follow it, so that the
  // schedule has no reason to wait.
  function void pattern_run();
    int run = urand(1, 7);
    if (chance(40)) run = urand(1, 2);
    add_idle(run + 6);
    repeat (urand(1, 3)) add_short_step();
    repeat (run) begin
      prog.pattern(pattern_index);
      pattern_index += urand(1, 3);
    end
  endfunction

  function void add_atspeed(bit los);
    int window = urand(24, 60);
    prog.atspeed(urand(1, 4), los, 8'(urand(0, 255)), window, $urandom());
    note_step(window);
  endfunction

  // WIR load through the serial port
  function void load_wir(bit [31:0] opcode);
    int keep_width = width;
    bit keep_par = par;
    int keep_divide = divide;
    set_port(1, 0, urand(2, 4));
    set_select(1);
    begin
      sgi_instr instr = add_shift(wrapper.wir_len, 0, 0, 0, 0);
      foreach (instr.stim[i]) instr.stim[i] = 32'(opcode[i]);
    end
    add_update();
    set_select(0);
    if (keep_par) set_port(keep_width, keep_par, keep_divide);
  endfunction

  // Serial boundary register access: load, capture, unload
  function void wbr_access();
    int length = wrapper.wbr.size();
    load_wir(wrapper.op_extest);
    set_port(1, 0, urand(2, 6));
    void'(add_shift(length, 0, 0, 0, 1));
    add_capture();
    void'(add_shift(length, 1, 0, 0, 1, $urandom()));
  endfunction

  // Start the wrapper's BIST engine and POLL its status, serially or on parallel lanes, then
  // return to the scan opcode and port
  function void status_poll(bit [31:0] scan_opcode);
    int        keep_width = width;
    bit        keep_par = par;
    int        keep_divide = divide;
    bit        serial = TB_MAX_PORT_W == 1 || chance(50);
    int        count = urand(1, 12);
    bit        update = chance(25);
    bit [31:0] mask = ~(32'h1 | ($urandom() & $urandom() & $urandom()));
    sgi_instr  instr;

    // Start command
    load_wir(wrapper.op_status_serial);
    set_port(1, 0, urand(2, 4));
    instr = add_shift(32, 0, 0, 0, 0);
    foreach (instr.stim[i]) instr.stim[i] = 32'(wrapper.status_start_command[i]);
    add_update();

    // POLL; EXPECT and LIMIT come from the good-core run
    if (serial) set_port(1, 0, urand(2, 6));
    else begin
      load_wir(wrapper.op_status_parallel);
      set_port(urand(1, TB_MAX_PORT_W), 1, urand(2, 6));
    end
    instr = prog.poll(count, urand(0, 12), 64, $urandom(), 0, mask, update);
    polls.push_back(instr);
    poll_timeout.push_back(cfg.poll_timeout_pct > 0 && chance(cfg.poll_timeout_pct));
    note_step(divide * (1 + count + (update ? 2 : 0)) + TB_G_POLL);

    load_wir(scan_opcode);
    set_port(keep_width, keep_par, keep_divide);
  endfunction

  // DCMP choices come from a stream of their own, seeded from the MISR draws, so that
  // every other draw of a seed is the same with and without them
  local function bit [31:0] dcmp_draw();
    dcmp_state ^= dcmp_state << 13;
    dcmp_state ^= dcmp_state >> 17;
    dcmp_state ^= dcmp_state << 5;
    return dcmp_state;
  endfunction

  function void maybe_dcmp(int percent);
    bit [31:0] value;
    if (cfg.dcmp_pct == 0 || dcmp_draw() % 100 >= percent) return;
    value = dcmp_draw();
    prog.dcmp(value[3:0], value[16] ? value[11:8] : 4'h0);
  endfunction

  function int pick_mask_mode();
    if (!chance(cfg.mask_pct)) return 0;
    return urand(1, 3);
  endfunction

  // Whether the PRPG source is drawn at all, so that older settings keep their draws
  function bit uses_prpg();
    return cfg.lbist_pct > 0 || cfg.prpg_shift_pct > 0;
  endfunction

  function void load_prpg();
    bit [63:0] prpg_seed = {$urandom(), $urandom()};
    if (prpg_seed == 0) prpg_seed = 1;
    prog.prpg(chance(70) ? PRPG_TAPS : ({$urandom(), $urandom()} | 64'h1), prpg_seed);
  endfunction

  // One LBIST block in place of a stored pattern: every chain bit loaded from the PRPG
  function void lbist_pattern(int depth);
    int  mask_mode = pick_mask_mode();
    int  patterns = urand(1, cfg.lbist_max_k);
    bit  at = chance(cfg.atspeed_pct);
    bit  collect = cfg.collect_pct > 0 && chance(cfg.collect_pct);
    int  window = urand(24, 60);
    if (mask_mode == 2) mask_mode = 1;
    void'(prog.lbist(patterns, depth, mask_mode, collect, at, at ? urand(1, 4) : 1,
                     at ? 8'(urand(0, 255)) : 8'h0, at ? window : (chance(50) ? 0 : $urandom())));
    note_step(depth * divide);
  endfunction

  // Scan test of the core chains
  function void scan_patterns();
    int chains = wrapper.core.num_chains();
    int depth = wrapper.core.max_len();
    int lanes = chains + cfg.extra_lanes;
    if (lanes > TB_MAX_PORT_W) lanes = TB_MAX_PORT_W;
    if (cfg.serial_scan) begin
      load_wir(wrapper.op_intest_serial);
      set_port(1, 0, cfg.divide);
      depth = wrapper.core.total_bits();
    end else begin
      load_wir(wrapper.op_intest_parallel);
      set_port(lanes, 1, cfg.divide);
    end
    for (int p = 0; p < cfg.num_patterns; p++) begin
      bit last = p == cfg.num_patterns - 1;
      bit exp_en = cfg.mode == RES_BIT_MODE;
      int mask_mode;
      pattern_index += urand(1, 5);
      if (cfg.random_steps && chance(cfg.pattern_run_pct)) pattern_run();
      if (uses_prpg() && p > 0 && chance(cfg.prpg_reload_pct)) load_prpg();
      prog.pattern(pattern_index);
      if (cfg.random_steps && chance(30)) begin
        bit [31:0] lanes_masked = $urandom() & low_mask(width);
        prog.mask(lanes_masked);
      end
      if (cfg.random_steps && chance(cfg.idle_pct)) add_idle(urand(4, 40));
      if (cfg.random_steps && chance(25)) begin
        int new_divide = cfg.divide + urand(0, 3);
        if (new_divide > 16) new_divide = 16;
        set_port(width, par, new_divide);
      end

      // A block of pseudo-random patterns, with the pattern's CHECK in pattern mode
      if (cfg.lbist_pct > 0 && chance(cfg.lbist_pct)) begin
        lbist_pattern(depth);
        if (cfg.mode == RES_PATTERN_MODE) void'(prog.check());
        continue;
      end

      // Load, then capture at WRCK or at speed
      mask_mode = pick_mask_mode();
      if (cfg.overlap && p > 0) begin
        bit prpg = cfg.prpg_shift_pct > 0 && chance(cfg.prpg_shift_pct);
        void'(add_shift(depth, !prpg && cfg.fill_stim && chance(20), exp_en, mask_mode, 1,
                        $urandom(), cfg.collect_pct > 0 && chance(cfg.collect_pct), prpg));
      end else begin
        bit prpg = cfg.prpg_shift_pct > 0 && chance(cfg.prpg_shift_pct);
        void'(add_shift(depth + (cfg.random_steps ? urand(0, 3) : 0), 0, 0, 0, 0, 0,
                        cfg.collect_pct > 0 && chance(cfg.collect_pct / 3), prpg));
      end
      maybe_dcmp(cfg.dcmp_pct);
      if (chance(cfg.atspeed_pct)) add_atspeed(chance(cfg.los_pct));
      else add_capture();
      if (cfg.random_steps && chance(cfg.idle_pct)) add_idle(urand(4, 20));

      // Unload into the MISR and compare
      if (!cfg.overlap || last) begin
        maybe_dcmp(cfg.dcmp_pct / 2);
        mask_mode = pick_mask_mode();
        void'(add_shift(depth, 1, exp_en, mask_mode, 1, chance(50) ? 32'h0 : $urandom(),
                        cfg.collect_pct > 0 && chance(cfg.collect_pct)));
        if (cfg.random_steps && chance(20)) void'(add_shift(urand(1, 3), 1, 0, 3, 1, 32'h0));
      end
      if (cfg.mode == RES_PATTERN_MODE) void'(prog.check());
      if (cfg.poll_pct > 0 && wrapper.has_status && chance(cfg.poll_pct)) begin
        status_poll(cfg.serial_scan ? wrapper.op_intest_serial : wrapper.op_intest_parallel);
      end
    end
  endfunction

  function void begin_program();
    width = 1;
    par = 0;
    divide = 2;
    taps = {$urandom(), $urandom()} | 64'h1;
    seed = {$urandom(), $urandom()};
    prog.misr(taps, seed);
    dcmp_state = taps[31:0] ^ seed[63:32] ^ 32'h9E37_79B9;
    if (dcmp_state == 0) dcmp_state = 1;
    maybe_dcmp(cfg.dcmp_pct);
    if (uses_prpg()) load_prpg();
  endfunction

  function sgi_program build();
    begin_program();
    if (cfg.wbr_access) wbr_access();
    scan_patterns();
    if (cfg.mode != RES_PATTERN_MODE) void'(prog.check());
    return finish_program();
  endfunction

  extern function void set_polls();

  // END, then expected data and signatures from the fault-free core
  function sgi_program finish_program();
    sgi_wrapper_model good;
    sgi_job_prediction result;
    int k = 0;
    int check_index = 0;
    prog.end_program();
    prog.pack();
    set_polls();

    // Good-core run gives the expected data and signatures
    good = wrapper.clone();
    good.core.clear_faults();
    result = sgi_ref_model::predict(prog.words, prog.length_bytes(), prog.base_offset, 0, cfg.mode,
                                    good);
    foreach (prog.instrs[i]) begin
      sgi_instr instr = prog.instrs[i];
      if (instr.raw.size() == 0 && instr.opcode == OPC_LBIST) begin
        k += int'(instr.ext[0]) * int'(instr.ext[1]);
      end else if (instr.opcode == OPC_SHIFT && instr.rsp) begin
        for (int p = 0; p < instr.count; p++) instr.expv[p] = result.responses[k++];
      end else if (instr.opcode == OPC_SHIFT && instr.exp_en) begin
        foreach (instr.expv[p]) instr.expv[p] = $urandom() & low_mask(instr.width);
      end
      if (instr.opcode == OPC_CHECK) begin
        bit [63:0] value = result.check_sigs[check_index++];
        if (chance(cfg.bad_check_pct)) value ^= 64'h1 << urand(0, 63);
        instr.ext[0] = value[31:0];
        instr.ext[1] = value[63:32];
      end
    end
    prog.pack();
    return prog;
  endfunction
endclass

// Each POLL in program order, from a run that the POLLs before it already decide: a match
// on the first attempt that shows DONE (bit 0), or on the second, or no match before LIMIT
function void sgi_scan_gen::set_polls();
  foreach (polls[n]) begin
    sgi_wrapper_model  good = wrapper.clone();
    sgi_job_prediction result;
    sgi_step           step;
    bit        [31:0] mask = polls[n].ext[4];
    bit        [31:0] responses[$];
    int                target = 2;
    good.core.clear_faults();

    // Probe every attempt up to 64 with a compare that no status is expected to meet
    polls[n].ext[1][31:16] = 16'd64;
    polls[n].ext[3] = 32'hFFFF_FFFF;
    polls[n].ext[4] = 32'h0;
    prog.pack();
    result = sgi_ref_model::predict(prog.words, prog.length_bytes(), prog.base_offset, 0, cfg.mode,
                                    good);
    polls[n].ext[4] = mask;
    foreach (result.steps[i]) begin
      if (result.steps[i].kind == SK_POLL && result.steps[i].word_index == polls[n].word_index) begin
        step = result.steps[i];
      end
    end
    if (step == null) begin
      prog.pack();
      return;
    end
    responses = step.attempt_resp;
    foreach (responses[a]) begin
      if (responses[a][0]) begin
        target = a + 1;
        break;
      end
    end
    if (target > responses.size()) target = responses.size();
    if (poll_timeout[n]) begin
      polls[n].ext[3] = ~responses[0] ^ ($urandom() & mask);
      polls[n].ext[1][31:16] = 16'(urand(1, 3));
    end else begin
      polls[n].ext[3] = responses[target-1] ^ ($urandom() & mask);
      polls[n].ext[1][31:16] = 16'(target + urand(0, 3));
    end
    prog.pack();
  end
endfunction

// Wrappers and cores of the sixteen channels
class sgi_core_factory;
  static function sgi_wrapper_model make(int channel, int chains, int min_len, int max_len);
    sgi_core_behav    core = new(channel * 7 + 1);
    sgi_wrapper_model wrapper;
    int               lengths                     [$];
    for (int i = 0; i < chains; i++) lengths.push_back(urand(min_len, max_len));
    core.set_lengths(lengths);
    for (int j = 0; j < core.total_bits(); j++) core.set_flat(j, $urandom() & 1);
    wrapper = new($sformatf("wrapper%0d", channel), core, urand(3, 6), urand(4, 24));
    wrapper.random_opcodes();
    wrapper.wrapper_reset();
    return wrapper;
  endfunction
endclass
