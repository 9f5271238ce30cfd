// perf_fill: fill throughput at 40-cycle write latency, memory never stalling. Figure per
// measurement: write beats of the channel over the cycles from its first data-port AW
// handshake to its last B (both counted). Target, enforced in chiplet-io: a 64 KiB fill
// sustains at least 0.9 write beats per cycle (aligned, FILL_MODE 1). Logged only: a
// 64 KiB + 29-byte fill at lane 37 (mode 2, unaligned head and tail) and eight fills of
// about 8 KiB back to back (modes in turn). Each measurement also checks that the channel
// read nothing, that exactly the words of the destination were written (no extra beat), and
// that the record of the last descriptor has its AWVALID after the last B; at the end every
// destination byte and the guard bands. Logged too: a one-burst copy on channel 1 posted
// while a 64 KiB fill writes on channel 0 (its last R beat to its AW). link-bringup fills
// 16 KiB and logs the figures.
class ut_test_perf_fill extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "perf_fill");
    watchdog_cycles = 400000;
  endfunction

  // The fills ds posted at once on channel c; returns the figure in permille.
  task measure(input int c, input ut_desc ds[$], input string what, input bit enforce,
               output int wr_pm, output bit done);
    ut_exp_desc      e;
    ut_exp_desc      last_e;
    longint unsigned span;
    longint unsigned exp_wr;
    longint unsigned rec_addr;
    longint          rec_valid;
    int              n0;
    cmon.clear_chan(c);
    n0     = env.sw.cpl_cnt[c];
    exp_wr = 0;
    foreach (ds[i]) begin
      exp_wr += words_of(ds[i].dst_addr, ds[i].nbytes());
      post_fill(c, ds[i], e);
      last_e = e;
    end
    env.sw.ring(c);
    env.sw.wait_records(c, n0 + ds.size(), int'(10 * exp_wr) + 20000, done);
    if (!ut_dv_report::check(
            done,
            $sformatf(
                "%s: fill %s: %0d of %0d records", name, what, env.sw.cpl_cnt[c] - n0, ds.size())
        )) begin
      return;
    end
    env.wait_cycles(20);
    span = (cmon.seen_aw[c] && cmon.b_count[c] > 0 && cmon.last_b[c] >= cmon.first_aw[c]) ?
        cmon.last_b[c] - cmon.first_aw[c] + 1 : 0;
    wr_pm = (span == 0) ? 0 : int'(64'(cmon.wr_beats[c]) * 1000 / span);
    ut_dv_report::info($sformatf(
                       {
                         "perf: fill %s at write latency 40: %0d write beats in %0d cycles ",
                         "(first AW to last B): %0d.%03d write beats per cycle"
                       },
                       what,
                       cmon.wr_beats[c],
                       span,
                       wr_pm / 1000,
                       wr_pm % 1000
                       ));
    void'(ut_dv_report::check(
        64'(cmon.wr_beats[c]) == exp_wr && cmon.rd_beats[c] == 0 && cmon.rd_bursts[c] == 0,
        $sformatf(
            "%s: fill %s: %0d write beats (the destination has %0d words), %0d read beats",
            name,
            what,
            cmon.wr_beats[c],
            exp_wr,
            cmon.rd_beats[c])
    ));
    rec_addr  = env.sw.cpl_base[c] + 64'(16 * last_e.index);
    rec_valid = -1;
    foreach (env.mon.desc_aw[i]) begin
      if (env.mon.desc_aw[i].addr == rec_addr && env.mon.desc_aw[i].accept_cycle >=
          cmon.first_aw[c]) begin
        rec_valid = longint'(env.mon.desc_aw[i].valid_cycle);
      end
    end
    void'(ut_dv_report::check(
        rec_valid > longint'(cmon.last_b[c]),
        $sformatf(
            "%s: fill %s: record AWVALID in cycle %0d, last B in cycle %0d",
            name,
            what,
            rec_valid,
            cmon.last_b[c])
    ));
    if (enforce) begin
      void'(ut_dv_report::check(
          span > 0 && 10 * 64'(cmon.wr_beats[c]) >= 9 * span,
          $sformatf(
              "%s: fill %s: %0d.%03d write beats per cycle (target 0.9)",
              name,
              what,
              wr_pm / 1000,
              wr_pm % 1000)
      ));
    end
  endtask

  // Logged: a one-burst copy on channel 1 posted once a fill of big bytes on channel 0 has
  // its first write burst on the bus: the cycles from the copy's last R beat to its first AW
  // handshake, against the fill's first AW and last B.
  task copy_beside_fill(longint unsigned big);
    ut_exp_desc      e;
    longint unsigned t0;
    bit              ok;
    open_copy(1, 4);
    cmon.clear_chan(0);
    cmon.clear_chan(1);
    post_fill(0, ut_desc::make_fill(alloc_dst(0, big + 64), big, 1, 1, 0, 0, 1'b0, 2'd0, 64'hE7),
              e);
    env.sw.ring(0);
    t0 = env.now();
    while (!cmon.seen_aw[0] && env.now() - t0 < 20000) env.wait_cycles(1);
    post_copy1(1, 64'(BURST_BYTES), 0, 0, 1'b1, e);
    env.sw.ring(1);
    env.sw.wait_records(1, 1, 40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: no record of the copy beside the fill", name)));
    env.sw.wait_records(0, env.sw.cpl_cnt[0] + 1, 40000, ok);
    ut_dv_report::info($sformatf(
                       {
                         "perf: one-burst copy on channel 1 beside a fill of %0d bytes on ",
                         "channel 0: copy last R beat in cycle %0d, its AW in cycle %0d (%0d ",
                         "cycles); the fill's first AW in cycle %0d, last B in cycle %0d"
                       },
                       big,
                       cmon.last_r[1],
                       cmon.first_aw[1],
                       longint'(cmon.first_aw[1]) - longint'(cmon.last_r[1]),
                       cmon.first_aw[0],
                       cmon.last_b[0]
                       ));
  endtask

  virtual task body();
    ut_rng           rng;
    ut_desc          ds       [$];
    bit              main_cfg;
    longint unsigned big;
    int              wr_pm;
    bit              done;
    rng                 = new(env.seed, 5151);
    main_cfg            = (CFG_NAME == "chiplet-io");
    big                 = main_cfg ? 64'h1_0000 : 64'h4000;
    env.mcfg.rd_latency = 40;
    env.mcfg.wr_latency = 40;
    env.mcfg.reorder    = 1'b0;
    open_copy(0, 5);
    ds.push_back(ut_desc::make_fill(
                 alloc_dst(0, big + 64), big, 1, 1, 0, 0, 1'b0, 2'd1, 64'h8877_6655_4433_2211));
    measure(0, ds, $sformatf("of %0d bytes, aligned", big), main_cfg, wr_pm, done);
    if (!done) return;
    ds.delete();
    ds.push_back(ut_desc::make_fill(
                 alloc_dst(
                     0, big + 128
                 ) + 64'(37 % DATA_BYTES),
                 big + 29,
                 1,
                 1,
                 0,
                 0,
                 1'b0,
                 2'd2,
                 64'(rng.next())
                 ));
    measure(0, ds, $sformatf("of %0d bytes from lane %0d", big + 29, 37 % DATA_BYTES), 1'b0, wr_pm,
            done);
    if (!done) return;
    ds.delete();
    for (int i = 0; i < 8; i++) begin
      ds.push_back(ut_desc::make_fill(
                   alloc_dst(
                       0, big / 8 + 128
                   ) + rng.range(
                       0, FW - 1
                   ),
                   big / 8 + rng.range(
                       0, FW
                   ),
                   1,
                   1,
                   0,
                   0,
                   1'b0,
                   2'(i % 3),
                   rand_pattern(
                       rng)
                   ));
    end
    measure(0, ds, "of eight descriptors back to back", 1'b0, wr_pm, done);
    if (!done) return;
    if (NUM_CH > 1) copy_beside_fill(big);
    finish_and_check(100000);
    check_fills();
    check_copies();
  endtask
endclass
