// mm2mm_wr_err: write errors on the destination of copies of four bursts (unaligned
// source and destination): SLVERR, DECERR and EXOKAY at the first, a middle and the last
// destination burst; two failing bursts (SLVERR, then DECERR: the first in address-walk
// order decides); a keyhole destination whose word fails. The record carries WR_SLAVE
// (SLVERR, EXOKAY) or WR_DECODE (DECERR) with every byte; the later bursts are still
// written; an EXOKAY burst is committed, SLVERR and DECERR leave the bytes as they were
// (memory image and guard bands). ERR_LOG keeps the first; error-halt and resume.
class ut_test_mm2mm_wr_err extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_wr_err");
    watchdog_cycles = 500000;
  endfunction

  virtual task body();
    ut_desc                 d;
    ut_exp_desc             e;
    logic            [ 1:0] resps[3];
    int                     poss [3];
    longint unsigned        a;
    longint unsigned        bb;
    longint unsigned        len;
    longint unsigned        w;
    logic            [31:0] v;
    err_e                   want;
    int                     k;
    int                     c1;
    bit                     ok;
    w     = 64'(DATA_BYTES);
    bb    = 64'(BURST_BYTES);
    len   = 4 * bb;
    resps = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    poss  = '{0, 2, 4};  // bursts of the destination (starting at lane 9: five bursts)
    open_copy(0, 5);
    k = 0;
    foreach (resps[r]) begin
      foreach (poss[p]) begin
        a = cp_dst(0) + 64'(k + 1) * 64'h1_0000;
        // a byte inside burst poss[p] of the plan (bursts end at burst-limit boundaries)
        env.mcfg.add_range(a + 64'(poss[p]) * bb + 64'd12, a + 64'(poss[p]) * bb + 64'd12, resps[r],
                           1'b0, 1'b1);
        post_copy1(0, cp_src(0) + 64'(k + 1) * 64'h1_0000 + 64'd3, a + 64'd9, len, e);
        want = (resps[r] == AXI_RESP_DECERR) ? ERR_WR_DECODE : ERR_WR_SLAVE;
        void'(expect_copy(e, len, want, $sformatf("resp %0d at burst %0d", resps[r], poss[p])));
        void'(ut_dv_report::check(
            e.bursts.size() == 5 && e.cp_fail_burst == poss[p],
            $sformatf(
                "mm2mm_wr_err: plan of %0d bursts, deciding burst %0d, expected 5 and %0d",
                e.bursts.size(),
                e.cp_fail_burst,
                poss[p])
        ));
        k++;
      end
      env.sw.ring(0);
    end
    // two failing bursts: SLVERR in the second, DECERR in the fourth: WR_SLAVE
    a = cp_dst(0) + 64'(k + 1) * 64'h1_0000;
    env.mcfg.add_range(a + bb, a + bb, AXI_RESP_SLVERR, 1'b0, 1'b1);
    env.mcfg.add_range(a + 3 * bb, a + 3 * bb, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_copy1(0, cp_src(0) + 64'(k + 1) * 64'h1_0000, a, len, e);
    void'(expect_copy(e, len, ERR_WR_SLAVE, "SLVERR then DECERR"));
    k++;
    // a keyhole destination whose word fails (DECERR)
    a = cp_dst(0) + 64'(k + 1) * 64'h1_0000;
    env.mcfg.add_range(a, a + w - 1, AXI_RESP_DECERR, 1'b0, 1'b1);
    d = ut_desc::make_copy(cp_src(0) + 64'(k + 1) * 64'h1_0000 + 64'd1, a + 64'd2, 2 * bb, 1, 1, 0,
                           0, 0, 0, 1'b0, 1'b1);
    post_copy(0, d, e);
    void'(expect_copy(e, 2 * bb, ERR_WR_DECODE, "keyhole destination fails"));
    k++;
    env.sw.ring(0);
    finish_and_check(300000);
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[8] && v[3:0] == 4'(ERR_WR_SLAVE) && v[31:16] == 0,
        $sformatf(
            "mm2mm_wr_err: ERR_LOG 0x%08h, expected the first error (WR_SLAVE, index 0)", v)
    ));
    // without CONT_ON_ERR: ERROR after the failing record, RUN = 1 resumes
    c1 = (NUM_CH > 1) ? 1 : 0;
    if (c1 == 0) begin
      env.sw.abort(0);
      expect_stopped(0);
      env.flush_chan(0);
    end
    env.sw.setup_chan(c1, 4, 1'b0, 0, 1, 1'b0, -1, -1, DIR_MM2MM);
    env.sw.start(c1);
    a = cp_dst(c1) + 64'h70_0000;
    env.mcfg.add_range(a, a, AXI_RESP_SLVERR, 1'b0, 1'b1);
    post_copy1(c1, cp_src(c1) + 64'h70_0000, a, bb, e);
    void'(expect_copy(e, bb, ERR_WR_SLAVE, "error-halt"));
    env.sw.ring(c1);
    expect_records(c1, 1);
    wait_chan_state(c1, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(
        ok, "mm2mm_wr_err: no ERROR after a failing record without CONT_ON_ERR"
    ));
    expect_stopped(c1);
    env.flush_chan(c1);
    env.sw.start(c1);
    post_copy1(c1, cp_src(c1) + 64'h71_0000, a + 64'h1_0000 + 64'd3, bb + 9, e);
    env.sw.ring(c1);
    finish_and_check(50000);
    void'(check_copied(e.d, "copy after the resume"));
  endtask
endclass
