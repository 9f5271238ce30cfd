// cov_wr_limits: write burst limits and write credits of both writers. Round 1:
// BURST.MAX_WR_LOG2 = 0 (one-beat write bursts; the data port's maximum write burst length
// set to 1, so a longer burst fails the test), channel 0 S2MM with QOS.WR_CREDITS 3, channel
// 1 MM2MM with 1. Round 2: MAX_WR_LOG2 = 3 (the field's largest value: BURST_BEATS in
// chiplet-io, clamped to BURST_BEATS in link-bringup), channel 0 MM2MM with 3, channel 1
// MM2MM with 2 (each channel aborted and set up again between the rounds). Unaligned
// buffers and copies of several bursts, a 30-cycle write latency with AW and W stalls so
// that the write buffer fills. Checked by the memory scoreboard (every burst against the
// model's plan at the limit, WSTRB and data), the completion scoreboard (records) and here:
// the model's records (bytes, EOP, code) against the test's reading of each case, every
// copied byte at its destination, and at most one beat in every write burst of round 1.
class ut_test_cov_wr_limits extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "cov_wr_limits");
    watchdog_cycles = 600000;
  endfunction

  local int long_bursts;  // write bursts of more than one beat while watching
  local bit watching;

  local task watch();
    forever begin
      @(negedge env.m_vif.clk);
      if (watching && env.m_vif.awvalid === 1'b1 && env.m_vif.awready === 1'b1 &&
          env.m_vif.awlen !== '0) begin
        long_bursts++;
      end
    end
  endtask

  // Set channel c up as dir with write credit credit and start it.
  local task open(int c, dir_e dir, int credit);
    env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b0, -1, credit, dir);
    env.sw.start(c);
  endtask

  // One round: S2MM buffers on the S2MM channels and copies on the MM2MM ones.
  local task round(int r, dir_e dirs[2], ut_rng rng);
    ut_exp_desc      e;
    ut_desc          ds  [$];
    longint unsigned a;
    longint unsigned s;
    longint unsigned len;
    for (int i = 0; i < 3; i++) begin
      for (int c = 0; c < 2; c++) begin
        len = rng.range(2 * 64'(BURST_BYTES) + 1, 5 * 64'(BURST_BYTES));
        a = dst_base(c) + 64'(r) * 64'h20_0000 + 64'(i) * 64'h8000 +
            rng.range(1, 64'(DATA_BYTES - 1));
        if (dirs[c] == DIR_S2MM) begin
          post_rx(c, a, len, e);
          void'(send_bytes(c, int'(len), rng));
          expect_wdesc(e, len, 1'b1, ERR_OK, $sformatf("round %0d ch%0d buffer %0d", r, c, i));
        end else begin
          s = cp_src(c) + 64'(r) * 64'h20_0000 + 64'(i) * 64'h8000 +
              rng.range(0, 64'(DATA_BYTES - 1));
          post_copy1(c, s, a, len, e);
          void'(expect_copy(e, len, ERR_OK, $sformatf("round %0d ch%0d copy %0d", r, c, i)));
          ds.push_back(e.d);
        end
      end
    end
    for (int c = 0; c < 2; c++) env.sw.ring(c);
    finish_and_check(250000);
    foreach (ds[i]) void'(check_copied(ds[i], $sformatf("round %0d copy %0d", r, i)));
  endtask

  virtual task body();
    ut_rng rng;
    dir_e  dirs[2];
    rng                   = new(env.seed, 4711);
    env.mcfg.aw_stall_pct = 20;
    env.mcfg.w_stall_pct  = 40;
    env.mcfg.wr_latency   = 30;
    fork
      watch();
    join_none
    // round 1: one-beat write bursts
    env.sw.set_burst($clog2(BURST_BEATS), 0);
    env.mcfg.max_wr_beats = 1;
    dirs                  = '{DIR_S2MM, DIR_MM2MM};
    open(0, DIR_S2MM, 3);
    open(1, DIR_MM2MM, 1);
    watching = 1'b1;
    round(1, dirs, rng);
    watching = 1'b0;
    void'(ut_dv_report::check(
        long_bursts == 0,
        $sformatf(
            "%s: %0d write bursts of more than one beat at MAX_WR_LOG2 = 0", name, long_bursts)
    ));
    // round 2: the largest field value, new credits, both channels MM2MM
    for (int c = 0; c < 2; c++) begin
      env.sw.abort(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
    env.sw.set_burst($clog2(BURST_BEATS), 3);
    env.mcfg.max_wr_beats = BURST_BEATS;
    dirs                  = '{DIR_MM2MM, DIR_MM2MM};
    open(0, DIR_MM2MM, 3);
    open(1, DIR_MM2MM, 2);
    round(2, dirs, rng);
  endtask
endclass
