// perf_copy: unaligned memory-to-memory copy at 40-cycle read and write latency, memory
// never stalling. Figures per measurement: read beats and write beats of the channel over
// the cycles from its first data-port AR handshake to its last B (both counted). Target of
// the requirements, enforced in chiplet-io: at least 0.9 read beats and 0.9 write beats per
// cycle, on two single copies with source and destination at different lane offsets (128
// KiB + 29 bytes from lane 5 to lane 43; 96 KiB + 3 bytes from lane 61 to lane 2, the
// other rotation direction). Logged only: sixteen back-to-back copies of about 8 KiB at
// random offsets. Each measurement also checks that exactly the words of the source and of
// the destination were read and written (no extra beat), that the record of the last
// descriptor has its AWVALID after the last B, and (end of test) every destination byte
// and the bytes beside it. link-bringup copies 16 KiB and logs the figures.
class ut_test_perf_copy extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "perf_copy");
    watchdog_cycles = 400000;
  endfunction

  // The descriptors ds posted at once on channel c; returns the figures in permille.
  task measure(input int c, input ut_desc ds[$], input string what, input bit enforce,
               output int rd_pm, output int wr_pm, output bit done);
    ut_exp_desc      e;
    ut_exp_desc      last_e;
    longint unsigned span;
    longint unsigned exp_rd;
    longint unsigned exp_wr;
    longint unsigned rec_addr;
    longint          rec_valid;
    int              n0;
    cmon.clear_chan(c);
    n0     = env.sw.cpl_cnt[c];
    exp_rd = 0;
    exp_wr = 0;
    foreach (ds[i]) begin
      exp_rd += words_of(ds[i].src_addr, ds[i].nbytes());
      exp_wr += words_of(ds[i].dst_addr, ds[i].nbytes());
      post_copy(c, ds[i], e);
      last_e = e;
    end
    env.sw.ring(c);
    // ten times the cycles of one beat per cycle, and a margin
    env.sw.wait_records(c, n0 + ds.size(), int'(10 * exp_rd) + 20000, done);
    if (!ut_dv_report::check(
            done,
            $sformatf(
                "%s: copy %s: %0d of %0d records", name, what, env.sw.cpl_cnt[c] - n0, ds.size())
        )) begin
      return;
    end
    env.wait_cycles(20);
    span  = cmon.copy_span(c);
    rd_pm = (span == 0) ? 0 : int'(64'(cmon.rd_beats[c]) * 1000 / span);
    wr_pm = (span == 0) ? 0 : int'(64'(cmon.wr_beats[c]) * 1000 / span);
    ut_dv_report::info($sformatf(
                       {
                         "perf: copy %s at read and write latency 40: %0d read beats and %0d ",
                         "write beats in %0d cycles (first AR to last B): %0d.%03d read, ",
                         "%0d.%03d write beats per cycle"
                       },
                       what,
                       cmon.rd_beats[c],
                       cmon.wr_beats[c],
                       span,
                       rd_pm / 1000,
                       rd_pm % 1000,
                       wr_pm / 1000,
                       wr_pm % 1000
                       ));
    void'(ut_dv_report::check(
        64'(cmon.rd_beats[c]) == exp_rd && 64'(cmon.wr_beats[c]) == exp_wr,
        $sformatf(
            {
              "%s: copy %s: %0d read and %0d write beats, the source ",
              "and destination have %0d and %0d words"
            },
            name,
            what,
            cmon.rd_beats[c],
            cmon.wr_beats[c],
            exp_rd,
            exp_wr)
    ));
    // the record of the last descriptor after the last write response
    rec_addr  = env.sw.cpl_base[c] + 64'(16 * last_e.index);
    rec_valid = -1;
    foreach (env.mon.desc_aw[i]) begin
      if (env.mon.desc_aw[i].addr == rec_addr && env.mon.desc_aw[i].accept_cycle >=
          cmon.first_ar[c]) begin
        rec_valid = longint'(env.mon.desc_aw[i].valid_cycle);
      end
    end
    void'(ut_dv_report::check(
        rec_valid > longint'(cmon.last_b[c]),
        $sformatf(
            "%s: copy %s: record AWVALID in cycle %0d, last B in cycle %0d",
            name,
            what,
            rec_valid,
            cmon.last_b[c])
    ));
    if (enforce) begin
      void'(ut_dv_report::check(
          span > 0 && 10 * 64'(cmon.rd_beats[c]) >= 9 * span &&
          10 * 64'(cmon.wr_beats[c]) >= 9 * span,
          $sformatf(
              "%s: copy %s: %0d.%03d read and %0d.%03d write beats per cycle (target 0.9 each)",
              name,
              what,
              rd_pm / 1000,
              rd_pm % 1000,
              wr_pm / 1000,
              wr_pm % 1000)
      ));
    end
  endtask

  virtual task body();
    ut_rng           rng;
    ut_desc          ds       [$];
    ut_desc          d;
    bit              main_cfg;
    longint unsigned big;
    int              rd_pm;
    int              wr_pm;
    bit              done;
    rng                 = new(env.seed, 5150);
    main_cfg            = (CFG_NAME == "chiplet-io");
    big                 = main_cfg ? 64'h2_0000 : 64'h4000;
    env.mcfg.rd_latency = 40;
    env.mcfg.wr_latency = 40;
    env.mcfg.reorder    = 1'b0;
    env.sink.set_always();
    open_copy(0, 5);
    // single copies, both rotation directions
    d = ut_desc::make_copy(
        alloc_src(
            0, big + 64
        ) + 64'(5 % DATA_BYTES),
        alloc_dst(
            0, big + 64
        ) + 64'(43 % DATA_BYTES),
        big + 29
    );
    fill_src(d, rng);
    ds.delete();
    ds.push_back(d);
    measure(0, ds, $sformatf(
            "of %0d bytes, lane %0d to lane %0d", big + 29, 5 % DATA_BYTES, 43 % DATA_BYTES),
            main_cfg, rd_pm, wr_pm, done);
    if (!done) return;
    d = ut_desc::make_copy(
        alloc_src(
            0, big + 64
        ) + 64'(61 % DATA_BYTES),
        alloc_dst(
            0, big + 64
        ) + 64'(2 % DATA_BYTES),
        big * 3 / 4 + 3
    );
    fill_src(d, rng);
    ds.delete();
    ds.push_back(d);
    measure(0, ds, $sformatf(
            "of %0d bytes, lane %0d to lane %0d", big * 3 / 4 + 3, 61 % DATA_BYTES, 2 % DATA_BYTES),
            main_cfg, rd_pm, wr_pm, done);
    if (!done) return;
    // back-to-back copies at random offsets (logged)
    ds.delete();
    for (int i = 0; i < 16; i++) begin
      d = ut_desc::make_copy(
          alloc_src(
              0, big / 16 + 128
          ) + rng.range(
              0, 64'(DATA_BYTES - 1)
          ),
          alloc_dst(
              0, big / 16 + 128
          ) + rng.range(
              0, 64'(DATA_BYTES - 1)
          ),
          big / 16 + rng.range(
              0, 64'(DATA_BYTES))
      );
      fill_src(d, rng);
      ds.push_back(d);
    end
    measure(0, ds, "of sixteen descriptors back to back", 1'b0, rd_pm, wr_pm, done);
    if (!done) return;
    finish_and_check(100000);
    check_copies();
  endtask
endclass
