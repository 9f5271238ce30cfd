// lat_class_lb: the latency-class figure in every configuration. As perf_lat_class:
// channel 0 is in the latency class; every other channel keeps up to 60 one-burst packets
// posted against a data-port latency of 100 cycles, so the bulk landing slots and the read
// bursts in flight stay taken (in link-bringup, 4 reads in flight). Ten times a one-byte
// descriptor is posted on channel 0; the cycles from the last R beat of its fetch to its
// first data-port AR handshake must be at most 8 in both configurations (one read-engine
// entry is reserved for the latency class, as the landing slots are), and each sample must
// have the read side saturated (the other channels hold at least half of the reads in
// flight or of the bulk slots, or the data port returns R beats in 75 % of the cycles).
class ut_test_lat_class_lb extends ut_test_base;
  function new(ut_env env);
    super.new(env, "lat_class_lb");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    ut_exp_desc      e;
    ut_axi_burst     b;
    longint unsigned t_r;
    longint          ar;
    longint unsigned t_db;
    int              lat;
    int              worst;
    int              busy_bursts;
    int              min_busy;
    int              beats0;
    int              r_pct;
    longint unsigned t_s;
    bit              ok;
    min_busy            = (RD_BURSTS < LBUF_SLOTS - LAT_SLOTS) ? RD_BURSTS : LBUF_SLOTS - LAT_SLOTS;
    min_busy            = min_busy / 2;
    env.mcfg.rd_latency = 100;
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b1);
    env.sw.start(0);
    for (int c = 1; c < NUM_CH; c++) begin
      env.sw.setup_chan(c, 6);
      env.sw.start(c);
    end
    // the other channels: 60 one-burst packets each, topped up between samples
    env.mon.clear();
    for (int c = 1; c < NUM_CH; c++) begin
      for (int i = 0; i < 60; i++) begin
        post1e(c, data_base(c) + 64'(i) * 64'(BURST_BYTES), 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
      end
      env.sw.ring(c);
    end
    env.wait_cycles(600);
    worst = 0;
    for (int s = 0; s < 10; s++) begin
      beats0 = env.mport.stats.rd_beats;
      t_s    = env.now();
      post1e(0, data_base(0) + 64'(s) * 64'h1000 + 64'(s), 64'd1, 1'b1, 1'b1, 1'b0, e);
      t_db = env.db_cycles.size();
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
      // R beats per cycle of the other channels from the post to the record (percent)
      r_pct       = 100 * (env.mport.stats.rd_beats - beats0 - 1) / int'(env.now() - t_s);
      busy_bursts = 0;
      for (int c = 1; c < NUM_CH; c++) begin
        foreach (env.mon.data_ar[c][i]) begin
          b = env.mon.data_ar[c][i];
          if (b.accept_cycle <= t_r && (b.done_cycle == 0 || b.done_cycle > t_r)) busy_bursts++;
        end
      end
      ut_dv_report::info($sformatf(
                         {
                           "%s: sample %0d: last descriptor beat to data AR %0d cycles%s, %0d %s,",
                           " %0d %s"
                         },
                         name,
                         s,
                         lat,
                         (t_db < env.db_cycles.size()) ? $sformatf(
                             ", doorbell to data AR %0d", ar - longint'(env.db_cycles[t_db])
                         ) : "",
                         busy_bursts,
                         "bursts of the other channels in flight",
                         r_pct,
                         "% R beats per cycle"
                         ));
      void'(ut_dv_report::check(
          busy_bursts >= min_busy || r_pct >= 75,
          $sformatf(
              "%s: sample %0d: read side not saturated: %0d bursts in flight, %0d %% R beats",
              name,
              s,
              busy_bursts,
              r_pct)
      ));
      void'(ut_dv_report::check(
          lat <= 8, $sformatf("%s: sample %0d: %0d cycles to the data AR (target 8)", name, s, lat)
      ));
      // keep the others busy
      for (int c = 1; c < NUM_CH; c++) begin
        void'(env.sw.poll(c));
        if (env.sw.outstanding(c) < 40) begin
          for (int i = 0; i < 20; i++) begin
            post1e(c, data_base(c) + 64'((env.sw.posted[c] % 256)) * 64'(BURST_BYTES),
                   64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
          end
          env.sw.ring(c);
        end
      end
      env.wait_cycles(200);
    end
    ut_dv_report::info($sformatf("%s: latency class, worst %0d cycles", name, worst));
    finish_and_check(400000);
  endtask
endclass
