// desc_read_error: error responses on the descriptor port for a fetch. Case 1 (CONT_ON_ERR
// clear): the first beat of descriptor 1 answers SLVERR; specified: no record for it (a
// descriptor read error writes none), ERR_LOG = RD_SLAVE with its ring slot, ERROR and then
// STOPPED, IRQ_STATUS.ERR, nothing of it or of the descriptor after it is read on the data
// port, CPL_IDX counts only the record before it. After the clears, RUN fetches both again
// from the failing slot (Descriptor fetcher, "Rollback and retry"), and a doorbell follows
// at once: they complete (which of the two starts the fetch is not checked here;
// desc_read_error_late checks RUN alone). Case 2 (CONT_ON_ERR set): DECERR on a descriptor
// gives RD_DECODE in ERR_LOG, the channel stays RUNNING and writes no record within 200
// cycles (the retry interval is about 4,096 cycles); a doorbell after the error range is
// gone fetches it again and it completes.
class ut_test_desc_read_error extends ut_test_base;
  function new(ut_env env);
    super.new(env, "desc_read_error");
  endfunction

  virtual task body();
    ut_exp_desc             ex      [$];
    ut_exp_desc             e;
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    bit                     ok;
    longint unsigned        da;
    longint unsigned        t0;
    logic            [31:0] v;
    env.mcfg.rd_latency = 20;
    env.sw.setup_chan(0, 4, 1'b0);
    env.sw.setup_irq(0, 1'b1, 1'b0);
    env.sw.start(0);
    post1e(0, data_base(0) + 64'd5, 64'(BURST_BYTES + 3), 1'b1, 1'b1, 1'b0, e);
    ex.push_back(e);
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(ok && ex[0].recorded, $sformatf("%s: first packet", name)));
    // case 1: SLVERR on the first beat of descriptor 1
    da = env.sw.ring_base[0] + 64'd64;
    env.dcfg.add_range(da, da + 63, AXI_RESP_SLVERR, 1'b1, 1'b0);
    for (int i = 1; i < 3; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000, 64'(BURST_BYTES + i), 1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
    end
    env.mon.clear();
    env.sw.ring(0);
    wait_chan_state(0, ST_ERROR, 20000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: case 1: the channel did not enter ERROR", name)));
    expect_stopped(0);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_ERROR && stopped && !busy,
        $sformatf(
            "%s: case 1: state %s stopped %0d busy %0d", name, st.name(), stopped, busy)
    ));
    void'(ut_dv_report::check(
        env.dport.stats.rd_err_beats > 0, $sformatf("%s: case 1: no error beat was sent", name)
    ));
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
               (32'd1 << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_RD_SLAVE), "case 1: ERR_LOG");
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR, "case 1: IRQ_STATUS");
    expect_reg(env.sw.ch_reg(0, CH_CPL_IDX), 32'd1, "case 1: CPL_IDX");
    void'(ut_dv_report::check(env.sys.irq === 1'b1, $sformatf("%s: irq line low in ERROR", name)));
    void'(ut_dv_report::check(
        env.mon.data_ar[0].size() == 0 && !ex[1].recorded && !ex[2].recorded,
        $sformatf(
            "%s: case 1: %0d data reads, records %0d %0d after the error",
            name,
            env.mon.data_ar[0].size(),
            ex[1].recorded,
            ex[2].recorded)
    ));
    // recovery: RUN (which fetches the failing slot again by itself), then a doorbell
    env.dcfg.ranges.delete();
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'h1 << ERR_LOG_VALID);
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_ERR);
    env.sw.start(0);
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(
        ok && ex[1].recorded && ex[2].recorded,
        $sformatf(
            "%s: case 1: descriptors 1 and 2 not completed after the resume", name)
    ));
    env.wait_cycles(50);
    env.end_check();
    // case 2: DECERR with CONT_ON_ERR set
    abort_and_restart(0);
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.start(0);
    ex.delete();
    da = env.sw.ring_base[0];
    env.dcfg.add_range(da, da + 63, AXI_RESP_DECERR, 1'b1, 1'b0);
    for (int i = 0; i < 2; i++) begin
      post1e(0, data_base(0) + 64'h2_0000 + 64'(i) * 64'h1000 + 64'd9, 64'(2 * BURST_BYTES + i),
             1'b1, 1'b1, 1'b0, e);
      ex.push_back(e);
    end
    env.mon.clear();
    env.sw.ring(0);
    t0 = env.now();
    v  = 0;
    while (!v[ERR_LOG_VALID] && env.now() - t0 < 20000) env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v == ((32'h1 << ERR_LOG_VALID) | 32'(ERR_RD_DECODE)),
        $sformatf(
            "%s: case 2: ERR_LOG 0x%08h, expected RD_DECODE at slot 0", name, v)
    ));
    env.wait_cycles(200);
    env.sw.status(0, st, stopped, busy);
    void'(ut_dv_report::check(
        st == ST_RUNNING, $sformatf("%s: case 2: state %s, expected RUNNING", name, st.name())
    ));
    void'(ut_dv_report::check(
        env.mon.data_ar[0].size() == 0 && !ex[0].recorded,
        $sformatf(
            "%s: case 2: read or record after the descriptor read error", name)
    ));
    env.dcfg.ranges.delete();
    env.sw.ring(0);
    finish_and_check(20000);
    void'(ut_dv_report::check(
        ex[0].recorded && ex[1].recorded, $sformatf("%s: case 2: records missing", name)
    ));
  endtask
endclass
