// cov_pool_lend: the copy landing-slot pool lent to egress while no channel is MM2MM, its
// return when a channel becomes MM2MM, and lent slots freed by a drain. Round 1: channel 0
// (MM2S) posts one packet longer than the landing buffer with TREADY low after its first
// beat; while no channel is MM2MM egress bursts may hold the egress pool and borrow at most
// LBUF_CP_SLOTS - (HEAD_RESERVE + 1) copy-pool slots (specification: landing buffer,
// lending), so its read bursts must reach that sum (checked from the data port; the sink
// takes no beat meanwhile; the packer may free a few slots into its pipeline, so the count
// is a lower bound). Then channel 1 becomes MM2MM and posts
// copies (lending stops; the copies wait for the borrowed slots); TREADY rises, the packet,
// the copies and their records complete (scoreboards, model) and every copied byte is at
// its destination. Round 2: channel 1 aborted and set up as MM2S again (lending resumes),
// channel 0 posts another long packet with TREADY low after its first beat, reaches the
// same read count and is drained: no further data beat but the offered one, one null
// close, no record, STOPPED with nothing outstanding; after an abort a short transfer of
// channel 0 completes. Needs two channels (both configurations have them).
class ut_test_cov_pool_lend extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "cov_pool_lend");
    watchdog_cycles = 600000;
  endfunction

  // Wait until channel c has had n data-port read bursts; 0 on timeout.
  local task wait_reads(input int c, input int n, input int timeout, output bit ok);
    longint unsigned t0;
    t0 = env.now();
    while (rd_bursts(c) < n && env.now() - t0 < longint'(timeout)) env.wait_cycles(1);
    ok = (rd_bursts(c) >= n);
  endtask

  // One MM2S packet of channel 0 longer than the landing buffer, TREADY low after its
  // first beat; returns when its read bursts reach the egress pool and the lending bound.
  local task fill_lent(int r);
    int              bulk;
    int              beats0;
    int              reads0;
    bit              ok;
    longint unsigned len;
    bulk   = LBUF_EG_SLOTS + (LBUF_CP_SLOTS - (HEAD_RESERVE + 1));
    len    = 64'(bulk + 8) * 64'(BURST_BYTES);
    reads0 = rd_bursts(0);
    beats0 = env.sink.beats;
    env.sink.stall_before_beat(1, 1000000);
    post1(0, data_base(0) + 64'(r) * 64'h20_0000, len);
    env.sw.ring(0);
    wait_reads(0, reads0 + bulk, 40000, ok);
    env.wait_cycles(200);
    ut_dv_report::info($sformatf(
                       "%s: round %0d: %0d read bursts of ch0 with TREADY low (%0d bulk slots)",
                       name,
                       r,
                       rd_bursts(
                           0
                       ) - reads0,
                       bulk
                       ));
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            "%s: round %0d: %0d read bursts of ch0 with TREADY low, expected %0d (pool lent)",
            name,
            r,
            rd_bursts(
                0
            ) - reads0,
            bulk)
    ));
    void'(ut_dv_report::check(
        env.sink.beats <= beats0 + 1,
        $sformatf(
            "%s: round %0d: %0d beats taken with TREADY low", name, r, env.sink.beats - beats0)
    ));
  endtask

  virtual task body();
    ut_exp_desc      e;
    ut_desc          ds          [$];
    longint unsigned len;
    int              beats0;
    int              nulls0;
    int              copy_reads0;
    env.mcfg.rd_latency = 8;
    // round 1: lending, then a copy channel
    open_chan(0, 4);
    env.sw.setup_chan(1, 4, 1'b1, 0, 1, 1'b0, -1, -1, DIR_MM2S);
    fill_lent(1);
    open_copy(1, 4);
    for (int i = 0; i < 4; i++) begin
      len = 64'(2 * BURST_BYTES + 3 * i + 1);
      post_copy1(1, cp_src(1) + 64'(i) * 64'h1_0000 + 64'(i), cp_dst(1
                 ) + 64'(i) * 64'h1_0000 + 64'd5, len, e);
      void'(expect_copy(e, len, ERR_OK, $sformatf("copy %0d", i)));
      ds.push_back(e.d);
    end
    env.sw.ring(1);
    env.wait_cycles(2000);
    copy_reads0 = rd_bursts(1);
    ut_dv_report::info(
        $sformatf(
        "%s: %0d copy read bursts while the egress sink held the lent slots", name, copy_reads0));
    env.sink.set_always();
    finish_and_check(200000);
    foreach (ds[i]) void'(check_copied(ds[i], $sformatf("copy %0d", i)));
    // round 2: lending again, then a drain of the egress channel holding the lent slots
    env.sw.abort(1);
    expect_stopped(1);
    env.flush_chan(1);
    env.sw.setup_chan(1, 4, 1'b1, 0, 1, 1'b0, -1, -1, DIR_MM2S);
    env.sw.start(1);
    fill_lent(2);
    void'(ut_dv_report::check(
        env.sink.pkt_open(0), $sformatf("%s: the packet of ch0 is not open at the drain", name)
    ));
    env.sw.drain(0);
    env.wait_cycles(300);
    beats0 = env.sink.beats - env.sink.null_beats;
    nulls0 = env.sink.null_closes[0];
    env.sink.set_always();
    expect_stopped(0);
    void'(ut_dv_report::check(
        env.sink.beats - env.sink.null_beats <= beats0 + 1,
        $sformatf(
            "%s: %0d data beats after the drain",
            name,
            env.sink.beats - env.sink.null_beats - beats0)
    ));
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1,
        $sformatf(
            "%s: %0d null closes of the open packet, expected 1",
            name,
            env.sink.null_closes[0] - nulls0)
    ));
    expect_no_open_packet(0);
    void'(ut_dv_report::check(
        env.mport.outstanding() == 0, $sformatf("%s: STOPPED with read bursts outstanding", name)
    ));
    env.end_check();
    abort_and_restart(0);
    post1(0, data_base(0) + 64'h70_0000 + 64'd1, 64'(2 * BURST_BYTES));
    env.sw.ring(0);
    finish_and_check(30000);
  endtask
endclass
