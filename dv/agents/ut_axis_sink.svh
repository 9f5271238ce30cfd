// ut_axis_sink: AXI4-Stream sink BFM (drives TREADY) with the stream rule checks.
// TREADY modes (ut_ready_mode_e): always high; high in pct percent of cycles; held low for
// N cycles (or until release()); low for N cycles before beat K. Checks: TKEEP all ones
// except on a TLAST beat, where it is lanes 0..n-1 with n >= 1; TID constant inside a
// packet; a beat offered and not taken stays offered with the same content. With
// null_close_en, a TKEEP-zero beat is legal only with TLAST, as the close of the open
// packet of a channel the software layer drains or aborts (ut_drain_flags); it is counted
// per channel. Accepted beats go to the observers; counters for coverage and measurements.
class ut_axis_sink;
  string name;
  virtual ut_axis_if vif;
  ut_axis_observer observers[$];
  bit violation_fatal = 1'b1;
  bit null_close_en;  // TKEEP-zero TLAST beats may close a draining channel's packet
  int violations;
  string last_violation;
  // counters
  int beats;
  int pkts;
  int ready_low_cycles;
  int wait_cycles;  // TVALID high, TREADY low
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  bit seen_beat;
  int last_wait;  // cycles the last accepted beat waited for TREADY
  int null_beats;  // accepted TKEEP-zero beats (counted in beats too)
  int null_closes[16];  // packets closed by a TKEEP-zero beat, per TID
  longint unsigned null_close_cycle[16];  // cycle of the last such beat, per TID

  local ut_rng rng;
  local ut_ready_mode_e mode = UT_READY_ALWAYS;
  local ut_ready_mode_e mode_after_low = UT_READY_ALWAYS;
  local int pct = 100;
  local int low_left;
  local bit low_forever;
  local int stall_beat;
  local int stall_left;
  local int beats_in_mode;
  local bit tready_q;
  local int cur_wait;
  local bit in_pkt;
  local int pkt_tid;
  local bit pend_valid;  // beat offered and not taken last cycle
  local logic [ut_cfg_pkg::STREAM_W-1:0] pend_data;
  local logic [ut_cfg_pkg::STREAM_W/8-1:0] pend_keep;
  local logic pend_last;
  local logic [3:0] pend_tid;

  function new(string name, virtual ut_axis_if vif, longint unsigned seed);
    this.name = name;
    this.vif  = vif;
    rng       = new(seed, 31337);
  endfunction

  function void add_observer(ut_axis_observer o);
    observers.push_back(o);
  endfunction

  function void set_always();
    mode = UT_READY_ALWAYS;
  endfunction

  function void set_pct(int p);
    mode = UT_READY_PCT;
    pct  = p;
  endfunction

  // TREADY low for n cycles (n = 0: until release()), then back to the previous mode.
  function void hold_low(int n = 0);
    if (mode != UT_READY_LOW) mode_after_low = mode;
    mode        = UT_READY_LOW;
    low_left    = n;
    low_forever = (n == 0);
  endfunction

  function void release_low();
    if (mode == UT_READY_LOW) mode = mode_after_low;
    low_forever = 1'b0;
  endfunction

  // TREADY low for n cycles before beat k (k counted from this call), high otherwise.
  function void stall_before_beat(int k, int n);
    mode          = UT_READY_BEFORE_BEAT;
    stall_beat    = k;
    stall_left    = n;
    beats_in_mode = 0;
  endfunction

  function ut_ready_mode_e get_mode();
    return mode;
  endfunction

  local function void violation(string msg);
    violations++;
    last_violation = msg;
    if (violation_fatal) ut_dv_report::error($sformatf("%s: %s", name, msg));
    else ut_dv_report::info($sformatf("%s: stream rule violation seen: %s", name, msg));
  endfunction

  static function bit keep_is_packed(logic [ut_cfg_pkg::STREAM_W/8-1:0] keep);
    logic [ut_cfg_pkg::STREAM_W/8:0] k;
    k = {1'b0, keep};
    return keep != '0 && ((k + 1) & k) == '0;
  endfunction

  task run();
    vif.snk_cb.tready <= 1'b0;
    forever begin
      @(vif.snk_cb);
      if (vif.snk_cb.rst_n !== 1'b1) begin
        if (in_pkt || pend_valid) begin
          foreach (observers[i]) observers[i].port_reset(name, vif.snk_cb.cycle);
        end
        in_pkt     = 1'b0;
        pend_valid = 1'b0;
        tready_q   = 1'b0;
        vif.snk_cb.tready <= 1'b0;
        continue;
      end
      step();
      vif.snk_cb.tready <= tready_q;
    end
  endtask

  local function void step();
    bit valid;
    valid = (vif.snk_cb.tvalid === 1'b1);
    if (pend_valid) begin
      if (!valid) begin
        violation("TVALID dropped before TREADY");
      end else if (vif.snk_cb.tdata !== pend_data || vif.snk_cb.tkeep !== pend_keep ||
                   vif.snk_cb.tlast !== pend_last || vif.snk_cb.tid !== pend_tid) begin
        violation("beat changed while waiting for TREADY");
      end
    end
    if (!tready_q) ready_low_cycles++;
    if (valid && !tready_q) begin
      wait_cycles++;
      cur_wait++;
    end
    if (valid && tready_q) take_beat();
    pend_valid = valid && !tready_q;
    pend_data  = vif.snk_cb.tdata;
    pend_keep  = vif.snk_cb.tkeep;
    pend_last  = vif.snk_cb.tlast;
    pend_tid   = vif.snk_cb.tid;
    tready_q   = next_ready();
  endfunction

  local function void take_beat();
    logic [ut_cfg_pkg::STREAM_W/8-1:0] keep;
    bit                                last;
    int                                tid;
    keep = vif.snk_cb.tkeep;
    last = (vif.snk_cb.tlast === 1'b1);
    tid  = int'(vif.snk_cb.tid);
    if (keep == '0) begin
      check_null_close(tid, last);
    end else if (!last && keep != '1) begin
      violation($sformatf("TKEEP 0x%0h not all ones on a beat without TLAST (tid %0d)", keep, tid));
    end else if (last && !keep_is_packed(keep)) begin
      violation($sformatf("TKEEP 0x%0h on the TLAST beat is not lanes 0..n-1 (tid %0d)", keep, tid
                ));
    end
    if (in_pkt && tid != pkt_tid) begin
      violation($sformatf("TID changed from %0d to %0d inside a packet", pkt_tid, tid));
    end
    in_pkt  = !last;
    pkt_tid = tid;
    if (!seen_beat) first_beat_cycle = vif.snk_cb.cycle;
    seen_beat       = 1'b1;
    last_beat_cycle = vif.snk_cb.cycle;
    beats++;
    beats_in_mode++;
    last_wait = cur_wait;
    cur_wait  = 0;
    if (last) pkts++;
    if (keep == '0) null_beats++;
    if (keep == '0 && last) begin
      null_closes[tid]++;
      null_close_cycle[tid] = vif.snk_cb.cycle;
    end
    foreach (observers[i]) begin
      observers[i].beat(name, tid, vif.snk_cb.tdata, keep, last, vif.snk_cb.cycle);
    end
  endfunction

  // A TKEEP-zero beat: only the TLAST of an open packet of a channel being drained or
  // aborted, and only on a port whose owner allows the null close.
  local function void check_null_close(int tid, bit last);
    if (!last) begin
      violation($sformatf("TKEEP zero on a beat without TLAST (tid %0d)", tid));
    end else if (!null_close_en) begin
      violation($sformatf("TKEEP zero on a TLAST beat (tid %0d): no null close on this port", tid));
    end else if (!ut_drain_flags::is_draining(tid)) begin
      violation($sformatf("TKEEP-zero TLAST beat of tid %0d, a channel not draining", tid));
    end else if (!in_pkt || pkt_tid != tid) begin
      violation($sformatf("TKEEP-zero TLAST beat of tid %0d with no packet of it open", tid));
    end
  endfunction

  // A beat is offered and not yet taken (as sampled in the last cycle).
  function bit beat_waiting();
    return pend_valid;
  endfunction

  // A packet of tid is open: at least one beat accepted, its TLAST not yet.
  function bit pkt_open(int tid);
    return in_pkt && pkt_tid == tid;
  endfunction

  local function bit next_ready();
    case (mode)
      UT_READY_ALWAYS: return 1'b1;
      UT_READY_PCT:    return rng.chance(pct);
      UT_READY_LOW: begin
        if (low_forever) return 1'b0;
        if (low_left > 0) begin
          low_left--;
          return 1'b0;
        end
        mode = mode_after_low;
        return next_ready();
      end
      UT_READY_BEFORE_BEAT: begin
        if (beats_in_mode == stall_beat && stall_left > 0) begin
          stall_left--;
          return 1'b0;
        end
        return 1'b1;
      end
      default:         return 1'b1;
    endcase
  endfunction

  // Clear the measurement counters.
  function void clear_counters();
    beats            = 0;
    null_beats       = 0;
    pkts             = 0;
    ready_low_cycles = 0;
    wait_cycles      = 0;
    seen_beat        = 1'b0;
  endfunction
endclass
