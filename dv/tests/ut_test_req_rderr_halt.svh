// req_rderr_halt (requirement test case): a read error hits the first descriptor of an open
// packet and is followed by a halt. Read latency 400 cycles and one read credit, so the
// sequencer holds each descriptor for a read round trip per burst. A chain of PREFETCH
// descriptors (the second of four bursts) is followed by a one-descriptor packet.
// Case 1, error-halt (CONT_ON_ERR clear): the error event comes with the failing record,
// which waits for the second descriptor's first bytes (the packer holds the last beat). The
// test fails unless ERROR was entered while the second descriptor still had bursts to
// issue and nothing after it was read. Checked: RD_SLAVE in the record (model), ERR_LOG code
// and ring index, IRQ_STATUS.ERR and the level line, ERROR with STOPPED, the packet closed
// with TLAST on the last byte of the second descriptor, records of the first two only; then
// RUN resumes at the next descriptor (the rest of the chain as a new packet, then the
// other packet) and the line falls after the clears; the case ends with an abort.
// Case 2 (CONT_ON_ERR set): RUN falls as soon as the failing beat has returned, while the
// first descriptor still has bursts to issue and the second is not accepted (checked):
// the packet closes with TLAST on the first descriptor's last byte, only its record
// (RD_SLAVE) is written, the error is logged, STOPPED; RUN resumes at the second. With a
// PREFETCH of 2 (link-bringup) case 1 has no unaccepted descriptor left in the chain.
class ut_test_req_rderr_halt extends ut_test_base;
  function new(ut_env env);
    super.new(env, "req_rderr_halt");
    watchdog_cycles = 400000;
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
    env.wait_quiet(60000, ok);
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
    env.wait_cycles(50);
    env.end_check();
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
    expect_stopped(0, 60000);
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
            "req_rderr_halt: state %s after the read error, expected ERROR", st.name())
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 16'(ex[0].index),
        $sformatf(
            "req_rderr_halt: ERR_LOG 0x%08h, expected RD_SLAVE at index %0d", v, ex[0].index)
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_IRQ_STATUS), v);
    void'(ut_dv_report::check(
        v[IRQ_STATUS_ERR], $sformatf("req_rderr_halt: IRQ_STATUS 0x%08h without ERR", v)
    ));
    void'(ut_dv_report::check(env.sys.irq === 1'b1, "req_rderr_halt: irq line low in ERROR"));
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, "req_rderr_halt: STOPPED with read bursts outstanding"
    ));
    check_cut(col, npk, ex, 1, "case 1");
    env.wait_cycles(50);
    env.end_check();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.wait_cycles(10);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, "req_rderr_halt: irq line high after IRQ_STATUS.ERR was cleared"
    ));
    // recovery by RUN: resume at the next descriptor
    check_resume(col, ex, 2, "case 1");
    abort_and_restart(0);
    // case 2: continue on error, then RUN falls
    env.mcfg.ranges.delete();
    a = data_base(0) + 64'h20_0000;
    env.mcfg.add_range(a + 64'(DATA_BYTES), a + 64'(2 * DATA_BYTES) - 1, AXI_RESP_SLVERR);
    env.sw.halt(0);
    expect_stopped(0);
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
    expect_stopped(0);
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
            "req_rderr_halt: state %s after the halt, expected STOPPED", st.name())
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_RD_SLAVE) && v[31:16] == 16'(ex[0].index),
        $sformatf(
            "%s: case 2: ERR_LOG 0x%08h, expected RD_SLAVE at index %0d", name, v, ex[0].index)
    ));
    check_cut(col, npk, ex, 0, "case 2");
    env.wait_cycles(50);
    env.end_check();
    check_resume(col, ex, 1, "case 2");
    abort_and_restart(0);
    post1(0, data_base(0) + 64'h30_0000 + 64'd1, 64'(BURST_BYTES + 9));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
