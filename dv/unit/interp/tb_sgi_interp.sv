// Interpreter unit testbench

// Program builder for the documented program format
class sgi_prog_builder;
  bit [31:0] words        [$];
  int        pattern_at   [$];
  int        end_at;
  int        width;
  int        max_width;
  int        poll_percent;
  int        lbist_percent;

  function new(int max_width);
    this.max_width = max_width;
    width          = 1;
    end_at         = -1;
    poll_percent   = 3;
    lbist_percent  = 0;
  endfunction

  function void put(bit [31:0] value);
    words.push_back(value);
  endfunction

  function void port(bit parallel, int lanes, int divide);
    put({8'h01, 12'h000, 4'(divide - 1), 2'b00, parallel, 5'(lanes - 1)});
    width = lanes;
  endfunction

  function void select_wir(bit value);
    put({8'h02, 23'h0, value});
  endfunction

  function void dcmp(bit [3:0] level, bit [3:0] follow);
    put({8'h04, 12'h000, follow, 4'h0, level});
  endfunction

  function void static_mask(bit [31:0] value);
    put(32'h0300_0000);
    put(value);
  endfunction

  // Append a SHIFT and its packed records, padded with zeros
  function void shift(int count, bit fill, bit [31:0] fill_value, bit expect_data, int mask_mode,
                      bit respond, bit collect = 1'b0, bit prpg = 1'b0);
    int     record_bits;
    longint total_bits;
    int     data_words;
    put({8'h10, 17'h0, prpg, collect, respond, 2'(mask_mode), expect_data, fill});
    put({8'h00, 24'(count)});
    if (fill) begin
      put(fill_value);
    end
    record_bits = width * (int'(!fill && !prpg) + int'(expect_data) + int'(mask_mode == 2));
    total_bits  = longint'(count) * record_bits;
    data_words  = int'((total_bits + 31) / 32);
    for (int i = 0; i < data_words; i++) begin
      bit [31:0] value;
      longint    used;
      value = $urandom();
      used  = total_bits - longint'(i) * 32;
      if (used < 32) begin
        value &= (32'h1 << used) - 32'h1;
      end
      put(value);
    end
  endfunction

  function void capture();
    put(32'h1100_0000);
  endfunction

  function void prpg(bit [63:0] taps, bit [63:0] seed);
    put(32'h0500_0000);
    put(taps[31:0]);
    put(taps[63:32]);
    put(seed[31:0]);
    put(seed[63:32]);
  endfunction

  // LBIST block; the window word's upper half is ignored, so it carries noise
  function void lbist(int patterns, int length, int mask_mode, bit collect, bit at_speed,
                      int pulses, int spacing, int window);
    put({8'h16, 8'h00, 8'(spacing), 1'b0, 2'(pulses - 1), 1'b0, at_speed, collect, 2'(mask_mode)});
    put(32'(patterns));
    put(32'(length));
    put({16'($urandom()), 16'(window)});
  endfunction

  function void random_lbist();
    int  mask_mode;
    bit  at_speed;
    mask_mode = $urandom_range(2);
    if (mask_mode == 2) mask_mode = 3;
    at_speed = $urandom_range(1);
    lbist(1 + $urandom_range(($urandom_range(4) == 0) ? 12 : 3),
          1 + $urandom_range(($urandom_range(4) == 0) ? 40 : 5), mask_mode, $urandom_range(1),
          at_speed, 1 + $urandom_range(3), $urandom_range(255),
          at_speed ? 4 + $urandom_range(300) : $urandom_range(16'hFFFF));
  endfunction

  function void random_prpg_shift();
    int mask_mode;
    mask_mode = $urandom_range(3);
    shift(1 + $urandom_range(($urandom_range(3) == 0) ? 60 : 6), 1'b0, 0, $urandom_range(1),
          mask_mode, $urandom_range(1), ($urandom_range(3) == 0), 1'b1);
  endfunction

  function void update();
    put(32'h1200_0000);
  endfunction

  function void atspeed(int pulses, bit los, int spacing, int window, bit [31:0] launch);
    put({8'h13, 8'h00, 8'(spacing), 5'h00, los, 2'(pulses - 1)});
    put({16'h0000, 16'(window)});
    if (los) begin
      put(launch);
    end
  endfunction

  function void idle(int cycles);
    put({8'h14, 24'(cycles)});
  endfunction

  function void poll(bit update, int count, int interval, int limit, bit [31:0] fill,
                     bit [31:0] expect_bits, bit [31:0] mask);
    put({8'h15, 23'h0, update});
    put({8'h00, 24'(count)});
    put({16'(limit), 16'(interval)});
    put(fill);
    put(expect_bits);
    put(mask);
  endfunction

  function void random_poll();
    int count;
    count = 1 + (($urandom_range(3) == 0) ? $urandom_range(24'hFF_FFFE) : $urandom_range(40));
    poll($urandom_range(1), count, ($urandom_range(1) == 0) ? 0 : $urandom_range(16'hFFFF),
         1 + $urandom_range(($urandom_range(1) == 0) ? 16'hFFFE : 5), $urandom(), $urandom(),
         $urandom());
  endfunction

  function void pattern(int index);
    pattern_at.push_back(words.size());
    put({8'h20, 24'(index)});
    put(32'h0);
  endfunction

  function void misr(bit [63:0] taps, bit [63:0] seed);
    put(32'h3000_0000);
    put(taps[31:0]);
    put(taps[63:32]);
    put(seed[31:0]);
    put(seed[63:32]);
  endfunction

  function void check(bit [63:0] expected);
    put(32'h3100_0000);
    put(expected[31:0]);
    put(expected[63:32]);
  endfunction

  function void finish();
    end_at = words.size();
    put(32'h3F00_0000);
  endfunction

  // Write each PATTERN's line count, sometimes a random one
  function void set_line_counts(int base_word, int random_percent);
    for (int k = 0; k < pattern_at.size(); k++) begin
      int here;
      int next_word;
      int lines;
      here = (base_word + pattern_at[k]) / 4;
      if (k + 1 < pattern_at.size()) begin
        next_word = pattern_at[k+1];
      end else if (end_at >= 0) begin
        next_word = end_at;
      end else begin
        next_word = words.size() - 1;
      end
      lines = (base_word + next_word) / 4 - here + 1;
      if ($urandom_range(99) < random_percent) begin
        lines = $urandom_range(80);
      end
      words[pattern_at[k]+1] = 32'(lines);
    end
  endfunction

  // Append one illegal instruction of the given kind
  function void illegal(int variant);
    int lanes;
    case (variant)
      0:  put({8'h06 + 8'($urandom_range(9)), 24'($urandom())});
      1:  put({8'h01, 12'h000, 4'h1, 2'b01, 1'b1, 5'h03});
      2:  put({8'h01, 12'h800, 4'h1, 2'b00, 1'b1, 5'h03});
      3:  put({8'h01, 12'h000, 4'h1, 2'b00, 1'b0, 5'(1 + $urandom_range(max_width - 2))});
      4:  put({8'h01, 12'h000, 4'h0, 2'b00, 1'b1, 5'h00});
      5:  put({8'h02, 24'h000002});
      6: begin
        put(32'h0300_0001);
        put(32'h0);
      end
      7: begin
        put({8'h10, 16'h0, 1'b1, 7'h00});
        put(32'h1);
      end
      8: begin
        put(32'h1000_0000);
        put(32'h0);
      end
      9: begin
        put(32'h1000_0000);
        put(32'h0100_0001);
      end
      10: put(32'h1100_0010);
      11: put(32'h1200_0100);
      12: begin
        put({8'h13, 8'h00, 8'h05, 5'h04, 1'b0, 2'b00});
        put(32'd20);
      end
      13: begin
        put({8'h13, 8'h10, 8'h05, 5'h00, 1'b0, 2'b00});
        put(32'd20);
      end
      14: begin
        put({8'h13, 8'h00, 8'h05, 5'h00, 1'b0, 2'b00});
        put(32'd3);
      end
      15: put(32'h1400_0000);
      16: begin
        put(32'h3000_0040);
        repeat (4) put($urandom());
      end
      17: begin
        put(32'h3100_8000);
        repeat (2) put($urandom());
      end
      18: put(32'h3F00_0001);
      19: put({8'h04, 12'h000, 4'($urandom()), 4'h1 << $urandom_range(3), 4'($urandom())});
      20: put({8'h04, 12'h001 << $urandom_range(11), 4'($urandom()), 4'h0, 4'($urandom())});
      21: begin
        put({8'h15, 23'h1 << $urandom_range(22), 1'($urandom())});
        repeat (5) put(32'h0001_0001);
      end
      22: begin
        put(32'h1500_0000);
        put(32'h0);
        repeat (4) put(32'h0001_0000);
      end
      23: begin
        put(32'h1500_0001);
        put({8'h01 << $urandom_range(7), 24'($urandom_range(1, 24'hFF_FFFF))});
        repeat (4) put(32'h0001_0000);
      end
      24: begin
        put(32'h1500_0000);
        put(32'h0000_0003);
        put({16'h0000, 16'($urandom())});
        repeat (3) put($urandom());
      end
      25: shift(3, 1'b1, $urandom(), 1'b0, 0, 1'b1, 1'b0, 1'b1);
      26: begin
        put({8'h05, 24'h1 << $urandom_range(23)});
        repeat (4) put($urandom());
      end
      27: lbist(0, 5, 0, 1'b0, 1'b0, 1, 0, 0);
      28: lbist(3, 0, 1, 1'b1, 1'b1, 2, 7, 30);
      29: begin
        lbist(3, 5, 0, 1'b0, 1'b0, 1, 0, 0);
        words[words.size()-3][31:24] = 8'h01 << $urandom_range(7);
      end
      30: begin
        lbist(3, 5, 0, 1'b0, 1'b0, 1, 0, 0);
        words[words.size()-2][31:24] = 8'h01 << $urandom_range(7);
      end
      31: lbist(2, 2, 2, 1'b0, 1'b0, 1, 0, 9);
      32: begin
        lbist(2, 2, 0, 1'b0, 1'b1, 1, 0, 9);
        words[words.size()-4][4] = 1'b1;
      end
      33: lbist(2, 2, 3, 1'b1, 1'b1, 4, 255, $urandom_range(3));
      34: begin
        int bit_index;
        lbist(2, 2, 1, 1'b0, 1'b0, 1, 0, 9);
        bit_index = ($urandom_range(8) == 0) ? 7 : 16 + $urandom_range(7);
        words[words.size()-4][bit_index] = 1'b1;
      end
      default: begin
        lanes = max_width + 1;
        put({8'h01, 12'h000, 4'h1, 2'b00, 1'b1, 5'(lanes - 1)});
      end
    endcase
  endfunction

  // Append one random legal instruction
  function void random_instruction(int shift_percent);
    int pick;
    pick = $urandom_range(99);
    if (pick < shift_percent) begin
      random_shift();
    end else if ($urandom_range(99) < poll_percent) begin
      random_poll();
    end else if ($urandom_range(99) < lbist_percent) begin
      case ($urandom_range(2))
        0: random_lbist();
        1: random_prpg_shift();
        default: prpg({$urandom(), $urandom()}, {$urandom(), $urandom()});
      endcase
    end else if ($urandom_range(99) < 8) begin
      dcmp(($urandom_range(1) == 0) ? 4'h0 : 4'($urandom()), 4'($urandom()));
    end else begin
      pick = $urandom_range(99);
      if (pick < 14) begin
        if ($urandom_range(3) == 0) begin
          port(1'b0, 1, 2 + $urandom_range(14));
        end else begin
          port(1'b1, 1 + $urandom_range(max_width - 1), 2 + $urandom_range(14));
        end
      end else if (pick < 20) begin
        select_wir($urandom_range(1));
      end else if (pick < 26) begin
        static_mask($urandom());
      end else if (pick < 36) begin
        capture();
      end else if (pick < 44) begin
        update();
      end else if (pick < 56) begin
        atspeed(1 + $urandom_range(3), $urandom_range(1), $urandom_range(255), 4 + $urandom_range(
                2000), $urandom());
      end else if (pick < 64) begin
        idle(1 + $urandom_range(($urandom_range(9) == 0) ? 24'hFF_FFFF : 300));
      end else if (pick < 80) begin
        pattern($urandom_range(24'hFF_FFFF));
      end else if (pick < 90) begin
        misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
      end else begin
        check({$urandom(), $urandom()});
      end
    end
  endfunction

  function void random_shift();
    int count;
    int pick;
    bit fill;
    bit expect_data;
    int mask_mode;
    bit collect;
    pick        = $urandom_range(99);
    fill        = ($urandom_range(99) < 35);
    expect_data = $urandom_range(1);
    mask_mode   = $urandom_range(3);
    if (pick < 55) begin
      count = 1 + $urandom_range(7);
    end else if (pick < 85) begin
      count = 9 + $urandom_range(55);
    end else if (pick < 97) begin
      count = 65 + $urandom_range(300);
    end else begin
      fill        = 1'b1;
      expect_data = 1'b0;
      mask_mode   = $urandom_range(1) ? 3 : 0;
      count       = 500 + $urandom_range(3000);
    end
    collect = ($urandom_range(3) == 0);
    shift(count, fill, $urandom(), expect_data, mask_mode, $urandom_range(1), collect);
  endfunction
endclass

// Reference model of the step, record and operation streams
class sgi_interp_model;
  bit                   [31:0] mem             [$];
  int                          words;
  int                          base_word;
  int                          start_level;
  int                          num_lines;
  int                          max_width;

  sgi_pkg::step_t              steps           [$];
  sgi_pkg::record_t            recs            [$];
  bit                          rec_launch      [$];
  sgi_pkg::rsp_op_t            ops             [$];
  sgi_pkg::poll_param_t        polls           [$];
  int                          poll_pc         [$];
  int                          poll_prev_pc    [$];
  int                          collects;
  int                          pat_line        [$];
  int                          pat_lines       [$];
  int                          pc_final;
  int                          lead_boundaries;
  int                          first_need;
  bit                          first_seen;
  bit                          spare_records;

  // PRPG register loads, one for each step that takes one, and LBIST blocks
  sgi_pkg::prpg_param_t        prpgs           [$];
  int                          prpg_pc         [$];
  bit                          prpg_pending;
  int                          lbist_blocks;
  longint                      lbist_entries;

  // Corner cases met by this program
  int                          word_straddles;
  int                          line_straddles;
  bit                   [32:0] widths_seen;
  bit                   [ 3:0] mask_modes_seen;
  int                          fills;

  function new(bit [31:0] image[$], int length_words, int base, int level, int max_lanes);
    mem         = image;
    words       = length_words;
    base_word   = base;
    start_level = level;
    max_width   = max_lanes;
    num_lines   = (length_words == 0) ? 0 : (base * 4 + length_words * 4 + 15) / 16;
  endfunction

  function bit [31:0] at(longint index);
    return (index < mem.size()) ? mem[index] : 32'h0;
  endfunction

  function bit [31:0] field(int first, longint offset, int lanes);
    bit [31:0] value;
    bit [31:0] word;
    value = '0;
    for (int i = 0; i < lanes; i++) begin
      word     = at(first + (offset + i) / 32);
      value[i] = word[(offset+i)%32];
    end
    return value;
  endfunction

  function void push_step(sgi_pkg::step_t step);
    if (step.kind != sgi_pkg::STEP_BOUNDARY) begin
      step.prpg_load = prpg_pending;
      prpg_pending   = 1'b0;
    end
    if (!first_seen) begin
      if (step.kind == sgi_pkg::STEP_BOUNDARY) begin
        lead_boundaries++;
      end else begin
        first_seen = 1'b1;
        if (step.kind == sgi_pkg::STEP_SHIFT) begin
          first_need = (step.count >= 2) ? 2 : 1;
        end else if ((step.kind == sgi_pkg::STEP_ATSPEED) && step.los) begin
          first_need = 1;
        end
      end
    end
    steps.push_back(step);
  endfunction

  function sgi_pkg::step_t base_step(sgi_pkg::step_kind_e kind, sgi_pkg::port_cfg_t cfg,
                                     bit [23:0] pattern);
    sgi_pkg::step_t step;
    step         = '0;
    step.kind    = kind;
    step.port    = cfg;
    step.pattern = pattern;
    step.error   = sgi_pkg::CAUSE_DONE;
    return step;
  endfunction

  function void stop(sgi_pkg::cause_e cause, sgi_pkg::port_cfg_t cfg, bit [23:0] pattern);
    sgi_pkg::step_t step;
    step       = base_step(sgi_pkg::STEP_ERROR, cfg, pattern);
    step.error = cause;
    push_step(step);
  endfunction

  function void push_op(sgi_pkg::rsp_op_e op, bit [63:0] arg, bit [23:0] pattern, longint tag);
    sgi_pkg::rsp_op_t item;
    item         = '0;
    item.op      = op;
    item.arg     = arg;
    item.pattern = pattern;
    item.tag     = 32'(tag);
    ops.push_back(item);
  endfunction

  // Interpret the program word by word
  function void run();
    sgi_pkg::port_cfg_t        cfg;
    sgi_pkg::step_t            step;
    bit                 [31:0] static_mask;
    bit                 [23:0] pattern;
    longint                    tag;
    int                        index;
    int                        prev_pc;
    cfg             = '0;
    cfg.width       = 1;
    cfg.div         = 2;
    static_mask     = '0;
    pattern         = '0;
    tag             = 0;
    index           = 0;
    lead_boundaries = 0;
    first_need      = 0;
    first_seen      = 1'b0;
    spare_records   = 1'b0;
    prpg_pending    = 1'b0;
    pc_final        = -1;
    forever begin
      bit [31:0] head;
      bit [ 7:0] opcode;
      bit [23:0] arg;
      int        need;
      prev_pc  = pc_final;
      pc_final = index * 4;
      if (index >= words) begin
        stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
        return;
      end
      head   = mem[index];
      opcode = head[31:24];
      arg    = head[23:0];
      case (opcode)
        8'h01: begin
          if ((arg[23:12] != 0) || (arg[7:6] != 0) || (int'(arg[4:0]) + 1 > max_width)
              || (!arg[5] && (arg[4:0] != 0)) || (arg[11:8] == 0)) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          cfg.parallel = arg[5];
          cfg.width    = 6'(arg[4:0]) + 6'd1;
          cfg.div      = 5'(arg[11:8]) + 5'd1;
          index += 1;
        end
        8'h02: begin
          if (arg[23:1] != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          cfg.select_wir = arg[0];
          index += 1;
        end
        8'h04: begin
          if ((arg[23:12] != 0) || (arg[7:4] != 0)) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          cfg.dcmp_level  = arg[3:0];
          cfg.dcmp_follow = arg[11:8];
          index += 1;
        end
        8'h03: begin
          if (arg != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          if (index + 2 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          static_mask = mem[index+1];
          index += 2;
        end
        8'h10: begin
          if (!shift(index, arg, cfg, static_mask, pattern, tag)) begin
            return;
          end
        end
        8'h11, 8'h12, 8'h3F: begin
          if (arg != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          case (opcode)
            8'h11: push_step(base_step(sgi_pkg::STEP_CAPTURE, cfg, pattern));
            8'h12: push_step(base_step(sgi_pkg::STEP_UPDATE, cfg, pattern));
            default: begin
              push_step(base_step(sgi_pkg::STEP_END, cfg, pattern));
              return;
            end
          endcase
          index += 1;
        end
        8'h13: begin
          bit [31:0] window_word;
          if ((arg[7:3] != 0) || (arg[23:16] != 0)) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          need = 2 + int'(arg[2]);
          if (index + need > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          window_word = mem[index+1];
          if (window_word[15:0] < 4) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          step         = base_step(sgi_pkg::STEP_ATSPEED, cfg, pattern);
          step.pulses  = arg[1:0];
          step.los     = arg[2];
          step.spacing = arg[15:8];
          step.window  = window_word[15:0];
          push_step(step);
          if (arg[2]) begin
            sgi_pkg::record_t launch;
            launch      = '0;
            launch.stim = mem[index+2] & lane_mask(cfg.width);
            recs.push_back(launch);
            rec_launch.push_back(1'b1);
          end
          index += need;
        end
        8'h14: begin
          if (arg == 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          step       = base_step(sgi_pkg::STEP_IDLE, cfg, pattern);
          step.count = arg;
          push_step(step);
          index += 1;
        end
        8'h15: begin
          bit                   [31:0] count_word;
          bit                   [31:0] rate_word;
          sgi_pkg::poll_param_t        param;
          if (arg[23:1] != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          if (index + 6 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          count_word = mem[index+1];
          rate_word  = mem[index+2];
          if ((count_word[31:24] != 0) || (count_word[23:0] == 0) || (rate_word[31:16] == 0)) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          step       = base_step(sgi_pkg::STEP_POLL, cfg, pattern);
          step.count = count_word[23:0];
          push_step(step);
          param             = '0;
          param.update      = arg[0];
          param.interval    = rate_word[15:0];
          param.limit       = rate_word[31:16];
          param.fill        = mem[index+3];
          param.expect_bits = mem[index+4];
          param.mask        = mem[index+5];
          polls.push_back(param);
          poll_pc.push_back(index * 4);
          poll_prev_pc.push_back(prev_pc);
          index += 6;
        end
        8'h20: begin
          bit [31:0] lines_word;
          if (index + 2 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          lines_word = mem[index+1];
          pattern    = arg;
          push_step(base_step(sgi_pkg::STEP_BOUNDARY, cfg, pattern));
          pat_line.push_back((base_word + index) / 4);
          pat_lines.push_back(int'(lines_word[15:0]));
          index += 2;
        end
        8'h05: begin
          sgi_pkg::prpg_param_t param;
          if (arg != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          if (index + 5 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          param.taps = {mem[index+2], mem[index+1]};
          param.seed = {mem[index+4], mem[index+3]};
          // Of two loads with no step between them the later one applies
          if (prpg_pending) begin
            void'(prpgs.pop_back());
          end
          prpgs.push_back(param);
          prpg_pc.push_back(index * 4);
          prpg_pending = 1'b1;
          index += 5;
        end
        8'h16: begin
          if (!lbist(index, arg, cfg, static_mask, pattern, tag)) begin
            return;
          end
        end
        8'h30: begin
          if (arg != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          if (index + 5 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          push_op(sgi_pkg::RSP_TAPS, {mem[index+2], mem[index+1]}, pattern, tag);
          push_op(sgi_pkg::RSP_SEED, {mem[index+4], mem[index+3]}, pattern, tag);
          index += 5;
        end
        8'h31: begin
          if (arg != 0) begin
            stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
            return;
          end
          if (index + 3 > words) begin
            stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
            return;
          end
          push_op(sgi_pkg::RSP_CHECK, {mem[index+2], mem[index+1]}, pattern, tag);
          index += 3;
        end
        default: begin
          stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
          return;
        end
      endcase
    end
  endfunction

  function bit [31:0] lane_mask(int lanes);
    return (lanes >= 32) ? 32'hFFFF_FFFF : ((32'h1 << lanes) - 32'h1);
  endfunction

  // One SHIFT: returns 0 when the program stops here
  function bit shift(inout int index, input bit [23:0] arg, input sgi_pkg::port_cfg_t cfg,
                     input bit [31:0] static_mask, input bit [23:0] pattern, inout longint tag);
    bit                    fill;
    bit                    expect_data;
    int                    mask_mode;
    int                    need;
    bit             [31:0] count_word;
    int                    count;
    bit             [31:0] fill_value;
    int                    lanes;
    int                    record_bits;
    longint                data_words;
    int                    first;
    bit             [31:0] lanes_mask;
    sgi_pkg::step_t        step;
    bit                    prpg;
    fill        = arg[0];
    expect_data = arg[1];
    mask_mode   = int'(arg[3:2]);
    prpg        = arg[6];
    if ((arg[23:7] != 0) || (fill && prpg)) begin
      stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
      return 1'b0;
    end
    need = 2 + int'(fill);
    if (index + need > words) begin
      stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
      return 1'b0;
    end
    count_word = mem[index+1];
    if ((count_word[31:24] != 0) || (count_word[23:0] == 0)) begin
      stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
      return 1'b0;
    end
    count       = int'(count_word[23:0]);
    fill_value  = fill ? mem[index+2] : 32'h0;
    lanes       = int'(cfg.width);
    record_bits = lanes * (int'(!fill && !prpg) + int'(expect_data) + int'(mask_mode == 2));
    data_words  = (longint'(count) * record_bits + 31) / 32;
    first       = index + need;
    if (first + data_words > words) begin
      spare_records = (record_bits > 0);
      stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
      return 1'b0;
    end
    step         = base_step(sgi_pkg::STEP_SHIFT, cfg, pattern);
    step.count   = count_word[23:0];
    step.respond = arg[4];
    step.collect = arg[5];
    step.prpg    = prpg;
    push_step(step);
    collects += int'(arg[5]);
    lanes_mask                 = lane_mask(lanes);
    widths_seen[lanes]         = 1'b1;
    mask_modes_seen[mask_mode] = 1'b1;
    fills += int'(fill);
    for (int r = 0; r < count; r++) begin
      sgi_pkg::record_t        rec;
      longint                  offset;
      longint                  start_bit;
      bit               [31:0] mask_bits;
      offset    = longint'(r) * record_bits;
      start_bit = longint'(base_word + first) * 32 + offset;
      if (record_bits > 0) begin
        if ((start_bit % 32) + record_bits > 32) word_straddles++;
        if ((start_bit % 128) + record_bits > 128) line_straddles++;
      end
      rec = '0;
      if (fill) begin
        rec.stim = fill_value & lanes_mask;
      end else if (!prpg) begin
        rec.stim = field(first, offset, lanes) & lanes_mask;
        offset += lanes;
      end
      if (expect_data) begin
        rec.expect_bits  = field(first, offset, lanes) & lanes_mask;
        rec.expect_valid = 1'b1;
        offset += lanes;
      end
      case (mask_mode)
        0:       mask_bits = '0;
        1:       mask_bits = static_mask;
        2:       mask_bits = field(first, offset, lanes);
        default: mask_bits = '1;
      endcase
      rec.mask = mask_bits | ~lanes_mask;
      recs.push_back(rec);
      rec_launch.push_back(1'b0);
    end
    if (arg[4] || arg[5]) begin
      tag += count;
    end
    index = first + int'(data_words);
    return 1'b1;
  endfunction

  // One LBIST block: K times a SHIFT of L from the PRPG and the capture, then
  // the unload; returns 0 when the program stops here
  function bit lbist(inout int index, input bit [23:0] arg, input sgi_pkg::port_cfg_t cfg,
                     input bit [31:0] static_mask, input bit [23:0] pattern, inout longint tag);
    int                    mask_mode;
    bit                    at_speed;
    bit             [31:0] patterns_word;
    bit             [31:0] length_word;
    bit             [31:0] window_word;
    int                    patterns;
    int                    length;
    bit             [31:0] mask_bits;
    sgi_pkg::step_t        step;
    sgi_pkg::step_t        capture;
    mask_mode = int'(arg[1:0]);
    at_speed  = arg[3];
    if ((arg[23:16] != 0) || arg[7] || arg[4] || (mask_mode == 2)) begin
      stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
      return 1'b0;
    end
    if (index + 4 > words) begin
      stop(sgi_pkg::CAUSE_LENGTH_ERROR, cfg, pattern);
      return 1'b0;
    end
    patterns_word = mem[index+1];
    length_word   = mem[index+2];
    window_word   = mem[index+3];
    if ((patterns_word[31:24] != 0) || (patterns_word[23:0] == 0) || (length_word[31:24] != 0)
        || (length_word[23:0] == 0) || (at_speed && (window_word[15:0] < 4))) begin
      stop(sgi_pkg::CAUSE_ILLEGAL_INSTR, cfg, pattern);
      return 1'b0;
    end
    patterns = int'(patterns_word[23:0]);
    length   = int'(length_word[23:0]);
    case (mask_mode)
      0:       mask_bits = '0;
      1:       mask_bits = static_mask;
      default: mask_bits = '1;
    endcase
    capture = base_step(at_speed ? sgi_pkg::STEP_ATSPEED : sgi_pkg::STEP_CAPTURE, cfg, pattern);
    if (at_speed) begin
      capture.pulses  = arg[6:5];
      capture.spacing = arg[15:8];
      capture.window  = window_word[15:0];
    end
    for (int p = 0; p <= patterns; p++) begin
      step         = base_step(sgi_pkg::STEP_SHIFT, cfg, pattern);
      step.count   = length_word[23:0];
      step.respond = (p != 0);
      step.collect = (p != 0) && arg[2];
      step.prpg    = 1'b1;
      push_step(step);
      for (int r = 0; r < length; r++) begin
        sgi_pkg::record_t rec;
        rec      = '0;
        rec.mask = mask_bits | ~lane_mask(int'(cfg.width));
        recs.push_back(rec);
        rec_launch.push_back(1'b0);
      end
      if (p < patterns) begin
        push_step(capture);
      end
    end
    collects += arg[2] ? patterns : 0;
    tag += longint'(patterns) * length;
    lbist_blocks++;
    lbist_entries += longint'(patterns + 1) * length + patterns;
    index += 4;
    return 1'b1;
  endfunction
endclass

module tb_sgi_interp;
  import sgi_pkg::*;

  localparam int unsigned RING = RING_LINES;
  localparam int unsigned LEVEL_MAX = RING_LINES - MAX_BURST_BEATS;
  localparam int unsigned QUEUE_STEPS = 8;

  logic                           clk;
  logic                           rst_n;
  logic                           job_start;
  logic                           flush;
  logic        [  AXI_ADDR_W-1:0] prog_base;
  logic        [  PROG_LEN_W-1:0] prog_len;
  logic        [     LEVEL_W-1:0] start_level;
  logic                           line_valid;
  logic        [  AXI_DATA_W-1:0] line_data;
  logic                           line_ready;
  logic        [PROG_LINES_W-1:0] committed;
  logic                           step_valid;
  step_t                          step;
  logic                           step_ready;
  logic                           rec_valid;
  record_t                        rec;
  logic                           rec_ready;
  logic                           op_valid;
  rsp_op_t                        op;
  logic                           op_ready;
  logic                           pattern_release;
  logic                           ready;
  logic                           dispatch;
  logic        [            31:0] pc;

  poll_param_t                    poll_param;
  logic                           poll_taken;
  prpg_param_t                    prpg_param;
  logic                           prpg_taken;

  sgi_interp dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_start_i      (job_start),
      .flush_i          (flush),
      .run_flush_i      (flush),
      .dispatch_i       (dispatch),
      .prog_base_i      (prog_base),
      .prog_len_i       (prog_len),
      .start_level_i    (start_level),
      .crc_en_i         (1'b0),
      .prog_crc_i       ('0),
      .verify_i         (1'b0),
      .verify_start_i   (1'b0),
      .crc_done_o       (),
      .crc_match_o      (),
      .crc_value_o      (),
      .line_valid_i     (line_valid),
      .line_data_i      (line_data),
      .line_ready_o     (line_ready),
      .committed_i      (committed),
      .step_valid_o     (step_valid),
      .step_o           (step),
      .step_ready_i     (step_ready),
      .rec_valid_o      (rec_valid),
      .rec_o            (rec),
      .rec_ready_i      (rec_ready),
      .op_valid_o       (op_valid),
      .op_o             (op),
      .op_ready_i       (op_ready),
      .pattern_release_o(pattern_release),
      .ready_o          (ready),
      .pc_o             (pc),
      .poll_param_o     (poll_param),
      .poll_taken_i     (poll_taken),
      .prpg_param_o     (prpg_param),
      .prpg_taken_i     (prpg_taken)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Job under test
  sgi_interp_model                  model;
  bit              [AXI_DATA_W-1:0] image             [$];
  int                               num_lines;
  bit                               job_on;
  bit                               armed;
  bit                               quiet;
  bit                               hold_steps;
  int                               steps_pushed;
  int                               line_percent;
  int                               commit_percent;
  int                               step_percent;
  int                               rec_percent;
  int                               op_percent;

  // Progress of the job
  int                               taken;
  int                               commit_count;
  int                               steps_got;
  int                               recs_got;
  int                               ops_got;
  int                               releases;
  int                               boundaries_got;
  int                               burst_steps;
  int                               burst_recs;
  int                               due_cycles;
  longint                           cycle;
  longint                           first_rec_cycle;
  longint                           last_rec_cycle;
  longint                           first_step_cycle;
  longint                           last_step_cycle;

  // Totals
  int                               errors;
  int                               jobs;
  int                               total_steps;
  int                               total_recs;
  int                               total_ops;
  int                               total_releases;
  int                               word_straddles;
  int                               line_straddles;
  bit              [          32:0] widths_seen;
  bit              [           3:0] mask_modes_seen;
  bit              [           3:0] offsets_seen;
  bit              [           3:0] end_offsets_seen;
  int                               fills;
  int                               illegal_jobs;
  int                               dcmp_steps;
  int                               overrun_jobs;
  int                               length_jobs;
  int                               flushes;
  int                               resets;
  int                               check_flushes;
  int                               slow_ready_checks;
  int                               edge_jobs;

  // Commits that find every earlier line taken, and the count of the cycle
  // before
  int                               front_commits;
  logic            [PROG_LINES_W-1:0] prev_committed;

  // Dispatch, a given number of cycles after ready or a drawn one when
  // dispatch_delay is negative. The consumers start at ready, as before, so
  // dispatch moves only the lead.
  bit                               dispatched;
  int                               dispatch_wait;
  int                               dispatch_delay;

  // Lines handed over only below line_allow when it is not negative, and
  // the cycles of the job in which the bench handed over a line and
  // dispatched
  int                               line_allow;
  longint                           line_cycles        [$];
  longint                           dispatch_cycle;

  // Release holds as the bench sees them. A commit at the front holds from
  // its cycle up to the first later cycle with every committed line taken or
  // three lines held (line_ready low), the PATTERN decodes and the stop come
  // from the queue pushes, and only the lead is taken from the interpreter.
  bit                               behind;
  bit                               stopped;
  int                               pats_decoded;
  bit                               held_before;
  bit                               held_now;
  longint                           release_cycles     [$];
  int                               front_holds;
  int                               lead_holds;

  // POLL register
  int                               polls_taken;
  int                               take_wait;
  int                               take_max;
  bit                               take_now;
  bit                               take_at_pop;
  bit                               take_at_once;
  longint                           last_taken_cycle;
  int                               poll_percent;
  int                               total_polls;
  int                               held_polls;
  int                               collect_steps;

  // PRPG register
  int                               prpg_takes;
  int                               prpg_take_wait;
  int                               prpg_take_max;
  bit                               prpg_take_now;
  bit                               prpg_take_at_pop;
  int                               prpg_decodes;
  int                               prpg_out_now;
  int                               prpg_out_before;
  int                               total_prpg_takes;
  int                               held_prpgs;
  longint                           last_prpg_take_cycle;
  int                               lbist_percent;
  int                               total_lbist_blocks;
  longint                           total_lbist_entries;

  assign poll_taken = take_now || (take_at_pop && step_valid && step_ready && (step.kind == STEP_POLL));
  assign prpg_taken = prpg_take_now || (prpg_take_at_pop && step_valid && step_ready && step.prpg_load);

  function automatic void fail(string text);
    errors++;
    $error("job %0d cycle %0d: %s", jobs, cycle, text);
  endfunction

  function automatic string step_text(step_t value);
    return $sformatf(
        "%s port=%0d/%0d/%0d/%0d dcmp=%h/%h count=%0d rsp=%0d collect=%0d pulses=%0d los=%0d spacing=%0d window=%0d pattern=%0d error=%0d prpg=%0d load=%0d",
        value.kind.name(),
        value.port.parallel,
        value.port.width,
        value.port.div,
        value.port.select_wir,
        value.port.dcmp_level,
        value.port.dcmp_follow,
        value.count,
        value.respond,
        value.collect,
        value.pulses,
        value.los,
        value.spacing,
        value.window,
        value.pattern,
        value.error,
        value.prpg,
        value.prpg_load
    );
  endfunction

  // Compare the fields that each step kind defines
  function automatic void check_step(step_t got);
    step_t want;
    bit    same;
    // Boundaries folded into the entry come first; a boundary entry carries
    // the set-up and index of the last PATTERN of its run
    for (int b = 0; b < int'(got.bounds); b++) begin
      if (steps_got >= model.steps.size()) begin
        fail($sformatf("extra boundary in %s", step_text(got)));
        return;
      end
      want = model.steps[steps_got];
      same = (want.kind == STEP_BOUNDARY);
      if ((got.kind == STEP_BOUNDARY) && (b + 1 == int'(got.bounds))) begin
        same &= (got.port == want.port) && (got.pattern == want.pattern);
      end
      if (!same) begin
        fail($sformatf(
             "step %0d is a boundary of %s, expected %s", steps_got, step_text(got), step_text(want)
             ));
      end
      boundaries_got++;
      if (steps_got == 0) begin
        first_step_cycle = cycle;
      end
      last_step_cycle = cycle;
      steps_got++;
    end
    if (got.kind == STEP_BOUNDARY) begin
      if (got.bounds == '0) begin
        fail("boundary entry with no count");
      end
      return;
    end
    if (steps_got >= model.steps.size()) begin
      fail($sformatf("extra step %s", step_text(got)));
      return;
    end
    want = model.steps[steps_got];
    if ((want.port.dcmp_level != '0) || (want.port.dcmp_follow != '0)) begin
      dcmp_steps++;
    end
    same = (got.kind == want.kind) && (got.port == want.port) && (got.pattern == want.pattern)
           && (got.prpg_load == want.prpg_load) && (got.prpg == want.prpg);
    case (want.kind)
      STEP_SHIFT: begin
        same &= (got.count == want.count) && (got.respond == want.respond)
                && (got.collect == want.collect) && (got.prpg == want.prpg);
      end
      STEP_IDLE:  same &= (got.count == want.count);
      STEP_POLL:  same &= (got.count == want.count);
      STEP_ATSPEED: begin
        same &= (got.pulses == want.pulses) && (got.los == want.los) && (got.spacing == want.spacing)
                && (got.window == want.window);
      end
      STEP_ERROR: same &= (got.error == want.error);
      default: begin
      end
    endcase
    if (!same) begin
      fail($sformatf("step %0d is %s, expected %s", steps_got, step_text(got), step_text(want)));
    end
    if (steps_got == 0) begin
      first_step_cycle = cycle;
    end
    last_step_cycle = cycle;
    steps_got++;
  endfunction

  function automatic void check_record(record_t got);
    record_t want;
    bit      same;
    if (recs_got >= model.recs.size()) begin
      if (!model.spare_records) begin
        fail($sformatf("extra record stim=%h", got.stim));
      end
      recs_got++;
      return;
    end
    want = model.recs[recs_got];
    if (model.rec_launch[recs_got]) begin
      same = (got.stim == want.stim) && !got.expect_valid;
    end else begin
      same = (got == want);
    end
    if (!same) begin
      fail($sformatf(
           "record %0d is stim=%h exp=%h mask=%h ev=%0d, expected stim=%h exp=%h mask=%h ev=%0d",
           recs_got,
           got.stim,
           got.expect_bits,
           got.mask,
           got.expect_valid,
           want.stim,
           want.expect_bits,
           want.mask,
           want.expect_valid
           ));
    end
    if (recs_got == 0) begin
      first_rec_cycle = cycle;
    end
    last_rec_cycle = cycle;
    recs_got++;
  endfunction

  function automatic string poll_text(poll_param_t value);
    return $sformatf(
        "fill=%h expect=%h mask=%h interval=%0d limit=%0d update=%0d",
        value.fill,
        value.expect_bits,
        value.mask,
        value.interval,
        value.limit,
        value.update
    );
  endfunction

  // The register must hold the POLL whose step is visible or waiting to be taken
  function automatic void check_poll_param(string when);
    if (polls_taken >= model.polls.size()) begin
      fail($sformatf("POLL register %s with no POLL left", when));
    end else if (poll_param !== model.polls[polls_taken]) begin
      fail($sformatf(
           "POLL %0d register %s is %s, expected %s",
           polls_taken,
           when,
           poll_text(
               poll_param
           ),
           poll_text(
               model.polls[polls_taken]
           )
           ));
    end
  endfunction

  // A POLL decodes no earlier than the cycle after the take of the POLL before
  function automatic void check_poll_hold();
    int next;
    next = polls_taken + 1;
    if ((next < model.poll_pc.size()) && (pc == 32'(model.poll_pc[next]))) begin
      fail($sformatf("POLL %0d at byte %0d decoded before POLL %0d was taken", next, pc, polls_taken
           ));
    end
    if ((polls_taken > 0) && (cycle == last_taken_cycle + 1) && (polls_taken < model.poll_pc.size())
        && (pc == 32'(model.poll_pc[polls_taken]))) begin
      fail($sformatf(
           "POLL %0d decoded in the cycle POLL %0d was taken", polls_taken, polls_taken - 1));
    end
    if (step_valid && (step.kind == STEP_POLL) && (polls_taken > 0)
        && (cycle < last_taken_cycle + 2)) begin
      fail($sformatf(
           "POLL %0d step queued %0d cycles after the take of POLL %0d",
           polls_taken,
           cycle - last_taken_cycle,
           polls_taken - 1
           ));
    end
  endfunction

  function automatic string prpg_text(prpg_param_t value);
    return $sformatf("taps=%h seed=%h", value.taps, value.seed);
  endfunction

  // The register must hold the load whose step is pushed and not yet taken
  function automatic void check_prpg_param(string when);
    if (prpg_takes >= model.prpgs.size()) begin
      fail($sformatf("PRPG register %s with no load left", when));
    end else if (prpg_param !== model.prpgs[prpg_takes]) begin
      fail($sformatf("PRPG load %0d register %s is %s, expected %s", prpg_takes, when, prpg_text(
           prpg_param), prpg_text(model.prpgs[prpg_takes])));
    end
  endfunction

  // A PRPG decodes only while no pushed step waits to take the register. The
  // PC shows a decode in the cycle after it, so the test is on the register's
  // state at the start of the cycle before.
  function automatic void check_prpg_hold();
    if ((prpg_decodes < model.prpg_pc.size()) && (pc == 32'(model.prpg_pc[prpg_decodes]))) begin
      if (prpg_out_before != 0) begin
        fail($sformatf("PRPG %0d at byte %0d decoded while the register was held", prpg_decodes, pc
             ));
      end
      if ((prpg_decodes > 0) && (cycle == last_prpg_take_cycle + 2)) begin
        held_prpgs++;
      end
      prpg_decodes++;
    end
  endfunction

  // Count a take that found the next POLL waiting on the register alone
  function automatic void count_held_poll();
    int next;
    int last_line;
    next = polls_taken + 1;
    if (next < model.poll_pc.size()) begin
      last_line = (model.base_word + model.poll_pc[next] / 4 + 5) / 4;
      if ((pc == 32'(model.poll_prev_pc[next])) && (taken > last_line)) begin
        held_polls++;
      end
    end
  endfunction

  function automatic void check_op(rsp_op_t got);
    rsp_op_t want;
    bit      same;
    if (ops_got >= model.ops.size()) begin
      fail($sformatf("extra op %s", got.op.name()));
      return;
    end
    want = model.ops[ops_got];
    same = (got.op == want.op) && (got.arg == want.arg) && (got.tag == want.tag);
    if (want.op == RSP_CHECK) begin
      same &= (got.pattern == want.pattern);
    end
    if (!same) begin
      fail($sformatf(
           "op %0d is %s arg=%h tag=%0d pattern=%0d, expected %s arg=%h tag=%0d pattern=%0d",
           ops_got,
           got.op.name(),
           got.arg,
           got.tag,
           got.pattern,
           want.op.name(),
           want.arg,
           want.tag,
           want.pattern
           ));
    end
    ops_got++;
  endfunction

  function automatic int release_target(int k);
    int line;
    int target;
    line   = model.pat_line[k];
    target = line + model.pat_lines[k];
    if (line + int'(start_level) < target) begin
      target = line + int'(start_level);
    end
    if (num_lines < target) begin
      target = num_lines;
    end
    return target;
  endfunction

  // A release must follow the start rule, in order
  function automatic void check_release();
    if (releases >= model.pat_line.size()) begin
      fail("release with no pattern left");
    end else begin
      if (int'(committed) < release_target(releases)) begin
        fail($sformatf(
             "pattern %0d released at C=%0d, rule needs %0d",
             releases,
             committed,
             release_target(
                 releases
             )
             ));
      end
      if (taken <= model.pat_line[releases]) begin
        fail($sformatf(
             "pattern %0d released before its line %0d was read", releases, model.pat_line[releases]
             ));
      end
    end
    releases++;
  endfunction

  // Check ready against the queued state
  function automatic void check_armed();
    int need;
    need = (model.lead_boundaries < QUEUE_STEPS) ? model.lead_boundaries : QUEUE_STEPS;
    if (releases < need) begin
      fail($sformatf("ready with %0d of %0d leading boundaries released", releases, need));
    end
    // The first leading boundary is queued on its own, and the rest are
    // folded into the first step
    burst_steps = ((model.lead_boundaries < 1) ? model.lead_boundaries : 1) + 1;
    burst_recs = model.first_need;
    armed = 1'b1;
    if (dispatch_delay >= 0) begin
      dispatch_wait = dispatch_delay;
    end else begin
      dispatch_wait = ($urandom_range(3) == 0) ? $urandom_range(40) : 0;
    end
  endfunction

  // Check the outputs at each clock edge, then drive the next cycle
  always @(posedge clk) begin
    bit front_now;
    bit in_hand;
    bit pat_now;
    bit newest;
    bit late;
    cycle++;
    if (rst_n) begin
      if (job_on && dut.u_issue.u_out.step_push_i && (dut.u_issue.u_out.step_i.kind != STEP_BOUNDARY)) begin
        steps_pushed++;
      end
      // A commit that finds every earlier line taken
      front_now = job_on && !job_start && (committed > prev_committed)
                  && (taken == int'(prev_committed));
      in_hand = (taken == int'(committed)) || !line_ready;
      if (front_now) front_commits++;
      prev_committed = committed;
      if (line_valid && line_ready) begin
        taken++;
        line_cycles.push_back(cycle);
      end
      if (dispatch) dispatch_cycle = cycle;
      if (quiet && (step_valid || rec_valid || op_valid || pattern_release || ready || line_ready)) begin
        fail("output active between jobs");
      end
      if (step_ready && (burst_steps > 0)) begin
        if (!step_valid) begin
          fail("first steps not queued when ready rose");
        end
        burst_steps--;
      end
      if (rec_ready && (burst_recs > 0)) begin
        if (!rec_valid) begin
          fail("first records not queued when ready rose");
        end
        burst_recs--;
      end
      // PC still holds the last job's value in the start cycle
      if (job_on && !job_start) begin
        check_poll_hold();
      end
      if (poll_taken) begin
        check_poll_param("at its take");
        count_held_poll();
        polls_taken++;
        last_taken_cycle = cycle;
      end else if (take_wait > 0) begin
        check_poll_param("while its step waits");
      end else if (step_valid && (step.kind == STEP_POLL)) begin
        check_poll_param("while its step is queued");
      end
      if (step_valid && step_ready && (step.kind == STEP_POLL) && !poll_taken) begin
        take_wait = 1 + $urandom_range(take_max);
      end
      if (job_on && !job_start) begin
        check_prpg_hold();
      end
      if (prpg_taken) begin
        check_prpg_param("at its take");
        prpg_takes++;
        last_prpg_take_cycle = cycle;
      end else if (prpg_out_now > 0) begin
        check_prpg_param("while its step waits");
      end
      if (step_valid && step_ready && step.prpg_load && !prpg_taken) begin
        prpg_take_wait = 1 + $urandom_range(prpg_take_max);
      end
      prpg_out_before = prpg_out_now;
      if (job_on && dut.u_issue.u_out.step_push_i && dut.u_issue.u_out.step_i.prpg_load) begin
        prpg_out_now++;
      end
      if (prpg_taken) begin
        prpg_out_now--;
      end
      if (step_valid && step_ready) begin
        check_step(step);
      end
      if (rec_valid && rec_ready) begin
        check_record(rec);
      end
      if (op_valid && op_ready) begin
        check_op(op);
      end
      if (pattern_release) begin
        if (held_before) begin
          fail($sformatf("pattern %0d released while held", releases));
        end
        release_cycles.push_back(cycle - 1);
        check_release();
      end

      // Hold of this cycle on the PATTERN to be released next: only the
      // newest one decoded behind the first step, before the stop
      pat_now = job_on && dut.rel_push;
      newest  = job_on && !stopped && (releases >= model.lead_boundaries)
                && ((pats_decoded == releases + 1) || ((pats_decoded == releases) && pat_now));
      late    = dut.u_lead.lead_q[7];
      held_now = newest && (front_now || behind || late);
      if (held_now && (releases < model.pat_line.size())
          && (int'(committed) >= release_target(releases))) begin
        if (front_now || behind) begin
          front_holds++;
        end else begin
          lead_holds++;
        end
      end
      held_before = held_now;
      behind = job_on && !job_start && (front_now || (behind && !in_hand));
      if (pat_now) pats_decoded++;
      if (job_on && dut.u_issue.u_out.step_push_i
          && (dut.u_issue.u_out.step_i.kind inside {STEP_END, STEP_ERROR})) begin
        stopped = 1'b1;
      end
      if (job_on && !armed && ready) begin
        check_armed();
      end
      if (job_on && (releases < model.pat_line.size()) && (boundaries_got > releases)
          && !held_now && (int'(committed) >= release_target(releases))) begin
        due_cycles++;
        if (due_cycles > 3) begin
          fail($sformatf("pattern %0d due and not released", releases));
          due_cycles = 0;
        end
      end else begin
        due_cycles = 0;
      end
    end

    // Drive lines, committed count and consumers for the next cycle
    if (!rst_n) begin
      line_valid  <= 1'b0;
      dispatch    <= 1'b0;
      step_ready  <= 1'b0;
      rec_ready   <= 1'b0;
      op_ready    <= 1'b0;
      take_now    <= 1'b0;
      take_at_pop <= 1'b0;
      prpg_take_now    <= 1'b0;
      prpg_take_at_pop <= 1'b0;
    end else begin
      take_now <= 1'b0;
      if (take_wait > 0) begin
        take_wait--;
        take_now <= job_on && (take_wait == 0);
      end
      take_at_pop <= take_at_once || ($urandom_range(2) == 0);
      prpg_take_now <= 1'b0;
      if (prpg_take_wait > 0) begin
        prpg_take_wait--;
        prpg_take_now <= job_on && (prpg_take_wait == 0);
      end
      prpg_take_at_pop <= take_at_once || ($urandom_range(2) == 0);
      if (job_on && (commit_count < num_lines) && (commit_count < taken + int'(RING))
          && ($urandom_range(
              99
          ) < commit_percent)) begin
        commit_count += 1 + $urandom_range(3);
        if (commit_count > num_lines) commit_count = num_lines;
        if (commit_count > taken + int'(RING)) commit_count = taken + int'(RING);
      end
      committed <= PROG_LINES_W'(commit_count);
      if (!job_on) begin
        line_valid <= 1'b0;
      end else if (!(line_valid && !line_ready)) begin
        if (job_on && (taken < commit_count) && ((line_allow < 0) || (taken < line_allow))
            && ($urandom_range(99) < line_percent)) begin
          line_valid <= 1'b1;
          line_data  <= image[taken];
        end else begin
          line_valid <= 1'b0;
          line_data  <= {4{$urandom()}};
        end
      end
      dispatch <= 1'b0;
      if (job_on && armed && !dispatched) begin
        if (dispatch_wait <= 0) begin
          dispatch   <= 1'b1;
          dispatched = 1'b1;
        end else begin
          dispatch_wait--;
        end
      end
      step_ready <= job_on && armed && !hold_steps && (boundaries_got <= releases)
                    && ((burst_steps > 0) || ($urandom_range(
          99
      ) < step_percent));
      rec_ready <= job_on && armed && ((burst_recs > 0) || ($urandom_range(99) < rec_percent));
      op_ready <= job_on && ($urandom_range(99) < op_percent);
    end
  end

  // Lay out the lines that hold the program, with other data around it
  function automatic void build_image(bit [31:0] words[$], int base_word, int length_words);
    int first_word;
    image.delete();
    num_lines = (length_words == 0) ? 0 : (base_word * 4 + length_words * 4 + 15) / 16;
    for (int line = 0; line < num_lines; line++) begin
      bit [AXI_DATA_W-1:0] value;
      for (int j = 0; j < 4; j++) begin
        first_word = line * 4 + j - base_word;
        if ((first_word >= 0) && (first_word < words.size())) begin
          value[32*j+:32] = words[first_word];
        end else begin
          value[32*j+:32] = $urandom();
        end
      end
      image.push_back(value);
    end
  endfunction

  task automatic set_traffic(int line_pct, int commit_pct, int step_pct, int rec_pct, int op_pct);
    line_percent   = line_pct;
    commit_percent = commit_pct;
    step_percent   = step_pct;
    rec_percent    = rec_pct;
    op_percent     = op_pct;
  endtask

  task automatic random_traffic();
    set_traffic(20 + $urandom_range(80), 20 + $urandom_range(80), 20 + $urandom_range(80),
                20 + $urandom_range(80), 10 + $urandom_range(90));
    take_max = ($urandom_range(3) == 0) ? $urandom_range(60) : $urandom_range(6);
    prpg_take_max = ($urandom_range(3) == 0) ? $urandom_range(60) : $urandom_range(6);
  endtask

  // Start a job; returns once it is running
  task automatic start_job(sgi_prog_builder prog, int base_word, int length_words, int level,
                           bit now = 1'b0);
    model = new(prog.words, length_words, base_word, level, MAX_PORT_W);
    model.run();
    build_image(prog.words, base_word, length_words);
    if (!now) begin
      @(negedge clk);
    end
    jobs++;
    quiet                   = 1'b0;
    prog_base               = {8'h80, 24'($urandom()), 4'(base_word * 4)};
    prog_len                = PROG_LEN_W'(length_words * 4);
    start_level             = LEVEL_W'(level);
    taken                   = 0;
    commit_count            = 0;
    steps_got               = 0;
    recs_got                = 0;
    ops_got                 = 0;
    releases                = 0;
    boundaries_got          = 0;
    steps_pushed            = 0;
    burst_steps             = 0;
    burst_recs              = 0;
    due_cycles              = 0;
    polls_taken             = 0;
    take_wait               = 0;
    last_taken_cycle        = -10;
    prpg_takes              = 0;
    prpg_take_wait          = 0;
    prpg_decodes            = 0;
    prpg_out_now            = 0;
    prpg_out_before         = 0;
    last_prpg_take_cycle    = -10;
    armed                   = 1'b0;
    dispatched              = 1'b0;
    behind                  = 1'b0;
    stopped                 = 1'b0;
    pats_decoded            = 0;
    held_before             = 1'b0;
    release_cycles.delete();
    line_cycles.delete();
    dispatch_cycle          = -1;
    job_on                  = 1'b1;
    job_start               = 1'b1;
    offsets_seen[base_word] = 1'b1;
    if (length_words > 0) begin
      end_offsets_seen[(base_word+length_words)%4] = 1'b1;
    end
    @(negedge clk);
    job_start = 1'b0;

    // Check that PC starts from zero: no decode can follow in the start cycle
    if (pc !== '0) begin
      fail($sformatf("pc is %0d after the job start, expected 0", pc));
    end
  endtask

  // End a job with a flush and check that every queue empties
  task automatic flush_job();
    job_on    = 1'b0;
    armed     = 1'b0;
    dispatched = 1'b0;
    take_wait = 0;
    prpg_take_wait = 0;
    prpg_out_now = 0;
    flush     = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    @(negedge clk);
    quiet = 1'b1;
    flushes++;
  endtask

  function automatic bit job_done();
    return (steps_got >= model.steps.size()) && (ops_got >= model.ops.size())
           && (recs_got >= model.recs.size()) && (releases >= model.pat_line.size())
           && (polls_taken >= model.polls.size()) && (prpg_takes >= model.prpgs.size());
  endfunction

  // Run one job to its end and check the totals
  task automatic run_job(sgi_prog_builder prog, int base_word, int length_words, int level,
                         bit now = 1'b0);
    start_job(prog, base_word, length_words, level, now);
    end_job(prog);
  endtask

  // Wait for the end of the running job, check its totals and flush it
  task automatic end_job(sgi_prog_builder prog);
    longint limit;
    limit = 4000 + 40 * (prog.words.size() + model.recs.size() + model.steps.size());
    while (!job_done() && (limit > 0)) begin
      @(negedge clk);
      limit--;
    end
    if (!job_done()) begin
      fail($sformatf(
           "watchdog: steps %0d/%0d records %0d/%0d ops %0d/%0d releases %0d/%0d polls %0d/%0d prpg %0d/%0d ready=%0d",
           steps_got,
           model.steps.size(),
           recs_got,
           model.recs.size(),
           ops_got,
           model.ops.size(),
           releases,
           model.pat_line.size(),
           polls_taken,
           model.polls.size(),
           prpg_takes,
           model.prpgs.size(),
           armed
           ));
    end
    repeat (40) @(negedge clk);
    if (pc !== 32'(model.pc_final)) begin
      fail($sformatf("pc is %0d, expected %0d", pc, model.pc_final));
    end
    if (!armed && (model.steps.size() > 0)) begin
      fail("ready never rose");
    end
    if (model.spare_records) begin
      overrun_jobs++;
    end
    if (model.steps[model.steps.size()-1].kind == STEP_ERROR) begin
      if (model.steps[model.steps.size()-1].error == CAUSE_ILLEGAL_INSTR) begin
        illegal_jobs++;
      end else begin
        length_jobs++;
      end
    end
    total_steps += steps_got;
    total_recs += recs_got;
    total_ops += ops_got;
    total_releases += releases;
    total_polls += polls_taken;
    total_prpg_takes += prpg_takes;
    total_lbist_blocks += model.lbist_blocks;
    total_lbist_entries += model.lbist_entries;
    if (prpg_decodes != model.prpg_pc.size()) begin
      fail($sformatf("%0d of %0d PRPG decodes seen on the PC", prpg_decodes, model.prpg_pc.size()));
    end
    collect_steps += model.collects;
    word_straddles += model.word_straddles;
    line_straddles += model.line_straddles;
    widths_seen |= model.widths_seen;
    mask_modes_seen |= model.mask_modes_seen;
    fills += model.fills;
    flush_job();
    repeat ($urandom_range(3)) @(negedge clk);
  endtask

  // Directed programs
  task automatic worked_example();
    sgi_prog_builder prog;
    prog = new(MAX_PORT_W);
    prog.put(32'h0200_0001);
    prog.put(32'h1000_0000);
    prog.put(32'h0000_0005);
    prog.put(32'h0000_0016);
    prog.put(32'h1200_0000);
    prog.put(32'h0200_0000);
    prog.put(32'h0100_0122);
    prog.put(32'h3000_0000);
    prog.put(32'h0000_001B);
    prog.put(32'h0000_0000);
    prog.put(32'h0000_0000);
    prog.put(32'h0000_0000);
    prog.put(32'h2000_0007);
    prog.put(32'h0000_0003);
    prog.put(32'h1000_0012);
    prog.put(32'h0000_0002);
    prog.put(32'h0000_0E5D);
    prog.put(32'h3100_0000);
    prog.put(32'h1234_5678);
    prog.put(32'h9ABC_DEF0);
    prog.put(32'h3F00_0000);
    set_traffic(100, 100, 100, 100, 100);
    $display("directed: worked example");
    run_job(prog, 1, prog.words.size(), 24);
    if (model.recs.size() != 7) begin
      fail("worked example has the wrong record count");
    end
  endtask

  // Every width with every field mix, at every base offset
  task automatic width_sweep();
    $display("directed: widths 1 to %0d, every field mix and mask mode", MAX_PORT_W);
    for (int lanes = 1; lanes <= MAX_PORT_W; lanes++) begin
      sgi_prog_builder prog;
      prog = new(MAX_PORT_W);
      if (lanes == 1) begin
        prog.port(1'b0, 1, 2);
      end else begin
        prog.port(1'b1, lanes, 2 + (lanes % 15));
      end
      prog.static_mask($urandom());
      for (int mix = 0; mix < 16; mix++) begin
        prog.shift(1 + $urandom_range(20), mix[0], $urandom(), mix[1], mix[3:2], $urandom_range(1));
      end
      prog.atspeed(2, 1'b1, 3, 10, $urandom());
      prog.finish();
      random_traffic();
      run_job(prog, lanes % 4, prog.words.size(), 24);
    end
  endtask

  // Each kind of illegal instruction after a short valid prefix
  task automatic illegal_sweep();
    int kinds;
    kinds = (MAX_PORT_W < 32) ? 36 : 35;
    $display("directed: %0d illegal instruction kinds", kinds);
    for (int variant = 0; variant < kinds; variant++) begin
      sgi_prog_builder prog;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, MAX_PORT_W, 3);
      prog.pattern(5);
      prog.dcmp(4'h5, 4'hA);
      prog.shift(3, 1'b0, 0, 1'b1, 2, 1'b1);
      prog.check(64'h1);
      prog.illegal(variant);
      prog.capture();
      prog.finish();
      prog.set_line_counts(variant % 4, 0);
      random_traffic();
      run_job(prog, variant % 4, prog.words.size(), 24);
      if ((model.steps.size() == 0) || (model.steps[model.steps.size()-1].error != CAUSE_ILLEGAL_INSTR)) begin
        fail($sformatf("illegal kind %0d did not stop the model", variant));
      end
    end
  endtask

  // The same program cut after every word, and one without END
  task automatic length_sweep();
    sgi_prog_builder prog;
    prog = new(MAX_PORT_W);
    prog.port(1'b1, (MAX_PORT_W < 7) ? MAX_PORT_W : 7, 2);
    prog.pattern(1);
    prog.shift(9, 1'b0, 0, 1'b1, 2, 1'b1);
    prog.shift(4, 1'b1, 32'h55, 1'b0, 0, 1'b0);
    prog.static_mask(32'hF0);
    prog.misr(64'h1B, 64'h0);
    prog.atspeed(1, 1'b1, 2, 8, 32'h7F);
    prog.atspeed(1, 1'b0, 2, 8, 0);
    prog.poll(1'b1, 3, 2, 4, 32'h1, 32'h2, 32'h3);
    prog.pattern(2);
    prog.check(64'h2);
    prog.idle(5);
    prog.finish();
    prog.set_line_counts(2, 0);
    $display("directed: program cut after each of %0d words", prog.words.size());
    for (int cut = 0; cut <= prog.words.size(); cut++) begin
      random_traffic();
      run_job(prog, (cut + 2) % 4, cut, 4 + $urandom_range(20));
      if ((cut < prog.words.size()) && (model.steps[model.steps.size()-1].error != CAUSE_LENGTH_ERROR)) begin
        fail($sformatf("cut at %0d words did not end in LENGTH_ERROR", cut));
      end
    end
  endtask

  // Check how the model ended a job against the word the program format names
  function automatic void expect_end(string name, step_kind_e kind, int pc_word);
    step_t last;
    if (model.steps.size() == 0) begin
      fail($sformatf("%s: the model gave no step", name));
      return;
    end
    last = model.steps[model.steps.size()-1];
    if ((last.kind != kind) || ((kind == STEP_ERROR) && (last.error != CAUSE_LENGTH_ERROR))) begin
      fail($sformatf("%s: the model ended with %s", name, step_text(last)));
    end
    if (model.pc_final != 4 * pc_word) begin
      fail($sformatf(
           "%s: the model ended at byte %0d, expected %0d", name, model.pc_final, 4 * pc_word));
    end
    edge_jobs++;
  endfunction

  // PROG_LEN inside extension words, inside SHIFT data and exactly at END
  task automatic length_edges();
    int lanes;
    int runs;
    lanes = (MAX_PORT_W < 7) ? MAX_PORT_W : 7;
    runs  = edge_jobs;
    $display("directed: PROG_LEN inside extension words, inside SHIFT data and at END");

    // Cut inside the extension words of each multi-word instruction
    for (int kind = 0; kind < 9; kind++) begin
      sgi_prog_builder prog;
      int              at;
      int              size;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 3);
      prog.capture();
      at = prog.words.size();
      case (kind)
        0: prog.static_mask($urandom());
        1: prog.shift(5, 1'b0, 0, 1'b1, 0, 1'b1);
        2: prog.shift(5, 1'b1, $urandom(), 1'b0, 0, 1'b0);
        3: prog.atspeed(2, 1'b0, 3, 10, 0);
        4: prog.atspeed(1, 1'b1, 2, 8, $urandom());
        5: prog.pattern(3);
        6: prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
        7: prog.check({$urandom(), $urandom()});
        default: prog.random_poll();
      endcase
      size = (kind == 8) ? 6 : (kind == 6) ? 5 : ((kind == 2) || (kind == 4) || (kind == 7)) ? 3 : 2;
      prog.update();
      prog.finish();
      for (int cut = 1; cut < size; cut++) begin
        for (int base_word = 0; base_word < 4; base_word++) begin
          prog.set_line_counts(base_word, 0);
          random_traffic();
          run_job(prog, base_word, at + cut, 24);
          expect_end($sformatf("kind %0d cut %0d into the instruction", kind, cut), STEP_ERROR, at);
        end
      end
    end

    // Cut at each word of the data of a SHIFT, and just after it
    for (int mix = 0; mix < 3; mix++) begin
      sgi_prog_builder prog;
      int              at;
      int              first;
      int              after;
      prog = new(MAX_PORT_W);
      case (mix)
        0: begin
          prog.port(1'b0, 1, 2);
          at = prog.words.size();
          prog.shift(70, 1'b0, 0, 1'b0, 0, 1'b1);
        end
        1: begin
          prog.port(1'b1, lanes, 2);
          at = prog.words.size();
          prog.shift(9, 1'b0, 0, 1'b1, 2, 1'b1);
        end
        default: begin
          prog.port(1'b1, MAX_PORT_W, 2);
          prog.static_mask(32'h0F0F_0F0F);
          at = prog.words.size();
          prog.shift(5, 1'b1, $urandom(), 1'b1, 2, 1'b0);
        end
      endcase
      first = at + ((mix == 2) ? 3 : 2);
      after = prog.words.size();
      prog.capture();
      prog.finish();
      for (int cut = first; cut < after; cut++) begin
        random_traffic();
        run_job(prog, cut % 4, cut, 24);
        expect_end($sformatf("mix %0d cut %0d words into the data", mix, cut - first), STEP_ERROR,
                   at);
      end
      random_traffic();
      run_job(prog, after % 4, after, 24);
      expect_end($sformatf("mix %0d cut after the data", mix), STEP_ERROR, after);
    end

    // End exactly at END, at every word of a line, and one word short of it
    for (int lead = 0; lead < 4; lead++) begin
      for (int base_word = 0; base_word < 4; base_word++) begin
        sgi_prog_builder prog;
        prog = new(MAX_PORT_W);
        prog.port(1'b1, lanes, 2);
        prog.shift(3 + lead, 1'b0, 0, 1'b1, 0, 1'b1);
        repeat (lead) prog.capture();
        prog.finish();
        prog.idle(7);
        random_traffic();
        run_job(prog, base_word, prog.end_at + 1, 24);
        expect_end($sformatf("END at word %0d of a line", (base_word + prog.end_at) % 4), STEP_END,
                   prog.end_at);
        random_traffic();
        run_job(prog, base_word, prog.end_at, 24);
        expect_end($sformatf(
                   "PROG_LEN one word short of END at word %0d", (base_word + prog.end_at) % 4),
                   STEP_ERROR, prog.end_at);
      end
    end
    $display("  %0d jobs", edge_jobs - runs);
  endtask

  // Check how the model ended a job against the cause and word the program format names
  function automatic void expect_stop(string name, cause_e cause, int pc_word);
    step_t last;
    if (model.steps.size() == 0) begin
      fail($sformatf("%s: the model gave no step", name));
      return;
    end
    last = model.steps[model.steps.size()-1];
    if ((last.kind != STEP_ERROR) || (last.error != cause)) begin
      fail($sformatf("%s: the model ended with %s, expected %s", name, step_text(last), cause.name()
           ));
    end
    if (model.pc_final != 4 * pc_word) begin
      fail($sformatf(
           "%s: the model ended at byte %0d, expected %0d", name, model.pc_final, 4 * pc_word));
    end
  endfunction

  // Check one POLL of the model against the values written into the program
  function automatic void expect_poll(int index, bit update, int count, int interval, int limit,
                                      bit [31:0] fill, bit [31:0] expect_bits, bit [31:0] mask,
                                      port_cfg_t cfg, bit [23:0] pattern);
    poll_param_t want;
    int          seen;
    want             = '0;
    want.update      = update;
    want.interval    = 16'(interval);
    want.limit       = 16'(limit);
    want.fill        = fill;
    want.expect_bits = expect_bits;
    want.mask        = mask;
    if ((index >= model.polls.size()) || (model.polls[index] != want)) begin
      fail($sformatf("POLL %0d: the model did not take %s", index, poll_text(want)));
    end
    seen = 0;
    foreach (model.steps[k]) begin
      if (model.steps[k].kind == STEP_POLL) begin
        if (seen == index) begin
          if ((model.steps[k].count != 24'(count)) || (model.steps[k].port != cfg)
              || (model.steps[k].pattern != pattern)) begin
            fail($sformatf("POLL %0d: the model gave %s", index, step_text(model.steps[k])));
          end
          return;
        end
        seen++;
      end
    end
    fail($sformatf("POLL %0d: the model gave no step", index));
  endfunction

  // POLL fields, including the extremes of each, at every base offset
  task automatic poll_fields();
    port_cfg_t cfg;
    int        lanes;
    lanes = (MAX_PORT_W < 4) ? MAX_PORT_W : 4;
    $display("directed: POLL fields at every base offset");
    cfg             = '0;
    cfg.parallel    = 1'b1;
    cfg.width       = 6'(lanes);
    cfg.div         = 5'd3;
    cfg.select_wir  = 1'b1;
    cfg.dcmp_level  = 4'h3;
    cfg.dcmp_follow = 4'h8;
    for (int base_word = 0; base_word < 4; base_word++) begin
      sgi_prog_builder prog;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 3);
      prog.select_wir(1'b1);
      prog.dcmp(4'h3, 4'h8);
      prog.pattern(24'h00_ABCD);
      prog.poll(1'b1, 24'hFF_FFFF, 16'hFFFF, 16'hFFFF, 32'hDEAD_BEEF, 32'h0000_0001, 32'hFFFF_FFFE);
      prog.idle(3);
      prog.poll(1'b0, 1, 0, 1, 32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0000);
      prog.capture();
      prog.poll(1'b0, 24'h00_1234, 16'h8001, 16'h0002, 32'h8000_0001, 32'h5A5A_A5A5, 32'h0F0F_0000);
      prog.poll(1'b1, 7, 16'h0001, 16'h8000, 32'hFFFF_FFFF, 32'h1234_5678, 32'h8000_0000);
      prog.finish();
      prog.set_line_counts(base_word, 0);
      random_traffic();
      run_job(prog, base_word, prog.words.size(), 24);
      expect_poll(0, 1'b1, 24'hFF_FFFF, 16'hFFFF, 16'hFFFF, 32'hDEAD_BEEF, 32'h0000_0001,
                  32'hFFFF_FFFE, cfg, 24'h00_ABCD);
      expect_poll(1, 1'b0, 1, 0, 1, 32'h0000_0000, 32'hFFFF_FFFF, 32'h0000_0000, cfg, 24'h00_ABCD);
      expect_poll(2, 1'b0, 24'h00_1234, 16'h8001, 16'h0002, 32'h8000_0001, 32'h5A5A_A5A5,
                  32'h0F0F_0000, cfg, 24'h00_ABCD);
      expect_poll(3, 1'b1, 7, 16'h0001, 16'h8000, 32'hFFFF_FFFF, 32'h1234_5678, 32'h8000_0000, cfg,
                  24'h00_ABCD);
      if ((model.recs.size() != 0) || (model.steps.size() != 8)) begin
        fail("POLL fields: the model gave records or the wrong step count");
      end
    end
  endtask

  // Illegal POLLs, the order of the checks, and PROG_LEN at each of the six words
  task automatic poll_errors();
    int lanes;
    int runs;
    lanes = (MAX_PORT_W < 5) ? MAX_PORT_W : 5;
    runs  = 0;
    $display("directed: illegal POLLs, check order and PROG_LEN at each word");
    // variant: 0 reserved bit, 1 count 0, 2 count bits 31:24, 3 LIMIT 0, 4 legal
    for (int variant = 0; variant < 5; variant++) begin
      for (int cut = 0; cut <= 7; cut++) begin
        sgi_prog_builder prog;
        int              at;
        int              base_word;
        int              length_words;
        cause_e          want;
        int              want_word;
        prog = new(MAX_PORT_W);
        prog.port(1'b1, lanes, 2);
        prog.capture();
        at = prog.words.size();
        case (variant)
          0: begin
            prog.put({8'h15, 23'h1 << $urandom_range(22), 1'($urandom())});
            prog.put(32'h0000_0010);
            repeat (4) prog.put(32'h0001_0001);
          end
          1: prog.poll(1'b0, 0, 5, 3, $urandom(), $urandom(), $urandom());
          2: begin
            prog.put(32'h1500_0001);
            prog.put({8'h01 << $urandom_range(7), 24'h00_0010});
            repeat (4) prog.put(32'h0001_0000);
          end
          3: prog.poll(1'b1, 9, 16'hFFFF, 0, $urandom(), $urandom(), $urandom());
          default: prog.poll(1'b1, 9, 16'h0003, 2, $urandom(), $urandom(), $urandom());
        endcase
        prog.capture();
        prog.finish();
        // cut 7 keeps the whole program
        length_words = (cut == 7) ? prog.words.size() : at + cut;
        if (cut == 0) begin
          want      = CAUSE_LENGTH_ERROR;
          want_word = at;
        end else if (variant == 0) begin
          want      = CAUSE_ILLEGAL_INSTR;
          want_word = at;
        end else if (cut < 6) begin
          want      = CAUSE_LENGTH_ERROR;
          want_word = at;
        end else if (variant < 4) begin
          want      = CAUSE_ILLEGAL_INSTR;
          want_word = at;
        end else if (cut == 6) begin
          want      = CAUSE_LENGTH_ERROR;
          want_word = at + 6;
        end else begin
          want      = CAUSE_DONE;
          want_word = prog.end_at;
        end
        base_word = (variant + cut) % 4;
        random_traffic();
        run_job(prog, base_word, length_words, 24);
        if (want == CAUSE_DONE) begin
          expect_end("legal POLL", STEP_END, want_word);
        end else begin
          expect_stop($sformatf("POLL variant %0d cut %0d words into it", variant, cut), want,
                      want_word);
        end
        runs++;
      end
    end

    // Each reserved operand bit on its own
    for (int bit_index = 1; bit_index < 24; bit_index++) begin
      sgi_prog_builder prog;
      int              at;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2);
      at = prog.words.size();
      prog.poll(1'b0, 4, 1, 1, $urandom(), $urandom(), $urandom());
      prog.words[at][bit_index] = 1'b1;
      prog.finish();
      random_traffic();
      run_job(prog, bit_index % 4, prog.words.size(), 24);
      expect_stop($sformatf("POLL with reserved bit %0d", bit_index), CAUSE_ILLEGAL_INSTR, at);
      runs++;
    end
    $display("  %0d jobs", runs);
  endtask

  // POLLs back to back, each taken as soon as its step is queued
  task automatic poll_rate();
    sgi_prog_builder prog;
    longint          span;
    $display("directed: POLL rate");
    prog = new(MAX_PORT_W);
    for (int k = 0; k < 100; k++) begin
      prog.poll($urandom_range(1), 1 + $urandom_range(9), $urandom_range(3), 1 + $urandom_range(3),
                $urandom(), $urandom(), $urandom());
    end
    prog.finish();
    set_traffic(100, 100, 100, 100, 100);
    take_max     = 0;
    take_at_once = 1'b1;
    run_job(prog, 3, prog.words.size(), 24);
    take_at_once = 1'b0;
    span         = last_step_cycle - first_step_cycle + 1;
    $display("  100 POLL steps and END, each POLL taken as it is queued, in %0d cycles", span);
    if (span > 3 * 100 + 4) begin
      fail($sformatf("100 POLL steps took %0d cycles", span));
    end
  endtask

  // POLLs back to back, each held until the port engine takes the one before
  task automatic poll_hold(int rounds);
    int held;
    held = held_polls;
    $display("directed: POLLs held until the register is taken, %0d rounds", rounds);
    for (int round = 0; round < rounds; round++) begin
      sgi_prog_builder prog;
      int              base_word;
      base_word = round % 4;
      prog      = new(MAX_PORT_W);
      prog.port(1'b1, (MAX_PORT_W < 3) ? MAX_PORT_W : 3, 2);
      repeat (3) prog.random_poll();
      prog.capture();
      prog.random_poll();
      prog.pattern(round);
      prog.random_poll();
      prog.shift(4, 1'b0, 0, 1'b1, 0, 1'b1);
      repeat (2) prog.random_poll();
      prog.finish();
      prog.set_line_counts(base_word, 0);
      set_traffic(100, 100, 100, 100, 100);
      take_max = (round % 3 == 0) ? 0 : 10 + $urandom_range(50);
      run_job(prog, base_word, prog.words.size(), 24);
      if (model.polls.size() != 7) begin
        fail("POLL hold: the model did not take seven POLLs");
      end
    end
    $display("  %0d POLLs found waiting on the register at a take", held_polls - held);
    if (held_polls == held) begin
      fail("no POLL waited on the register");
    end
  endtask

  // COLLECT passed with each SHIFT, and tags that count every sampled cycle
  task automatic collect_tags();
    int tags  [$];
    int flags [$];
    int seen;
    int lanes;
    lanes = (MAX_PORT_W < 5) ? MAX_PORT_W : 5;
    $display("directed: COLLECT flags and operation tags");
    // Tags are the sampled cycles decoded before each operation: 5, then
    // 5 + 3, then no more for a SHIFT without RSP or COLLECT, then + 2 and + 7
    tags  = '{5, 8, 8, 8, 10, 17};
    flags = '{1, 1, 0, 0, 1};
    for (int base_word = 0; base_word < 4; base_word++) begin
      sgi_prog_builder prog;
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2);
      prog.shift(5, 1'b1, $urandom(), 1'b0, 0, 1'b0, 1'b1);
      prog.check({$urandom(), $urandom()});
      prog.shift(3, 1'b0, 0, 1'b1, 2, 1'b1, 1'b1);
      prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.shift(4, 1'b0, 0, 1'b0, 0, 1'b0, 1'b0);
      prog.check({$urandom(), $urandom()});
      prog.shift(2, 1'b1, $urandom(), 1'b1, 3, 1'b1, 1'b0);
      prog.check({$urandom(), $urandom()});
      prog.shift(7, 1'b0, 0, 1'b1, 1, 1'b0, 1'b1);
      prog.check({$urandom(), $urandom()});
      prog.finish();
      random_traffic();
      run_job(prog, base_word, prog.words.size(), 24);
      if (model.ops.size() != tags.size()) begin
        fail($sformatf("COLLECT: the model gave %0d operations", model.ops.size()));
      end else begin
        foreach (tags[k]) begin
          if (model.ops[k].tag != 32'(tags[k])) begin
            fail($sformatf(
                 "COLLECT: operation %0d has tag %0d in the model, expected %0d",
                 k,
                 model.ops[k].tag,
                 tags[k]
                 ));
          end
        end
      end
      seen = 0;
      foreach (model.steps[k]) begin
        if (model.steps[k].kind == STEP_SHIFT) begin
          if ((seen >= flags.size()) || (model.steps[k].collect != flags[seen])) begin
            fail($sformatf("COLLECT: SHIFT %0d of the model is %s", seen, step_text(model.steps[k])
                 ));
          end
          seen++;
        end
      end
      if ((seen != flags.size()) || (model.recs.size() != 21)) begin
        fail("COLLECT: the model gave the wrong SHIFT or record count");
      end
    end
  endtask

  // More leading boundaries than the step queue holds
  // Count flushes in the last stage of the exact length check of a SHIFT
  // that the fast check passed
  always @(posedge clk) begin
    if (rst_n && flush && dut.u_issue.check_valid_q[2] && dut.u_issue.check_fast_q[2]) begin
      check_flushes++;
    end
  end

  // Flush in each cycle of the length check of a SHIFT that the fast check
  // passed, then run SHIFTs that only the exact check can pass or stop. The
  // stopped one leaves a misfit in the check's result register for the next
  // round's flush.
  task automatic flush_in_check();
    sgi_prog_builder prog;
    int              lanes;
    int              shift_pc;
    int              limit;
    lanes = (MAX_PORT_W < 13) ? MAX_PORT_W : 13;
    $display("directed: flush in the length check of a SHIFT, W = %0d", lanes);
    for (int delay = 1; delay <= 6; delay++) begin
      // Start a SHIFT that the fast check passes and flush d + delay cycles after its decode
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2);
      shift_pc = 4 * prog.words.size();
      prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1);
      repeat (120) prog.idle(1 + $urandom_range(20));
      prog.finish();
      set_traffic(100, 100, 100, 100, 100);
      start_job(prog, $urandom_range(3), prog.words.size(), 24);
      limit = 200;
      while ((pc != 32'(shift_pc)) && (limit > 0)) begin
        @(negedge clk);
        limit--;
      end
      if (limit == 0) fail("the SHIFT was not decoded");
      repeat (delay - 1) @(negedge clk);
      flush_job();

      // Run a SHIFT that fits by the exact check alone
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2);
      prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1);
      prog.finish();
      run_job(prog, $urandom_range(3), prog.words.size(), 24);
      if (model.steps[0].kind != STEP_SHIFT) fail("the model does not run the fitting SHIFT");

      // Run one whose data runs past PROG_LEN
      prog = new(MAX_PORT_W);
      prog.port(1'b1, lanes, 2);
      prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1);
      prog.finish();
      run_job(prog, $urandom_range(3), prog.words.size() - 2, 24);
      if (model.steps[0].error != CAUSE_LENGTH_ERROR) fail("the model does not stop the cut SHIFT");
    end
    $display("  flushes in the last stage of the check %0d", check_flushes);
    if (check_flushes == 0) fail("no flush met the last stage of the length check");
  endtask

  task automatic leading_boundaries();
    sgi_prog_builder prog;
    prog = new(MAX_PORT_W);
    for (int k = 0; k < 11; k++) begin
      prog.pattern(k);
    end
    prog.shift(5, 1'b0, 0, 1'b0, 0, 1'b0);
    prog.finish();
    prog.set_line_counts(0, 0);
    $display("directed: eleven leading boundaries");
    set_traffic(60, 60, 80, 80, 80);
    run_job(prog, 0, prog.words.size(), 2);
  endtask

  // Queue eight steps beside a run pushed as an entry of its own. The run
  // follows one step, so it is pushed on its own, and no step is taken until
  // the interpreter stops for room.
  task automatic boundary_places();
    sgi_prog_builder prog;
    $display("directed: eight steps queued beside a boundary entry");
    for (int run = 1; run <= 3; run++) begin
      for (int kind = 0; kind < 3; kind++) begin
        prog = new(MAX_PORT_W);
        case (kind)
          0: prog.capture();
          1: prog.idle(5);
          default: prog.shift(1, 1'b0, 0, 1'b0, 0, 1'b0);
        endcase
        for (int k = 0; k < run; k++) begin
          prog.pattern(k + 1);
        end
        for (int k = 0; k < QUEUE_STEPS + 2; k++) begin
          prog.capture();
        end
        prog.finish();
        prog.set_line_counts(0, 0);
        set_traffic(100, 100, 100, 100, 100);
        hold_steps = 1'b1;
        fork
          run_job(prog, 0, prog.words.size(), 24);
          begin
            repeat (80) @(negedge clk);
            $display("  run of %0d behind step kind %0d: %0d steps queued", run, kind,
                     steps_pushed);
            if (steps_pushed != QUEUE_STEPS) begin
              fail($sformatf("%0d steps queued beside a run of %0d, expected %0d", steps_pushed,
                             run, QUEUE_STEPS));
            end
            if (int'(dut.u_issue.u_out.step_count) != steps_pushed + 1) begin
              fail($sformatf("%0d entries queued for %0d steps, expected a boundary entry beside them",
                             dut.u_issue.u_out.step_count, steps_pushed));
            end
            hold_steps = 1'b0;
          end
        join
      end
    end
  endtask

  // Throughput with every queue drained at once
  task automatic rate_checks();
    sgi_prog_builder prog;
    longint          span;
    int              shifts;
    $display("directed: record and decode rates");
    prog = new(MAX_PORT_W);
    prog.port(1'b1, MAX_PORT_W, 2);
    prog.shift(400, 1'b0, 0, 1'b1, 2, 1'b1);
    prog.finish();
    set_traffic(100, 100, 100, 100, 100);
    run_job(prog, 3, prog.words.size(), 24);
    span = last_rec_cycle - first_rec_cycle + 1;
    $display("  400 records of %0d bits in %0d cycles", 3 * MAX_PORT_W, span);
    if (span > 400 + 4) begin
      fail($sformatf("400 records took %0d cycles", span));
    end

    prog = new(MAX_PORT_W);
    for (int k = 0; k < 200; k++) begin
      prog.capture();
    end
    prog.finish();
    run_job(prog, 0, prog.words.size(), 24);
    span = last_step_cycle - first_step_cycle + 1;
    $display("  201 one-word steps in %0d cycles", span);
    if (span > 201 + 4) begin
      fail($sformatf("201 one-word steps took %0d cycles", span));
    end

    prog   = new(MAX_PORT_W);
    shifts = 100;
    prog.port(1'b1, (MAX_PORT_W < 8) ? MAX_PORT_W : 8, 2);
    for (int k = 0; k < shifts; k++) begin
      prog.shift(2, 1'b0, 0, 1'b1, 0, 1'b1);
    end
    prog.finish();
    run_job(prog, 2, prog.words.size(), 24);
    span = last_step_cycle - first_step_cycle + 1;
    $display("  %0d two-cycle SHIFT steps in %0d cycles", shifts + 2, span);
    if (span > 3 * shifts + 6) begin
      fail($sformatf("%0d SHIFT steps took %0d cycles", shifts, span));
    end
  endtask

  // Many response operations against a slow compare side
  task automatic op_pressure();
    sgi_prog_builder prog;
    prog = new(MAX_PORT_W);
    prog.shift(30, 1'b0, 0, 1'b0, 0, 1'b1);
    for (int k = 0; k < 12; k++) begin
      prog.misr({$urandom(), $urandom()}, {$urandom(), $urandom()});
      prog.check({$urandom(), $urandom()});
    end
    prog.capture();
    prog.finish();
    $display("directed: response operations with a slow compare side");
    set_traffic(100, 100, 100, 100, 5);
    run_job(prog, 1, prog.words.size(), 24);
  endtask

  // Jobs whose first step is an ATSPEED with LOS, so that ready must wait for
  // the launch record
  task automatic first_los(int count);
    sgi_prog_builder prog;
    $display("directed: %0d jobs that begin with an ATSPEED with LOS", count);
    for (int k = 0; k < count; k++) begin
      prog = new(MAX_PORT_W);
      prog.atspeed(1 + $urandom_range(3), 1'b1, $urandom_range(255), 4 + $urandom_range(60),
                   $urandom());
      prog.shift(1 + $urandom_range(4), 1'b0, 0, 1'b1, $urandom_range(3), 1'b1);
      prog.finish();
      random_traffic();
      run_job(prog, $urandom_range(3), prog.words.size(), $urandom_range(LEVEL_MAX));
    end
  endtask

  // Random programs, some illegal or cut short
  function automatic sgi_prog_builder random_program(int base_word, output int length_words);
    sgi_prog_builder prog;
    int              count;
    int              flavor;
    prog               = new(MAX_PORT_W);
    prog.poll_percent  = poll_percent;
    prog.lbist_percent = lbist_percent;
    count             = 1 + $urandom_range(($urandom_range(3) == 0) ? 80 : 25);
    flavor            = $urandom_range(99);
    if ($urandom_range(1)) begin
      prog.pattern($urandom_range(100));
    end
    for (int k = 0; k < count; k++) begin
      prog.random_instruction(25 + $urandom_range(30));
    end
    if (flavor < 8) begin
      prog.illegal($urandom_range((MAX_PORT_W < 32) ? 35 : 34));
      prog.random_instruction(30);
    end
    if (flavor != 8) begin
      prog.finish();
    end
    if (flavor > 90) begin
      prog.random_instruction(50);
    end
    prog.set_line_counts(base_word, 10);
    length_words = prog.words.size();
    if ((flavor >= 9) && (flavor < 16)) begin
      length_words = $urandom_range(prog.words.size());
    end
    return prog;
  endfunction

  task automatic random_jobs(int count);
    $display("random: %0d jobs", count);
    for (int k = 0; k < count; k++) begin
      sgi_prog_builder prog;
      int              base_word;
      int              length_words;
      int              ending;
      base_word = $urandom_range(3);
      prog      = random_program(base_word, length_words);
      random_traffic();
      ending = $urandom_range(99);
      if ($test$plusargs("trace")) begin
        $display("  job %0d: %0d words of %0d, base word %0d, ending %0d", jobs + 1, length_words,
                 prog.words.size(), base_word, ending);
      end
      if (ending < 6) begin
        start_job(prog, base_word, length_words, $urandom_range(LEVEL_MAX));
        repeat ($urandom_range(300)) @(negedge clk);
        flush_job();
        repeat ($urandom_range(3)) @(negedge clk);
      end else if (ending < 9) begin
        start_job(prog, base_word, length_words, $urandom_range(LEVEL_MAX));
        repeat ($urandom_range(300)) @(negedge clk);
        reset_in_job();
      end else begin
        run_job(prog, base_word, length_words, $urandom_range(LEVEL_MAX));
      end
      if ((k + 1) % 100 == 0) begin
        $display("  %0d jobs done, %0d errors", k + 1, errors);
      end
    end
  endtask

  // Reset in mid-job, then start the next job in the first cycle out of reset
  task automatic reset_in_job();
    sgi_prog_builder prog;
    job_on    = 1'b0;
    armed     = 1'b0;
    dispatched = 1'b0;
    take_wait = 0;
    prpg_take_wait = 0;
    rst_n     = 1'b0;
    repeat (1 + $urandom_range(3)) @(negedge clk);
    if (step_valid || rec_valid || op_valid || pattern_release || ready || line_ready) begin
      fail("outputs active in reset");
    end
    rst_n = 1'b1;
    resets++;
    prog = new(MAX_PORT_W);
    prog.shift(3, 1'b0, 0, 1'b1, 1, 1'b1);
    prog.finish();
    random_traffic();
    run_job(prog, 0, prog.words.size(), 24, 1'b1);
  endtask

  initial begin
    int           random_count;
    string        test;
    bit    [31:0] no_words     [$];
    if (!$value$plusargs("jobs=%d", random_count)) begin
      random_count = 600;
    end
    if (!$value$plusargs("TEST=%s", test)) begin
      test = "all";
    end
    poll_percent = 3;
    lbist_percent = 0;
    take_max     = 3;
    prpg_take_max = 3;
    take_at_once = 1'b0;
    dispatch_delay = -1;
    line_allow   = -1;
    rst_n        = 1'b0;
    job_start    = 1'b0;
    flush        = 1'b0;
    prog_base    = '0;
    prog_len     = '0;
    start_level  = '0;
    committed    = '0;
    line_data    = '0;
    quiet        = 1'b0;
    job_on       = 1'b0;
    model        = new(no_words, 0, 0, 0, MAX_PORT_W);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    quiet = 1'b1;

    case (test)
      "poll": begin
        poll_fields();
        poll_errors();
        poll_hold(24);
        poll_rate();
        illegal_sweep();
        poll_percent = 30;
        random_jobs(random_count);
        if (total_polls == 0) fail("no POLL was taken");
      end
      "flush_check": begin
        flush_in_check();
      end
      "places": begin
        boundary_places();
        leading_boundaries();
      end
      "lbist_errors": begin
        lbist_errors();
        illegal_sweep();
      end
      "lbist_timing": begin
        lbist_timing();
      end
      "release_holds": begin
        release_holds();
      end
      "lbist_random": begin
        lbist_percent = 25;
        random_jobs(random_count);
        if (total_lbist_blocks == 0) fail("no LBIST block ran");
      end
      "prpg": begin
        prpg_handoff(24);
        prpg_rate();
        lbist_percent = 25;
        random_jobs(random_count);
        if (total_prpg_takes == 0) fail("no PRPG load was taken");
      end
      "collect": begin
        collect_tags();
        illegal_sweep();
        random_jobs(random_count);
        if (collect_steps == 0) fail("no SHIFT collected");
      end
      "all": begin
        worked_example();
        width_sweep();
        illegal_sweep();
        length_sweep();
        length_edges();
        leading_boundaries();
        boundary_places();
        rate_checks();
        op_pressure();
        poll_fields();
        poll_errors();
        poll_hold(8);
        poll_rate();
        collect_tags();
        lbist_percent = 3;
        random_jobs(random_count);
        first_los(200);
        run_corner_checks();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    $display("jobs %0d: steps %0d, records %0d, ops %0d, releases %0d", jobs, total_steps,
             total_recs, total_ops, total_releases);
    $display(
        "records straddling a word %0d, a line %0d; fills %0d; ILLEGAL jobs %0d, LENGTH jobs %0d",
        word_straddles, line_straddles, fills, illegal_jobs, length_jobs);
    $display("SHIFTs whose data ran past PROG_LEN %0d", overrun_jobs);
    $display("steps with decompressor control set %0d", dcmp_steps);
    $display("POLLs taken %0d, held at a take %0d; collecting SHIFTs %0d", total_polls, held_polls,
             collect_steps);
    $display("flushes %0d, resets in mid-job %0d", flushes, resets);
    $display("PRPG loads taken %0d, PRPGs decoded in the cycle after a take %0d", total_prpg_takes,
             held_prpgs);
    $display("LBIST blocks %0d with %0d entries", total_lbist_blocks, total_lbist_entries);
    $display("commits at the front of the lines %0d", front_commits);
    $display("cycles holding a due release: by a commit at the front %0d, by a negative lead %0d",
             front_holds, lead_holds);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

`include "interp_lbist.svh"
`include "interp_release.svh"

  // Corner cases the full run must have met
  task automatic run_corner_checks();
    if (line_straddles == 0) fail("no record straddled a line");
    if (word_straddles == 0) fail("no record straddled a word");
    for (int lanes = 1; lanes <= MAX_PORT_W; lanes++) begin
      if (!widths_seen[lanes]) fail($sformatf("width %0d never shifted", lanes));
    end
    if (mask_modes_seen != 4'hF) fail("a mask mode was never used");
    if (offsets_seen != 4'hF) fail("a start offset was never used");
    if (end_offsets_seen != 4'hF) fail("an end offset was never used");
    if (fills == 0) fail("no fill SHIFT");
    if (dcmp_steps == 0) fail("no step carried decompressor control");
    if ((illegal_jobs == 0) || (length_jobs == 0)) fail("an error cause was never reached");
    if (overrun_jobs == 0) fail("no SHIFT ran past PROG_LEN");
    if ((flushes == 0) || (resets == 0)) fail("no flush or reset in mid-job");
    if ((total_polls == 0) || (held_polls == 0)) fail("no POLL was taken or held");
    if (collect_steps == 0) fail("no SHIFT collected");
  endtask

endmodule
