// perf_egress: egress of a 64 KiB transfer at 100-cycle read latency with a ready sink and
// memory: the cycles from the first to the last egress beat (both counted) may exceed the
// number of beats by at most 2 (target of the requirements, chiplet-io). In link-bringup
// (four read bursts in flight) an 8 KiB transfer is measured and the figure only logged.
class ut_test_perf_egress extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_egress");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    longint unsigned nbytes;
    longint unsigned beats;
    longint unsigned span;
    bit              main_cfg;
    main_cfg            = (CFG_NAME == "chiplet-io");
    nbytes              = main_cfg ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    env.mcfg.rd_latency = 100;
    env.sink.set_always();
    open_chan(0);
    post1(0, data_base(0) + 64'h10_0000, nbytes);
    env.sw.ring(0);
    finish_and_check(150000);
    span = env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1;
    ut_dv_report::info($sformatf(
                       "perf: egress of %0d bytes at read latency 100: %0d beats in %0d cycles",
                       nbytes,
                       beats,
                       span
                       ));
    void'(ut_dv_report::check(
        env.sink.beats == int'(beats),
        $sformatf(
            "perf_egress: %0d beats, expected %0d", env.sink.beats, beats)
    ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          span <= beats + 2,
          $sformatf(
              "perf_egress: %0d cycles from the first to the last beat for %0d beats (target %s)",
              span,
              beats,
              "beats + 2")
      ));
    end
  endtask
endclass
