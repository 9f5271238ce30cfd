// fill_abort: ABORT of a fill channel in mid-fill (a fill of 32 bursts, write latency 200)
// while other channels run (chiplet-io: MM2S packets of three bursts on channel 1 and S2MM
// packets into receive buffers on channel 2; link-bringup: S2MM on channel 1). Checks:
// STOPPED, no record of the aborted fill and fewer write bursts than its plan, nothing of
// the channel outstanding and no write after STOPPED, FETCH_IDX and CPL_IDX 0; every packet,
// receive buffer and record of the other channels as the model predicts (strict); the
// guard bands (bytes the aborted fill did not write keep their value); then a fill of each
// mode on the aborted channel completes (the bench's walk of its destination).
class ut_test_fill_abort extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_abort");
    watchdog_cycles = 500000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    ut_exp_desc first;
    int         mm2s_c;
    int         s2mm_c;
    int         w0;
    int         ws;
    rng                 = new(env.seed, 7707);
    env.mcfg.wr_latency = 200;
    env.mcfg.rd_latency = 30;
    mm2s_c              = (NUM_CH >= 3) ? 1 : -1;
    s2mm_c              = (NUM_CH >= 3) ? 2 : 1;
    open_copy(0, 5);
    if (mm2s_c >= 0) open_chan(mm2s_c, 5);
    open_s2mm(s2mm_c, 5);
    w0 = wr_bursts(0);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(
                  0, 64'(33 * BURST_BYTES)
              ) + 64'd3,
              64'(32 * BURST_BYTES),
              1,
              1,
              0,
              0,
              1'b0,
              2'd1,
              64'h0F1E_2D3C_4B5A_6978
              ), first);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(0, 64'(2 * BURST_BYTES)), 64'(BURST_BYTES), 1, 1, 0, 0, 1'b0, 2'd0, 64'h3C),
              e);
    env.sw.ring(0);
    for (int k = 0; k < 6; k++) begin
      if (mm2s_c >= 0) begin
        post1(mm2s_c, data_base(mm2s_c) + 64'(k) * 64'h1000 + 64'(k), 64'(3 * BURST_BYTES - k));
      end
      post_rx(s2mm_c, dst_base(s2mm_c) + 64'(k) * 64'h1000 + 64'(k), 64'(2 * BURST_BYTES), e);
      void'(send_bytes(s2mm_c, 2 * BURST_BYTES - k, rng));
    end
    if (mm2s_c >= 0) env.sw.ring(mm2s_c);
    env.sw.ring(s2mm_c);
    wait_wr_bursts(0, w0 + 4, 40000);
    env.sw.abort(0);
    expect_stopped(0, 60000);
    ws = wr_bursts(0);
    void'(ut_dv_report::check(
        env.mem_sb.done_q[0].size() == 0 && env.mon.inflight[0] == 0,
        $sformatf(
            "%s: STOPPED with %0d writes and %0d reads outstanding",
            name,
            env.mem_sb.done_q[0].size(),
            env.mon.inflight[0])
    ));
    void'(ut_dv_report::check(
        ws - w0 < first.bursts.size() && !first.recorded,
        $sformatf(
            "%s: the aborted fill finished (%0d of %0d bursts)", name, ws - w0, first.bursts.size())
    ));
    forget_fills(0);
    restart_after_abort(0);
    finish_and_check(200000);
    void'(ut_dv_report::check(
        wr_bursts(
            0
        ) - ws == 0,
        $sformatf(
            "%s: %0d write bursts of the aborted channel after STOPPED", name, wr_bursts(0) - ws)
    ));
    for (int m = 0; m < 3; m++) begin
      post_fill(0, ut_desc::make_fill(
                alloc_dst(
                    0, 64'(4 * BURST_BYTES)
                ) + 64'(m * 7),
                64'(3 * BURST_BYTES - m),
                1,
                1,
                0,
                0,
                1'b0,
                2'(m),
                64'h1357_9BDF_0246_8ACE
                ), e);
    end
    env.sw.ring(0);
    finish_and_check(100000);
    check_fills();
  endtask
endclass
