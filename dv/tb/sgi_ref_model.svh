// Transaction-level reference model of one channel's job

typedef enum int {
  SK_SHIFT,
  SK_CAPTURE,
  SK_UPDATE,
  SK_IDLE,
  SK_ATSPEED,
  SK_BOUNDARY,
  SK_END,
  SK_ERROR,
  SK_MISR,
  SK_CHECK,
  SK_POLL,
  SK_PRPG
} tb_step_kind_e;

// Why an instruction of the logic BIST was refused
typedef enum int {
  ILL_NONE,
  ILL_OTHER,
  ILL_ZERO_K,
  ILL_ZERO_L,
  ILL_MASK_MODE_2,
  ILL_LOS,
  ILL_WINDOW,
  ILL_RESERVED,
  ILL_COUNT_HIGH,
  ILL_PRPG_STIM
} tb_illegal_e;

class sgi_step;
  tb_step_kind_e        kind;
  int                   width             = 1;
  bit                   par;
  int                   divide            = 2;
  bit                   select;
  int                   count;
  bit                   stim_fill;
  bit            [31:0] fill;
  bit                   exp_en;
  int                   mask_mode;
  bit                   rsp;
  bit                   collect;
  bit            [31:0] static_mask;
  bit            [31:0] stim         [$];
  bit            [31:0] expv         [$];
  bit            [31:0] maskv        [$];
  int                   pulses;
  bit                   los;
  bit            [ 7:0] spacing;
  bit            [31:0] launch;
  int                   pattern;
  int                   line_index;
  int                   line_count;
  int                   cause;
  bit            [63:0] arg_a;
  bit            [63:0] arg_b;
  int                   word_index;
  // Decompressor control stamped at decode
  bit            [ 3:0] dcmp_level;
  bit            [ 3:0] dcmp_follow;
  // POLL fields
  int                   interval;
  int                   limit;
  bit            [31:0] poll_fill;
  bit            [31:0] poll_expect;
  bit            [31:0] poll_mask;
  bit                   poll_update;
  // POLL attempts as the model runs them: response R of each, and whether the last matched
  bit            [31:0] attempt_resp [$];
  bit                   matched;
  // Every cycle of the step was compared on the pins
  bit                   played;
  // Stimulus from the phase shifter, and the LBIST block the step belongs to (-1 for none)
  bit                   prpg;
  int                   block             = -1;
  int                   block_step;
  int                   block_patterns;
  int                   block_length;
  // PRPG state once the step has taken a pending PRPG, and after its last period; for a
  // step without run time, whether a PRPG instruction is still waiting for its step
  bit            [63:0] prpg_before;
  bit            [63:0] prpg_after;
  bit            [63:0] prpg_first;
  bit                   prpg_pending;
  tb_illegal_e          illegal           = ILL_NONE;
  // First cycle of the step on the pins, when the replay reached it
  longint               begin_cycle       = -1;
  // Response state when the step begins
  bit            [63:0] sig_before;
  int                   fails_before;
  int                   poll_attempts_before;
  bit            [31:0] poll_resp_before;
  // Records made before the step begins
  int                   records_before;

  function bit timed();
    return kind inside {SK_SHIFT, SK_CAPTURE, SK_UPDATE, SK_IDLE, SK_ATSPEED, SK_POLL};
  endfunction

  // Shift periods of a SHIFT sample responses
  function bit sampled();
    return kind == SK_SHIFT && (rsp || collect);
  endfunction

  // One POLL attempt without the interval
  function int attempt_length();
    return divide * (1 + count + (poll_update ? 2 : 0)) + TB_G_POLL;
  endfunction

  // Stimulus of shift period p of a POLL attempt, lanes at or above W low
  function bit [31:0] poll_stim(int p);
    bit [31:0] value = 0;
    for (int lane = 0; lane < width; lane++) value[lane] = poll_fill[(p*width+lane)%32];
    return value;
  endfunction

  // dcmp_o in every cycle of the step
  function bit [3:0] dcmp_value();
    if (kind inside {SK_CAPTURE, SK_ATSPEED}) return dcmp_level | dcmp_follow;
    return dcmp_level;
  endfunction

  // Length in clk cycles, boundary waits excluded
  function int length();
    case (kind)
      SK_SHIFT: return count * divide;
      SK_CAPTURE: return divide;
      SK_UPDATE: return 2 * divide;
      SK_IDLE: return count;
      SK_ATSPEED: return count;
      SK_POLL: begin
        int attempts = attempt_resp.size();
        return attempts * attempt_length() + (attempts > 0 ? attempts - 1 : 0) * interval;
      end
      default: return 0;
    endcase
  endfunction

  function string describe();
    return {describe_kind(), $sformatf(" dcmp=%h/%h", dcmp_level, dcmp_follow)};
  endfunction

  local function string describe_kind();
    case (kind)
      SK_SHIFT:
      return $sformatf(
          "%sSHIFT n=%0d w=%0d par=%0b d=%0d sel=%0b fill=%0b exp=%0b mask=%0d rsp=%0b collect=%0b%s",
          block >= 0 ? $sformatf("LBIST %0d.%0d ", block, block_step) : "",
          count,
          width,
          par,
          divide,
          select,
          stim_fill,
          exp_en,
          mask_mode,
          rsp,
          collect,
          prpg ? " prpg" : ""
      );
      SK_CAPTURE:
      return $sformatf(
          "%sCAPTURE d=%0d sel=%0b",
          block >= 0 ? $sformatf("LBIST %0d.%0d ", block, block_step) : "",
          divide,
          select
      );
      SK_UPDATE: return $sformatf("UPDATE d=%0d sel=%0b", divide, select);
      SK_IDLE: return $sformatf("IDLE %0d", count);
      SK_ATSPEED:
      return $sformatf(
          "%sATSPEED window=%0d pulses=%0d los=%0b",
          block >= 0 ? $sformatf("LBIST %0d.%0d ", block, block_step) : "",
          count,
          pulses,
          los
      );
      SK_PRPG: return $sformatf("PRPG taps=%h seed=%h", arg_a, arg_b);
      SK_BOUNDARY: return $sformatf("PATTERN %0d line %0d L=%0d", pattern, line_index, line_count);
      SK_END: return "END";
      SK_ERROR:
      return $sformatf(
          "ERROR %s%s", cause_name(cause), illegal > ILL_OTHER ? {" ", illegal.name()} : "");
      SK_MISR: return "MISR";
      SK_CHECK: return "CHECK";
      SK_POLL:
      return $sformatf(
          "POLL n=%0d w=%0d par=%0b d=%0d upd=%0b I=%0d limit=%0d attempts=%0d",
          count,
          width,
          par,
          divide,
          poll_update,
          interval,
          limit,
          attempt_resp.size()
      );
      default: return "?";
    endcase
  endfunction
endclass

// Decodes a program image as the interpreter must
class sgi_decoder;
  bit      [31:0] words       [$];
  int             nwords;
  int             base_offset;
  sgi_step        steps       [$];
  bit      [ 3:0] dcmp_level;
  bit      [ 3:0] dcmp_follow;
  // CRC check of the run, as MODE.CRC_EN and PROG_CRC set it
  bit             crc_en;
  bit      [31:0] prog_crc;
  bit      [31:0] run_crc;
  // PRPG as the steps leave it, and a PRPG instruction waiting for the next step
  bit      [63:0] prpg_state;
  bit      [63:0] prpg_taps;
  bit             prpg_pending;
  bit      [63:0] pending_taps;
  bit      [63:0] pending_seed;
  int             blocks;
  // Most shift periods that one LBIST block may give the model
  longint         block_limit = 4_000_000;

  function bit [31:0] word_at(int index);
    return words[index];
  endfunction

  local function sgi_step new_step(tb_step_kind_e kind, int width, bit par, int divide, bit select,
                                   int pattern, int index);
    sgi_step step = new();
    step.kind = kind;
    step.width = width;
    step.par = par;
    step.divide = divide;
    step.select = select;
    step.pattern = pattern;
    step.word_index = index;
    step.dcmp_level = dcmp_level;
    step.dcmp_follow = dcmp_follow;
    return step;
  endfunction

  local function void stop(int cause, int width, bit par, int divide, bit select, int pattern,
                           int index, tb_illegal_e why = ILL_OTHER);
    sgi_step step = new_step(SK_ERROR, width, par, divide, select, pattern, index);
    step.cause = cause;
    if (cause == CA_ILLEGAL_INSTR) step.illegal = why;
    push_step(step);
  endfunction

  // Queue a step: a step with run time first takes a pending PRPG, and a SHIFT from the
  // PRPG gets its stimulus and steps the state once per period
  local function void push_step(sgi_step step);
    if (step.timed()) begin
      if (prpg_pending) begin
        prpg_taps = pending_taps;
        prpg_state = pending_seed;
        prpg_pending = 0;
      end
      step.prpg_before = prpg_state;
      if (step.kind == SK_SHIFT && step.prpg) begin
        for (int p = 0; p < step.count; p++) begin
          step.stim[p] = phase_lanes(prpg_state) & low_mask(step.width);
          prpg_state = prpg_step(prpg_state, prpg_taps);
          if (p == 0) step.prpg_first = prpg_state;
        end
      end
    end else begin
      // END and the abort point of a program error count as the step behind a PRPG
      if (prpg_pending && (step.kind == SK_END || (step.kind == SK_ERROR &&
                                                   step.cause inside {CA_ILLEGAL_INSTR,
                                                                      CA_LENGTH_ERROR}))) begin
        prpg_taps = pending_taps;
        prpg_state = pending_seed;
        prpg_pending = 0;
      end
      step.prpg_before  = prpg_state;
      step.prpg_pending = prpg_pending;
    end
    step.prpg_after = prpg_state;
    steps.push_back(step);
  endfunction

  // One SHIFT of an LBIST block, with no streamed field
  local function sgi_step block_shift(int width, bit par, int divide, bit select, int pattern,
                                      int index, int length, bit sampled, int mask_mode,
                                      bit collect, bit [31:0] static_mask);
    sgi_step step = new_step(SK_SHIFT, width, par, divide, select, pattern, index);
    step.count = length;
    step.prpg = 1;
    step.rsp = sampled;
    step.collect = sampled && collect;
    step.mask_mode = mask_mode;
    step.static_mask = static_mask;
    for (int p = 0; p < length; p++) begin
      step.stim.push_back(0);
      step.expv.push_back(0);
      step.maskv.push_back(0);
    end
    return step;
  endfunction

  function void decode(bit [31:0] image[$], int prog_len_bytes, int base_offset);
    int        pc = 0;
    int        width = 1;
    bit        par = 0;
    int        divide = 2;
    bit        select = 0;
    bit [31:0] static_mask = 0;
    int        pattern = 0;
    words = image;
    nwords = prog_len_bytes / 4;
    this.base_offset = base_offset;
    steps.delete();
    dcmp_level = 0;
    dcmp_follow = 0;
    prpg_state = 0;
    prpg_taps = 0;
    prpg_pending = 0;
    blocks = 0;
    forever begin
      bit [31:0] word;
      bit [ 7:0] opcode;
      bit [23:0] operand;
      if (pc >= nwords || pc >= words.size()) begin
        stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
        return;
      end
      word = words[pc];
      opcode = word[31:24];
      operand = word[23:0];
      case (opcode)
        OPC_PORT: begin
          int new_width = int'(operand[4:0]) + 1;
          int new_divide = int'(operand[11:8]) + 1;
          bit new_par = operand[5];
          if ((operand & ~24'h000F3F) != 0 || new_width > TB_MAX_PORT_W ||
              (!new_par && new_width > 1) || new_divide < 2) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          width = new_width;
          par = new_par;
          divide = new_divide;
          pc++;
        end
        OPC_SELECT: begin
          if (operand[23:1] != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          select = operand[0];
          pc++;
        end
        OPC_MASK: begin
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          if (pc + 1 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          static_mask = words[pc+1];
          pc += 2;
        end
        OPC_DCMP: begin
          if ((operand & ~24'h000F0F) != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          dcmp_level = operand[3:0];
          dcmp_follow = operand[11:8];
          pc++;
        end
        OPC_PRPG: begin
          sgi_step step;
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_RESERVED);
            return;
          end
          if (pc + 4 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_PRPG, width, par, divide, select, pattern, pc);
          step.arg_a = {words[pc+2], words[pc+1]};
          step.arg_b = {words[pc+4], words[pc+3]};
          push_step(step);
          prpg_pending = 1;
          pending_taps = step.arg_a;
          pending_seed = step.arg_b;
          pc += 5;
        end
        OPC_LBIST: begin
          bit [31:0] k_word;
          bit [31:0] l_word;
          bit [31:0] window;
          int        mode = int'(operand[1:0]);
          bit        collect = operand[2];
          bit        at = operand[3];
          if (operand[23:16] != 0 || operand[7]) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_RESERVED);
            return;
          end
          if (mode == 2) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_MASK_MODE_2);
            return;
          end
          if (operand[4]) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_LOS);
            return;
          end
          if (pc + 3 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          k_word = words[pc+1];
          l_word = words[pc+2];
          window = words[pc+3];
          if (k_word[31:24] != 0 || l_word[31:24] != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_COUNT_HIGH);
            return;
          end
          if (k_word == 0 || l_word == 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc,
                 k_word == 0 ? ILL_ZERO_K : ILL_ZERO_L);
            return;
          end
          if (at && window[15:0] < 4) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_WINDOW);
            return;
          end
          if ((longint'(k_word) + 1) * longint'(l_word) > block_limit) begin
            sgi_report::fail("model", $sformatf(
                             "LBIST of K = %0d, L = %0d is beyond what the model expands",
                             k_word,
                             l_word
                             ));
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end

          // K times a SHIFT and its capture, then the unload; the first SHIFT samples nothing
          for (int i = 0; i <= int'(k_word); i++) begin
            sgi_step shift = block_shift(width, par, divide, select, pattern, pc, int'(l_word),
                                         i > 0, mode, collect, static_mask);
            shift.block = blocks;
            shift.block_step = 2 * i;
            shift.block_patterns = int'(k_word);
            shift.block_length = int'(l_word);
            push_step(shift);
            if (i < int'(k_word)) begin
              sgi_step capture = new_step(at ? SK_ATSPEED : SK_CAPTURE, width, par, divide,
                                          select, pattern, pc);
              if (at) begin
                capture.count = int'(window[15:0]);
                capture.pulses = int'(operand[6:5]) + 1;
                capture.spacing = operand[15:8];
              end
              capture.block = blocks;
              capture.block_step = 2 * i + 1;
              capture.block_patterns = int'(k_word);
              capture.block_length = int'(l_word);
              push_step(capture);
            end
          end
          blocks++;
          pc += 4;
        end
        OPC_SHIFT: begin
          sgi_step        step;
          bit      [31:0] count_word;
          int             bits_per_record;
          int             ndata;
          int             first;
          int             position;
          if (operand[23:7] != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_RESERVED);
            return;
          end
          if (operand[6] && operand[0]) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc, ILL_PRPG_STIM);
            return;
          end
          if (pc + 1 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          count_word = words[pc+1];
          if (count_word[31:24] != 0 || count_word == 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc,
                 count_word[31:24] != 0 ? ILL_COUNT_HIGH : ILL_OTHER);
            return;
          end
          step = new_step(SK_SHIFT, width, par, divide, select, pattern, pc);
          step.count = int'(count_word);
          step.prpg = operand[6];
          step.stim_fill = operand[0];
          step.exp_en = operand[1];
          step.mask_mode = int'(operand[3:2]);
          step.rsp = operand[4];
          step.collect = operand[5];
          step.static_mask = static_mask;
          first = pc + 2;
          if (step.stim_fill) begin
            if (first >= nwords) begin
              stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
              return;
            end
            step.fill = words[first];
            first++;
          end
          bits_per_record = width * ((step.stim_fill || step.prpg ? 0 : 1) +
                                     (step.exp_en ? 1 : 0) + (step.mask_mode == 2 ? 1 : 0));
          ndata = int'((longint'(step.count) * bits_per_record + 31) / 32);
          if (first + ndata > nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          position = 0;
          for (int cycle = 0; cycle < step.count; cycle++) begin
            if (step.prpg) step.stim.push_back(0);
            else if (step.stim_fill) step.stim.push_back(step.fill & low_mask(width));
            else step.stim.push_back(take_field(first, position, width));
            step.expv.push_back(step.exp_en ? take_field(first, position, width) : 0);
            step.maskv.push_back(step.mask_mode == 2 ? take_field(first, position, width) : 0);
          end
          push_step(step);
          pc = first + ndata;
        end
        OPC_CAPTURE, OPC_UPDATE: begin
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          push_step(new_step(
                          opcode == OPC_CAPTURE ? SK_CAPTURE : SK_UPDATE,
                          width,
                          par,
                          divide,
                          select,
                          pattern,
                          pc
                          ));
          pc++;
        end
        OPC_ATSPEED: begin
          sgi_step        step;
          bit      [31:0] window;
          bit             los = operand[2];
          if ((operand & ~24'h00FF07) != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          if (pc + 1 + (los ? 1 : 0) >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          window = words[pc+1];
          if (window[15:0] < 4) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_ATSPEED, width, par, divide, select, pattern, pc);
          step.count = int'(window[15:0]);
          step.pulses = int'(operand[1:0]) + 1;
          step.los = los;
          step.spacing = operand[15:8];
          step.launch = los ? (words[pc+2] & low_mask(width)) : 0;
          push_step(step);
          pc += los ? 3 : 2;
        end
        OPC_IDLE: begin
          sgi_step step;
          if (operand == 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_IDLE, width, par, divide, select, pattern, pc);
          step.count = int'(operand);
          push_step(step);
          pc++;
        end
        OPC_POLL: begin
          sgi_step        step;
          bit      [31:0] count_word;
          bit      [31:0] timing_word;
          if (operand[23:1] != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          if (pc + 5 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          count_word  = words[pc+1];
          timing_word = words[pc+2];
          if (count_word[31:24] != 0 || count_word == 0 || timing_word[31:16] == 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_POLL, width, par, divide, select, pattern, pc);
          step.count = int'(count_word);
          step.interval = int'(timing_word[15:0]);
          step.limit = int'(timing_word[31:16]);
          step.poll_fill = words[pc+3];
          step.poll_expect = words[pc+4];
          step.poll_mask = words[pc+5];
          step.poll_update = operand[0];
          push_step(step);
          pc += 6;
        end
        OPC_PATTERN: begin
          sgi_step step;
          if (pc + 1 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          pattern = int'(operand);
          step = new_step(SK_BOUNDARY, width, par, divide, select, pattern, pc);
          step.line_index = (base_offset / 4 + pc) / 4;
          step.line_count = int'(words[pc+1] & 32'hFFFF);
          push_step(step);
          pc += 2;
        end
        OPC_MISR: begin
          sgi_step step;
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          if (pc + 4 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_MISR, width, par, divide, select, pattern, pc);
          step.arg_a = {words[pc+2], words[pc+1]};
          step.arg_b = {words[pc+4], words[pc+3]};
          push_step(step);
          pc += 5;
        end
        OPC_CHECK: begin
          sgi_step step;
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end
          if (pc + 2 >= nwords) begin
            stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
            return;
          end
          step = new_step(SK_CHECK, width, par, divide, select, pattern, pc);
          step.arg_a = {words[pc+2], words[pc+1]};
          push_step(step);
          pc += 3;
        end
        OPC_END: begin
          if (operand != 0) begin
            stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
            return;
          end

          // Check the run's CRC where END would run
          if (crc_en) begin
            if (4 * (pc + 1) != prog_len_bytes) begin
              stop(CA_LENGTH_ERROR, width, par, divide, select, pattern, pc);
              return;
            end
            run_crc = crc32_words(words, prog_len_bytes);
            if (run_crc != prog_crc) begin
              stop(CA_CRC_ERROR, width, par, divide, select, pattern, pc);
              return;
            end
          end
          push_step(new_step(SK_END, width, par, divide, select, pattern, pc));
          return;
        end
        default: begin
          stop(CA_ILLEGAL_INSTR, width, par, divide, select, pattern, pc);
          return;
        end
      endcase
    end
  endfunction

  local function bit [31:0] take_field(int first, ref int position, input int width);
    bit [31:0] value = 0;
    for (int lane = 0; lane < width; lane++) begin
      value[lane] = words[first+position/32][position%32];
      position++;
    end
    return value;
  endfunction
endclass

// MISR, compare and fail records of one job
class sgi_rsp_model;
  int         channel;
  int         mode;
  bit [ 63:0] sig;
  bit [ 63:0] taps;
  bit [ 63:0] seed;
  int         fail_count;
  bit [127:0] records     [$];
  int         record_width[$];
  // Fail records of collected cycles, which are never dropped for want of staging
  bit         record_collected[$];
  bit         collecting;
  int         beats;
  int         checks;
  // Signature before each beat, for aborted jobs
  bit [ 63:0] sig_history [$];
  // DATA record being packed: bits so far and the SHIFT's bit number of its first bit
  bit [ 63:0] data_bits;
  int         data_count;
  int         data_first;
  int         data_records;
  // Cycles that give two records or more, and the first record of the first such cycle
  int         double_records;
  int         first_double = -1;

  function new(int channel, int mode);
    this.channel = channel;
    this.mode = mode;
  endfunction

  function void misr_load(bit [63:0] new_taps, bit [63:0] new_seed);
    taps = new_taps;
    seed = new_seed;
    sig  = new_seed;
  endfunction

  function void beat(bit [31:0] resp, bit [31:0] expv, bit [31:0] mask, bit exp_valid, int pattern,
                     int position, int width);
    bit [31:0] masked = resp & ~mask;
    sig_history.push_back(sig);
    sig = (sig << 1) ^ (sig[63] ? taps : 64'h0) ^ {32'h0, masked};
    beats++;
    if (mode == RES_BIT_MODE && exp_valid) begin
      bit [31:0] failing = (resp ^ expv) & ~mask;
      if (failing != 0) begin
        bit [127:0] rec = 0;
        fail_count++;
        rec[23:0]   = 24'(pattern);
        rec[27:24]  = 4'(channel);
        rec[31:28]  = 4'd2;
        rec[55:32]  = 24'(position);
        rec[95:64]  = failing;
        rec[127:96] = resp & low_mask(width);
        records.push_back(rec);
        record_width.push_back(width);
        record_collected.push_back(collecting);
      end
    end
  endfunction

  // Collected cycle p of a SHIFT of n cycles: bit b = p * W + l, records of 64 bits
  function void collect(bit [31:0] resp, int width, int p, int n, int pattern);
    for (int lane = 0; lane < width; lane++) begin
      if (data_count == 0) data_first = p * width + lane;
      data_bits[data_count++] = resp[lane];
      if (data_count == 64) close_data(width, pattern);
    end
    if (p == n - 1 && data_count > 0) close_data(width, pattern);
  endfunction

  local function void close_data(int width, int pattern);
    bit [127:0] rec = 0;
    rec[23:0] = 24'(pattern);
    rec[27:24] = 4'(channel);
    rec[31:28] = 4'd3;
    rec[55:32] = 24'(data_first / width);
    rec[63:56] = 8'(data_count);
    rec[127:64] = data_bits & (data_count == 64 ? 64'hFFFF_FFFF_FFFF_FFFF :
                               (64'h1 << data_count) - 1);
    records.push_back(rec);
    record_width.push_back(width);
    record_collected.push_back(1'b1);
    data_records++;
    data_bits  = 0;
    data_count = 0;
  endfunction

  function void check(bit [63:0] expected, int pattern);
    checks++;
    if (sig != expected) begin
      fail_count++;
      if (mode == RES_PATTERN_MODE) begin
        bit [127:0] rec = 0;
        rec[23:0]   = 24'(pattern);
        rec[27:24]  = 4'(channel);
        rec[31:28]  = 4'd1;
        rec[127:64] = sig;
        records.push_back(rec);
        record_width.push_back(32);
        record_collected.push_back(1'b0);
      end
    end
    if (mode == RES_PATTERN_MODE) sig = seed;
  endfunction
endclass

// Result of running a job's steps through the model
class sgi_job_prediction;
  sgi_step             steps       [$];
  sgi_rsp_model        rsp;
  int                  final_kind;
  int                  cause;
  // Index of the END or ERROR step
  int                  last_step;
  // Responses of every sampled cycle, in order
  bit           [31:0] responses   [$];
  // Signature expected by each CHECK, good core, in order
  bit           [63:0] check_values[$];
  bit           [63:0] check_sigs  [$];
  int                  num_lines;
  // POLL_ATTEMPTS and POLL_RESP after the last step that ran
  int                  poll_attempts;
  bit           [31:0] poll_resp;
  bit                  has_collect;
  bit                  has_poll;
  // CRC of the verify pass and whether it matched PROG_CRC
  bit           [31:0] pass_crc;
  bit                  pass_match;
  // The program loads or steps the PRPG; its state after the job, and whether the
  // interface decides it (not with a PRPG instruction still waiting for a step)
  bit                  uses_prpg;
  bit           [63:0] prpg_final;
  bit                  prpg_known;
  int                  blocks;
endclass

// Runs the steps against a wrapper model at transaction level
class sgi_ref_model;
  static function sgi_job_prediction predict(bit [31:0] image[$], int prog_len_bytes,
                                             int base_offset, int channel, int mode,
                                             sgi_wrapper_model wrapper, bit crc_en = 0,
                                             bit [31:0] prog_crc = 0, bit self_test = 0);
    sgi_decoder               decoder = new();
    sgi_job_prediction        result = new();
    bit                       wrck_high = 0;
    bit                       select = 0;
    bit                       held_wsi = 0;
    bit                [31:0] held_wpi = 0;
    decoder.crc_en = crc_en;
    decoder.prog_crc = prog_crc;
    decoder.decode(image, prog_len_bytes, base_offset);
    result.steps = decoder.steps;
    result.rsp = new(channel, mode);
    result.num_lines = (base_offset + prog_len_bytes + 15) / 16;
    result.blocks = decoder.blocks;
    foreach (result.steps[i]) begin
      if (result.steps[i].kind == SK_PRPG || result.steps[i].prpg) result.uses_prpg = 1;
    end
    foreach (result.steps[i]) begin
      sgi_step step = result.steps[i];
      bit      poll_timeout = 0;
      step.sig_before = result.rsp.sig;
      step.fails_before = result.rsp.fail_count;
      step.poll_attempts_before = result.poll_attempts;
      step.poll_resp_before = result.poll_resp;
      step.records_before = result.rsp.records.size();
      if (step.kind == SK_END || step.kind == SK_ERROR) begin
        result.final_kind = step.kind;
        result.cause = step.kind == SK_END ? CA_DONE : step.cause;
        result.last_step = i;
        result.prpg_final = step.prpg_before;
        result.prpg_known = !step.prpg_pending;
        break;
      end
      case (step.kind)
        SK_MISR: result.rsp.misr_load(step.arg_a, step.arg_b);
        SK_CHECK: begin
          result.check_sigs.push_back(result.rsp.sig);
          result.rsp.check(step.arg_a, step.pattern);
        end
        default: ;
      endcase
      if (!step.timed()) continue;

      // First cycle of a step falls WRCK if it was high
      if (wrck_high) wrapper.fall(1'b0, step.select);
      wrck_high = 0;
      select = step.select;
      case (step.kind)
        SK_SHIFT: begin
          for (int p = 0; p < step.count; p++) begin
            bit [31:0] sampled;
            int        records_before = result.rsp.records.size();
            if (p > 0) wrapper.fall(1'b0, step.select);
            sampled = step.par ? (wrapper.wpo & low_mask(step.width)) : {31'h0, wrapper.wso};

            // Loop back the stimulus of this period
            if (self_test) begin
              sampled = step.par ? (step.stim[p] & low_mask(step.width)) : {31'h0, step.stim[p][0]};
            end
            if (step.rsp) begin
              bit [31:0] mask;
              case (step.mask_mode)
                0: mask = 0;
                1: mask = step.static_mask;
                2: mask = step.maskv[p];
                default: mask = 32'hFFFF_FFFF;
              endcase
              mask |= ~low_mask(step.width);
              result.responses.push_back(sampled);
              result.rsp.collecting = step.collect;
              result.rsp.beat(sampled, step.expv[p], mask, step.exp_en, step.pattern, p,
                              step.width);
            end
            if (step.collect) begin
              result.has_collect = 1;
              result.rsp.collect(sampled, step.width, p, step.count, step.pattern);
            end
            if (result.rsp.records.size() - records_before >= 2) begin
              if (result.rsp.double_records++ == 0) result.rsp.first_double = records_before;
            end
            if (step.par) held_wpi = step.stim[p] & low_mask(step.width);
            else held_wsi = step.stim[p][0];
            wrapper.clock_cycles(wrck_low(step.divide));
            wrapper.rise(1'b1, 1'b0, step.select, held_wsi, held_wpi, step.dcmp_value());
            wrapper.clock_cycles(step.divide - wrck_low(step.divide));
          end
          wrck_high = 1;
        end
        SK_CAPTURE: begin
          wrapper.clock_cycles(wrck_low(step.divide));
          wrapper.rise(1'b0, 1'b1, step.select, held_wsi, held_wpi, step.dcmp_value());
          wrapper.clock_cycles(step.divide - wrck_low(step.divide));
          wrck_high = 1;
        end
        SK_UPDATE: begin
          wrapper.clock_cycles(wrck_low(step.divide));
          wrapper.rise(1'b0, 1'b0, step.select, held_wsi, held_wpi, step.dcmp_value());
          wrapper.clock_cycles(step.divide - wrck_low(step.divide));
          wrapper.fall(1'b1, step.select);
          wrapper.clock_cycles(wrck_low(step.divide));
          wrapper.rise(1'b0, 1'b0, step.select, held_wsi, held_wpi, step.dcmp_value());
          wrapper.clock_cycles(step.divide - wrck_low(step.divide));
          wrck_high = 1;
        end
        SK_ATSPEED: begin
          if (step.los) begin
            if (step.par) held_wpi = step.launch & low_mask(step.width);
            else held_wsi = step.launch[0];
          end
          wrapper.atspeed(step.pulses, step.los, held_wsi, held_wpi, step.select, step.dcmp_value());
          wrapper.clock_cycles(step.count);
        end
        SK_IDLE: wrapper.clock_cycles(step.count);
        SK_POLL: begin
          result.has_poll = 1;
          run_poll(step, wrapper, held_wsi, held_wpi, self_test);
          result.poll_attempts = step.attempt_resp.size();
          result.poll_resp = step.attempt_resp[$];
          poll_timeout = !step.matched;
        end
        default: ;
      endcase
      if (poll_timeout) begin
        result.final_kind = SK_ERROR;
        result.cause = CA_POLL_TIMEOUT;
        result.last_step = i;
        result.prpg_final = step.prpg_after;
        result.prpg_known = 1;
        break;
      end
    end
    return result;
  endfunction

  // Attempts of a POLL until a match or the limit; each ends with WRCK low in its gap
  static function void run_poll(sgi_step step, sgi_wrapper_model wrapper, ref bit held_wsi,
                                ref bit [31:0] held_wpi, input bit self_test = 0);
    bit [3:0] dcmp = step.dcmp_value();
    step.attempt_resp.delete();
    step.matched = 0;
    for (int attempt = 1; attempt <= step.limit; attempt++) begin
      bit [31:0] response = 0;

      // Capture
      wrapper.clock_cycles(wrck_low(step.divide));
      wrapper.rise(1'b0, 1'b1, step.select, held_wsi, held_wpi, dcmp);
      wrapper.clock_cycles(step.divide - wrck_low(step.divide));

      // Shift the fill, sampling each period before its rising edge
      for (int p = 0; p < step.count; p++) begin
        bit [31:0] sampled;
        bit [31:0] stim = step.poll_stim(p);
        wrapper.fall(1'b0, step.select);
        sampled = step.par ? (wrapper.wpo & low_mask(step.width)) : {31'h0, wrapper.wso};
        if (self_test) sampled = stim;
        for (int lane = 0; lane < step.width; lane++) begin
          if (p * step.width + lane < 32) response[p*step.width+lane] = sampled[lane];
        end
        if (step.par) held_wpi = stim;
        else held_wsi = stim[0];
        wrapper.clock_cycles(wrck_low(step.divide));
        wrapper.rise(1'b1, 1'b0, step.select, held_wsi, held_wpi, dcmp);
        wrapper.clock_cycles(step.divide - wrck_low(step.divide));
      end

      // Update
      if (step.poll_update) begin
        wrapper.fall(1'b0, step.select);
        wrapper.clock_cycles(wrck_low(step.divide));
        wrapper.rise(1'b0, 1'b0, step.select, held_wsi, held_wpi, dcmp);
        wrapper.clock_cycles(step.divide - wrck_low(step.divide));
        wrapper.fall(1'b1, step.select);
        wrapper.clock_cycles(wrck_low(step.divide));
        wrapper.rise(1'b0, 1'b0, step.select, held_wsi, held_wpi, dcmp);
        wrapper.clock_cycles(step.divide - wrck_low(step.divide));
      end

      // Decision gap
      wrapper.fall(1'b0, step.select);
      wrapper.clock_cycles(TB_G_POLL);
      step.attempt_resp.push_back(response);
      if (((response ^ step.poll_expect) & ~step.poll_mask) == 0) begin
        step.matched = 1;
        return;
      end
      if (attempt < step.limit) wrapper.clock_cycles(step.interval);
    end
  endfunction
endclass
