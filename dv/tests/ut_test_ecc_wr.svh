// ecc_wr: directed ECC injection into the write side's memories (ECC_INJ, one write each):
// the write buffer's ingress share (WBUF_IN) under S2MM traffic, its copy share (WBUF_CP,
// the bulk copy RAM) under a copy and a fill, the write engine's W queue (WR) and the
// ingress port's beat registers (INGR). A single-bit error (a data bit, a check bit) is
// corrected: the record is OK, every byte as sent, CE_CNT counts one read and ERR_ADDR logs
// it. A double-bit error in data bits is delivered as read: the two bits arrive inverted in
// memory (the test's own computation of the expected bytes), the record carries
// ECC_UNCORR, the channel error-halts although CONT_ON_ERR is set, ERR_LOG holds
// ECC_UNCORR and the descriptor's index, UE_CNT counts one; the channel is resumed by
// software (ERR_LOG.VALID and IRQ_STATUS cleared, RUN = 1) and completes the next
// descriptor, without a core reset. The same double error with a failing B response on the
// same burst: ECC_UNCORR wins. A double error in two check bits of a W queue entry or of
// the ingress control word (its fields intact) sets GERR.ECC_FATAL with correct data.
// The first write after arming is the first word of the next burst's slot (an aligned
// destination: lanes 0 and 1 hold bits 3 and 9 of the word, data bits of its first
// codeword), no other traffic runs meanwhile.
class ut_test_ecc_wr extends ut_test_fill_base;
  localparam int DCW = ut_ecc_pkg::ecc_check_w(DATA_W);  // check bits of a data word
  localparam int WQ_DW = $bits(ut_wr_pkg::wr_wq_t);  // W queue entry
  localparam int IN_CTL_W = CNT_W + 1 + CH_W + 1 + 1;  // ingress control word (stream page)
  localparam int BT_DW = $bits(ut_wr_pkg::wr_bt_entry_t);  // B-tracking entry
  localparam int B0 = 3;  // the two data bits of a double error: lane 0 bit 3, lane 1 bit 1
  localparam int B1 = 9;

  int cs;  // the S2MM channel
  int cc;  // the MM2MM channel

  function new(ut_env env);
    super.new(env, "ecc_wr");
    watchdog_cycles = 600000;
  endfunction

  // ------------------------------------------------------------ ECC registers
  static function logic [15:0] ecc_reg(int m, logic [3:0] off);
    return ECC_MEM_BASE + 16'(m) * ECC_MEM_SIZE + 16'(off);
  endfunction

  // Arm a one-shot injection into memory m: bit b0, and b1 with dbl.
  task arm(int m, int b0, int b1 = 0, bit dbl = 1'b0);
    logic [31:0] v;
    v        = '0;
    v[9:0]   = 10'(b0);
    v[25:16] = 10'(b1);
    v[28]    = dbl;
    v[31]    = 1'b1;
    env.sw.wr(ecc_reg(m, ECC_INJ), v);
  endtask

  // Arm injection into every write of memory m (bits b0 and b1) until disarmed.
  task arm_every(int m, int b0, int b1);
    logic [31:0] v;
    v        = '0;
    v[9:0]   = 10'(b0);
    v[25:16] = 10'(b1);
    v[28]    = 1'b1;
    v[29]    = 1'b1;
    v[31]    = 1'b1;
    env.sw.wr(ecc_reg(m, ECC_INJ), v);
  endtask

  // The one-shot injection of memory m took place: ARM reads 0 again.
  task expect_disarmed(int m, string what);
    logic [31:0] v;
    int          n;
    n = 0;
    do begin
      env.sw.rd(ecc_reg(m, ECC_INJ), v);
      n++;
    end while (v[31] && n < 200);
    void'(ut_dv_report::check(
        !v[31], $sformatf("%s: %s: ECC_INJ(%0d).ARM still 1", name, what, m)
    ));
  endtask

  // Clear the counters and the error address of memory m.
  task clear_mem(int m);
    env.sw.wr(ecc_reg(m, ECC_CE_CNT), 32'h1);
    env.sw.wr(ecc_reg(m, ECC_UE_CNT), 32'h1);
    env.sw.wr(ecc_reg(m, ECC_ERR_ADDR), 32'h8000_0000);
  endtask

  // Counters and error log of memory m as the case has them (addr < 0: not compared).
  task expect_mem(int m, int ce, int ue, bit valid, bit addr_ue, int addr, string what);
    logic [31:0] vc;
    logic [31:0] vu;
    logic [31:0] va;
    env.wait_cycles(8);  // events reach the registers two core cycles after the unit
    env.sw.rd(ecc_reg(m, ECC_CE_CNT), vc);
    env.sw.rd(ecc_reg(m, ECC_UE_CNT), vu);
    env.sw.rd(ecc_reg(m, ECC_ERR_ADDR), va);
    void'(ut_dv_report::check(
        int'(vc[15:0]) == ce && int'(vu[15:0]) == ue && va[31] == valid
        && (!valid || (va[30] == addr_ue && (addr < 0 || int'(va[15:0]) == addr))),
        $sformatf(
            "%s: %s: memory %0d CE %0d UE %0d ERR_ADDR 0x%08h, expected %0d %0d %0d %0d %0d",
            name,
            what,
            m,
            vc[15:0],
            vu[15:0],
            va,
            ce,
            ue,
            valid,
            addr_ue,
            addr)
    ));
  endtask

  // GERR.ECC_FATAL as the case has it; cleared after the check.
  task expect_fatal(bit want, string what);
    logic [31:0] v;
    env.wait_cycles(8);
    env.sw.gerr(v);
    void'(ut_dv_report::check(
        v[GERR_ECC_FATAL] == want,
        $sformatf(
            "%s: %s: GERR 0x%08h, ECC_FATAL expected %0d", name, what, v, want)
    ));
    if (v[GERR_ECC_FATAL]) env.sw.clear_gerr(32'(1) << GERR_ECC_FATAL);
  endtask

  // Invert the bits of a double error in the expected bytes: word bits B0 and B1 of the
  // burst's first beat, which are bytes 0 and 1 of an aligned burst (also in the copy
  // frame's own image of the destination).
  function void poison_expect(ut_exp_desc e, string what);
    bit              ok;
    longint unsigned a;
    ok = e.bursts.size() > 0 && e.bursts[0].data.size() >= 2 && (e.bursts[0].addr % FW) == 0;
    void'(ut_dv_report::check(
        ok, $sformatf("%s: %s: no aligned first burst predicted", name, what)
    ));
    if (!ok) return;
    e.bursts[0].data[B0/8] ^= 8'(1 << (B0 % 8));
    e.bursts[0].data[B1/8] ^= 8'(1 << (B1 % 8));
    e.err = ERR_ECC_UNCORR;
    a     = e.bursts[0].addr;
    if (cp_dst_exp.exists(a + 64'(B0 / 8))) cp_dst_exp[a+64'(B0/8)] ^= 8'(1 << (B0 % 8));
    if (cp_dst_exp.exists(a + 64'(B1 / 8))) cp_dst_exp[a+64'(B1/8)] ^= 8'(1 << (B1 % 8));
  endfunction

  // After a record with ECC_UNCORR: the channel is in ERROR whatever CONT_ON_ERR says,
  // ERR_LOG holds ECC_UNCORR and the index; software clears the log and resumes it.
  task expect_halt_resume(int c, ut_exp_desc e, string what);
    bit          ok;
    logic [31:0] v;
    wait_chan_state(c, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: ch%0d not in ERROR", name, what, c)));
    expect_stopped(c);
    env.sw.rd(env.sw.ch_reg(c, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && !v[ERR_LOG_NO_INDEX] && v[3:0] == 4'(ERR_ECC_UNCORR)
        && int'(v[31:16]) == e.index,
        $sformatf(
            "%s: %s: ERR_LOG 0x%08h, expected ECC_UNCORR at index %0d", name, what, v, e.index)
    ));
    env.flush_chan(c);
    env.sw.wr(env.sw.ch_reg(c, CH_ERR_LOG), 32'(1) << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(c, CH_IRQ_STATUS), '1);
    env.sw.start(c);
  endtask

  // After an ECC halt (a control entry of the channel): ERROR whatever CONT_ON_ERR says,
  // ERR_LOG holds ECC_UNCORR without an index; software clears the log and resumes.
  task expect_ecc_halt_resume(int c, string what);
    bit          ok;
    logic [31:0] v;
    wait_chan_state(c, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: ch%0d not in ERROR", name, what, c)));
    expect_stopped(c);
    env.sw.rd(env.sw.ch_reg(c, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[ERR_LOG_NO_INDEX] && v[3:0] == 4'(ERR_ECC_UNCORR),
        $sformatf(
            "%s: %s: ERR_LOG 0x%08h, expected an ECC halt", name, what, v)
    ));
    env.flush_chan(c);
    env.sw.wr(env.sw.ch_reg(c, CH_ERR_LOG), 32'(1) << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(c, CH_IRQ_STATUS), '1);
    env.sw.start(c);
  endtask

  // ------------------------------------------------------------ S2MM (WBUF_IN, INGR, WR)
  // One aligned S2MM descriptor of two bursts, its packet sent; poisoned: the expected
  // bytes and code of a double data error; uncorr: ECC_UNCORR with the bytes as sent.
  task s2mm_one(input longint unsigned a, input bit poisoned, input ut_rng rng,
                output ut_exp_desc e, input string what, input bit uncorr = 1'b0);
    longint unsigned bb;
    int              n0;
    bb = 64'(BURST_BYTES);
    n0 = env.sw.cpl_cnt[cs];
    post_rx(cs, a, 2 * bb, e);
    void'(send_bytes(cs, int'(2 * bb), rng));
    if (poisoned) poison_expect(e, what);
    if (uncorr) e.err = ERR_ECC_UNCORR;
    env.sw.ring(cs);
    expect_records(cs, n0 + 1);
  endtask

  task phase_s2mm(ut_rng rng);
    ut_exp_desc      e;
    longint unsigned a;
    a = dst_base(cs) + 64'h40_0000;
    // WBUF_IN: a data bit, then a check bit: corrected
    clear_mem(ECC_M_WBUF_IN);
    arm(ECC_M_WBUF_IN, 5);
    s2mm_one(a, 1'b0, rng, e, "WBUF_IN single data bit");
    expect_disarmed(ECC_M_WBUF_IN, "WBUF_IN single");
    void'(ut_dv_report::check(e.err == ERR_OK, $sformatf("%s: WBUF_IN single: code", name)));
    expect_mem(ECC_M_WBUF_IN, 1, 0, 1'b1, 1'b0, -1, "WBUF_IN single data bit");
    arm(ECC_M_WBUF_IN, DATA_W + 2);
    s2mm_one(a + 64'h1_0000, 1'b0, rng, e, "WBUF_IN single check bit");
    expect_mem(ECC_M_WBUF_IN, 2, 0, 1'b1, 1'b0, -1, "WBUF_IN single check bit");
    // WBUF_IN: a double data error: ECC_UNCORR, bytes as read, error-halt, resume
    arm(ECC_M_WBUF_IN, B0, B1, 1'b1);
    s2mm_one(a + 64'h2_0000, 1'b1, rng, e, "WBUF_IN double");
    expect_mem(ECC_M_WBUF_IN, 2, 1, 1'b1, 1'b1, -1, "WBUF_IN double");
    expect_halt_resume(cs, e, "WBUF_IN double");
    // the same with SLVERR on the poisoned burst: ECC_UNCORR wins
    env.mcfg.add_range(a + 64'h3_0000, a + 64'h3_0000, AXI_RESP_SLVERR, 1'b0, 1'b1);
    arm(ECC_M_WBUF_IN, B0, B1, 1'b1);
    s2mm_one(a + 64'h3_0000, 1'b1, rng, e, "WBUF_IN double with SLVERR");
    expect_halt_resume(cs, e, "WBUF_IN double with SLVERR");
    s2mm_one(a + 64'h4_0000, 1'b0, rng, e, "after the resume");
    // INGR: a single data bit; a double data error; a double error in two check bits of
    // the control word (fatal, fields intact)
    clear_mem(ECC_M_INGR);
    arm(ECC_M_INGR, 17);
    s2mm_one(a + 64'h5_0000, 1'b0, rng, e, "INGR single");
    expect_mem(ECC_M_INGR, 1, 0, 1'b1, 1'b0, 0, "INGR single");
    arm(ECC_M_INGR, B0, B1, 1'b1);
    s2mm_one(a + 64'h6_0000, 1'b1, rng, e, "INGR double");
    expect_mem(ECC_M_INGR, 1, 1, 1'b1, 1'b1, 0, "INGR double");
    expect_halt_resume(cs, e, "INGR double");
    expect_fatal(1'b0, "INGR double data");
    arm(ECC_M_INGR, DATA_W + DCW + IN_CTL_W, DATA_W + DCW + IN_CTL_W + 1, 1'b1);
    s2mm_one(a + 64'h7_0000, 1'b0, rng, e, "INGR control check bits");
    expect_fatal(1'b1, "INGR control check bits");
    // WR: the W queue entry of the next burst (its first queue write): a single bit, then
    // two check bits (fatal, fields intact)
    clear_mem(ECC_M_WR);
    arm(ECC_M_WR, 1);
    s2mm_one(a + 64'h8_0000, 1'b0, rng, e, "WR single");
    expect_mem(ECC_M_WR, 1, 0, 1'b1, 1'b0, 16'h2000, "WR W queue single");
    arm(ECC_M_WR, WQ_DW, WQ_DW + 1, 1'b1);
    s2mm_one(a + 64'h9_0000, 1'b0, rng, e, "WR check bits");
    expect_mem(ECC_M_WR, 1, 1, 1'b1, 1'b1, 16'h2000, "WR W queue check bits");
    expect_fatal(1'b1, "WR W queue check bits");
    // WR: B-tracking entries, every write while armed, two check bits of the entry's code
    // (positions past the W queue's word, which is the only queue written here, as the
    // data port never stalls): each of the descriptor's two bursts halts the channel (an
    // ECC halt, ERR_LOG without index); the record comes with its bytes as sent and
    // ECC_UNCORR (its entries are uncorrectable), and ERR_LOG then names its index
    env.sw.wr(ecc_reg(ECC_M_WR, ECC_ERR_ADDR), 32'h8000_0000);
    arm_every(ECC_M_WR, BT_DW, BT_DW + 1);
    s2mm_one(a + 64'hA_0000, 1'b0, rng, e, "WR B-tracking check bits", 1'b1);
    env.sw.wr(ecc_reg(ECC_M_WR, ECC_INJ), 32'h0);
    expect_mem(ECC_M_WR, 1, 3, 1'b1, 1'b1, -1, "WR B-tracking check bits");
    expect_halt_resume(cs, e, "WR B-tracking check bits");
    expect_fatal(1'b0, "WR B-tracking check bits");
    s2mm_one(a + 64'hB_0000, 1'b0, rng, e, "after the ECC halt");
  endtask

  // ------------------------------------------------------------ copy and fill (WBUF_CP)
  // A copy of two aligned bursts (random source bytes) or a fill of two bursts on the copy
  // channel; poisoned: the expected bytes and code of a double data error.
  task cp_one(input bit fill, input bit poisoned, output ut_exp_desc e, input string what);
    longint unsigned bb;
    int              n0;
    bb = 64'(BURST_BYTES);
    n0 = env.sw.cpl_cnt[cc];
    if (fill) begin
      post_fill(
          cc, ut_desc::make_fill(
          alloc_dst(cc, 2 * bb + 64'h100), 2 * bb, 1, 1, 0, 0, 1'b0, 2'd2, 64'h0000_0000_1000_0000),
          e);
    end else begin
      post_copy1(cc, 2 * bb, 0, 0, 1'b1, e);
    end
    if (poisoned) poison_expect(e, what);
    env.sw.ring(cc);
    expect_records(cc, n0 + 1);
  endtask

  task phase_copy();
    ut_exp_desc e;
    clear_mem(ECC_M_WBUF_CP);
    // a copy with a single error: corrected
    arm(ECC_M_WBUF_CP, 11);
    cp_one(1'b0, 1'b0, e, "WBUF_CP copy single");
    expect_disarmed(ECC_M_WBUF_CP, "WBUF_CP copy single");
    void'(ut_dv_report::check(
        e.copy && e.rec_bytes == 64'(2 * BURST_BYTES) && e.err == ERR_OK,
        $sformatf(
            "%s: WBUF_CP copy single: model predicts %0d bytes code %0d", name, e.rec_bytes, e.err)
    ));
    expect_mem(ECC_M_WBUF_CP, 1, 0, 1'b1, 1'b0, -1, "WBUF_CP copy single");
    // a copy with a double error: ECC_UNCORR, error-halt, resume
    arm(ECC_M_WBUF_CP, B0, B1, 1'b1);
    cp_one(1'b0, 1'b1, e, "WBUF_CP copy double");
    expect_mem(ECC_M_WBUF_CP, 1, 1, 1'b1, 1'b1, -1, "WBUF_CP copy double");
    expect_halt_resume(cc, e, "WBUF_CP copy double");
    // a fill with a single error in a check bit, then a double error (the logged
    // uncorrectable address is cleared first: a corrected error does not replace it)
    env.sw.wr(ecc_reg(ECC_M_WBUF_CP, ECC_ERR_ADDR), 32'h8000_0000);
    arm(ECC_M_WBUF_CP, DATA_W + 5);
    cp_one(1'b1, 1'b0, e, "WBUF_CP fill single");
    void'(expect_fill(e, 64'(2 * BURST_BYTES), ERR_OK, "WBUF_CP fill single"));
    expect_mem(ECC_M_WBUF_CP, 2, 1, 1'b1, 1'b0, -1, "WBUF_CP fill single");
    arm(ECC_M_WBUF_CP, B0, B1, 1'b1);
    cp_one(1'b1, 1'b1, e, "WBUF_CP fill double");
    expect_mem(ECC_M_WBUF_CP, 2, 2, 1'b1, 1'b1, -1, "WBUF_CP fill double");
    expect_halt_resume(cc, e, "WBUF_CP fill double");
    // after the resume: a copy and a fill complete
    cp_one(1'b0, 1'b0, e, "copy after the resume");
    cp_one(1'b1, 1'b0, e, "fill after the resume");
    expect_fatal(1'b0, "copy phase");
  endtask

  virtual task body();
    ut_rng rng;
    rng = new(env.seed, 7707);
    cs  = 0;
    cc  = (NUM_CH > 1) ? 1 : 0;
    open_s2mm(cs, 5);
    phase_s2mm(rng);
    finish_and_check(200000);
    open_copy(cc, 5);
    phase_copy();
    finish_and_check(200000);
    check_fills();
    check_copies();
  endtask
endclass
