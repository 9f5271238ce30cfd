// req_abort_lat_cp (requirement test case with copy traffic): one channel aborts while its
// bursts share the read return with the latency class and with copy bursts. Read latency
// 40 with jitter 20, beat interleaving and out-of-order return across IDs. chiplet-io:
// channel 0 bulk MM2S, channel 1 bulk MM2MM, channel 2 bulk MM2MM and channel 3 S2MM kept
// busy throughout, channel 14 a latency-class MM2MM channel with short copies, channel 15 a
// latency-class MM2S channel with short packets. link-bringup: channel 0 bulk MM2S,
// channel 1 a latency-class MM2MM channel.
// Before each abort the test waits, at most AbortWait cycles and only while the aborted
// packet or copy is still in its middle (8 to 40 of its 48 bursts), until the read bursts
// the round needs are in flight at once; the latency-class channels (and copy channel 2,
// 6 descriptors deep) are kept posted meanwhile. The condition is checked in the cycle
// the abort's register write is issued (the counts when that write has ended, some 36
// cycles later, are logged); a wait that ends without it fails the test.
// Round 1: channel 0 is aborted in the middle of its first packet (48 bursts) while its
// reads, copy reads and latency-class reads are all in flight: its open packet is closed
// by one null beat, no byte of it follows, it stops with nothing outstanding, its ring
// counts return to 0, and its next packet after the restart is complete. Round 2:
// channel 1 (a copy channel) is aborted in the middle of a 48-burst copy once its writes
// have begun, while its own reads and reads of other channels (channel 0, kept posted with
// one-burst packets from then on, and on chiplet-io the latency class and copy channel 2)
// are in flight: it stops with no read or write burst outstanding, no record of the
// aborted copy is written, every byte it wrote is the source's (memory scoreboard), its
// ring counts return to 0, and a copy after the restart completes. The other channels'
// packets, copies, buffers and records all arrive intact and in order (model and bench).
class ut_test_req_abort_lat_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_abort_lat_cp");
    watchdog_cycles = 400000;
  endfunction

  // Longest wait for the starting condition of an abort (cycles).
  localparam int AbortWait = 4000;
  // Latency-class descriptors kept outstanding per channel while the test waits.
  localparam int LatDepth = 8;

  int lc;  // latency-class MM2S channel, or -1
  int lcc;  // latency-class MM2MM channel
  int ac;  // copy channel aborted in round 2
  int lc_pkts;  // packets posted on lc
  bit lcc_keep;  // keep lcc posted while waiting (not while it is the channel aborted)

  // Read bursts in flight at cycle t of the channels in mask (data port).
  local function int inflight_at(longint unsigned t, bit [NUM_CH-1:0] mask);
    return reads_in_flight(t, mask);
  endfunction

  local task post_lat_work(int npkts, int ncopies);
    ut_exp_desc e;
    if (lc >= 0) begin
      for (int i = 0; i < npkts; i++) begin
        post1(lc, rand_addr(brng, lc), brng.range(1, 64'(BURST_BYTES)));
        lc_pkts++;
      end
      env.sw.ring(lc);
    end
    for (int i = 0; i < ncopies; i++) begin
      post_copy1(lcc, brng.range(1, 64'(BURST_BYTES)), int'(brng.range(0, DATA_BYTES - 1)),
                 int'(brng.range(0, DATA_BYTES - 1)), 1'b1, e);
    end
    env.sw.ring(lcc);
  endtask

  // Top the background and the latency-class channels up (LatDepth descriptors outstanding
  // on each latency-class channel), then wait 4 cycles.
  local task wait_lat_topup();
    int n_lc;
    int n_lcc;
    topup();
    n_lc  = 0;
    n_lcc = 0;
    if (lc >= 0) begin
      void'(env.sw.poll(lc));
      if (env.sw.outstanding(lc) < LatDepth) n_lc = LatDepth - env.sw.outstanding(lc);
    end
    if (lcc_keep) begin
      void'(env.sw.poll(lcc));
      if (env.sw.outstanding(lcc) < LatDepth) n_lcc = LatDepth - env.sw.outstanding(lcc);
    end
    if (n_lc > 0 || n_lcc > 0) post_lat_work(n_lc, n_lcc);
    env.wait_cycles(4);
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
    int                           n_ch0;
    int                           wr0;
    bit              [NUM_CH-1:0] m_ch0;
    bit              [NUM_CH-1:0] m_oth;
    bit                           hit;
    longint unsigned              t_wait;
    longint unsigned              t_ab;
    longint unsigned              t_dec;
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
    m_copy[lcc]   = 1'b1;
    m_lat[lcc]    = 1'b1;
    bg_copy_max   = 8 * BURST_BYTES;
    bg_copy_depth = 6;
    lcc_keep      = 1'b1;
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
    // Wait until channel 0's reads, copy reads and latency-class reads are in flight at
    // once, while the first packet is still open and short of its last 8 bursts.
    m_one    = '0;
    m_one[0] = 1'b1;
    t0       = env.now();
    hit      = 1'b0;
    while (env.now() - t0 < AbortWait && env.sink.pkt_open(
        0
    ) && env.eg_sb.bytes[0] < 64'(40 * BURST_BYTES)) begin
      n_own  = inflight_at(env.now(), m_one);
      n_copy = inflight_at(env.now(), m_copy);
      n_lat  = inflight_at(env.now(), m_lat);
      if (n_own > 0 && n_copy > 0 && n_lat > 0) begin
        hit = 1'b1;
        break;
      end
      wait_lat_topup();
    end
    t_wait      = env.now() - t0;
    t_dec       = env.now();
    was_open    = env.sink.pkt_open(0);
    sink_nulls0 = env.sink.null_closes[0];
    sb_nulls0   = env.eg_sb.null_closes[0];
    env.sw.abort(0);
    t_ab = env.now();
    ut_dv_report::info($sformatf(
                       {
                         "%s: round 1 abort written in cycles %0d to %0d after a wait of %0d ",
                         "cycles: read bursts in flight then: ch0 %0d to %0d, copy %0d to %0d, ",
                         "latency class %0d to %0d"
                       },
                       name,
                       t_dec,
                       t_ab,
                       t_wait,
                       n_own,
                       inflight_at(
                           t_ab, m_one
                       ),
                       n_copy,
                       inflight_at(
                           t_ab, m_copy
                       ),
                       n_lat,
                       inflight_at(
                           t_ab, m_lat
                       )
                       ));
    void'(ut_dv_report::check(
        hit && n_own > 0 && n_copy > 0 && n_lat > 0,
        $sformatf(
            {
              "%s: round 1: the abort did not hit shared read traffic within %0d cycles ",
              "(ch0 %0d, copy %0d, latency class %0d in flight)"
            },
            name,
            t_wait,
            n_own,
            n_copy,
            n_lat)
    ));
    void'(ut_dv_report::check(
        was_open,
        $sformatf(
            "%s: ch0 packet not open on egress at the abort (%0d bytes sent)",
            name,
            env.eg_sb.bytes[0])
    ));
    expect_stopped_topup(0);
    expect_no_open_packet(0);
    forget_copies(0);
    restart_after_abort(0);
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
    bg_mm2s.push_back(0);
    lcc_keep = (lcc != ac);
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
    // Wait until its own reads and reads of the other channels (channel 0, and on
    // chiplet-io the latency class and the other copy channels) are in flight at once,
    // while the copy is short of its last 8 bursts of writes.
    m_one     = '0;
    m_one[ac] = 1'b1;
    m_ch0     = '0;
    m_ch0[0]  = 1'b1;
    m_oth     = m_copy | m_lat;
    m_oth[ac] = 1'b0;
    m_oth[0]  = 1'b1;
    t0        = env.now();
    hit       = 1'b0;
    while (env.now() - t0 < AbortWait && cmon.wr_beats[ac] >= 8 * BURST_BEATS &&
           cmon.wr_beats[ac] < 40 * BURST_BEATS) begin
      n_own  = inflight_at(env.now(), m_one);
      n_ch0  = inflight_at(env.now(), m_ch0);
      n_copy = inflight_at(env.now(), m_oth & ~m_ch0);
      if (n_own > 0 && n_ch0 + n_copy > 0) begin
        hit = 1'b1;
        break;
      end
      wait_lat_topup();
    end
    t_wait = env.now() - t0;
    t_dec  = env.now();
    wr0    = cmon.wr_beats[ac];
    env.sw.abort(ac);
    t_ab = env.now();
    ut_dv_report::info($sformatf(
                       {
                         "%s: round 2 abort of ch%0d written in cycles %0d to %0d after a wait of ",
                         "%0d cycles: ",
                         "%0d write beats done, reads in flight then: its own %0d to %0d, ",
                         "ch0 %0d to %0d, other copy and latency-class channels %0d to %0d"
                       },
                       name,
                       ac,
                       t_dec,
                       t_ab,
                       t_wait,
                       wr0,
                       n_own,
                       inflight_at(
                           t_ab, m_one
                       ),
                       n_ch0,
                       inflight_at(
                           t_ab, m_ch0
                       ),
                       n_copy,
                       inflight_at(
                           t_ab, m_oth & ~m_ch0
                       )
                       ));
    void'(ut_dv_report::check(
        hit && wr0 >= 8 * BURST_BEATS && n_own > 0 && n_ch0 + n_copy > 0,
        $sformatf(
            {
              "%s: round 2: the abort did not hit a running copy beside other reads within ",
              "%0d cycles (%0d write beats; reads in flight: its own %0d, ch0 %0d, ",
              "other copy and latency-class channels %0d)"
            },
            name,
            t_wait,
            wr0,
            n_own,
            n_ch0,
            n_copy)
    ));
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
          env.eg_sb.pkts_ok[lc] == lc_pkts,
          $sformatf(
              "%s: the latency-class channel sent %0d of %0d packets",
              name,
              env.eg_sb.pkts_ok[lc],
              lc_pkts)
      ));
    end
  endtask
endclass
