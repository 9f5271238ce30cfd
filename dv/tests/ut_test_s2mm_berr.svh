// s2mm_berr: write responses with errors. Receive buffers of four bursts, one packet each;
// the data port answers SLVERR, DECERR or EXOKAY (error ranges on writes) at the first,
// a middle and the last burst: the record carries WR_SLAVE (SLVERR, EXOKAY) or WR_DECODE
// (DECERR) with all the bytes, the later bursts are still written (memory image: an
// EXOKAY burst is committed, SLVERR and DECERR leave the bytes as they were); two failing
// bursts: the first in address-walk order decides; a trimmed last burst that fails; a
// keyhole buffer whose burst fails. CONT_ON_ERR: the channel keeps running; ERR_LOG keeps
// the first. Without CONT_ON_ERR the channel enters ERROR after the record and runs again
// on RUN = 1.
class ut_test_s2mm_berr extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_berr");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng                  rng;
    ut_desc                 d;
    ut_exp_desc             e;
    logic            [ 1:0] resps[3];
    int                     poss [3];
    longint unsigned        a;
    longint unsigned        bb;
    logic            [31:0] v;
    err_e                   want;
    int                     k;
    bit                     ok;
    int                     c1;
    rng   = new(env.seed, 1212);
    bb    = 64'(BURST_BYTES);
    resps = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_EXOKAY};
    poss  = '{0, 1, 3};
    open_s2mm(0, 5);
    k = 0;
    foreach (resps[r]) begin
      foreach (poss[p]) begin
        a = dst_base(0) + 64'(k) * 64'h1_0000;
        env.mcfg.add_range(a + 64'(poss[p]) * bb + 64'(DATA_BYTES),
                           a + 64'(poss[p]) * bb + 64'(DATA_BYTES), resps[r], 1'b0, 1'b1);
        post_rx(0, a, 4 * bb, e);
        void'(send_bytes(0, int'(4 * bb), rng));
        want = (resps[r] == AXI_RESP_DECERR) ? ERR_WR_DECODE : ERR_WR_SLAVE;
        expect_wdesc(e, 4 * bb, 1'b1, want, $sformatf("resp %0d at burst %0d", resps[r], poss[p]));
        k++;
      end
      env.sw.ring(0);
    end
    // two failing bursts: SLVERR in the middle, DECERR in the last: WR_SLAVE
    a = dst_base(0) + 64'(k++) * 64'h1_0000;
    env.mcfg.add_range(a + bb, a + bb, AXI_RESP_SLVERR, 1'b0, 1'b1);
    env.mcfg.add_range(a + 3 * bb, a + 3 * bb, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_rx(0, a, 4 * bb, e);
    void'(send_bytes(0, int'(4 * bb), rng));
    expect_wdesc(e, 4 * bb, 1'b1, ERR_WR_SLAVE, "SLVERR then DECERR");
    // a packet ending in the failing burst (trimmed), unaligned buffer
    a = dst_base(0) + 64'(k++) * 64'h1_0000 + 64'd3;
    env.mcfg.add_range(a + 2 * bb, a + 2 * bb, AXI_RESP_DECERR, 1'b0, 1'b1);
    post_rx(0, a, 4 * bb, e);
    void'(send_bytes(0, int'(2 * bb) + 5, rng));
    expect_wdesc(e, 2 * bb + 5, 1'b1, ERR_WR_DECODE, "trimmed failing burst");
    // a keyhole buffer into a failing word
    a = dst_base(0) + 64'(k++) * 64'h1_0000;
    env.mcfg.add_range(a, a + 64'(DATA_BYTES) - 1, AXI_RESP_SLVERR, 1'b0, 1'b1);
    d = s2mm_desc(a, 2 * bb, 1, 1, 0, 0, 1'b1);
    post_s2mm_d(0, d, e);
    void'(send_bytes(0, int'(2 * bb), rng));
    expect_wdesc(e, 2 * bb, 1'b1, ERR_WR_SLAVE, "keyhole burst fails");
    env.sw.ring(0);
    finish_and_check(200000);
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[8] && v[3:0] == 4'(ERR_WR_SLAVE) && v[31:16] == 0,
        $sformatf(
            "s2mm_berr: ERR_LOG 0x%08h, expected the first error (WR_SLAVE, index 0)", v)
    ));
    // without CONT_ON_ERR: ERROR after the failing record, RUN = 1 resumes
    c1 = (NUM_CH > 1) ? 1 : 0;
    if (c1 == 0) begin
      env.sw.abort(0);
      expect_stopped(0);
      env.flush_chan(0);
    end
    env.sw.setup_chan(c1, 4, 1'b0, 0, 1, 1'b0, -1, -1, DIR_S2MM);
    env.sw.start(c1);
    a = dst_base(c1) + 64'h80_0000;
    env.mcfg.add_range(a, a, AXI_RESP_SLVERR, 1'b0, 1'b1);
    post_rx(c1, a, bb, e);
    void'(send_bytes(c1, int'(bb), rng));
    env.sw.ring(c1);
    expect_records(c1, 1);
    wait_chan_state(c1, ST_ERROR, 5000, ok);
    void'(ut_dv_report::check(
        ok, "s2mm_berr: no ERROR after a failing record without CONT_ON_ERR"
    ));
    expect_stopped(c1);
    env.flush_chan(c1);
    env.sw.start(c1);
    post_rx(c1, a + 64'h1_0000, bb, e);
    void'(send_bytes(c1, int'(bb) - 1, rng));
    env.sw.ring(c1);
    finish_and_check(50000);
  endtask
endclass
