// mm2s_drain_offered: a drain while the sink stalls with a beat of the channel offered and
// another channel's packet queued behind it, at the two edges of the egress port's owed
// close. Round 1: the offered beat is the first beat of channel 0's packet (nothing of it
// accepted yet): it is still sent, then one null beat closes the packet before the other
// channel's first beat. Round 2: the offered beat is the last beat (TLAST) of channel 0's
// packet, whose earlier beats were accepted, and the other channel's first beat waits in
// the port: the packet ends with its own TLAST, no null beat follows, and the other
// channel's packets arrive whole (no beat lost). Both rounds: no record of channel 0, no
// beat of it after the offered one, STOPPED with no read outstanding; an abort and a
// restart follow, and channel 0's next packet is complete.
class ut_test_mm2s_drain_offered extends ut_test_base;
  localparam int LONG_BEATS = 6 * BURST_BEATS;  // beats of channel 0's packet
  localparam int OTHER_PKTS = 3;  // packets of the other channel per round

  function new(ut_env env);
    super.new(env, "mm2s_drain_offered");
    watchdog_cycles = 300000;
  endfunction

  // One round: stall before beat k of channel 0's packet, queue the other channel, drain.
  local task round(ut_rng rng, int oc, int k, longint unsigned a);
    longint unsigned t0;
    int              beats_start;
    int              data0;
    int              nulls0;
    int              exp_nulls;
    longint unsigned bytes0;
    bit              at_edge;
    string           what;
    what                = (k == 0) ? "first beat offered" : "last beat offered";
    exp_nulls           = (k == 0) ? 1 : 0;
    env.mcfg.rd_latency = 30;
    beats_start         = env.sink.beats;
    env.sink.stall_before_beat(k, 100000);
    post1(0, a, 64'(LONG_BEATS * DATA_BYTES));
    env.sw.ring(0);
    // the other channel's packets queue behind channel 0's packet
    env.wait_cycles(200);
    for (int i = 0; i < OTHER_PKTS; i++) post1(oc, rand_addr(rng, oc), rand_len(rng, 2));
    env.sw.ring(oc);
    t0 = env.now();
    while (!(env.sink.beat_waiting() && env.sink.beats - beats_start == k)
           && env.now() - t0 < 20000) begin
      env.wait_cycles(1);
    end
    // let the packer fill the port behind the offered beat
    env.wait_cycles(400);
    at_edge = env.sink.beat_waiting() && (env.sink.beats - beats_start == k) &&
        (env.sink.pkt_open(0) == (k != 0));
    void'(ut_dv_report::check(
        at_edge,
        $sformatf(
            "mm2s_drain_offered: %s: the sink did not hold beat %0d of ch0 (%0d beats taken)",
            what,
            k,
            env.sink.beats - beats_start)
    ));
    data0  = env.sink.beats - env.sink.null_beats;
    bytes0 = env.eg_sb.bytes[0];
    nulls0 = env.sink.null_closes[0];
    env.sw.drain(0);
    env.wait_cycles(300);
    void'(ut_dv_report::check(
        env.sink.beats - env.sink.null_beats == data0,
        $sformatf(
            "mm2s_drain_offered: %s: a beat was taken while the sink held TREADY low", what)
    ));
    env.sink.set_always();
    expect_stopped(0);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + exp_nulls,
        $sformatf(
            "mm2s_drain_offered: %s: %0d null closes of ch0, expected %0d",
            what,
            env.sink.null_closes[0] - nulls0,
            exp_nulls)
    ));
    void'(ut_dv_report::check(
        env.eg_sb.bytes[0] == bytes0 + 64'(DATA_BYTES),
        $sformatf(
            "mm2s_drain_offered: %s: %0d bytes of ch0 after the drain, expected the offered beat",
            what,
            env.eg_sb.bytes[0] - bytes0)
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0,
        $sformatf(
            "mm2s_drain_offered: %s: %0d records of the drained channel",
            what,
            env.cpl_sb.records[0])
    ));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0,
        $sformatf(
            "mm2s_drain_offered: %s: ch0 STOPPED with read bursts outstanding", what)
    ));
    expect_no_open_packet(0);
    abort_and_restart(0);
  endtask

  virtual task body();
    ut_rng rng;
    int    oc;
    int    ok0;
    rng = new(env.seed, 91);
    oc  = NUM_CH - 1;
    open_chan(0, 4);
    open_chan(oc, 5);
    round(rng, oc, 0, data_base(0) + 64'h10_0000);
    round(rng, oc, LONG_BEATS - 1, data_base(0) + 64'h40_0000);
    ok0 = env.eg_sb.pkts_ok[0];
    post1(0, data_base(0) + 64'h70_0000 + 64'd11, 64'(3 * BURST_BYTES) + 64'd7);
    env.sw.ring(0);
    finish_and_check(60000);
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[0] == ok0 + 1,
        $sformatf(
            "mm2s_drain_offered: ch0 sent %0d complete packets after the restart, expected 1",
            env.eg_sb.pkts_ok[0] - ok0)
    ));
    void'(ut_dv_report::check(
        env.eg_sb.pkts_ok[oc] == 2 * OTHER_PKTS,
        $sformatf(
            "mm2s_drain_offered: ch%0d sent %0d of %0d packets",
            oc,
            env.eg_sb.pkts_ok[oc],
            2 * OTHER_PKTS)
    ));
  endtask
endclass
