// s2mm_abort: ABORT of an S2MM channel in mid-packet while an MM2S channel runs: the source
// holds the packet after a few bursts' worth of beats, the abort starts, the packet is let
// go and discarded to its TLAST, the write bursts on the bus finish, no record is written,
// STOPPED follows with FETCH_IDX and CPL_IDX back at 0; the MM2S channel's transfer is
// untouched. The ring starts over (slot 0, phase 1) and the next S2MM transfers are
// complete; then an abort of the idle S2MM channel with buffers posted and no packet.
class ut_test_s2mm_abort extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_abort");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_axis_pkt      p;
    longint unsigned t0;
    int              m;
    rng                 = new(env.seed, 1717);
    m                   = (NUM_CH > 1) ? 1 : 0;
    env.mcfg.wr_latency = 200;
    env.mcfg.rd_latency = 40;
    open_s2mm(0, 4);
    post_rx(0, dst_base(0) + 64'h1000 + 64'd2, 64'(16 * BURST_BYTES), e);
    post_rx(0, dst_base(0) + 64'h2_0000, 64'(2 * BURST_BYTES), e);
    env.sw.ring(0);
    if (m != 0) begin
      open_chan(m, 4);
      for (int i = 0; i < 4; i++)
      post1(m, data_base(m) + 64'(i) * 64'h1000 + 64'd5, 64'(6 * BURST_BYTES));
      env.sw.ring(m);
    end
    env.wait_cycles(300);
    p            = make_pkt(0, 10 * BURST_BYTES + 3, rng);
    p.pause_beat = 3 * BURST_BEATS + 1;
    send_pkt(p);
    t0 = env.now();
    while (!(env.src.current() == p && env.src.current_beat() == p.pause_beat) &&
           env.now() - t0 < 20000)
      env.wait_cycles(1);
    env.wait_cycles(20);
    env.sw.abort(0);
    env.wait_cycles(10);
    p.released = 1'b1;
    expect_stopped(0);
    void'(ut_dv_report::check(env.cpl_sb.records[0] == 0, "s2mm_abort: a record after the abort"));
    wait_src_idle(20000);
    restart_after_abort(0);
    // the ring starts over
    for (int i = 0; i < 3; i++) begin
      post_rx(0, dst_base(0) + 64'h10_0000 + 64'(i) * 64'h1000 + 64'(i), 64'(BURST_BYTES + 9), e);
      void'(send_bytes(0, BURST_BYTES + 9, rng));
    end
    env.sw.ring(0);
    finish_and_check(100000);
    // abort of the idle channel with buffers posted, no packet
    post_rx(0, dst_base(0) + 64'h20_0000, 64'(BURST_BYTES), e);
    post_rx(0, dst_base(0) + 64'h21_0000, 64'(BURST_BYTES), e);
    env.sw.ring(0);
    env.wait_cycles(300);
    env.sw.abort(0);
    expect_stopped(0);
    restart_after_abort(0);
    post_rx(0, dst_base(0) + 64'h30_0000 + 64'd7, 64'(BURST_BYTES), e);
    env.sw.ring(0);
    void'(send_bytes(0, BURST_BYTES - 1, rng));
    finish_and_check(50000);
  endtask
endclass
