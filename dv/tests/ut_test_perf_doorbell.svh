// perf_doorbell: the doorbell's core-domain write strobe (the register bank's doorbell
// output, the one internal signal the bench watches) to the descriptor AR handshake of the
// channel, for ten doorbells on an idle channel with a ready descriptor port: at most 4
// cycles each (target of the requirements, chiplet-io; logged in link-bringup).
class ut_test_perf_doorbell extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_doorbell");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    longint unsigned t_db;
    longint          ar;
    int              worst;
    int              lat;
    bit              main_cfg;
    bit              ok;
    main_cfg = (CFG_NAME == "chiplet-io");
    open_chan(0);
    worst = 0;
    for (int i = 0; i < 10; i++) begin
      post1(0, data_base(0) + 64'(i) * 64'h1000, 64'(DATA_BYTES));
      env.db_cycles.delete();
      env.sw.ring(0);
      env.sw.wait_records(0, i + 1, 20000, ok);
      void'(ut_dv_report::check(
          ok && env.db_cycles.size() == 1,
          $sformatf(
              "perf_doorbell: doorbell %0d: %0d strobes, record %s",
              i,
              env.db_cycles.size(),
              ok ? "seen" : "missing")
      ));
      if (!ok || env.db_cycles.size() == 0) continue;
      t_db = env.db_cycles[0];
      ar   = env.mon.first_desc_ar_after(0, t_db);
      lat  = (ar < 0) ? 9999 : int'(ar - longint'(t_db));
      if (lat > worst) worst = lat;
      ut_dv_report::info($sformatf("perf: doorbell %0d strobe to descriptor AR: %0d cycles", i, lat
                         ));
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat <= 4,
            $sformatf(
                "perf_doorbell: doorbell %0d reached its descriptor AR in %0d cycles (target 4)",
                i,
                lat)
        ));
      end
    end
    ut_dv_report::info($sformatf("perf: doorbell to descriptor AR, worst %0d cycles", worst));
    finish_and_check(20000);
  endtask
endclass
