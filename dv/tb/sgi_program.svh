// Program builder for the scan program format

class sgi_instr;
  bit [ 7:0] opcode;
  bit [23:0] operand;
  bit [31:0] ext        [$];
  // SHIFT fields
  int        width;
  int        count;
  bit        stim_fill;
  bit        exp_en;
  int        mask_mode;
  bit        rsp;
  bit        collect;
  bit        prpg;
  bit [31:0] fill;
  bit [31:0] stim       [$];
  bit [31:0] expv       [$];
  bit [31:0] maskv      [$];
  // Raw words replace the encoding when set
  bit [31:0] raw        [$];
  int        word_index;

  function int streamed_bits();
    int fields = (stim_fill || prpg ? 0 : 1) + (exp_en ? 1 : 0) + (mask_mode == 2 ? 1 : 0);
    return fields * width;
  endfunction

  function void to_words(ref bit [31:0] words[$]);
    if (raw.size() > 0) begin
      foreach (raw[i]) words.push_back(raw[i]);
      return;
    end
    words.push_back({opcode, operand});
    foreach (ext[i]) words.push_back(ext[i]);
    if (opcode == OPC_SHIFT) pack_records(words);
  endfunction

  // Records back to back from bit 0: stimulus, expected, mask
  local function void pack_records(ref bit [31:0] words[$]);
    int bits_per_record = streamed_bits();
    int total = count * bits_per_record;
    int nwords = (total + 31) / 32;
    int first = words.size();
    int position = 0;
    repeat (nwords) words.push_back(32'h0);
    if (bits_per_record == 0) return;
    for (int cycle = 0; cycle < count; cycle++) begin
      if (!stim_fill && !prpg) put_field(words, first, position, stim[cycle]);
      if (exp_en) put_field(words, first, position, expv[cycle]);
      if (mask_mode == 2) put_field(words, first, position, maskv[cycle]);
    end
  endfunction

  local function void put_field(ref bit [31:0] words[$], input int first, ref int position,
                                input bit [31:0] value);
    for (int lane = 0; lane < width; lane++) begin
      words[first+position/32][position%32] = value[lane];
      position++;
    end
  endfunction

  function int num_words();
    bit [31:0] scratch[$];
    to_words(scratch);
    return scratch.size();
  endfunction
endclass

class sgi_program;
  string           name;
  sgi_instr        instrs      [$];
  bit       [31:0] words       [$];
  // Byte offset of PROG_BASE within its 16-byte line
  int              base_offset;
  // Port state while building
  int              cur_width        = 1;
  bit              cur_par          = 0;
  int              cur_divide       = 2;

  function new(string name = "program");
    this.name = name;
  endfunction

  local function sgi_instr add(bit [7:0] opcode, bit [23:0] operand);
    sgi_instr instr = new();
    instr.opcode  = opcode;
    instr.operand = operand;
    instr.width   = cur_width;
    instrs.push_back(instr);
    return instr;
  endfunction

  function void port(int width, bit par, int divide);
    void'(add(
        OPC_PORT, 24'((width - 1) & 'h1F) | (24'(par) << 5) | (24'((divide - 1) & 'hF) << 8)
    ));
    cur_width = width;
    cur_par = par;
    cur_divide = divide;
  endfunction

  function void select(bit value);
    void'(add(OPC_SELECT, 24'(value)));
  endfunction

  function void dcmp(bit [3:0] level, bit [3:0] follow);
    void'(add(OPC_DCMP, {12'h0, follow, 4'h0, level}));
  endfunction

  // DCMP placed in front of instruction index, for programs already generated
  function void insert_dcmp(int index, bit [3:0] level, bit [3:0] follow);
    sgi_instr instr = add(OPC_DCMP, {12'h0, follow, 4'h0, level});
    void'(instrs.pop_back());
    instrs.insert(index, instr);
  endfunction

  function void mask(bit [31:0] lanes);
    sgi_instr instr = add(OPC_MASK, 0);
    instr.ext.push_back(lanes);
  endfunction

  // Returns the instruction so that expected data can be filled in later
  function sgi_instr shift(int count, bit stim_fill, bit exp_en, int mask_mode, bit rsp,
                           bit [31:0] fill = 0, bit collect = 0, bit prpg = 0);
    sgi_instr instr = add(
        OPC_SHIFT,
        24'(!stim_fill ? 0 : 1) | (24'(exp_en) << 1) | (24'(mask_mode) << 2) | (24'(rsp) << 4) |
            (24'(collect) << 5) | (24'(prpg) << 6)
    );
    instr.count = count;
    instr.collect = collect;
    instr.prpg = prpg;
    instr.stim_fill = stim_fill;
    instr.exp_en = exp_en;
    instr.mask_mode = mask_mode;
    instr.rsp = rsp;
    instr.fill = fill;
    instr.ext.push_back(32'(count));
    if (stim_fill) instr.ext.push_back(fill);
    repeat (count) begin
      instr.stim.push_back(0);
      instr.expv.push_back(0);
      instr.maskv.push_back(0);
    end
    return instr;
  endfunction

  // SHIFT whose stimulus comes from the phase shifter
  function sgi_instr prpg_shift(int count, bit exp_en, int mask_mode, bit rsp, bit collect = 0);
    return shift(count, 0, exp_en, mask_mode, rsp, 0, collect, 1);
  endfunction

  function void prpg(bit [63:0] taps, bit [63:0] seed);
    sgi_instr instr = add(OPC_PRPG, 0);
    instr.ext.push_back(taps[31:0]);
    instr.ext.push_back(taps[63:32]);
    instr.ext.push_back(seed[31:0]);
    instr.ext.push_back(seed[63:32]);
  endfunction

  // Block of K patterns of L shift cycles; at = 0 captures through WRCK and ignores the window
  function sgi_instr lbist(int patterns, int length, int mask_mode, bit collect = 0, bit at = 0,
                           int pulses = 1, bit [7:0] spacing = 0, int window = 0);
    sgi_instr instr = add(
        OPC_LBIST,
        24'(mask_mode & 3) | (24'(collect) << 2) | (24'(at) << 3) | (24'((pulses - 1) & 3) << 5) |
            (24'(spacing) << 8)
    );
    instr.count = patterns;
    instr.mask_mode = mask_mode;
    instr.collect = collect;
    instr.ext.push_back(32'(patterns));
    instr.ext.push_back(32'(length));
    instr.ext.push_back(32'(window));
    return instr;
  endfunction

  function void capture();
    void'(add(OPC_CAPTURE, 0));
  endfunction

  function void update();
    void'(add(OPC_UPDATE, 0));
  endfunction

  function void atspeed(int pulses, bit los, bit [7:0] spacing, int window, bit [31:0] launch = 0);
    sgi_instr instr = add(
        OPC_ATSPEED, 24'((pulses - 1) & 3) | (24'(los) << 2) | (24'(spacing) << 8)
    );
    instr.ext.push_back(32'(window));
    if (los) instr.ext.push_back(launch & low_mask(cur_width));
  endfunction

  function void idle(int cycles);
    void'(add(OPC_IDLE, 24'(cycles)));
  endfunction

  // Extension words: count, interval and limit, fill, expected value, mask
  function sgi_instr poll(int count, int interval, int limit, bit [31:0] fill, bit [31:0] expected,
                          bit [31:0] mask, bit update = 0);
    sgi_instr instr = add(OPC_POLL, 24'(update));
    instr.count = count;
    instr.ext.push_back(32'(count));
    instr.ext.push_back({16'(limit), 16'(interval)});
    instr.ext.push_back(fill);
    instr.ext.push_back(expected);
    instr.ext.push_back(mask);
    return instr;
  endfunction

  function void pattern(int index);
    sgi_instr instr = add(OPC_PATTERN, 24'(index));
    instr.ext.push_back(0);
  endfunction

  function void misr(bit [63:0] taps, bit [63:0] seed);
    sgi_instr instr = add(OPC_MISR, 0);
    instr.ext.push_back(taps[31:0]);
    instr.ext.push_back(taps[63:32]);
    instr.ext.push_back(seed[31:0]);
    instr.ext.push_back(seed[63:32]);
  endfunction

  function sgi_instr check(bit [63:0] expected = 0);
    sgi_instr instr = add(OPC_CHECK, 0);
    instr.ext.push_back(expected[31:0]);
    instr.ext.push_back(expected[63:32]);
    return instr;
  endfunction

  function void end_program();
    void'(add(OPC_END, 0));
  endfunction

  function void raw_words(bit [31:0] values[$]);
    sgi_instr instr = new();
    instr.raw = values;
    instrs.push_back(instr);
  endfunction

  function int line_of_word(int index);
    return (base_offset / 4 + index) / 4;
  endfunction

  // Build the word image, then fill in each PATTERN's line count
  function void pack();
    int pattern_at[$];
    words.delete();
    foreach (instrs[i]) begin
      instrs[i].word_index = words.size();
      instrs[i].to_words(words);
    end
    foreach (instrs[i]) begin
      if (instrs[i].raw.size() == 0 && instrs[i].opcode == OPC_PATTERN) begin
        int here = instrs[i].word_index;
        int next_line = line_of_word(words.size() - 1);
        for (int j = i + 1; j < instrs.size(); j++) begin
          if (instrs[j].raw.size() == 0 &&
              (instrs[j].opcode == OPC_PATTERN || instrs[j].opcode == OPC_END)) begin
            next_line = line_of_word(instrs[j].word_index);
            break;
          end
        end
        instrs[i].ext[0] = 32'(next_line - line_of_word(here) + 1);
        words[here+1] = instrs[i].ext[0];
      end
    end
  endfunction

  function int length_bytes();
    return words.size() * 4;
  endfunction

  function int num_lines();
    return line_of_word(words.size() - 1) + 1;
  endfunction
endclass
