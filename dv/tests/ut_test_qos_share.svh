// qos_share: priorities, weighted round-robin and read credits at the top level, channels 0
// and 1, the sink always ready. Data-port ARs of each channel are counted in a window of the
// steady state. The shares predicted by Channel scheduler, "Order":
// - Weights 3 and 1 in one level, where the scheduler is the limit (BURST.MAX_RD_LOG2 = 0:
//   one-beat bursts, latency 1, descriptors of several bursts): the grant pattern "3 of the
//   first, 1 of the second", so 18 and 6 (within 2) of the 24 ARs after both channels have
//   started, while both are in their first packet (later the second channel's bursts wait in
//   the landing buffer behind the first packet and the slots, not the weights, decide).
// - Priority 2 over priority 0 where resources are the limit: 25 packets of 4 full bursts
//   each (so the completion queue depth does not cap the bursts a channel holds), latency
//   100: a freed slot or read goes to the higher level; the lower one gets grants only when
//   the higher is not eligible (its pipeline cycles, the head-reserve slot of the lower
//   channel's packet). Round-robin would give equal shares; checked: the lower channel has
//   at most a quarter of the higher one's ARs, from the 40th AR to the first channel's end.
// - A read credit of 2 (one-burst packets, same regime): at most 2 bursts of the channel in
//   flight, so at most 2 ARs per read round trip (latency plus a burst); the other channel
//   gets more. Channels are aborted between phases (their QoS is shadowed while stopped).
class ut_test_qos_share extends ut_test_base;
  localparam int N = 100;

  function new(ut_env env);
    super.new(env, "qos_share");
    watchdog_cycles = 600000;
  endfunction

  // One phase: set up both channels, post n descriptors of nb bursts each, ring, count the
  // ARs of the steady state.
  local task run_phase(input string what, input int prio0, input int prio1, input int w0,
                       input int w1, input int cr0, input int n, input int nb, input int first_ar,
                       input int last_ar, output int cnt0, output int cnt1, output int maxinf0,
                       output longint unsigned window);
    bit              ok;
    ut_exp_desc      e;
    longint unsigned t_start;
    longint unsigned t_end;
    longint unsigned all     [$];
    longint unsigned t0;
    longint unsigned blen;
    int              nar;
    int              k;
    longint unsigned t_both;
    string           pat;
    blen = 64'(nb) * 64'(BURST_BYTES);
    env.sw.setup_chan(0, 7, 1'b1, prio0, w0, 1'b0, cr0);
    env.sw.setup_chan(1, 7, 1'b1, prio1, w1);
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < n; i++) begin
        post1e(c, data_base(c) + 64'(i) * blen, blen, 1'b1, 1'b1, 1'b0, e);
      end
    end
    env.mon.clear();
    env.sw.start(0);
    env.sw.start(1);
    env.sw.ring(0);
    env.sw.ring(1);
    maxinf0 = 0;
    t0      = env.now();
    ok      = 1'b0;
    while (env.now() - t0 < 300000) begin
      if (env.mon.inflight[0] > maxinf0) maxinf0 = env.mon.inflight[0];
      if (env.all_quiet() && env.dport.outstanding() == 0 && env.mport.outstanding() == 0) begin
        ok = 1'b1;
        break;
      end
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: traffic did not finish", name, what)));
    nar = env.mon.data_ar_cycle[0].size();
    void'(ut_dv_report::check(
        nar > 40 && nar == env.mon.data_ar_cycle[1].size(),
        $sformatf(
            "%s: %s: %0d and %0d ARs, expected the same number",
            name,
            what,
            nar,
            env.mon.data_ar_cycle[1].size())
    ));
    cnt0   = 0;
    cnt1   = 0;
    window = 0;
    if (nar <= 40 || nar != env.mon.data_ar_cycle[1].size()) return;
    for (int c = 0; c < 2; c++) begin
      foreach (env.mon.data_ar_cycle[c][i]) all.push_back(env.mon.data_ar_cycle[c][i]);
    end
    all.sort();
    // first_ar < 0: the window starts at the first AR by which both channels have started
    k = first_ar;
    if (first_ar < 0) begin
      t_both = env.mon.data_ar_cycle[0][0];
      if (env.mon.data_ar_cycle[1][0] > t_both) t_both = env.mon.data_ar_cycle[1][0];
      foreach (all[i]) if (all[i] == t_both) k = i;
    end
    t_start = all[k];
    t_end   = env.mon.data_ar_cycle[0][nar-1];
    if (env.mon.data_ar_cycle[1][nar-1] < t_end) t_end = env.mon.data_ar_cycle[1][nar-1];
    if (last_ar > 0 && k + last_ar < 2 * nar && all[k+last_ar] < t_end) t_end = all[k+last_ar];
    foreach (env.mon.data_ar_cycle[0][i]) begin
      if (env.mon.data_ar_cycle[0][i] > t_start && env.mon.data_ar_cycle[0][i] <= t_end) cnt0++;
    end
    foreach (env.mon.data_ar_cycle[1][i]) begin
      if (env.mon.data_ar_cycle[1][i] > t_start && env.mon.data_ar_cycle[1][i] <= t_end) cnt1++;
    end
    window = t_end - t_start;
    // the order of the first 24 ARs of the steady state, with their cycles
    pat    = "";
    foreach (all[i]) begin
      if (all[i] > t_start && pat.len() < 24 * 8) begin
        foreach (env.mon.data_ar_cycle[0][j]) begin
          if (env.mon.data_ar_cycle[0][j] == all[i]) pat = {pat, $sformatf(" 0@%0d", all[i])};
        end
        foreach (env.mon.data_ar_cycle[1][j]) begin
          if (env.mon.data_ar_cycle[1][j] == all[i]) pat = {pat, $sformatf(" 1@%0d", all[i])};
        end
      end
    end
    ut_dv_report::info($sformatf("%s: %s: AR order:%s", name, what, pat));
    ut_dv_report::info($sformatf(
                       "%s: %s: ARs in cycles %0d to %0d: ch0 %0d, ch1 %0d (ch0 in flight max %0d)",
                       name,
                       what,
                       t_start,
                       t_end,
                       cnt0,
                       cnt1,
                       maxinf0
                       ));
    env.wait_cycles(50);
    env.end_check();
    for (int c = 0; c < 2; c++) begin
      env.sw.abort(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
  endtask

  virtual task body();
    int              c0;
    int              c1;
    int              m0;
    longint unsigned w;
    // weighted round-robin inside one level, the scheduler being the limit
    env.mcfg.rd_latency = 1;
    env.sw.wr(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'd0});
    run_phase("weights 3 and 1", 0, 0, 3, 1, -1, 24, 16 / BURST_BEATS + 1, -1, 24, c0, c1, m0, w);
    void'(ut_dv_report::check(
        c0 >= 16 && c0 <= 20 && c0 + c1 == 24,
        $sformatf(
            "%s: weights 3 and 1 gave %0d and %0d of 24 ARs, expected 18 and 6", name, c0, c1)
    ));
    // the resources being the limit
    env.sw.wr(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'($clog2(BURST_BEATS))});
    env.mcfg.rd_latency = 100;
    run_phase("priority 2 over 0", 2, 0, 1, 1, -1, N / 4, 4, 39, -1, c0, c1, m0, w);
    void'(ut_dv_report::check(
        c0 > 20 && c1 * 4 <= c0,
        $sformatf(
            "%s: priority 2 over 0 gave %0d and %0d ARs, expected at most a quarter low",
            name,
            c0,
            c1)
    ));
    run_phase("read credit 2", 0, 0, 1, 1, 2, N, 1, 39, -1, c0, c1, m0, w);
    void'(ut_dv_report::check(
        m0 <= 2, $sformatf("%s: %0d bursts of ch0 in flight with a credit of 2", name, m0)
    ));
    void'(ut_dv_report::check(
        c0 <= 2 * int'(w) / (100 + BURST_BEATS) + 2 && c1 > c0,
        $sformatf(
            "%s: credit 2 gave %0d and %0d ARs in %0d cycles, expected at most %0d for ch0%s",
            name,
            c0,
            c1,
            w,
            2 * int'(w) / (100 + BURST_BEATS) + 2,
            " and more for ch1")
    ));
    finish_and_check(20000);
  endtask
endclass
