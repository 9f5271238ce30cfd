// perf_copy_stall: the copies of perf_copy (40-cycle read and write latency) while the
// egress sink holds TREADY low for thousands of cycles and MM2S channels hold every landing
// slot their credits allow. The MM2S channels (all but channel 0; credits of all bulk
// slots) post more one-packet transfers than the landing buffer holds, with TREADY low from
// the start; once their read bursts stop (the egress pool is full) the copies start on
// channel 0. Checked: the egress pool full when each copy starts and ends, from the data
// port (the MM2S channels' read bursts at or above LBUF_EG_SLOTS - HEAD_RESERVE and not one
// more since their reads stopped: a free slot would take one) and, in the RTL build, also
// from the engine's top-level net (lbuf_sched_slots free_bulk at most HEAD_RESERVE: the
// head reserve is left for the head packet, issued long before; the gate-level build has no
// such net); no egress beat taken during the copies, and the copy
// figures: at least 0.9 read beats and 0.9 write beats per cycle from the first AR to the
// last B (target of the requirements, enforced in chiplet-io, logged in link-bringup).
// Then TREADY rises: every MM2S packet, record and copied byte is checked.
class ut_test_perf_copy_stall extends ut_test_perf_copy;
  function new(ut_env env);
    super.new(env);
    name            = "perf_copy_stall";
    watchdog_cycles = 400000;
  endfunction

  int n_ar_held;  // read bursts of the MM2S channels when their reads stopped

  // Read bursts of the MM2S channels with their AR handshake at or before cycle t (data
  // port).
  local function int mm2s_reads_by(longint unsigned t);
    int n;
    n = 0;
    for (int c = 1; c < NUM_CH; c++) begin
      foreach (env.mon.data_ar[c][i]) begin
        if (env.mon.data_ar[c][i].accept_cycle <= t) n++;
      end
    end
    return n;
  endfunction

  // Egress pool full at cycle t. From the data port: the MM2S channels, which have more
  // packets posted than the egress pool holds, have issued at least LBUF_EG_SLOTS -
  // HEAD_RESERVE read bursts and not one more since their reads stopped (n_ar_held); with
  // no egress beat taken (checked at the end) none of their slots was freed, and a free
  // egress slot beyond the head reserve would have taken one of their bursts. Where the
  // engine's status nets can be read (RTL build) the pool count is checked as well
  // (lbuf_sched_slots free_bulk at most HEAD_RESERVE); the gate-level build has no such net
  // and the port check alone runs there.
  local function bit egress_pool_full(longint unsigned t, string what);
    slot_status_t              s;
    int                        room;
    logic         [NUM_CH-1:0] held;
    bit                        ok;
    int                        n;
    bit                        pass;
    n = mm2s_reads_by(t);
    pass = ut_dv_report::check(
        n == n_ar_held && n >= LBUF_EG_SLOTS - HEAD_RESERVE,
        $sformatf(
            {
              "%s: %s (cycle %0d): %0d read bursts of the MM2S channels, expected %0d (no ",
              "further one since their reads stopped) and at least %0d"
            },
            name,
            what,
            t,
            n,
            n_ar_held,
            LBUF_EG_SLOTS - HEAD_RESERVE)
    );
    if (!rtl_status_readable()) begin
      ut_dv_report::info($sformatf(
                         {
                           "%s: %s (cycle %0d): %0d MM2S read bursts (port); the landing-buffer ",
                           "status is not read on the netlist"
                         },
                         name,
                         what,
                         t,
                         n
                         ));
      return pass;
    end
    status_at(t, s, room, held, ok);
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s (cycle %0d): %0d MM2S read bursts (port); free_bulk %0d, ",
                         "free_copy %0d, free_lat %0d"
                       },
                       name,
                       what,
                       t,
                       n,
                       s.free_bulk,
                       s.free_copy,
                       s.free_lat
                       ));
    return ut_dv_report::check(
        ok && s.free_bulk <= HEAD_RESERVE,
        $sformatf(
            "%s: %s: egress pool not full (free_bulk %0d, status read %0d)",
            name,
            what,
            s.free_bulk,
            ok)
    ) && pass;
  endfunction

  local function int mm2s_reads();
    int n;
    n = 0;
    for (int c = 1; c < NUM_CH; c++) n += env.mport.stats.rd_bursts_per_id[c];
    return n;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_desc          ds       [$];
    ut_desc          d;
    ut_exp_desc      e;
    bit              main_cfg;
    longint unsigned big;
    int              rd_pm;
    int              wr_pm;
    bit              done;
    int              n_ar;
    int              beats0;
    longint unsigned t_low;
    int              pkts;
    rng                 = new(env.seed, 5151);
    main_cfg            = (CFG_NAME == "chiplet-io");
    big                 = main_cfg ? 64'h2_0000 : 64'h4000;
    env.mcfg.rd_latency = 40;
    env.mcfg.wr_latency = 40;
    env.mcfg.reorder    = 1'b0;
    start_status();
    open_copy(0, 5);
    env.sink.hold_low();
    t_low = env.now();
    // MM2S channels: packets of four bursts, more than the egress pool in all
    pkts  = (2 * LBUF_EG_SLOTS) / (NUM_CH - 1) / 4 + 2;
    for (int c = 1; c < NUM_CH; c++) begin
      open_chan(c, 5);
      for (int i = 0; i < pkts; i++) begin
        post1e(c, data_base(c) + 64'(i) * 64'h2000 + 64'(3 * i), 64'(4 * BURST_BYTES), 1'b1, 1'b1,
               1'b0, e);
      end
      env.sw.ring(c);
    end
    // wait until the MM2S channels issue no further read burst
    n_ar = -1;
    while (n_ar != mm2s_reads() && env.now() - t_low < 20000) begin
      n_ar = mm2s_reads();
      env.wait_cycles(500);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d read bursts of the MM2S channels issued with ",
                         "TREADY low (egress pool %0d slots)"
                       },
                       name,
                       n_ar,
                       LBUF_EG_SLOTS
                       ));
    void'(ut_dv_report::check(
        n_ar >= LBUF_EG_SLOTS - HEAD_RESERVE,
        $sformatf(
            {
              "%s: the MM2S channels hold %0d bursts, fewer than the ",
              "egress pool's %0d slots less the head reserve"
            },
            name,
            n_ar,
            LBUF_EG_SLOTS)
    ));
    n_ar_held = n_ar;
    void'(egress_pool_full(env.now() - 1, "before the copies"));
    beats0 = env.sink.beats;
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
    ds.push_back(d);
    measure(0, ds, $sformatf(
            "of %0d bytes, lane %0d to lane %0d, egress stalled",
            big + 29,
            5 % DATA_BYTES,
            43 % DATA_BYTES
            ), main_cfg, rd_pm, wr_pm, done);
    if (done) begin
      void'(egress_pool_full(cmon.first_ar[0], "first AR of the copy"));
      void'(egress_pool_full(cmon.last_b[0], "last B of the copy"));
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
              "of %0d bytes, lane %0d to lane %0d, egress stalled",
              big * 3 / 4 + 3,
              61 % DATA_BYTES,
              2 % DATA_BYTES
              ), main_cfg, rd_pm, wr_pm, done);
    end
    if (done) begin
      void'(egress_pool_full(cmon.first_ar[0], "first AR of the second copy"));
      void'(egress_pool_full(cmon.last_b[0], "last B of the second copy"));
    end
    void'(ut_dv_report::check(
        env.sink.beats <= beats0 + 1 && env.sink.get_mode() == UT_READY_LOW,
        $sformatf(
            "%s: %0d egress beats taken during the copies", name, env.sink.beats - beats0)
    ));
    ut_dv_report::info($sformatf("%s: TREADY low for %0d cycles", name, env.now() - t_low));
    env.sink.release_low();
    finish_and_check(100000);
    check_copies();
  endtask
endclass
