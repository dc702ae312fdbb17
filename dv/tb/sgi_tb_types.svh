// Testbench constants, enumerations and helpers

localparam int NCH = sgi_pkg::NUM_CHANNELS;
localparam int CLK_PERIOD = 10;

`ifdef SGI_SMALL
localparam int TB_RING_LINES = 8;
localparam int TB_NUM_SLOTS = 4;
localparam int TB_MAX_PORT_W = 4;
localparam int TB_START_LEVEL_MAX = 4;
`else
localparam int TB_RING_LINES = 64;
localparam int TB_NUM_SLOTS = 16;
localparam int TB_MAX_PORT_W = 32;
localparam int TB_START_LEVEL_MAX = 48;
`endif

// ID of release 1.6
localparam bit [31:0] TB_ID_VALUE = 32'h5347_4916;

// Decision gap of every POLL attempt
localparam int TB_G_POLL = 4;

// Lifecycle states as seen in STATUS.STATE
typedef enum int {
  ST_IDLE    = 0,
  ST_WAIT    = 1,
  ST_PREP    = 2,
  ST_ARMED   = 3,
  ST_RUN     = 4,
  ST_DRAIN   = 5,
  ST_RELEASE = 6,
  ST_VERIFY  = 7
} tb_state_e;

typedef enum int {
  OC_NONE    = 0,
  OC_DONE    = 1,
  OC_ABORTED = 2,
  OC_MISSED  = 3
} tb_outcome_e;

typedef enum int {
  VD_NONE = 0,
  VD_PASS = 1,
  VD_FAIL = 2
} tb_verdict_e;

typedef enum int {
  CA_DONE            = 0,
  CA_HOST_ABORT      = 1,
  CA_START_MISSED    = 2,
  CA_WEIGHT_ERROR    = 3,
  CA_BUS_ERROR       = 4,
  CA_ILLEGAL_INSTR   = 5,
  CA_LENGTH_ERROR    = 6,
  CA_CAPTURE_TIMEOUT = 7,
  CA_QUIESCE_TIMEOUT = 8,
  CA_ISOLATE_TIMEOUT = 9,
  CA_RELEASE_TIMEOUT = 10,
  CA_ISOLATION_LOST  = 11,
  CA_UNDERRUN        = 12,
  CA_FAIL            = 13,
  CA_LOG_TRUNCATED   = 14,
  CA_LOG_ERROR       = 15,
  CA_POLL_TIMEOUT    = 16,
  CA_CRC_ERROR       = 17,
  CA_ECC_ERROR       = 18,
  CA_ECC_CORRECTED   = 19
} tb_cause_e;

localparam int TB_NUM_CAUSES = 20;
localparam bit [31:0] ALL_CAUSES = 32'h000F_FFFF;
typedef bit [TB_NUM_CAUSES-1:0] tb_cause_vec_t;

// MODE bit that turns on the program CRC check
localparam bit [31:0] MODE_CRC_EN = 32'h10;

// MODE bit that loops the port back for a compare self-test
localparam bit [31:0] MODE_SELF_TEST = 32'h20;

typedef enum int {
  RES_CORE_MODE    = 0,
  RES_PATTERN_MODE = 1,
  RES_BIT_MODE     = 2
} tb_mode_e;

// Program opcodes
localparam bit [7:0] OPC_PORT = 8'h01;
localparam bit [7:0] OPC_SELECT = 8'h02;
localparam bit [7:0] OPC_MASK = 8'h03;
localparam bit [7:0] OPC_DCMP = 8'h04;
localparam bit [7:0] OPC_PRPG = 8'h05;
localparam bit [7:0] OPC_SHIFT = 8'h10;
localparam bit [7:0] OPC_CAPTURE = 8'h11;
localparam bit [7:0] OPC_UPDATE = 8'h12;
localparam bit [7:0] OPC_ATSPEED = 8'h13;
localparam bit [7:0] OPC_IDLE = 8'h14;
localparam bit [7:0] OPC_POLL = 8'h15;
localparam bit [7:0] OPC_LBIST = 8'h16;
localparam bit [7:0] OPC_PATTERN = 8'h20;
localparam bit [7:0] OPC_MISR = 8'h30;
localparam bit [7:0] OPC_CHECK = 8'h31;
localparam bit [7:0] OPC_END = 8'h3F;

// Global page
localparam bit [12:0] A_ID = 13'h000;
localparam bit [12:0] A_CONFIG = 13'h004;
localparam bit [12:0] A_BUDGET = 13'h008;
localparam bit [12:0] A_ADMITTED = 13'h00C;
localparam bit [12:0] A_PREP_LEAD = 13'h010;
localparam bit [12:0] A_HS_TIMEOUT = 13'h014;
localparam bit [12:0] A_TIMER_LO = 13'h018;
localparam bit [12:0] A_TIMER_HI = 13'h01C;
localparam bit [12:0] A_IRQ_STATUS = 13'h020;
localparam bit [12:0] A_LOG_BASE_LO = 13'h030;
localparam bit [12:0] A_LOG_BASE_HI = 13'h034;
localparam bit [12:0] A_LOG_CTRL = 13'h038;
localparam bit [12:0] A_LOG_WPTR = 13'h03C;
localparam bit [12:0] A_LOG_RPTR = 13'h040;
localparam bit [12:0] A_LOG_STATUS = 13'h044;
localparam bit [12:0] A_ECC_CORR_COUNT = 13'h048;
localparam bit [12:0] A_ECC_ERR_COUNT = 13'h04C;
localparam bit [12:0] A_ECC_EVENT = 13'h050;
localparam bit [12:0] A_ECC_INJECT = 13'h054;

// Channel page offsets
localparam bit [7:0] R_CTRL = 8'h00;
localparam bit [7:0] R_STATUS = 8'h04;
localparam bit [7:0] R_CAUSE = 8'h08;
localparam bit [7:0] R_CAUSE_EN = 8'h0C;
localparam bit [7:0] R_PROG_BASE_LO = 8'h10;
localparam bit [7:0] R_PROG_BASE_HI = 8'h14;
localparam bit [7:0] R_PROG_LEN = 8'h18;
localparam bit [7:0] R_MODE = 8'h1C;
localparam bit [7:0] R_POWER = 8'h20;
localparam bit [7:0] R_START_TIME_LO = 8'h24;
localparam bit [7:0] R_START_TIME_HI = 8'h28;
localparam bit [7:0] R_PERIOD = 8'h2C;
localparam bit [7:0] R_START_LEVEL = 8'h30;
localparam bit [7:0] R_LOG_CAP = 8'h34;
localparam bit [7:0] R_PC = 8'h38;
localparam bit [7:0] R_START_STAMP_LO = 8'h3C;
localparam bit [7:0] R_START_STAMP_HI = 8'h40;
localparam bit [7:0] R_END_STAMP_LO = 8'h44;
localparam bit [7:0] R_END_STAMP_HI = 8'h48;
localparam bit [7:0] R_SIG_LO = 8'h4C;
localparam bit [7:0] R_SIG_HI = 8'h50;
localparam bit [7:0] R_FAIL_COUNT = 8'h54;
localparam bit [7:0] R_OVERFLOW_COUNT = 8'h58;
localparam bit [7:0] R_BWAIT_COUNT = 8'h5C;
localparam bit [7:0] R_UNDERRUN_COUNT = 8'h60;
localparam bit [7:0] R_MISSED_COUNT = 8'h64;
localparam bit [7:0] R_POLL_ATTEMPTS = 8'h68;
localparam bit [7:0] R_POLL_RESP = 8'h6C;
localparam bit [7:0] R_HOLD_COUNT = 8'h70;
localparam bit [7:0] R_PROG_CRC = 8'h74;
localparam bit [7:0] R_VERIFY_LEAD = 8'h78;
localparam bit [7:0] R_CRC_RESULT = 8'h7C;
localparam bit [7:0] R_PRPG_LO = 8'h80;
localparam bit [7:0] R_PRPG_HI = 8'h84;

localparam bit [31:0] CTRL_START = 32'h1;
localparam bit [31:0] CTRL_ABORT = 32'h2;
localparam bit [31:0] CTRL_TIMED_EN = 32'h4;
localparam bit [31:0] CTRL_PERIODIC = 32'h8;

function automatic bit [12:0] chan_addr(int channel, bit [7:0] offset);
  return 13'((channel + 1) * 'h100 + offset);
endfunction

// WRCK low cycles of a period
function automatic int wrck_low(int divide);
  return divide - divide / 2;
endfunction

function automatic string state_name(int state);
  case (state)
    ST_IDLE: return "IDLE";
    ST_WAIT: return "WAIT";
    ST_PREP: return "PREP";
    ST_ARMED: return "ARMED";
    ST_RUN: return "RUN";
    ST_DRAIN: return "DRAIN";
    ST_RELEASE: return "RELEASE";
    ST_VERIFY: return "VERIFY";
    default: return $sformatf("state%0d", state);
  endcase
endfunction

function automatic string cause_name(int cause);
  case (cause)
    CA_DONE: return "DONE";
    CA_HOST_ABORT: return "HOST_ABORT";
    CA_START_MISSED: return "START_MISSED";
    CA_WEIGHT_ERROR: return "WEIGHT_ERROR";
    CA_BUS_ERROR: return "BUS_ERROR";
    CA_ILLEGAL_INSTR: return "ILLEGAL_INSTR";
    CA_LENGTH_ERROR: return "LENGTH_ERROR";
    CA_CAPTURE_TIMEOUT: return "CAPTURE_TIMEOUT";
    CA_QUIESCE_TIMEOUT: return "QUIESCE_TIMEOUT";
    CA_ISOLATE_TIMEOUT: return "ISOLATE_TIMEOUT";
    CA_RELEASE_TIMEOUT: return "RELEASE_TIMEOUT";
    CA_ISOLATION_LOST: return "ISOLATION_LOST";
    CA_UNDERRUN: return "UNDERRUN";
    CA_FAIL: return "FAIL";
    CA_LOG_TRUNCATED: return "LOG_TRUNCATED";
    CA_LOG_ERROR: return "LOG_ERROR";
    CA_POLL_TIMEOUT: return "POLL_TIMEOUT";
    CA_CRC_ERROR: return "CRC_ERROR";
    CA_ECC_ERROR: return "ECC_ERROR";
    CA_ECC_CORRECTED: return "ECC_CORRECTED";
    default: return $sformatf("cause%0d", cause);
  endcase
endfunction

function automatic string outcome_name(int outcome);
  case (outcome)
    OC_NONE: return "NONE";
    OC_DONE: return "DONE";
    OC_ABORTED: return "ABORTED";
    OC_MISSED: return "MISSED";
    default: return "?";
  endcase
endfunction

// Phase shifter table of the interface: lane l is s[A_l] ^ s[B_l] ^ s[C_l]
localparam int PHASE_A[32] = '{
    62, 51, 48, 49, 60, 58, 50, 57, 48, 63, 15, 57, 23, 49, 44, 62,
    25, 56, 57, 54, 63, 63, 55, 59, 30, 54, 57, 55, 49, 45, 44, 53
};
localparam int PHASE_B[32] = '{
    14, 43, 4, 43, 10, 20, 20, 37, 46, 32, 14, 29, 18, 46, 35, 55,
    18, 45, 44, 47, 43, 62, 24, 58, 27, 22, 50, 33, 35, 41, 39, 40
};
localparam int PHASE_C[32] = '{
    9, 26, 1, 2, 2, 17, 9, 30, 33, 29, 11, 7, 5, 1, 32, 49,
    0, 40, 36, 16, 23, 1, 19, 33, 13, 17, 23, 17, 27, 29, 34, 13
};

// Recommended PRPG taps, x^64 + x^4 + x^3 + x + 1
localparam bit [63:0] PRPG_TAPS = 64'h1B;

// One PRPG step
function automatic bit [63:0] prpg_step(bit [63:0] state, bit [63:0] taps);
  return (state << 1) ^ (state[63] ? taps : 64'h0);
endfunction

// A state stepped a number of times
function automatic bit [63:0] prpg_advance(bit [63:0] state, bit [63:0] taps, longint steps);
  for (longint i = 0; i < steps; i++) state = prpg_step(state, taps);
  return state;
endfunction

// The 32 lanes of the phase shifter for a state
function automatic bit [31:0] phase_lanes(bit [63:0] state);
  bit [31:0] lanes;
  for (int l = 0; l < 32; l++) lanes[l] = state[PHASE_A[l]] ^ state[PHASE_B[l]] ^ state[PHASE_C[l]];
  return lanes;
endfunction

// Random integer in [low, high]
function automatic int unsigned urand(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return $urandom_range(high, low);
endfunction

function automatic bit chance(int percent);
  return urand(0, 99) < percent;
endfunction

function automatic bit [31:0] low_mask(int width);
  if (width >= 32) return 32'hFFFF_FFFF;
  if (width <= 0) return 32'h0;
  return (32'h1 << width) - 1;
endfunction

// CRC-32 of IEEE 802.3 and zlib, one byte at a time in the reflected form
function automatic bit [31:0] crc32_bytes(byte unsigned data[$]);
  bit [31:0] crc = 32'hFFFF_FFFF;
  foreach (data[i]) begin
    crc ^= 32'(data[i]);
    repeat (8) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  return ~crc;
endfunction

// CRC-32 of the first length bytes of little-endian program words
function automatic bit [31:0] crc32_words(bit [31:0] words[$], int length);
  byte unsigned data[$];
  for (int i = 0; i < length; i++) begin
    bit [31:0] word = i / 4 < words.size() ? words[i/4] : 32'h0;
    data.push_back(word[8*(i%4)+:8]);
  end
  return crc32_bytes(data);
endfunction

// Cycle in progress: posedge k of clk starts cycle k, whose timer value is
// k - out_of_reset_cycle. A value read right after posedge k is the value of
// cycle k - 1, and one driven there with a nonblocking assignment is the value
// of cycle k. So every edge process labels what it samples with now_cycle() - 1
// and drives cycle now_cycle(), and the mid-cycle (negedge) side reads cycle
// now_cycle() directly.
function automatic longint now_cycle();
  longint t = longint'($time);
  if (t < CLK_PERIOD / 2) return -1;
  return (t - CLK_PERIOD / 2) / CLK_PERIOD;
endfunction

// Error accounting shared by every component
class sgi_report;
  static int errors;
  static int checks;
  static int max_printed = 300;

  static function void fail(string who, string text);
    errors++;
    if (errors <= max_printed) begin
      $display("ERROR [%0d] %s: %s", now_cycle(), who, text);
    end else if (errors == max_printed + 1) begin
      $display("[%0d] further errors are counted only", now_cycle());
    end
  endfunction

  static function void check(bit condition, string who, string text);
    checks++;
    if (!condition) fail(who, text);
  endfunction

  static function void info(string who, string text);
    $display("[%0d] %s: %s", now_cycle(), who, text);
  endfunction
endclass

// Channel interfaces, filled in by the testbench top
virtual sgi_wrap_if wrap_vifs[NCH];
