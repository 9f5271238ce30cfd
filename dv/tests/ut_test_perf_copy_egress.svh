// perf_copy_egress: egress of a 64 KiB transfer (8 KiB in link-bringup) at 100-cycle read
// latency with a ready sink while copy traffic runs on other channels (chiplet-io: channels
// 1 to 3; link-bringup: channel 1), copies of up to eight bursts at random lane offsets
// kept topped up, write latency 40. The figure is logged, not enforced (the requirements'
// egress figure is measured by perf_egress, with no other traffic): egress beats over the
// cycles from the first to the last egress beat, with the copy channels' read and write
// beats in that window. Checked: the beat count, every egress byte and record (model), every
// copied byte (bench).
class ut_test_perf_copy_egress extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "perf_copy_egress");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc      e;
    longint unsigned nbytes;
    longint unsigned beats;
    longint unsigned span;
    int              ncp;
    int              crd0;
    int              cwr0;
    int              crd;
    int              cwr;
    int              pm;
    nbytes              = (CFG_NAME == "chiplet-io") ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    ncp                 = (NUM_CH > 3) ? 3 : NUM_CH - 1;
    env.mcfg.rd_latency = 100;
    env.mcfg.wr_latency = 40;
    env.sink.set_always();
    bg_copy_max   = 8 * BURST_BYTES;
    bg_copy_depth = 3;
    open_chan(0);
    for (int c = 1; c <= ncp; c++) begin
      open_copy(c, 4);
      bg_copy.push_back(c);
    end
    topup();
    wait_topup(1500);
    crd0 = 0;
    cwr0 = 0;
    for (int c = 1; c <= ncp; c++) begin
      crd0 += cmon.rd_beats[c];
      cwr0 += cmon.wr_beats[c];
    end
    post1e(0, data_base(0) + 64'h10_0000, nbytes, 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(0);
    expect_records_topup(0, 1, 100000);
    crd = 0;
    cwr = 0;
    for (int c = 1; c <= ncp; c++) begin
      crd += cmon.rd_beats[c];
      cwr += cmon.wr_beats[c];
    end
    span = env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1;
    pm   = int'(beats * 1000 / span);
    ut_dv_report::info($sformatf(
                       {
                         "perf: egress of %0d bytes at read latency 100 beside copies on %0d ",
                         "channels: %0d beats in %0d cycles, %0d.%03d beats per cycle; the ",
                         "copies read %0d and wrote %0d beats from the post to the record"
                       },
                       nbytes,
                       ncp,
                       beats,
                       span,
                       pm / 1000,
                       pm % 1000,
                       crd - crd0,
                       cwr - cwr0
                       ));
    void'(ut_dv_report::check(
        env.sink.beats == int'(beats),
        $sformatf(
            "%s: %0d egress beats, expected %0d", name, env.sink.beats, beats)
    ));
    void'(ut_dv_report::check(
        crd > crd0 && cwr > cwr0,
        $sformatf(
            "%s: no copy traffic during the egress (%0d read, %0d write beats)",
            name,
            crd - crd0,
            cwr - cwr0)
    ));
    finish_copies(200000);
  endtask
endclass
