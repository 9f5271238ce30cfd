// selftest_stream: the stream source against the stream sink on the loopback bus (the
// engine stays in reset). Packets of random length for four TDESTs, interleaved at packet
// boundaries, with random TVALID gaps, through every TREADY mode of the sink (always, a
// percentage, held low for N cycles, low before beat K); every packet arrives whole and in
// order per TDEST. A beat that breaks the TKEEP rule is shown to be flagged; a TKEEP-zero
// TLAST beat closing an open packet is taken while its channel drains and flagged otherwise.
class ut_test_selftest_stream extends ut_test_base;
  function new(ut_env env);
    super.new(env, "selftest_stream");
    watchdog_cycles = 100000;
  endfunction

  virtual function bit uses_engine();
    return 1'b0;
  endfunction

  virtual task body();
    ut_axis_source   src;
    ut_axis_sink     snk;
    ut_axis_collect  col;
    ut_axis_pkt      sent       [4][$];
    ut_axis_pkt      p;
    ut_rng           rng;
    int              total;
    int              modes_done;
    int              v0;
    int              n0;
    longint unsigned t0;
    src = new("loopback source", env.lb_axis_vif, env.seed);
    snk = new("loopback sink", env.lb_axis_vif, env.seed);
    col = new();
    snk.add_observer(col);
    rng         = new(env.seed, 555);
    src.gap_pct = 20;
    fork
      src.run();
      snk.run();
    join_none
    total = 0;
    for (int mode = 0; mode < 4; mode++) begin
      case (mode)
        0:       snk.set_always();
        1:       snk.set_pct(40);
        2:       snk.hold_low(300);
        default: snk.stall_before_beat(5, 200);
      endcase
      t0 = env.now();
      for (int n = 0; n < 12; n++) begin
        p = new(int'(rng.range(0, 3)));
        repeat (int'(rng.range(1, 5 * DATA_BYTES))) p.data.push_back(byte'(rng.next()));
        sent[p.tid].push_back(p);
        src.send(p);
        total++;
      end
      while (col.pkts < total) @(env.sys.cb);
      if (mode == 2) begin
        void'(ut_dv_report::check(
            snk.first_beat_cycle >= t0 + 300,
            $sformatf(
                "selftest_stream: first beat %0d cycles after TREADY was held low for 300",
                snk.first_beat_cycle - t0)
        ));
      end
      modes_done++;
      snk.clear_counters();
    end
    // every packet whole and in order per TDEST
    for (int t = 0; t < 4; t++) begin
      void'(ut_dv_report::check(
          col.got[t].size() == sent[t].size(),
          $sformatf(
              "selftest_stream: TDEST %0d delivered %0d packets of %0d",
              t,
              col.got[t].size(),
              sent[t].size())
      ));
      foreach (sent[t][i]) begin
        if (i >= col.got[t].size()) break;
        if (col.got[t][i].data != sent[t][i].data) begin
          ut_dv_report::error($sformatf("selftest_stream: TDEST %0d packet %0d differs", t, i));
        end
      end
    end
    void'(ut_dv_report::check(col.interleaved > 0, "selftest_stream: no TDEST interleaving"));
    void'(ut_dv_report::check(snk.violations == 0, "selftest_stream: the sink flagged a rule"));
    // a wrong TKEEP is flagged
    snk.violation_fatal = 1'b0;
    p                   = new(1);
    repeat (3 * DATA_BYTES) p.data.push_back(8'h5A);
    src.bad_keep_beat = src.beats_sent + 1;
    src.send(p);
    total++;
    while (col.pkts < total) @(env.sys.cb);
    void'(ut_dv_report::check(
        snk.violations == 1,
        $sformatf(
            "selftest_stream: wrong TKEEP flagged %0d times, expected once", snk.violations)
    ));
    // the null close of a drain: the one-byte TLAST beat of an open packet sent with TKEEP
    // zero is taken while the channel drains, and flagged once it does not
    snk.null_close_en = 1'b1;
    for (int draining = 1; draining >= 0; draining--) begin
      v0 = snk.violations;
      n0 = snk.null_closes[2];
      if (draining != 0) ut_drain_flags::set(2);
      p = new(2);
      repeat (DATA_BYTES + 1) p.data.push_back(8'hA5);
      src.bad_keep_beat = src.beats_sent + 1;
      src.send(p);
      total++;
      while (col.pkts < total) @(env.sys.cb);
      ut_drain_flags::clear(2);
      void'(ut_dv_report::check(
          snk.violations == v0 + 1 - draining && snk.null_closes[2] == n0 + 1 &&
              col.got[2][$].null_closed && col.got[2][$].data.size() == DATA_BYTES,
          $sformatf(
              "selftest_stream: null close %s: %0d violations, %0d null closes",
              (draining != 0) ? "while draining" : "without a drain",
              snk.violations - v0,
              snk.null_closes[2] - n0)
      ));
    end
  endtask
endclass
