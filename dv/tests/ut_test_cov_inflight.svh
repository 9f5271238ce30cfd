// cov_inflight: every channel with reads in flight at once and the read engine's limit of
// read bursts in flight reached (chiplet-io: 16 channels and 32 bursts). The data port has a
// long read latency and the sink is always ready. Channel 0 starts first with a long packet,
// so its packet heads the egress order; only that packet may take the last bulk landing slot
// while it is still allocating (specification: landing buffer, slot reservation). Its read
// credit is 2 in chiplet-io, so it is still allocating when its first bursts return. The
// other bulk channels start while channel 0's first reads are outstanding, with a read credit
// of 2 each, and fill the bulk slots but the head reserve; the last channel is in the latency
// class with a credit of the latency reserve. When channel 0's first bursts are consumed its
// new bursts take the freed slot and the head reserve, so every landing slot holds a read in
// flight. In link-bringup the read engine's limit binds first and the credits stay at all
// bulk slots. Random lengths and offsets per seed, two rounds. Bytes and records are checked
// by the scoreboards; the test also samples the monitor every cycle and fails unless, in each
// round, all channels had read bursts in flight at once and RD_BURSTS bursts were in flight,
// and never more than RD_BURSTS.
class ut_test_cov_inflight extends ut_test_base;
  int max_chans;
  int max_bursts;
  bit sampling;

  function new(ut_env env);
    super.new(env, "cov_inflight");
    watchdog_cycles = 400000;
  endfunction

  // Most channels with read bursts in flight and most bursts in flight, every cycle.
  local task watch();
    int n;
    forever begin
      @(env.sys.cb);
      if (!sampling) continue;
      n = 0;
      foreach (env.mon.inflight[c]) if (env.mon.inflight[c] > 0) n++;
      if (n > max_chans) max_chans = n;
      if (env.mon.inflight_total > max_bursts) max_bursts = env.mon.inflight_total;
    end
  endtask

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned len;
    int              lat_ch;
    int              credit;
    bit              ok;
    longint unsigned t0;
    rng    = new(env.seed, 71);
    lat_ch = NUM_CH - 1;
    credit = (RD_BURSTS < LBUF_SLOTS - LAT_SLOTS) ? -1 : 2;
    env.sink.set_always();
    for (int c = 0; c < NUM_CH; c++) begin
      if (c == lat_ch) env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b1, LAT_SLOTS);
      else env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b0, credit);
      env.sw.start(c);
    end
    fork
      watch();
    join_none
    for (int round = 0; round < 2; round++) begin
      env.mcfg.rd_latency        = 1500 + int'(rng.range(0, 300));
      env.mcfg.rd_latency_jitter = int'(rng.range(0, 20));
      max_chans                  = 0;
      max_bursts                 = 0;
      sampling                   = 1'b1;
      // channel 0 first: its packet heads the egress order
      len                        = rng.range(6 * 64'(BURST_BYTES), 10 * 64'(BURST_BYTES));
      post1e(0, data_base(0) + 64'(round) * 64'h10_0000 + rng.range(0, 64'(BURST_BYTES - 1)), len,
             1'b1, 1'b1, 1'b0, e);
      env.sw.ring(0);
      t0 = env.now();
      ok = 1'b0;
      while (env.now() - t0 < 1000 && !ok) begin
        env.wait_cycles(1);
        ok = env.mon.inflight[0] >= ((credit < 0) ? 1 : credit);
      end
      void'(ut_dv_report::check(
          ok, $sformatf("%s: round %0d: channel 0 issued no reads", name, round)
      ));
      // the other channels while channel 0's first reads are outstanding
      for (int c = 1; c < NUM_CH; c++) begin
        len = rng.range(3 * 64'(BURST_BYTES), 4 * 64'(BURST_BYTES));
        post1e(c, data_base(c) + 64'(round) * 64'h10_0000 + rng.range(0, 64'(BURST_BYTES - 1)), len,
               1'b1, 1'b1, 1'b0, e);
        env.sw.ring(c);
      end
      finish_and_check(300000);
      sampling = 1'b0;
      ut_dv_report::info($sformatf(
                         "%s: round %0d: at most %0d channels and %0d read bursts in flight",
                         name,
                         round,
                         max_chans,
                         max_bursts
                         ));
      void'(ut_dv_report::check(
          max_chans == NUM_CH,
          $sformatf(
              "%s: round %0d: at most %0d channels with reads in flight, expected %0d",
              name,
              round,
              max_chans,
              NUM_CH)
      ));
      void'(ut_dv_report::check(
          max_bursts == RD_BURSTS,
          $sformatf(
              "%s: round %0d: at most %0d read bursts in flight, expected %0d",
              name,
              round,
              max_bursts,
              RD_BURSTS)
      ));
    end
    void'(ut_dv_report::check(
        env.mport.stats.rd_inflight_max <= RD_BURSTS,
        $sformatf(
            "%s: %0d read bursts in flight, over RD_BURSTS", name, env.mport.stats.rd_inflight_max)
    ));
  endtask
endclass
