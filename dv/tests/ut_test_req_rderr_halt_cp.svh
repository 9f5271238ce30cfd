// req_rderr_halt_cp (requirement test case with copy and S2MM traffic): a read error hits
// the first descriptor of an open packet and is followed by a halt, while copies
// (chiplet-io: channels 1 and 2; link-bringup: channel 1) and S2MM packets (chiplet-io:
// channel 3) run on the other channels, kept topped up. The cases and checks of
// req_rderr_halt on channel 0: read latency 400 and one read credit; case 1 error-halt
// (CONT_ON_ERR clear) inside the window while the second descriptor still has bursts to
// issue: RD_SLAVE in the record, ERR_LOG, IRQ_STATUS.ERR and the level line, ERROR with
// STOPPED, the packet closed with TLAST on the last byte of the second descriptor, records
// of the first two only, RUN resumes at the next descriptor; case 2 (CONT_ON_ERR set): RUN
// falls as soon as the failing beat has returned, the packet closes on the first
// descriptor's last byte, only its record, STOPPED, resume at the second. The checks between
// the steps are those of channel 0 (no read burst of it outstanding; its scoreboards); the
// others are checked at the end (model, scoreboards, the bench's copy check). The copies
// carry no error: the SLVERR range lies in channel 0's source only.
class ut_test_req_rderr_halt_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_rderr_halt_cp");
    watchdog_cycles = 700000;
  endfunction

  // The chain at a (the first descriptor reads its failing word in its first burst) and a
  // one-descriptor packet after it; returns the expectations in ring order.
  local task post_packets(longint unsigned a, ref ut_exp_desc ex[$]);
    ut_exp_desc e;
    ex.delete();
    for (int i = 0; i < PREFETCH; i++) begin
      post1e(0, a + 64'(i) * 64'h1000 + 64'(3 * i), 64'(((i == 1) ? 3 : 2) * BURST_BYTES + 5),
             i == 0, i == PREFETCH - 1, 1'b0, e);
      ex.push_back(e);
    end
    post1e(0, a + 64'h8000 + 64'd7, 64'(BURST_BYTES + 3), 1'b1, 1'b1, 1'b0, e);
    ex.push_back(e);
  endtask

  // Wait for the channel's STATE to read s; returns 0 on timeout.
  local task wait_state(input chan_state_e s, input int timeout, output bit ok);
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    longint unsigned t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < longint'(timeout)) begin
      env.sw.status(0, st, stopped, busy);
      if (st == s) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // After STOPPED: records of ex[0..last] written and none of the others; nothing of the
  // others read; one packet since npk with the bytes of ex[0..last], ended by TLAST.
  local function void check_cut(ut_axis_collect col, int npk, ut_exp_desc ex[$], int last,
                                string what);
    byte unsigned b[$];
    foreach (ex[i]) begin
      void'(ut_dv_report::check(
          ex[i].recorded == (i <= last),
          $sformatf(
              "%s: %s: descriptor %0d record %0s",
              name,
              what,
              i,
              (i <= last) ? "missing" : "written, it was not accepted")
      ));
      if (i > last) begin
        void'(ut_dv_report::check(
            ars_of(
                0, ex[i]
            ) == 0,
            $sformatf(
                "%s: %s: unaccepted descriptor %0d was read", name, what, i)
        ));
      end
    end
    void'(ut_dv_report::check(
        col.got[0].size() == npk + 1 && !env.sink.pkt_open(
            0
        ),
        $sformatf(
            "%s: %s: %0d packets ended, expected 1 (open %0d)",
            name,
            what,
            col.got[0].size() - npk,
            env.sink.pkt_open(
                0
            ))
    ));
    if (col.got[0].size() == npk + 1) begin
      exp_bytes(ex, 0, last, b);
      void'(check_pkt(col.got[0][npk], b, $sformatf("%s: %s: packet", name, what)));
    end
  endfunction

  // Resume by RUN at ex[first]: the rest of the chain leaves as a new packet, then the
  // one-descriptor packet; every record is written.
  local task check_resume(ut_axis_collect col, ut_exp_desc ex[$], int first, string what);
    ut_exp_desc   rest   [$];
    ut_exp_desc   resumed[$];
    byte unsigned b      [$];
    bit           ok;
    int           npk;
    int           want;
    for (int i = first; i < ex.size(); i++) rest.push_back(ex[i]);
    expect_resume(0, rest, resumed);
    npk = col.got[0].size();
    env.sw.start(0);
    wait_chan_quiet(0, 60000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: resumed work did not finish", name, what)));
    foreach (resumed[i]) begin
      void'(ut_dv_report::check(
          resumed[i].recorded,
          $sformatf(
              "%s: %s: no record of descriptor %0d after the resume", name, what, first + i)
      ));
    end
    want = (first < PREFETCH) ? 2 : 1;
    void'(ut_dv_report::check(
        col.got[0].size() == npk + want,
        $sformatf(
            "%s: %s: %0d packets after the resume, expected %0d",
            name,
            what,
            col.got[0].size() - npk,
            want)
    ));
    if (col.got[0].size() == npk + want) begin
      if (want == 2) begin
        exp_bytes(ex, first, PREFETCH - 1, b);
        void'(check_pkt(col.got[0][npk], b, $sformatf("%s: %s: rest of the chain", name, what)));
      end
      exp_bytes(ex, PREFETCH, PREFETCH, b);
      void'(check_pkt(col.got[0][npk+want-1], b, $sformatf("%s: %s: next packet", name, what)));
    end
    wait_topup(50);
    chan_end_check(0);
  endtask

  virtual task body();
    ut_axis_collect         col;
    ut_exp_desc             ex      [$];
    longint unsigned        a;
    longint unsigned        t0;
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    bit                     ok;
    logic            [31:0] v;
    int                     npk;
    int                     n_at;
    col = new();
    env.sink.add_observer(col);
    env.mcfg.rd_latency = 400;
    // case 1: error-halt
    a                   = data_base(0) + 64'h10_0000;
    env.mcfg.add_range(a + 64'(DATA_BYTES), a + 64'(2 * DATA_BYTES) - 1, AXI_RESP_SLVERR);
    env.sw.setup_chan(0, 4, 1'b0, 0, 1, 1'b0, 1);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    start_background();
    post_packets(a, ex);
    void'(ut_dv_report::check(
        ex[0].err == ERR_RD_SLAVE,
        $sformatf(
            "%s: the model predicts %s for the first descriptor", name, ex[0].err.name())
    ));
    env.mon.clear();
    npk = col.got[0].size();
    env.sw.ring(0);
    wait_state(ST_ERROR, 60000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: case 1: the channel did not enter ERROR", name)));
    n_at = ars_of(0, ex[1]);
    expect_stopped_topup(0, 60000);
    // the window: the error landed while the open packet's second descriptor had bursts to
    // issue, and nothing after it had been accepted
    void'(ut_dv_report::check(
        n_at > 0 && n_at < ars_of(
            0, ex[1]
        ),
        $sformatf(
            "%s: case 1: error-halt outside the window (%0d of %0d bursts of %s)",
            name,
            n_at,
            ars_of(
                0, ex[1]
            ),
            "the second descriptor issued at ERROR")
    ));
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR,
        $sformatf(
            "req_rderr_halt_cp: state %s after the read error, expected ERROR", st.name())
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 16'(ex[0].index),
        $sformatf(
            "req_rderr_halt_cp: ERR_LOG 0x%08h, expected RD_SLAVE at index %0d", v, ex[0].index)
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_IRQ_STATUS), v);
    void'(ut_dv_report::check(
        v[IRQ_STATUS_ERR], $sformatf("req_rderr_halt_cp: IRQ_STATUS 0x%08h without ERR", v)
    ));
    void'(ut_dv_report::check(env.sys.irq === 1'b1, "req_rderr_halt_cp: irq line low in ERROR"));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0, "req_rderr_halt_cp: STOPPED with read bursts of ch0 outstanding"
    ));
    check_cut(col, npk, ex, 1, "case 1");
    wait_topup(50);
    chan_end_check(0);
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.wait_cycles(10);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, "req_rderr_halt_cp: irq line high after IRQ_STATUS.ERR was cleared"
    ));
    // recovery by RUN: resume at the next descriptor
    check_resume(col, ex, 2, "case 1");
    abort_restart_topup(0);
    // case 2: continue on error, then RUN falls
    env.mcfg.ranges.delete();
    a = data_base(0) + 64'h20_0000;
    env.mcfg.add_range(a + 64'(DATA_BYTES), a + 64'(2 * DATA_BYTES) - 1, AXI_RESP_SLVERR);
    env.sw.halt(0);
    expect_stopped_topup(0);
    env.flush_chan(0);
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0, 1);
    env.sw.start(0);
    env.mon.clear();
    post_packets(a, ex);
    npk = col.got[0].size();
    env.sw.ring(0);
    t0 = env.now();
    while (env.mon.resp_count[AXI_RESP_SLVERR] == 0 && env.now() - t0 < 20000) begin
      env.wait_cycles(1);
    end
    env.sw.halt(0);
    n_at = ars_of(0, ex[0]);
    void'(ut_dv_report::check(
        ars_of(
            0, ex[1]
        ) == 0,
        $sformatf(
            "%s: case 2: the second descriptor was read before the halt", name)
    ));
    expect_stopped_topup(0);
    void'(ut_dv_report::check(
        n_at < ars_of(
            0, ex[0]
        ),
        $sformatf(
            "%s: case 2: halt outside the window (%0d of %0d bursts issued)",
            name,
            n_at,
            ars_of(
                0, ex[0]
            ))
    ));
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_STOPPED,
        $sformatf(
            "req_rderr_halt_cp: state %s after the halt, expected STOPPED", st.name())
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 16'(ex[0].index),
        $sformatf(
            "%s: case 2: ERR_LOG 0x%08h, expected RD_SLAVE at index %0d", name, v, ex[0].index)
    ));
    check_cut(col, npk, ex, 0, "case 2");
    wait_topup(50);
    chan_end_check(0);
    check_resume(col, ex, 1, "case 2");
    abort_restart_topup(0);
    post1(0, data_base(0) + 64'h30_0000 + 64'd1, 64'(BURST_BYTES + 9));
    env.sw.ring(0);
    finish_copies(200000);
  endtask
endclass
