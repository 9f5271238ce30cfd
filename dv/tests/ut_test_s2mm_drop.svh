// s2mm_drop: drop mode (CTRL.DROP_MODE) of an S2MM channel drops whole packets only. A
// packet whose first beat finds no receive buffer is accepted and dropped whole, each beat
// counted in CNT_DROPS, nothing written, the stream never stalls; a buffer posted while the
// rest of such a packet is still arriving does not take it (the packet is dropped to its
// TLAST) and takes the next packet as usual. A packet longer than the only buffer fills it
// (EOP = 0, the buffer ends on a beat boundary) and is not cut: its rest waits at the port
// (TREADY low, at most the port's two registers taken beyond the buffer, nothing dropped)
// until a buffer is posted, which takes the rest with EOP = 1; the same when the buffer ends
// inside the packet's first beat (the rest of that beat waits too). With drop mode off again a
// packet without a buffer waits (TREADY low, no drop) until one is posted.
class ut_test_s2mm_drop extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_drop");
    watchdog_cycles = 200000;
  endfunction

  // Wait until the source holds packet p at its pause beat.
  local task wait_paused(ut_axis_pkt p);
    longint unsigned t0;
    t0 = env.now();
    while (!(env.src.current() == p && env.src.current_beat() == p.pause_beat) &&
           env.now() - t0 < 20000)
      env.wait_cycles(1);
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() == p.pause_beat,
        "s2mm_drop: the packet did not reach its pause"
    ));
  endtask

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    ut_axis_pkt p;
    int         d0;
    int         w0;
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
    // no buffer at the first beat, a buffer accepted while the rest is held back: the
    // packet is still dropped to its TLAST
    d0           = env.model.ch[0].drops_expected;
    p            = make_pkt(0, 4 * DATA_BYTES, rng);
    p.pause_beat = 2;
    send_pkt(p);
    wait_paused(p);
    post_rx(0, dst_base(0) + 64'h1000 + 64'd3, 64'(2 * BURST_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(400);
    p.released = 1'b1;
    wait_src_idle(5000);
    expect_drops(0);
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == d0 + 4 && env.mport.stats.wr_bursts == 0 &&
            env.cpl_sb.records[0] == 0,
        $sformatf(
            {
              "s2mm_drop: a packet dropped at its first beat: %0d drops predicted ",
              "(expected %0d), %0d write bursts, %0d records"
            },
            env.model.ch[0].drops_expected - d0,
            4,
            env.mport.stats.wr_bursts,
            env.cpl_sb.records[0])
    ));
    // the buffer accepted meanwhile takes the next packet
    void'(send_bytes(0, BURST_BYTES + 9, rng));
    expect_records(0, 1);
    expect_wdesc(e, 64'(BURST_BYTES + 9), 1'b1, ERR_OK, "packet into the buffer");
    expect_drops(0);
    // a buffer of two beats for a packet of six: the buffer fills, the rest waits
    post_rx(0, dst_base(0) + 64'h2000, 64'(2 * DATA_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(400);
    d0 = env.model.ch[0].drops_expected;
    p  = send_bytes(0, 5 * DATA_BYTES + 3, rng);
    expect_records(0, 2);
    expect_wdesc(e, 64'(2 * DATA_BYTES), 1'b0, ERR_OK, "buffer filled, packet goes on");
    env.wait_cycles(400);
    w0 = env.src.wait_cycles_tid[0];
    env.wait_cycles(200);
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() <= 4,
        $sformatf(
            "s2mm_drop: %0d beats of a packet past its full buffer taken (at most 2 + 2)",
            (env.src.current() == p) ? env.src.current_beat() : p.num_beats())
    ));
    void'(ut_dv_report::check(
        env.src.wait_cycles_tid[0] - w0 >= 195,
        $sformatf(
            "s2mm_drop: the rest of the packet saw TREADY low %0d of 200 cycles",
            env.src.wait_cycles_tid[0] - w0)
    ));
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == d0 && env.model.ch[0].in_q.size() == 4,
        $sformatf(
            "s2mm_drop: the model drops %0d beats of a packet begun in a buffer, holds %0d",
            env.model.ch[0].drops_expected - d0,
            env.model.ch[0].in_q.size())
    ));
    expect_drops(0);
    // a buffer posted: the rest of the packet lands in it and ends it
    post_rx(0, dst_base(0) + 64'h2800 + 64'd5, 64'(6 * DATA_BYTES), e);
    env.sw.ring(0);
    wait_src_idle(5000);
    expect_records(0, 3);
    expect_wdesc(e, 64'(3 * DATA_BYTES + 3), 1'b1, ERR_OK, "the rest of the packet");
    expect_drops(0);
    // a buffer that ends inside the packet's first beat: the rest of that beat and of the
    // packet wait too, nothing dropped
    post_rx(0, dst_base(0) + 64'h2C00 + 64'd2, 64'd7, e);
    env.sw.ring(0);
    env.wait_cycles(400);
    d0 = env.model.ch[0].drops_expected;
    p  = send_bytes(0, 3 * DATA_BYTES - 1, rng);
    expect_records(0, 4);
    expect_wdesc(e, 64'd7, 1'b0, ERR_OK, "buffer filled inside the first beat");
    env.wait_cycles(300);
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 4 && env.model.ch[0].drops_expected == d0 &&
            env.model.ch[0].in_q.size() == 3,
        $sformatf(
            {
              "s2mm_drop: a first beat split at a buffer end: %0d records, ",
              "%0d drops predicted, %0d beats held"
            },
            env.cpl_sb.records[0],
            env.model.ch[0].drops_expected - d0,
            env.model.ch[0].in_q.size())
    ));
    expect_drops(0);
    post_rx(0, dst_base(0) + 64'h2E00, 64'(4 * DATA_BYTES), e);
    env.sw.ring(0);
    wait_src_idle(5000);
    expect_records(0, 5);
    expect_wdesc(e, 64'(3 * DATA_BYTES - 8), 1'b1, ERR_OK, "the rest after a split first beat");
    expect_drops(0);
    // drop mode off: a packet without a buffer waits, nothing is dropped
    env.sw.set_drop_mode(0, 1'b0);
    d0 = env.model.ch[0].drops_expected;
    p  = send_bytes(0, 3 * DATA_BYTES, rng);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        env.src.current() == p && env.src.current_beat() <= 2,
        $sformatf(
            "s2mm_drop: without drop mode %0d beats of a packet with no buffer were taken",
            env.src.current_beat())
    ));
    void'(ut_dv_report::check(
        env.model.ch[0].drops_expected == d0, "s2mm_drop: the model drops without drop mode"
    ));
    expect_drops(0);
    post_rx(0, dst_base(0) + 64'h3000 + 64'd1, 64'(4 * DATA_BYTES), e);
    env.sw.ring(0);
    finish_and_check(50000);
    expect_wdesc(e, 64'(3 * DATA_BYTES), 1'b1, ERR_OK, "the waiting packet");
    expect_drops(0);
  endtask
endclass
