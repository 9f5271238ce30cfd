// wr_lat_ahead_s2mm: S2MM traffic of bulk and latency-class channels while the data port
// holds AWREADY low for long stretches, so that the AW register and the AW queues behind it
// fill (specification: write engine, AW queues and overtaking: a latency-class data pop
// needs room in the latency AW queue, a bulk one in the bulk queue, and the latency queue is
// served first). Legal input, on which no bound checker may fire.
// Channels 0 to NumS2mm - 1 (8 in chiplet-io, 2 in link-bringup) are S2MM, the even ones in
// the latency class (link-bringup: channel 0, and channel 1 bulk). Each channel posts
// PktsPerChan receive buffers (random lengths from one byte to four bursts, random lane
// offsets) and the rings are rung; then one packet per buffer, of the buffer's length, is
// queued at the ingress source, which interleaves the channels at packet boundaries. The
// time is cut into windows of WinMin to WinMax cycles (lengths from the seed); in each
// window AWREADY is held low with chance 2/3 (two cycles in three on average), else it is
// high, so several low windows in a row leave hundreds of cycles without an AW handshake.
// WREADY is always high, write latency 20 cycles. Checked: every descriptor ends with the
// packet's bytes, EOP 1 and code OK (model) and its record arrives, every write burst's
// address, length, strobes and data (memory scoreboard against the model), the records
// (completion scoreboard); from the data port, that AWVALID waited at least WinMin cycles
// for AWREADY at least once (the stimulus did what it is for) and that both classes had
// AWs; the longest wait and the AW counts are logged.
class ut_test_wr_lat_ahead_s2mm extends ut_test_base;
  localparam int NumS2mm = (NUM_CH >= 8) ? 8 : NUM_CH;
  localparam int PktsPerChan = (NUM_CH >= 8) ? 40 : 100;
  localparam int WinMin = 60;
  localparam int WinMax = 120;
  localparam int LowPct = 67;

  function new(ut_env env);
    super.new(env, "wr_lat_ahead_s2mm");
    watchdog_cycles = 800000;
  endfunction

  local bit aw_run;
  local int aw_lat;  // AW handshakes of latency-class channels
  local int aw_bulk;
  local int aw_wait;  // cycles the current AW has waited for AWREADY
  local int aw_wait_max;
  local int low_windows;
  local int windows;

  // AWREADY schedule of the data port: windows of WinMin to WinMax cycles, low in LowPct %.
  local task aw_windows(ut_rng rng);
    int len;
    bit low;
    while (aw_run) begin
      low                   = rng.chance(LowPct);
      len                   = int'(rng.range(WinMin, WinMax));
      env.mcfg.aw_stall_pct = low ? 100 : 0;
      windows++;
      if (low) low_windows++;
      for (int i = 0; i < len && aw_run; i++) env.wait_cycles(1);
    end
    env.mcfg.aw_stall_pct = 0;
  endtask

  local task watch_aw();
    forever begin
      @(negedge env.m_vif.clk);
      if (env.m_vif.awvalid !== 1'b1) continue;
      if (env.m_vif.awready === 1'b1) begin
        if (int'(env.m_vif.awid) % 2 == 0) aw_lat++;
        else aw_bulk++;
        aw_wait = 0;
      end else begin
        aw_wait++;
        if (aw_wait > aw_wait_max) aw_wait_max = aw_wait;
      end
    end
  endtask

  virtual task body();
    ut_rng           rng;
    ut_rng           wrng;
    ut_exp_desc      e;
    ut_exp_desc      ex   [      $];
    int              lens [NumS2mm] [$];
    longint unsigned len;
    longint unsigned a;
    bit              ok;
    rng                  = new(env.seed, 4848);
    wrng                 = new(env.seed, 4849);
    env.mcfg.wr_latency  = 20;
    env.mcfg.w_stall_pct = 0;
    for (int c = 0; c < NumS2mm; c++) begin
      env.sw.setup_chan(c, 7, 1'b1, 0, 1, (c % 2) == 0, -1, -1, DIR_S2MM);
      env.sw.start(c);
    end
    // receive buffers first, then the packets that fill them
    for (int c = 0; c < NumS2mm; c++) begin
      for (int i = 0; i < PktsPerChan; i++) begin
        len = rand_len(rng, 4);
        a   = dst_base(c) + 64'(i) * 64'h2000 + rng.range(0, 64'(DATA_BYTES - 1));
        post_rx(c, a, len, e);
        ex.push_back(e);
        lens[c].push_back(int'(len));
      end
      env.sw.ring(c);
    end
    env.wait_cycles(200);
    aw_run = 1'b1;
    fork
      aw_windows(wrng);
      watch_aw();
    join_none
    for (int i = 0; i < PktsPerChan; i++) begin
      for (int c = 0; c < NumS2mm; c++) void'(send_bytes(c, lens[c][i], rng));
    end
    wait_src_idle(400000);
    env.wait_quiet(400000, ok);
    aw_run                = 1'b0;
    env.mcfg.aw_stall_pct = 0;
    foreach (ex[i]) begin
      expect_wdesc(ex[i], ex[i].d.nbytes(), 1'b1, ERR_OK, $sformatf(
                   "ch%0d index %0d", ex[i].chan, ex[i].index));
      void'(ut_dv_report::check(
          ex[i].recorded,
          $sformatf(
              "%s: ch%0d index %0d has no record", name, ex[i].chan, ex[i].index)
      ));
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: %0d AW windows, %0d with AWREADY low; longest AWVALID wait %0d ",
                         "cycles; AWs: %0d latency-class, %0d bulk"
                       },
                       name,
                       windows,
                       low_windows,
                       aw_wait_max,
                       aw_lat,
                       aw_bulk
                       ));
    void'(ut_dv_report::check(
        aw_wait_max >= WinMin && aw_lat > 0 && aw_bulk > 0,
        $sformatf(
            "%s: stimulus: longest AW wait %0d cycles (at least %0d wanted), AWs %0d and %0d",
            name,
            aw_wait_max,
            WinMin,
            aw_lat,
            aw_bulk)
    ));
    finish_and_check(100000);
  endtask
endclass
