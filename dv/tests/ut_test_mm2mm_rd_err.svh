// mm2mm_rd_err: read errors on the source of copies of four bursts (unaligned source and
// destination): SLVERR, DECERR and EXOKAY on the first, a middle and the last source word;
// two failing words (DECERR, then SLVERR: the first decides); a keyhole source whose word
// fails. The record carries RD_SLAVE (SLVERR, EXOKAY) or RD_DECODE (DECERR) with every
// byte, and every destination byte is written, the failing beats' data included (memory
// scoreboard, the test's byte walk). CONT_ON_ERR: the channel goes on and ERR_LOG keeps the
// first. Without CONT_ON_ERR: ERROR after the failing record, RUN = 1 resumes.
class ut_test_mm2mm_rd_err extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_rd_err");
    watchdog_cycles = 500000;
  endfunction

  virtual task body();
    ut_desc                 d;
    ut_exp_desc             e;
    ut_exp_desc             es   [$];
    logic            [ 1:0] resps[3];
    longint unsigned        poss [3];
    longint unsigned        a;
    longint unsigned        w;
    longint unsigned        bb;
    longint unsigned        len;
    logic            [31:0] v;
    err_e                   want;
    int                     k;
    int                     c1;
    bit                     ok;
    w     = 64'(DATA_BYTES);
    bb    = 64'(BURST_BYTES);
    len   = 4 * bb;
    resps = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    // words of the source (start at lane 5): the first, one in the middle, the last
    poss  = '{64'd0, 2 * bb / w + 1, (len + 5 - 1) / w};
    open_copy(0, 5);
    k = 0;
    foreach (resps[r]) begin
      foreach (poss[p]) begin
        a = cp_src(0) + 64'(k + 1) * 64'h1_0000;
        env.mcfg.add_range(a + poss[p] * w, a + poss[p] * w, resps[r], 1'b1, 1'b0);
        post_copy1(0, a + 64'd5, cp_dst(0) + 64'(k + 1) * 64'h1_0000 + 64'd11, len, e);
        want = (resps[r] == AXI_RESP_DECERR) ? ERR_RD_DECODE : ERR_RD_SLAVE;
        void'(expect_copy(e, len, want, $sformatf("resp %0d at word %0d", resps[r], poss[p])));
        es.push_back(e);
        k++;
      end
      env.sw.ring(0);
    end
    // two failing words: DECERR on the second, SLVERR on the fifth: RD_DECODE
    a = cp_src(0) + 64'(k + 1) * 64'h1_0000;
    env.mcfg.add_range(a + w, a + w, AXI_RESP_DECERR, 1'b1, 1'b0);
    env.mcfg.add_range(a + 4 * w, a + 4 * w, AXI_RESP_SLVERR, 1'b1, 1'b0);
    post_copy1(0, a, cp_dst(0) + 64'(k + 1) * 64'h1_0000 + 64'd1, len, e);
    void'(expect_copy(e, len, ERR_RD_DECODE, "DECERR then SLVERR"));
    es.push_back(e);
    k++;
    // a keyhole source whose word fails (SLVERR)
    a = cp_src(0) + 64'(k + 1) * 64'h1_0000;
    env.mcfg.add_range(a, a + w - 1, AXI_RESP_SLVERR, 1'b1, 1'b0);
    d = ut_desc::make_copy(a + 64'd3, cp_dst(0) + 64'(k + 1) * 64'h1_0000 + 64'd2, 2 * bb, 1, 1, 0,
                           0, 0, 0, 1'b1, 1'b0);
    post_copy(0, d, e);
    void'(expect_copy(e, 2 * bb, ERR_RD_SLAVE, "keyhole source fails"));
    es.push_back(e);
    k++;
    env.sw.ring(0);
    finish_and_check(300000);
    foreach (es[i]) void'(check_copied(es[i].d, $sformatf("copy %0d", i)));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[8] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 0,
        $sformatf(
            "mm2mm_rd_err: ERR_LOG 0x%08h, expected the first error (RD_SLAVE, index 0)", v)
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
    a = cp_src(c1) + 64'h80_0000 - 64'h1_0000;
    env.mcfg.add_range(a + w, a + w, AXI_RESP_DECERR, 1'b1, 1'b0);
    post_copy1(c1, a, cp_dst(c1) + 64'h70_0000, bb, e);
    void'(expect_copy(e, bb, ERR_RD_DECODE, "error-halt"));
    env.sw.ring(c1);
    expect_records(c1, 1);
    wait_chan_state(c1, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(
        ok, "mm2mm_rd_err: no ERROR after a failing record without CONT_ON_ERR"
    ));
    expect_stopped(c1);
    env.flush_chan(c1);
    env.sw.start(c1);
    post_copy1(c1, a + 64'h1000, cp_dst(c1) + 64'h71_0000 + 64'd3, bb + 9, e);
    env.sw.ring(c1);
    finish_and_check(50000);
    void'(check_copied(e.d, "copy after the resume"));
  endtask
endclass
