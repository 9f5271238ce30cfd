// cov_inflight: every channel with reads in flight at once and the read engine's limit of
// read bursts in flight reached (chiplet-io: 16 channels and 32 bursts), and the landing
// slots MM2S traffic alone may hold. The data port has a long read latency and the sink is
// always ready. Channel 0 starts first with a long packet, so its packet heads its order
// (in the rounds with copy channels, the first copy channel starts HeadStagger cycles after
// it with a long copy that heads the copy order); only a head may take the last slot of its
// pool while it is still allocating (specification: landing buffer, slot reservation). Read
// credits are 2 in chiplet-io, so a head is still allocating when its first bursts return.
// The other bulk channels start HeadLead cycles after the heads' first reads, while those
// are outstanding, with a read credit of 2 each, at priority level 1 above the heads' level
// 0: when a head's first bursts are consumed, a channel of its pool that is still short of
// its credit (a bulk burst never takes a pool's last HEAD_RESERVE slots) takes its slot
// before the head's next bursts take the rest and the head reserve. The two heads are
// staggered so that the grants of one head's refill are not in flight while the other's
// pool is refilled (the scheduler counts every grant in flight against every pool). The
// last channel is in the latency class with a credit of the latency reserve. In link-bringup
// the read engine's limit binds first and the credits stay at all bulk slots.
// Rounds 0 and 1, every channel MM2S: egress bursts may borrow at most LBUF_CP_SLOTS -
// (HEAD_RESERVE + 1) copy-pool slots (specification: scheduler, lending), so MM2S traffic
// alone holds at most LBUF_EG_SLOTS + that + LAT_SLOTS landing slots (chiplet-io 20 + 8 + 2
// = 30); the test requires exactly min(RD_BURSTS, that) bursts in flight at most.
// Then the copy channels (chiplet-io: LBUF_CP_SLOTS / 2 bulk channels before the
// latency-class one, each a credit of 2; link-bringup: channel 0) are aborted and started
// again as MM2MM. Rounds 2 and 3: the egress pool, the copy pool and the latency reserve
// together give every landing slot to a read; while a channel is in the latency class a
// bulk burst never takes the read engine's last free entry (specification: scheduler,
// read-engine room), so the last burst to reach RD_BURSTS is a latency-class one. The
// latency-class channel is therefore posted in these rounds only once the bulk bursts in
// flight reach their bound (min(RD_BURSTS - 1, LBUF_EG_SLOTS + LBUF_CP_SLOTS): no lending
// while a channel is MM2MM), or at the latest LatLead cycles before the other channels'
// first bursts return; its bursts then take the latency reserve and the last entry. The test
// requires exactly RD_BURSTS bursts in flight at most. Random lengths and offsets per seed.
// Bytes and records are checked by the scoreboards (egress packets, copy writes and their
// destination bytes); the test also samples the monitor every cycle and fails unless, in
// each round, all channels had read bursts in flight at once and the round's figure was
// reached and never exceeded, and never more than RD_BURSTS.
class ut_test_cov_inflight extends ut_test_base;
  localparam int HeadLead = 300;  // cycles from the heads' reads to the other channels' posts
  localparam int HeadStagger = 80;  // cycles from the egress head's post to the copy head's
  localparam int LatLead = 100;  // latest post of the latency-class channel: cycles before
                                 // the other channels' first bursts return
  localparam int LatEntries = 1;  // read-engine entries bulk bursts leave to the latency class
  int max_chans;
  int max_bursts;
  slot_status_t max_slots;
  int max_room;
  bit sampling;

  function new(ut_env env);
    super.new(env, "cov_inflight");
    watchdog_cycles = 400000;
  endfunction

  // Most channels with read bursts in flight and most bursts in flight, every cycle.
  local task watch();
    int n;
    forever begin
      @(env.sys.cb);
      if (!sampling) continue;
      n = 0;
      foreach (env.mon.inflight[c]) if (env.mon.inflight[c] > 0) n++;
      if (n > max_chans) max_chans = n;
      if (env.mon.inflight_total > max_bursts) begin
        max_bursts = env.mon.inflight_total;
        // the landing-slot status and read-engine room at the new most (top-level nets)
        max_slots  = $root.tb_top.u_dut.lbuf_sched_slots;
        max_room   = int'($root.tb_top.u_dut.rd_sched_room);
      end
    end
  endtask

  // Bursts in flight that MM2S traffic alone may hold: the egress pool, the copy-pool slots
  // egress may borrow (all but HEAD_RESERVE + 1) and the latency reserve, at most the read
  // engine's limit.
  static function int mm2s_bound();
    int n;
    n = LBUF_EG_SLOTS + (LBUF_CP_SLOTS - (HEAD_RESERVE + 1)) + LAT_SLOTS;
    return (n < RD_BURSTS) ? n : RD_BURSTS;
  endfunction

  // Bulk bursts in flight the mixed rounds allow: the egress and copy pools (no lending while
  // a channel is MM2MM), at most the read engine's limit less the latency-class entry.
  static function int mixed_bulk_bound();
    int n;
    n = LBUF_EG_SLOTS + LBUF_CP_SLOTS;
    return (n < RD_BURSTS - LatEntries) ? n : RD_BURSTS - LatEntries;
  endfunction

  virtual task body();
    ut_rng           rng;
    longint unsigned len;
    int              lat_ch;
    int              credit;
    int              n_cp;
    int              head_cp;
    bit              is_cp         [NUM_CH];
    bit              mixed;
    int              expect_bursts;
    bit              ok;
    longint unsigned t0;
    rng    = new(env.seed, 71);
    lat_ch = NUM_CH - 1;
    credit = (RD_BURSTS < LBUF_SLOTS - LAT_SLOTS) ? -1 : 2;
    // copy channels of the mixed rounds: as many as fill the copy pool at their credit, the
    // bulk channels just before the latency-class one
    n_cp   = (credit < 0) ? NUM_CH - 1 : LBUF_CP_SLOTS / credit;
    for (int c = 0; c < NUM_CH; c++) is_cp[c] = (c != lat_ch) && (c >= lat_ch - n_cp);
    env.sink.set_always();
    // the heads at level 0, the other bulk channels at level 1 (see above)
    for (int c = 0; c < NUM_CH; c++) begin
      if (c == lat_ch) env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b1, LAT_SLOTS);
      else env.sw.setup_chan(c, 5, 1'b1, (c == 0) ? 0 : 1, 1, 1'b0, credit);
      env.sw.start(c);
    end
    fork
      watch();
    join_none
    for (int round = 0; round < 4; round++) begin
      mixed = (round >= 2);
      if (round == 2) begin
        // the copy channels become MM2MM from STOPPED (ring reset)
        for (int c = 0; c < NUM_CH; c++) begin
          if (!is_cp[c]) continue;
          env.sw.abort(c);
          expect_stopped(c);
          env.flush_chan(c);
          env.sw.setup_chan(c, 5, 1'b1, (c == lat_ch - n_cp || c == 0) ? 0 : 1, 1, 1'b0, credit, -1,
                            DIR_MM2MM);
          env.sw.start(c);
        end
      end
      expect_bursts              = mixed ? RD_BURSTS : mm2s_bound();
      env.mcfg.rd_latency        = 1500 + int'(rng.range(0, 300));
      env.mcfg.rd_latency_jitter = int'(rng.range(0, 20));
      max_chans                  = 0;
      max_bursts                 = 0;
      sampling                   = 1'b1;
      // the head channels first: channel 0's packet heads its order and, with the copy
      // channels MM2MM, the first copy channel's copy heads the copy order (in link-bringup
      // both are channel 0); each has a long transfer
      head_cp                    = mixed ? lat_ch - n_cp : 0;
      for (int c = 0; c < NUM_CH; c++) begin
        if (c != 0 && c != head_cp) continue;
        if (c != 0) env.wait_cycles(HeadStagger);
        len = rng.range(6 * 64'(BURST_BYTES), 10 * 64'(BURST_BYTES));
        post_round(c, mixed && is_cp[c], round, len, rng);
      end
      t0 = env.now();
      ok = 1'b0;
      while (env.now() - t0 < 1000 && !ok) begin
        env.wait_cycles(1);
        ok = env.mon.inflight[0] >= ((credit < 0) ? 1 : credit) &&
            env.mon.inflight[head_cp] >= ((credit < 0) ? 1 : credit);
      end
      void'(ut_dv_report::check(
          ok, $sformatf("%s: round %0d: channels 0 and %0d issued no reads", name, round, head_cp)
      ));
      // The other channels while the heads' first reads are outstanding, HeadLead cycles
      // later: the heads' first bursts return (within the latency jitter) and are consumed
      // before any other burst returns, and the heads' next bursts take the freed slots and
      // their pools' head reserve while every other first burst is still in flight.
      // In the mixed rounds the latency-class channel comes last (see above).
      env.wait_cycles(HeadLead);
      for (int c = 1; c < NUM_CH; c++) begin
        if (c == head_cp || (mixed && c == lat_ch)) continue;
        len = rng.range(3 * 64'(BURST_BYTES), 4 * 64'(BURST_BYTES));
        post_round(c, mixed && is_cp[c], round, len, rng);
      end
      if (mixed && lat_ch != head_cp) begin
        t0 = env.now();
        while (env.mon.inflight_total < mixed_bulk_bound() &&
               env.now() - t0 < longint'(env.mcfg.rd_latency) - LatLead) begin
          env.wait_cycles(1);
        end
        ut_dv_report::info($sformatf(
                           "%s: round %0d: %0d bulk bursts in flight at the latency-class post",
                           name,
                           round,
                           env.mon.inflight_total
                           ));
        len = rng.range(3 * 64'(BURST_BYTES), 4 * 64'(BURST_BYTES));
        post_round(lat_ch, 1'b0, round, len, rng);
      end
      finish_and_check(300000);
      sampling = 1'b0;
      ut_dv_report::info($sformatf(
                         {
                           "%s: round %0d (%s): at most %0d channels and %0d read bursts in ",
                           "flight (there: free_bulk %0d free_copy %0d free_lat %0d ",
                           "free_lend %0d, rd_sched_room %0d)"
                         },
                         name,
                         round,
                         mixed ? "MM2S, MM2MM and latency class" : "MM2S alone",
                         max_chans,
                         max_bursts,
                         max_slots.free_bulk,
                         max_slots.free_copy,
                         max_slots.free_lat,
                         max_slots.free_lend,
                         max_room
                         ));
      void'(ut_dv_report::check(
          max_chans == NUM_CH,
          $sformatf(
              "%s: round %0d: at most %0d channels with reads in flight, expected %0d",
              name,
              round,
              max_chans,
              NUM_CH)
      ));
      void'(ut_dv_report::check(
          max_bursts == expect_bursts,
          $sformatf(
              "%s: round %0d (%s): at most %0d read bursts in flight, expected %0d",
              name,
              round,
              mixed ? "MM2S, MM2MM and latency class" : "MM2S alone",
              max_bursts,
              expect_bursts)
      ));
    end
    void'(ut_dv_report::check(
        env.mport.stats.rd_inflight_max <= RD_BURSTS,
        $sformatf(
            "%s: %0d read bursts in flight, over RD_BURSTS", name, env.mport.stats.rd_inflight_max)
    ));
  endtask

  // Post one packet of len bytes on MM2S channel c, or one copy of len bytes on MM2MM
  // channel c, at a random offset in the round's area, and ring the doorbell.
  local task post_round(input int c, input bit copy, input int round, input longint unsigned len,
                        ut_rng rng);
    ut_exp_desc      e;
    ut_desc          d;
    longint unsigned area;
    area = 64'(round) * 64'h10_0000;
    if (copy) begin
      d = ut_desc::make_copy(
          data_base(
              c
          ) + area + rng.range(
              0, 64'(BURST_BYTES - 1)
          ),
          dst_base(
              c
          ) + area + rng.range(
              0, 64'(BURST_BYTES - 1)
          ),
          len
      );
      d.user_tag = 32'hC000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
      env.sw.post(c, d, e);
    end else begin
      post1e(c, data_base(c) + area + rng.range(0, 64'(BURST_BYTES - 1)), len, 1'b1, 1'b1, 1'b0, e);
    end
    env.sw.ring(c);
  endtask
endclass
