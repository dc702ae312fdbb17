// Program builder and its expansion, from the program format

// One instruction with the steps, records and operations it stands for
class chan_instr;
  int      first_word;
  int      words;
  bit      is_end;
  bit      illegal;
  step_t   steps      [$];
  record_t recs       [$];
  bit      launch     [$];
  rsp_op_t ops        [$];
  int      occ_delay  [$];
  int      occ_hold   [$];
  prpg_param_t prpgs      [$];
endclass

class chan_program;
  logic      [31:0] words         [$];
  chan_instr        instrs        [$];
  int               base_offset;
  int               length_words;
  int               start_level;
  int               pattern_words [$];

  // Expected streams of the executed part
  step_t            steps         [$];
  record_t          recs          [$];
  bit               launch        [$];
  rsp_op_t          ops           [$];
  int               occ_delay     [$];
  int               occ_hold      [$];
  prpg_param_t      prpgs         [$];
  int               stop_pc;
  bit               stop_pc_known;
  bit               ends;
  int               patterns_run;

  // Decode state while building
  port_cfg_t        cfg;
  logic      [31:0] static_mask;
  int               pattern;
  int               beats;
  bit               prpg_pending;
  prpg_param_t      prpg_next;

  function new(int base_offset, int start_level);
    this.base_offset = base_offset;
    this.start_level = start_level;
    cfg              = '0;
    cfg.parallel     = 1'b0;
    cfg.width        = WIDTH_W'(1);
    cfg.div          = DIV_W'(2);
    cfg.select_wir   = 1'b0;
    static_mask      = '0;
    pattern          = 0;
    beats            = 0;
    prpg_pending     = 1'b0;
  endfunction

  function chan_instr begin_instr();
    chan_instr instr;
    instr = new();
    instr.first_word = words.size();
    instrs.push_back(instr);
    return instr;
  endfunction

  // The first step behind a PRPG, boundaries left out, takes its load
  function void finish_instr(chan_instr instr);
    instr.words = words.size() - instr.first_word;
    foreach (instr.steps[i]) begin
      if (prpg_pending && instr.steps[i].kind != STEP_BOUNDARY) begin
        instr.steps[i].prpg_load = 1'b1;
        instr.prpgs.push_back(prpg_next);
        prpg_pending = 1'b0;
      end
    end
  endfunction

  function step_t base_step(step_kind_e kind);
    step_t step;
    step         = '0;
    step.kind    = kind;
    step.port    = cfg;
    step.pattern = PATTERN_W'(pattern);
    step.error   = CAUSE_DONE;
    return step;
  endfunction

  // Port set-up
  function void port(bit parallel, int width, int divide);
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h01, 12'd0, 4'(divide - 1), 2'b00, parallel, 5'(width - 1)});
    cfg.parallel = parallel;
    cfg.width    = WIDTH_W'(width);
    cfg.div      = DIV_W'(divide);
    finish_instr(instr);
  endfunction

  function void select_wir(bit value);
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h02, 23'd0, value});
    cfg.select_wir = value;
    finish_instr(instr);
  endfunction

  // Decompressor control for the following steps
  function void dcmp(logic [DCMP_W-1:0] level, logic [DCMP_W-1:0] follow);
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h04, 12'd0, 4'(follow), 4'd0, 4'(level)});
    cfg.dcmp_level  = level;
    cfg.dcmp_follow = follow;
    finish_instr(instr);
  endfunction

  function void mask(logic [31:0] value);
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h03, 24'd0});
    words.push_back(value);
    static_mask = value;
    finish_instr(instr);
  endfunction

  // A SHIFT with its records packed back to back from bit 0 of the first data word
  function void shift(int count, bit fill, logic [31:0] fill_value, bit expect_data, int mask_mode,
                      bit respond, ref logic [PORT_W-1:0] stim[$],
                      ref logic [PORT_W-1:0] expect_bits[$], ref logic [PORT_W-1:0] mask_bits[$]);
    chan_instr              instr;
    logic      [PORT_W-1:0] lanes;
    int                     width;
    int                     record_bits;
    int                     total_bits;
    logic                   data        [$];
    logic      [      31:0] word;
    record_t                rec;
    step_t                  step;

    instr = begin_instr();
    width = int'(cfg.width);
    lanes = port_lanes(cfg.width);
    words.push_back({8'h10, 19'd0, respond, 2'(mask_mode), expect_data, fill});
    words.push_back(32'(count));
    if (fill) words.push_back(fill_value);
    record_bits = width * ((fill ? 0 : 1) + (expect_data ? 1 : 0) + ((mask_mode == 2) ? 1 : 0));

    // Pack the streamed fields, stimulus then expected then mask
    for (int n = 0; n < count; n++) begin
      if (!fill) for (int b = 0; b < width; b++) data.push_back(stim[n][b]);
      if (expect_data) for (int b = 0; b < width; b++) data.push_back(expect_bits[n][b]);
      if (mask_mode == 2) for (int b = 0; b < width; b++) data.push_back(mask_bits[n][b]);
    end
    total_bits = count * record_bits;
    for (int w = 0; w < (total_bits + 31) / 32; w++) begin
      word = '0;
      for (int b = 0; b < 32; b++) begin
        if (32 * w + b < total_bits) word[b] = data[32*w+b];
      end
      words.push_back(word);
    end

    // Expected step and records
    step         = base_step(STEP_SHIFT);
    step.count   = SHIFT_COUNT_W'(count);
    step.respond = respond;
    instr.steps.push_back(step);
    for (int n = 0; n < count; n++) begin
      rec              = '0;
      rec.stim         = (fill ? fill_value : stim[n]) & lanes;
      rec.expect_valid = expect_data;
      rec.expect_bits  = expect_data ? (expect_bits[n] & lanes) : '0;
      case (mask_mode)
        0: rec.mask = '0;
        1: rec.mask = static_mask;
        2: rec.mask = mask_bits[n];
        default: rec.mask = '1;
      endcase
      rec.mask |= ~lanes;
      instr.recs.push_back(rec);
      instr.launch.push_back(1'b0);
    end
    if (respond) beats += count;
    finish_instr(instr);
  endfunction

  function void simple(step_kind_e kind, logic [7:0] opcode, int cycles = 0);
    chan_instr instr;
    step_t     step;
    instr = begin_instr();
    words.push_back({opcode, 24'(cycles)});
    step       = base_step(kind);
    step.count = SHIFT_COUNT_W'(cycles);
    instr.steps.push_back(step);
    finish_instr(instr);
  endfunction

  function void capture();
    simple(STEP_CAPTURE, 8'h11);
  endfunction

  function void update();
    simple(STEP_UPDATE, 8'h12);
  endfunction

  function void idle(int cycles);
    simple(STEP_IDLE, 8'h14, cycles);
  endfunction

  function void atspeed(int pulses, bit los, int spacing, int window, logic [31:0] launch,
                        int delay, int hold);
    chan_instr instr;
    step_t     step;
    record_t   rec;
    instr = begin_instr();
    words.push_back({8'h13, 8'd0, 8'(spacing), 5'd0, los, 2'(pulses - 1)});
    words.push_back(32'(window));
    if (los) words.push_back(launch);
    step         = base_step(STEP_ATSPEED);
    step.pulses  = 2'(pulses - 1);
    step.los     = los;
    step.spacing = 8'(spacing);
    step.window  = WINDOW_W'(window);
    instr.steps.push_back(step);
    if (los) begin
      rec      = '0;
      rec.stim = launch & port_lanes(cfg.width);
      instr.recs.push_back(rec);
      instr.launch.push_back(1'b1);
    end
    instr.occ_delay.push_back(delay);
    instr.occ_hold.push_back(hold);
    finish_instr(instr);
  endfunction

  // PATTERN; its line count is filled in once the program is laid out
  function void pattern_mark(int index);
    chan_instr instr;
    step_t     step;
    instr = begin_instr();
    pattern_words.push_back(words.size());
    words.push_back({8'h20, 24'(index)});
    words.push_back(32'd0);
    pattern     = index;
    step        = base_step(STEP_BOUNDARY);
    step.bounds = BOUND_W'(1);
    instr.steps.push_back(step);
    finish_instr(instr);
  endfunction

  // PRPG taps and seed for the following steps
  function void prpg(logic [63:0] taps, logic [63:0] seed);
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h05, 24'd0});
    words.push_back(taps[31:0]);
    words.push_back(taps[63:32]);
    words.push_back(seed[31:0]);
    words.push_back(seed[63:32]);
    prpg_next.taps = taps;
    prpg_next.seed = seed;
    prpg_pending   = 1'b1;
    finish_instr(instr);
  endfunction

  // LBIST block: K times a SHIFT of L from the PRPG and the capture, then the
  // unload. Each LOC capture takes the clock controller's delay and hold.
  function void lbist(int patterns, int length, int mask_mode, bit collect, bit at_speed,
                      int pulses, int spacing, int window, int delay = 2, int hold = 2);
    chan_instr              instr;
    logic      [PORT_W-1:0] lanes;
    step_t                  step;
    step_t                  capture;
    record_t                rec;
    instr = begin_instr();
    lanes = port_lanes(cfg.width);
    words.push_back({8'h16, 8'd0, 8'(spacing), 1'b0, 2'(pulses - 1), 1'b0, at_speed, collect,
                     2'(mask_mode)});
    words.push_back(32'(patterns));
    words.push_back(32'(length));
    words.push_back(32'(window));
    capture = base_step(at_speed ? STEP_ATSPEED : STEP_CAPTURE);
    if (at_speed) begin
      capture.pulses  = 2'(pulses - 1);
      capture.spacing = 8'(spacing);
      capture.window  = WINDOW_W'(window);
    end
    rec = '0;
    case (mask_mode)
      0: rec.mask = '0;
      1: rec.mask = static_mask;
      default: rec.mask = '1;
    endcase
    rec.mask |= ~lanes;
    for (int p = 0; p <= patterns; p++) begin
      step         = base_step(STEP_SHIFT);
      step.count   = SHIFT_COUNT_W'(length);
      step.respond = (p != 0);
      step.collect = (p != 0) && collect;
      step.prpg    = 1'b1;
      instr.steps.push_back(step);
      for (int n = 0; n < length; n++) begin
        instr.recs.push_back(rec);
        instr.launch.push_back(1'b0);
      end
      if (p < patterns) begin
        instr.steps.push_back(capture);
        if (at_speed) begin
          instr.occ_delay.push_back(delay);
          instr.occ_hold.push_back(hold);
        end
      end
    end
    beats += patterns * length;
    finish_instr(instr);
  endfunction

  function void misr(logic [63:0] taps, logic [63:0] seed);
    chan_instr instr;
    rsp_op_t   op;
    instr = begin_instr();
    words.push_back({8'h30, 24'd0});
    words.push_back(taps[31:0]);
    words.push_back(taps[63:32]);
    words.push_back(seed[31:0]);
    words.push_back(seed[63:32]);
    op         = '0;
    op.op      = RSP_TAPS;
    op.arg     = taps;
    op.tag     = COUNT_W'(beats);
    op.pattern = PATTERN_W'(pattern);
    instr.ops.push_back(op);
    op.op  = RSP_SEED;
    op.arg = seed;
    instr.ops.push_back(op);
    finish_instr(instr);
  endfunction

  function void check(logic [63:0] expected);
    chan_instr instr;
    rsp_op_t   op;
    instr = begin_instr();
    words.push_back({8'h31, 24'd0});
    words.push_back(expected[31:0]);
    words.push_back(expected[63:32]);
    op         = '0;
    op.op      = RSP_CHECK;
    op.arg     = expected;
    op.tag     = COUNT_W'(beats);
    op.pattern = PATTERN_W'(pattern);
    instr.ops.push_back(op);
    finish_instr(instr);
  endfunction

  function void finish();
    chan_instr instr;
    instr = begin_instr();
    words.push_back({8'h3F, 24'd0});
    instr.is_end = 1'b1;
    instr.steps.push_back(base_step(STEP_END));
    finish_instr(instr);
  endfunction

  // An instruction the interpreter must refuse
  function void illegal(int variant);
    chan_instr instr;
    step_t     step;
    instr = begin_instr();
    case (variant)
      0: words.push_back({8'h7E, 24'd0});
      1: words.push_back({8'h01, 12'd0, 4'd0, 2'b00, 1'b1, 5'd0});
      2: begin
        words.push_back({8'h13, 24'd0});
        words.push_back(32'd3);
      end
      3: begin
        words.push_back({8'h10, 24'd0});
        words.push_back(32'd0);
      end
      4: words.push_back({8'h14, 24'd0});
      5: words.push_back({8'h04, 12'd0, 4'hF, 4'h2, 4'hF});
      default: words.push_back({8'h12, 24'h000100});
    endcase
    instr.illegal = 1'b1;
    step          = base_step(STEP_ERROR);
    step.error    = CAUSE_ILLEGAL_INSTR;
    instr.steps.push_back(step);
    finish_instr(instr);
  endfunction

  function int line_of(int word_index);
    return (base_offset + 4 * word_index) / 16;
  endfunction

  function int num_lines();
    return (base_offset + 4 * length_words + 15) / 16;
  endfunction

  // Lay out: line counts of the patterns, length, and the executed part
  function void seal(int length_words);
    int next;
    bit stopped;
    this.length_words = length_words;
    foreach (pattern_words[i]) begin
      next = -1;
      foreach (instrs[j]) begin
        if (instrs[j].first_word > pattern_words[i]
            && (instrs[j].is_end || words[instrs[j].first_word][31:24] == 8'h20)) begin
          next = instrs[j].first_word;
          break;
        end
      end
      words[pattern_words[i]+1] = (next >= 0) ? 32'(line_of(next) - line_of(pattern_words[i]) + 1) :
          32'(num_lines() - line_of(pattern_words[i]));
    end

    // Everything up to END, an illegal instruction or the length
    steps.delete();
    recs.delete();
    launch.delete();
    ops.delete();
    occ_delay.delete();
    occ_hold.delete();
    prpgs.delete();
    stop_pc_known = 1'b0;
    ends          = 1'b0;
    patterns_run  = 0;
    stopped       = 1'b0;
    foreach (instrs[j]) begin
      step_t error_step;
      if (instrs[j].first_word + instrs[j].words > length_words) begin
        error_step       = '0;
        error_step.kind  = STEP_ERROR;
        error_step.error = CAUSE_LENGTH_ERROR;
        steps.push_back(error_step);
        stop_pc       = 4 * instrs[j].first_word;
        stop_pc_known = instrs[j].first_word < length_words;
        stopped       = 1'b1;
        break;
      end
      foreach (instrs[j].steps[k]) begin
        steps.push_back(instrs[j].steps[k]);
        if (instrs[j].steps[k].kind == STEP_BOUNDARY) patterns_run++;
      end
      foreach (instrs[j].recs[k]) begin
        recs.push_back(instrs[j].recs[k]);
        launch.push_back(instrs[j].launch[k]);
      end
      foreach (instrs[j].ops[k]) ops.push_back(instrs[j].ops[k]);
      foreach (instrs[j].prpgs[k]) prpgs.push_back(instrs[j].prpgs[k]);
      foreach (instrs[j].occ_delay[k]) begin
        occ_delay.push_back(instrs[j].occ_delay[k]);
        occ_hold.push_back(instrs[j].occ_hold[k]);
      end
      if (instrs[j].is_end || instrs[j].illegal) begin
        ends          = instrs[j].is_end;
        stop_pc       = 4 * instrs[j].first_word;
        stop_pc_known = 1'b1;
        stopped       = 1'b1;
        break;
      end
    end
    if (!stopped) begin
      step_t error_step;
      error_step       = '0;
      error_step.kind  = STEP_ERROR;
      error_step.error = CAUSE_LENGTH_ERROR;
      steps.push_back(error_step);
    end
  endfunction

  // The 128-bit line i of the fetched image; bytes outside the program are noise
  function logic [AXI_DATA_W-1:0] line(int index, ref logic [31:0] noise[$]);
    logic [AXI_DATA_W-1:0] value;
    int                    word_index;
    for (int k = 0; k < 4; k++) begin
      word_index = (16 * index + 4 * k - base_offset) / 4;
      if (16 * index + 4 * k >= base_offset && word_index < words.size()) begin
        value[32*k+:32] = words[word_index];
      end else begin
        value[32*k+:32] = noise[(4*index+k)%noise.size()];
      end
    end
    return value;
  endfunction
endclass
