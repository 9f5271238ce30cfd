// req_halt_gather (requirement test case): a halt arrives between the acceptance of a
// gather descriptor and its arrival at the packer. Read latency 300 cycles; a chain of
// PREFETCH descriptors of two bursts each is fetched, and RUN falls 0 to 40 cycles after
// the chain's last descriptor beat, while its data is still in flight. Accepted descriptors
// finish; the packet ends with TLAST on the last byte of the last accepted descriptor (the
// whole chain, or an earlier descriptor boundary with the closing beat); one record per
// accepted descriptor and none for the others; STOPPED rises and no burst is outstanding.
// The channel is then aborted and restarted, and the next packet is complete.
class ut_test_req_halt_gather extends ut_test_base;
  function new(ut_env env);
    super.new(env, "req_halt_gather");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    longint unsigned addrs  [$];
    longint unsigned lens   [$];
    longint unsigned t0;
    int              beats0;
    env.mcfg.rd_latency = 300;
    open_chan(0, 4);
    for (int k = 0; k < 3; k++) begin
      addrs.delete();
      lens.delete();
      for (int i = 0; i < PREFETCH; i++) begin
        addrs.push_back(data_base(0) + 64'(k * 16 + i) * 64'h1000 + 64'(5 * i));
        lens.push_back(64'(2 * BURST_BYTES - 3 * i));
      end
      env.mon.clear();
      beats0 = env.sink.beats;
      post_chain(0, addrs, lens);
      env.sw.ring(0);
      t0 = env.now();
      while (env.mon.desc_rlast_cycle[0].size() == 0 && env.now() - t0 < 5000) env.wait_cycles(1);
      env.wait_cycles(k * 20);
      env.sw.halt(0);
      void'(ut_dv_report::check(
          env.sink.beats == beats0,
          $sformatf(
              "req_halt_gather: round %0d: egress began before the halt was written", k)
      ));
      expect_stopped(0);
      void'(ut_dv_report::check(
          env.mport.outstanding() == 0, "req_halt_gather: STOPPED with read bursts outstanding"
      ));
      env.wait_cycles(50);
      env.end_check();
      abort_and_restart(0);
    end
    // the channel works again
    post1(0, data_base(0) + 64'h80_0000, 64'(3 * BURST_BYTES + 1));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
