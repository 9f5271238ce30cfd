// req_drain_early_err_cp (requirement test case with copy and S2MM traffic): a drain
// arrives while entries with an early error and no bus access (zero length, beyond the top)
// wait behind a held result, while copies (chiplet-io: channels 1 and 2; link-bringup:
// channel 1) and S2MM packets (chiplet-io: channel 3) run on the other channels, kept
// topped up. The cases of req_drain_early_err on channel 0: case 1, the sink holds TREADY
// low so the packet ahead of them is offered but not taken (the copies and S2MM writes do
// not use the sink and go on); case 2, the packet was sent but its record is held by a
// stalled descriptor-port AW (which holds the other channels' records too). After the
// drain: no record of channel 0's held entries, at most the beat already offered taken and
// the packet it opens closed by one null beat, no read burst for the error entries,
// channel 0 STOPPED with no read burst of it outstanding. Each case ends with an abort and
// a clean transfer. Channel 0's checks are its own (the others are busy); the descriptor
// port is not required idle at STOPPED (the other channels use it); everything is checked
// at the end (model, scoreboards, the bench's copy check).
class ut_test_req_drain_early_err_cp extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "req_drain_early_err_cp");
    watchdog_cycles = 300000;
  endfunction

  local task post_entries(longint unsigned a);
    longint unsigned top;
    top = (64'h1 << ADDR_W) - 1;
    post1(0, a, 64'(3 * DATA_BYTES));  // the transfer whose result is held
    post1(0, a, 0);  // zero length
    post1(0, top - 64'd3, 64'd8);  // beyond the top
    post1(0, a + 64'h2000, 64'(4 * BURST_BYTES));  // waits for its read data
  endtask

  virtual task body();
    int              bursts0;
    int              beats0;
    int              nulls0;
    longint unsigned t0;
    env.mcfg.rd_latency = 40;
    open_chan(0, 4);
    start_background();
    // case 1: sink stalled, result held by the egress
    env.sink.hold_low();
    env.mcfg.rd_latency = 400;
    bursts0             = env.mport.stats.rd_bursts_per_id[0];
    post_entries(data_base(0) + 64'h1000);
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.wait_cycles == 0 && env.now() - t0 < 20000) env.wait_cycles(1);
    void'(ut_dv_report::check(env.sink.wait_cycles > 0, "req_drain_early_err_cp: no beat offered"));
    env.sw.drain(0);
    wait_topup(200);
    beats0 = env.sink.beats - env.sink.null_beats;
    nulls0 = env.sink.null_closes[0];
    env.sink.release_low();
    expect_stopped_topup(0);
    void'(ut_dv_report::check(
        env.sink.beats - env.sink.null_beats <= beats0 + 1,
        $sformatf(
            "req_drain_early_err_cp: %0d data beats after the drain, at most the one offered",
            env.sink.beats - env.sink.null_beats - beats0)
    ));
    // the offered beat opens the 3-beat packet when it is taken: the drain closes it
    void'(ut_dv_report::check(
        env.sink.null_closes[0] == nulls0 + 1,
        $sformatf(
            "req_drain_early_err_cp: %0d null closes of the packet opened by the offered beat",
            env.sink.null_closes[0] - nulls0)
    ));
    expect_no_open_packet(0);
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 0,
        $sformatf(
            "req_drain_early_err_cp: %0d records written after the drain", env.cpl_sb.records[0])
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rd_bursts_per_id[0] - bursts0 <= 1 + 4,
        "req_drain_early_err_cp: bursts issued for the error entries"
    ));
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0,
        "req_drain_early_err_cp: STOPPED with read bursts of ch0 outstanding"
    ));
    chan_end_check(0);
    abort_restart_topup(0);
    // case 2: packet sent, its record held by the descriptor port
    env.mcfg.rd_latency   = 40;
    env.dcfg.aw_stall_pct = 100;
    post_entries(data_base(0) + 64'h4000);
    env.sw.ring(0);
    t0 = env.now();
    while (env.eg_sb.pkts_ok[0] == 0 && env.now() - t0 < 20000) env.wait_cycles(1);
    env.wait_cycles(20);
    env.sw.drain(0);
    wait_topup(100);
    env.dcfg.aw_stall_pct = 0;
    expect_stopped_topup(0);
    void'(ut_dv_report::check(
        env.mon.inflight[0] == 0,
        "req_drain_early_err_cp: STOPPED with read bursts of ch0 outstanding"
    ));
    wait_topup(50);
    chan_end_check(0);
    abort_restart_topup(0);
    // the channel works again
    post1(0, data_base(0) + 64'h9000 + 64'd9, 64'(2 * BURST_BYTES));
    env.sw.ring(0);
    finish_copies(200000);
  endtask
endclass
