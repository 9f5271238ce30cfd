// s2mm_wbuf_full: ingress backpressure from a full write buffer. The data port's write side
// is slow (AWREADY and WREADY low most of the time, B after a long latency with gaps, out
// of order across IDs): the ingress share of the write buffer fills, TREADY falls, and the
// data still lands intact on every channel used, with at most WR_BURSTS bursts between AW
// and B (bound checker) and WVALID never dropping inside a burst. Then the port speeds
// up again and the rest flows. Random packet and buffer sizes from the seed.
class ut_test_s2mm_wbuf_full extends ut_test_base;
  function new(ut_env env);
    super.new(env, "s2mm_wbuf_full");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         nch;
    int         w0;
    rng                   = new(env.seed, 1111);
    nch                   = (NUM_CH < 4) ? NUM_CH : 4;
    env.mcfg.aw_stall_pct = 70;
    env.mcfg.w_stall_pct  = 60;
    env.mcfg.wr_latency   = 150;
    env.mcfg.b_gap_pct    = 50;
    for (int c = 0; c < nch; c++) begin
      open_s2mm(c, 4);
      for (int i = 0; i < 6; i++) begin
        post_rx(c, dst_base(c) + 64'(i) * 64'h1_0000 + rng.range(0, 64'(DATA_BYTES - 1)),
                64'(BURST_BYTES) * rng.range(2, 6), e);
      end
      env.sw.ring(c);
    end
    env.wait_cycles(300);
    for (int c = 0; c < nch; c++) fill_posted(c, rng, 5 * BURST_BYTES);
    env.wait_cycles(3000);
    w0 = env.src.wait_cycles;
    void'(ut_dv_report::check(
        w0 > 0, "s2mm_wbuf_full: the slow write port never held the ingress back"
    ));
    ut_dv_report::info($sformatf("s2mm_wbuf_full: TREADY low %0d cycles in the slow phase", w0));
    env.mcfg.aw_stall_pct = 10;
    env.mcfg.w_stall_pct  = 10;
    env.mcfg.wr_latency   = 20;
    finish_and_check(400000);
    void'(ut_dv_report::check(
        env.mport.stats.wr_inflight_max <= WR_BURSTS,
        $sformatf(
            "s2mm_wbuf_full: %0d write bursts between AW and B", env.mport.stats.wr_inflight_max)
    ));
  endtask
endclass
