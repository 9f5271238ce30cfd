// perf_s2mm: S2MM of 64 KiB (8 KiB in link-bringup) at a 100-cycle write response latency,
// the receive buffer posted and accepted ahead, a source that never gaps and a memory that
// never stalls AW or W: from the first to the last ingress beat (both counted) at most
// beats + 2 cycles, into an aligned and into an unaligned destination (target of the
// requirements, chiplet-io). Then the last B of a descriptor to the AWVALID of its record
// with batching off, over those two and ten small buffers: at most 3 cycles each (target,
// chiplet-io). Four back-to-back packets into four 16 KiB buffers are measured and logged
// only. In link-bringup every figure is logged only.
class ut_test_perf_s2mm extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_s2mm");
    watchdog_cycles = 400000;
  endfunction

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    ut_axis_pkt      p;
    ut_axis_pkt      q;
    longint unsigned nbytes;
    longint unsigned beats;
    longint unsigned span;
    longint unsigned offs     [2];
    bit              main_cfg;
    int              worst;
    int              nrec;
    rng                 = new(env.seed, 2020);
    main_cfg            = (CFG_NAME == "chiplet-io");
    nbytes              = main_cfg ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    offs                = '{64'd0, 64'd5};
    env.mcfg.wr_latency = 100;
    open_s2mm(0, 5);
    nrec = 0;
    foreach (offs[i]) begin
      post_rx(0, dst_base(0) + 64'(i) * 64'h10_0000 + offs[i], nbytes, e);
      env.sw.ring(0);
      env.wait_cycles(300);
      p = send_bytes(0, int'(nbytes), rng);
      expect_records(0, ++nrec, 100000);
      span = p.last_cycle - p.first_cycle + 1;
      ut_dv_report::info($sformatf(
                         {
                           "perf: S2MM of %0d bytes to offset %0d at write latency 100: ",
                           "%0d beats in %0d cycles"
                         },
                         nbytes,
                         offs[i],
                         beats,
                         span
                         ));
      void'(ut_dv_report::check(
          p.beats == int'(beats), $sformatf("perf_s2mm: %0d ingress beats", p.beats)
      ));
      if (main_cfg) begin
        void'(ut_dv_report::check(
            span <= beats + 2,
            $sformatf(
                "perf_s2mm: %0d cycles from the first to the last ingress beat for %0d beats %s",
                span,
                beats,
                "(target beats + 2)")
        ));
      end
    end
    // four packets into four buffers posted ahead (logged)
    for (int i = 0; i < 4; i++)
      post_rx(0, dst_base(0) + 64'h40_0000 + 64'(i) * 64'h1_0000, nbytes / 4, e);
    env.sw.ring(0);
    env.wait_cycles(300);
    p = send_bytes(0, int'(nbytes / 4), rng);
    for (int i = 1; i < 4; i++) q = send_bytes(0, int'(nbytes / 4), rng);
    nrec += 4;
    expect_records(0, nrec, 100000);
    ut_dv_report::info($sformatf(
                       "perf: four packets of %0d bytes into four buffers: %0d beats in %0d cycles",
                       nbytes / 4,
                       beats,
                       q.last_cycle - p.first_cycle + 1
                       ));
    // small buffers for the record latency
    for (int i = 0; i < 10; i++) begin
      post_rx(0, dst_base(0) + 64'h80_0000 + 64'(i) * 64'h1000 + 64'(3 * i),
              64'(DATA_BYTES + 5 * i), e);
      env.sw.ring(0);
      void'(send_bytes(0, DATA_BYTES + 5 * i, rng));
      expect_records(0, ++nrec, 20000);
    end
    finish_and_check(50000);
    worst = 0;
    foreach (env.cpl_sb.wr_latency[0][i]) begin
      if (env.cpl_sb.wr_latency[0][i] > worst) worst = env.cpl_sb.wr_latency[0][i];
      if (main_cfg) begin
        void'(ut_dv_report::check(
            env.cpl_sb.wr_latency[0][i] <= 3,
            $sformatf(
                "perf_s2mm: record %0d AWVALID %0d cycles after its last B (target 3)",
                i,
                env.cpl_sb.wr_latency[0][i])
        ));
      end
    end
    void'(ut_dv_report::check(
        env.cpl_sb.wr_latency[0].size() == nrec,
        $sformatf(
            "perf_s2mm: %0d latencies measured of %0d records",
            env.cpl_sb.wr_latency[0].size(),
            nrec)
    ));
    ut_dv_report::info($sformatf("perf: last B to record AWVALID, worst %0d cycles", worst));
  endtask
endclass
