// req_abort_lat (requirement test case): one channel aborts while its bursts share the read
// return with the latency class. Channel 0 (bulk) moves a long transfer; the last channel
// is in the latency class and sends many short packets; the data port interleaves and
// reorders their read data. Channel 0 is aborted in the middle of its first packet: its
// open packet is closed by one null beat (TKEEP zero, TLAST, TID 0) and no byte of it
// follows; the latency-class channel's packets and records all arrive intact and in order;
// channel 0 stops with nothing outstanding, its ring counts return to 0, and after a
// restart its next packet is complete.
class ut_test_req_abort_lat extends ut_test_base;
  function new(ut_env env);
    super.new(env, "req_abort_lat");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    int              lc;
    longint unsigned t0;
    bit              was_open;
    int              sink_nulls0;
    int              sb_nulls0;
    rng                        = new(env.seed, 21);
    lc                         = NUM_CH - 1;
    env.mcfg.rd_latency        = 40;
    env.mcfg.rd_latency_jitter = 20;
    env.mcfg.interleave_pct    = 50;
    env.mcfg.reorder           = 1'b1;
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.start(0);
    env.sw.setup_chan(lc, 5, 1'b1, 0, 1, 1'b1, LAT_SLOTS + 2);
    env.sw.start(lc);
    post1(0, data_base(0) + 64'h10_0000 + 64'd5, 64'(48 * BURST_BYTES));
    post1(0, data_base(0) + 64'h20_0000, 64'(8 * BURST_BYTES));
    env.sw.ring(0);
    for (int i = 0; i < 24; i++) post1(lc, rand_addr(rng, lc), rng.range(1, 64'(BURST_BYTES)));
    env.sw.ring(lc);
    t0 = env.now();
    while (env.eg_sb.bytes[0] < 64'(8 * BURST_BYTES) && env.now() - t0 < 40000) begin
      env.wait_cycles(1);
    end
    was_open    = env.sink.pkt_open(0);
    sink_nulls0 = env.sink.null_closes[0];
    sb_nulls0   = env.eg_sb.null_closes[0];
    void'(ut_dv_report::check(
        was_open,
        $sformatf(
            "req_abort_lat: ch0 packet not open on egress at the abort (%0d bytes sent)",
            env.eg_sb.bytes[0])
    ));
    abort_and_restart(0);
    void'(ut_dv_report::check(
        !was_open || (env.sink.null_closes[0] == sink_nulls0 + 1 &&
                      env.eg_sb.null_closes[0] == sb_nulls0 + 1),
        $sformatf(
            "req_abort_lat: ch0 packet open at the abort, %0d null closes seen (expected 1)",
            env.sink.null_closes[0] - sink_nulls0)
    ));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0, "req_abort_lat: ch0 STOPPED with read bursts outstanding"
    ));
    post1(0, data_base(0) + 64'h30_0000 + 64'd9, 64'(3 * BURST_BYTES));
    env.sw.ring(0);
    finish_and_check(150000);
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[lc] == 24,
        $sformatf(
            "req_abort_lat: the latency-class channel sent %0d of 24 packets",
            env.eg_sb.pkts_ok[lc])
    ));
  endtask
endclass
