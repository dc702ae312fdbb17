// Wrapper pins, OCC and PRM models of one channel

// One four-phase acknowledge source with protocol checks
class sgi_hs_model;
  string  name;
  int     rise_min         = 1;
  int     rise_max         = 8;
  int     fall_min         = 1;
  int     fall_max         = 8;
  // Never raise the acknowledge
  bit     never;
  // Keep the acknowledge high after the request falls
  bit     hold_high;
  // Drop the acknowledge at this cycle while the request is high
  longint drop_at          = -1;
  // Acknowledge delays of the next requests, in order, ahead of rise_min and rise_max
  int     rise_plan        [$];
  bit     ack;
  int     countdown        = -1;
  // Request and acknowledge of the previous cycle
  bit     prev_req;
  bit     prev_ack;
  // The acknowledge was seen high since the request rose
  bit     seen_high;
  int     raises;
  int     drops;
  longint last_rise_cycle;
  longint last_ack_cycle;

  function new(string name);
    this.name = name;
  endfunction

  // Rules one and three; returns 1 when the request fell this cycle
  function bit check_rules(bit req, longint n);
    bit fell = 0;
    if (req && !prev_req) begin
      if (prev_ack)
        sgi_report::fail(name, "request raised after a cycle with the acknowledge high");
      seen_high = 0;
      raises++;
      last_rise_cycle = n;
    end
    if (!req && prev_req) begin
      if (!seen_high)
        sgi_report::fail(name, "request dropped before its acknowledge was seen high");
      fell = 1;
      drops++;
    end
    return fell;
  endfunction

  // Values of cycle n; drives the acknowledge of cycle n+1
  function bit tick(bit req, longint n);
    bit current = ack;
    bit fell = check_rules(req, n);
    if (req && current) seen_high = 1;
    if (drop_at >= 0 && n >= drop_at && req && ack) begin
      ack = 0;
      drop_at = -1;
      never = 1;
      countdown = -1;
    end else if (req && !ack && !never) begin
      if (countdown < 0) begin
        countdown = (rise_plan.size() > 0 ? rise_plan.pop_front() : urand(rise_min, rise_max)) - 1;
      end
      if (countdown <= 0) begin
        if (may_raise(n)) begin
          ack = 1;
          last_ack_cycle = n + 1;
          countdown = -1;
        end else countdown = 0;
      end else countdown--;
    end else if (!req && ack && !hold_high) begin
      if (countdown < 0) countdown = urand(fall_min, fall_max) - 1;
      if (countdown <= 0) begin
        ack = 0;
        countdown = -1;
      end else countdown--;
    end else countdown = -1;
    prev_req = req;
    prev_ack = current;
    return fell;
  endfunction

  // Whether the acknowledge may rise for cycle n+1 once its delay has run out
  virtual function bit may_raise(longint n);
    return 1;
  endfunction

  // Block reset: the partner keeps its acknowledge as it was
  virtual function void block_reset();
    prev_req  = 0;
    seen_high = 0;
  endfunction
endclass

// Clock controller: the acknowledge of sgi_hs_model and the at-speed pulses into the core.
// It drives occ_ack_i and nothing else on the pins. The pulses and the core's at-speed shift
// enable act on the core chains only, never on a wrapper input that the block drives.
class sgi_occ_model extends sgi_hs_model;
  // The model counts the spacing code in 1/64 of a clk_i cycle: pulses are spacing + 1 ticks apart
  localparam int TICKS_PER_CYCLE = 64;

  // Train of the open handshake, latched as the request rises
  bit               train_open;
  int               train_pulses;
  bit       [  7:0] train_spacing;
  bit               train_los;
  longint           train_rise;
  longint           next_tick;
  int               given;
  longint           pulse_ticks    [$];
  // At-speed shift enable of the core, high only for the launch pulse of an LOS capture
  bit               shift_enable;
  int               trains;
  int               trains_complete;
  int               trains_abandoned;
  int               pulses_given;

  function new(string name);
    super.new(name);
    rise_min = 2;
    rise_max = 6;
    fall_min = 1;
    fall_max = 3;
  endfunction

  // The acknowledge comes only after the last pulse of the train
  virtual function bit may_raise(longint n);
    return !train_open || given == train_pulses;
  endfunction

  virtual function void block_reset();
    super.block_reset();
    if (train_open) trains_abandoned++;
    train_open = 0;
    shift_enable = 0;
  endfunction

  // Values of cycle n: start a train on a rising request, give the pulses due in cycle n,
  // then drive the acknowledge of cycle n+1. Returns 1 when the acknowledge rose.
  function bit cycle(longint n, virtual sgi_wrap_if vif, sgi_wrapper_model wrapper, bit relaxed);
    bit req = vif.occ_req === 1'b1;
    bit was_ack = ack;
    if (req && !prev_req) begin
      train_open = 1;
      train_pulses = int'(vif.occ_pulses) + 1;
      train_spacing = vif.occ_spacing;
      train_los = vif.occ_los === 1'b1;
      train_rise = n;
      next_tick = (n + 1) * TICKS_PER_CYCLE;
      given = 0;
      pulse_ticks.delete();
      trains++;
    end

    // Give the pulses due in this cycle, and stop the train if the request was withdrawn
    while (train_open && given < train_pulses && next_tick < (n + 1) * TICKS_PER_CYCLE) begin
      if (!req) begin
        train_open = 0;
        trains_abandoned++;
        break;
      end
      shift_enable = train_los && given == 0;
      if (!relaxed) check_window(n, vif);
      wrapper.atspeed(1, shift_enable, vif.wsi === 1'b1, vif.wpi, vif.selectwir === 1'b1, vif.dcmp);
      shift_enable = 0;
      pulse_ticks.push_back(next_tick);
      given++;
      pulses_given++;
      next_tick += longint'(train_spacing) + 1;
    end

    void'(tick(req, n));
    if (ack && !was_ack) begin
      check_train(n);
      train_open = 0;
      trains_complete++;
      return 1;
    end
    return 0;
  endfunction

  // A pulse lands inside the at-speed window: WRCK parked low, the wrapper out of reset, and
  // ShiftWR (LOS) or CaptureWR (LOC) held high by the block
  local function void check_window(longint n, virtual sgi_wrap_if vif);
    bit held = train_los ? (vif.shiftwr === 1'b1 && vif.capturewr === 1'b0) :
        (vif.capturewr === 1'b1 && vif.shiftwr === 1'b0);
    assert (vif.wrck === 1'b0 && vif.wrstn === 1'b1 && held && vif.updatewr === 1'b0)
    else
      sgi_report::fail(name, $sformatf(
                       "pulse %0d in cycle %0d outside an at-speed window (wrck %b wrstn %b shift %b capt %b upd %b, LOS %0b)",
                       given,
                       n,
                       vif.wrck,
                       vif.wrstn,
                       vif.shiftwr,
                       vif.capturewr,
                       vif.updatewr,
                       train_los
                       ));
  endfunction

  // A closed train: the programmed count, the programmed spacing, between the request and
  // the cycle of the acknowledge, and the shift enable on the launch pulse only
  local function void check_train(longint n);
    assert (train_open && pulse_ticks.size() == train_pulses)
    else
      sgi_report::fail(name, $sformatf(
                       "acknowledge in cycle %0d after %0d pulses, request asked for %0d",
                       n + 1,
                       pulse_ticks.size(),
                       train_pulses
                       ));
    foreach (pulse_ticks[k]) begin
      assert (pulse_ticks[k] >= (train_rise + 1) * TICKS_PER_CYCLE &&
              pulse_ticks[k] < (n + 1) * TICKS_PER_CYCLE)
      else
        sgi_report::fail(name, $sformatf(
                         "pulse %0d at tick %0d outside the handshake, request cycle %0d, acknowledge cycle %0d",
                         k,
                         pulse_ticks[k],
                         train_rise,
                         n + 1
                         ));
      if (k > 0) begin
        assert (pulse_ticks[k] - pulse_ticks[k-1] == longint'(train_spacing) + 1)
        else
          sgi_report::fail(name, $sformatf(
                           "pulses %0d and %0d %0d ticks apart, spacing code %0d",
                           k - 1,
                           k,
                           pulse_ticks[k] - pulse_ticks[k-1],
                           train_spacing
                           ));
      end
    end
  endfunction
endclass

class sgi_chan_agent;
  int                        channel;
  string                     name;
  virtual sgi_wrap_if        vif;
  sgi_wrapper_model          wrapper;
  sgi_hs_model               quiesce;
  sgi_hs_model               isolate;
  sgi_occ_model              occ;

  // Previous pin values, negedge side
  bit                        p_wrck;
  bit                        p_sel;
  bit                        p_shift;
  bit                        p_capt;
  bit                        p_upd;
  bit                        p_wsi;
  bit                 [31:0] p_wpi;
  bit                 [ 3:0] p_dcmp;
  bit                        p_wrstn;
  int                        falls_in_update;
  // Protocol checks are off after an abort until the next job
  bit                        relaxed;
  // PRM of a core in mission mode: 0 follows the requests, 1 toggles both acknowledges on its
  // own, 2 holds both high. Only for jobs that never ask the PRM.
  int                        mission_acks;
  // Wrapper outputs of a core in mission mode, which move on their own. Only for self-test jobs.
  bit                        mission_outputs;
  int                        mission_output_cycles;
  // PRM state, posedge side
  bit                        isolate_seen_low_after_drop;
  bit                        p_qreq;
  bit                        p_ireq;
  bit                        p_iack;
  bit                        p_qack;
  // OCC request fields while it is high
  bit                 [10:0] occ_fields;
  bit                        p_occ_req;
  bit                        p_occ_ack;
  int                        occ_pulses_applied;
  int                        protocol_errors;

  function new(int channel, virtual sgi_wrap_if vif, sgi_wrapper_model wrapper);
    this.channel = channel;
    this.vif = vif;
    this.wrapper = wrapper;
    name = $sformatf("ch%0d", channel);
    quiesce = new($sformatf("ch%0d.prm_quiesce", channel));
    isolate = new($sformatf("ch%0d.prm_isolate", channel));
    occ = new($sformatf("ch%0d.occ", channel));
    vif.wso = 0;
    vif.wpo = 0;
    vif.occ_ack = 0;
    vif.quiesce_ack = 0;
    vif.isolate_ack = 0;
  endfunction

  local function void perr(string text);
    if (relaxed) return;
    protocol_errors++;
    sgi_report::fail({name, ".wrapper"}, text);
  endfunction

  // Mid-cycle: pins of the cycle in progress
  function void tick_negedge();
    bit        wrck = vif.wrck === 1'b1;
    bit        sel = vif.selectwir === 1'b1;
    bit        shift = vif.shiftwr === 1'b1;
    bit        capt = vif.capturewr === 1'b1;
    bit        upd = vif.updatewr === 1'b1;
    bit        wsi = vif.wsi === 1'b1;
    bit [31:0] wpi = vif.wpi;
    bit        wrstn = vif.wrstn === 1'b1;
    bit [ 3:0] dcmp = vif.dcmp;
    check_dcmp(wrstn, wrck, upd, dcmp);
    if (vif.wrstn !== 1'b1) falls_in_update = 0;
    else begin
      // Data and control change only while WRCK is low
      if (wrck && (sel != p_sel || shift != p_shift || capt != p_capt || wsi != p_wsi ||
                   wpi != p_wpi)) begin
        perr("ShiftWR, CaptureWR, SelectWIR, WSI or WPI changed while WRCK is high");
      end
      if (upd != p_upd && !(wrck && !p_wrck)) perr("UpdateWR changed outside a rising WRCK cycle");
      if (upd && p_upd && sel != p_sel) perr("SelectWIR changed while UpdateWR is high");
      if (!wrck && p_wrck && p_upd) falls_in_update++;
      if (!upd && p_upd) begin
        if (falls_in_update != 1) begin
          perr($sformatf("UpdateWR was high across %0d falling WRCK edges", falls_in_update));
        end
        falls_in_update = 0;
      end
      if (wrck && !p_wrck && shift && capt)
        perr("ShiftWR and CaptureWR both high at a rising WRCK");
    end
    wrapper.pin_cycle(vif.wrstn === 1'b1, wrck, sel, shift, capt, upd, wsi, wpi, vif.dcmp);
    vif.wso = wrapper.wso;
    vif.wpo = wrapper.wpo;
    if (mission_outputs) begin
      vif.wso = 1'($urandom());
      vif.wpo = $urandom();
      mission_output_cycles++;
    end
    p_wrck  = wrck;
    p_sel   = sel;
    p_shift = shift;
    p_capt  = capt;
    p_upd   = upd;
    p_wsi   = wsi;
    p_wpi   = wpi;
    p_dcmp  = dcmp;
    p_wrstn = wrstn;
  endfunction

  // Decompressor control: changes only with WRCK and UpdateWR low, falls to zero at the latest
  // as the wrapper enters reset, and holds while it is in reset
  local function void check_dcmp(bit wrstn, bit wrck, bit upd, bit [3:0] dcmp);
    if (dcmp == p_dcmp) return;
    if (wrstn) begin
      if (wrck || upd) begin
        perr($sformatf("dcmp_o changed from %h to %h with WRCK %b and UpdateWR %b", p_dcmp, dcmp,
                       wrck, upd));
      end
    end else if (p_wrstn) begin
      if (dcmp != 0) begin
        sgi_report::fail({name, ".wrapper"}, $sformatf(
                         "dcmp_o %h, not zero, as WRSTN falls", dcmp));
      end
    end else begin
      sgi_report::fail({name, ".wrapper"}, $sformatf(
                       "dcmp_o changed from %h to %h while WRSTN is low", p_dcmp, dcmp));
    end
  endfunction

  // Edge: values of cycle n; drives the acknowledges of cycle n+1
  function void tick_posedge(longint n, bit in_reset, bit first_edge = 0);
    bit qreq = vif.quiesce_req === 1'b1;
    bit ireq = vif.isolate_req === 1'b1;
    bit oreq = vif.occ_req === 1'b1;
    bit q_fell;
    bit i_fell;
    if (in_reset) begin
      if (!first_edge && {vif.quiesce_req, vif.isolate_req, vif.occ_req, vif.wrstn, vif.wrck,
                          vif.selectwir, vif.shiftwr, vif.capturewr, vif.updatewr, vif.wsi,
                          vif.wpi, vif.dcmp} !== '0) begin
        sgi_report::fail(name, "wrapper, OCC or PRM output not low in reset");
      end
      quiesce.block_reset();
      isolate.block_reset();
      occ.block_reset();
      p_qreq = 0;
      p_ireq = 0;
      p_occ_req = 0;
      p_iack = isolate.ack;
      p_qack = quiesce.ack;
      p_occ_ack = occ.ack;
      return;
    end

    // PRM order: isolate only after quiesce, quiesce dropped last
    if (ireq && !p_ireq && !(qreq && quiesce.seen_high)) begin
      sgi_report::fail(name, "isolate request raised before the quiesce acknowledge was seen");
    end
    if (!qreq && p_qreq && (p_ireq || (isolate.raises > 0 && !isolate_seen_low_after_drop))) begin
      sgi_report::fail(name, "quiesce request dropped before the isolate handshake finished");
    end
    if (ireq) isolate_seen_low_after_drop = 0;
    else if (!isolate.ack) isolate_seen_low_after_drop = 1;
    if (!qreq && ireq) sgi_report::fail(name, "isolate request high without the quiesce request");

    // OCC: dropped exactly in the cycle after the acknowledge is seen high
    if (p_occ_req && p_occ_ack && oreq)
      sgi_report::fail(name, "OCC request held after its acknowledge");
    if (!oreq && p_occ_req && !p_occ_ack)
      sgi_report::fail(name, "OCC request dropped without its acknowledge");
    if (oreq && p_occ_req && {vif.occ_pulses, vif.occ_spacing, vif.occ_los} != occ_fields) begin
      sgi_report::fail(name, "OCC pulses, spacing or LOS changed while the request is high");
    end
    occ_fields = {vif.occ_pulses, vif.occ_spacing, vif.occ_los};

    q_fell = quiesce.tick(qreq, n);
    i_fell = isolate.tick(ireq, n);
    if (occ.cycle(n, vif, wrapper, relaxed)) occ_pulses_applied++;
    // Drive the mission-mode acknowledges when a test asks for them
    if (mission_acks == 0) begin
      vif.quiesce_ack <= quiesce.ack;
      vif.isolate_ack <= isolate.ack;
    end else if (mission_acks == 1) begin
      vif.quiesce_ack <= ((n / 3) % 2) == 1;
      vif.isolate_ack <= ((n / 5) % 2) == 0;
    end else begin
      vif.quiesce_ack <= 1'b1;
      vif.isolate_ack <= 1'b1;
    end
    vif.occ_ack <= occ.ack;
    p_qreq = qreq;
    p_ireq = ireq;
    p_occ_req = oreq;
    p_iack = vif.isolate_ack === 1'b1;
    p_qack = vif.quiesce_ack === 1'b1;
    p_occ_ack = vif.occ_ack === 1'b1;
  endfunction
endclass
