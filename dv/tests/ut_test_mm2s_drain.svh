// mm2s_drain: DRAIN during a long transfer with a stalled sink: no further data beat (but
// the one already offered), the open packet is closed by one null beat (TKEEP zero, TLAST),
// every outstanding read burst completes on the bus, no record, STOPPED rises with nothing
// outstanding. DRAIN of a stopped channel, then a posted
// descriptor and a doorbell: nothing is accepted (no beat, no record) until the next start.
// An abort ends each case; the next transfer is complete.
class ut_test_mm2s_drain extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_drain");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    longint unsigned t0;
    int              beats0;
    int              nulls0;
    env.mcfg.rd_latency = 80;
    open_chan(0, 4);
    env.sink.stall_before_beat(5, 100000);
    post1(0, data_base(0) + 64'h10_0000 + 64'd3, 64'(16 * BURST_BYTES));
    post1(0, data_base(0) + 64'h20_0000, 64'(BURST_BYTES));
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.beats < 5 && env.now() - t0 < 20000) env.wait_cycles(1);
    env.wait_cycles(30);
    void'(ut_dv_report::check(
        env.mport.outstanding() > 0, "mm2s_drain: no read burst outstanding at the drain"
    ));
    void'(ut_dv_report::check(
        env.sink.pkt_open(0), "mm2s_drain: the packet of ch0 is not open at the drain"
    ));
    env.sw.drain(0);
    env.wait_cycles(300);
    beats0 = env.sink.beats - env.sink.null_beats;
    nulls0 = env.sink.null_closes[0];
    env.sink.set_always();
    expect_stopped(0);
    void'(ut_dv_report::check(
        env.sink.beats - env.sink.null_beats <= beats0 + 1,
        $sformatf(
            "mm2s_drain: %0d data beats after the drain",
            env.sink.beats - env.sink.null_beats - beats0)
    ));
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1,
        $sformatf(
            "mm2s_drain: %0d null closes of the open packet, expected 1",
            env.sink.null_closes[0] - nulls0)
    ));
    expect_no_open_packet(0);
    void'(ut_dv_report::check(env.cpl_sb.records[0] == 0, "mm2s_drain: a record after the drain"));
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, "mm2s_drain: STOPPED with read bursts outstanding"
    ));
    env.end_check();
    abort_and_restart(0);
    // drain of a stopped channel: nothing accepted until the next start
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.drain(0);
    expect_stopped(0);
    beats0 = env.sink.beats;
    post1(0, data_base(0) + 64'h30_0000, 64'(BURST_BYTES));
    env.sw.ring(0);
    env.wait_cycles(2000);
    void'(ut_dv_report::check(
        env.sink.beats == beats0 && env.cpl_sb.records[0] == 0,
        "mm2s_drain: a stopped channel accepted a descriptor"
    ));
    env.flush_chan(0);
    abort_and_restart(0);
    post1(0, data_base(0) + 64'h40_0000 + 64'd1, 64'(2 * BURST_BYTES));
    env.sw.ring(0);
    finish_and_check(30000);
  endtask
endclass
