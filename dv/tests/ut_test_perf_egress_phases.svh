// perf_egress_phases: perf_egress at every doorbell phase. One 64 KiB descriptor (source
// 4 KB aligned, SOP = EOP = 1) at 100-cycle read latency with a ready sink and memory,
// eight runs on channel 0, each on an idle engine (the previous run's record seen and
// STATUS.BUSY 0). Each run's descriptor is posted first; the doorbell write then starts k
// APB clock periods (5 core cycles each) after a fixed reference (k = 0 to 7), so the
// doorbell strobe moves by one core cycle modulo the landing buffer's 4 bank phases from
// run to run and every phase is hit twice (checked on the strobe cycles). Per run: 1,024
// beats and at most beats + 2 cycles from the first to the last egress beat, both counted
// (target of the requirements, chiplet-io). In link-bringup an 8 KiB transfer per phase,
// the figures logged only.

// Egress beat gaps of one run: the longest wait between two accepted beats and where.
class ut_perf_beat_gaps extends ut_axis_observer;
  int              beats;
  int              gap_max;  // most core cycles from one beat to the next
  int              gap_at;  // beats before the longest gap
  int              gaps;  // beats accepted more than one cycle after the previous one
  longint unsigned last_cycle;

  function void clear();
    beats   = 0;
    gap_max = 0;
    gap_at  = 0;
    gaps    = 0;
  endfunction

  virtual function void beat(string port, int tid, logic [ut_cfg_pkg::STREAM_W-1:0] data,
                             logic [ut_cfg_pkg::STREAM_W/8-1:0] keep, bit last,
                             longint unsigned cycle);
    if (beats > 0 && int'(cycle - last_cycle) > 1) begin
      gaps++;
      if (int'(cycle - last_cycle) > gap_max) begin
        gap_max = int'(cycle - last_cycle);
        gap_at  = beats;
      end
    end
    beats++;
    last_cycle = cycle;
  endfunction
endclass

class ut_test_perf_egress_phases extends ut_test_base;
  localparam int RUNS = 8;
  localparam int PCLK_CORE = 5;  // core cycles per APB clock period (bench clocks)
  localparam int BANK_PHASES = LBUF_BANKS;  // landing-buffer bank phases

  function new(ut_env env);
    super.new(env, "perf_egress_phases");
    watchdog_cycles = 400000;
  endfunction

  // Wait until STATUS.BUSY of channel c reads 0; a timeout fails the test.
  local task wait_not_busy(int c, int timeout);
    chan_state_e     st;
    bit              stopped;
    bit              busy;
    longint unsigned t0;
    t0   = env.now();
    busy = 1'b1;
    while (busy && env.now() - t0 < longint'(timeout)) env.sw.status(c, st, stopped, busy);
    void'(ut_dv_report::check(
        !busy, $sformatf("%s: ch%0d still BUSY %0d cycles after its record", name, c, timeout)
    ));
  endtask

  virtual task body();
    longint unsigned  nbytes;
    longint unsigned  beats;
    longint unsigned  span;
    longint unsigned  t_ref;
    longint unsigned  t_db;
    longint           ar;
    longint unsigned  worst;
    int               worst_k;
    bit               main_cfg;
    bit               ok;
    ut_perf_beat_gaps gaps;
    bit               seen_phase[BANK_PHASES];
    int               n_phases;
    main_cfg            = (CFG_NAME == "chiplet-io");
    nbytes              = main_cfg ? 64'h1_0000 : 64'h2000;
    beats               = nbytes / 64'(DATA_BYTES);
    env.mcfg.rd_latency = 100;
    env.sink.set_always();
    gaps = new();
    env.sink.add_observer(gaps);
    open_chan(0);
    // reference: the core cycle of one APB clock edge; the edges are PCLK_CORE cycles apart
    @(env.apb_vif.mst_cb);
    t_ref   = env.now();
    worst   = 0;
    worst_k = 0;
    foreach (seen_phase[p]) seen_phase[p] = 1'b0;
    for (int k = 0; k < RUNS; k++) begin
      post1(0, data_base(0) + 64'h10_0000, nbytes);
      // an APB edge at the reference phase modulo PCLK_CORE * BANK_PHASES, then k edges
      do @(env.apb_vif.mst_cb); while ((env.now() - t_ref) % (PCLK_CORE * BANK_PHASES) != 0);
      repeat (k) @(env.apb_vif.mst_cb);
      env.sink.clear_counters();
      gaps.clear();
      env.db_cycles.delete();
      env.sw.ring(0);
      env.sw.wait_records(0, k + 1, 100000, ok);
      void'(ut_dv_report::check(
          ok, $sformatf("%s: phase %0d: no record within 100000 cycles", name, k)
      ));
      env.wait_quiet(20000, ok);
      wait_not_busy(0, 2000);
      if (!ut_dv_report::check(
              env.db_cycles.size() == 1,
              $sformatf(
                  "%s: phase %0d: %0d doorbell strobes", name, k, env.db_cycles.size())
          ))
        continue;
      t_db                         = env.db_cycles[0];
      seen_phase[t_db%BANK_PHASES] = 1'b1;
      ar                           = env.mon.first_data_ar_after(0, t_db);
      if (ar < 0) ar = longint'(t_db) - 1;  // none: logged as -1
      span = env.sink.seen_beat ? env.sink.last_beat_cycle - env.sink.first_beat_cycle + 1 : 0;
      ut_dv_report::info($sformatf(
                         {
                           "perf: phase %0d (doorbell +%0d APB periods): strobe at cycle %0d ",
                           "(mod %0d = %0d, mod %0d = %0d), first data AR %0d after it, first ",
                           "beat %0d after it: %0d beats in %0d cycles; %0d gaps, the longest ",
                           "%0d cycles from beat %0d to the next"
                         },
                         k,
                         k,
                         t_db,
                         BANK_PHASES,
                         t_db % BANK_PHASES,
                         PCLK_CORE * BANK_PHASES,
                         t_db % (PCLK_CORE * BANK_PHASES),
                         ar - longint'(t_db),
                         env.sink.first_beat_cycle - t_db,
                         env.sink.beats,
                         span,
                         gaps.gaps,
                         gaps.gap_max,
                         gaps.gap_at
                         ));
      if (span > worst) begin
        worst   = span;
        worst_k = k;
      end
      void'(ut_dv_report::check(
          env.sink.beats == int'(beats),
          $sformatf(
              "%s: phase %0d: %0d beats, expected %0d", name, k, env.sink.beats, beats)
      ));
      if (main_cfg) begin
        void'(ut_dv_report::check(
            span <= beats + 2,
            $sformatf(
                "%s: phase %0d: %0d cycles from the first to the last beat for %0d beats (%s)",
                name,
                k,
                span,
                beats,
                "target beats + 2")
        ));
      end
    end
    n_phases = 0;
    foreach (seen_phase[p]) if (seen_phase[p]) n_phases++;
    ut_dv_report::info($sformatf(
                       "perf: egress of %0d bytes at read latency 100 over %0d doorbell phases: %s",
                       nbytes,
                       RUNS,
                       $sformatf(
                           "worst %0d cycles for %0d beats (phase %0d), strobes in %0d of %0d %s",
                           worst,
                           beats,
                           worst_k,
                           n_phases,
                           BANK_PHASES,
                           "bank phases"
                       )
                       ));
    void'(ut_dv_report::check(
        n_phases == BANK_PHASES,
        $sformatf(
            "%s: the doorbell strobes hit %0d of the %0d bank phases", name, n_phases, BANK_PHASES)
    ));
    env.wait_cycles(50);
    env.end_check();
  endtask
endclass
