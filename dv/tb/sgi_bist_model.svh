// Memory BIST engine behind an IEEE 1500 wrapper

typedef enum int {
  CELL_STUCK0,
  CELL_STUCK1,
  // A write of 1 leaves a 0 cell at 0, and a write of 0 leaves a 1 cell at 1
  CELL_NO_RISE,
  CELL_NO_FALL
} tb_cell_fault_e;

// Algorithm field of the control register
typedef enum int {
  MARCH_C_MINUS = 0,
  MATS_PLUS     = 1,
  MARCH_X       = 2,
  MARCH_Y       = 3
} tb_march_e;

// One memory instance: cells, injected faults, spares and the cells found failing
class sgi_bist_memory;
  int             rows;
  int             cols;
  int             spare_rows;
  int             spare_cols;
  bit             cells        [];
  tb_cell_fault_e faults[int];
  bit             failing[int];
  // Spare allocation of the latest analysis, addresses in ascending order
  int             row_repair   [$ ];
  int             col_repair   [$ ];
  bit             repairable;

  function new(int rows, int cols, int spare_rows, int spare_cols);
    this.rows = rows;
    this.cols = cols;
    this.spare_rows = spare_rows;
    this.spare_cols = spare_cols;
    cells = new[rows * cols];
    foreach (cells[i]) cells[i] = $urandom() & 1;
  endfunction

  function sgi_bist_memory clone();
    sgi_bist_memory other = new(rows, cols, spare_rows, spare_cols);
    other.cells = cells;
    other.faults = faults;
    other.failing = failing;
    other.row_repair = row_repair;
    other.col_repair = col_repair;
    other.repairable = repairable;
    return other;
  endfunction

  function int size();
    return rows * cols;
  endfunction

  function int row_bits();
    return rows > 1 ? $clog2(rows) : 1;
  endfunction

  function int col_bits();
    return cols > 1 ? $clog2(cols) : 1;
  endfunction

  // Bits of one memory's repair field before the padding
  function int field_used();
    return 2 + spare_rows * (1 + row_bits()) + spare_cols * (1 + col_bits());
  endfunction

  function void add_fault(int row, int col, tb_cell_fault_e kind);
    int address = row * cols + col;
    faults[address] = kind;
    if (kind == CELL_STUCK0) cells[address] = 0;
    if (kind == CELL_STUCK1) cells[address] = 1;
  endfunction

  function void write(int address, bit value);
    bit old = cells[address];
    if (faults.exists(address)) begin
      case (faults[address])
        CELL_STUCK0: value = 0;
        CELL_STUCK1: value = 1;
        CELL_NO_RISE: if (!old && value) value = 0;
        default: if (old && !value) value = 1;
      endcase
    end
    cells[address] = value;
  endfunction

  function bit read(int address);
    return cells[address];
  endfunction

  function void clear_results();
    failing.delete();
    row_repair.delete();
    col_repair.delete();
    repairable = 0;
  endfunction

  // Redundancy analysis: an exhaustive search, rows tried before columns
  function void analyse();
    int fail_row [$];
    int fail_col [$];
    int rows_used[$];
    int cols_used[$];
    foreach (failing[address]) begin
      fail_row.push_back(address / cols);
      fail_col.push_back(address % cols);
    end
    row_repair.delete();
    col_repair.delete();
    repairable = cover_cells(fail_row, fail_col, rows_used, cols_used);
    if (repairable) begin
      row_repair = rows_used;
      col_repair = cols_used;
      row_repair.sort();
      col_repair.sort();
    end
  endfunction

  local function bit cover_cells(int fail_row[$], int fail_col[$], ref int rows_used[$],
                                 ref int cols_used[$]);
    int open = -1;
    foreach (fail_row[i]) begin
      if (!(fail_row[i] inside {rows_used}) && !(fail_col[i] inside {cols_used})) begin
        open = i;
        break;
      end
    end
    if (open < 0) return 1;
    if (rows_used.size() < spare_rows) begin
      rows_used.push_back(fail_row[open]);
      if (cover_cells(fail_row, fail_col, rows_used, cols_used)) return 1;
      void'(rows_used.pop_back());
    end
    if (cols_used.size() < spare_cols) begin
      cols_used.push_back(fail_col[open]);
      if (cover_cells(fail_row, fail_col, rows_used, cols_used)) return 1;
      void'(cols_used.pop_back());
    end
    return 0;
  endfunction

  // Repair field, bit 0 first: FAIL, UNREPAIRABLE, then for each spare row and then each
  // spare column a used bit and the address, then zeros up to the field width
  function void append_field(ref bit bits[$], input int width);
    int first = bits.size();
    bits.push_back(failing.size() > 0);
    bits.push_back(failing.size() > 0 && !repairable);
    for (int s = 0; s < spare_rows; s++) begin
      bit used = s < row_repair.size();
      int address = used ? row_repair[s] : 0;
      bits.push_back(used);
      for (int b = 0; b < row_bits(); b++) bits.push_back((address >> b) & 1);
    end
    for (int s = 0; s < spare_cols; s++) begin
      bit used = s < col_repair.size();
      int address = used ? col_repair[s] : 0;
      bits.push_back(used);
      for (int b = 0; b < col_bits(); b++) bits.push_back((address >> b) & 1);
    end
    while (bits.size() < first + width) bits.push_back(1'b0);
  endfunction
endclass

// Engine: one March sequencer for every memory instance, one operation per functional
// clock cycle on each instance, then the redundancy analysis.
//
// Status register (32 bits, captured at any time without effect on the run)
//   [0] BUSY  [1] FAIL  [2] DONE  [3] REPAIRABLE  [5:4] algorithm
//   [15:8] memories with a failing cell  [31:16] failing reads, both saturating
// Control register (8 bits): [0] START, [2:1] algorithm. An update with START set
// restarts the engine.
class sgi_bist_engine;
  localparam int SETUP_CYCLES = 4;
  localparam int ANALYSIS_CYCLES = 8;

  sgi_bist_memory memories     [$];
  int             field_bits;
  // The sequencer loops over the algorithm for ever and DONE never rises
  bit             hang;

  bit             running;
  bit             done;
  tb_march_e      algorithm;
  longint         cycle;
  longint         done_cycle;
  int             fail_reads;
  bit             fail;
  int             starts;
  bit             repair       [$];
  // Sequencer position
  local int       phase;
  local int       countdown;
  local int       element;
  local int       address_step;
  local int       operation;
  local bit       element_down [$];
  local int       element_ops  [$] [$];

  function new(int field_bits);
    this.field_bits = field_bits;
  endfunction

  function sgi_bist_engine clone();
    sgi_bist_engine other = new(field_bits);
    foreach (memories[m]) other.memories.push_back(memories[m].clone());
    other.hang = hang;
    other.running = running;
    other.done = done;
    other.algorithm = algorithm;
    other.cycle = cycle;
    other.done_cycle = done_cycle;
    other.fail_reads = fail_reads;
    other.fail = fail;
    other.starts = starts;
    other.repair = repair;
    other.phase = phase;
    other.countdown = countdown;
    other.element = element;
    other.address_step = address_step;
    other.operation = operation;
    other.element_down = element_down;
    other.element_ops = element_ops;
    return other;
  endfunction

  // All zero until the first analysis and while a run is on
  function void clear_repair();
    repair.delete();
    repeat (repair_length()) repair.push_back(1'b0);
  endfunction

  function void add_memory(sgi_bist_memory memory);
    if (memories.size() > 0 && memory.size() != memories[0].size()) begin
      sgi_report::fail("bist", "memories of one engine must have one size");
    end
    if (memory.field_used() > field_bits) begin
      sgi_report::fail("bist", $sformatf(
                       "repair field of %0d bits does not fit %0d", memory.field_used(), field_bits
                       ));
    end
    memories.push_back(memory);
    clear_repair();
  endfunction

  function int cells();
    return memories.size() > 0 ? memories[0].size() : 0;
  endfunction

  function int repair_length();
    return memories.size() * field_bits;
  endfunction

  // Elements of an algorithm, each an address order and operations: 0 w0, 1 w1, 2 r0, 3 r1
  static function void march(tb_march_e which, ref bit down[$], ref int ops[$][$]);
    down.delete();
    ops.delete();
    case (which)
      MATS_PLUS: begin
        add_element(down, ops, 0, '{0});
        add_element(down, ops, 0, '{2, 1});
        add_element(down, ops, 1, '{3, 0});
      end
      MARCH_X: begin
        add_element(down, ops, 0, '{0});
        add_element(down, ops, 0, '{2, 1});
        add_element(down, ops, 1, '{3, 0});
        add_element(down, ops, 0, '{2});
      end
      MARCH_Y: begin
        add_element(down, ops, 0, '{0});
        add_element(down, ops, 0, '{2, 1, 3});
        add_element(down, ops, 1, '{3, 0, 2});
        add_element(down, ops, 0, '{2});
      end
      default: begin
        add_element(down, ops, 0, '{0});
        add_element(down, ops, 0, '{2, 1});
        add_element(down, ops, 0, '{3, 0});
        add_element(down, ops, 1, '{2, 1});
        add_element(down, ops, 1, '{3, 0});
        add_element(down, ops, 0, '{2});
      end
    endcase
  endfunction

  local static function void add_element(ref bit down[$], ref int ops[$][$], input bit order,
                                         input int codes[$]);
    down.push_back(order);
    ops.push_back(codes);
  endfunction

  static function int operations_per_cell(tb_march_e which);
    bit down[$];
    int ops[$][$];
    int total = 0;
    march(which, down, ops);
    foreach (ops[e]) total += ops[e].size();
    return total;
  endfunction

  // Functional clock cycles from the start command to DONE
  function longint run_length(tb_march_e which);
    return SETUP_CYCLES + longint'(cells()) * operations_per_cell(which) + ANALYSIS_CYCLES;
  endfunction

  function void start(tb_march_e which);
    algorithm = which;
    running = 1;
    done = 0;
    fail = 0;
    fail_reads = 0;
    cycle = 0;
    done_cycle = -1;
    starts++;
    clear_repair();
    foreach (memories[m]) memories[m].clear_results();
    march(which, element_down, element_ops);
    phase = 0;
    countdown = SETUP_CYCLES;
    element = 0;
    address_step = 0;
    operation = 0;
  endfunction

  function void advance(longint cycles);
    for (longint i = 0; i < cycles && running; i++) step();
  endfunction

  local function void step();
    cycle++;
    case (phase)
      0: begin
        if (--countdown == 0) phase = 1;
      end
      1: begin
        operate();
        if (++operation == element_ops[element].size()) begin
          operation = 0;
          if (++address_step == cells()) begin
            address_step = 0;
            if (++element == element_ops.size()) begin
              element = 0;
              if (!hang) begin
                phase = 2;
                countdown = ANALYSIS_CYCLES;
              end
            end
          end
        end
      end
      default: begin
        if (--countdown == 0) finish();
      end
    endcase
  endfunction

  local function void operate();
    int code = element_ops[element][operation];
    int address = element_down[element] ? cells() - 1 - address_step : address_step;
    bit value = code[0];
    foreach (memories[m]) begin
      if (code < 2) memories[m].write(address, value);
      else if (memories[m].read(address) != value) begin
        memories[m].failing[address] = 1;
        fail = 1;
        if (fail_reads < 'hFFFF) fail_reads++;
      end
    end
  endfunction

  local function void finish();
    running = 0;
    done = 1;
    done_cycle = cycle;
    repair.delete();
    foreach (memories[m]) begin
      memories[m].analyse();
      memories[m].append_field(repair, field_bits);
    end
  endfunction

  function bit all_repairable();
    foreach (memories[m]) if (memories[m].failing.size() > 0 && !memories[m].repairable) return 0;
    return 1;
  endfunction

  function int failing_memories();
    int count = 0;
    foreach (memories[m]) if (memories[m].failing.size() > 0) count++;
    return count;
  endfunction

  function bit [31:0] status();
    bit [31:0] value = 0;
    value[0] = running;
    value[1] = fail;
    value[2] = done;
    value[3] = done && fail && all_repairable();
    value[5:4] = 2'(algorithm);
    value[15:8] = failing_memories() > 255 ? 8'hFF : 8'(failing_memories());
    value[31:16] = 16'(fail_reads);
    return value;
  endfunction

  // Results of an uninterrupted run from a start command, on a copy
  function sgi_bist_engine run_alone(tb_march_e which, longint cycles = -1);
    sgi_bist_engine copy = clone();
    copy.start(which);
    copy.advance(cycles >= 0 ? cycles : run_length(which));
    return copy;
  endfunction
endclass

// Wrapper of a core with a memory BIST engine. The core's clock control gives the
// engine its functional clock while the WIR holds MBIST_CONTROL or MBIST_STATUS.
//
//   WIR  register                      access
//   0x0  WBY                           serial
//   0x1  WBR (EXTEST)                  serial
//   0x2  core chains (INTEST)          serial
//   0x3  core chains (INTEST)          parallel
//   0x9  MBIST_CONTROL, 8 bits         serial
//   0xA  MBIST_STATUS, 32 bits         serial
//   0xB  MBIST_REPAIR                  serial
//   0xC  MBIST_REPAIR                  parallel, repair_lanes lanes
//   0xD  MBIST_STATUS                  parallel, status bit l on lane l
//
// Bit b of the repair register leaves in shift cycle b / W on lane b mod W, so collected
// bit b is register bit b. The repair register is loaded from the analysis as DONE rises
// and by every capture.
class sgi_bist_wrapper extends sgi_wrapper_model;
  localparam int WIR_BITS = 4;

  sgi_bist_engine        engine;
  bit             [31:0] op_control         = 'h9;
  bit             [31:0] op_status          = 'hA;
  bit             [31:0] op_repair          = 'hB;
  bit             [31:0] op_repair_wide     = 'hC;
  bit             [31:0] op_status_wide     = 'hD;
  int                    repair_lanes;
  bit             [ 7:0] control;
  bit             [ 7:0] control_shift;
  bit             [31:0] status_shift;
  bit                    repair_shift  [$];
  longint                clocks;
  int                    status_reads;
  int                    busy_captures;

  function new(string name, sgi_bist_engine engine, int repair_lanes);
    super.new(name, small_core(), WIR_BITS, 6);
    this.engine = engine;
    this.repair_lanes = repair_lanes;
    op_bypass = 0;
    op_extest = 1;
    op_intest_serial = 2;
    op_intest_parallel = 3;
    if (engine.repair_length() % repair_lanes != 0) begin
      sgi_report::fail(name, $sformatf(
                       "repair register of %0d bits is not a whole number of %0d-lane cycles",
                       engine.repair_length(),
                       repair_lanes
                       ));
    end
    wrapper_reset();
  endfunction

  // Two short scan chains beside the engine
  static function sgi_core_base small_core();
    sgi_core_behav core = new(5);
    int            lengths       [$] = '{8, 8};
    core.set_lengths(lengths);
    return core;
  endfunction

  virtual function sgi_wrapper_model clone();
    sgi_bist_wrapper other = new(name, engine.clone(), repair_lanes);
    other.core = core.clone();
    copy_state(other);
    other.op_control = op_control;
    other.op_status = op_status;
    other.op_repair = op_repair;
    other.op_repair_wide = op_repair_wide;
    other.op_status_wide = op_status_wide;
    other.control = control;
    other.control_shift = control_shift;
    other.status_shift = status_shift;
    other.repair_shift = repair_shift;
    other.clocks = clocks;
    other.status_reads = status_reads;
    other.busy_captures = busy_captures;
    return other;
  endfunction

  function bit engine_register();
    return wir inside {op_control, op_status, op_repair, op_repair_wide, op_status_wide};
  endfunction

  function bit clock_on();
    return wir inside {op_control, op_status, op_status_wide};
  endfunction

  virtual function void clock_cycles(int cycles);
    bit was_done = engine.done;
    clocks += cycles;
    if (clock_on()) engine.advance(cycles);
    if (engine.done && !was_done) repair_shift = engine.repair;
  endfunction

  virtual function void refresh(bit select_wir);
    if (select_wir || !engine_register()) begin
      super.refresh(select_wir);
      return;
    end
    wpo = 0;
    wso = 0;
    case (wir)
      op_control: wso = control_shift[0];
      op_status: wso = status_shift[0];
      op_repair: wso = repair_shift.size() > 0 ? repair_shift[0] : 1'b0;
      op_status_wide: wpo = status_shift;
      default: begin
        for (int l = 0; l < repair_lanes && l < repair_shift.size(); l++) wpo[l] = repair_shift[l];
      end
    endcase
  endfunction

  virtual function void fall(bit updatewr, bit select_wir);
    if (updatewr && !select_wir && wir == op_control) begin
      control = control_shift;
      if (control[0]) engine.start(tb_march_e'(control[2:1]));
    end
    super.fall(updatewr, select_wir);
  endfunction

  virtual function void rise(bit shiftwr, bit capturewr, bit select_wir, bit wsi, bit [31:0] wpi,
                             bit [3:0] dcmp = 0);
    if (select_wir || !engine_register()) begin
      super.rise(shiftwr, capturewr, select_wir, wsi, wpi, dcmp);
      return;
    end
    if (shiftwr) begin
      shifts++;
      case (wir)
        op_control: control_shift = {wsi, control_shift[7:1]};
        op_status: status_shift = {wsi, status_shift[31:1]};
        op_status_wide: status_shift = wpi;
        op_repair: begin
          if (repair_shift.size() > 0) void'(repair_shift.pop_front());
          repair_shift.push_back(wsi);
        end
        default: begin
          for (int l = 0; l < repair_lanes; l++) begin
            if (repair_shift.size() > 0) void'(repair_shift.pop_front());
          end
          for (int l = 0; l < repair_lanes; l++) repair_shift.push_back(wpi[l]);
        end
      endcase
    end else if (capturewr) begin
      captures++;
      case (wir)
        op_control: control_shift = control;
        op_status, op_status_wide: begin
          status_shift = engine.status();
          status_reads++;
          if (engine.running) busy_captures++;
        end
        default: repair_shift = engine.repair;
      endcase
      capture_clock(dcmp);
    end
  endfunction
endclass
