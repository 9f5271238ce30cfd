// selftest_sb: the scoreboards fed with hand-made beats and writes (the engine stays in
// reset). A correct packet and correct records pass; then each check is shown to fire once:
// a wrong byte, a beat with nothing expected, an early TLAST, a record before its last
// egress byte, a record in the cycle of that byte, a wrong record field, a write outside
// every ring, a data-port write with no write expected, a missing record at the end, a
// wrong MSI word; after a halt an early TLAST at a descriptor boundary is accepted and a
// record of a descriptor whose bytes were not sent is flagged; after a drain a null close
// of the open packet is accepted as its prefix, and a null close without a drain or with no
// packet open, a byte after the close, a record of the cut descriptor and a packet left
// open are flagged.
class ut_test_selftest_sb extends ut_test_base;
  ut_model     m;
  ut_egress_sb eg;
  ut_cpl_sb    cpl;
  ut_irq_sb    irq;
  ut_mem_sb    msb;
  ut_mem       mem;

  function new(ut_env env);
    super.new(env, "selftest_sb");
    watchdog_cycles = 20000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  // Send bytes as beats of channel c (TLAST on the last when last is set).
  local function void send(int c, byte unsigned bytes[$], bit last, longint unsigned cycle);
    logic [  STREAM_W-1:0] data;
    logic [STREAM_W/8-1:0] keep;
    int                    off;
    off = 0;
    while (off < bytes.size()) begin
      data = '0;
      keep = '0;
      for (int l = 0; l < STREAM_W / 8 && off + l < bytes.size(); l++) begin
        data[8*l+:8] = bytes[off+l];
        keep[l]      = 1'b1;
      end
      off += STREAM_W / 8;
      eg.beat("egress", c, data, keep, last && off >= bytes.size(), cycle);
    end
  endfunction

  local function void pattern_bytes(longint unsigned a, int n, ref byte unsigned q[$]);
    for (int i = 0; i < n; i++) q.push_back(ut_mem::pattern(a + 64'(i)));
  endfunction

  // A descriptor-port write of one record.
  local function ut_axi_burst rec_write(int c, int idx, longint unsigned nbytes, bit phase, bit eop,
                                        bit [3:0] err, bit [31:0] tag,
                                        longint unsigned valid_cycle);
    ut_cpl_rec                 r;
    ut_axi_burst               b;
    byte unsigned              rb[16];
    logic         [DATA_W-1:0] w;
    r            = new();
    r.bytes      = nbytes;
    r.phase      = phase;
    r.eop        = eop;
    r.err        = err;
    r.desc_index = 16'(idx);
    r.user_tag   = tag;
    r.to_bytes(rb);
    b             = new();
    b.is_write    = 1'b1;
    b.addr        = m.ch[c].cpl_base + 64'(16 * idx);
    b.len         = 16 / DESC_STRB_W;
    b.burst       = AXI_BURST_INCR;
    b.resp        = AXI_RESP_OKAY;
    b.valid_cycle = valid_cycle;
    for (int i = 0; i < b.len; i++) begin
      w = '0;
      for (int l = 0; l < DESC_STRB_W; l++) w[8*l+:8] = rb[i*DESC_STRB_W+l];
      b.wdata.push_back(w);
      b.wstrb.push_back(DATA_BYTES'({DESC_STRB_W{1'b1}}));
    end
    return b;
  endfunction

  // Channel 1 starts over (model and scoreboards).
  local function void fresh();
    m.flush(1);
    eg.flush(1);
    cpl.flush(1);
    irq.flush(1);
  endfunction

  local task expect_fire(int n_before, string what);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n_before + 1,
        $sformatf(
            "selftest_sb: %s: the check fired %0d times, expected once",
            what,
            ut_dv_report::captured - n_before)
    ));
  endtask

  virtual task body();
    ut_exp_desc      e0;
    ut_exp_desc      e1;
    ut_axi_burst     b;
    ut_axi_port_cfg  cfg;
    byte unsigned    q   [$];
    longint unsigned a;
    int              n0;
    mem = new();
    cfg = new("data", DATA_BYTES);
    m   = new(mem, cfg);
    irq = new(m);
    eg  = new(m);
    cpl = new(m, irq);
    msb = new();
    for (int c = 0; c < NUM_CH; c++) begin
      m.ch[c].ring_log2   = 4;
      m.ch[c].cpl_base    = 64'h0030_0000 + 64'(c) * 64'h1000;
      m.ch[c].cont_on_err = 1'b1;
    end
    a = data_base(0);

    // a correct two-descriptor packet and its records
    e0 = m.predict(0, 0, 1'b1, ut_desc::make(a + 64'd3, 10, 1'b1, 1'b0, 32'h11));
    e1 = m.predict(0, 1, 1'b1, ut_desc::make(a + 64'h100, 64'(DATA_BYTES + 3), 1'b0, 1'b1, 32'h22));
    q.delete();
    pattern_bytes(a + 64'd3, 10, q);
    pattern_bytes(a + 64'h100, DATA_BYTES + 3, q);
    send(0, q, 1'b1, 100);
    cpl.write_done("desc", rec_write(0, 0, 10, 1'b1, 1'b0, 4'd0, 32'h11, 101), 101);
    cpl.write_done("desc", rec_write(0, 1, 64'(DATA_BYTES + 3), 1'b1, 1'b1, 4'd0, 32'h22, 103),
                   103);
    void'(ut_dv_report::verify(
        ut_dv_report::errors == 0 && m.ch[0].exp_q.size() == 0 &&
                              m.ch[0].pkt_q.size() == 0 && eg.pkts_ok[0] == 1,
        "selftest_sb: a correct packet and its records did not pass"
    ));
    ut_dv_report::capture = 1'b1;

    // wrong byte
    e0                    = m.predict(0, 2, 1'b1, ut_desc::make(a + 64'h200, 5));
    q.delete();
    pattern_bytes(a + 64'h200, 5, q);
    q[2] = ~q[2];
    n0   = ut_dv_report::captured;
    send(0, q, 1'b1, 200);
    expect_fire(n0, "wrong byte");
    // beat with nothing expected
    n0 = ut_dv_report::captured;
    send(1, q, 1'b1, 210);
    expect_fire(n0, "unexpected beat");
    // early TLAST in strict mode
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a + 64'h300, 20));
    q.delete();
    pattern_bytes(a + 64'h300, 12, q);
    n0 = ut_dv_report::captured;
    send(1, q, 1'b1, 220);
    expect_fire(n0, "early TLAST");
    // record before the last egress byte
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a + 64'h400, 3));
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_write(1, 0, 3, 1'b1, 1'b1, 4'd0, e0.d.user_tag, 300), 300);
    expect_fire(n0, "record before the egress byte");
    // record in the cycle of the last egress byte
    fresh();
    e0 = m.predict(1, 1, 1'b1, ut_desc::make(a + 64'h400, 3));
    q.delete();
    pattern_bytes(a + 64'h400, 3, q);
    send(1, q, 1'b1, 310);
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_write(1, 1, 3, 1'b1, 1'b1, 4'd0, e0.d.user_tag, 310), 310);
    expect_fire(n0, "record in the cycle of the egress byte");
    // wrong record field (error code)
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a, 0));
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_write(1, 0, 0, 1'b1, 1'b1, 4'd2, e0.d.user_tag, 320), 320);
    expect_fire(n0, "wrong record code");
    // write outside every ring
    b      = rec_write(1, 0, 0, 1'b1, 1'b1, 4'd3, 32'h0, 330);
    b.addr = 64'h0800_0000;
    n0     = ut_dv_report::captured;
    cpl.write_done("desc", b, 330);
    expect_fire(n0, "write outside the rings");
    // data-port write with no write expected
    b.addr = a;
    n0     = ut_dv_report::captured;
    msb.write_done("data", b, 340);
    expect_fire(n0, "unexpected data-port write");
    // missing record at the end
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a, 0));
    n0 = ut_dv_report::captured;
    cpl.end_check(1);
    expect_fire(n0, "missing record");
    // MSI word
    fresh();
    m.ch[1].msi_en     = 1'b1;
    m.ch[1].msi_addr   = 64'h003F_0070;
    m.ch[1].msi_data   = 32'hCAFE_0007;
    m.ch[1].coal_timer = 1;
    b                  = rec_write(1, 0, 0, 1'b0, 1'b0, 4'd0, 32'h0, 350);
    b.addr             = 64'h003F_0070;
    b.len              = 1;
    b.wdata.delete();
    b.wstrb.delete();
    b.wdata.push_back(DATA_W'(32'hCAFE_0008));
    b.wstrb.push_back(DATA_BYTES'(4'hF));
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", b, 350);
    expect_fire(n0, "wrong MSI data");
    m.ch[1].msi_en = 1'b0;

    // halt: a packet closed at a descriptor boundary, a record of an unsent descriptor
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a + 64'h800, 7, 1'b1, 1'b0));
    e1 = m.predict(1, 1, 1'b1, ut_desc::make(a + 64'h900, 9, 1'b0, 1'b1));
    m.halt(1);
    q.delete();
    pattern_bytes(a + 64'h800, 7, q);
    n0 = ut_dv_report::captured;
    send(1, q, 1'b1, 400);
    cpl.write_done("desc", rec_write(1, 0, 7, 1'b1, 1'b0, 4'd0, e0.d.user_tag, 402), 402);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n0 && m.ch[1].cut,
        "selftest_sb: the closing beat after a halt was not accepted"
    ));
    n0 = ut_dv_report::captured;
    cpl.end_check(1);
    eg.end_check(1);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n0, "selftest_sb: the halted channel failed its end check"
    ));
    cpl.write_done("desc", rec_write(1, 1, 9, 1'b1, 1'b0, 4'd0, e1.d.user_tag, 404), 404);
    void'(ut_dv_report::verify(
        ut_dv_report::captured >= n0 + 1,
        "selftest_sb: a record of an unsent descriptor was not flagged"
    ));

    // drain: a packet open at the drain and closed by a null beat is taken as a prefix and
    // retired; a null close without a drain, a byte after the close, a record of the cut
    // descriptor, a null close with no packet open and a packet left open are flagged
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a + 64'hA00, 64'(3 * DATA_BYTES + 5)));
    e1 = m.predict(1, 1, 1'b1, ut_desc::make(a + 64'hC00, 9));
    q.delete();
    pattern_bytes(a + 64'hA00, 2 * DATA_BYTES, q);
    n0 = ut_dv_report::captured;
    send(1, q, 1'b0, 500);
    eg.beat("egress", 1, '0, '0, 1'b1, 502);
    expect_fire(n0, "null close without a drain");
    m.drain(1);
    n0 = ut_dv_report::captured;
    eg.beat("egress", 1, '0, '0, 1'b1, 504);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n0 && m.ch[1].cut && m.ch[1].pkt_q.size() == 0 &&
                              eg.null_closes[1] == 1 && eg.open_bytes(
            1
        ) == 0,
        "selftest_sb: the null close of a drained packet was not taken as its prefix"
    ));
    eg.end_check(1);
    void'(ut_dv_report::verify(
        ut_dv_report::captured == n0, "selftest_sb: the drained channel failed its end check"
    ));
    q.delete();
    pattern_bytes(a + 64'hA00 + 64'(2 * DATA_BYTES), 1, q);
    send(1, q, 1'b1, 506);
    expect_fire(n0, "a byte after the null close");
    n0 = ut_dv_report::captured;
    cpl.write_done("desc", rec_write(
                   1, 0, 64'(3 * DATA_BYTES + 5), 1'b1, 1'b1, 4'd0, e0.d.user_tag, 508), 508);
    void'(ut_dv_report::verify(
        ut_dv_report::captured >= n0 + 1,
        "selftest_sb: a record of a descriptor cut by the drain was not flagged"
    ));
    fresh();
    e0 = m.predict(1, 0, 1'b1, ut_desc::make(a + 64'hE00, 64'(2 * DATA_BYTES)));
    m.drain(1);
    n0 = ut_dv_report::captured;
    eg.beat("egress", 1, '0, '0, 1'b1, 510);
    expect_fire(n0, "null close with no packet open");
    q.delete();
    pattern_bytes(a + 64'hE00, DATA_BYTES, q);
    send(1, q, 1'b0, 512);
    n0 = ut_dv_report::captured;
    eg.end_check(1);
    expect_fire(n0, "packet left open by a drain");
    fresh();
    ut_dv_report::capture = 1'b0;
  endtask
endclass
