// fill_drain: DRAIN of a fill channel in mid-fill (a fill of 32 bursts at an unaligned head
// and two more fills behind it, write latency 300), once four of its write bursts are on
// the bus. The bursts on the bus finish; STOPPED with nothing of the channel outstanding;
// no record of the channel; the bursts written are a prefix of the first fill's plan
// (memory scoreboard, in order) and fewer than its plan, nothing is written after STOPPED,
// and every byte outside what was written, the guard bands included, keeps its value. A
// fill on another channel posted after the drain completes. An abort ends the case (ring
// reset) and the next fill of the channel completes (the bench's walk of its destination).
class ut_test_fill_drain extends ut_test_fill_base;
  function new(ut_env env);
    super.new(env, "fill_drain");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc e;
    ut_exp_desc first;
    ut_exp_desc after;
    int         b;
    int         w0;
    int         ws;
    b                   = (NUM_CH > 1) ? 1 : 0;
    env.mcfg.wr_latency = 300;
    open_copy(0, 4);
    if (b != 0) open_copy(b, 4);
    w0 = wr_bursts(0);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(
                  0, 64'(33 * BURST_BYTES)
              ) + 64'd5,
              64'(32 * BURST_BYTES),
              1,
              1,
              0,
              0,
              1'b0,
              2'd2,
              64'h0000_0000_8000_0001
              ), first);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(0, 64'(2 * BURST_BYTES)), 64'(BURST_BYTES), 1, 1, 0, 0, 1'b0, 2'd0, 64'hA5),
              e);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(
                  0, 64'(2 * BURST_BYTES)
              ) + 64'd9,
              64'(3 * DATA_BYTES),
              1,
              1,
              0,
              0,
              1'b0,
              2'd1,
              64'h1122_3344_5566_7788
              ), e);
    env.sw.ring(0);
    wait_wr_bursts(0, w0 + 4, 40000);
    void'(ut_dv_report::check(
        env.mport.outstanding() > 0,
        $sformatf(
            "%s: no data-port burst outstanding at the drain", name)
    ));
    env.sw.drain(0);
    if (b != 0) begin
      post_fill(b, ut_desc::make_fill(
                alloc_dst(
                    b, 64'(3 * BURST_BYTES)
                ) + 64'd6,
                64'(2 * BURST_BYTES + 5),
                1,
                1,
                0,
                0,
                1'b0,
                2'd1,
                64'hFEDC_BA98_7654_3210
                ), after);
      env.sw.ring(b);
    end
    expect_stopped(0, 60000);
    ws = wr_bursts(0);
    void'(ut_dv_report::check(
        env.mem_sb.done_q[0].size() == 0 && env.mon.inflight[0] == 0,
        $sformatf(
            "%s: STOPPED with %0d writes and %0d reads of the channel outstanding",
            name,
            env.mem_sb.done_q[0].size(),
            env.mon.inflight[0])
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0, $sformatf("%s: a record of the drained channel", name)
    ));
    void'(ut_dv_report::check(
        ws - w0 >= 4 && ws - w0 < first.bursts.size(),
        $sformatf(
            "%s: %0d write bursts of the first fill's %0d, expected a cut",
            name,
            ws - w0,
            first.bursts.size())
    ));
    if (b != 0) expect_records(b, 1);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        wr_bursts(0) == ws, $sformatf("%s: a write burst of the channel after STOPPED", name)
    ));
    forget_fills(0);
    env.flush_chan(0);
    abort_and_restart(0);
    post_fill(0, ut_desc::make_fill(
              alloc_dst(
                  0, 64'(4 * BURST_BYTES)
              ) + 64'd3,
              64'(3 * BURST_BYTES),
              1,
              1,
              0,
              0,
              1'b0,
              2'd2,
              64'h00C0_FFEE
              ), e);
    env.sw.ring(0);
    finish_and_check(100000);
    check_fills();
  endtask
endclass
