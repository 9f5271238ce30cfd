// qos_levels: priority levels, weights inside a level and the shadowing of QOS and CTRL.DIR
// at the top level (Channel scheduler, "Order"; Registers, QOS "Shadowing"). The scheduler is
// made the limit as in qos_share: BURST.MAX_RD_LOG2 = 0 (one-beat bursts), read latency 1,
// the sink always ready, one packet of 64 bursts per descriptor (an MM2MM channel: one copy
// of 64 one-beat read bursts), two descriptors per channel. Data-port ARs of each channel
// are counted in a window of W ARs that starts at the first AR by which every channel
// expected to be granted has started. The landing slots must not be the limit in the
// window: the egress consumer reads in packet order, so every slot of a packet behind the
// egress order's head packet stays held until the head packet ends (64 grants of its
// channel), and MM2S channels behind the head may hold at most the egress pool but its
// head reserve and LBUF_CP_SLOTS - (HEAD_RESERVE + 1) lent copy-pool slots (chiplet-io 27,
// link-bringup 12; specification: landing buffer, slot reservation; scheduler, lending).
// So where two channels of a phase would both be granted in the window, the second one is
// an MM2MM channel, the head of the copy order, whose slots the copy consumer frees as they
// land; at most one MM2S channel is behind the egress head in a window, with fewer grants
// there than the slots it may hold. A channel is granted at most once every three cycles; a
// level whose holder is masked offers no candidate and lower levels may use the cycle.
// (a) Levels, chiplet-io (16 channels): channels 0 to 3 at levels 3, 2, 1 and 0, weight 1
//     (channel 1 MM2MM, the others MM2S):
//     level 3 takes a cycle, levels 2 and 1 the two masked cycles after it, level 0 none,
//     so 6, 6, 6 and 0 of 18 ARs. Link-bringup (2 channels): levels 3 and 0 (channel 1
//     MM2MM), so level 0
//     takes the masked cycles of level 3: 12 and 12 of 24 (with two channels the pipeline
//     mask, not the level order, decides; strict priority where the resources are the limit
//     is qos_share's "priority 2 over 0").
//     Weights, chiplet-io: channels 0, 1 and 2 at level 1 with weights 4, 2 and 1: turns of
//     4, 2 and 1 consecutive grants, so 16, 8 and 4 of 28 ARs. Link-bringup: only two
//     channels, so two weights, 4 and 1 at level 1: 12 and 3 of 15 ARs (all MM2S: one turn
//     in seven grants, or in five, goes to a channel behind the head, well within its slots).
//     Tolerance: with every counted channel saturating, the grant pattern is periodic and a
//     window of whole periods holds the exact shares; each count may differ by 2 because
//     the turn in progress at the window's start may have begun before the last channel had
//     work (that turn ends early or the arbiter's pointer stands elsewhere), as qos_share
//     allows. Where the specification predicts no grant there is no tolerance: level 0
//     under saturating levels 3, 2 and 1 must get 0 ARs.
// (b) Shadowing, both configurations (channels 0 and 1; channel 0 MM2MM, channel 1 MM2S):
//     both start at level 0, weight 1.
//     Both are started (RUNNING, checked in STATUS) and, before their doorbells, QOS is
//     written to level 2 with weights 4 (channel 0) and 1 (channel 1), and channel 1's CTRL
//     with DIR = S2MM and RUN = 1; both read back at once. The
//     shares stay those of the old copy: 12 and 12 (within 2) of 24 ARs after the writes,
//     and channel 1 stays an MM2S channel (its packets leave on egress, checked by the
//     scoreboards, and it makes no data-port write). CTRL.DIR is written back to MM2S while
//     the channel still runs, so the DIR copy is never seen to change (not tested: a DIR
//     copy loaded at STOPPED). The channels then halt to STOPPED (the copies load) and
//     start again with new descriptors: 12 and 3 (within 2) of 15 ARs.
class ut_test_qos_levels extends ut_test_base;
  localparam int NB = 64;  // one-beat bursts per descriptor
  localparam int ND = 2;  // descriptors per channel
  localparam int TOL = 2;
  int cnt[NUM_CH];  // ARs per channel in the last window counted

  function new(ut_env env);
    super.new(env, "qos_levels");
    watchdog_cycles = 600000;
  endfunction

  // QOS value of a channel with the bench's default credits.
  static function logic [31:0] qos_val(int prio, int weight);
    int credits;
    int wcredits;
    credits  = LBUF_SLOTS - LAT_SLOTS;
    wcredits = WBUF_SLOTS - 1;
    return {2'b00, 6'(wcredits), 2'b00, 6'(credits), 7'h0, 1'b0, 4'(weight), 2'b00, 2'(prio)};
  endfunction

  // Post ND descriptors of NB one-beat bursts on channel c (MM2S packets, or copies of the
  // same reads when copy is set).
  local task post_work(int c, int lap, bit copy = 1'b0);
    ut_exp_desc      e;
    ut_desc          d;
    longint unsigned src;
    for (int i = 0; i < ND; i++) begin
      src = data_base(c) + 64'(lap * ND + i) * 64'h1_0000;
      if (copy) begin
        d = ut_desc::make_copy(src, dst_base(c) + 64'(lap * ND + i) * 64'h1_0000,
                               64'(NB * DATA_BYTES));
        d.user_tag = 32'hC000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c]);
        env.sw.post(c, d, e);
      end else begin
        post1e(c, src, 64'(NB * DATA_BYTES), 1'b1, 1'b1, 1'b0, e);
      end
    end
  endtask

  // Wait until the traffic of the phase has finished.
  local task wait_done(string what);
    bit              ok;
    longint unsigned t0;
    t0 = env.now();
    ok = 1'b0;
    while (env.now() - t0 < 300000) begin
      if (env.all_quiet() && env.dport.outstanding() == 0 && env.mport.outstanding() == 0) begin
        ok = 1'b1;
        break;
      end
      env.wait_cycles(1);
    end
    void'(ut_dv_report::check(ok, $sformatf("%s: %s: traffic did not finish", name, what)));
  endtask

  // Count the data-port ARs of channels 0 to nch-1 in the w ARs after the first AR at or
  // after t_min by which every channel of need[] has started, into cnt[].
  local function bit count_window(string what, int nch, int need[$], longint unsigned t_min, int w);
    longint unsigned all   [$];
    longint unsigned t_st;
    longint unsigned first;
    int              k;
    string           pat;
    int              ch;
    foreach (cnt[c]) cnt[c] = 0;
    // (cycle, channel) of every AR, in cycle order
    for (int c = 0; c < nch; c++) begin
      foreach (env.mon.data_ar_cycle[c][i]) begin
        all.push_back(env.mon.data_ar_cycle[c][i] * 64 + 64'(c));
      end
    end
    all.sort();
    t_st = t_min;
    foreach (need[i]) begin
      first = 0;
      foreach (env.mon.data_ar_cycle[need[i]][j]) begin
        if (env.mon.data_ar_cycle[need[i]][j] >= t_min) begin
          first = env.mon.data_ar_cycle[need[i]][j];
          break;
        end
      end
      if (first == 0) begin
        return ut_dv_report::check(1'b0, $sformatf("%s: %s: ch%0d made no AR after cycle %0d", name,
                                                   what, need[i], t_min));
      end
      if (first > t_st) t_st = first;
    end
    k = -1;
    foreach (all[i]) begin
      if (all[i] / 64 >= t_st) begin
        k = i;
        break;
      end
    end
    if (k < 0 || k + w >= all.size()) begin
      return ut_dv_report::check(
          1'b0,
          $sformatf(
              "%s: %s: %0d ARs, too few for a window of %0d after AR %0d",
              name,
              what,
              all.size(),
              w,
              k)
      );
    end
    pat = "";
    for (int i = k + 1; i <= k + w; i++) begin
      ch      = int'(all[i] % 64);
      cnt[ch] = cnt[ch] + 1;
      pat     = {pat, $sformatf(" %0d@%0d", all[i] % 64, all[i] / 64)};
    end
    ut_dv_report::info($sformatf("%s: %s: window ARs:%s", name, what, pat));
    return 1'b1;
  endfunction

  // Abort the channels of a phase and forget their expectations.
  local task close_phase(int nch);
    env.wait_cycles(50);
    env.end_check();
    for (int c = 0; c < nch; c++) begin
      env.sw.abort(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
  endtask

  // One phase of (a): channels 0 to nch-1 at prio[c], weight[c], MM2MM where copy[c] is
  // set (MM2S otherwise); checks the counts of a window of w ARs against exp[c] within
  // tol[c].
  local task run_shares(string what, int prio[$], int weight[$], bit copy[$], int need[$], int w,
                        int exp[$], int tol[$]);
    int nch;
    nch = prio.size();
    for (int c = 0; c < nch; c++) begin
      env.sw.setup_chan(c, 5, 1'b1, prio[c], weight[c], 1'b0, -1, -1,
                        copy[c] ? DIR_MM2MM : DIR_MM2S);
      post_work(c, 0, copy[c]);
    end
    env.mon.clear();
    for (int c = 0; c < nch; c++) env.sw.start(c);
    for (int c = 0; c < nch; c++) env.sw.ring(c);
    wait_done(what);
    if (count_window(what, nch, need, 0, w)) begin
      for (int c = 0; c < nch; c++) begin
        void'(ut_dv_report::check(
            cnt[c] >= exp[c] - tol[c] && cnt[c] <= exp[c] + tol[c],
            $sformatf(
                "%s: %s: ch%0d (level %0d, weight %0d) has %0d of %0d ARs, expected %0d +- %0d",
                name,
                what,
                c,
                prio[c],
                weight[c],
                cnt[c],
                w,
                exp[c],
                tol[c])
        ));
      end
    end
    close_phase(nch);
  endtask

  virtual task body();
    chan_state_e            st;
    bit                     stopped;
    bit                     busy;
    longint unsigned        t_w;
    logic            [31:0] ctrl_s2mm;
    int                     wr1;
    env.mcfg.rd_latency = 1;
    env.sw.wr(REG_BURST, {22'h0, 2'($clog2(BURST_BEATS)), 6'h0, 2'd0});
    // (a) levels and weights
    if (NUM_CH >= 4) begin
      run_shares("levels 3, 2, 1, 0", '{3, 2, 1, 0}, '{1, 1, 1, 1}, '{0, 1, 0, 0}, '{0, 1, 2}, 18,
                 '{6, 6, 6, 0}, '{TOL, TOL, TOL, 0});
      run_shares("weights 4, 2, 1", '{1, 1, 1}, '{4, 2, 1}, '{0, 0, 0}, '{0, 1, 2}, 28, '{16, 8, 4},
                 '{TOL, TOL, TOL});
    end else begin
      run_shares("levels 3, 0", '{3, 0}, '{1, 1}, '{0, 1}, '{0, 1}, 24, '{12, 12}, '{TOL, TOL});
      run_shares("weights 4, 1", '{1, 1}, '{4, 1}, '{0, 0}, '{0, 1}, 15, '{12, 3}, '{TOL, TOL});
    end
    // (b) shadowing: QOS and CTRL.DIR written while running (channel 0 MM2MM, so that
    // neither channel waits behind the other's packet for landing slots); channel 1's
    // data-port writes are counted from here (it copied in (a) in link-bringup)
    wr1 = wr_bursts(1);
    for (int c = 0; c < 2; c++) begin
      env.sw.setup_chan(c, 5, 1'b1, 0, 1, 1'b0, -1, -1, (c == 0) ? DIR_MM2MM : DIR_MM2S);
      post_work(c, 0, c == 0);
    end
    env.mon.clear();
    for (int c = 0; c < 2; c++) env.sw.start(c);
    // RUNNING, not yet rung: the writes reach the registers, not the units' copies
    for (int c = 0; c < 2; c++) begin
      env.sw.status(c, st, stopped, busy);
      void'(ut_dv_report::check(
          !stopped && st == ST_RUNNING,
          $sformatf(
              "%s: ch%0d is not running before the QOS write (state %0d)", name, c, st)
      ));
      env.sw.wr(env.sw.ch_reg(c, CH_QOS), qos_val(2, (c == 0) ? 4 : 1));
      expect_reg(env.sw.ch_reg(c, CH_QOS), qos_val(2, (c == 0) ? 4 : 1), "QOS while running");
    end
    ctrl_s2mm = (env.sw.ctrl[1] & ~(32'h3 << CTRL_DIR_LSB)) | (32'(DIR_S2MM) << CTRL_DIR_LSB);
    env.sw.wr(env.sw.ch_reg(1, CH_CTRL), ctrl_s2mm);
    expect_reg(env.sw.ch_reg(1, CH_CTRL), ctrl_s2mm, "CTRL.DIR while running",
               32'h3 << CTRL_DIR_LSB);
    t_w = env.now();
    for (int c = 0; c < 2; c++) env.sw.ring(c);
    wait_done("old copy");
    if (count_window("old copy", 2, '{0, 1}, t_w, 24)) begin
      void'(ut_dv_report::check(
          cnt[0] >= 12 - TOL && cnt[0] <= 12 + TOL,
          $sformatf(
              "%s: QOS written while running: ch0 %0d and ch1 %0d of 24 ARs, expected 12 and %s",
              name,
              cnt[0],
              cnt[1],
              "12 (the old weights 1 and 1)")
      ));
    end
    void'(ut_dv_report::check(
        wr_bursts(
            1
        ) == wr1,
        $sformatf(
            "%s: ch1 made %0d data-port writes after DIR = S2MM was written while running",
            name,
            wr_bursts(
                1
            ) - wr1)
    ));
    env.sw.wr(env.sw.ch_reg(1, CH_CTRL), env.sw.ctrl[1]);
    expect_reg(env.sw.ch_reg(1, CH_CTRL), env.sw.ctrl[1], "CTRL.DIR back to MM2S",
               32'h3 << CTRL_DIR_LSB);
    // the copies load while STOPPED
    for (int c = 0; c < 2; c++) begin
      env.sw.halt(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
    env.wait_cycles(20);
    for (int c = 0; c < 2; c++) post_work(c, 1, c == 0);
    env.mon.clear();
    for (int c = 0; c < 2; c++) env.sw.start(c);
    for (int c = 0; c < 2; c++) env.sw.ring(c);
    wait_done("new copy");
    if (count_window("new copy", 2, '{0, 1}, 0, 15)) begin
      void'(ut_dv_report::check(
          cnt[0] >= 12 - TOL && cnt[0] <= 12 + TOL,
          $sformatf(
              "%s: after STOPPED and restart: ch0 %0d and ch1 %0d of 15 ARs, expected 12 and 3",
              name,
              cnt[0],
              cnt[1])
      ));
    end
    finish_and_check(20000);
  endtask
endclass
