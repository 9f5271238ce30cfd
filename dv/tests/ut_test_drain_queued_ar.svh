// drain_queued_ar: a drain or an abort of a channel whose read commands wait behind a
// stalled ARREADY. The data port holds ARREADY low; one single-burst descriptor of a
// channel X is issued first, so its AR is on the bus (ARVALID high, the read engine's AR
// register loaded: Read engine, "Pipeline and latency"); then channel A (the one drained)
// gets a descriptor of two bursts and channel B one of one burst, so the queue behind the
// AR register holds A, A, B. A command is on the bus once its ARVALID is visible; the AXI
// rules keep it there until ARREADY, so only such a command may still be taken after the
// drain. Round 0 (no drain) shows the setup: after ARREADY returns, the ARs come in the
// order X, A, A, B. Then, for a drain and for an abort of A, with X = B (nothing of A on the
// bus) and with X = A (one AR of A on the bus): A's queued commands never reach the bus
// (after ARREADY returns, A has no AR, or only the one that was on the bus at the drain);
// with nothing of A on the bus, A reports STOPPED while ARREADY is still low (its slots are
// free, nothing of it outstanding); with its AR on the bus, A stays DRAINING or ABORTING
// until that burst has completed; B's commands are issued in order and its packets and
// records are complete; A works again afterwards.
class ut_test_drain_queued_ar extends ut_test_base;
  localparam int A = 0;
  localparam int B = 1;

  function new(ut_env env);
    super.new(env, "drain_queued_ar");
    watchdog_cycles = 300000;
  endfunction

  // Wait until the data port shows ARVALID with ARID c; 0 on timeout.
  local task wait_arvalid(input int c, input int timeout, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < longint'(timeout)) begin
      env.wait_cycles(1);
      if (env.m_vif.arvalid === 1'b1 && int'(env.m_vif.arid) == c) begin
        ok = 1'b1;
        return;
      end
    end
  endtask

  // kind: 0 no drain, 1 drain, 2 abort; x: the channel whose AR is on the bus first.
  local task run_round(int r, int kind, int x);
    string           what;
    string           kname;
    ut_exp_desc      ex            [$];
    ut_exp_desc      e;
    longint unsigned ax;
    longint unsigned all           [$];
    int              order         [$];
    bit              ok;
    bit              stopped_early;
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    int              n_a;
    longint unsigned base;
    kname = "abort";
    if (kind == 0) kname = "no drain";
    if (kind == 1) kname = "drain";
    what                  = $sformatf("round %0d (%s, ch%0d on the bus)", r, kname, x);
    base                  = 64'(r) * 64'h4_0000;
    env.mcfg.ar_stall_pct = 100;
    env.mon.clear();
    // X: one burst, its AR on the bus
    ax = data_base(x) + base + 64'h1000;
    post1e(x, ax, 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(x);
    wait_arvalid(x, 4000, ok);
    if (!ut_dv_report::check(ok, $sformatf("%s: %s: no ARVALID of ch%0d", name, what, x))) return;
    // A: two bursts, then B: one burst, queued behind the AR register
    post1e(A, data_base(A) + base + 64'h2000, 64'(2 * BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(A);
    env.wait_cycles(100);
    post1e(B, data_base(B) + base + 64'h3000, 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(B);
    env.wait_cycles(100);
    void'(ut_dv_report::check(
        env.m_vif.arvalid === 1'b1 && int'(env.m_vif.arid) == x && longint'(env.m_vif.araddr) == ax,
        $sformatf(
            "%s: %s: the AR of ch%0d left the bus while ARREADY was low", name, what, x)
    ));
    stopped_early = 1'b0;
    if (kind == 1) env.sw.drain(A);
    if (kind == 2) env.sw.abort(A);
    if (kind != 0) begin
      if (x == B) begin
        // nothing of A on the bus: A stops while ARREADY is still low
        env.sw.wait_stopped(A, 3000, stopped_early);
        void'(ut_dv_report::check(
            stopped_early,
            $sformatf(
                "%s: %s: ch%0d not STOPPED with ARREADY low and none of its commands on the bus",
                name,
                what,
                A)
        ));
      end else begin
        // its AR on the bus: the burst must complete first
        env.wait_cycles(500);
        env.sw.status(A, st, stopped, busy);
        void'(ut_dv_report::check(
            !stopped && (st == ST_DRAINING || st == ST_ABORTING),
            $sformatf(
                "%s: %s: ch%0d state %s stopped %0d with its AR still on the bus",
                name,
                what,
                A,
                st.name(),
                stopped)
        ));
      end
    end
    env.mcfg.ar_stall_pct = 0;
    if (kind != 0) begin
      // A is checked by its ARs below; its relaxed expectations are forgotten
      expect_stopped(A);
      env.flush_chan(A);
    end
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: the traffic did not finish", name, what)));
    // the ARs after ARREADY returned, in order
    for (int c = 0; c < 2; c++) begin
      foreach (env.mon.data_ar[c][i]) all.push_back(env.mon.data_ar[c][i].accept_cycle);
    end
    all.sort();
    foreach (all[i]) begin
      for (int c = 0; c < 2; c++) begin
        foreach (env.mon.data_ar[c][j]) begin
          if (env.mon.data_ar[c][j].accept_cycle == all[i]) order.push_back(c);
        end
      end
    end
    n_a = env.mon.data_ar[A].size();
    if (kind == 0) begin
      void'(ut_dv_report::check(
          order.size() == 4 && order[0] == x && order[1] == A && order[2] == A && order[3] == B,
          $sformatf(
              "%s: %s: AR order %p, expected ch%0d, ch%0d, ch%0d, ch%0d",
              name,
              what,
              order,
              x,
              A,
              A,
              B)
      ));
    end else begin
      void'(ut_dv_report::check(
          n_a == ((x == A) ? 1 : 0),
          $sformatf(
              "%s: %s: %0d ARs of the drained ch%0d reached the bus after the drain, expected %0d",
              name,
              what,
              n_a,
              A,
              (x == A) ? 1 : 0)
      ));
      if (x == A && n_a > 0) begin
        void'(ut_dv_report::check(
            env.mon.data_ar[A][0].addr == ax,
            $sformatf(
                "%s: %s: the AR of ch%0d after the drain is at 0x%0h, not the one on the bus",
                name,
                what,
                A,
                env.mon.data_ar[A][0].addr)
        ));
      end
      void'(ut_dv_report::check(
          env.mon.data_ar[B].size() == ((x == B) ? 2 : 1),
          $sformatf(
              "%s: %s: ch%0d issued %0d ARs, expected %0d",
              name,
              what,
              B,
              env.mon.data_ar[B].size(),
              (x == B) ? 2 : 1)
      ));
    end
    env.wait_cycles(50);
    env.end_check();
    if (kind == 2) begin
      restart_after_abort(A);
    end else if (kind == 1) begin
      env.sw.start(A);
    end
  endtask

  virtual task body();
    ut_exp_desc e;
    env.mcfg.rd_latency = 20;
    open_chan(A, 5);
    open_chan(B, 5);
    run_round(0, 0, B);
    run_round(1, 1, B);
    run_round(2, 1, A);
    run_round(3, 2, B);
    run_round(4, 2, A);
    // A works again
    post1e(A, data_base(A) + 64'h80_0000 + 64'd3, 64'(2 * BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(A);
    finish_and_check(40000);
  endtask
endclass
