// rate_lat_class: the latency class beside the regulators (Channel scheduler, "Rate
// regulators": the latency class still wins at the next burst boundary; a regulated
// latency-class channel also pays and is held like any other). Channel 0 is in the latency
// class and regulated (2 bytes per cycle in chiplet-io, 0.5 in link-bringup; depth 2 x
// BURST_BYTES). The other channels saturate the read side with one-burst packets at read
// latency 100: in chiplet-io channels 1 to 3 regulated (8, 4, 2 bytes per cycle) and 4 to
// 15 unregulated; in link-bringup channel 1 unregulated. (a) Ten single-byte descriptors on
// channel 0, each posted once its bucket is full again: from the last R beat of its fetch
// to its first data AR at most 8 cycles (the requirements' latency-class figure; enforced in
// chiplet-io, logged in link-bringup). (b) Thirty one-burst packets on channel 0 at once: its
// read bursts within depth + refills (both configurations), its rate within 1 % (chiplet-io,
// logged in link-bringup), CNT_RATE_BYTES equal to the bench's count, CNT_RATE_HELD above 0
// (a regulated latency-class channel is held).
class ut_test_rate_lat_class extends ut_test_rate_base;
  function new(ut_env env);
    super.new(env, "rate_lat_class");
    watchdog_cycles = 900000;
  endfunction

  virtual task body();
    ut_exp_desc             e;
    real                    r0;
    logic            [31:0] rv0;
    real                    rb    [$];
    ut_rate_bucket          bk;
    longint unsigned        t_r;
    longint                 ar;
    int                     lat;
    int                     worst;
    int                     depth;
    bit                     ok;
    longint unsigned        bytes;
    longint unsigned        held;
    rate_attach();
    env.mcfg.rd_latency = 100;
    r0                  = main_cfg ? 2.0 : 0.5;
    rv0                 = ut_sw_driver::rate_val(r0);
    depth               = 2 * BURST_BYTES;
    rb                  = main_cfg ? '{8.0, 4.0, 2.0} : '{};
    env.sw.setup_chan(0, 6, 1'b1, 0, 1, 1'b1);
    env.sw.rate_setup(0, rv0, depth, 1'b1);
    for (int c = 1; c < NUM_CH; c++) begin
      env.sw.setup_chan(c, 7);
      if (c - 1 < rb.size()) env.sw.rate_setup(c, ut_sw_driver::rate_val(rb[c-1]), 4096, 1'b1);
    end
    for (int c = 0; c < NUM_CH; c++) env.sw.start(c);
    env.mon.clear();
    for (int c = 1; c < NUM_CH; c++) begin
      for (int i = 0; i < 100; i++) begin
        post1e(c, data_base(c) + 64'(i) * 64'(BURST_BYTES), 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
      end
      env.sw.ring(c);
    end
    env.wait_cycles(600);
    // (a) latency: each sample with a full bucket
    worst = 0;
    for (int s = 0; s < 10; s++) begin
      post1e(0, data_base(0) + 64'(s) * 64'h1000 + 64'(s), 64'd1, 1'b1, 1'b1, 1'b0, e);
      env.sw.ring(0);
      env.sw.wait_records(0, s + 1, 40000, ok);
      if (!ut_dv_report::check(
              ok && env.mon.desc_rlast_cycle[0].size() > 0,
              $sformatf(
                  "%s: sample %0d: no fetch or no record", name, s)
          )) begin
        continue;
      end
      t_r = env.mon.desc_rlast_cycle[0][env.mon.desc_rlast_cycle[0].size()-1];
      ar  = env.mon.first_data_ar_after(0, t_r);
      lat = (ar < 0) ? 9999 : int'(ar - longint'(t_r));
      if (lat > worst) worst = lat;
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat <= 8,
            $sformatf(
                {
                  "%s: sample %0d: regulated latency-class descriptor: last descriptor R beat ",
                  "to data AR %0d cycles (target 8)"
                },
                name,
                s,
                lat)
        ));
      end
      env.cov.sample_rate(0, 1'b0);
      // let the bucket fill again (depth / rate cycles and margin)
      env.wait_cycles(int'(real'(depth) / r0) + 64);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: regulated latency-class channel, worst last descriptor R beat to ",
                         "data AR: %0d cycles"
                       },
                       name,
                       worst
                       ));
    // (b) backlogged: the latency-class channel pays and is held
    obs.clear();
    env.sw.rate_counters(0, bytes, held);
    for (int i = 0; i < 30; i++) begin
      post1e(0, data_base(0) + 64'h10_0000 + 64'(i) * 64'(BURST_BYTES), 64'(BURST_BYTES), 1'b1,
             1'b1, 1'b0, e);
      obs.add_src(0, data_base(0) + 64'h10_0000 + 64'(i) * 64'(BURST_BYTES), 64'(BURST_BYTES));
    end
    env.sw.ring(0);
    finish_and_check(800000);
    bk = new(rv0, 64'(depth));
    void'(check_bound(0, 1'b0, bk, "latency class, regulated"));
    void'(check_rate(0, 1'b0, 4, -1, ut_rate_bucket::bpc(rv0), "latency class, regulated"));
    begin
      longint unsigned b1;
      longint unsigned h1;
      env.wait_cycles(16);
      env.sw.rate_counters(0, b1, h1);
      void'(ut_dv_report::check(
          b1 - bytes == obs.total(
              0, 1'b0
          ) && h1 > held,
          $sformatf(
              {
                "%s: latency class: CNT_RATE_BYTES grew by %0d (bench %0d), CNT_RATE_HELD from ",
                "%0d to %0d"
              },
              name,
              b1 - bytes,
              obs.total(
                  0, 1'b0
              ),
              held,
              h1)
      ));
    end
  endtask
endclass
