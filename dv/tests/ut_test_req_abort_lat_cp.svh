// req_abort_lat_cp (requirement test case with copy traffic): one channel aborts while its
// bursts share the read return with the latency class and with copy bursts. Read latency
// 40 with jitter 20, beat interleaving and out-of-order return across IDs. chiplet-io:
// channel 0 bulk MM2S, channel 1 bulk MM2MM, channel 2 bulk MM2MM and channel 3 S2MM kept
// busy throughout, channel 14 a latency-class MM2MM channel with short copies, channel 15 a
// latency-class MM2S channel with short packets. link-bringup: channel 0 bulk MM2S,
// channel 1 a latency-class MM2MM channel.
// Round 1: channel 0 is aborted in the middle of its first packet (48 bursts) while its
// reads, copy reads and latency-class work are in flight (checked at the abort): its open
// packet is closed by one null beat, no byte of it follows, it stops with nothing
// outstanding, its ring counts return to 0, and its next packet after the restart is
// complete. Round 2: channel 1 (a copy channel) is aborted in the middle of a 48-burst copy
// once its writes have begun, while channel 0's, the latency class's and the other copy
// bursts share the read return: it stops with no read or write burst outstanding, no record
// of the aborted copy is written, every byte it wrote is the source's (memory scoreboard),
// its ring counts return to 0, and a copy after the restart completes. The other channels'
// packets, copies, buffers and records all arrive intact and in order (model and bench).
class ut_test_req_abort_lat_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_abort_lat_cp");
    watchdog_cycles = 400000;
  endfunction

  int lc;  // latency-class MM2S channel, or -1
  int lcc;  // latency-class MM2MM channel
  int ac;  // copy channel aborted in round 2

  // Read bursts in flight now of the channels in mask (data port).
  local function int inflight_of(bit [NUM_CH-1:0] mask);
    return reads_in_flight(env.now(), mask);
  endfunction

  local task post_lat_work(int npkts, int ncopies);
    ut_exp_desc e;
    if (lc >= 0) begin
      for (int i = 0; i < npkts; i++) begin
        post1(lc, rand_addr(brng, lc), brng.range(1, 64'(BURST_BYTES)));
      end
      env.sw.ring(lc);
    end
    for (int i = 0; i < ncopies; i++) begin
      post_copy1(lcc, brng.range(1, 64'(BURST_BYTES)), int'(brng.range(0, DATA_BYTES - 1)),
                 int'(brng.range(0, DATA_BYTES - 1)), 1'b1, e);
    end
    env.sw.ring(lcc);
  endtask

  virtual task body();
    ut_exp_desc                   e;
    longint unsigned              t0;
    bit                           was_open;
    int                           sink_nulls0;
    int                           sb_nulls0;
    int                           rec0;
    bit              [NUM_CH-1:0] m_copy;
    bit              [NUM_CH-1:0] m_lat;
    bit              [NUM_CH-1:0] m_one;
    int                           n_own;
    int                           n_copy;
    int                           n_lat;
    env.mcfg.rd_latency        = 40;
    env.mcfg.rd_latency_jitter = 20;
    env.mcfg.interleave_pct    = 50;
    env.mcfg.reorder           = 1'b1;
    env.mcfg.wr_latency        = 30;
    lc                         = (NUM_CH > 2) ? NUM_CH - 1 : -1;
    lcc                        = (NUM_CH > 2) ? NUM_CH - 2 : 1;
    ac                         = 1;
    m_copy                     = '0;
    m_lat                      = '0;
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.start(0);
    if (NUM_CH > 2) begin
      open_copy(1, 4);
      open_copy(2, 4);
      open_s2mm(3, 4);
      env.sw.setup_chan(lc, 5, 1'b1, 0, 1, 1'b1, LAT_SLOTS + 2);
      env.sw.start(lc);
      m_copy[1] = 1'b1;
      m_copy[2] = 1'b1;
      m_lat[lc] = 1'b1;
      bg_copy.push_back(2);
      bg_s2mm.push_back(3);
    end
    open_copy(lcc, 5, 1'b1, 0, 1, 1'b1, LAT_SLOTS + 2);
    m_copy[lcc] = 1'b1;
    m_lat[lcc]  = 1'b1;
    bg_copy_max = 8 * BURST_BYTES;
    topup();
    // ---------------------------------------------------------------- round 1: MM2S abort
    post1(0, data_base(0) + 64'h10_0000 + 64'd5, 64'(48 * BURST_BYTES));
    post1(0, data_base(0) + 64'h20_0000, 64'(8 * BURST_BYTES));
    env.sw.ring(0);
    post_lat_work(24, 12);
    t0 = env.now();
    while (env.eg_sb.bytes[0] < 64'(8 * BURST_BYTES) && env.now() - t0 < 40000) begin
      wait_topup(4, 4);
    end
    m_one    = '0;
    m_one[0] = 1'b1;
    n_own    = inflight_of(m_one);
    n_copy   = inflight_of(m_copy);
    n_lat    = inflight_of(m_lat);
    ut_dv_report::info($sformatf(
                       {
                         "%s: round 1 abort in cycle %0d: read bursts in flight: ",
                         "ch0 %0d, copy %0d, latency class %0d"
                       },
                       name,
                       env.now(),
                       n_own,
                       n_copy,
                       n_lat
                       ));
    void'(ut_dv_report::check(
        n_own > 0 && n_copy > 0 &&
        (n_lat > 0 || env.sw.cpl_cnt[lcc] < env.sw.posted[lcc] ||
         (lc >= 0 && env.sw.cpl_cnt[lc] < env.sw.posted[lc])),
        $sformatf(
            {
              "%s: round 1: the abort did not hit shared read traffic (ch0 ",
              "%0d, copy %0d, latency class %0d in flight)"
            },
            name,
            n_own,
            n_copy,
            n_lat)
    ));
    was_open    = env.sink.pkt_open(0);
    sink_nulls0 = env.sink.null_closes[0];
    sb_nulls0   = env.eg_sb.null_closes[0];
    void'(ut_dv_report::check(
        was_open,
        $sformatf(
            "%s: ch0 packet not open on egress at the abort (%0d bytes sent)",
            name,
            env.eg_sb.bytes[0])
    ));
    abort_restart_topup(0);
    void'(ut_dv_report::check(
        !was_open || (env.sink.null_closes[0] == sink_nulls0 + 1 &&
                      env.eg_sb.null_closes[0] == sb_nulls0 + 1),
        $sformatf(
            "%s: ch0 packet open at the abort, %0d null closes seen (expected 1)",
            name,
            env.sink.null_closes[0] - sink_nulls0)
    ));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0, $sformatf("%s: ch0 STOPPED with read bursts outstanding", name)
    ));
    post1(0, data_base(0) + 64'h30_0000 + 64'd9, 64'(3 * BURST_BYTES));
    env.sw.ring(0);
    wait_topup(2000);
    // ---------------------------------------------------------------- round 2: copy abort
    post1(0, data_base(0) + 64'h40_0000 + 64'd3, 64'(32 * BURST_BYTES));
    env.sw.ring(0);
    expect_records_topup(ac, env.sw.posted[ac], 40000);
    rec0 = env.sw.cpl_cnt[ac];
    cmon.clear_chan(ac);
    post_copy1(ac, 64'(48 * BURST_BYTES), 7 % DATA_BYTES, 50 % DATA_BYTES, 1'b1, e);
    post_copy1(ac, 64'(8 * BURST_BYTES), 1, 0, 1'b1, e);
    env.sw.ring(ac);
    if (NUM_CH > 2) post_lat_work(24, 8);
    else post_lat_work(0, 0);
    t0 = env.now();
    while (cmon.wr_beats[ac] < 8 * BURST_BEATS && env.now() - t0 < 40000) wait_topup(4, 4);
    m_one     = '0;
    m_one[ac] = 1'b1;
    n_own     = inflight_of(m_one);
    m_one     = m_copy | m_lat;
    m_one[ac] = 1'b0;
    m_one[0]  = 1'b1;
    n_copy    = inflight_of(m_one);
    ut_dv_report::info($sformatf(
                       {
                         "%s: round 2 abort of ch%0d in cycle %0d: %0d write beats done, ",
                         "its reads in flight %0d, other channels' %0d"
                       },
                       name,
                       ac,
                       env.now(),
                       cmon.wr_beats[ac],
                       n_own,
                       n_copy
                       ));
    void'(ut_dv_report::check(
        cmon.wr_beats[ac] >= 8 * BURST_BEATS && n_own > 0 && n_copy > 0,
        $sformatf(
            {
              "%s: round 2: the abort did not hit a running copy beside other ",
              "reads (%0d write beats, %0d and %0d reads in flight)"
            },
            name,
            cmon.wr_beats[ac],
            n_own,
            n_copy)
    ));
    env.sw.abort(ac);
    expect_stopped_topup(ac);
    void'(ut_dv_report::check(
        chan_bus_idle(
            ac
        ),
        $sformatf(
            "%s: ch%0d STOPPED with %0d reads and %0d writes outstanding",
            name,
            ac,
            env.mon.inflight[ac],
            env.mport.stats.wr_bursts_per_id[ac] - env.mem_sb.b_count[ac])
    ));
    void'(env.sw.poll(ac));
    void'(ut_dv_report::check(
        env.sw.cpl_cnt[ac] == rec0,
        $sformatf(
            "%s: ch%0d wrote %0d records of the aborted copies",
            name,
            ac,
            env.sw.cpl_cnt[ac] - rec0)
    ));
    expect_no_open_packet(ac);
    forget_copies(ac);
    restart_after_abort(ac);
    post_copy1(ac, 64'(3 * BURST_BYTES + 11), 13 % DATA_BYTES, 4 % DATA_BYTES, 1'b1, e);
    env.sw.ring(ac);
    finish_copies(200000);
    if (lc >= 0) begin
      void'(ut_dv_report::check(
          env.eg_sb.pkts_ok[lc] == 48,
          $sformatf(
              "%s: the latency-class channel sent %0d of 48 packets", name, env.eg_sb.pkts_ok[lc])
      ));
    end
  endtask
endclass
