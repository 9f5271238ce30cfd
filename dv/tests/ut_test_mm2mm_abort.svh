// mm2mm_abort: ABORT of a copy channel in mid-copy (a copy of 32 bursts, write latency
// 200) while the other channels run: an MM2S channel with packets of three bursts and an
// S2MM channel with packets into receive buffers (chiplet-io: channels 1 and 2 at once;
// link-bringup: channel 1 as MM2S in the first round, then halted and aborted from STOPPED
// to reset its ring state, and as S2MM in the second). Checks:
// STOPPED, no record of the aborted copy, nothing of the channel outstanding and no write
// after STOPPED, FETCH_IDX and CPL_IDX 0; every packet, receive buffer and record of the
// other channels as the model predicts (strict); the guard bands; then a copy on the
// aborted channel completes.
class ut_test_mm2mm_abort extends ut_test_mm2mm_base;
  function new(ut_env env);
    super.new(env, "mm2mm_abort");
    watchdog_cycles = 500000;
  endfunction

  // Channel c has stopped after an abort: its ring counts read 0.
  task chk_ring_reset(int c);
    logic [31:0] v;
    env.sw.rd(env.sw.ch_reg(c, CH_FETCH_IDX), v);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: ch%0d FETCH_IDX %0d after the abort", name, c, v)
    ));
    env.sw.rd(env.sw.ch_reg(c, CH_CPL_IDX), v);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: ch%0d CPL_IDX %0d after the abort", name, c, v)
    ));
  endtask

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    ut_exp_desc first;
    dir_e       dirs  [$];
    int         chs   [$];
    int         w0;
    int         ws;
    rng                 = new(env.seed, 7707);
    env.mcfg.wr_latency = 200;
    env.mcfg.rd_latency = 30;
    open_copy(0, 5);
    for (int r = 0; r < 2; r++) begin
      chs.delete();
      dirs.delete();
      if (NUM_CH >= 3) begin
        chs  = '{1, 2};
        dirs = '{DIR_MM2S, DIR_S2MM};
      end else begin
        chs.push_back(1);
        dirs.push_back((r == 0) ? DIR_MM2S : DIR_S2MM);
      end
      if (r == 0 || NUM_CH < 3) begin
        foreach (chs[i]) begin
          if (dirs[i] == DIR_MM2S) open_chan(chs[i], 5);
          else open_s2mm(chs[i], 5);
        end
      end
      w0 = wr_bursts(0);
      post_copy1(0, cp_src(0) + 64'h10_0000 * 64'(r + 1) + 64'd3, cp_dst(0
                 ) + 64'h10_0000 * 64'(r + 1) + 64'd1, 64'(32 * BURST_BYTES), first);
      post_copy1(0, cp_src(0) + 64'h10_0000 * 64'(r + 1) + 64'h8_0000, cp_dst(0
                 ) + 64'h10_0000 * 64'(r + 1) + 64'h8_0000, 64'(BURST_BYTES), e);
      env.sw.ring(0);
      foreach (chs[i]) begin
        for (int k = 0; k < 6; k++) begin
          if (dirs[i] == DIR_MM2S) begin
            post1(chs[i], data_base(chs[i]) + 64'h10_0000 * 64'(r) + 64'(k) * 64'h1000 + 64'(k),
                  64'(3 * BURST_BYTES - k));
          end else begin
            post_rx(chs[i], dst_base(chs[i]) + 64'h10_0000 * 64'(r) + 64'(k) * 64'h1000 + 64'(k),
                    64'(2 * BURST_BYTES), e);
            void'(send_bytes(chs[i], 2 * BURST_BYTES - k, rng));
          end
        end
        env.sw.ring(chs[i]);
      end
      wait_wr_bursts(0, w0 + 4, 40000);
      env.sw.abort(0);
      expect_stopped(0, 60000);
      ws = wr_bursts(0);
      void'(ut_dv_report::check(
          env.mem_sb.done_q[0].size() == 0 && env.mon.inflight[0] == 0,
          $sformatf(
              "mm2mm_abort: STOPPED with %0d writes and %0d reads outstanding",
              env.mem_sb.done_q[0].size(),
              env.mon.inflight[0])
      ));
      void'(ut_dv_report::check(
          ws - w0 < first.bursts.size() && !first.recorded,
          $sformatf(
              "mm2mm_abort: round %0d: the aborted copy finished (%0d of %0d bursts)",
              r,
              ws - w0,
              first.bursts.size())
      ));
      restart_after_abort(0);
      finish_and_check(200000);
      void'(ut_dv_report::check(
          wr_bursts(0) == ws, "mm2mm_abort: a write burst of the aborted channel after STOPPED"
      ));
      if (NUM_CH < 3 && r == 0) begin
        // Channel 1 becomes an S2MM channel with a new ring (the driver's counts start at 0):
        // the halt finishes its packets and keeps its ring state, the abort from STOPPED
        // then resets it (FETCH_IDX and CPL_IDX read 0 after it).
        env.sw.halt(1);
        expect_stopped(1);
        env.sw.abort(1);
        expect_stopped(1);
        chk_ring_reset(1);
        env.flush_chan(1);
      end
    end
    post_copy1(0, cp_src(0) + 64'h60_0000 + 64'd5, cp_dst(0) + 64'h60_0000 + 64'd3,
               64'(3 * BURST_BYTES), e);
    env.sw.ring(0);
    finish_and_check(100000);
    void'(check_copied(e.d, "copy after the aborts"));
  endtask
endclass
