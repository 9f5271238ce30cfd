// perf_fetch_to_data: the last R beat of a descriptor fetch to the first data-port AR
// handshake of that descriptor, for ten single descriptors on an idle channel with ready
// ports: at most 4 cycles each (target of the requirements, chiplet-io; logged in
// link-bringup).
class ut_test_perf_fetch_to_data extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_fetch_to_data");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    longint unsigned t_r;
    longint          ar;
    int              lat;
    int              worst;
    bit              main_cfg;
    bit              ok;
    main_cfg = (CFG_NAME == "chiplet-io");
    open_chan(0);
    worst = 0;
    for (int i = 0; i < 10; i++) begin
      env.mon.clear();
      post1(0, data_base(0) + 64'(i) * 64'h1000 + 64'(i), 64'(BURST_BYTES));
      env.sw.ring(0);
      env.sw.wait_records(0, i + 1, 20000, ok);
      if (!ut_dv_report::check(
              ok && env.mon.desc_rlast_cycle[0].size() > 0,
              $sformatf(
                  "perf_fetch_to_data: descriptor %0d: no fetch or no record", i)
          )) begin
        continue;
      end
      t_r = env.mon.desc_rlast_cycle[0][env.mon.desc_rlast_cycle[0].size()-1];
      ar  = env.mon.first_data_ar_after(0, t_r);
      lat = (ar < 0) ? 9999 : int'(ar - longint'(t_r));
      if (lat > worst) worst = lat;
      ut_dv_report::info($sformatf("perf: descriptor %0d last R beat to data AR: %0d cycles", i, lat
                         ));
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat <= 4,
            $sformatf(
                "perf_fetch_to_data: descriptor %0d: %0d cycles to its data AR (target 4)", i, lat)
        ));
      end
    end
    ut_dv_report::info($sformatf("perf: last descriptor beat to data AR, worst %0d cycles", worst));
    finish_and_check(20000);
  endtask
endclass
