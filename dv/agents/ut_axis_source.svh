// ut_axis_source: AXI4-Stream source BFM (drives TDATA, TKEEP, TLAST, TDEST, TVALID).
// Packets are queued per TDEST with send(); the source picks among the TDESTs with waiting
// packets at random, only at packet boundaries, so packets of different TDEST interleave
// at TLAST. The beats of a packet are those of ut_axis_pkt::beat_of(): TKEEP all ones
// except on the last beat (lanes 0..n-1), unless the packet asks for an empty last beat or
// another TKEEP on one beat; a packet's pause_beat is held back until the test releases it.
// gap_pct inserts random cycles without TVALID; a beat offered is held until TREADY.
// bad_keep_beat makes one beat break the TKEEP rule (self-test of the sink's checks).
// With announce set (the engine's ingress source), every beat whose TKEEP is deliberately
// off the packed form is announced once, when first offered, in off_rule_tokens; the bound
// stream checker of the ingress takes one token per such beat it sees accepted.
// Counters: beats accepted, cycles with TVALID high and TREADY low (also per TDEST), the
// cycles of the first and last accepted beat. flush() forgets everything (core reset).
// stall_limit (0: off): a beat that waits that many cycles for TREADY ends the test with a
// failure (a stream that never moves again), instead of waiting for the watchdog.
class ut_axis_source;
  string name;
  virtual ut_axis_if vif;
  int gap_pct = 0;
  int bad_keep_beat = -1;  // beat number (from 0) sent with a wrong TKEEP
  bit announce;
  ut_axis_pkt sent_q[$];
  int beats_sent;
  int wait_cycles;  // TVALID high, TREADY low
  int wait_cycles_tid[16];
  longint unsigned first_beat_cycle;
  longint unsigned last_beat_cycle;
  bit seen_beat;
  int stall_limit = 0;  // cycles a beat may wait for TREADY (0: no limit)
  static int off_rule_tokens;

  local ut_rng rng;
  local ut_axis_pkt pend[16][$];
  local ut_axis_pkt cur;
  local int cur_beat;
  local int announced_beat = -1;
  local bit tvalid_q;
  local int cur_wait;

  function new(string name, virtual ut_axis_if vif, longint unsigned seed);
    this.name = name;
    this.vif  = vif;
    rng       = new(seed, 2718);
  endfunction

  function void send(ut_axis_pkt p);
    pend[p.tid&15].push_back(p);
  endfunction

  function bit idle();
    foreach (pend[i]) if (pend[i].size() > 0) return 1'b0;
    return cur == null;
  endfunction

  // Packets queued or in progress for TDEST t.
  function int queued(int t);
    return pend[t&15].size() + ((cur != null && cur.tid == t) ? 1 : 0);
  endfunction

  // The packet being sent (null between packets) and the number of its beats accepted.
  function ut_axis_pkt current();
    return cur;
  endfunction

  function int current_beat();
    return cur_beat;
  endfunction

  // Forget the queued packets and the one in progress (core reset).
  function void flush();
    foreach (pend[i]) pend[i].delete();
    cur             = null;
    cur_beat        = 0;
    announced_beat  = -1;
    tvalid_q        = 1'b0;
    cur_wait        = 0;
    off_rule_tokens = 0;
  endfunction

  function void clear_counters();
    beats_sent  = 0;
    wait_cycles = 0;
    foreach (wait_cycles_tid[i]) wait_cycles_tid[i] = 0;
    seen_beat = 1'b0;
  endfunction

  // Take one announced off-rule beat (the ingress checker); 0 when none was announced.
  static function bit take_off_rule_token();
    if (off_rule_tokens <= 0) return 1'b0;
    off_rule_tokens--;
    return 1'b1;
  endfunction

  task run();
    vif.src_cb.tvalid <= 1'b0;
    forever begin
      @(vif.src_cb);
      if (vif.src_cb.rst_n !== 1'b1) begin
        tvalid_q = 1'b0;
        vif.src_cb.tvalid <= 1'b0;
        continue;
      end
      step();
    end
  endtask

  local function void step();
    int                                tids [$];
    logic [  ut_cfg_pkg::STREAM_W-1:0] data;
    logic [ut_cfg_pkg::STREAM_W/8-1:0] keep;
    bit                                last;
    if (tvalid_q && vif.src_cb.tready === 1'b1) begin
      if (cur_beat == 0) cur.first_cycle = vif.src_cb.cycle;
      if (!seen_beat) first_beat_cycle = vif.src_cb.cycle;
      seen_beat       = 1'b1;
      last_beat_cycle = vif.src_cb.cycle;
      cur_beat++;
      cur.beats++;
      beats_sent++;
      if (cur_beat >= cur.num_beats()) begin
        cur.last_cycle = vif.src_cb.cycle;
        cur.done       = 1'b1;
        sent_q.push_back(cur);
        cur = null;
      end
      tvalid_q = 1'b0;
      cur_wait = 0;
    end else if (tvalid_q) begin
      wait_cycles++;
      wait_cycles_tid[cur.tid&15]++;
      cur_wait++;
      if (stall_limit > 0 && cur_wait == stall_limit) begin
        ut_dv_report::error($sformatf(
                            "%s: beat %0d of a packet of TDEST %0d waited %0d cycles for TREADY",
                            name,
                            cur_beat,
                            cur.tid,
                            cur_wait
                            ));
        ut_dv_report::finish();
      end
    end
    if (!tvalid_q) begin
      if (cur == null) begin
        foreach (pend[i]) if (pend[i].size() > 0) tids.push_back(i);
        if (tids.size() > 0) begin
          cur            = pend[tids[rng.range(0, 64'(tids.size()-1))]].pop_front();
          cur_beat       = 0;
          announced_beat = -1;
        end
      end
      tvalid_q = (cur != null) && !rng.chance(gap_pct) &&
          !(cur_beat == cur.pause_beat && !cur.released);
    end
    if (tvalid_q) begin
      cur.beat_of(cur_beat, data, keep, last);
      if (beats_sent == bad_keep_beat) keep[0] = ~keep[0];
      if (announce && announced_beat != cur_beat && cur.off_rule(cur_beat)) off_rule_tokens++;
      announced_beat = cur_beat;
      vif.src_cb.tvalid <= 1'b1;
      vif.src_cb.tdata  <= data;
      vif.src_cb.tkeep  <= keep;
      vif.src_cb.tlast  <= last;
      vif.src_cb.tid    <= 4'(cur.tid);
    end else begin
      vif.src_cb.tvalid <= 1'b0;
    end
  endfunction
endclass
