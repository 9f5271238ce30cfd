// perf_lat_sweep: egress throughput of one 64 KiB aligned transfer at data-port read
// latencies of 40, 200 and 400 cycles, sink always ready: the cycles from the first to the
// last egress beat and the beats per cycle are logged (reference read channel plan, the
// throughput case at several latencies). No target is enforced: the requirements give one
// for a latency of 100 cycles (perf_egress). The bytes are checked against the model.
class ut_test_perf_lat_sweep extends ut_test_base;
  function new(ut_env env);
    super.new(env, "perf_lat_sweep");
    watchdog_cycles = 600000;
  endfunction

  virtual task body();
    int              lat    [3] = '{40, 200, 400};
    int              nbeats;
    longint unsigned cyc;
    bit              ok;
    open_chan(0, 4);
    nbeats = 65536 / DATA_BYTES;
    foreach (lat[i]) begin
      env.mcfg.rd_latency = lat[i];
      env.sink.clear_counters();
      post1(0, data_base(0) + 64'(i) * 64'h10_0000, 64'd65536);
      env.sw.ring(0);
      env.wait_quiet(400000, ok);
      void'(ut_dv_report::check(ok, $sformatf("%s: latency %0d: did not finish", name, lat[i])));
      cyc = env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1;
      ut_dv_report::info($sformatf(
                         {
                           "perf: read latency %0d: %0d beats in %0d cycles, ",
                           "%0d.%02d beats per cycle"
                         },
                         lat[i],
                         env.sink.beats,
                         cyc,
                         env.sink.beats / int'(cyc),
                         (100 * env.sink.beats / int'(cyc)) % 100
                         ));
      void'(ut_dv_report::check(
          env.sink.beats == nbeats,
          $sformatf(
              "%s: latency %0d: %0d beats, expected %0d", name, lat[i], env.sink.beats, nbeats)
      ));
    end
    finish_and_check(20000);
  endtask
endclass
