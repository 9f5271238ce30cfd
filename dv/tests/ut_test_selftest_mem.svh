// selftest_mem: the AXI4 memory model against the bench's small AXI manager on the
// loopback bus (the engine stays in reset). Read data against the fill pattern computed
// here; reads shifted by a beat, a burst, 256 bytes and 4 KB differ; read latency; per-ID
// order with out-of-order and interleaved return across IDs; writes with strobes read back;
// SLVERR, DECERR and EXOKAY ranges on reads and writes (an error write is not stored); the
// keyhole FIFO window; each protocol check shown to fire (4 KB, length, FIXED address,
// WVALID inside a burst, RVALID waiting for RREADY); statistics per ID and stall cycles.
class ut_test_selftest_mem extends ut_test_base;
  ut_axi_port_cfg  cfg;
  ut_axi_mem_port  port;
  ut_axi_master    mst;
  longint unsigned wb;

  function new(ut_env env);
    super.new(env, "selftest_mem");
    watchdog_cycles = 200000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  local task wait_idle();
    int n;
    n = 0;
    do begin
      @(env.sys.cb);
      n++;
    end while (!mst.idle() && n < 50000);
    void'(ut_dv_report::check(mst.idle(), "selftest_mem: the manager did not finish"));
  endtask

  // Expected word at address a (bytes of the pattern, or of written memory).
  local function logic [DATA_W-1:0] word_at(longint unsigned a);
    logic [DATA_W-1:0] w;
    w = '0;
    for (int l = 0; l < DATA_BYTES; l++) w[8*l+:8] = env.mem.read_byte(a + 64'(l));
    return w;
  endfunction

  local function logic [DATA_W-1:0] pattern_word(longint unsigned a);
    logic [DATA_W-1:0] w;
    w = '0;
    for (int l = 0; l < DATA_BYTES; l++) w[8*l+:8] = ut_mem::pattern(a + 64'(l));
    return w;
  endfunction

  local function void check_read(ut_axi_burst b, longint unsigned base, string what);
    for (int i = 0; i < b.len; i++) begin
      if (b.rdata[i] != pattern_word(base + 64'(i) * wb)) begin
        ut_dv_report::error($sformatf(
                            "selftest_mem: %s beat %0d data differs from the pattern", what, i));
        return;
      end
    end
  endfunction

  virtual task body();
    ut_axi_burst                      b;
    ut_axi_burst                      bs   [$];
    longint unsigned                  a;
    longint unsigned                  t0;
    logic            [    DATA_W-1:0] data [$];
    logic            [DATA_BYTES-1:0] strb [$];
    logic            [    DATA_W-1:0] w0;
    int                               same;
    int                               v0;
    wb                  = 64'(DATA_BYTES);
    cfg                 = new("loopback", DATA_BYTES);
    cfg.max_rd_beats    = 16;
    cfg.max_wr_beats    = 16;
    cfg.rd_latency      = 10;
    cfg.rready_required = 1'b0;
    port                = new(cfg, env.mem, env.lb_axi_vif, env.seed);
    mst                 = new(env.lb_axi_vif, DATA_BYTES, env.seed);
    fork
      port.run();
      mst.run();
    join_none
    a  = data_base(0);

    // reads against the pattern, and the read latency
    t0 = env.now();
    b  = mst.read(0, a, 4, AXI_BURST_INCR);
    wait_idle();
    check_read(b, a, "INCR read");
    void'(ut_dv_report::check(
        b.done_cycle >= t0 + 64'(cfg.rd_latency + 4),
        $sformatf(
            "selftest_mem: 4-beat read done after %0d cycles, latency %0d",
            b.done_cycle - t0,
            cfg.rd_latency)
    ));
    // a shifted read returns other bytes
    w0 = b.rdata[0];
    foreach (bs[i]) bs.delete();
    bs.push_back(mst.read(1, a + wb, 1, AXI_BURST_INCR));
    bs.push_back(mst.read(1, a + 64'(BURST_BYTES), 1, AXI_BURST_INCR));
    bs.push_back(mst.read(1, a + 64'd256, 1, AXI_BURST_INCR));
    bs.push_back(mst.read(1, a + 64'd4096, 1, AXI_BURST_INCR));
    bs.push_back(mst.read(1, a ^ (64'h1 << (ADDR_W - 1)), 1, AXI_BURST_INCR));
    wait_idle();
    foreach (bs[i]) begin
      same = 0;
      for (int l = 0; l < DATA_BYTES; l++) if (bs[i].rdata[0][8*l+:8] == w0[8*l+:8]) same++;
      void'(ut_dv_report::check(
          same * 4 < DATA_BYTES || DATA_BYTES < 16 && same < 3,
          $sformatf(
              "selftest_mem: shifted read %0d equals %0d of %0d bytes", i, same, DATA_BYTES)
      ));
    end

    // out-of-order across IDs, in order per ID, with interleaving
    cfg.rd_latency_jitter = 40;
    cfg.interleave_pct    = 30;
    cfg.ar_stall_pct      = 30;
    mst.done_q.delete();
    bs.delete();
    for (int n = 0; n < 6; n++) begin
      for (int id = 0; id < 4; id++) begin
        bs.push_back(mst.read(id, a + 64'h10000 + 64'(n * 4 + id) * 64'h100, 3, AXI_BURST_INCR));
      end
    end
    wait_idle();
    begin
      int last_seq   [4];
      int inversions;
      foreach (last_seq[i]) last_seq[i] = -1;
      inversions = 0;
      foreach (mst.done_q[i]) begin
        int k;
        k = -1;
        foreach (bs[j]) if (bs[j] == mst.done_q[i]) k = j;
        check_read(mst.done_q[i], a + 64'h10000 + 64'(k) * 64'h100, "reordered read");
        void'(ut_dv_report::check(
            k / 4 > last_seq[k%4],
            $sformatf(
                "selftest_mem: ID %0d returned out of its order", k % 4)
        ));
        last_seq[k%4] = k / 4;
        if (i > 0) begin
          foreach (bs[j]) if (bs[j] == mst.done_q[i-1] && j > k) inversions++;
        end
      end
      void'(ut_dv_report::check(inversions > 0, "selftest_mem: no return out of issue order"));
      void'(ut_dv_report::check(
          port.stats.rd_bursts_per_id[3] == 6,
          $sformatf(
              "selftest_mem: %0d bursts counted for ID 3, expected 6",
              port.stats.rd_bursts_per_id[3])
      ));
      void'(ut_dv_report::check(port.stats.ar_stall_cycles > 0, "selftest_mem: no AR stall"));
    end
    cfg.rd_latency_jitter = 0;
    cfg.interleave_pct    = 0;
    cfg.ar_stall_pct      = 0;

    // write with strobes (unaligned start), read back
    data.delete();
    strb.delete();
    for (int i = 0; i < 3; i++) begin
      data.push_back({DATA_W / 32{32'hC0DE_0000 | 32'(i)}});
      strb.push_back('1);
    end
    strb[0]         = '1 << 5;
    strb[2]         = '1 >> (DATA_BYTES - 3);
    cfg.w_stall_pct = 40;
    b               = mst.write(2, a + 64'h2000 + 64'd5, AXI_BURST_INCR, data, strb);
    wait_idle();
    void'(ut_dv_report::check(b.resp == AXI_RESP_OKAY, "selftest_mem: write not OKAY"));
    for (int i = 0; i < 3; i++) begin
      for (int l = 0; l < DATA_BYTES; l++) begin
        byte unsigned    exp_b;
        longint unsigned ba;
        ba    = a + 64'h2000 + 64'(i) * wb + 64'(l);
        exp_b = strb[i][l] ? data[i][8*l+:8] : ut_mem::pattern(ba);
        if (env.mem.read_byte(ba) != exp_b) begin
          ut_dv_report::error($sformatf(
                              "selftest_mem: byte 0x%0h after the write is 0x%02h, %s",
                              ba,
                              env.mem.read_byte(
                                  ba
                              ),
                              "expected other"
                              ));
        end
      end
    end
    cfg.w_stall_pct = 0;

    // error ranges
    cfg.add_range(a + 64'h3000 + 2 * wb, a + 64'h3000 + 3 * wb - 1, AXI_RESP_SLVERR);
    cfg.add_range(a + 64'h3100, a + 64'h31FF, AXI_RESP_DECERR);
    cfg.add_range(a + 64'h3200, a + 64'h32FF, AXI_RESP_EXOKAY, 1'b1, 1'b0);
    bs.delete();
    bs.push_back(mst.read(0, a + 64'h3000, 4, AXI_BURST_INCR));
    bs.push_back(mst.read(0, a + 64'h3100, 1, AXI_BURST_INCR));
    bs.push_back(mst.read(0, a + 64'h3200, 2, AXI_BURST_INCR));
    data.delete();
    strb.delete();
    data.push_back('1);
    strb.push_back('1);
    b = mst.write(0, a + 64'h3000 + 2 * wb, AXI_BURST_INCR, data, strb);
    bs.push_back(b);
    wait_idle();
    void'(ut_dv_report::check(
        bs[0].rresp[0] == AXI_RESP_OKAY && bs[0].rresp[1] == AXI_RESP_OKAY &&
                              bs[0].rresp[2] == AXI_RESP_SLVERR &&
                              bs[0].rresp[3] == AXI_RESP_OKAY,
        "selftest_mem: SLVERR not on the third beat only"
    ));
    check_read(bs[0], a + 64'h3000, "read with SLVERR beat");
    void'(ut_dv_report::check(bs[1].rresp[0] == AXI_RESP_DECERR, "selftest_mem: no DECERR"));
    void'(ut_dv_report::check(
        bs[2].rresp[0] == AXI_RESP_EXOKAY && bs[2].rresp[1] == AXI_RESP_EXOKAY,
        "selftest_mem: no EXOKAY"
    ));
    void'(ut_dv_report::check(b.resp == AXI_RESP_SLVERR, "selftest_mem: write did not fail"));
    void'(ut_dv_report::check(
        word_at(
            a + 64'h3000 + 2 * wb
        ) == pattern_word(
            a + 64'h3000 + 2 * wb
        ),
        "selftest_mem: failed write was stored"
    ));
    cfg.ranges.delete();

    // keyhole FIFO window: FIXED reads pop successive words, FIXED writes append
    begin
      longint unsigned win;
      longint unsigned back;
      win  = a + 64'h8000;
      back = a + 64'h9000;
      void'(env.mem.add_window(win, win + wb - 1, back, 64 * wb));
      bs.delete();
      bs.push_back(mst.read(0, win, 3, AXI_BURST_FIXED));
      bs.push_back(mst.read(0, win, 2, AXI_BURST_FIXED));
      wait_idle();
      check_read(bs[0], back, "FIXED read of the window");
      check_read(bs[1], back + 3 * wb, "second FIXED read of the window");
      data.delete();
      strb.delete();
      data.push_back({DATA_W / 32{32'h1111_2222}});
      data.push_back({DATA_W / 32{32'h3333_4444}});
      strb.push_back('1);
      strb.push_back('1);
      b = mst.write(0, win, AXI_BURST_FIXED, data, strb);
      wait_idle();
      void'(ut_dv_report::check(
          word_at(
              back
          ) == data[0] && word_at(
              back + wb
          ) == data[1],
          "selftest_mem: FIXED write did not append to the backing range"
      ));
      void'(ut_dv_report::check(port.stats.fixed_rd_bursts == 2, "selftest_mem: FIXED count"));
    end

    // each protocol check fires
    cfg.violation_fatal = 1'b0;
    v0                  = port.stats.violations;
    b                   = mst.read(0, (a | 64'hFFF) - wb + 1, 2, AXI_BURST_INCR);
    wait_idle();
    void'(ut_dv_report::check(
        port.stats.violations == v0 + 1, "selftest_mem: 4 KB crossing not flagged"
    ));
    b = mst.read(0, a, cfg.max_rd_beats + 1, AXI_BURST_INCR);
    wait_idle();
    void'(ut_dv_report::check(
        port.stats.violations == v0 + 2, "selftest_mem: over-length burst not flagged"
    ));
    b = mst.read(0, a + 64'h8000 + 1, 1, AXI_BURST_FIXED);
    wait_idle();
    void'(ut_dv_report::check(
        port.stats.violations == v0 + 3,
        "selftest_mem: FIXED burst off the word address not flagged"
    ));
    mst.w_gap_pct = 60;
    data.delete();
    strb.delete();
    for (int i = 0; i < 8; i++) begin
      data.push_back('0);
      strb.push_back('1);
    end
    for (int n = 0; n < 4 && port.stats.violations == v0 + 3; n++) begin
      b = mst.write(0, a + 64'h4000, AXI_BURST_INCR, data, strb);
      wait_idle();
    end
    void'(ut_dv_report::check(
        port.stats.violations == v0 + 4, "selftest_mem: WVALID gap inside a burst not flagged"
    ));
    mst.w_gap_pct       = 0;
    cfg.rready_required = 1'b1;
    mst.rready_pct      = 30;
    b                   = mst.read(0, a, 8, AXI_BURST_INCR);
    wait_idle();
    void'(ut_dv_report::check(
        port.stats.violations > v0 + 4 && port.stats.rvalid_wait_cycles > 0,
        "selftest_mem: RVALID waiting for RREADY not flagged"
    ));
    cfg.violation_fatal = 1'b1;
    ut_dv_report::info(port.stats.sprint("loopback port"));
  endtask
endclass
