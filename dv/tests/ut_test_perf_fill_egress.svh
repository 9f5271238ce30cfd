// perf_fill_egress: egress of a 64 KiB transfer (8 KiB in link-bringup) at 100-cycle read
// latency with a ready sink while fills run on another channel (channel 1: random fills
// of up to eight bursts, every mode and shape, three kept posted, write latency 40). Target,
// enforced in chiplet-io: the egress figure of perf_egress holds beside the fills: the
// cycles from the first to the last egress beat (both counted) exceed the beats by at most
// 2; link-bringup logs it. Checked as well: the fill channel has write bursts between the
// first and the last egress beat (logged: their count and the longest stretch without one),
// the beat count, every egress byte and record (model), every fill destination (model and
// the bench's walk).
class ut_test_perf_fill_egress extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "perf_fill_egress");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc      e;
    longint unsigned nbytes;
    longint unsigned beats;
    longint unsigned span;
    bit              main_cfg;
    int              fwr0;
    int              fwr;
    int              n_aw;
    longint unsigned prev;
    longint unsigned gap;
    longint unsigned t0;
    main_cfg            = (CFG_NAME == "chiplet-io");
    nbytes              = main_cfg ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    env.mcfg.rd_latency = 100;
    env.mcfg.wr_latency = 40;
    env.sink.set_always();
    bg_fill_max   = 8 * BURST_BYTES;
    bg_fill_depth = 3;
    open_chan(0);
    open_copy(1, 4);
    bg_fill.push_back(1);
    topup();
    wait_topup(1500);
    fwr0 = cmon.wr_beats[1];
    cmon.clear_aw();
    post1e(0, data_base(0) + 64'h10_0000, nbytes, 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(0);
    // the record of the egress descriptor, the fills topped up every 16 cycles meanwhile
    t0 = env.now();
    while (env.sw.cpl_cnt[0] < 1 && env.now() - t0 < 100000) begin
      void'(env.sw.poll(0));
      topup();
      env.wait_cycles(16);
    end
    void'(ut_dv_report::check(
        env.sw.cpl_cnt[0] >= 1, $sformatf("%s: no record of the egress descriptor", name)
    ));
    fwr  = cmon.wr_beats[1];
    span = env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1;
    // the fill channel's AW handshakes inside the egress window, and the longest gap
    n_aw = 0;
    prev = env.sink.first_beat_cycle;
    gap  = 0;
    foreach (cmon.aw_order[i]) begin
      if (int'(cmon.aw_order[i].id) != 1) continue;
      if (cmon.aw_order[i].accept_cycle < env.sink.first_beat_cycle ||
          cmon.aw_order[i].accept_cycle > env.sink.last_beat_cycle)
        continue;
      n_aw++;
      if (cmon.aw_order[i].accept_cycle - prev > gap) gap = cmon.aw_order[i].accept_cycle - prev;
      prev = cmon.aw_order[i].accept_cycle;
    end
    if (env.sink.last_beat_cycle - prev > gap) gap = env.sink.last_beat_cycle - prev;
    ut_dv_report::info($sformatf(
                       {
                         "perf: the fill channel had %0d AW handshakes between the first and ",
                         "the last egress beat, the longest stretch without one %0d cycles"
                       },
                       n_aw,
                       gap
                       ));
    ut_dv_report::info($sformatf(
                       {
                         "perf: egress of %0d bytes at read latency 100 beside fills on ",
                         "channel 1: %0d beats in %0d cycles (target beats + 2 = %0d); the ",
                         "fills wrote %0d beats from the post to the record"
                       },
                       nbytes,
                       beats,
                       span,
                       beats + 2,
                       fwr - fwr0
                       ));
    void'(ut_dv_report::check(
        env.sink.beats == int'(beats),
        $sformatf(
            "%s: %0d egress beats, expected %0d", name, env.sink.beats, beats)
    ));
    void'(ut_dv_report::check(
        n_aw > 0, $sformatf("%s: no fill write burst between the first and last egress beat", name)
    ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          span <= beats + 2,
          $sformatf(
              "%s: %0d cycles from the first to the last egress beat for %0d beats (target %s)",
              name,
              span,
              beats,
              "beats + 2")
      ));
    end
    finish_fills(200000);
  endtask
endclass
