// lat_class_both: the latency class while the other channels saturate both directions of
// the data port. Channel 0 is a latency-class MM2S channel; the other channels are bulk
// MM2S (four-burst packets, up to 12 posted), S2MM (two-burst receive buffers, up to 12,
// with their ingress packets) and MM2MM (copies of up to four bursts at random lane
// offsets, up to 3), kept topped up; read latency 100, write latency 60, a ready sink and
// an ingress without gaps. chiplet-io: channels 1, 4, 7, 10, 13 MM2S, 2, 5, 8, 11, 14
// S2MM, 3, 6, 9, 12, 15 MM2MM; link-bringup: channel 1 MM2MM.
// Read side, per sample: a one-byte descriptor on channel 0, from the last R beat of its
// fetch to its first data AR: at most 8 cycles (target of the requirements, every sample,
// enforced in chiplet-io, logged in link-bringup). Every cycle measured is taken from the
// top-level ports (descriptor port R, data port AR, R, AW and B, the ingress handshakes),
// so the test runs on the netlist too (make gate). At that last descriptor beat the test
// counts from the data port the other channels' read bursts in flight and, in the RTL
// build, reads the engine's top-level nets lbuf_sched_slots (free_bulk of the egress pool,
// free_copy of the copy pool, free_lat), rd_sched_room and rd_sched_held (hierarchical
// status reads, sampled every cycle; the gate-level build, define UT_GATE_NETLIST, has no
// such nets and reads none); R and W beats per cycle of the port over the sample are
// logged. A sample counts as saturated when R beats and W beats each fill at least
// SatPct = 75 % of its cycles (port) and, in the RTL build, every bulk landing slot a bulk
// burst may take is taken (free_bulk and free_copy at most HEAD_RESERVE: a pool's last
// HEAD_RESERVE slots go only to a burst of the packet at the head of its consumer order,
// issued long before under saturation; the log shows whether they were free); at least 10
// such samples are required in chiplet-io (up to 60 are taken;
// link-bringup logs them: its one other channel cannot saturate both directions). Every bulk
// read-engine entry cannot be taken at the same time in chiplet-io: bulk bursts may hold
// RD_BURSTS - 1 = 31 entries but only LBUF_SLOTS - LAT_SLOTS = 30 bulk slots exist, and a
// landed burst keeps its slot after its entry is free; the entries held (the other
// channels' reads in flight) are logged, not required.
// Write side: once the MM2S and S2MM traffic has ended, channel 0 is aborted (ring reset)
// and becomes a latency-class S2MM channel at priority 0; the bulk writers (MM2MM at
// priority 3) fill their write-buffer share while AWREADY is held low, channel 0's
// one-burst packet completes its slot, then AWREADY rises: channel 0's AW must come after
// at most AwQueue = 1 other (the AW already in the write engine's AW register, presented
// before its slot was complete: the latency-class AW queue is loaded into the AW register
// ahead of the bulk AW queue, specification: write engine, AW queues and overtaking) and
// at least one bulk AW must follow it (it overtook bursts that were waiting; enforced in
// chiplet-io, logged in link-bringup). All traffic
// is checked by the model and the scoreboards, the copies also by the bench's byte check.
// Joining the latency class: channel 0 is set up outside the latency class and stays
// STOPPED while the background warms up (1,000 cycles, then until the other channels have
// 22 reads in flight in chiplet-io, RD_BURSTS - 1 in link-bringup, at most 20,000 cycles);
// then QOS.LAT_CLASS is written while it is stopped and the channel is started, so sample
// 0 of the read side is the first one after it joined: it must meet the 8 cycles like
// every sample (enforced in chiplet-io), and the log gives the other channels' reads in
// flight at its descriptor's last beat against RD_BURSTS - 1 (every other read-engine
// entry held). In chiplet-io the bulk bursts cannot
// hold all 31 (see above: 30 bulk landing slots); link-bringup logs it.
// Write-side latency, with the 15 other channels saturating both directions as above and
// AWREADY always high (no AW presented ahead of it waits; the cycles in which an earlier AW
// was presented and not yet accepted, counted from the data port, are logged, not
// subtracted): channel 0 is aborted and becomes a latency-class MM2MM channel, samples of
// a one-burst copy (aligned source and destination, BURST_BYTES, random source bytes; the
// data port must show exactly one read burst of BURST_BEATS beats for it and one write
// burst of BURST_BEATS beats): from the last R beat of its read burst to its AWVALID at
// most 16 cycles in every sample (the latency-class copy bound of the specification);
// samples are taken until WrSamples = 8 of them are saturated (the criterion of the read
// side, the landing-slot status read at the copy's last R beat), at most CopyMaxSamples =
// 24, and 8 saturated samples are required. Then channel 0 is aborted and becomes a
// latency-class S2MM channel, 8 samples of a one-burst packet into a one-burst receive
// buffer: from its TLAST beat's handshake on the ingress port to its AWVALID at most 8
// cycles. Worst and count logged for each; enforced in chiplet-io, logged in link-bringup
// (one other channel).
class ut_test_lat_class_both extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "lat_class_both");
    watchdog_cycles = 900000;
  endfunction

  localparam int AwQueue = 1;  // AWs ahead of a latency-class AW: the one in the AW register
  localparam int Wanted = 10;  // saturated samples required
  localparam int MaxSamples = 60;
  localparam int WrSamples = 8;  // write-side latency samples of each kind
  localparam int CopyMaxSamples = 24;  // copy samples taken until WrSamples are saturated
  localparam int SatPct = 75;  // R and W beats per cycle of the data port in a saturated sample
  localparam int CopyAwBudget = 16;  // last R beat of a one-burst copy to its AWVALID
  localparam int S2mmAwBudget = 8;  // TLAST handshake of a one-burst packet to its AWVALID
  localparam longint unsigned Bb = 64'(BURST_BYTES);

  dir_e dir[NUM_CH];

  local function void roles();
    dir[0] = DIR_MM2S;
    for (int c = 1; c < NUM_CH; c++) begin
      if (NUM_CH == 2) dir[c] = DIR_MM2MM;
      else if (c % 3 == 1) dir[c] = DIR_MM2S;
      else if (c % 3 == 2) dir[c] = DIR_S2MM;
      else dir[c] = DIR_MM2MM;
    end
  endfunction

  // Before channel 0 joins the latency class: wait, topping up (at most 20,000 cycles),
  // until the other channels hold as many read-engine entries as their bulk landing slots
  // let them (RD_BURSTS - 1 in link-bringup; in chiplet-io the 30 bulk slots, 8 of them
  // assumed landed and waiting for their consumer: 22). Logged, not required.
  local task wait_bulk_reads();
    int              want;
    longint unsigned t0;
    want = (RD_BURSTS - 1 < LBUF_SLOTS - LAT_SLOTS - 8) ? RD_BURSTS - 1 :
        LBUF_SLOTS - LAT_SLOTS - 8;
    t0 = env.now();
    while (env.mon.inflight_total < want && env.now() - t0 < 20000) wait_topup(4, 4);
    ut_dv_report::info($sformatf(
                       {
                         "%s: before the join: %0d reads of the other channels in flight ",
                         "(%0d wanted)"
                       },
                       name,
                       env.mon.inflight_total,
                       want
                       ));
  endtask

  local task read_side(input bit main_cfg, output int worst, output int valid);
    ut_exp_desc                   e;
    slot_status_t                 st;
    int                           room;
    logic            [NUM_CH-1:0] held;
    bit                           st_ok;
    longint unsigned              t_r;
    longint unsigned              t_s;
    longint                       ar;
    int                           lat;
    int                           rb0;
    int                           wb0;
    int                           r_pct;
    int                           w_pct;
    int                           inflight;
    bit                           ok;
    bit                           taken;
    string                        verdict;
    string                        held_all;
    string                        first;
    bit              [NUM_CH-1:0] others;
    others    = '1;
    others[0] = 1'b0;
    worst     = 0;
    valid     = 0;
    for (int s = 0; s < MaxSamples && valid < Wanted; s++) begin
      topup();
      rb0 = env.mport.stats.rd_beats;
      wb0 = env.mport.stats.wr_beats;
      t_s = env.now();
      post1e(0, data_base(0) + 64'(s) * 64'h1000 + 64'(s), 64'd1, 1'b1, 1'b1, 1'b0, e);
      env.sw.ring(0);
      expect_records_topup(0, s + 1, 40000);
      ok = (env.sw.cpl_cnt[0] >= s + 1);
      if (!ut_dv_report::check(
              ok && env.mon.desc_rlast_cycle[0].size() > 0,
              $sformatf(
                  "%s: sample %0d: no fetch or no record", name, s)
          )) begin
        return;
      end
      t_r = env.mon.desc_rlast_cycle[0][env.mon.desc_rlast_cycle[0].size()-1];
      ar  = env.mon.first_data_ar_after(0, t_r);
      lat = (ar < 0) ? 9999 : int'(ar - longint'(t_r));
      if (lat > worst) worst = lat;
      status_at(t_r, st, room, held, st_ok);
      inflight = reads_in_flight(t_r, others);
      r_pct    = 100 * (env.mport.stats.rd_beats - rb0 - 1) / int'(env.now() - t_s);
      w_pct    = 100 * (env.mport.stats.wr_beats - wb0) / int'(env.now() - t_s);
      taken    = saturated(st_ok, st, r_pct, w_pct);
      verdict  = taken ? "saturated" : "not counted";
      if (taken) valid++;
      ut_dv_report::info($sformatf(
                         {
                           "%s: sample %0d: last descriptor beat to data AR %0d cycles; at that ",
                           "beat (cycle %0d, status read %0d) free_bulk %0d free_copy %0d ",
                           "free_lat %0d, rd_sched_room %0d, read entries held by %0d ",
                           "channels, %0d reads of the other channels in flight (port); ",
                           "%0d %% R and %0d %% W beats per cycle; %s"
                         },
                         name,
                         s,
                         lat,
                         t_r,
                         st_ok,
                         st.free_bulk,
                         st.free_copy,
                         st.free_lat,
                         room,
                         $countones(
                             held
                         ),
                         inflight,
                         r_pct,
                         w_pct,
                         verdict
                         ));
      if (s == 0) begin
        held_all = (inflight >= RD_BURSTS - 1) ? "all held" : "not all held";
        ut_dv_report::info($sformatf(
                           {
                             "%s: first sample after ch0 joined the latency class: %0d cycles; ",
                             "%0d reads of the other channels in flight of the %0d read-engine ",
                             "entries outside the reserve (%s), rd_sched_room %0d"
                           },
                           name,
                           lat,
                           inflight,
                           RD_BURSTS - 1,
                           held_all,
                           room
                           ));
      end
      first = (s == 0) ? " (first after joining the latency class)" : "";
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat <= 8,
            $sformatf(
                "%s: sample %0d%s: %0d cycles to the data AR (target 8)", name, s, first, lat)
        ));
      end
      wait_topup(200);
    end
  endtask

  // A sample counts as saturated when the data port moved R beats and W beats in at least
  // SatPct % of its cycles each (port figures) and, where the engine's status nets can be
  // read (RTL build), every bulk landing slot but the head reserves was taken at the
  // sample's event (free_bulk and free_copy at most HEAD_RESERVE). The gate-level build has
  // no such nets: there the port figures alone decide (its link-bringup run enforces none of
  // the counts, see above).
  local function bit saturated(bit st_ok, slot_status_t st, int r_pct, int w_pct);
    bit port_busy;
    bit slots_taken;
    port_busy   = r_pct >= SatPct && w_pct >= SatPct;
    slots_taken = st_ok && st.free_bulk <= HEAD_RESERVE && st.free_copy <= HEAD_RESERVE;
    return port_busy && (slots_taken || !rtl_status_readable());
  endfunction

  // Cycles in [t0, b.valid_cycle) in which another AW of the data port was presented and not
  // yet accepted (AWVALID high, AWREADY low): the AW channel carries one address at a time,
  // so these intervals do not overlap.
  local function int aw_wait_before(ut_axi_burst b, longint unsigned t0);
    longint unsigned lo;
    longint unsigned hi;
    int              n;
    n = 0;
    foreach (cmon.aw_order[i]) begin
      if (cmon.aw_order[i] == b) continue;
      lo = (cmon.aw_order[i].valid_cycle > t0) ? cmon.aw_order[i].valid_cycle : t0;
      hi = (cmon.aw_order[i].accept_cycle < b.valid_cycle) ? cmon.aw_order[i].accept_cycle :
          b.valid_cycle;
      if (hi > lo) n += int'(hi - lo);
    end
    return n;
  endfunction

  // The data-port AW of channel 0 at address a since the last clear_aw(), or null.
  local function ut_axi_burst aw_of(longint unsigned a);
    foreach (cmon.aw_order[i]) begin
      if (cmon.aw_order[i].id == 0 && cmon.aw_order[i].addr == a) return cmon.aw_order[i];
    end
    return null;
  endfunction

  // Channel 0 (idle) is aborted and set up again in the latency class with direction dir.
  local task rejoin(dir_e dir);
    env.sw.abort(0);
    expect_stopped_topup(0);
    env.flush_chan(0);
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b1, -1, -1, dir);
    env.sw.start(0);
  endtask

  // Log one write-side sample and enforce its budget in chiplet-io.
  local function void wr_sample(bit main_cfg, string what, int s, int lat, int waited, int budget,
                                int r_pct, int w_pct, ref int worst, ref int n);
    if (lat > worst) worst = lat;
    n++;
    ut_dv_report::info($sformatf(
                       {
                         "%s: %s sample %0d: %0d cycles to its AWVALID (of them %0d cycles ",
                         "with an earlier AW presented and not accepted, not subtracted); ",
                         "%0d %% R and %0d %% W beats per cycle"
                       },
                       name,
                       what,
                       s,
                       lat,
                       waited,
                       r_pct,
                       w_pct
                       ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          lat <= budget,
          $sformatf(
              "%s: %s sample %0d: %0d cycles to its AWVALID (target %0d)",
              name,
              what,
              s,
              lat,
              budget)
      ));
    end
  endfunction

  // Write-side latency of the latency class under saturation: one-burst copies, then
  // one-burst S2MM packets, on channel 0 (AWREADY always high).
  local task write_latency(input bit main_cfg, ut_rng rng);
    ut_exp_desc                   e;
    ut_desc                       d;
    ut_axi_burst                  rb;
    ut_axi_burst                  aw;
    ut_axis_pkt                   p;
    longint unsigned              sa;
    longint unsigned              da;
    longint unsigned              t_s;
    longint unsigned              t_ev;
    int                           rb0;
    int                           wb0;
    int                           lat;
    int                           waited;
    int                           worst;
    int                           n;
    int                           r_pct;
    int                           w_pct;
    int                           n_rd;
    int                           sat_n;
    int                           room;
    bit                           st_ok;
    bit                           taken;
    string                        verdict;
    slot_status_t                 st;
    logic            [NUM_CH-1:0] held;
    bit              [NUM_CH-1:0] others;
    others                = '1;
    others[0]             = 1'b0;
    env.mcfg.aw_stall_pct = 0;
    // (a) one-burst latency-class copies: every sample meets the bound; WrSamples of them
    // must be saturated (chiplet-io)
    rejoin(DIR_MM2MM);
    worst = 0;
    n     = 0;
    sat_n = 0;
    for (int s = 0; s < CopyMaxSamples && sat_n < WrSamples; s++) begin
      topup();
      sa = (alloc_src(0, 2 * Bb) + Bb - 1) & ~(Bb - 1);
      da = (alloc_dst(0, 2 * Bb) + Bb - 1) & ~(Bb - 1);
      d  = ut_desc::make_copy(sa, da, Bb);
      fill_src(d, brng);
      cmon.clear_aw();
      rb0 = env.mport.stats.rd_beats;
      wb0 = env.mport.stats.wr_beats;
      t_s = env.now();
      post_copy(0, d, e);
      env.sw.ring(0);
      expect_records_topup(0, s + 1, 40000);
      rb   = null;
      n_rd = 0;
      foreach (env.mon.data_ar[0][i]) begin
        if (env.mon.data_ar[0][i].addr >= sa && env.mon.data_ar[0][i].addr < sa + Bb) begin
          rb = env.mon.data_ar[0][i];
          n_rd++;
        end
      end
      aw = aw_of(da);
      if (!ut_dv_report::check(
              rb != null && aw != null && rb.done_cycle > 0 && n_rd == 1 &&
              rb.len == BURST_BEATS && aw.len == BURST_BEATS,
              $sformatf(
                  {
                    "%s: copy sample %0d: %0d read bursts of its source (one of %0d beats ",
                    "expected), its AW %0s"
                  },
                  name,
                  s,
                  n_rd,
                  BURST_BEATS,
                  (aw == null) ? "not seen" : $sformatf(
                      "of %0d beats", aw.len
                  ))
          )) begin
        return;
      end
      t_ev   = rb.done_cycle;
      waited = aw_wait_before(aw, t_ev);
      lat    = int'(longint'(aw.valid_cycle) - longint'(t_ev));
      r_pct  = 100 * (env.mport.stats.rd_beats - rb0) / int'(env.now() - t_s);
      w_pct  = 100 * (env.mport.stats.wr_beats - wb0) / int'(env.now() - t_s);
      status_at(t_ev, st, room, held, st_ok);
      taken   = saturated(st_ok, st, r_pct, w_pct);
      verdict = taken ? "saturated" : "not counted";
      if (taken) sat_n++;
      ut_dv_report::info($sformatf(
                         {
                           "%s: copy sample %0d: at its last R beat (cycle %0d, status read ",
                           "%0d) free_bulk %0d free_copy %0d free_lat %0d, %0d reads of the ",
                           "other channels in flight (port); %s"
                         },
                         name,
                         s,
                         t_ev,
                         st_ok,
                         st.free_bulk,
                         st.free_copy,
                         st.free_lat,
                         reads_in_flight(
                             t_ev, others
                         ),
                         verdict
                         ));
      wr_sample(main_cfg, "latency-class copy: last R beat", s, lat, waited, CopyAwBudget, r_pct,
                w_pct, worst, n);
      wait_topup(200);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: latency-class copy, last R beat to ",
                         "AWVALID: worst %0d cycles over %0d samples, %0d of them saturated ",
                         "(target %0d in every sample, %0d saturated samples wanted)"
                       },
                       name,
                       worst,
                       n,
                       sat_n,
                       CopyAwBudget,
                       WrSamples
                       ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          sat_n >= WrSamples,
          $sformatf(
              "%s: %0d saturated latency-class copy samples of %0d, %0d wanted",
              name,
              sat_n,
              n,
              WrSamples)
      ));
    end
    // (b) one-burst latency-class S2MM packets
    rejoin(DIR_S2MM);
    worst = 0;
    n     = 0;
    for (int s = 0; s < WrSamples; s++) begin
      topup();
      da = dst_base(0) + 64'h20_0000 + 64'(s) * 64'h1000;
      post_rx(0, da, Bb, e);
      env.sw.ring(0);
      wait_topup(100);
      cmon.clear_aw();
      rb0 = env.mport.stats.rd_beats;
      wb0 = env.mport.stats.wr_beats;
      t_s = env.now();
      p   = send_bytes(0, BURST_BYTES, rng);
      expect_records_topup(0, s + 1, 40000);
      aw = aw_of(da);
      if (!ut_dv_report::check(
              p.done && aw != null,
              $sformatf(
                  "%s: S2MM sample %0d: its packet was not sent or its AW not seen", name, s)
          )) begin
        return;
      end
      t_ev   = p.last_cycle;
      waited = aw_wait_before(aw, t_ev);
      lat    = int'(longint'(aw.valid_cycle) - longint'(t_ev));
      r_pct  = 100 * (env.mport.stats.rd_beats - rb0) / int'(env.now() - t_s);
      w_pct  = 100 * (env.mport.stats.wr_beats - wb0) / int'(env.now() - t_s);
      wr_sample(main_cfg, "latency-class S2MM packet: TLAST handshake", s, lat, waited,
                S2mmAwBudget, r_pct, w_pct, worst, n);
      wait_topup(200);
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: latency-class S2MM packet, TLAST handshake to ",
                         "AWVALID: worst %0d cycles over %0d samples (target %0d)"
                       },
                       name,
                       worst,
                       n,
                       S2mmAwBudget
                       ));
  endtask

  local task write_side(input bit main_cfg, ut_rng rng);
    ut_exp_desc      e;
    longint unsigned t0;
    longint unsigned t_rel;
    int              pos;
    int              after;
    bit              busy;
    // the MM2S and S2MM background stops; the copies go on
    bg_mm2s.delete();
    bg_s2mm.delete();
    // channel 0 leaves MM2S: an abort resets its ring state (it is idle)
    env.sw.abort(0);
    expect_stopped_topup(0);
    t0 = env.now();
    forever begin
      busy = 1'b0;
      for (int c = 1; c < NUM_CH; c++) begin
        if (dir[c] != DIR_MM2MM && !env.chan_quiet(c)) busy = 1'b1;
      end
      if (!busy || env.now() - t0 > 100000) break;
      wait_topup(200);
    end
    void'(ut_dv_report::check(!busy, $sformatf("%s: the MM2S and S2MM traffic did not end", name)));
    env.flush_chan(0);
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b1, -1, 2, DIR_S2MM);
    env.sw.start(0);
    post_rx(0, dst_base(0), 64'(BURST_BYTES), e);
    env.sw.ring(0);
    env.mcfg.aw_stall_pct = 100;
    wait_topup(3000);
    void'(send_bytes(0, BURST_BYTES, rng));
    wait_src_idle(20000);
    wait_topup(300);
    cmon.clear_aw();
    t_rel                 = env.now();
    env.mcfg.aw_stall_pct = 0;
    expect_records_topup(0, 1, 20000);
    wait_topup(400);
    pos = -1;
    foreach (cmon.aw_order[i]) begin
      if (cmon.aw_order[i].id == 0 && pos < 0) pos = i;
    end
    after = 0;
    if (pos >= 0) begin
      for (int i = pos + 1; i < cmon.aw_order.size(); i++) begin
        if (cmon.aw_order[i].id != 0) after++;
      end
    end
    ut_dv_report::info($sformatf(
                       {
                         "%s: AWREADY raised in cycle %0d: the latency-class AW is handshake %0d ",
                         "after it (%0d before it were granted before its slot was complete), ",
                         "%0d AWs of bulk channels follow it"
                       },
                       name,
                       t_rel,
                       pos + 1,
                       pos,
                       after
                       ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          pos >= 0 && pos <= AwQueue && after >= 1,
          $sformatf(
              {
                "%s: latency-class AW at position %0d after the release (at ",
                "most %0d before it), %0d bulk AWs after it"
              },
              name,
              pos + 1,
              AwQueue,
              after)
      ));
    end else begin
      void'(
          ut_dv_report::check(pos >= 0, $sformatf("%s: no AW of the latency-class channel", name)));
    end
  endtask

  virtual task body();
    ut_rng rng;
    bit    main_cfg;
    int    worst;
    int    valid;
    rng                 = new(env.seed, 7070);
    main_cfg            = (CFG_NAME == "chiplet-io");
    env.mcfg.rd_latency = 100;
    env.mcfg.wr_latency = 60;
    env.sink.set_always();
    bg_mm2s_bytes = 4 * BURST_BYTES;  // the head packet's channel may take the last slot
    bg_mm2s_depth = 12;
    bg_s2mm_depth = 12;
    start_status();
    roles();
    // channel 0 outside the latency class, stopped, while the background warms up
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0);
    for (int c = 1; c < NUM_CH; c++) begin
      case (dir[c])
        DIR_MM2S: begin
          env.sw.setup_chan(c, 6);
          env.sw.start(c);
          bg_mm2s.push_back(c);
        end
        DIR_S2MM: begin
          env.sw.setup_chan(c, 5, 1'b1, 3, 1, 1'b0, -1, -1, DIR_S2MM);
          env.sw.start(c);
          bg_s2mm.push_back(c);
        end
        default: begin
          open_copy(c, 4, 1'b1, 3);
          bg_copy.push_back(c);
        end
      endcase
    end
    env.mon.clear();
    topup();
    wait_topup(1000);
    wait_bulk_reads();
    // channel 0 joins the latency class: QOS.LAT_CLASS written while it is stopped, then run
    env.sw.wr(env.sw.ch_reg(0, CH_QOS),
              (32'(WBUF_SLOTS - 1) << QOS_WR_CREDITS_LSB) |
              (32'(LBUF_SLOTS - LAT_SLOTS) << QOS_RD_CREDITS_LSB) | (32'h1 << QOS_LAT_CLASS) |
              (32'h1 << QOS_WEIGHT_LSB));
    env.sw.start(0);
    read_side(main_cfg, worst, valid);
    ut_dv_report::info(
        $sformatf("%s: latency class, worst %0d cycles; %0d saturated samples", name, worst, valid
        ));
    if (main_cfg) begin
      void'(ut_dv_report::check(
          valid >= Wanted,
          $sformatf(
              {
                "%s: %0d samples with every bulk landing slot taken (but the ",
                "head reserve) and the write port busy, %0d wanted"
              },
              name,
              valid,
              Wanted)
      ));
    end
    write_latency(main_cfg, rng);
    write_side(main_cfg, rng);
    finish_copies(400000);
  endtask
endclass
