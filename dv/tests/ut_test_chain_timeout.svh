// chain_timeout: the partial-chain timeout. CHAIN_TIMEOUT = 8 ticks of 16 cycles and
// CONT_ON_ERR set. A chain's SOP descriptor is published and its EOP descriptor is written
// with the wrong phase (not published), the doorbell counts both. Specified: the held chain
// is broken after the timeout (one tick of 16 cycles either way): the SOP descriptor
// completes with CHAIN_TIMEOUT and 0 bytes, without a data read or an egress beat;
// CNT_CHAIN_STALL counts one stall; ERR_LOG holds CHAIN_TIMEOUT and the SOP descriptor's
// ring index. The EOP descriptor, published later, belongs to the broken chain and also
// completes with CHAIN_TIMEOUT. A complete chain after it is sent normally and the counter
// stays at one. The expected records of the broken chain are the model's with the code and
// byte count replaced (Descriptor fetcher, "Prefetch store and offers", chain breaks).
class ut_test_chain_timeout extends ut_test_base;
  localparam int TICKS = 8;

  function new(ut_env env);
    super.new(env, "chain_timeout");
  endfunction

  // The specification's result for a descriptor of a broken chain.
  local function void broken(ut_exp_desc e);
    e.err       = ERR_CHAIN_TIMEOUT;
    e.rec_bytes = 0;
    e.data.delete();
  endfunction

  virtual task body();
    ut_exp_desc             e0;
    ut_exp_desc             e1;
    ut_exp_desc             e;
    ut_desc                 d1;
    int                     idx1;
    int                     idx_pkt;
    bit                     ok;
    longint unsigned        t0;
    longint unsigned        t_rec;
    logic            [31:0] v;
    env.mcfg.rd_latency = 20;
    env.sw.wr(REG_CHAIN_TIMEOUT, 32'(TICKS));
    expect_reg(REG_CHAIN_TIMEOUT, 32'(TICKS), "CHAIN_TIMEOUT");
    open_chan(0, 4, 1'b1);
    env.mon.clear();
    post1e(0, data_base(0) + 64'h11, 64'(BURST_BYTES + 5), 1'b1, 1'b0, 1'b0, e0);
    broken(e0);
    env.model.ch[0].open_pkt.data.delete();
    d1 = ut_desc::make(data_base(0) + 64'h2000, 64'(DATA_BYTES + 2), 1'b0, 1'b1, 32'hB0B0_0001);
    env.sw.reserve(0, d1, idx1);
    env.sw.ring(0);
    t0 = env.now();
    while (!e0.recorded && env.now() - t0 < 20000) env.wait_cycles(1);
    t_rec = env.now();
    void'(ut_dv_report::check(e0.recorded, $sformatf("%s: no record of the held chain", name)));
    ut_dv_report::info(
        $sformatf("%s: record of the broken chain %0d cycles after the doorbell", name, t_rec - t0
        ));
    void'(ut_dv_report::check(
        t_rec - t0 >= longint'(16 * (TICKS - 1)) && t_rec - t0 <= longint'(16 * (TICKS + 1) + 200),
        $sformatf(
            "%s: chain broken %0d cycles after the doorbell, timeout %0d cycles",
            name,
            t_rec - t0,
            16 * TICKS)
    ));
    env.wait_cycles(20);
    expect_reg(env.sw.ch_reg(0, CH_CNT_CHAIN_STALL), 32'h1, "CNT_CHAIN_STALL");
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG),
               (32'(e0.index) << 16) | (32'h1 << ERR_LOG_VALID) | 32'(ERR_CHAIN_TIMEOUT),
               "ERR_LOG");
    // the EOP descriptor arrives late: still part of the broken chain
    e1 = env.sw.publish(0, idx1, d1, env.sw.lap_phase(0, idx1));
    broken(e1);
    idx_pkt = -1;
    foreach (env.model.ch[0].pkt_q[i]) if (env.model.ch[0].pkt_q[i] == e1.pkt) idx_pkt = i;
    if (idx_pkt >= 0) env.model.ch[0].pkt_q.delete(idx_pkt);
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(
        ok && e1.recorded, $sformatf("%s: no record of the late EOP descriptor", name)
    ));
    void'(ut_dv_report::check(
        env.mon.data_ar[0].size() == 0 && env.sink.beats == 0,
        $sformatf(
            "%s: %0d data reads and %0d egress beats for the broken chain",
            name,
            env.mon.data_ar[0].size(),
            env.sink.beats)
    ));
    // a complete chain works
    post1e(0, data_base(0) + 64'h4003, 64'(BURST_BYTES + 1), 1'b1, 1'b0, 1'b0, e);
    post1e(0, data_base(0) + 64'h6000, 64'(2 * DATA_BYTES + 5), 1'b0, 1'b1, 1'b0, e);
    env.sw.ring(0);
    finish_and_check(20000);
    void'(ut_dv_report::check(e.recorded, $sformatf("%s: complete chain not recorded", name)));
    expect_reg(env.sw.ch_reg(0, CH_CNT_CHAIN_STALL), 32'h1, "CNT_CHAIN_STALL at the end");
  endtask
endclass
