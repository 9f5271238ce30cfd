// drain_fetch_race: DRAIN while descriptor fetches of the channel are in flight, swept over
// the arrival of their beats, so that in some rounds a fetch of the draining channel
// completes in a cycle of the drain (Descriptor fetcher, "Drain, halt, abort": every
// descriptor still in flight is discarded as it arrives, and the drain ends only when
// nothing of the channel is in flight). Channel 0 has four one-burst descriptors, the
// descriptor port answers after 40 cycles, and round k writes DRAIN k cycles after the
// doorbell (k = 0 to 95, which spans the fetches' beats). Each round: STOPPED, no descriptor
// read or data read outstanding, no packet left open, the expectations of the drained
// channel met (the model's drain rules); then an abort (ring reset) and a start, and the
// next round's descriptors are fetched and sent from the new ring. The bench counts the
// rounds in which the last beat of a descriptor read of channel 0 was taken in the cycle
// before a cycle with the channel's drain command high (the fetch's completion cycle) and
// requires at least one. After the sweep the channel is drained once more with nothing in
// flight and started again without an abort: descriptors posted then are fetched and
// complete with the model's data and records. The drain command is read by name: the
// gate-level build (define UT_GATE_NETLIST) has no such net, and there the test fails.
class ut_test_drain_fetch_race extends ut_test_base;
  localparam int Rounds = 96;
  localparam int Descs = 4;

  int races;  // descriptor fetches of ch0 completed in a cycle of its drain
  bit stop_watch;

  function new(ut_env env);
    super.new(env, "drain_fetch_race");
    watchdog_cycles = 2000000;
  endfunction

  // Samples in the middle of each cycle: a last R beat of ARID 0 taken in cycle t, and the
  // drain command of channel 0 in cycle t + 1.
  local task watch();
    bit last_q;
    last_q = 1'b0;
    while (!stop_watch) begin
      @(negedge env.sys.clk);
`ifndef UT_GATE_NETLIST
      if (last_q && $root.tb_top.u_dut.ctl_all_cmd[0].drain) races++;
`endif
      last_q = (env.d_vif.rvalid === 1'b1) && (env.d_vif.rready === 1'b1) &&
               (env.d_vif.rlast === 1'b1) && (int'(env.d_vif.rid) == 0);
    end
  endtask

  virtual task body();
    int r0;
    int hit_rounds;
    env.dcfg.rd_latency = 40;
    races               = 0;
    hit_rounds          = 0;
    stop_watch          = 1'b0;
`ifdef UT_GATE_NETLIST
    // The gate-level build has no net of the drain command: the race count cannot be taken.
    void'(ut_dv_report::check(
        1'b0, $sformatf("%s: the drain command has no net in the netlist; not runnable", name)
    ));
`endif
    fork
      watch();
    join_none
    open_chan(0, 4);
    for (int k = 0; k < Rounds; k++) begin
      for (int i = 0; i < Descs; i++) begin
        post1(0, data_base(0) + 64'(k) * 64'h1_0000 + 64'(i) * 64'h1000 + 64'(i), 64'(BURST_BYTES));
      end
      r0 = races;
      env.sw.ring(0);
      env.wait_cycles(k);
      env.sw.drain(0);
      expect_stopped(0);
      if (races != r0) hit_rounds++;
      void'(ut_dv_report::check(
          env.dport.outstanding() == 0 && env.mport.outstanding() == 0,
          $sformatf(
              "%s: round %0d: STOPPED with %0d descriptor and %0d data bursts outstanding",
              name,
              k,
              env.dport.outstanding(),
              env.mport.outstanding())
      ));
      expect_no_open_packet(0);
      env.wait_cycles(20);
      env.end_check();
      abort_and_restart(0);
    end
    ut_dv_report::info(
        $sformatf(
        "%s: %0d rounds with a descriptor fetch completing in a drain cycle", name, hit_rounds));
    void'(ut_dv_report::check(
        hit_rounds >= 1, $sformatf("%s: no round had a fetch complete during the drain", name)
    ));
    // a drain with nothing in flight, then a start without a ring reset
    env.sw.drain(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.start(0);
    for (int i = 0; i < Descs + 2; i++) begin
      post1(0, data_base(0) + 64'h80_0000 + 64'(i) * 64'h1000 + 64'(3 * i),
            64'(BURST_BYTES + 5 * i));
    end
    env.sw.ring(0);
    finish_and_check(40000);
    stop_watch = 1'b1;
  endtask
endclass
