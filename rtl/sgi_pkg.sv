// Sweetgum-IST package

package sgi_pkg;

  // Build sizes
`ifdef SGI_SMALL
  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned RING_LINES = 8;
  localparam int unsigned NUM_BANKS = 1;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned MAX_BURST_BEATS = 4;
  localparam int unsigned MAX_PORT_W = 4;
  localparam int unsigned FILL_SLOTS = 2;
`else
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned RING_LINES = 64;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned NUM_SLOTS = 16;
  localparam int unsigned MAX_BURST_BEATS = 16;
  localparam int unsigned MAX_PORT_W = 32;
  localparam int unsigned FILL_SLOTS = 4;
`endif

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned APB_ADDR_W = 13;
  localparam int unsigned APB_DATA_W = 32;

  // Fixed wrapper port width at the top level; lanes above MAX_PORT_W are tied low
  localparam int unsigned PORT_W = 32;

  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned SLOT_W = $clog2(NUM_SLOTS);
  localparam int unsigned RING_W = $clog2(RING_LINES);
  localparam int unsigned BEAT_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int unsigned LINE_BYTES = AXI_DATA_W / 8;
  localparam int unsigned LINE_OFF_W = $clog2(LINE_BYTES);

  // Program geometry: PROG_LEN holds bytes up to 16 MB
  localparam int unsigned PROG_LEN_W = 24;
  localparam int unsigned PROG_WORDS_W = PROG_LEN_W - 2;
  localparam int unsigned PROG_LINES_W = PROG_LEN_W - LINE_OFF_W + 1;

  localparam int unsigned TIMER_W = 64;
  localparam int unsigned WEIGHT_W = 8;
  localparam int unsigned BUDGET_W = 12;
  localparam int unsigned PRIO_W = 4;
  localparam int unsigned LEVEL_W = 6;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned PATTERN_W = 24;
  localparam int unsigned SHIFT_COUNT_W = 24;
  localparam int unsigned WINDOW_W = 16;
  localparam int unsigned DIV_W = 5;
  localparam int unsigned WIDTH_W = 6;
  localparam int unsigned BOUND_W = 8;
  localparam int unsigned DCMP_W = 4;

  // Memory BIST dispatch: POLL fields, decision gap, queue and staging depths
  localparam int unsigned POLL_W = 32;
  localparam int unsigned INTERVAL_W = 16;
  localparam int unsigned ATTEMPT_W = 16;
  localparam int unsigned G_POLL = 4;
  localparam int unsigned RSP_QUEUE_DEPTH = 8;
  localparam int unsigned RSP_FREE_W = $clog2(RSP_QUEUE_DEPTH + 1);
  localparam int unsigned STAGE_DEPTH = 2;
  localparam int unsigned STAGE_W = $clog2(STAGE_DEPTH + 1);
  localparam int unsigned DATA_BITS = 64;

  localparam int unsigned START_LEVEL_MAX = RING_LINES - MAX_BURST_BEATS;
  localparam logic [LEVEL_W-1:0] START_LEVEL_RESET = LEVEL_W'((START_LEVEL_MAX < 24) ? START_LEVEL_MAX : 24);

  // Block identity and release
  localparam logic [23:0] ID_BLOCK = 24'h53_4749;
  localparam logic [3:0] ID_MAJOR = 4'd1;
  localparam logic [3:0] ID_MINOR = 4'd3;
  localparam logic [31:0] ID_VALUE = {ID_BLOCK, ID_MAJOR, ID_MINOR};

  // Channel lifecycle, as seen in STATUS.STATE
  typedef enum logic [2:0] {
    CH_IDLE    = 3'd0,
    CH_WAIT    = 3'd1,
    CH_PREP    = 3'd2,
    CH_ARMED   = 3'd3,
    CH_RUN     = 3'd4,
    CH_DRAIN   = 3'd5,
    CH_RELEASE = 3'd6,
    CH_VERIFY  = 3'd7
  } chan_state_e;

  // Outcome of the last job, STATUS.OUTCOME
  typedef enum logic [1:0] {
    OUT_NONE    = 2'd0,
    OUT_DONE    = 2'd1,
    OUT_ABORTED = 2'd2,
    OUT_MISSED  = 2'd3
  } outcome_e;

  typedef enum logic [1:0] {
    VERDICT_NONE = 2'd0,
    VERDICT_PASS = 2'd1,
    VERDICT_FAIL = 2'd2
  } verdict_e;

  typedef enum logic [1:0] {
    RES_CORE    = 2'd0,
    RES_PATTERN = 2'd1,
    RES_BIT     = 2'd2
  } resolution_e;

  // Cause codes: bit index in CAUSE and value of STATUS.CAUSE
  typedef enum logic [4:0] {
    CAUSE_DONE            = 5'd0,
    CAUSE_HOST_ABORT      = 5'd1,
    CAUSE_START_MISSED    = 5'd2,
    CAUSE_WEIGHT_ERROR    = 5'd3,
    CAUSE_BUS_ERROR       = 5'd4,
    CAUSE_ILLEGAL_INSTR   = 5'd5,
    CAUSE_LENGTH_ERROR    = 5'd6,
    CAUSE_CAPTURE_TIMEOUT = 5'd7,
    CAUSE_QUIESCE_TIMEOUT = 5'd8,
    CAUSE_ISOLATE_TIMEOUT = 5'd9,
    CAUSE_RELEASE_TIMEOUT = 5'd10,
    CAUSE_ISOLATION_LOST  = 5'd11,
    CAUSE_UNDERRUN        = 5'd12,
    CAUSE_FAIL            = 5'd13,
    CAUSE_LOG_TRUNCATED   = 5'd14,
    CAUSE_LOG_ERROR       = 5'd15,
    CAUSE_POLL_TIMEOUT    = 5'd16,
    CAUSE_CRC_ERROR       = 5'd17
  } cause_e;

  localparam int unsigned NUM_CAUSES = 18;
  typedef logic [NUM_CAUSES-1:0] cause_vec_t;

  // Program opcodes
  typedef enum logic [7:0] {
    OP_PORT    = 8'h01,
    OP_SELECT  = 8'h02,
    OP_MASK    = 8'h03,
    OP_DCMP    = 8'h04,
    OP_SHIFT   = 8'h10,
    OP_CAPTURE = 8'h11,
    OP_UPDATE  = 8'h12,
    OP_ATSPEED = 8'h13,
    OP_IDLE    = 8'h14,
    OP_POLL    = 8'h15,
    OP_PATTERN = 8'h20,
    OP_MISR    = 8'h30,
    OP_CHECK   = 8'h31,
    OP_END     = 8'h3F
  } opcode_e;

  typedef enum logic [1:0] {
    STIM_STREAM = 2'd0,
    STIM_FILL   = 2'd1
  } stim_src_e;

  typedef enum logic [1:0] {
    MASK_NONE   = 2'd0,
    MASK_STATIC = 2'd1,
    MASK_STREAM = 2'd2,
    MASK_ALL    = 2'd3
  } mask_mode_e;

  // Wrapper port configuration carried by every step
  typedef struct packed {
    logic [DCMP_W-1:0]  dcmp_level;   // dcmp_o in every step
    logic [DCMP_W-1:0]  dcmp_follow;  // also high in CAPTURE and at-speed steps
    logic               parallel;
    logic [WIDTH_W-1:0] width;        // lanes, 1 to 32
    logic [DIV_W-1:0]   div;          // WRCK divide, 2 to 16
    logic               select_wir;
  } port_cfg_t;

  // Steps queued from the interpreter to the port engine
  typedef enum logic [3:0] {
    STEP_SHIFT    = 4'd0,
    STEP_CAPTURE  = 4'd1,
    STEP_UPDATE   = 4'd2,
    STEP_IDLE     = 4'd3,
    STEP_ATSPEED  = 4'd4,
    STEP_BOUNDARY = 4'd5,
    STEP_END      = 4'd6,
    STEP_ERROR    = 4'd7,
    STEP_POLL     = 4'd8
  } step_kind_e;

  typedef struct packed {
    step_kind_e               kind;
    port_cfg_t                port;
    logic [SHIFT_COUNT_W-1:0] count;    // shift cycles, idle cycles, or POLL shift cycles
    logic                     respond;  // shift responses go to the MISR and compare
    logic                     collect;  // shift responses are packed into DATA records
    logic [1:0]               pulses;   // at-speed pulses minus one
    logic                     los;      // launch off shift
    logic [7:0]               spacing;  // OCC pulse spacing code
    logic [WINDOW_W-1:0]      window;   // at-speed window in clk cycles
    logic [PATTERN_W-1:0]     pattern;  // pattern index of this step
    cause_e                   error;    // STEP_ERROR cause
    logic [BOUND_W-1:0]       bounds;   // pattern boundaries in front of this step
  } step_t;

  // POLL parameters, filled by the interpreter at decode and taken by the
  // port engine in the first cycle of the POLL step. Fill, expected value
  // and mask are in shift-bit order and never lane-masked.
  typedef struct packed {
    logic [POLL_W-1:0]     fill;
    logic [POLL_W-1:0]     expect_bits;
    logic [POLL_W-1:0]     mask;         // set bit: not compared
    logic [INTERVAL_W-1:0] interval;     // idle cycles after a mismatching attempt
    logic [ATTEMPT_W-1:0]  limit;        // attempts, 1 to 65535
    logic                  update;       // UPDATE after each attempt's shift
  } poll_param_t;

  // One shift record per shift cycle, fills already expanded
  typedef struct packed {
    logic [PORT_W-1:0] stim;
    logic [PORT_W-1:0] expect_bits;
    logic [PORT_W-1:0] mask;          // set bit: lane is masked
    logic              expect_valid;
  } record_t;

  // One sampled response cycle from the port engine
  typedef struct packed {
    logic [PORT_W-1:0]        resp;
    logic [PORT_W-1:0]        expect_bits;
    logic [PORT_W-1:0]        mask;          // includes lanes at or above the port width
    logic                     expect_valid;
    logic [PATTERN_W-1:0]     pattern;
    logic [SHIFT_COUNT_W-1:0] position;      // shift cycle within its SHIFT
    logic                     respond;       // to the MISR and compare
    logic                     collect;       // packed into DATA records
    logic                     last;          // last shift cycle of its SHIFT
    logic [WIDTH_W-1:0]       width;         // lanes of the port, 1 to 32
  } beat_t;

  // Response-side operations, applied in order once TAG beats have been taken
  typedef enum logic [1:0] {
    RSP_TAPS  = 2'd0,
    RSP_SEED  = 2'd1,
    RSP_CHECK = 2'd2
  } rsp_op_e;

  typedef struct packed {
    rsp_op_e              op;
    logic [MISR_W-1:0]    arg;
    logic [PATTERN_W-1:0] pattern;
    logic [COUNT_W-1:0]   tag;      // beats of the job that precede this operation
  } rsp_op_t;

  // Fail record, one 128-bit beat in the memory log
  typedef enum logic [3:0] {
    REC_NONE    = 4'd0,
    REC_PATTERN = 4'd1,
    REC_BIT     = 4'd2,
    REC_DATA    = 4'd3
  } rec_kind_e;

  typedef struct packed {
    logic [63:0]          payload;   // BIT: {resp, failing lanes}; PATTERN: signature; DATA: bits
    logic [7:0]           reserved;  // DATA: valid bits, 1 to 64; otherwise 0
    logic [23:0]          position;
    rec_kind_e            kind;
    logic [3:0]           channel;
    logic [PATTERN_W-1:0] pattern;
  } fail_rec_t;

  // Per-channel set-up from the register file
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] prog_base;
    logic [PROG_LEN_W-1:0] prog_len;
    resolution_e           mode;
    logic [WEIGHT_W-1:0]   weight;
    logic [PRIO_W-1:0]     priority_level;
    logic                  timed_en;
    logic                  periodic;
    logic [TIMER_W-1:0]    start_time;
    logic [31:0]           period;
    logic [LEVEL_W-1:0]    start_level;
    logic [15:0]           log_cap;
    logic                  crc_en;
    logic [31:0]           prog_crc;
    logic [31:0]           verify_lead;
  } chan_cfg_t;

  // Global set-up from the register file
  typedef struct packed {
    logic [BUDGET_W-1:0]   budget;
    logic [31:0]           prep_lead;
    logic [23:0]           hs_timeout;
    logic                  log_en;
    logic [4:0]            log_size_log2;
    logic [AXI_ADDR_W-1:0] log_base;
    logic [31:0]           log_rptr;
    logic                  log_restart;    // pulse: LOG_STATUS.ERROR written with one
  } glob_cfg_t;

  // Per-channel job counters and results reported to the register file
  typedef struct packed {
    logic [31:0]          pc;
    logic [MISR_W-1:0]    signature;
    logic [COUNT_W-1:0]   fail_count;
    logic [COUNT_W-1:0]   bwait_count;
    logic [ATTEMPT_W-1:0] poll_attempts;
    logic [POLL_W-1:0]    poll_resp;
    logic [COUNT_W-1:0]   hold_count;
    logic [31:0]          crc_result;
  } chan_result_t;

  // Job end report from the channel to the register file
  typedef struct packed {
    logic     valid;
    outcome_e outcome;
    verdict_e verdict;
    cause_e   cause;
  } job_end_t;

  // Fetch control from the channel to the fetch path
  typedef struct packed {
    logic start;  // load base and length, begin fetching
    logic flush;  // job exit: discard slots, reset ring
    logic run;  // channel is in RUN (read priority)
    logic fill;  // channel is in PREP or ARMED
    logic verify;  // channel is in VERIFY
  } fetch_ctl_t;

  // Fetch progress for one channel
  typedef struct packed {
    logic                    first_fill_done;
    logic [PROG_LINES_W-1:0] committed;        // lines committed in this job
    logic                    bus_error;        // pulse
    logic                    discard_busy;     // discarded slots still outstanding
  } fetch_status_t;

  // Fail-log state of one channel
  typedef struct packed {
    logic               pending;         // records accepted and not yet acknowledged
    logic               truncated;
    logic               error_drop;      // a record was dropped because the log stopped
    logic [COUNT_W-1:0] overflow_count;
    logic [STAGE_W-1:0] staged;          // records in the channel's staging, 0 to STAGE_DEPTH
  } log_status_t;

endpackage
