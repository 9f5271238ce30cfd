// error_resume: error-halt on an early code and recovery by RUN. CONT_ON_ERR is clear; the
// second of four one-descriptor packets has X_LEN = 0 (INTERNAL, no bus access). The
// descriptor port answers after 300 cycles and the doorbell of the last two descriptors is
// rung when the first fetch has returned, so they reach the prefetch store after the
// error-halt and wait there. Checked: the failing record carries INTERNAL with 0 bytes
// (model), the channel enters ERROR and then reads STOPPED, ERR_LOG holds INTERNAL and the
// descriptor's ring index, IRQ_STATUS.ERR and the level line are set; exactly the first two
// descriptors have records (the test fails if a later one was accepted), nothing after them
// is read or sent. After the clears, RUN resumes the channel at the next descriptor: the
// rest complete with their records and packets, the state is RUNNING, a later packet too.
class ut_test_error_resume extends ut_test_base;
  function new(ut_env env);
    super.new(env, "error_resume");
  endfunction

  virtual task body();
    ut_axis_collect         col;
    ut_exp_desc             ex      [$];
    ut_exp_desc             rest    [$];
    ut_exp_desc             resumed [$];
    ut_exp_desc             e;
    byte unsigned           b       [$];
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    bit                     ok;
    logic            [31:0] v;
    int                     n;
    int                     npk;
    longint unsigned        t0;
    col = new();
    env.sink.add_observer(col);
    env.mcfg.rd_latency = 40;
    env.sw.setup_chan(0, 4, 1'b0);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    env.mon.clear();
    env.dcfg.rd_latency = 300;
    for (int i = 0; i < 4; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(11 * i),
             (i == 1) ? 64'd0 : 64'(2 * BURST_BYTES + 7 * i), 1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
      if (i == 1) begin
        env.sw.ring(0);
        t0 = env.now();
        while (env.mon.desc_rlast_cycle[0].size() == 0 && env.now() - t0 < 5000) begin
          env.wait_cycles(1);
        end
      end
    end
    void'(ut_dv_report::check(
        ex[1].err == ERR_INTERNAL && ex[1].rec_bytes == 0,
        $sformatf(
            "%s: the model predicts %s for the zero length", name, ex[1].err.name())
    ));
    env.sw.ring(0);
    wait_chan_state(0, ST_ERROR, 40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: the channel did not enter ERROR", name)));
    expect_stopped(0);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR && stopped,
        $sformatf(
            "%s: state %s stopped %0d, expected ERROR and STOPPED", name, st.name(), stopped)
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
               (32'(ex[1].index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_INTERNAL), "ERR_LOG");
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, "IRQ_STATUS");
    void'(ut_dv_report::check(env.sys.irq === 1'b1, $sformatf("%s: irq line low in ERROR", name)));
    // a prefix of the ring is recorded: at least the failing descriptor
    n = 0;
    while (n < ex.size() && ex[n].recorded) n++;
    void'(ut_dv_report::check(
        n == 2, $sformatf("%s: %0d records at the error-halt, expected 2", name, n)
    ));
    for (int i = n; i < ex.size(); i++) begin
      void'(ut_dv_report::check(
          !ex[i].recorded && ars_of(
              0, ex[i]
          ) == 0,
          $sformatf(
              "%s: descriptor %0d recorded or read after the error-halt", name, i)
      ));
    end
    ut_dv_report::info($sformatf("%s: %0d descriptors recorded at the error-halt", name, n));
    npk = 0;
    for (int i = 0; i < n; i++) if (ex[i].data.size() > 0) npk++;
    void'(ut_dv_report::check(
        col.got[0].size() == npk,
        $sformatf(
            "%s: %0d packets before the resume, expected %0d", name, col.got[0].size(), npk)
    ));
    env.wait_cycles(50);
    env.end_check();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.wait_cycles(10);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, $sformatf("%s: irq line high after the clears", name)
    ));
    // resume at the next descriptor
    for (int i = n; i < ex.size(); i++) rest.push_back(ex[i]);
    expect_resume(0, rest, resumed);
    env.sw.start(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: the resumed channel did not finish", name)));
    foreach (resumed[i]) begin
      void'(ut_dv_report::check(
          resumed[i].recorded,
          $sformatf(
              "%s: descriptor %0d not recorded after the resume", name, n + i)
      ));
    end
    void'(ut_dv_report::check(
        col.got[0].size() == 3,
        $sformatf(
            "%s: %0d packets in all, expected 3", name, col.got[0].size())
    ));
    if (col.got[0].size() == 3) begin
      exp_bytes(ex, 3, 3, b);
      void'(check_pkt(col.got[0][2], b, $sformatf("%s: last packet", name)));
    end
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_RUNNING, $sformatf("%s: state %s after the resume", name, st.name())
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG), 32'h0, "ERR_LOG VALID after the resume",
               32'h1 << ERR_LOG_VALID);
    post1(0, data_base(0) + 64'h40_0003, 64'(BURST_BYTES + 1));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
