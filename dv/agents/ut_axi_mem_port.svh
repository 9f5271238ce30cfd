// ut_axi_mem_port: one port of the AXI4 memory model (subordinate) over the shared ut_mem.
// Per cycle: samples the manager, takes AR, AW and W handshakes, answers reads after
// rd_latency (+ jitter) cycles and writes wr_latency cycles after their last W beat. Each
// ID returns in order; IDs return in random order (cfg.reorder) and may interleave beats
// (cfg.interleave_pct; with cfg.interleave_other a switch always goes to another ID when one
// is ready, so bursts of different IDs interleave beat by beat; rd_interleaved_beats counts
// the beats offered while another burst was part-way returned). RVALID and BVALID, once
// high, hold until accepted. FIXED accesses to a keyhole window use its backing range. Every
// burst is checked (type, full-width size except a single-beat write, 4 KB, configured
// length, FIXED rules, ID, WLAST, WSTRB, WVALID inside a burst, RVALID waiting for RREADY);
// statistics in stats. Reset (rst_n low) drops everything outstanding.
class ut_axi_mem_port;
  ut_axi_port_cfg cfg;
  ut_axi_stats stats;
  ut_mem mem;
  ut_axi_observer observers[$];
  virtual ut_axi_if vif;
  int rd_interleaved_beats;  // R beats offered while another burst was part-way returned

  local ut_rng rng;
  local ut_axi_burst rd_q[64][$];  // per ID: accepted, not fully returned
  local ut_axi_burst b_q[64][$];  // per ID: data in, B not yet accepted
  local ut_axi_burst aw_q[$];  // AW accepted, W beats outstanding
  local logic [ut_cfg_pkg::DATA_W-1:0] w_data_q[$];
  local logic [ut_pkg::DATA_BYTES-1:0] w_strb_q[$];
  local bit w_last_q[$];
  local int rd_seq;
  local int wr_seq;
  local longint unsigned now;
  local bit in_reset;
  // state of the outputs driven for the current cycle
  local bit arready_q;
  local bit awready_q;
  local bit wready_q;
  local bit rvalid_q;
  local bit bvalid_q;
  local ut_axi_burst r_cur;  // burst of the beat on R
  local ut_axi_burst r_active;  // burst with beats sent, not finished
  local bit r_wait_reported;
  local ut_axi_burst b_cur;
  local bit w_in_burst;
  local bit w_drop_reported;
  local bit ar_valid_seen;
  local longint unsigned ar_valid_cycle;
  local bit aw_valid_seen;
  local longint unsigned aw_valid_cycle;

  function new(ut_axi_port_cfg cfg, ut_mem mem, virtual ut_axi_if vif, longint unsigned seed);
    this.cfg = cfg;
    this.mem = mem;
    this.vif = vif;
    stats    = new();
    rng      = new(seed, longint'(cfg.bytes_per_beat) * 977 + longint'(cfg.name.len()));
  endfunction

  function void add_observer(ut_axi_observer o);
    observers.push_back(o);
  endfunction

  // Bursts accepted and not finished (reads not fully returned, writes without B).
  function int outstanding();
    return stats.rd_inflight + stats.wr_inflight + aw_q.size();
  endfunction

  local function void violation(string msg);
    stats.violations++;
    stats.last_violation = msg;
    if (cfg.violation_fatal) ut_dv_report::error($sformatf("%s: %s", cfg.name, msg));
    else ut_dv_report::info($sformatf("%s: protocol violation seen: %s", cfg.name, msg));
  endfunction

  task run();
    drive_outputs();
    forever begin
      @(vif.mem_cb);
      now = vif.mem_cb.cycle;
      if (vif.mem_cb.rst_n !== 1'b1) begin
        do_reset();
      end else begin
        in_reset = 1'b0;
        sample_handshakes();
        match_writes();
        choose_outputs();
      end
      drive_outputs();
    end
  endtask

  local function void do_reset();
    foreach (rd_q[i]) rd_q[i].delete();
    foreach (b_q[i]) b_q[i].delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    arready_q         = 1'b0;
    awready_q         = 1'b0;
    wready_q          = 1'b0;
    rvalid_q          = 1'b0;
    bvalid_q          = 1'b0;
    r_cur             = null;
    r_active          = null;
    b_cur             = null;
    w_in_burst        = 1'b0;
    ar_valid_seen     = 1'b0;
    aw_valid_seen     = 1'b0;
    stats.rd_inflight = 0;
    stats.wr_inflight = 0;
    if (!in_reset) begin
      foreach (observers[i]) observers[i].port_reset(cfg.name, now);
    end
    in_reset = 1'b1;
  endfunction

  local function ut_axi_burst take_ax(bit is_write);
    ut_axi_burst b;
    b          = new();
    b.is_write = is_write;
    if (is_write) begin
      b.id          = vif.mem_cb.awid;
      b.addr        = longint'(vif.mem_cb.awaddr);
      b.len         = int'(vif.mem_cb.awlen) + 1;
      b.size        = vif.mem_cb.awsize;
      b.burst       = vif.mem_cb.awburst;
      b.lock        = vif.mem_cb.awlock;
      b.cache       = vif.mem_cb.awcache;
      b.prot        = vif.mem_cb.awprot;
      b.qos         = vif.mem_cb.awqos;
      b.valid_cycle = aw_valid_cycle;
      b.seq         = wr_seq++;
    end else begin
      b.id          = vif.mem_cb.arid;
      b.addr        = longint'(vif.mem_cb.araddr);
      b.len         = int'(vif.mem_cb.arlen) + 1;
      b.size        = vif.mem_cb.arsize;
      b.burst       = vif.mem_cb.arburst;
      b.lock        = vif.mem_cb.arlock;
      b.cache       = vif.mem_cb.arcache;
      b.prot        = vif.mem_cb.arprot;
      b.qos         = vif.mem_cb.arqos;
      b.valid_cycle = ar_valid_cycle;
      b.seq         = rd_seq++;
    end
    b.accept_cycle = now;
    check_ax(b);
    return b;
  endfunction

  // Rules every burst must follow.
  local function void check_ax(ut_axi_burst b);
    longint unsigned aligned;
    longint unsigned last_byte;
    int              max_beats;
    aligned   = b.addr & ~(64'(cfg.bytes_per_beat) - 1);
    last_byte = aligned + longint'(b.len) * longint'(cfg.bytes_per_beat) - 1;
    max_beats = b.is_write ? cfg.max_wr_beats : cfg.max_rd_beats;
    if (b.burst != AXI_BURST_INCR && b.burst != AXI_BURST_FIXED) begin
      violation($sformatf("burst type %0d is neither INCR nor FIXED: %s", b.burst, b.sprint()));
    end
    if (int'(b.size) != $clog2(
            cfg.bytes_per_beat
        ) && !(b.is_write && b.len == 1 && int'(b.size) < $clog2(
            cfg.bytes_per_beat
        ))) begin
      violation($sformatf("size %0d is not the port width: %s", b.size, b.sprint()));
    end
    if (b.len > max_beats) begin
      violation($sformatf(
                "burst of %0d beats over the configured %0d: %s", b.len, max_beats, b.sprint()));
    end
    if (b.burst == AXI_BURST_INCR && (b.addr >> 12) != (last_byte >> 12)) begin
      violation($sformatf("burst crosses a 4 KB boundary: %s", b.sprint()));
    end
    if (b.is_fixed()) begin
      if (!cfg.fixed_allowed) violation($sformatf("FIXED burst on this port: %s", b.sprint()));
      if (b.len > 16) violation($sformatf("FIXED burst over 16 beats: %s", b.sprint()));
      if (b.addr != aligned) begin
        violation($sformatf("FIXED burst not at a word address: %s", b.sprint()));
      end
    end
    if (int'(b.id) >= cfg.id_limit) begin
      violation($sformatf("ID %0d at or above the limit %0d: %s", b.id, cfg.id_limit, b.sprint()));
    end
    if (b.lock !== 1'b0) violation($sformatf("exclusive access: %s", b.sprint()));
  endfunction

  local function void sample_handshakes();
    // read address
    if (vif.mem_cb.arvalid === 1'b1) begin
      if (!ar_valid_seen) begin
        ar_valid_seen  = 1'b1;
        ar_valid_cycle = now;
      end
      if (arready_q) begin
        accept_ar();
        ar_valid_seen = 1'b0;
      end else begin
        stats.ar_stall_cycles++;
      end
    end
    // read data
    if (rvalid_q) begin
      if (vif.mem_cb.rready === 1'b1) begin
        r_beat_done();
      end else begin
        stats.rvalid_wait_cycles++;
        if (cfg.rready_required && !r_wait_reported) begin
          violation($sformatf("RVALID waiting for RREADY (cycle %0d): %s", now, r_cur.sprint()));
          r_wait_reported = 1'b1;
        end
      end
    end
    // write address
    if (vif.mem_cb.awvalid === 1'b1) begin
      if (!aw_valid_seen) begin
        aw_valid_seen  = 1'b1;
        aw_valid_cycle = now;
      end
      if (awready_q) begin
        accept_aw();
        aw_valid_seen = 1'b0;
      end else begin
        stats.aw_stall_cycles++;
      end
    end
    // write data
    if (vif.mem_cb.wvalid === 1'b1) begin
      if (wready_q) begin
        w_data_q.push_back(vif.mem_cb.wdata);
        w_strb_q.push_back(vif.mem_cb.wstrb);
        w_last_q.push_back(vif.mem_cb.wlast === 1'b1);
        stats.wr_beats++;
        w_in_burst = (vif.mem_cb.wlast !== 1'b1);
        if (!w_in_burst) w_drop_reported = 1'b0;
      end else begin
        stats.w_stall_cycles++;
      end
    end else if (w_in_burst && !w_drop_reported) begin
      violation($sformatf("WVALID dropped inside a write burst (cycle %0d)", now));
      w_drop_reported = 1'b1;
    end
    // write response
    if (bvalid_q) begin
      if (vif.mem_cb.bready === 1'b1) begin
        b_done();
      end else begin
        stats.bvalid_wait_cycles++;
        if (cfg.bready_required) violation("BVALID waiting for BREADY");
      end
    end
  endfunction

  local function void accept_ar();
    ut_axi_burst b;
    b = take_ax(1'b0);
    b.ready_cycle = now + longint'(cfg.rd_latency) +
        ((cfg.rd_latency_jitter > 0) ? rng.range(0, 64'(cfg.rd_latency_jitter)) : 64'd0);
    rd_q[b.id].push_back(b);
    stats.rd_bursts++;
    stats.rd_bursts_per_id[b.id]++;
    if (b.is_fixed()) stats.fixed_rd_bursts++;
    stats.rd_inflight++;
    if (stats.rd_inflight > stats.rd_inflight_max) stats.rd_inflight_max = stats.rd_inflight;
    foreach (observers[i]) observers[i].ar_accepted(cfg.name, b);
  endfunction

  local function void accept_aw();
    ut_axi_burst b;
    b = take_ax(1'b1);
    aw_q.push_back(b);
    stats.wr_bursts++;
    stats.wr_bursts_per_id[b.id]++;
    if (b.is_fixed()) stats.fixed_wr_bursts++;
    stats.wr_inflight++;
    if (stats.wr_inflight > stats.wr_inflight_max) stats.wr_inflight_max = stats.wr_inflight;
    foreach (observers[i]) observers[i].aw_accepted(cfg.name, b);
  endfunction

  local function void r_beat_done();
    foreach (observers[i]) begin
      observers[i].r_beat(cfg.name, r_cur, r_cur.beats_done, r_resp_q, r_data_q, now);
    end
    stats.rd_beats++;
    if (r_resp_q != AXI_RESP_OKAY) stats.rd_err_beats++;
    r_cur.beats_done++;
    if (r_cur.beats_done == r_cur.len) begin
      r_cur.done_cycle = now;
      void'(rd_q[r_cur.id].pop_front());
      stats.rd_inflight--;
      r_active = null;
    end else begin
      r_active = r_cur;
    end
    rvalid_q        = 1'b0;
    r_cur           = null;
    r_wait_reported = 1'b0;
  endfunction

  local function void b_done();
    b_cur.done_cycle = now;
    void'(b_q[b_cur.id].pop_front());
    stats.wr_inflight--;
    foreach (observers[i]) observers[i].b_done(cfg.name, b_cur, now);
    bvalid_q = 1'b0;
    b_cur    = null;
  endfunction

  // Join W beats to the oldest AW; check WLAST and WSTRB; commit; schedule B.
  local function void match_writes();
    ut_axi_burst b;
    int          take;
    bit          found_last;
    while (aw_q.size() > 0 && w_data_q.size() > 0) begin
      b          = aw_q[0];
      take       = 0;
      found_last = 1'b0;
      for (int i = 0; i < w_data_q.size() && i < b.len; i++) begin
        take = i + 1;
        if (w_last_q[i]) begin
          found_last = 1'b1;
          break;
        end
      end
      if (!found_last && take < b.len) break;  // wait for more beats
      if (take < b.len) begin
        violation($sformatf("WLAST on beat %0d of %0d: %s", take, b.len, b.sprint()));
      end else if (!found_last) begin
        violation($sformatf("WLAST missing on the last beat: %s", b.sprint()));
      end
      void'(aw_q.pop_front());
      for (int i = 0; i < take; i++) begin
        b.wdata.push_back(w_data_q.pop_front());
        b.wstrb.push_back(w_strb_q.pop_front());
        void'(w_last_q.pop_front());
      end
      finish_write(b);
    end
  endfunction

  local function void finish_write(ut_axi_burst b);
    longint unsigned                          aligned;
    longint unsigned                          base;
    int                                       first_lane;
    logic            [ut_pkg::DATA_BYTES-1:0] allowed;
    logic            [ut_pkg::DATA_BYTES-1:0] full;
    bit                                       commit;
    int                                       win;
    aligned    = b.addr & ~(64'(cfg.bytes_per_beat) - 1);
    first_lane = int'(b.addr - aligned);
    full       = '0;
    for (int l = 0; l < cfg.bytes_per_beat; l++) full[l] = 1'b1;
    if (b.is_fixed()) begin
      b.resp = cfg.resp_of(aligned, aligned + longint'(cfg.bytes_per_beat) - 1, 1'b1);
    end else begin
      b.resp = cfg.resp_of(b.addr, aligned + longint'(b.len * cfg.bytes_per_beat) - 1, 1'b1);
    end
    commit = (b.resp == AXI_RESP_OKAY || b.resp == AXI_RESP_EXOKAY);
    if (!commit) stats.wr_err_bursts++;
    win = b.is_fixed() ? mem.find_window(aligned) : -1;
    for (int i = 0; i < b.wstrb.size(); i++) begin
      allowed = full;
      if (i == 0 || b.is_fixed()) begin
        for (int l = 0; l < first_lane; l++) allowed[l] = 1'b0;
      end
      if ((b.wstrb[i] & ~allowed) != '0) begin
        violation(
            $sformatf(
            "WSTRB 0x%0h outside the addressed bytes on beat %0d: %s", b.wstrb[i], i, b.sprint()));
      end
      if (cfg.full_middle_strb && !b.is_fixed() && i > 0 && i < b.len - 1 &&
          b.wstrb[i] != full) begin
        violation($sformatf("partial WSTRB 0x%0h on middle beat %0d: %s", b.wstrb[i], i, b.sprint()
                  ));
      end
      if (!commit) continue;
      base = b.is_fixed() ? aligned : (aligned + longint'(i) * longint'(cfg.bytes_per_beat));
      for (int l = 0; l < cfg.bytes_per_beat; l++) begin
        if (b.wstrb[i][l] !== 1'b1) continue;
        if (win >= 0) begin
          if (mem.windows[win].wr_ptr >= mem.windows[win].size) begin
            violation($sformatf("FIFO window write past its backing range: %s", b.sprint()));
          end else begin
            mem.write_byte(mem.windows[win].base + mem.windows[win].wr_ptr, b.wdata[i][8*l+:8]);
            mem.windows[win].wr_ptr++;
          end
        end else begin
          mem.write_byte(base + longint'(l), b.wdata[i][8*l+:8]);
        end
      end
    end
    b.ready_cycle = now + longint'(cfg.wr_latency);
    b_q[b.id].push_back(b);
    foreach (observers[i]) observers[i].write_done(cfg.name, b, now);
  endfunction

  // Decide the outputs of the next cycle.
  local function void choose_outputs();
    arready_q = !rng.chance(cfg.ar_stall_pct) &&
        (cfg.max_rd_outstanding == 0 || stats.rd_inflight < cfg.max_rd_outstanding);
    awready_q = !rng.chance(cfg.aw_stall_pct);
    wready_q = !rng.chance(cfg.w_stall_pct);
    if (!rvalid_q) choose_r_beat();
    if (!bvalid_q) choose_b();
  endfunction

  local function void choose_r_beat();
    ut_axi_burst cands[$];
    ut_axi_burst pick;
    if (rng.chance(cfg.r_gap_pct)) return;
    pick = null;
    if (r_active != null && !rng.chance(cfg.interleave_pct)) begin
      pick = r_active;
    end else begin
      for (int id = 0; id < 64; id++) begin
        if (rd_q[id].size() > 0 && rd_q[id][0].ready_cycle <= now) begin
          // beat-by-beat mode: a switch goes to another ID whenever one is ready
          if (!(cfg.interleave_other && rd_q[id][0] == r_active)) cands.push_back(rd_q[id][0]);
        end
      end
      if (cands.size() == 0 && r_active != null) cands.push_back(r_active);
      if (cands.size() == 0) return;
      pick = cands[0];
      if (cfg.reorder) begin
        pick = cands[rng.range(0, 64'(cands.size()-1))];
      end else begin
        foreach (cands[i]) if (cands[i].seq < pick.seq) pick = cands[i];
      end
    end
    // a beat of another burst while the active one is unfinished: an interleaved return
    if (r_active != null && pick != r_active) rd_interleaved_beats++;
    r_cur    = pick;
    rvalid_q = 1'b1;
  endfunction

  local function void choose_b();
    ut_axi_burst cands[$];
    if (rng.chance(cfg.b_gap_pct)) return;
    for (int id = 0; id < 64; id++) begin
      if (b_q[id].size() > 0 && b_q[id][0].ready_cycle <= now) cands.push_back(b_q[id][0]);
    end
    if (cands.size() == 0) return;
    b_cur = cfg.reorder ? cands[rng.range(0, 64'(cands.size()-1))] : cands[0];
    if (!cfg.reorder) foreach (cands[i]) if (cands[i].seq < b_cur.seq) b_cur = cands[i];
    bvalid_q = 1'b1;
  endfunction

  // Data of the next beat of burst b: memory words, or the backing range of a window.
  local function logic [ut_cfg_pkg::DATA_W-1:0] beat_data(ut_axi_burst b, output logic [1:0] resp);
    logic            [ut_cfg_pkg::DATA_W-1:0] d;
    longint unsigned                          aligned;
    longint unsigned                          src;
    int                                       win;
    d       = '0;
    aligned = b.beat_addr(b.beats_done, cfg.bytes_per_beat) & ~(64'(cfg.bytes_per_beat) - 1);
    resp    = cfg.resp_of(aligned, aligned + longint'(cfg.bytes_per_beat) - 1, 1'b0);
    win     = b.is_fixed() ? mem.find_window(aligned) : -1;
    src     = aligned;
    if (win >= 0) begin
      if (mem.windows[win].rd_ptr + longint'(cfg.bytes_per_beat) > mem.windows[win].size) begin
        violation($sformatf("FIFO window read past its backing range: %s", b.sprint()));
      end
      src = mem.windows[win].base + mem.windows[win].rd_ptr;
      mem.windows[win].rd_ptr += longint'(cfg.bytes_per_beat);
    end
    for (int l = 0; l < cfg.bytes_per_beat; l++) d[8*l+:8] = mem.read_byte(src + longint'(l));
    return d;
  endfunction

  local logic        [ut_cfg_pkg::DATA_W-1:0] r_data_q;
  local logic        [                   1:0] r_resp_q;
  local ut_axi_burst                          r_data_of;
  local int                                   r_data_beat;

  local function void drive_outputs();
    logic [1:0] resp;
    vif.mem_cb.arready <= arready_q;
    vif.mem_cb.awready <= awready_q;
    vif.mem_cb.wready  <= wready_q;
    if (rvalid_q) begin
      // A beat is read once, when it is first offered, and held until accepted.
      if (r_data_of != r_cur || r_data_beat != r_cur.beats_done) begin
        r_data_q    = beat_data(r_cur, resp);
        r_resp_q    = resp;
        r_data_of   = r_cur;
        r_data_beat = r_cur.beats_done;
      end
      vif.mem_cb.rvalid <= 1'b1;
      vif.mem_cb.rid    <= r_cur.id;
      vif.mem_cb.rdata  <= r_data_q;
      vif.mem_cb.rresp  <= r_resp_q;
      vif.mem_cb.rlast  <= (r_cur.beats_done == r_cur.len - 1);
    end else begin
      r_data_of = null;
      vif.mem_cb.rvalid <= 1'b0;
      vif.mem_cb.rid    <= '0;
      vif.mem_cb.rdata  <= '0;
      vif.mem_cb.rresp  <= '0;
      vif.mem_cb.rlast  <= 1'b0;
    end
    if (bvalid_q) begin
      vif.mem_cb.bvalid <= 1'b1;
      vif.mem_cb.bid    <= b_cur.id;
      vif.mem_cb.bresp  <= b_cur.resp;
    end else begin
      vif.mem_cb.bvalid <= 1'b0;
      vif.mem_cb.bid    <= '0;
      vif.mem_cb.bresp  <= '0;
    end
  endfunction
endclass
