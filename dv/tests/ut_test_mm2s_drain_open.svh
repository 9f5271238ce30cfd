// mm2s_drain_open: a drain, then an abort, of a channel whose packet is open on egress.
// Channel 0 sends a long unaligned packet; the sink takes a few beats of it, then holds
// TREADY low while the last channel's packets are queued behind it. Channel 0 is drained
// (round 1) or aborted (round 2) and the sink is released: at most the data beat already
// offered is taken, then one null beat (TKEEP zero, TLAST, TID 0) closes the packet; no
// other channel's beat comes before it (stream checks: TID constant inside a packet) and
// no byte of channel 0 after it; the bytes before it are a prefix of the expected packet;
// no record of channel 0; STOPPED with no read burst of it outstanding. The other
// channel's packets arrive whole and in order with their records. After the abort and a
// restart channel 0's next packet is complete.
class ut_test_mm2s_drain_open extends ut_test_base;
  localparam int LONG_BURSTS = 24;  // the packet left open
  localparam int OTHER_PKTS = 3;  // packets of the other channel per round
  localparam int OPEN_BEATS = 6;  // beats the sink takes before it stalls

  function new(ut_env env);
    super.new(env, "mm2s_drain_open");
    watchdog_cycles = 300000;
  endfunction

  // One round: open the packet, queue the other channel, drain or abort channel 0.
  local task round(ut_rng rng, int oc, bit do_abort, longint unsigned a);
    longint unsigned t0;
    int              beats_start;
    bit              open_now;
    int              data0;
    int              nulls0;
    int              sb_nulls0;
    longint unsigned bytes0;
    string           what;
    what                = do_abort ? "abort" : "drain";
    env.mcfg.rd_latency = 30;
    beats_start         = env.sink.beats;
    env.sink.stall_before_beat(OPEN_BEATS, 100000);
    post1(0, a + 64'd5, 64'(LONG_BURSTS * BURST_BYTES) + 64'd3);
    post1(0, a + 64'h8000, 64'(BURST_BYTES));
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.beats - beats_start < OPEN_BEATS && env.now() - t0 < 20000) begin
      env.wait_cycles(1);
    end
    // the other channel's packets queue behind the open one
    for (int i = 0; i < OTHER_PKTS; i++) post1(oc, rand_addr(rng, oc), rand_len(rng, 2));
    env.sw.ring(oc);
    env.wait_cycles(400);
    open_now = env.sink.pkt_open(0) && env.sink.beat_waiting();
    void'(ut_dv_report::check(
        open_now,
        $sformatf(
            "mm2s_drain_open: %s: ch0 packet not open with a beat offered (%0d bytes sent)",
            what,
            env.eg_sb.bytes[0])
    ));
    data0     = env.sink.beats - env.sink.null_beats;
    bytes0    = env.eg_sb.bytes[0];
    nulls0    = env.sink.null_closes[0];
    sb_nulls0 = env.eg_sb.null_closes[0];
    if (do_abort) env.sw.abort(0);
    else env.sw.drain(0);
    env.wait_cycles(300);
    void'(ut_dv_report::check(
        env.sink.beats - env.sink.null_beats == data0,
        $sformatf(
            "mm2s_drain_open: %s: a beat was taken while the sink held TREADY low", what)
    ));
    env.sink.set_always();
    expect_stopped(0);
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1 && env.eg_sb.null_closes[0] == sb_nulls0 + 1,
        $sformatf(
            "mm2s_drain_open: %s: %0d null closes of ch0 seen by the sink, %0d by the scoreboard",
            what,
            env.sink.null_closes[0] - nulls0,
            env.eg_sb.null_closes[0] - sb_nulls0)
    ));
    void'(ut_dv_report::check(
        env.eg_sb.bytes[0] <= bytes0 + 64'(DATA_BYTES),
        $sformatf(
            "mm2s_drain_open: %s: %0d bytes of ch0 after the %s, at most the offered beat",
            what,
            env.eg_sb.bytes[0] - bytes0,
            what)
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0,
        $sformatf(
            "mm2s_drain_open: %s: %0d records of the drained channel", what, env.cpl_sb.records[0])
    ));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0,
        $sformatf(
            "mm2s_drain_open: %s: ch0 STOPPED with read bursts outstanding", what)
    ));
    expect_no_open_packet(0);
    // a little later: still no beat of channel 0, the other channel finishes
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1,
        $sformatf(
            "mm2s_drain_open: %s: more than one null close of ch0", what)
    ));
    if (do_abort) restart_after_abort(0);
    else abort_and_restart(0);
  endtask

  virtual task body();
    ut_rng rng;
    int    oc;
    int    ok0;
    rng = new(env.seed, 77);
    oc  = NUM_CH - 1;
    open_chan(0, 4);
    open_chan(oc, 5);
    round(rng, oc, 1'b0, data_base(0) + 64'h10_0000);
    round(rng, oc, 1'b1, data_base(0) + 64'h40_0000);
    // after the restart: a complete packet of channel 0 (and more of the other channel)
    ok0 = env.eg_sb.pkts_ok[0];
    post1(0, data_base(0) + 64'h70_0000 + 64'd11, 64'(3 * BURST_BYTES) + 64'd7);
    env.sw.ring(0);
    post1(oc, rand_addr(rng, oc), rand_len(rng, 2));
    env.sw.ring(oc);
    finish_and_check(60000);
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[0] == ok0 + 1,
        $sformatf(
            "mm2s_drain_open: ch0 sent %0d complete packets after the restart, expected 1",
            env.eg_sb.pkts_ok[0] - ok0)
    ));
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[oc] == 2 * OTHER_PKTS + 1,
        $sformatf(
            "mm2s_drain_open: ch%0d sent %0d of %0d packets",
            oc,
            env.eg_sb.pkts_ok[oc],
            2 * OTHER_PKTS + 1)
    ));
  endtask
endclass
