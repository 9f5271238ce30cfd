// s2mm_drop: drop mode (CTRL.DROP_MODE) of an S2MM channel. A packet that finds no receive
// buffer is accepted and dropped whole, each beat counted in CNT_DROPS, nothing written,
// the stream never stalls; with a buffer accepted the next packet is written as usual; a
// packet longer than the only buffer fills it (EOP = 0, the buffer ends on a beat boundary)
// and the rest of the packet is dropped and counted, also where a buffer is posted while
// the rest is still arriving (the packet is being dropped to its TLAST). With drop mode
// off again a packet without a buffer waits (TREADY low, no drop) until one is posted.
class ut_test_s2mm_drop extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_drop");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    ut_axis_pkt p;
    int         d0;
    int         beats0;
    rng = new(env.seed, 808);
    open_s2mm(0, 4, 1'b1, 1'b1);
    // no buffer: the whole packet is dropped
    void'(send_bytes(0, 5 * DATA_BYTES - 3, rng));
    wait_src_idle(5000);
    expect_drops(0);
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == 5 && env.mport.stats.wr_bursts == 0,
        $sformatf(
            "s2mm_drop: %0d drops predicted, %0d write bursts",
            env.model.ch[0].drops_expected,
            env.mport.stats.wr_bursts)
    ));
    // a buffer, accepted before the packet arrives
    post_rx(0, dst_base(0) + 64'h1000 + 64'd3, 64'(2 * BURST_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(400);
    void'(send_bytes(0, BURST_BYTES + 9, rng));
    expect_records(0, 1);
    expect_wdesc(e, 64'(BURST_BYTES + 9), 1'b1, ERR_OK, "packet into the buffer");
    expect_drops(0);
    // a buffer of two beats for a packet of six: the rest is dropped
    post_rx(0, dst_base(0) + 64'h2000, 64'(2 * DATA_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(400);
    d0 = env.model.ch[0].drops_expected;
    void'(send_bytes(0, 5 * DATA_BYTES + 3, rng));
    expect_records(0, 2);
    wait_src_idle(5000);
    expect_wdesc(e, 64'(2 * DATA_BYTES), 1'b0, ERR_OK, "buffer filled, rest dropped");
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == d0 + 4,
        "s2mm_drop: the model does not drop the rest of the packet"
    ));
    expect_drops(0);
    // drop mode off: a packet without a buffer waits, nothing is dropped
    env.sw.set_drop_mode(0, 1'b0);
    d0 = env.model.ch[0].drops_expected;
    p  = send_bytes(0, 3 * DATA_BYTES, rng);
    env.wait_cycles(500);
    beats0 = env.src.beats_sent;
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() <= 2,
        $sformatf(
            "s2mm_drop: without drop mode %0d beats of a packet with no buffer were taken",
            env.src.current_beat())
    ));
    expect_drops(0);
    post_rx(0, dst_base(0) + 64'h3000 + 64'd1, 64'(4 * DATA_BYTES), e);
    env.sw.ring(0);
    finish_and_check(50000);
    expect_wdesc(e, 64'(3 * DATA_BYTES), 1'b1, ERR_OK, "the waiting packet");
    expect_drops(0);
  endtask
endclass
