// mm2mm_model: the copy parts of the bench against cases worked out by hand from the
// specification (the engine stays in reset; a model, memory and scoreboards of its own).
// Model: a 1-D unaligned copy (destination plan split at the burst limit, every byte the
// source byte at the same offset); a 3-D copy with negative source strides and a different
// destination shape (byte k from the source address of k, to the destination address of
// k); a keyhole source word (the same word's bytes over and over) and a FIFO window (its
// successive words, the next copy continuing); codes: read error on the first word
// (RD_SLAVE at burst 0), write error in burst 1 before a read error in burst 3 (WR_DECODE),
// both in the same burst (RD_DECODE), a write error in burst 0 with a read error on later
// bytes of the same source word's burst (WR_SLAVE); early codes (zero length, source and
// destination beyond the space: 0 bytes, no burst, the record's EOP the descriptor's flag);
// a source over a destination still expected (reported). Scoreboards: the model's bursts
// written and answered as predicted pass (every copy answered, every guarded byte as
// expected); then each check fires once: a byte changed next to a destination, a
// destination byte changed, a destination burst that never came.
class ut_test_mm2mm_model extends ut_test_mm2mm_base;
  ut_model        m;
  ut_axi_port_cfg cfg;
  ut_mem          mem;
  ut_irq_sb       irq;
  ut_cpl_sb       cpl;
  ut_mem_sb       msb;
  int             idx;

  localparam longint unsigned W = 64'(DATA_BYTES);
  localparam longint unsigned B = 64'(BURST_BYTES);

  function new(ut_env env);
    super.new(env, "mm2mm_model");
    watchdog_cycles = 20000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  local function void verify(bit cond, string what);
    void'(ut_dv_report::verify(cond, $sformatf("mm2mm_model: %s", what)));
  endfunction

  local function ut_exp_desc pred(ut_desc d);
    d.user_tag = 32'hC0DE_0000 | 32'(idx);
    return m.predict(0, idx++ % 16, 1'b1, d);
  endfunction

  // Bytes of e's bursts in order, each against the source byte at the formula's address
  // and each burst at the formula's destination address of its first byte.
  local function void expect_bytes(ut_exp_desc e, string what);
    longint unsigned k;
    longint unsigned sa;
    longint unsigned da;
    k = 0;
    foreach (e.bursts[i]) begin
      da = side_addr(
          e.d.dst_addr,
          64'(e.d.x_len),
          int'(e.d.y_count),
          e.d.dst_y_stride,
          e.d.dst_z_stride,
          e.d.dst_keyhole,
          k
      );
      if (e.d.dst_keyhole) da = da & ~(W - 1);
      verify(e.bursts[i].addr == da, $sformatf(
             "%s: burst %0d at 0x%0h, expected 0x%0h", what, i, e.bursts[i].addr, da));
      for (int j = 0; j < e.bursts[i].fill; j++) begin
        sa = side_addr(
            e.d.src_addr,
            64'(e.d.x_len),
            int'(e.d.y_count),
            e.d.src_y_stride,
            e.d.src_z_stride,
            e.d.src_keyhole,
            k
        );
        if (e.bursts[i].data[j] != mem.read_byte(sa)) begin
          verify(1'b0, $sformatf(
                 "%s: byte %0d is 0x%02h, source 0x%0h holds 0x%02h",
                 what,
                 k,
                 e.bursts[i].data[j],
                 sa,
                 mem.read_byte(
                     sa
                 )
                 ));
          return;
        end
        k++;
      end
    end
    verify(
        k == e.d.nbytes() && e.rec_bytes == e.d.nbytes(), $sformatf(
        "%s: %0d bytes in the bursts, record %0d, expected %0d", what, k, e.rec_bytes, e.d.nbytes()
        ));
  endfunction

  // The memory port writes e's bursts (committed ones) and answers them; the record follows.
  local function void play(ut_exp_desc e, longint unsigned t, int skip = -1);
    ut_axi_burst b;
    foreach (e.bursts[i]) begin
      if (i == skip) continue;
      b = as_axi(e.bursts[i], t);
      if (b.resp == AXI_RESP_OKAY || b.resp == AXI_RESP_EXOKAY) begin
        for (int k = 0; k < e.bursts[i].fill; k++) begin
          mem.write_byte(e.bursts[i].byte_addr(mem, k), e.bursts[i].data[k]);
        end
      end
      msb.write_done("data", b, t);
      msb.b_done("data", b, t + 1);
    end
  endfunction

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

  virtual task body();
    ut_exp_desc      e;
    ut_exp_desc      e2;
    ut_desc          d;
    longint unsigned s;
    longint unsigned t;
    longint unsigned win;
    longint unsigned back;
    int              n0;
    mem                 = new();
    cfg                 = new("data", DATA_BYTES);
    m                   = new(mem, cfg);
    irq                 = new(m);
    cpl                 = new(m, irq);
    msb                 = new(m, mem);
    m.ch[0].ring_log2   = 4;
    m.ch[0].cpl_base    = 64'h0030_0000;
    m.ch[0].cont_on_err = 1'b1;
    m.ch[0].dir         = DIR_MM2MM;
    s                   = cp_src(0);
    t                   = cp_dst(0);
    // 1-D unaligned: plan at the destination, bursts split at the burst limit
    e                   = pred(ut_desc::make_copy(s + 64'd5, t + 64'd9, 2 * B + 3));
    verify(
        e.copy && e.wr && e.err == ERR_OK && e.bursts.size() == 3 &&
           e.bursts[0].fill == int'(B - 9) && e.bursts[2].fill == 12,
        $sformatf("1-D: %0d bursts, code %0d", e.bursts.size(), e.err));
    expect_bytes(e, "1-D");
    play(e, 100);
    // 3-D, negative source strides, another destination shape
    d = ut_desc::make_copy(
        s + 64'h1_0000,
        t + 64'h1_0003,
        W + 3,
        3,
        2,
        -int'(2 * W),
        -int'(8 * W),
        int'(W) + 20,
        5 * int'(W)
    );
    e = pred(d);
    verify(e.err == ERR_OK && e.bursts.size() >= 6, "3-D plan");
    expect_bytes(e, "3-D");
    play(e, 200);
    // keyhole source: a plain word, then a FIFO window (two copies in a row)
    e = pred(ut_desc::make_copy(s + 64'h2_0007, t + 64'h2_0000, 3 * W + 1, 1, 1, 0, 0, 0, 0, 1'b1,
                                1'b0));
    expect_bytes(e, "keyhole word");
    play(e, 300);
    win  = s + 64'h3_0000;
    back = s + 64'h4_0000;
    void'(mem.add_window(win, win + W - 1, back, 64'h1000));
    e  = pred(ut_desc::make_copy(win, t + 64'h3_0000, W + 1, 1, 1, 0, 0, 0, 0, 1'b1, 1'b0));
    e2 = pred(ut_desc::make_copy(win + 64'd3, t + 64'h3_1000, W, 1, 1, 0, 0, 0, 0, 1'b1, 1'b0));
    verify(e.cp_data[0] == mem.read_byte(back) && e.cp_data[W] == mem.read_byte(back + W
           ) && e2.cp_data[0] == mem.read_byte(back + 2 * W), "window: successive words");
    play(e, 400);
    play(e2, 410);
    // codes
    cfg.add_range(s + 64'h5_0000, s + 64'h5_0000, AXI_RESP_SLVERR, 1'b1, 1'b0);
    e = pred(ut_desc::make_copy(s + 64'h5_0000, t + 64'h5_0000, 4 * B));
    verify(e.err == ERR_RD_SLAVE && e.cp_fail_burst == 0 && e.cp_rd_first == 0,
           "read error on the first word");
    play(e, 500);
    cfg.add_range(t + 64'h6_0000 + B, t + 64'h6_0000 + B, AXI_RESP_DECERR, 1'b0, 1'b1);
    cfg.add_range(s + 64'h6_0000 + 3 * B, s + 64'h6_0000 + 3 * B, AXI_RESP_SLVERR, 1'b1, 1'b0);
    e = pred(ut_desc::make_copy(s + 64'h6_0000, t + 64'h6_0000, 4 * B));
    verify(e.err == ERR_WR_DECODE && e.cp_fail_burst == 1, "write in burst 1 before read in 3");
    play(e, 600);
    cfg.add_range(t + 64'h7_0000 + 2 * B, t + 64'h7_0000 + 2 * B, AXI_RESP_SLVERR, 1'b0, 1'b1);
    cfg.add_range(s + 64'h7_0000 + 2 * B + W, s + 64'h7_0000 + 2 * B + W, AXI_RESP_DECERR, 1'b1,
                  1'b0);
    e = pred(ut_desc::make_copy(s + 64'h7_0000, t + 64'h7_0000, 4 * B));
    verify(e.err == ERR_RD_DECODE && e.cp_fail_burst == 2, "both in burst 2: read first");
    play(e, 700);
    cfg.add_range(t + 64'h8_0000 + B / 2, t + 64'h8_0000 + B / 2, AXI_RESP_SLVERR, 1'b0, 1'b1);
    cfg.add_range(s + 64'h8_0000 + B - W, s + 64'h8_0000 + B - W, AXI_RESP_SLVERR, 1'b1, 1'b0);
    e = pred(ut_desc::make_copy(s + 64'h8_0000, t + 64'h8_0000 + B / 2, 4 * B));
    verify(e.err == ERR_WR_SLAVE && e.cp_fail_burst == 0, "write in burst 0, read later");
    play(e, 800);
    // early codes: no bursts, 0 bytes, EOP = the descriptor's flag
    d     = ut_desc::make_copy(s, t, 0);
    d.eop = 1'b0;
    e     = pred(d);
    verify(
        e.err == ERR_INTERNAL && e.rec_bytes == 0 && e.bursts.size() == 0 && !e.wr &&
           e.rec().eop == 1'b0,
        "zero length");
    d     = ut_desc::make_copy((64'h1 << ADDR_W) - 64'd4, t, 16);
    d.sop = 1'b0;
    e     = pred(d);
    verify(e.err == ERR_RD_DECODE && e.bursts.size() == 0 && e.rec().eop, "source beyond");
    e = pred(ut_desc::make_copy(s, (64'h1 << ADDR_W) - 64'd4, 16));
    verify(e.err == ERR_WR_DECODE && e.bursts.size() == 0, "destination beyond");
    // records after the last B of each copy, in order
    foreach (m.ch[0].exp_q[i]) begin
      e = m.ch[0].exp_q[i];
      verify(!e.wr || e.wr_done, $sformatf("copy %0d not answered", i));
    end
    msb.end_check();
    verify(msb.guard_checked > 0 && msb.bursts_ok > 0 && msb.mismatches == 0, $sformatf(
           "scoreboard: %0d guarded bytes, %0d bursts matched, %0d mismatched",
           msb.guard_checked,
           msb.bursts_ok,
           msb.mismatches
           ));
    // each check fires once
    ut_dv_report::capture = 1'b1;
    n0                    = ut_dv_report::captured;
    mem.write_byte(t + 64'd8, 8'h5A ^ mem.read_byte(t + 64'd8));  // next to the first copy
    msb.guard_check();
    verify(ut_dv_report::captured == n0 + 1, "guard band write not reported");
    mem.write_byte(t + 64'd8, m.guard_pre[t+64'd8]);
    n0 = ut_dv_report::captured;
    mem.write_byte(t + 64'd12, 8'hA5 ^ mem.read_byte(t + 64'd12));  // a destination byte
    msb.guard_check();
    verify(ut_dv_report::captured == n0 + 1, "a changed destination byte not reported");
    mem.write_byte(t + 64'd12, 8'hA5 ^ mem.read_byte(t + 64'd12));
    n0 = ut_dv_report::captured;
    e  = pred(ut_desc::make_copy(s + 64'h9_0000, t + 64'h9_0000, 2 * B));
    play(e, 900, 1);  // the second burst never comes
    msb.end_check();
    verify(ut_dv_report::captured == n0 + 1, "a missing destination burst not reported");
    n0 = ut_dv_report::captured;
    e  = pred(ut_desc::make_copy(s + 64'hA_0000, t + 64'hA_0000, B));
    e2 = pred(ut_desc::make_copy(t + 64'hA_0000 + 64'd7, t + 64'hB_0000, B));
    verify(ut_dv_report::captured == n0 + 1, "source over an expected destination not reported");
    ut_dv_report::capture = 1'b0;
  endtask
endclass
