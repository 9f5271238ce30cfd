// fill_wr_err: write errors on the destination of fills (memory model error ranges):
// SLVERR, DECERR and EXOKAY in the first, a middle and the last burst of a five-burst fill
// at lane 9, and in the single burst of a short fill; two failing bursts (SLVERR, then
// DECERR: the first in address-walk order decides); a 3-D fill whose failing burst is in its
// second plane; a keyhole destination whose word fails. The record carries WR_SLAVE (SLVERR,
// EXOKAY) or WR_DECODE (DECERR) with every byte; the later bursts are still written; an
// EXOKAY burst is committed, SLVERR and DECERR leave the bytes as they were (memory image
// and guard bands). ERR_LOG keeps the first failing descriptor; without CONT_ON_ERR the
// channel enters ERROR after the failing record and RUN = 1 resumes it.
class ut_test_fill_wr_err extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_wr_err");
    watchdog_cycles = 500000;
  endfunction

  virtual task body();
    ut_desc                 d;
    ut_exp_desc             e;
    logic            [ 1:0] resps     [3];
    int                     poss      [3];
    longint unsigned        a;
    longint unsigned        bb;
    longint unsigned        len;
    longint unsigned        short_len;
    logic            [31:0] v;
    err_e                   want;
    int                     k;
    int                     c1;
    bit                     ok;
    bb        = 64'(BURST_BYTES);
    len       = 4 * bb;
    // bytes 3 to 3 + short_len - 1 of a 128-byte aligned area: one burst in both
    short_len = (bb > 64'd48) ? 64'd40 : bb - 64'd8;
    resps     = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    poss      = '{0, 2, 4};  // bursts of the plan (a head at lane 9: five bursts)
    open_copy(0, 5);
    k = 0;
    foreach (resps[r]) begin
      want = (resps[r] == AXI_RESP_DECERR) ? ERR_WR_DECODE : ERR_WR_SLAVE;
      foreach (poss[p]) begin
        a = (alloc_dst(0, len + 64'h1100) + 64'hFFF) & ~64'hFFF;
        env.mcfg.add_range(a + 64'(poss[p]) * bb + 64'd12, a + 64'(poss[p]) * bb + 64'd12, resps[r],
                           1'b0, 1'b1);
        post_fill(0, ut_desc::make_fill(
                  a + 64'd9, len, 1, 1, 0, 0, 1'b0, 2'(k % 3), 64'h0BAD_F00D_0000_0000 | 64'(k)),
                  e);
        void'(expect_fill(e, len, want, $sformatf("resp %0d at burst %0d", resps[r], poss[p])));
        void'(ut_dv_report::check(
            e.bursts.size() == 5 && e.cp_fail_burst == poss[p],
            $sformatf(
                "%s: plan of %0d bursts, deciding burst %0d, expected 5 and %0d",
                name,
                e.bursts.size(),
                e.cp_fail_burst,
                poss[p])
        ));
        k++;
      end
      // a single-burst fill whose burst fails
      a = alloc_dst(0, bb + 64'h100) + 64'h80;
      env.mcfg.add_range(a + 64'd20, a + 64'd20, resps[r], 1'b0, 1'b1);
      post_fill(0, ut_desc::make_fill(a + 64'd3, short_len, 1, 1, 0, 0, 1'b0, 2'(r), 64'h0102_0304),
                e);
      void'(expect_fill(e, short_len, want, $sformatf("resp %0d in a single burst", resps[r])));
      void'(ut_dv_report::check(
          e.bursts.size() == 1, $sformatf("%s: a short fill of %0d bursts", name, e.bursts.size())
      ));
      env.sw.ring(0);
    end
    // two failing bursts: SLVERR in the second, DECERR in the fourth: WR_SLAVE
    a = (alloc_dst(0, len + 64'h1100) + 64'hFFF) & ~64'hFFF;
    env.mcfg.add_range(a + bb, a + bb, AXI_RESP_SLVERR, 1'b0, 1'b1);
    env.mcfg.add_range(a + 3 * bb, a + 3 * bb, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_fill(0, ut_desc::make_fill(a, len, 1, 1, 0, 0, 1'b0, 2'd1, 64'hCAFE), e);
    void'(expect_fill(e, len, ERR_WR_SLAVE, "SLVERR then DECERR"));
    // the first plane's bursts are clean, a byte of the second plane's first row fails
    a = alloc_dst(0, 64'h4000) + 64'h100 + 64'd7;
    d = ut_desc::make_fill(a, bb + 3, 2, 2, int'(bb) + 64, 4 * (int'(bb) + 64), 1'b0, 2'd2,
                           64'h7FFF_FFFF);
    env.mcfg.add_range(a + 64'(4 * (bb + 64)) + 64'd1, a + 64'(4 * (bb + 64)) + 64'd1,
                       AXI_RESP_DECERR, 1'b0, 1'b1);
    post_fill(0, d, e);
    void'(expect_fill(e, d.nbytes(), ERR_WR_DECODE, "3-D, second plane"));
    // a keyhole destination whose word fails (DECERR)
    a = alloc_dst(0, 64'h200) + 64'h100;
    env.mcfg.add_range(a, a + FW - 1, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_fill(0, ut_desc::make_fill(a + 64'd2, 2 * bb, 1, 1, 0, 0, 1'b1, 2'd0, 64'h99), e);
    void'(expect_fill(e, 2 * bb, ERR_WR_DECODE, "keyhole destination fails"));
    env.sw.ring(0);
    finish_and_check(300000);
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[8] && v[3:0] == 4'(ERR_WR_SLAVE) && v[31:16] == 0,
        $sformatf(
            "%s: ERR_LOG 0x%08h, expected the first error (WR_SLAVE, index 0)", name, v)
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
    a = alloc_dst(c1, 2 * bb) + 64'h40;
    env.mcfg.add_range(a, a, AXI_RESP_SLVERR, 1'b0, 1'b1);
    post_fill(c1, ut_desc::make_fill(a, bb, 1, 1, 0, 0, 1'b0, 2'd1, 64'h1111_2222_3333_4444), e);
    void'(expect_fill(e, bb, ERR_WR_SLAVE, "error-halt"));
    env.sw.ring(c1);
    expect_records(c1, 1);
    wait_chan_state(c1, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: no ERROR after a failing record without CONT_ON_ERR", name)
    ));
    expect_stopped(c1);
    env.flush_chan(c1);
    env.sw.start(c1);
    post_fill(c1, ut_desc::make_fill(
              alloc_dst(c1, 2 * bb) + 64'd3, bb + 9, 1, 1, 0, 0, 1'b0, 2'd2, 64'h10), e);
    env.sw.ring(c1);
    finish_and_check(50000);
    check_fills();
  endtask
endclass
