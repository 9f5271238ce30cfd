// regs_counters_apart: CNT_OWN_MISS and CNT_CHAIN_STALL hold different values and each
// register reads its own counter (Registers, "Channel page", Counters: CNT_OWN_MISS counts
// fetched descriptors whose PHASE showed them not yet published, CNT_CHAIN_STALL the
// partial-chain stalls). (1) A stall and no ownership miss: CHAIN_TIMEOUT = 8 ticks, a chain's SOP
// descriptor is published and only it is counted in the doorbell, so no unpublished
// descriptor is fetched; the chain is broken after the timeout (its SOP descriptor
// completes with CHAIN_TIMEOUT and 0 bytes), CNT_CHAIN_STALL reads 1 and CNT_OWN_MISS 0.
// The chain's EOP descriptor, published and rung afterwards, belongs to the broken chain
// (also CHAIN_TIMEOUT); the counters stay. (2) Ownership misses and no stall: one
// descriptor is written with the wrong phase and the doorbell, rung three times with the
// same count, makes the fetcher fetch it again after each miss (Descriptor fetcher,
// "Rollback and retry"); CNT_OWN_MISS then equals the number of descriptor reads of the
// channel on the descriptor port (one descriptor each, one pending) and is at least 2,
// CNT_CHAIN_STALL still reads 1. The descriptor is then published and completes.
class ut_test_regs_counters_apart extends ut_test_base;
  localparam int TICKS = 8;

  function new(ut_env env);
    super.new(env, "regs_counters_apart");
    watchdog_cycles = 200000;
  endfunction

  // The specification's result for a descriptor of a broken chain.
  local function void broken(ut_exp_desc e);
    e.err       = ERR_CHAIN_TIMEOUT;
    e.rec_bytes = 0;
    e.data.delete();
  endfunction

  local task expect_counts(logic [31:0] own, logic [31:0] stall, string when);
    expect_reg(env.sw.ch_reg(0, CH_CNT_OWN_MISS), own, $sformatf("CNT_OWN_MISS %s", when));
    expect_reg(env.sw.ch_reg(0, CH_CNT_CHAIN_STALL), stall, $sformatf("CNT_CHAIN_STALL %s", when));
  endtask

  virtual task body();
    ut_exp_desc      e0;
    ut_exp_desc      e1;
    ut_exp_desc      e2;
    ut_desc          d1;
    ut_desc          d2;
    int              idx1;
    int              idx2;
    int              idx_pkt;
    int              fetches;
    bit              ok;
    longint unsigned t0;
    env.mcfg.rd_latency = 20;
    env.sw.wr(REG_CHAIN_TIMEOUT, 32'(TICKS));
    open_chan(0, 4, 1'b1);
    expect_counts(32'h0, 32'h0, "after reset");
    // (1) a stall, no ownership miss
    env.mon.clear();
    post1e(0, data_base(0) + 64'h21, 64'(BURST_BYTES + 3), 1'b1, 1'b0, 1'b0, e0);
    broken(e0);
    env.model.ch[0].open_pkt.data.delete();
    env.sw.ring(0);
    t0 = env.now();
    while (!e0.recorded && env.now() - t0 < 20000) env.wait_cycles(1);
    void'(ut_dv_report::check(e0.recorded, $sformatf("%s: no record of the held chain", name)));
    env.wait_cycles(20);
    expect_counts(32'h0, 32'h1, "after the chain stall");
    d1 = ut_desc::make(data_base(0) + 64'h3000, 64'(DATA_BYTES + 6), 1'b0, 1'b1, 32'hC0C0_0001);
    env.sw.reserve(0, d1, idx1);
    e1 = env.sw.publish(0, idx1, d1, env.sw.lap_phase(0, idx1));
    broken(e1);
    idx_pkt = -1;
    foreach (env.model.ch[0].pkt_q[i]) if (env.model.ch[0].pkt_q[i] == e1.pkt) idx_pkt = i;
    if (idx_pkt >= 0) env.model.ch[0].pkt_q.delete(idx_pkt);
    env.sw.ring(0);
    env.wait_quiet(20000, ok);
    void'(ut_dv_report::check(
        ok && e1.recorded, $sformatf("%s: no record of the broken chain's EOP descriptor", name)
    ));
    void'(ut_dv_report::check(
        env.mon.data_ar[0].size() == 0,
        $sformatf(
            "%s: %0d data reads for the broken chain", name, env.mon.data_ar[0].size())
    ));
    env.wait_cycles(20);
    expect_counts(32'h0, 32'h1, "after the broken chain's EOP descriptor");
    // (2) ownership misses, no stall
    d2 = ut_desc::make(data_base(0) + 64'h5000 + 64'd7, 64'(BURST_BYTES + 1), 1'b1, 1'b1,
                       32'hC0C0_0002);
    env.sw.reserve(0, d2, idx2);
    env.mon.clear();
    for (int k = 0; k < 3; k++) begin
      env.sw.ring(0);
      env.wait_cycles(300);
    end
    fetches = env.mon.desc_ar_cycle[0].size();
    ut_dv_report::info($sformatf("%s: %0d fetches of the unpublished descriptor", name, fetches));
    void'(ut_dv_report::check(
        fetches >= 2 && env.mon.data_ar[0].size() == 0,
        $sformatf(
            "%s: unpublished descriptor: %0d fetches (at least 2 expected), %0d data reads",
            name,
            fetches,
            env.mon.data_ar[0].size())
    ));
    expect_counts(32'(fetches), 32'h1, "after the ownership misses");
    e2 = env.sw.publish(0, idx2, d2, env.sw.lap_phase(0, idx2));
    env.sw.ring(0);
    finish_and_check(20000);
    void'(ut_dv_report::check(
        e2.recorded, $sformatf("%s: the published descriptor did not complete", name)
    ));
    expect_counts(32'(fetches), 32'h1, "at the end");
  endtask
endclass
