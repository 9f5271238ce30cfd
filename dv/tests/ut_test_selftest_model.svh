// selftest_model: the reference model's predictions against cases computed by hand from the
// specification (the engine stays in reset). Descriptor and record layouts byte by byte;
// 1-D bytes and record; the early codes and their order (format before zero length before
// range; the top of the address space, one byte over, below zero with a negative stride);
// 3-D byte order with negative strides; keyhole bytes from the FIFO window packed from lane
// 0; read codes by the first failing word (SLVERR, DECERR, EXOKAY, their order); chains
// with early-error members, a chain with no bytes, a chain over the prefetch depth, a
// missing SOP; interrupt counting by coalescing count; error-halt relaxation.
class ut_test_selftest_model extends ut_test_base;
  function new(ut_env env);
    super.new(env, "selftest_model");
    watchdog_cycles = 20000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  local function void expect_err(ut_exp_desc e, err_e code, longint unsigned nbytes, string what);
    void'(ut_dv_report::check(
        e.err == code && e.rec_bytes == nbytes,
        $sformatf(
            "selftest_model: %s: code %0d bytes %0d, expected code %0d bytes %0d",
            what,
            e.err,
            e.rec_bytes,
            code,
            nbytes)
    ));
  endfunction

  local function void expect_bytes(ut_exp_desc e, longint unsigned addrs[$], string what);
    if (e.data.size() != addrs.size()) begin
      ut_dv_report::error(
          $sformatf("selftest_model: %s: %0d bytes, expected %0d", what, e.data.size(), addrs.size()
          ));
      return;
    end
    foreach (addrs[i]) begin
      if (e.data[i] != ut_mem::pattern(addrs[i])) begin
        ut_dv_report::error(
            $sformatf("selftest_model: %s: byte %0d is not that of 0x%0h", what, i, addrs[i]));
        return;
      end
    end
  endfunction

  virtual task body();
    ut_model         m;
    ut_axi_port_cfg  cfg;
    ut_mem           mem;
    ut_desc          d;
    ut_exp_desc      e;
    ut_cpl_rec       r;
    ut_cpl_rec       r2;
    desc_raw_t       raw;
    byte unsigned    rb   [16];
    longint unsigned addrs[ $];
    longint unsigned a;
    longint unsigned top;
    longint unsigned win;
    longint unsigned back;
    int              idx;
    int              n;
    mem = new();
    cfg = new("data", DATA_BYTES);
    m   = new(mem, cfg);
    for (int c = 0; c < NUM_CH; c++) m.ch[c].cont_on_err = 1'b1;
    a              = data_base(0) + 64'h100;
    top            = (64'h1 << ADDR_W) - 1;

    // descriptor layout
    d              = new();
    d.phase        = 1'b1;
    d.sop          = 1'b0;
    d.eop          = 1'b1;
    d.irq          = 1'b1;
    d.src_keyhole  = 1'b1;
    d.opcode       = 4'h5;
    d.x_len        = 32'h0403_0201;
    d.y_count      = 16'h0605;
    d.z_count      = 16'h0807;
    d.user_tag     = 32'hDDCC_BBAA;
    d.src_addr     = 64'h0000_1615_1413_1211;
    d.src_y_stride = -2;
    d.src_z_stride = 32'h2C2B_2A29;
    d.dst_addr     = 64'h3635_3433_3231;
    raw            = d.to_raw();
    void'(ut_dv_report::check(
        raw[7:0] == 8'b0001_1101 && raw[15:8] == 8'h05 &&
                              raw[39:32] == 8'h01 && raw[63:56] == 8'h04 &&
                              raw[71:64] == 8'h05 && raw[95:88] == 8'h08 &&
                              raw[103:96] == 8'hAA && raw[135:128] == 8'h11 &&
                              raw[175:168] == 8'h16 && raw[191:176] == 16'h0 &&
                              raw[223:192] == 32'hFFFF_FFFE && raw[231:224] == 8'h29 &&
                              raw[263:256] == 8'h31 && raw[511:384] == '0,
        "selftest_model: descriptor layout"
    ));

    // record layout: bytes 0x12_3456_789A, phase 1, eop 1, err 2, index 0x0102, tag
    r            = new();
    r.bytes      = 64'h12_3456_789A;
    r.phase      = 1'b1;
    r.eop        = 1'b1;
    r.err        = 4'd2;
    r.desc_index = 16'h0102;
    r.user_tag   = 32'hDEAD_BEEF;
    r.to_bytes(rb);
    void'(ut_dv_report::check(
        rb[0] == 8'h9A && rb[4] == 8'h12 && rb[5] == 8'h00 &&
                              rb[6] == 8'h0B && rb[7] == 8'h00 && rb[8] == 8'h02 &&
                              rb[9] == 8'h01 && rb[10] == 8'h00 && rb[12] == 8'hEF &&
                              rb[15] == 8'hDE,
        "selftest_model: record layout"
    ));
    r2 = new();
    r2.from_bytes(rb);
    void'(ut_dv_report::check(r2.diff(r) == "", "selftest_model: record round trip"));

    // 1-D
    e = m.predict(0, 3, 1'b1, ut_desc::make(a + 64'd5, 7));
    addrs.delete();
    for (int i = 0; i < 7; i++) addrs.push_back(a + 64'd5 + 64'(i));
    expect_bytes(e, addrs, "1-D");
    expect_err(e, ERR_OK, 7, "1-D");
    r = e.rec();
    void'(ut_dv_report::check(
        r.desc_index == 3 && r.phase && r.eop && r.bytes == 7, "selftest_model: 1-D record"
    ));
    void'(ut_dv_report::check(
        m.ch[0].pkt_q.size() == 1 && m.ch[0].pkt_q[0].data.size() == 7, "selftest_model: 1-D packet"
    ));

    // early codes and their order
    e = m.predict(0, 4, 1'b1, ut_desc::make(a, 0));
    expect_err(e, ERR_INTERNAL, 0, "zero X_LEN");
    d         = ut_desc::make(a, 8);
    d.y_count = 0;
    e         = m.predict(0, 5, 1'b1, d);
    expect_err(e, ERR_INTERNAL, 0, "zero Y_COUNT");
    d         = ut_desc::make(a, 8);
    d.z_count = 0;
    e         = m.predict(0, 5, 1'b1, d);
    expect_err(e, ERR_INTERNAL, 0, "zero Z_COUNT");
    d        = ut_desc::make(top + 1 - 8, 0);
    d.opcode = 4'd1;
    e        = m.predict(0, 6, 1'b1, d);
    expect_err(e, ERR_DESC_FORMAT, 0, "reserved opcode before zero length");
    e = m.predict(0, 7, 1'b1, ut_desc::make(top - 7, 0));
    expect_err(e, ERR_INTERNAL, 0, "zero length before range");
    e = m.predict(0, 8, 1'b1, ut_desc::make(top - 7, 8));
    expect_err(e, ERR_OK, 8, "buffer ending at the top");
    e = m.predict(0, 9, 1'b1, ut_desc::make(top - 7, 9));
    expect_err(e, ERR_RD_DECODE, 0, "buffer one byte over the top");
    void'(ut_dv_report::check(e.data.size() == 0, "selftest_model: range error sends bytes"));
    if (ADDR_W < 48) begin
      e = m.predict(0, 9, 1'b1, ut_desc::make(top + 1, 1));
      expect_err(e, ERR_RD_DECODE, 0, "address bits above the address width");
    end
    d              = ut_desc::make(64'd50, 4);
    d.y_count      = 2;
    d.src_y_stride = -100;
    e              = m.predict(0, 10, 1'b1, d);
    expect_err(e, ERR_RD_DECODE, 0, "negative stride below zero");
    d         = ut_desc::make(64'h1_0000, 64'hFFFF_FFFF);
    d.y_count = 16'hFFFF;
    d.z_count = 16'h0002;
    e         = m.predict(0, 11, 1'b1, d);
    expect_err(e, ERR_DESC_FORMAT, 0, "byte count over 2**48 - 1");

    // 3-D, negative strides: x 3, y 2 (stride -100), z 2 (stride 1000)
    d              = ut_desc::make(a + 64'h1000, 3);
    d.y_count      = 2;
    d.z_count      = 2;
    d.src_y_stride = -100;
    d.src_z_stride = 1000;
    e              = m.predict(0, 12, 1'b1, d);
    addrs.delete();
    foreach (addrs[i]) addrs.delete();
    for (int i = 0; i < 3; i++) addrs.push_back(a + 64'h1000 + 64'(i));
    for (int i = 0; i < 3; i++) addrs.push_back(a + 64'h1000 - 64'd100 + 64'(i));
    for (int i = 0; i < 3; i++) addrs.push_back(a + 64'h1000 + 64'd1000 + 64'(i));
    for (int i = 0; i < 3; i++) addrs.push_back(a + 64'h1000 + 64'd900 + 64'(i));
    expect_bytes(e, addrs, "3-D negative strides");
    expect_err(e, ERR_OK, 12, "3-D");

    // keyhole: window word, backing range; two descriptors continue in the FIFO
    win  = a + 64'h4000;
    back = a + 64'h6000;
    void'(mem.add_window(win, win + 64'(DATA_BYTES) - 1, back, 64'(64 * DATA_BYTES)));
    d             = ut_desc::make(win + 64'd3, 64'(DATA_BYTES + 5));
    d.src_keyhole = 1'b1;
    e             = m.predict(0, 13, 1'b1, d);
    addrs.delete();
    for (int i = 0; i < DATA_BYTES + 5; i++) addrs.push_back(back + 64'(i));
    expect_bytes(e, addrs, "keyhole packed from lane 0");
    d             = ut_desc::make(win, 2);
    d.src_keyhole = 1'b1;
    e             = m.predict(0, 14, 1'b1, d);
    addrs.delete();
    addrs.push_back(back + 64'(2 * DATA_BYTES));
    addrs.push_back(back + 64'(2 * DATA_BYTES + 1));
    expect_bytes(e, addrs, "keyhole continues at the next word");
    d             = ut_desc::make(top - 1, 64'(4 * DATA_BYTES));
    d.src_keyhole = 1'b1;
    e             = m.predict(0, 15, 1'b1, d);
    expect_err(e, ERR_OK, 64'(4 * DATA_BYTES), "keyhole at the top checks one word");

    // read codes: the first failing word decides
    cfg.add_range(a + 64'h2000 + 64'(2 * DATA_BYTES), a + 64'h2000 + 64'(2 * DATA_BYTES),
                  AXI_RESP_SLVERR);
    cfg.add_range(a + 64'h2000 + 64'(5 * DATA_BYTES), a + 64'h2000 + 64'(5 * DATA_BYTES),
                  AXI_RESP_DECERR);
    cfg.add_range(a + 64'h2800, a + 64'h28FF, AXI_RESP_EXOKAY);
    e = m.predict(0, 16, 1'b1, ut_desc::make(a + 64'h2000, 64'(4 * DATA_BYTES)));
    expect_err(e, ERR_RD_SLAVE, 64'(4 * DATA_BYTES), "SLVERR on the third word");
    void'(ut_dv_report::check(
        e.data.size() == 4 * DATA_BYTES, "selftest_model: data not delivered as read"
    ));
    e = m.predict(0, 17, 1'b1, ut_desc::make(a + 64'h2000, 64'(8 * DATA_BYTES)));
    expect_err(e, ERR_RD_SLAVE, 64'(8 * DATA_BYTES), "SLVERR before DECERR");
    e = m.predict(0, 18, 1'b1,
                  ut_desc::make(a + 64'h2000 + 64'(3 * DATA_BYTES), 64'(4 * DATA_BYTES)));
    expect_err(e, ERR_RD_DECODE, 64'(4 * DATA_BYTES), "DECERR only");
    d              = ut_desc::make(a + 64'h2000 + 64'(5 * DATA_BYTES), 64'(DATA_BYTES));
    d.y_count      = 2;
    d.src_y_stride = -3 * DATA_BYTES;
    e              = m.predict(0, 19, 1'b1, d);
    expect_err(e, ERR_RD_DECODE, 64'(2 * DATA_BYTES), "DECERR row before SLVERR row");
    e = m.predict(0, 20, 1'b1, ut_desc::make(a + 64'h2810, 1));
    expect_err(e, ERR_RD_SLAVE, 1, "EXOKAY is a slave error");
    e = m.predict(0, 21, 1'b1, ut_desc::make(a + 64'h2000 + 64'(3 * DATA_BYTES), 1));
    expect_err(e, ERR_OK, 1, "word between the ranges");
    cfg.ranges.delete();

    // chains: early-error members send nothing, the packet joins the good ones
    // (a middle member with an early code where the prefetch depth allows three)
    m.flush(1);
    e = m.predict(1, 0, 1'b1, ut_desc::make(a, 10, 1'b1, 1'b0));
    n = 1;
    if (PREFETCH >= 3) begin
      e = m.predict(1, n, 1'b1, ut_desc::make(a, 0, 1'b0, 1'b0));
      n++;
    end
    void'(ut_dv_report::check(
        m.ch[1].pkt_q.size() == 0, "selftest_model: packet published before its EOP"
    ));
    e = m.predict(1, n, 1'b1, ut_desc::make(a + 64'h300, 6, 1'b0, 1'b1));
    n++;
    void'(ut_dv_report::check(
        m.ch[1].pkt_q.size() == 1 && m.ch[1].pkt_q[0].data.size() == 16 &&
                              m.ch[1].pkt_q[0].descs.size() == n &&
                              m.ch[1].pkt_q[0].data[10] == ut_mem::pattern(
            a + 64'h300
        ),
        "selftest_model: gather packet"
    ));
    // an EOP member with an early code ends the packet after the good bytes
    e = m.predict(1, n, 1'b1, ut_desc::make(a + 64'h500, 9, 1'b1, 1'b0));
    e = m.predict(1, n + 1, 1'b1, ut_desc::make(a, 0, 1'b0, 1'b1));
    n += 2;
    void'(ut_dv_report::check(
        m.ch[1].pkt_q.size() == 2 && m.ch[1].pkt_q[1].data.size() == 9,
        "selftest_model: packet closed by an early-error EOP"
    ));
    // a chain without bytes sends nothing
    e = m.predict(1, n, 1'b1, ut_desc::make(a, 0, 1'b1, 1'b0));
    e = m.predict(1, n + 1, 1'b1, ut_desc::make(top, 5, 1'b0, 1'b1));
    n += 2;
    void'(ut_dv_report::check(
        m.ch[1].pkt_q.size() == 2 && m.ch[1].exp_q.size() == n,
        "selftest_model: a chain without bytes sent a packet"
    ));
    // chain over the prefetch depth: every member CHAIN_LENGTH
    for (int i = 0; i <= PREFETCH; i++) begin
      e = m.predict(1, n + i, 1'b1, ut_desc::make(a, 4, i == 0, i == PREFETCH));
    end
    void'(ut_dv_report::check(m.ch[1].pkt_q.size() == 2, "selftest_model: long chain sent"));
    foreach (m.ch[1].exp_q[i]) begin
      if (i >= n) expect_err(m.ch[1].exp_q[i], ERR_CHAIN_LENGTH, 0, "chain over the prefetch");
    end
    // missing SOP
    e = m.predict(1, 11, 1'b1, ut_desc::make(a, 4, 1'b0, 1'b1));
    expect_err(e, ERR_DESC_FORMAT, 0, "EOP without SOP");
    e = m.predict(1, 12, 1'b1, ut_desc::make(a, 4, 1'b1, 1'b0));
    e = m.predict(1, 13, 1'b1, ut_desc::make(a, 4, 1'b1, 1'b1));
    expect_err(e, ERR_DESC_FORMAT, 0, "SOP inside a chain");

    // interrupts: coalescing count 3, seven IRQ-flagged completions
    m.flush(1);
    m.ch[1].coal_count = 3;
    for (int i = 0; i < 7; i++) begin
      d     = ut_desc::make(a, 1);
      d.irq = 1'b1;
      e     = m.predict(1, i, 1'b1, d);
    end
    void'(ut_dv_report::check(
        m.ch[1].msi_expected == 2,
        $sformatf(
            "selftest_model: %0d interrupts predicted, expected 2", m.ch[1].msi_expected)
    ));

    // error-halt: after a failing descriptor, later ones may be left unaccepted
    m.flush(1);
    m.ch[1].cont_on_err = 1'b0;
    e                   = m.predict(1, 0, 1'b1, ut_desc::make(a, 1));
    e                   = m.predict(1, 1, 1'b1, ut_desc::make(a, 0));
    e                   = m.predict(1, 2, 1'b1, ut_desc::make(a, 1));
    void'(ut_dv_report::check(
        !m.ch[1].exp_q[0].optional && !m.ch[1].exp_q[1].optional &&
                              m.ch[1].exp_q[2].optional && m.ch[1].mode == UT_EXP_HALT,
        "selftest_model: error-halt relaxation"
    ));
    idx = 0;
  endtask
endclass
