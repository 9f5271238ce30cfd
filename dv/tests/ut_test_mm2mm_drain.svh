// mm2mm_drain: DRAIN of a copy channel in mid-copy (a copy of 32 bursts and two more
// behind it, write latency 300), once four destination bursts are on the bus. The bursts
// on the bus finish; STOPPED with nothing of the channel outstanding; no record of the
// channel; the bursts written are a prefix of the first copy's plan (memory scoreboard, in
// order), fewer than its plan (the drain hit mid-copy), nothing written after STOPPED, and
// every byte outside what was written, the guard bands included, keeps its value. A copy
// on another channel started after the drain completes. An abort ends the case (ring
// reset) and the next copy of the channel completes.
class ut_test_mm2mm_drain extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_drain");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_exp_desc e;
    ut_exp_desc first;
    int         b;
    int         w0;
    int         ws;
    b                   = (NUM_CH > 1) ? 1 : 0;
    env.mcfg.wr_latency = 300;
    open_copy(0, 4);
    if (b != 0) open_copy(b, 4);
    w0 = wr_bursts(0);
    post_copy1(0, cp_src(0) + 64'h1000 + 64'd7, cp_dst(0) + 64'h1000 + 64'd1, 64'(32 * BURST_BYTES),
               first);
    post_copy1(0, cp_src(0) + 64'h4_0000, cp_dst(0) + 64'h4_0000, 64'(BURST_BYTES), e);
    post_copy1(0, cp_src(0) + 64'h5_0000, cp_dst(0) + 64'h5_0000 + 64'd9, 64'(3 * DATA_BYTES), e);
    env.sw.ring(0);
    wait_wr_bursts(0, w0 + 4, 40000);
    void'(ut_dv_report::check(
        env.mport.outstanding() > 0, "mm2mm_drain: no data-port burst outstanding at the drain"
    ));
    env.sw.drain(0);
    if (b != 0) begin
      post_copy1(b, cp_src(b) + 64'h2_0000 + 64'd2, cp_dst(b) + 64'h2_0000 + 64'd6,
                 64'(2 * BURST_BYTES + 5), e);
      env.sw.ring(b);
    end
    expect_stopped(0, 60000);
    ws = wr_bursts(0);
    void'(ut_dv_report::check(
        env.mem_sb.done_q[0].size() == 0 && env.mon.inflight[0] == 0,
        $sformatf(
            "mm2mm_drain: STOPPED with %0d writes and %0d reads of the channel outstanding",
            env.mem_sb.done_q[0].size(),
            env.mon.inflight[0])
    ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0, "mm2mm_drain: a record of the drained channel"
    ));
    void'(ut_dv_report::check(
        ws - w0 >= 4 && ws - w0 < first.bursts.size(),
        $sformatf(
            "mm2mm_drain: %0d write bursts of the first copy's %0d, expected a cut",
            ws - w0,
            first.bursts.size())
    ));
    if (b != 0) expect_records(b, 1);
    env.wait_cycles(500);
    void'(ut_dv_report::check(
        wr_bursts(0) == ws, "mm2mm_drain: a write burst of the channel after STOPPED"
    ));
    env.flush_chan(0);
    abort_and_restart(0);
    post_copy1(0, cp_src(0) + 64'h40_0000 + 64'd5, cp_dst(0) + 64'h40_0000 + 64'd3,
               64'(3 * BURST_BYTES), e);
    env.sw.ring(0);
    finish_and_check(100000);
    void'(check_copied(e.d, "copy after the abort"));
  endtask
endclass
