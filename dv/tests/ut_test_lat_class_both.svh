// lat_class_both: the latency class while the other channels saturate both directions of
// the data port. Channel 0 is a latency-class MM2S channel; the other channels are bulk
// MM2S (four-burst packets, up to 12 posted), S2MM (two-burst receive buffers, up to 12,
// with their ingress packets) and MM2MM (copies of up to four bursts at random lane
// offsets, up to 3), kept topped up; read latency 100, write latency 60, a ready sink and
// an ingress without gaps. chiplet-io: channels 1, 4, 7, 10, 13 MM2S, 2, 5, 8, 11, 14
// S2MM, 3, 6, 9, 12, 15 MM2MM; link-bringup: channel 1 MM2MM.
// Read side, per sample: a one-byte descriptor on channel 0, from the last R beat of its
// fetch to its first data AR: at most 8 cycles (target of the requirements, every sample,
// enforced in chiplet-io, logged in link-bringup). At that last descriptor beat the test
// reads the engine's top-level nets lbuf_sched_slots (free_bulk of the egress pool,
// free_copy of the copy pool, free_lat), rd_sched_room and rd_sched_held (hierarchical
// status reads, sampled every cycle), and counts from the data port the other channels'
// read bursts in flight; R and W beats per cycle of the port over the sample are logged.
// A sample counts as saturated when every bulk landing slot a bulk burst may take is taken
// (free_bulk and free_copy at most HEAD_RESERVE: a pool's last HEAD_RESERVE slots go only
// to a burst of the packet at the head of its consumer order, issued long before under
// saturation; the log shows whether they were free) and W beats fill at least 75 % of its
// cycles; at least 10 such samples are required in chiplet-io (up to 60 are taken;
// link-bringup logs them: its one other channel cannot saturate both directions). Every bulk
// read-engine entry cannot be taken at the same time in chiplet-io: bulk bursts may hold
// RD_BURSTS - 1 = 31 entries but only LBUF_SLOTS - LAT_SLOTS = 30 bulk slots exist, and a
// landed burst keeps its slot after its entry is free; the entries held (the other
// channels' reads in flight) are logged, not required.
// Write side: once the MM2S and S2MM traffic has ended, channel 0 is aborted (ring reset)
// and becomes a latency-class S2MM channel at priority 0; the bulk writers (MM2MM at
// priority 3) fill their write-buffer share while AWREADY is held low, channel 0's
// one-burst packet completes its slot, then AWREADY rises: channel 0's AW must come after
// at most AW_QUEUE = 4 others (the write engine's AW register and 3-entry AW FIFO, granted
// before its slot was complete) and at least one bulk AW must follow it (it overtook
// bursts that were waiting; enforced in chiplet-io, logged in link-bringup). All traffic
// is checked by the model and the scoreboards, the copies also by the bench's byte check.
class ut_test_lat_class_both extends ut_test_perf_copy_base;
  function new(ut_env env);
    super.new(env, "lat_class_both");
    watchdog_cycles = 900000;
  endfunction

  localparam int AwQueue = 4;  // write engine: AW register and 3-entry AW FIFO
  localparam int Wanted = 10;  // saturated samples required
  localparam int MaxSamples = 60;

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
      taken    = st_ok && st.free_bulk <= HEAD_RESERVE && st.free_copy <= HEAD_RESERVE;
      verdict  = (taken && w_pct >= 75) ? "saturated" : "not counted";
      if (taken && w_pct >= 75) valid++;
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
      if (main_cfg) begin
        void'(ut_dv_report::check(
            lat <= 8,
            $sformatf(
                "%s: sample %0d: %0d cycles to the data AR (target 8)", name, s, lat)
        ));
      end
      wait_topup(200);
    end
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
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b1);
    env.sw.start(0);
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
    write_side(main_cfg, rng);
    finish_copies(400000);
  endtask
endclass
