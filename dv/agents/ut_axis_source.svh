// ut_axis_source: AXI4-Stream source BFM (drives TDATA, TKEEP, TLAST, TDEST, TVALID).
// Packets are queued per TDEST with send(); the source picks among the TDESTs with waiting
// packets at random, only at packet boundaries, so packets of different TDEST interleave
// at TLAST. TKEEP is all ones except on the last beat (lanes 0..n-1). gap_pct inserts
// random cycles without TVALID; a beat offered is held until TREADY. bad_keep_beat makes
// one beat break the TKEEP rule (self-test of the sink's checks).
class ut_axis_source;
  string             name;
  virtual ut_axis_if vif;
  int                gap_pct                = 0;
  int                bad_keep_beat          = -1;  // beat number (from 0) sent with a wrong TKEEP
  ut_axis_pkt        sent_q       [ $];
  int                beats_sent;

  local ut_rng       rng;
  local ut_axis_pkt  pend         [16] [$];
  local ut_axis_pkt  cur;
  local int          cur_off;
  local bit          tvalid_q;
  local int          beat_bytes;

  function new(string name, virtual ut_axis_if vif, longint unsigned seed);
    this.name  = name;
    this.vif   = vif;
    beat_bytes = ut_cfg_pkg::STREAM_W / 8;
    rng        = new(seed, 2718);
  endfunction

  function void send(ut_axis_pkt p);
    pend[p.tid&15].push_back(p);
  endfunction

  function bit idle();
    foreach (pend[i]) if (pend[i].size() > 0) return 1'b0;
    return cur == null;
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
    int                                n;
    logic [  ut_cfg_pkg::STREAM_W-1:0] data;
    logic [ut_cfg_pkg::STREAM_W/8-1:0] keep;
    if (tvalid_q && vif.src_cb.tready === 1'b1) begin
      if (cur_off == 0) cur.first_cycle = vif.src_cb.cycle;
      cur_off += beat_bytes;
      cur.beats++;
      beats_sent++;
      if (cur_off >= cur.data.size()) begin
        cur.last_cycle = vif.src_cb.cycle;
        sent_q.push_back(cur);
        cur = null;
      end
      tvalid_q = 1'b0;
    end
    if (!tvalid_q) begin
      if (cur == null) begin
        foreach (pend[i]) if (pend[i].size() > 0) tids.push_back(i);
        if (tids.size() > 0) begin
          cur     = pend[tids[rng.range(0, 64'(tids.size()-1))]].pop_front();
          cur_off = 0;
        end
      end
      tvalid_q = (cur != null) && !rng.chance(gap_pct);
    end
    if (tvalid_q) begin
      n = cur.data.size() - cur_off;
      if (n > beat_bytes) n = beat_bytes;
      data = '0;
      keep = '0;
      for (int l = 0; l < n; l++) begin
        data[8*l+:8] = cur.data[cur_off+l];
        keep[l]      = 1'b1;
      end
      if (beats_sent == bad_keep_beat) keep[0] = ~keep[0];
      vif.src_cb.tvalid <= 1'b1;
      vif.src_cb.tdata  <= data;
      vif.src_cb.tkeep  <= keep;
      vif.src_cb.tlast  <= (cur_off + beat_bytes >= cur.data.size());
      vif.src_cb.tid    <= 4'(cur.tid);
    end else begin
      vif.src_cb.tvalid <= 1'b0;
    end
  endfunction
endclass
