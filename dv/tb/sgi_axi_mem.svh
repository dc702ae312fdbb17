// AXI4 memory model with random latency, reordering and error injection

class sgi_rd_burst;
  int            id;
  bit     [39:0] addr;
  int            len;
  int            beat;
  longint        accept_cycle;
  longint        ready_cycle;
  int            index;
endclass

class sgi_wr_burst;
  bit     [39:0] addr;
  int            len;
  int            beats;
  longint        accept_cycle;
  int            index;
  bit     [ 1:0] resp;
  longint        b_cycle;
endclass

// Lines from first to last (line addresses, byte address / 16), answered after latency cycles
class sgi_late_range;
  bit     [35:0] first;
  bit     [35:0] last;
  int            latency;
  int            bursts;

  function new(bit [35:0] first, bit [35:0] last, int latency);
    this.first   = first;
    this.last    = last;
    this.latency = latency;
  endfunction
endclass

// One read beat as accepted by the block
typedef struct {
  longint    cycle;
  bit [35:0] line;
  int        id;
  int        burst;
} tb_rbeat_t;

// One AR: accepted in cycle, first valid on the bus in issue, RLAST taken in last_beat (-1
// until then)
typedef struct {
  longint    cycle;
  bit [39:0] addr;
  int        len;
  int        id;
  longint    issue;
  longint    last_beat;
} tb_ar_t;

class sgi_axi_mem;
  string                     name                             = "axi_mem";
  virtual sgi_axi_if         vif;
  bit                [127:0] mem[bit                 [35:0]];

  // Read timing
  int                        lat_min                          = 100;
  int                        lat_max                          = 300;
  int                        arready_pct                      = 80;
  int                        rgap_pct                         = 5;
  int                        interleave_pct                   = 40;
  // Answer only the oldest outstanding burst, so that reads return in the order accepted
  bit                        in_order;
  // No R beat on the bus from rd_stall_first to rd_stall_last
  longint                    rd_stall_first                   = -1;
  longint                    rd_stall_last                    = -1;
  // No R beat of one of these lines before the cycle given for it; the beats in front of it
  // in its burst go out as usual
  longint                    rd_hold_line[bit         [35:0]];
  // Latency of the read bursts that touch a line range, in place of the random one
  sgi_late_range             late_ranges        [$];
  // Write timing
  int                        awready_pct                      = 80;
  int                        wready_pct                       = 80;
  int                        bdelay_min                       = 2;
  int                        bdelay_max                       = 20;

  // Error injection: read line address, read burst number, write burst number
  bit                [  1:0] rd_err_line[bit         [35:0]];
  bit                [  1:0] rd_err_burst[int];
  bit                [  1:0] wr_err_burst[int];

  // Log ring that write bursts must stay inside
  bit                [ 39:0] ring_base;
  longint                    ring_bytes;

  sgi_rd_burst               rd_pending         [$];
  sgi_rd_burst               rd_current;
  bit                        rd_current_valid;
  int                        ar_count;
  tb_ar_t                    ar_log             [$];
  tb_rbeat_t                 r_log              [$];
  int                        rd_beats;

  sgi_wr_burst               aw_queue           [$];
  sgi_wr_burst               b_queue            [$];
  bit                [127:0] w_early            [$];
  bit                        w_early_last       [$];
  int                        aw_count;
  int                        wr_records;
  bit                [ 39:0] wr_addr_log        [$];
  sgi_wr_burst               b_current;

  // Previous cycle, for stability checks
  bit                        prev_ar_wait;
  bit                [ 60:0] prev_ar;
  longint                    ar_issue;
  bit                        prev_aw_wait;
  bit                [ 60:0] prev_aw;
  bit                        prev_w_wait;
  bit                [144:0] prev_w;
  longint                    outstanding_rd_max;
  // RREADY and BREADY are free in the first cycle out of reset
  longint                    first_cycle_out;

  function new(virtual sgi_axi_if vif);
    this.vif = vif;
  endfunction

  function void write_line(bit [39:0] addr, bit [127:0] data);
    mem[addr[39:4]] = data;
  endfunction

  function bit [127:0] read_line(bit [39:0] addr);
    if (mem.exists(addr[39:4])) return mem[addr[39:4]];
    return {4{32'hDEAD_BEEF}};
  endfunction

  // Place 32-bit words from a byte address, 4-byte aligned
  function void write_words(bit [39:0] addr, bit [31:0] words[$]);
    foreach (words[i]) begin
      bit [ 39:0] a = addr + 40'(4 * i);
      bit [127:0] line = read_line({a[39:4], 4'h0});
      line[32*a[3:2]+:32] = words[i];
      write_line({a[39:4], 4'h0}, line);
    end
  endfunction

  function void reset_state();
    rd_pending.delete();
    rd_current_valid = 0;
    aw_queue.delete();
    b_queue.delete();
    w_early.delete();
    w_early_last.delete();
    b_current = null;
    prev_ar_wait = 0;
    prev_aw_wait = 0;
    prev_w_wait = 0;
    vif.arready <= 0;
    vif.rvalid <= 0;
    vif.rid <= 0;
    vif.rdata <= 0;
    vif.rresp <= 0;
    vif.rlast <= 0;
    vif.awready <= 0;
    vif.wready <= 0;
    vif.bvalid <= 0;
    vif.bid <= 0;
    vif.bresp <= 0;
  endfunction

  // Called once per cycle with the values of cycle n; drives cycle n+1
  function void tick(longint n, bit in_reset, bit first_edge = 0);
    if (in_reset) begin
      if (!first_edge) check_reset_outputs();
      reset_state();
      first_cycle_out = n + 1;
      return;
    end
    read_address(n);
    read_data(n);
    write_address(n);
    write_data(n);
    write_response(n);
    vif.arready <= chance(arready_pct);
    vif.awready <= chance(awready_pct);
    vif.wready  <= chance(wready_pct);
  endfunction

  local function void check_reset_outputs();
    if (vif.arvalid !== 1'b0 || vif.rready !== 1'b0 || vif.awvalid !== 1'b0 ||
        vif.wvalid !== 1'b0 || vif.bready !== 1'b0) begin
      sgi_report::fail(name, "AXI valid or ready output not low in reset");
    end
  endfunction

  local function void read_address(longint n);
    bit [60:0] fields = {vif.araddr, vif.arid, vif.arlen, vif.arsize, vif.arburst, vif.arcache};
    if (prev_ar_wait) begin
      if (vif.arvalid !== 1'b1) sgi_report::fail(name, "ARVALID dropped before ARREADY");
      else if (fields !== prev_ar) sgi_report::fail(name, "AR fields changed before ARREADY");
    end else if (vif.arvalid === 1'b1) ar_issue = n;
    prev_ar_wait = vif.arvalid === 1'b1 && vif.arready !== 1'b1;
    prev_ar = fields;
    if (vif.arvalid === 1'bx) sgi_report::fail(name, "ARVALID unknown");
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      sgi_rd_burst burst = new();
      bit [39:0] last_byte;
      burst.id = int'(vif.arid);
      burst.addr = vif.araddr;
      burst.len = int'(vif.arlen);
      burst.accept_cycle = n;
      burst.ready_cycle = n + urand(lat_min, lat_max);
      burst.index = ar_count++;
      late_latency(burst, n);
      last_byte = vif.araddr + 40'(16 * (burst.len + 1) - 1);
      sgi_report::check(vif.araddr[3:0] == 0, name, $sformatf(
                        "ARADDR %h not 16-byte aligned", vif.araddr));
      sgi_report::check(vif.arlen <= 15, name, $sformatf("ARLEN %0d above 15", vif.arlen));
      sgi_report::check(vif.arsize == 3'd4, name, $sformatf("ARSIZE %0d, expected 4", vif.arsize));
      sgi_report::check(vif.arburst == 2'd1, name, "ARBURST not INCR");
      sgi_report::check(vif.arcache == 4'b0011, name, "ARCACHE not 4'b0011");
      sgi_report::check(vif.arprot == 3'b000, name, "ARPROT not 0");
      sgi_report::check(vif.araddr[39:12] == last_byte[39:12], name, $sformatf(
                        "read burst %h len %0d crosses 4 KB", vif.araddr, burst.len));
      foreach (rd_pending[i]) begin
        if (rd_pending[i].id == burst.id) begin
          // Same ID twice is legal AXI but keeps order; note it only
          break;
        end
      end
      rd_pending.push_back(burst);
      ar_log.push_back('{n, burst.addr, burst.len, burst.id, ar_issue, -1});
      if (rd_pending.size() > outstanding_rd_max) outstanding_rd_max = rd_pending.size();
    end
  endfunction

  local function bit held(sgi_rd_burst burst, longint cycle);
    bit [39:0] addr = burst.addr + 40'(16 * burst.beat);
    return rd_hold_line.exists(addr[39:4]) && rd_hold_line[addr[39:4]] > cycle;
  endfunction

  // A burst that touches a late range takes the longest latency of those ranges
  local function void late_latency(sgi_rd_burst burst, longint n);
    bit [35:0] first = burst.addr[39:4];
    bit [35:0] last = first + 36'(burst.len);
    int        latency = -1;
    foreach (late_ranges[i]) begin
      if (first <= late_ranges[i].last && last >= late_ranges[i].first) begin
        late_ranges[i].bursts++;
        if (late_ranges[i].latency > latency) latency = late_ranges[i].latency;
      end
    end
    if (latency >= 0) burst.ready_cycle = n + latency;
  endfunction

  function sgi_late_range add_late_range(bit [35:0] first, bit [35:0] last, int latency);
    sgi_late_range range = new(first, last, latency);
    late_ranges.push_back(range);
    return range;
  endfunction

  local function void read_data(longint n);
    if (vif.rready !== 1'b1 && n > first_cycle_out) begin
      sgi_report::fail(
          name, $sformatf(
          "RREADY low out of reset (cycle %0d, first cycle out of reset %0d)", n, first_cycle_out));
    end
    if (rd_current_valid) begin
      if (vif.rready === 1'b1) begin
        sgi_rd_burst burst = rd_current;
        bit [39:0] addr = burst.addr + 40'(16 * burst.beat);
        r_log.push_back('{n, addr[39:4], burst.id, burst.index});
        rd_beats++;
        burst.beat++;
        rd_current_valid = 0;
        if (burst.beat > burst.len) begin
          ar_log[burst.index].last_beat = n;
          foreach (rd_pending[i]) begin
            if (rd_pending[i] == burst) begin
              rd_pending.delete(i);
              break;
            end
          end
        end
      end else begin
        // Hold the beat until it is taken
        return;
      end
    end

    // Pick the next beat: stay on the burst or switch among ready IDs
    begin
      sgi_rd_burst candidates[$];
      sgi_rd_burst pick;
      foreach (rd_pending[i]) begin
        bit older_same_id = 0;
        if (in_order && i > 0) break;
        for (int j = 0; j < i; j++) if (rd_pending[j].id == rd_pending[i].id) older_same_id = 1;
        if (!older_same_id && rd_pending[i].ready_cycle <= n + 1 && !held(rd_pending[i], n + 1))
          candidates.push_back(rd_pending[i]);
      end
      if (candidates.size() == 0 || (n + 1 >= rd_stall_first && n + 1 <= rd_stall_last) ||
          chance(rgap_pct)) begin
        vif.rvalid <= 0;
        vif.rlast  <= 0;
        return;
      end
      pick = candidates[urand(0, candidates.size()-1)];
      if (rd_current != null && rd_current.beat > 0 && rd_current.beat <= rd_current.len && !chance(
              interleave_pct
          )) begin
        foreach (candidates[i]) if (candidates[i] == rd_current) pick = rd_current;
      end
      rd_current = pick;
      rd_current_valid = 1;
      begin
        bit [39:0] addr = pick.addr + 40'(16 * pick.beat);
        bit [ 1:0] resp = 0;
        if (rd_err_line.exists(addr[39:4])) resp = rd_err_line[addr[39:4]];
        if (rd_err_burst.exists(pick.index)) resp = rd_err_burst[pick.index];
        vif.rvalid <= 1;
        vif.rid <= 4'(pick.id);
        vif.rdata <= read_line(addr);
        vif.rresp <= resp;
        vif.rlast <= pick.beat == pick.len;
      end
    end
  endfunction

  local function void write_address(longint n);
    bit [60:0] fields = {vif.awaddr, vif.awid, vif.awlen, vif.awsize, vif.awburst, vif.awcache};
    if (prev_aw_wait) begin
      if (vif.awvalid !== 1'b1) sgi_report::fail(name, "AWVALID dropped before AWREADY");
      else if (fields !== prev_aw) sgi_report::fail(name, "AW fields changed before AWREADY");
    end
    prev_aw_wait = vif.awvalid === 1'b1 && vif.awready !== 1'b1;
    prev_aw = fields;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      sgi_wr_burst burst = new();
      bit [39:0] last_byte = vif.awaddr + 40'(16 * (int'(vif.awlen) + 1) - 1);
      burst.addr = vif.awaddr;
      burst.len = int'(vif.awlen);
      burst.accept_cycle = n;
      burst.index = aw_count++;
      burst.resp = wr_err_burst.exists(burst.index) ? wr_err_burst[burst.index] : 2'b00;
      sgi_report::check(vif.awaddr[3:0] == 0, name, "AWADDR not 16-byte aligned");
      sgi_report::check(vif.awlen <= 15, name, $sformatf("AWLEN %0d above 15", vif.awlen));
      sgi_report::check(vif.awsize == 3'd4, name, "AWSIZE not 4");
      sgi_report::check(vif.awburst == 2'd1, name, "AWBURST not INCR");
      sgi_report::check(vif.awid == 0, name, "AWID not 0");
      sgi_report::check(vif.awcache == 4'b0011, name, "AWCACHE not 4'b0011");
      sgi_report::check(vif.awprot == 3'b000, name, "AWPROT not 0");
      sgi_report::check(vif.awaddr[39:12] == last_byte[39:12], name, $sformatf(
                        "write burst %h len %0d crosses 4 KB", vif.awaddr, burst.len));
      if (ring_bytes > 0) begin
        sgi_report::check(vif.awaddr >= ring_base && last_byte < ring_base + 40'(ring_bytes), name,
                          $sformatf(
                          "write burst %h len %0d leaves the log ring %h+%0d",
                          vif.awaddr,
                          burst.len,
                          ring_base,
                          ring_bytes
                          ));
      end
      aw_queue.push_back(burst);
      // Data that came before its address
      while (w_early.size() > 0 && aw_queue.size() > 0) begin
        take_beat(w_early.pop_front(), w_early_last.pop_front(), n);
      end
    end
  endfunction

  local function void take_beat(bit [127:0] data, bit last, longint n);
    sgi_wr_burst burst = aw_queue[0];
    bit [39:0] addr = burst.addr + 40'(16 * burst.beats);
    write_line(addr, data);
    wr_addr_log.push_back(addr);
    wr_records++;
    sgi_report::check(last == (burst.beats == burst.len), name, $sformatf(
                      "WLAST %0b on beat %0d of a %0d-beat burst", last, burst.beats, burst.len + 1
                      ));
    burst.beats++;
    if (burst.beats > burst.len) begin
      void'(aw_queue.pop_front());
      burst.b_cycle = n + urand(bdelay_min, bdelay_max);
      b_queue.push_back(burst);
    end
  endfunction

  local function void write_data(longint n);
    bit [144:0] fields = {vif.wdata, vif.wstrb, vif.wlast};
    if (prev_w_wait) begin
      if (vif.wvalid !== 1'b1) sgi_report::fail(name, "WVALID dropped before WREADY");
      else if (fields !== prev_w) sgi_report::fail(name, "W fields changed before WREADY");
    end
    prev_w_wait = vif.wvalid === 1'b1 && vif.wready !== 1'b1;
    prev_w = fields;
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      sgi_report::check(vif.wstrb == 16'hFFFF, name, "WSTRB not all ones");
      if (aw_queue.size() > 0) take_beat(vif.wdata, vif.wlast, n);
      else begin
        w_early.push_back(vif.wdata);
        w_early_last.push_back(vif.wlast);
      end
    end
  endfunction

  local function void write_response(longint n);
    if (vif.bready !== 1'b1 && n > first_cycle_out) begin
      sgi_report::fail(
          name, $sformatf(
          "BREADY low out of reset (cycle %0d, first cycle out of reset %0d)", n, first_cycle_out));
    end
    if (b_current != null && vif.bready === 1'b1) b_current = null;
    if (b_current == null && b_queue.size() > 0 && b_queue[0].b_cycle <= n + 1) begin
      b_current = b_queue.pop_front();
    end
    vif.bvalid <= b_current != null;
    vif.bid <= 0;
    vif.bresp <= b_current != null ? b_current.resp : 2'b00;
  endfunction

  function int outstanding_reads();
    return rd_pending.size();
  endfunction

  function int outstanding_writes();
    return aw_queue.size() + b_queue.size() + (b_current != null ? 1 : 0);
  endfunction
endclass
