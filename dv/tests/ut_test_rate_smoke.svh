// rate_smoke: wiring of the rate regulators at the top level (a directed check, not the
// regulator's acceptance test). Register part: reset values of RATE_CTRL, RATE, RATE_DEPTH
// and the counters, a depth below BURST_BYTES stored as BURST_BYTES. Traffic part: channels
// 0 and 1 MM2S, N one-burst packets each (BURST_BYTES each, aligned); channel 0 regulated at
// DATA_BYTES / 8 bytes per cycle with a depth of two bursts, channel 1 unregulated. Expected
// from the specification (Registers, rate regulator registers: bounds): over the window
// from channel 0's fifth to its last data AR, the bytes of the ARs in it are at most depth
// + rate x (window + NUM_CH) and, the regulator being the limit, the measured rate is within
// 3 % of the set rate; channel 1 issues its last AR before channel 0's last one and its
// CNT_RATE_HELD stays 0 (it is never held); CNT_RATE_BYTES counts
// N x BURST_BYTES on both channels (the counter counts whether EN is set or not);
// CNT_RATE_HELD is not zero on channel 0 and zero on channel 1; GCTRL.CNT_CLEAR clears
// them. Egress data and records are checked against the model.
class ut_test_rate_smoke extends ut_test_base;
  localparam int N = 48;
  localparam int RATE_DIV = 8;  // the set rate: DATA_BYTES / RATE_DIV bytes per cycle

  function new(ut_env env);
    super.new(env, "rate_smoke");
    watchdog_cycles = 400000;
  endfunction

  local task regs_part();
    expect_reg(env.sw.ch_reg(0, CH_RATE_CTRL), 32'h0, "RATE_CTRL reset");
    expect_reg(env.sw.ch_reg(0, CH_RATE), 32'(DATA_BYTES) << 20, "RATE reset");
    expect_reg(env.sw.ch_reg(0, CH_RATE_DEPTH), 32'd4096, "RATE_DEPTH reset");
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_BYTES_LO), 32'h0, "CNT_RATE_BYTES_LO reset");
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_BYTES_HI), 32'h0, "CNT_RATE_BYTES_HI reset");
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_HELD), 32'h0, "CNT_RATE_HELD reset");
    env.sw.wr(env.sw.ch_reg(1, CH_RATE_DEPTH), 32'hFFF0_0001);  // bits 31:20 are not a field
    expect_reg(env.sw.ch_reg(1, CH_RATE_DEPTH), 32'(BURST_BYTES), "RATE_DEPTH written 1");
    env.sw.wr(env.sw.ch_reg(1, CH_RATE_DEPTH), 32'd4096);
    env.sw.wr(env.sw.ch_reg(1, CH_RATE_CTRL), 32'hFFFF_FFFF);
    expect_reg(env.sw.ch_reg(1, CH_RATE_CTRL), 32'h1, "RATE_CTRL written all ones");
    env.sw.wr(env.sw.ch_reg(1, CH_RATE_CTRL), 32'h0);
  endtask

  virtual task body();
    ut_exp_desc             e;
    longint unsigned        rate_fx;
    longint unsigned        depth;
    longint unsigned        t_a;
    longint unsigned        t_b;
    longint unsigned        bytes;
    longint unsigned        lim;
    real                    meas;
    real                    want;
    logic            [31:0] v;
    logic            [31:0] held0;
    regs_part();
    rate_fx = (64'(DATA_BYTES) << 20) / RATE_DIV;
    depth   = 2 * BURST_BYTES;
    for (int c = 0; c < 2; c++) begin
      env.sw.setup_chan(c, 7);
      for (int i = 0; i < N; i++) begin
        post1e(c, data_base(c) + 64'(i) * 64'(BURST_BYTES), 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
      end
    end
    env.sw.wr(env.sw.ch_reg(0, CH_RATE), 32'(rate_fx));
    env.sw.wr(env.sw.ch_reg(0, CH_RATE_DEPTH), 32'(depth));
    env.sw.wr(env.sw.ch_reg(0, CH_RATE_CTRL), 32'h1);
    env.mon.clear();
    env.sw.start(0);
    env.sw.start(1);
    env.sw.ring(0);
    env.sw.ring(1);
    finish_and_check(300000);
    void'(ut_dv_report::check(
        env.mon.data_ar_cycle[0].size() == N && env.mon.data_ar_cycle[1].size() == N,
        $sformatf(
            "%s: %0d and %0d data ARs, expected %0d each",
            name,
            env.mon.data_ar_cycle[0].size(),
            env.mon.data_ar_cycle[1].size(),
            N)
    ));
    if (env.mon.data_ar_cycle[0].size() != N || env.mon.data_ar_cycle[1].size() != N) return;
    t_a   = env.mon.data_ar_cycle[0][4];
    t_b   = env.mon.data_ar_cycle[0][N-1];
    bytes = 64'(N - 5) * 64'(BURST_BYTES);
    meas  = real'(bytes) / real'(t_b - t_a);
    want  = real'(rate_fx) / real'(64'd1 << 20);
    ut_dv_report::info($sformatf(
                       "%s: ch0 ARs 5 to %0d in cycles %0d to %0d: %0d bytes, %f bytes/cycle (set %f)",
                       name,
                       N,
                       t_a,
                       t_b,
                       bytes,
                       meas,
                       want
                       ));
    ut_dv_report::info(
        $sformatf(
        "%s: ch1 last data AR at %0d, ch0 last at %0d", name, env.mon.data_ar_cycle[1][N-1], t_b));
    // bytes of the ARs in the window, the one at its start included, against the bound
    lim = depth + ((rate_fx * (t_b - t_a + 64'(NUM_CH))) >> 20);
    void'(ut_dv_report::check(
        bytes + 64'(BURST_BYTES) <= lim,
        $sformatf(
            "%s: %0d bytes in the window, bound %0d", name, bytes + 64'(BURST_BYTES), lim)
    ));
    void'(ut_dv_report::check(
        meas <= want * 1.03 && meas >= want * 0.97,
        $sformatf(
            "%s: measured %f bytes/cycle, set %f (within 3 %%)", name, meas, want)
    ));
    void'(ut_dv_report::check(
        env.mon.data_ar_cycle[1][N-1] < t_b,
        $sformatf(
            "%s: unregulated ch1 ended at %0d, after regulated ch0 at %0d",
            name,
            env.mon.data_ar_cycle[1][N-1],
            t_b)
    ));
    for (int c = 0; c < 2; c++) begin
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_LO), 32'(N * BURST_BYTES), $sformatf(
                 "ch%0d CNT_RATE_BYTES_LO", c));
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_HI), 32'h0, $sformatf(
                 "ch%0d CNT_RATE_BYTES_HI", c));
    end
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_RATE_HELD), held0);
    ut_dv_report::info($sformatf("%s: ch0 CNT_RATE_HELD %0d", name, held0));
    void'(ut_dv_report::check(held0 != 0, $sformatf("%s: ch0 CNT_RATE_HELD is 0", name)));
    expect_reg(env.sw.ch_reg(1, CH_CNT_RATE_HELD), 32'h0, "ch1 CNT_RATE_HELD");
    env.sw.wr(REG_GCTRL, 32'h0000_0003);
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_RATE_BYTES_LO), v);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: CNT_RATE_BYTES_LO %0d after CNT_CLEAR", name, v)
    ));
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_HELD), 32'h0, "ch0 CNT_RATE_HELD after CNT_CLEAR");
  endtask
endclass
