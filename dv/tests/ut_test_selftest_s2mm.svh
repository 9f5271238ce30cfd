// selftest_s2mm: the write-side (S2MM) parts of the bench against cases worked out by hand
// from the specification (the engine stays in reset).
// Ingress source on the loopback bus against the stream sink: a packet held at its pause
// beat until released, an empty last beat and a TKEEP hole arrive as sent (the sink flags
// them as off the packed form, the source announces each once, flush() forgets them).
// Ingress beats: count and keep_err of packed, holed, short and empty beats; the source's
// beat shapes (empty last beat, a TKEEP override, off-rule marking).
// Model: the write burst plan (aligned, unaligned head and tail, 4 KB split, a lower write
// burst limit, 3-D with negative strides, keyhole FIXED bursts at the word address into a
// FIFO window); packet ends (exact fill with TLAST: EOP 1; a packet over two buffers: EOP 0
// then 1; a short packet trims its last burst; an empty last beat after an exact fill ends
// the next buffer with 0 bytes); TKEEP holes and a short beat (STREAM_FORMAT, the bytes
// above the hole lost); the first failing burst's code (SLVERR, EXOKAY, DECERR at the
// first, a middle and the last burst); early codes (zero length, destination beyond the
// address space) take no bytes; drop mode (no buffer: the packet dropped and counted; a
// buffer that fills: the rest of the packet waits, not dropped, and lands in the next
// buffer); misrouted packets (GERR.IN_ROUTE).
// Scoreboards: the model's bursts written as predicted pass, with the record after the
// last B; then each check fires once: a wrong byte, a wrong WSTRB, a wrong address, a
// burst with none expected, a record before its last B, a record in the cycle of its last
// B, a missing burst at the end, a record of a buffer that did not end, the image check.
class ut_test_selftest_s2mm extends ut_test_base;
  ut_model        m;
  ut_axi_port_cfg cfg;
  ut_mem          mem;
  ut_irq_sb       irq;
  ut_cpl_sb       cpl;
  ut_mem_sb       msb;

  localparam longint unsigned W = 64'(DATA_BYTES);
  localparam longint unsigned B = 64'(BURST_BYTES);

  function new(ut_env env);
    super.new(env, "selftest_s2mm");
    watchdog_cycles = 20000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  local task expect_fire(int n_before, string what);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n_before + 1,
        $sformatf(
            "selftest_s2mm: %s: the check fired %0d times, expected once",
            what,
            ut_dv_report::captured - n_before)
    ));
  endtask

  local function void verify(bit cond, string what);
    void'(ut_dv_report::verify(cond, $sformatf("selftest_s2mm: %s", what)));
  endfunction

  // The model ended e with nbytes, EOP and code.
  local function void expect_end(ut_exp_desc e, longint unsigned nbytes, bit eop, err_e err,
                                 string what);
    verify(e.wr_ended && e.rec_bytes == nbytes && e.rec_eop == eop && e.err == err, $sformatf(
           "%s: model %0d bytes EOP %0d code %0d ended %0d, expected %0d bytes EOP %0d code %0d",
           what,
           e.rec_bytes,
           e.rec_eop,
           e.err,
           e.wr_ended,
           nbytes,
           eop,
           err
           ));
  endfunction

  // Bursts of e: AWADDR and bytes as worked out by hand (addr[i], n[i]).
  local function void expect_bursts(ut_exp_desc e, longint unsigned addr[$], int n[$], string what);
    if (e.bursts.size() != addr.size()) begin
      verify(1'b0, $sformatf("%s: %0d bursts, expected %0d", what, e.bursts.size(), addr.size()));
      return;
    end
    foreach (addr[i]) begin
      verify(e.bursts[i].addr == addr[i] && e.bursts[i].fill == n[i], $sformatf(
             "%s: burst %0d at 0x%0h with %0d bytes, expected 0x%0h with %0d",
             what,
             i,
             e.bursts[i].addr,
             e.bursts[i].fill,
             addr[i],
             n[i]
             ));
    end
  endfunction

  // Byte k of burst i of e, and burst i itself.
  local function byte unsigned bb(ut_exp_desc e, int i, int k);
    ut_exp_wburst x;
    x = e.bursts[i];
    return x.data[k];
  endfunction

  local function ut_exp_wburst bu(ut_exp_desc e, int i);
    return e.bursts[i];
  endfunction

  // The memory port commits the bytes of e's bursts (before it tells its observers).
  local function void commit(ut_exp_desc e);
    ut_exp_wburst x;
    foreach (e.bursts[i]) begin
      x = e.bursts[i];
      for (int k = 0; k < x.fill; k++) mem.write_byte(x.byte_addr(mem, k), x.data[k]);
    end
  endfunction

  local function ut_desc rx(longint unsigned dst, longint unsigned len, int y = 1, int z = 1,
                            int ys = 0, int zs = 0, bit kh = 1'b0);
    ut_desc d;
    d          = s2mm_desc(dst, len, y, z, ys, zs, kh);
    d.user_tag = 32'h5200_0000 | 32'(len);
    return d;
  endfunction

  local function ut_axis_pkt pkt(int t, int n, byte unsigned first = 8'h10);
    ut_axis_pkt p;
    p = new(t);
    for (int i = 0; i < n; i++) p.data.push_back(byte'(first + i));
    return p;
  endfunction

  // The write burst x as the engine should send it on the data port.
  local function ut_axi_burst as_axi(ut_exp_wburst x, longint unsigned cycle);
    ut_axi_burst              b;
    logic        [DATA_W-1:0] d;
    int                       bt;
    int                       ln;
    b             = new();
    b.is_write    = 1'b1;
    b.id          = AXI_ID_W'(x.chan);
    b.addr        = x.addr;
    b.len         = x.beats();
    b.size        = 3'($clog2(DATA_BYTES));
    b.burst       = x.fixed ? AXI_BURST_FIXED : AXI_BURST_INCR;
    b.cache       = x.cache;
    b.prot        = x.prot;
    b.qos         = x.qos;
    b.resp        = x.resp;
    b.valid_cycle = cycle;
    b.seq         = x.seq;
    for (int k = 0; k < b.len; k++) begin
      b.wstrb.push_back(x.strb(k));
      b.wdata.push_back('0);
    end
    for (int i = 0; i < x.fill; i++) begin
      x.place(i, bt, ln);
      d           = b.wdata[bt];
      d[8*ln+:8]  = x.data[i];
      b.wdata[bt] = d;
    end
    return b;
  endfunction

  // A descriptor-port write of the record of e, AWVALID in cycle t.
  local function ut_axi_burst rec_of(ut_exp_desc e, longint unsigned t);
    ut_cpl_rec                 r;
    ut_axi_burst               b;
    byte unsigned              rb[16];
    logic         [DATA_W-1:0] w;
    r = e.rec();
    r.to_bytes(rb);
    b             = new();
    b.is_write    = 1'b1;
    b.addr        = m.ch[e.chan].cpl_base + 64'(16 * e.index);
    b.len         = 16 / DESC_STRB_W;
    b.burst       = AXI_BURST_INCR;
    b.resp        = AXI_RESP_OKAY;
    b.valid_cycle = t;
    for (int i = 0; i < b.len; i++) begin
      w = '0;
      for (int l = 0; l < DESC_STRB_W; l++) w[8*l+:8] = rb[i*DESC_STRB_W+l];
      b.wdata.push_back(w);
      b.wstrb.push_back(DATA_BYTES'({DESC_STRB_W{1'b1}}));
    end
    return b;
  endfunction

  // The source's packet shapes on the loopback bus.
  local task loopback_source();
    ut_axis_source  src;
    ut_axis_sink    snk;
    ut_axis_collect col;
    ut_axis_pkt     p;
    int             tok0;
    src = new("loopback source", env.lb_axis_vif, env.seed);
    snk = new("loopback sink", env.lb_axis_vif, env.seed);
    col = new();
    snk.add_observer(col);
    snk.violation_fatal = 1'b0;
    src.announce        = 1'b1;
    tok0                = ut_axis_source::off_rule_tokens;
    fork
      src.run();
      snk.run();
    join_none
    // held at beat 1 until released
    p            = pkt(2, int'(2 * W) + 3);
    p.pause_beat = 1;
    src.send(p);
    env.wait_cycles(60);
    verify(snk.beats == 1 && src.current() == p && src.current_beat() == 1, $sformatf(
           "pause: %0d beats passed before the release", snk.beats));
    p.released = 1'b1;
    while (col.pkts < 1) env.wait_cycles(1);
    verify(col.got[2][0].data == p.data && p.done && snk.violations == 0,
           "the released packet did not arrive whole");
    // an empty last beat and a hole: flagged by the sink, announced by the source
    p            = pkt(3, int'(W));
    p.empty_last = 1'b1;
    src.send(p);
    p           = pkt(3, int'(2 * W));
    p.keep_beat = 0;
    p.keep_val  = ~(STREAM_W / 8)'(2);
    src.send(p);
    while (src.sent_q.size() < 3) env.wait_cycles(1);
    env.wait_cycles(4);
    verify(
        snk.violations == 2 && ut_axis_source::off_rule_tokens == tok0 + 2 &&
           col.got[3].size() >= 1 && col.got[3][0].data.size() == int'(W),
        $sformatf(
        "off-rule beats: %0d flagged, %0d announced",
        snk.violations,
        ut_axis_source::off_rule_tokens - tok0
        ));
    src.flush();
    verify(ut_axis_source::off_rule_tokens == 0 && src.idle(), "flush");
  endtask

  // Channel c starts over (model, scoreboards).
  local function void fresh(int c);
    m.flush(c);
    msb.flush_chan(c);
    cpl.flush(c);
    irq.flush(c);
    m.ch[c].dir       = DIR_S2MM;
    m.ch[c].drop_mode = 1'b0;
  endfunction

  virtual task body();
    ut_exp_desc                       e0;
    ut_exp_desc                       e1;
    ut_exp_desc                       e2;
    ut_axis_pkt                       p;
    ut_in_beat                        ib;
    ut_axi_burst                      ab;
    ut_axi_burst                      bs   [$];
    logic            [  STREAM_W-1:0] sd;
    logic            [STREAM_W/8-1:0] sk;
    bit                               sl;
    longint unsigned                  a;
    longint unsigned                  lim;
    longint unsigned                  top;
    longint unsigned                  win;
    longint unsigned                  back;
    longint unsigned                  addr [$];
    int                               n    [$];
    int                               n0;
    int                               idx;
    mem = new();
    cfg = new("data", DATA_BYTES);
    m   = new(mem, cfg);
    irq = new(m);
    cpl = new(m, irq);
    msb = new(m, mem);
    for (int c = 0; c < NUM_CH; c++) begin
      m.ch[c].ring_log2   = 4;
      m.ch[c].cpl_base    = 64'h0030_0000 + 64'(c) * 64'h1000;
      m.ch[c].cont_on_err = 1'b1;
      m.ch[c].dir         = DIR_S2MM;
    end
    a   = dst_base(0);  // 4 KB aligned
    top = (64'h1 << ADDR_W) - 1;
    lim = B;
    idx = 0;

    // ---------------------------------------------------------------- ingress beats
    ib  = ut_in_beat::from_stream('0, '1, 1'b0);
    verify(ib.count == int'(W) && !ib.keep_err, "full beat");
    ib = ut_in_beat::from_stream('0, (STREAM_W / 8)'(3), 1'b1);
    verify(ib.count == 2 && !ib.keep_err, "packed last beat of 2 bytes");
    ib = ut_in_beat::from_stream('0, '0, 1'b1);
    verify(ib.count == 0 && !ib.keep_err && ib.last, "empty last beat");
    ib = ut_in_beat::from_stream('0, (STREAM_W / 8)'(5), 1'b1);
    verify(ib.count == 1 && ib.keep_err, "hole on the last beat");
    ib = ut_in_beat::from_stream('0, (STREAM_W / 8)'(7), 1'b0);
    verify(ib.count == 3 && ib.keep_err, "short beat before TLAST");
    ib = ut_in_beat::from_stream('0, ~(STREAM_W / 8)'(1), 1'b0);
    verify(ib.count == 0 && ib.keep_err, "lane 0 off before TLAST");
    p            = pkt(0, int'(W));
    p.empty_last = 1'b1;
    p.beat_of(1, sd, sk, sl);
    verify(p.num_beats() == 2 && sk == '0 && sl && p.off_rule(1) && !p.off_rule(0),
           "empty last beat of the source");
    p           = pkt(0, int'(2 * W) + 3);
    p.keep_beat = 1;
    p.keep_val  = ~(STREAM_W / 8)'(2);
    p.beat_of(1, sd, sk, sl);
    verify(p.num_beats() == 3 && sk == ~(STREAM_W / 8)'(2) && !sl && p.off_rule(1) && !p.off_rule(2
           ) && sd[7:0] == byte'(8'h10 + W), "TKEEP override of one beat");

    // ---------------------------------------------------------------- plans and ends
    // aligned, three bursts, exact fill with TLAST
    e0 = m.predict(0, idx++, 1'b1, rx(a, 3 * B));
    m.ingress_packet(pkt(0, int'(3 * B)));
    expect_end(e0, 3 * B, 1'b1, ERR_OK, "aligned exact fill");
    expect_bursts(e0, '{a, a + B, a + 2 * B}, '{int'(B), int'(B), int'(B)}, "aligned bursts");
    // unaligned head and tail
    e0 = m.predict(0, idx++, 1'b1, rx(a + 64'h1_0000 + 5, 2 * B));
    m.ingress_packet(pkt(0, int'(2 * B)));
    expect_end(e0, 2 * B, 1'b1, ERR_OK, "unaligned");
    expect_bursts(e0, '{a + 64'h1_0000 + 5, a + 64'h1_0000 + B, a + 64'h1_0000 + 2 * B},
                  '{int'(B) - 5, int'(B), 5}, "unaligned bursts");
    // a 4 KB boundary inside the first burst's reach
    e0 = m.predict(0, idx++, 1'b1, rx(a + 64'h2_0000 + 4096 - W - 7, 3 * W));
    m.ingress_packet(pkt(0, int'(3 * W)));
    expect_bursts(e0, '{a + 64'h2_0000 + 4096 - W - 7, a + 64'h2_0000 + 4096},
                  '{int'(W) + 7, int'(2 * W) - 7}, "4 KB split");
    // a lower write burst limit (one beat)
    m.max_wr_log2 = 0;
    e0            = m.predict(0, idx++, 1'b1, rx(a + 64'h3_0000 + 1, 2 * W));
    m.ingress_packet(pkt(0, int'(2 * W)));
    expect_bursts(e0, '{a + 64'h3_0000 + 1, a + 64'h3_0000 + W, a + 64'h3_0000 + 2 * W},
                  '{int'(W) - 1, int'(W), 1}, "one-beat burst limit");
    m.max_wr_log2 = $clog2(BURST_BEATS);
    // 3-D: 2 planes of 2 rows of 3 bytes, negative strides: rows at +0, -256, planes -4096
    e0 = m.predict(0, idx++, 1'b1, rx(a + 64'h4_0000 + 64'h2000 + 9, 3, 2, 2, -256, -4096));
    m.ingress_packet(pkt(0, 12));
    a = a + 64'h4_0000 + 64'h2000 + 9;
    expect_bursts(e0, '{a, a - 256, a - 4096, a - 4096 - 256}, '{3, 3, 3, 3}, "3-D rows");
    verify(bb(e0, 2, 0) == 8'h16, "3-D byte order (plane 1 starts with byte 6)");
    a    = dst_base(0);
    // keyhole destination: FIXED at the word address, bytes from lane 0, into a window
    win  = a + 64'h5_0000;
    back = a + 64'h6_0000;
    void'(mem.add_window(win, win + W - 1, back, 64'h1_0000));
    e0 = m.predict(0, idx++, 1'b1, rx(win + 3, B + 3, 1, 1, 0, 0, 1'b1));
    m.ingress_packet(pkt(0, int'(B + 3)));
    expect_bursts(e0, '{win, win}, '{int'(B), 3}, "keyhole bursts");
    verify(bu(e0, 0).fixed && bu(e0, 0).beats() == BURST_BEATS && bu(e0, 1).beats() == 1 && bu(e0, 1
           ).strb(0) == DATA_BYTES'(7) && bu(e0, 1).byte_addr(mem, 0) == back + B,
           "keyhole beats, lanes and window bytes");
    // a packet over two buffers; a short packet; an empty last beat after an exact fill
    e0 = m.predict(0, idx++, 1'b1, rx(a + 64'h7_0000, 100));
    e1 = m.predict(0, idx++, 1'b1, rx(a + 64'h7_1000, 100));
    m.ingress_packet(pkt(0, 150));
    expect_end(e0, 100, 1'b0, ERR_OK, "buffer filled first");
    expect_end(e1, 50, 1'b1, ERR_OK, "packet ended in the next buffer");
    verify(bb(e1, 0, 0) == 8'h10 + 100, "the packet continues in the next buffer");
    e0           = m.predict(0, idx++, 1'b1, rx(a + 64'h8_0000, 3 * W));
    e1           = m.predict(0, idx++, 1'b1, rx(a + 64'h8_1000, 3 * W));
    p            = pkt(0, int'(W));
    p.empty_last = 1'b1;
    m.ingress_packet(p);
    m.ingress_packet(pkt(0, int'(W) + 1));
    expect_end(e0, W, 1'b1, ERR_OK, "empty last beat ends a buffer with bytes");
    expect_end(e1, W + 1, 1'b1, ERR_OK, "short packet");
    verify(e1.bursts.size() == 1 && bu(e1, 0).beats() == 2, "short packet trims its burst");
    e0           = m.predict(0, idx++, 1'b1, rx(a + 64'h9_0000, 2 * W));
    e1           = m.predict(0, idx++, 1'b1, rx(a + 64'h9_1000, 2 * W));
    p            = pkt(0, int'(2 * W));
    p.empty_last = 1'b1;
    m.ingress_packet(p);
    expect_end(e0, 2 * W, 1'b0, ERR_OK, "exact fill without TLAST");
    expect_end(e1, 0, 1'b1, ERR_OK, "empty last beat alone: 0 bytes, EOP 1");
    // TKEEP hole: lanes above the hole lost, STREAM_FORMAT; a short beat likewise
    e0          = m.predict(0, idx++, 1'b1, rx(a + 64'hA_0000, 4 * W));
    p           = pkt(0, int'(3 * W));
    p.keep_beat = 1;
    p.keep_val  = ~(STREAM_W / 8)'(4);  // lane 2 off: 2 bytes of beat 1 pass
    m.ingress_packet(p);
    expect_end(e0, 2 * W + 2, 1'b1, ERR_STREAM_FORMAT, "TKEEP hole");
    verify(bb(e0, 0, int'(W) + 2) == byte'(8'h10 + 2 * W), "bytes above a hole lost");
    e0          = m.predict(0, idx++, 1'b1, rx(a + 64'hB_0000, 4 * W));
    p           = pkt(0, int'(3 * W));
    p.keep_beat = 0;
    p.keep_val  = (STREAM_W / 8)'(1);  // one byte, no TLAST
    m.ingress_packet(p);
    expect_end(e0, 2 * W + 1, 1'b1, ERR_STREAM_FORMAT, "short beat before TLAST");

    // ---------------------------------------------------------------- response codes
    a = dst_base(1);
    fresh(1);
    cfg.add_range(a + B + W, a + B + W, AXI_RESP_SLVERR, 1'b0, 1'b1);  // middle burst
    e0 = m.predict(1, 0, 1'b1, rx(a, 3 * B));
    m.ingress_packet(pkt(1, int'(3 * B)));
    expect_end(e0, 3 * B, 1'b1, ERR_WR_SLAVE, "SLVERR in the middle burst");
    cfg.add_range(a + 64'h1_0000, a + 64'h1_0000, AXI_RESP_DECERR, 1'b0, 1'b1);  // first
    cfg.add_range(a + 64'h1_0000 + 2 * B, a + 64'h1_0000 + 2 * B, AXI_RESP_SLVERR, 1'b0, 1'b1);
    e0 = m.predict(1, 1, 1'b1, rx(a + 64'h1_0000, 3 * B));
    m.ingress_packet(pkt(1, int'(3 * B)));
    expect_end(e0, 3 * B, 1'b1, ERR_WR_DECODE, "DECERR first, SLVERR last: the first decides");
    cfg.add_range(a + 64'h2_0000 + 2 * B, a + 64'h2_0000 + 2 * B, AXI_RESP_EXOKAY, 1'b0, 1'b1);
    e0 = m.predict(1, 2, 1'b1, rx(a + 64'h2_0000, 3 * B));
    m.ingress_packet(pkt(1, int'(2 * B + 1)));
    expect_end(e0, 2 * B + 1, 1'b1, ERR_WR_SLAVE, "EXOKAY in the trimmed last burst");
    verify(bu(e0, 2).committed(), "EXOKAY commits");
    e0 = m.predict(1, 3, 1'b1, rx(a + 64'h2_0000 + 2 * B - 1, 2));  // one byte before
    m.ingress_packet(pkt(1, 1));
    expect_end(e0, 1, 1'b1, ERR_OK, "a burst ending before the range is OKAY");
    cfg.ranges.delete();
    // early codes take no bytes: the packet goes to the next buffer
    e0 = m.predict(1, 4, 1'b1, rx(a, 0));
    e1 = m.predict(1, 5, 1'b1, rx(top - 10, 16));
    e2 = m.predict(1, 6, 1'b1, rx(a + 64'h3_0000, 16));
    m.ingress_packet(pkt(1, 8));
    verify(
        e0.err == ERR_INTERNAL && e1.err == ERR_WR_DECODE && !e0.wr && !e1.wr &&
           e0.rec().eop && e0.rec().bytes == 0,
        "early codes of S2MM buffers");
    expect_end(e2, 8, 1'b1, ERR_OK, "the packet skips early-coded buffers");
    e0 = m.predict(1, 7, 1'b1, rx(64'h105, 3 * W, 2, 1, -512, 0));
    verify(e0.err == ERR_WR_DECODE, "a negative stride below address 0");

    // ---------------------------------------------------------------- drops and routing
    fresh(1);
    m.ch[1].drop_mode = 1'b1;
    n0                = m.ch[1].drops_expected;
    m.ingress_packet(pkt(1, int'(3 * W)));
    verify(m.ch[1].drops_expected == n0 + 3, "drop mode with no buffer: every beat dropped");
    e0 = m.predict(1, 0, 1'b1, rx(a + 64'h4_0000, 2 * W));
    m.ingress_packet(pkt(1, int'(4 * W) + 1));
    expect_end(e0, 2 * W, 1'b0, ERR_OK, "drop mode: the buffer fills");
    verify(m.ch[1].drops_expected == n0 + 3 && m.ch[1].in_q.size() == 3,
           "drop mode: a packet begun in a buffer is not cut, its rest waits");
    e1 = m.predict(1, 1, 1'b1, rx(a + 64'h5_0000, 4 * W));
    expect_end(e1, 2 * W + 1, 1'b1, ERR_OK, "drop mode: the next buffer takes the rest");
    verify(m.ch[1].drops_expected == n0 + 3 && m.ch[1].in_q.size() == 0,
           "drop mode: the rest of the packet placed, nothing dropped");
    m.ch[1].drop_mode = 1'b0;
    n0                = m.route_errs;
    m.ch[0].dir       = DIR_MM2S;
    m.ingress_packet(pkt(0, 5));
    if (NUM_CH < 16) m.ingress_packet(pkt(NUM_CH, 5));
    verify(m.route_errs == n0 + ((NUM_CH < 16) ? 2 : 1), "misrouted packets counted");
    m.ch[0].dir = DIR_S2MM;

    // ---------------------------------------------------------------- scoreboards
    fresh(0);
    fresh(1);
    ut_dv_report::capture = 1'b1;
    fresh(2 % NUM_CH);
    a  = dst_base(0) + 64'h10_0000 + 3;
    e0 = m.predict(2 % NUM_CH, 0, 1'b1, rx(a, 2 * B));
    m.ingress_packet(pkt(2 % NUM_CH, int'(B) + 9));
    bs.delete();
    foreach (e0.bursts[i]) bs.push_back(as_axi(e0.bursts[i], 100 + 64'(i)));
    n0 = ut_dv_report::captured;
    commit(e0);
    foreach (bs[i]) msb.write_done("data", bs[i], 110);
    msb.b_done("data", bs[0], 120);
    cpl.write_done("desc", rec_of(e0, 125), 125);
    expect_fire(n0, "record before the last B");
    fresh(2 % NUM_CH);
    e0 = m.predict(2 % NUM_CH, 1, 1'b1, rx(a + 64'h1_0000, 2 * B));
    m.ingress_packet(pkt(2 % NUM_CH, int'(B) + 9));
    bs.delete();
    foreach (e0.bursts[i]) bs.push_back(as_axi(e0.bursts[i], 200));
    n0 = ut_dv_report::captured;
    n.delete();
    n.push_back(msb.bursts_ok);
    commit(e0);
    foreach (bs[i]) msb.write_done("data", bs[i], 210);
    foreach (bs[i]) msb.b_done("data", bs[i], 220 + 64'(i));
    cpl.write_done("desc", rec_of(e0, 224), 224);
    msb.end_check();
    verify(
        ut_dv_report::captured == n0 && e0.wr_done && cpl.wr_latency[2%NUM_CH].size() == 1 &&
           cpl.wr_latency[2%NUM_CH][0] == 3 && msb.bursts_ok == n[0] + 2,
        $sformatf(
        "bursts, B and record as predicted did not pass (%0d fired, done %0d, %0d ok)",
        ut_dv_report::captured - n0,
        e0.wr_done,
        msb.bursts_ok - n[0]
        ));
    // record in the cycle of its last B
    e0 = m.predict(2 % NUM_CH, 2, 1'b1, rx(a + 64'h2_0000, W));
    m.ingress_packet(pkt(2 % NUM_CH, 4));
    ab = as_axi(e0.bursts[0], 300);
    msb.write_done("data", ab, 301);
    msb.b_done("data", ab, 305);
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_of(e0, 305), 305);
    expect_fire(n0, "record in the cycle of its last B");
    // wrong byte, wrong strobe, wrong address
    for (int f = 0; f < 3; f++) begin
      e0 = m.predict(2 % NUM_CH, 3 + f, 1'b1, rx(a + 64'h3_0000 + 64'(f) * 64'h1000, W));
      m.ingress_packet(pkt(2 % NUM_CH, 5));
      ab = as_axi(e0.bursts[0], 400);
      case (f)
        0:       ab.wdata[0][8*((a+64'h3_0000)%W)+:8] = ~ab.wdata[0][8*((a+64'h3_0000)%W)+:8];
        1:       ab.wstrb[0] = ab.wstrb[0] | (ab.wstrb[0] >> 1);
        default: ab.addr = ab.addr + 1;
      endcase
      n0 = ut_dv_report::captured;
      msb.write_done("data", ab, 401);
      expect_fire(n0,
                  (f == 0) ? "wrong byte" : (f == 1) ? "WSTRB beyond the bytes" : "wrong AWADDR");
      msb.b_done("data", ab, 402);
    end
    // a burst with none expected
    n0 = ut_dv_report::captured;
    msb.write_done("data", ab, 410);
    expect_fire(n0, "burst with none expected");
    msb.b_done("data", ab, 411);
    // a missing burst at the end
    fresh(2 % NUM_CH);
    e0 = m.predict(2 % NUM_CH, 0, 1'b1, rx(a + 64'h4_0000, W));
    m.ingress_packet(pkt(2 % NUM_CH, 5));
    n0 = ut_dv_report::captured;
    msb.end_check();
    expect_fire(n0, "missing burst");
    // a record of a buffer that did not end, without a halt
    fresh(2 % NUM_CH);
    e0 = m.predict(2 % NUM_CH, 0, 1'b1, rx(a + 64'h5_0000, W));
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_of(e0, 500), 500);
    expect_fire(n0, "record of a buffer without its packet end");
    // after a halt it is the null end, and the buffer takes no bytes later
    e0 = m.predict(2 % NUM_CH, 1, 1'b1, rx(a + 64'h6_0000, W));
    m.halt(2 % NUM_CH);
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_of(e0, 510), 510);
    m.start(2 % NUM_CH);
    m.ingress_packet(pkt(2 % NUM_CH, 5));
    verify(
        ut_dv_report::captured == n0 && e0.wr_ended && e0.rec_bytes == 0 &&
            m.ch[2%NUM_CH].in_q.size() == 1,
        "the halt's null end of a buffer was not taken");
    // image check: a committed burst's byte changed afterwards
    fresh(2 % NUM_CH);
    m.ch[2%NUM_CH].in_q.delete();
    e0 = m.predict(2 % NUM_CH, 0, 1'b1, rx(a + 64'h7_0000, W));
    m.ingress_packet(pkt(2 % NUM_CH, 5));
    ab = as_axi(e0.bursts[0], 600);
    commit(e0);
    msb.write_done("data", ab, 601);
    msb.b_done("data", ab, 602);
    mem.write_byte(a + 64'h7_0000 + 2, ~bb(e0, 0, 2));
    n0 = ut_dv_report::captured;
    msb.image_check();
    expect_fire(n0, "memory image");
    ut_dv_report::capture = 1'b0;
  endtask
endclass
