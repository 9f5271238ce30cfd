// s2mm_drain: DRAIN of an S2MM channel in mid-packet with a slow write response: the source
// holds the packet after a few bursts' worth of beats, the drain starts, the packet is
// let go: its remaining beats are accepted and discarded up to TLAST (not counted as
// drops), the write bursts already on the bus finish with their B, the bursts issued are a
// prefix of the plan (memory scoreboard), no record is written, STOPPED comes with nothing
// outstanding. A packet of another S2MM channel behind it lands intact. An abort ends the
// case (ring reset) and the next transfer of the channel is complete.
class ut_test_s2mm_drain extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_drain");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_axis_pkt      p;
    longint unsigned t0;
    int              b;
    int              d0;
    rng                 = new(env.seed, 1616);
    b                   = (NUM_CH > 1) ? 1 : 0;
    env.mcfg.wr_latency = 300;
    open_s2mm(0, 4);
    if (b != 0) open_s2mm(b, 4);
    post_rx(0, dst_base(0) + 64'h1000 + 64'd1, 64'(16 * BURST_BYTES), e);
    post_rx(0, dst_base(0) + 64'h2_0000, 64'(BURST_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(300);
    p            = make_pkt(0, 12 * BURST_BYTES, rng);
    p.pause_beat = 4 * BURST_BEATS;
    send_pkt(p);
    t0 = env.now();
    while (!(env.src.current() == p && env.src.current_beat() == p.pause_beat) &&
           env.now() - t0 < 20000)
      env.wait_cycles(1);
    env.wait_cycles(30);
    void'(ut_dv_report::check(
        env.mport.outstanding() > 0, "s2mm_drain: no write burst outstanding at the drain"
    ));
    d0 = env.model.ch[0].drops_expected;
    env.sw.drain(0);
    env.wait_cycles(20);
    p.released = 1'b1;
    if (b != 0) begin
      post_rx(b, dst_base(b) + 64'h5_0000, 64'(2 * BURST_BYTES), e);
      env.sw.ring(b);
    end
    expect_stopped(0);
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0, "s2mm_drain: a record of the drained channel"
    ));
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, "s2mm_drain: STOPPED with write bursts outstanding"
    ));
    wait_src_idle(20000);
    expect_drops(0);
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == d0, "s2mm_drain: the discard counted as drops"
    ));
    env.flush_chan(0);
    if (b != 0) begin
      void'(send_bytes(b, 2 * BURST_BYTES - 7, rng));
      expect_records(b, 1);
    end
    abort_and_restart(0);
    post_rx(0, dst_base(0) + 64'h40_0000 + 64'd5, 64'(3 * BURST_BYTES), e);
    env.sw.ring(0);
    void'(send_bytes(0, 3 * BURST_BYTES, rng));
    finish_and_check(60000);
  endtask
endclass
