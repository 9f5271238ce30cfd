// chain_length: egress chains longer than the prefetch depth. CONT_ON_ERR set, the
// partial-chain timeout off. A chain of PREFETCH + 1 clean descriptors, then a chain of
// PREFETCH + 2 descriptors with a zero-length one inside, are published and rung at once.
// Specified: the prefetch store fills with one open chain, the chain is broken with
// CHAIN_LENGTH; every descriptor of it up to and including its EOP descriptor (fetched
// later) completes with CHAIN_LENGTH and 0 bytes, without a data read or an egress beat;
// ERR_LOG holds CHAIN_LENGTH and the first chain's SOP index. The model predicts the
// records (its chain-break rule). A complete chain after them is sent normally.
class ut_test_chain_length extends ut_test_base;
  function new(ut_env env);
    super.new(env, "chain_length");
    watchdog_cycles = 100000;
  endfunction

  // One chain of n descriptors on channel 0; a zero-length descriptor at position zero_at
  // (none when negative).
  local task chain(int n, int zero_at, longint unsigned a);
    longint unsigned addrs[$];
    longint unsigned lens [$];
    for (int i = 0; i < n; i++) begin
      addrs.push_back(a + 64'h1000 * 64'(i) + 64'(i));
      lens.push_back((i == zero_at) ? 64'd0 : 64'(BURST_BYTES + i));
    end
    post_chain(0, addrs, lens);
  endtask

  virtual task body();
    ut_exp_desc        e;
    bit                ok;
    logic       [31:0] v;
    env.mcfg.rd_latency = 20;
    env.sw.wr(REG_CHAIN_TIMEOUT, 32'd0);
    open_chan(0, 5, 1'b1);
    env.mon.clear();
    chain(PREFETCH + 1, -1, data_base(0) + 64'h10_0000);
    chain(PREFETCH + 2, 1, data_base(0) + 64'h20_0000);
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: the broken chains did not complete", name)));
    void'(ut_dv_report::check(
        env.mon.data_ar[0].size() == 0 && env.sink.beats == 0,
        $sformatf(
            "%s: %0d data reads and %0d egress beats for the broken chains",
            name,
            env.mon.data_ar[0].size(),
            env.sink.beats)
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 2 * PREFETCH + 3,
        $sformatf(
            "%s: %0d records, expected %0d", name, env.cpl_sb.records[0], 2 * PREFETCH + 3)
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_ERR_LOG), v);
    void'(ut_dv_report::check(
        v[ERR_LOG_VALID] && v[3:0] == 4'(ERR_CHAIN_LENGTH) && v[31:16] == 0,
        $sformatf(
            "%s: ERR_LOG 0x%08h, expected CHAIN_LENGTH at index 0", name, v)
    ));
    // a complete chain works
    post1e(0, data_base(0) + 64'h30_0003, 64'(BURST_BYTES + 1), 1'b1, 1'b0, 1'b0, e);
    post1e(0, data_base(0) + 64'h30_4000, 64'(2 * DATA_BYTES + 5), 1'b0, 1'b1, 1'b0, e);
    env.sw.ring(0);
    finish_and_check(20000);
    void'(ut_dv_report::check(e.recorded, $sformatf("%s: complete chain not recorded", name)));
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[0] == 1,
        $sformatf(
            "%s: %0d complete packets, expected 1", name, env.eg_sb.pkts_ok[0])
    ));
  endtask
endclass
