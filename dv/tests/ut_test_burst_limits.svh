// burst_limits: BURST.MAX_RD_LOG2 of 1 and 2 (read bursts of at most 2 and 4 beats) at the
// top level. For each limit the memory model's data port is told the same maximum (a
// longer burst is a protocol violation there) and two channels move random unaligned
// packets, also across 4 KB boundaries and in 3-D rows; every AR is checked to be at most
// the limit and, when it has more than one beat, not to cross a boundary of the limit
// from its first beat (Transfer sequencer: the burst limit splits at its aligned
// boundaries); at least one AR of exactly the limit must occur. Packets and records against
// the model. The limit is restored at the end and one packet moves with full bursts.
class ut_test_burst_limits extends ut_test_base;
  function new(ut_env env);
    super.new(env, "burst_limits");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          d;
    ut_exp_desc      e;
    int              lim;
    int              nch;
    int              max_seen;
    longint unsigned first_w;
    longint unsigned last_w;
    longint unsigned lb;
    bit              ok;
    rng = new(env.seed, 77);
    nch = (NUM_CH < 2) ? NUM_CH : 2;
    for (int c = 0; c < nch; c++) open_chan(c, 5);
    env.sink.set_pct(80);
    env.mcfg.rd_latency = 12;
    for (int k = 1; k <= 2; k++) begin
      lim = 1 << k;
      env.sw.wr(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'(k)});
      expect_reg(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'(k)}, "BURST");
      env.mcfg.max_rd_beats = lim;
      env.mon.clear();
      for (int c = 0; c < nch; c++) begin
        for (int i = 0; i < 8; i++) begin
          d = ut_desc::make(rand_addr(rng, c), rand_len(rng, 3), 1'b1, 1'b1);
          if (i == 0) d.src_addr = (data_base(c) + 64'h5000 - 64'd3 * 64'(DATA_BYTES)) + 64'd5;
          if (i == 1) begin
            d.y_count      = 16'd3;
            d.x_len        = 32'(3 * DATA_BYTES + 9);
            d.src_y_stride = 2000;
          end
          env.sw.post(c, d, e);
        end
        env.sw.ring(c);
      end
      env.wait_quiet(100000, ok);
      void'(ut_dv_report::check(ok, $sformatf("%s: limit %0d: traffic did not finish", name, lim)));
      max_seen = 0;
      lb       = 64'(lim) * 64'(DATA_BYTES);
      for (int c = 0; c < nch; c++) begin
        foreach (env.mon.data_ar[c][i]) begin
          if (env.mon.data_ar[c][i].len > max_seen) max_seen = env.mon.data_ar[c][i].len;
          first_w = env.mon.data_ar[c][i].addr;
          last_w = (first_w & ~(64'(DATA_BYTES) - 1)) +
              64'(env.mon.data_ar[c][i].len - 1) * 64'(DATA_BYTES);
          void'(ut_dv_report::check(
              env.mon.data_ar[c][i].len <= lim && (first_w / lb) == (last_w / lb),
              $sformatf(
                  "%s: limit %0d beats: %s crosses the limit or its boundary",
                  name,
                  lim,
                  env.mon.data_ar[c][i].sprint())
          ));
        end
      end
      ut_dv_report::info($sformatf("%s: limit %0d beats: longest AR %0d beats", name, lim, max_seen
                         ));
      void'(ut_dv_report::check(
          max_seen == lim,
          $sformatf(
              "%s: limit %0d beats: longest AR %0d beats, expected the limit", name, lim, max_seen)
      ));
      env.wait_cycles(50);
      env.end_check();
    end
    env.sw.wr(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'($clog2(BURST_BEATS))});
    env.mcfg.max_rd_beats = BURST_BEATS;
    post1(0, data_base(0) + 64'h70_0000, 64'(2 * BURST_BYTES));
    env.sw.ring(0);
    finish_and_check(40000);
  endtask
endclass
