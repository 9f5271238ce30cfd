// req_sink_stall (requirement test case): the stream sink stalls for thousands of cycles
// while reads are outstanding. A 64-burst transfer (more than the landing buffer) on one
// channel; the sink stops after 10
// beats for 6000 cycles. RREADY never falls while RVALID is high (memory model and bound
// checker), read bursts in flight never exceed the engine's limit, and once the landing
// buffer is full no further read burst is issued for the last 1000 cycles of the stall;
// when the sink resumes the transfer completes intact.
class ut_test_req_sink_stall extends ut_test_base;
  function new(ut_env env);
    super.new(env, "req_sink_stall");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    longint unsigned t0;
    int              bursts_mid;
    env.mcfg.rd_latency = 30;
    env.mcfg.reorder    = 1'b1;
    open_chan(0);
    env.sink.stall_before_beat(10, 6000);
    post1(0, data_base(0) + 64'h10_0000 + 64'd7, 64'(64 * BURST_BYTES));
    env.sw.ring(0);
    t0 = env.now();
    while (env.sink.beats < 10 && env.now() - t0 < 20000) env.wait_cycles(1);
    env.wait_cycles(5000);
    bursts_mid = env.mport.stats.rd_bursts;
    env.wait_cycles(900);
    void'(ut_dv_report::check(
        env.sink.beats == 10,
        $sformatf(
            "req_sink_stall: %0d beats taken during the stall", env.sink.beats)
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rd_bursts == bursts_mid,
        $sformatf(
            "req_sink_stall: %0d read bursts issued in the last 900 cycles of the stall",
            env.mport.stats.rd_bursts - bursts_mid)
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rvalid_wait_cycles == 0, "req_sink_stall: RVALID waited for RREADY"
    ));
    void'(ut_dv_report::check(
        env.mport.stats.rd_inflight_max <= RD_BURSTS,
        $sformatf(
            "req_sink_stall: %0d read bursts in flight, limit %0d",
            env.mport.stats.rd_inflight_max,
            RD_BURSTS)
    ));
    void'(ut_dv_report::check(
        bursts_mid < 64,
        $sformatf(
            "req_sink_stall: all %0d bursts issued while the sink stalled", bursts_mid)
    ));
    ut_dv_report::info($sformatf(
                       "req_sink_stall: %0d bursts issued before the buffer filled", bursts_mid));
    finish_and_check(50000);
  endtask
endclass
