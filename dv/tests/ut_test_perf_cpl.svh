// perf_cpl: with batching off, the sink's acceptance of the last egress beat of a
// descriptor to the AWVALID of its completion record, for ten single descriptors and the
// descriptors of two gather chains: at most 3 cycles each (target of the requirements,
// chiplet-io; logged in link-bringup).
class ut_test_perf_cpl extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_cpl");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    longint unsigned addrs    [$];
    longint unsigned lens     [$];
    int              worst;
    bit              main_cfg;
    bit              ok;
    main_cfg = (CFG_NAME == "chiplet-io");
    open_chan(0);
    for (int i = 0; i < 10; i++) begin
      post1(0, data_base(0) + 64'(i) * 64'h1000 + 64'(3 * i), 64'(DATA_BYTES + 5 * i));
      env.sw.ring(0);
      env.sw.wait_records(0, i + 1, 20000, ok);
    end
    for (int p = 0; p < 2; p++) begin
      addrs.delete();
      lens.delete();
      for (int i = 0; i < PREFETCH; i++) begin
        addrs.push_back(data_base(0) + 64'h10_0000 + 64'(p * 16 + i) * 64'h1000);
        lens.push_back(64'(3 * DATA_BYTES + 1));
      end
      post_chain(0, addrs, lens);
      env.sw.ring(0);
      env.sw.wait_records(0, 10 + (p + 1) * PREFETCH, 20000, ok);
    end
    finish_and_check(20000);
    worst = 0;
    foreach (env.cpl_sb.rec_latency[0][i]) begin
      if (env.cpl_sb.rec_latency[0][i] > worst) worst = env.cpl_sb.rec_latency[0][i];
      if (main_cfg) begin
        void'(ut_dv_report::check(
            env.cpl_sb.rec_latency[0][i] <= 3,
            $sformatf(
                "perf_cpl: record %0d AWVALID %0d cycles after its last egress beat (target 3)",
                i,
                env.cpl_sb.rec_latency[0][i])
        ));
      end
    end
    void'(ut_dv_report::check(
        env.cpl_sb.rec_latency[0].size() == 10 + 2 * PREFETCH,
        $sformatf(
            "perf_cpl: %0d latencies measured", env.cpl_sb.rec_latency[0].size())
    ));
    ut_dv_report::info($sformatf("perf: last egress beat to record AWVALID, worst %0d cycles", worst
                       ));
  endtask
endclass
