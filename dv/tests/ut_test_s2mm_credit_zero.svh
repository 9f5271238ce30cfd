// s2mm_credit_zero: credit fields written 0 (Register map, QOS: a credit field written 0 is
// stored as 1 and reads back 1). Both configurations, channels 0 and 1.
// Read-back: QOS of the stopped channels written with RD_CREDITS = 0, WR_CREDITS = 0, both
// 0, and with other values, reads back the model's value (ut_model::qos_readback).
// MM2S: channel 0 with RD_CREDITS = 0 beside channel 1 with the default credits, six
// packets of random lengths and lane offsets each, posted before one doorbell per channel:
// both complete (egress data and records checked by the model and the scoreboards), and
// channel 0 never has more than one read burst in flight (a stored credit of one landing
// slot; sampled every cycle from the data port).
// S2MM: both channels aborted (ring reset) and set up again as S2MM, channel 0 with
// WR_CREDITS = 0 beside channel 1 with the default credits, six receive buffers each;
// random packets for both queued at once, so the ingress source interleaves them at TLAST
// boundaries; both complete with the data, bytes, EOP and codes the model predicts
// (memory scoreboard and records). The MM2S case runs first, so that a hang of the
// ingress stream in the S2MM case cannot hide its result.
class ut_test_s2mm_credit_zero extends ut_test_base;
  local int max_inflight0;
  local bit watching;

  function new(ut_env env);
    super.new(env, "s2mm_credit_zero");
    watchdog_cycles = 400000;
  endfunction

  local task watch_inflight();
    forever begin
      env.wait_cycles(1);
      if (watching && env.mon.inflight[0] > max_inflight0) max_inflight0 = env.mon.inflight[0];
    end
  endtask

  // QOS of channel c: PRIO, WEIGHT, LAT_CLASS and the two credit fields.
  static function logic [31:0] qos_val(int prio, int weight, bit lat, int rd_cr, int wr_cr);
    return (32'(prio) << QOS_PRIO_LSB) | (32'(weight) << QOS_WEIGHT_LSB) |
        (32'(lat) << QOS_LAT_CLASS) | (32'(rd_cr) << QOS_RD_CREDITS_LSB) |
        (32'(wr_cr) << QOS_WR_CREDITS_LSB);
  endfunction

  local task readback(int c, logic [31:0] w, string what);
    env.sw.wr(env.sw.ch_reg(c, CH_QOS), w);
    expect_reg(env.sw.ch_reg(c, CH_QOS), ut_model::qos_readback(w), what);
  endtask

  local task wait_all(int timeout, string what);
    bit ok;
    env.wait_quiet(timeout, ok);
    void'(ut_dv_report::check(
        ok,
        $sformatf(
            "%s: %s did not complete within %0d cycles: %s", name, what, timeout, env.pending())
    ));
  endtask

  virtual task body();
    ut_rng           rng;
    ut_exp_desc      e;
    longint unsigned a;
    int              lw;
    rng = new(env.seed, 2020);
    lw  = (1 << CREDIT_W) - 1;
    // ---------------------------------------------------------------- read-back
    for (int c = 0; c < 2; c++) begin
      readback(c, qos_val(1, 2, 1'b0, 0, 3), $sformatf("ch%0d QOS with RD_CREDITS 0", c));
      readback(c, qos_val(2, 3, 1'b1, 4, 0), $sformatf("ch%0d QOS with WR_CREDITS 0", c));
      readback(c, qos_val(3, 0, 1'b0, 0, 0), $sformatf("ch%0d QOS with both credits 0", c));
      readback(c, qos_val(0, 1, 1'b0, 1, 1), $sformatf("ch%0d QOS with both credits 1", c));
      readback(c, qos_val(0, 15, 1'b1, lw, lw), $sformatf("ch%0d QOS with full credits", c));
    end
    // ---------------------------------------------------------------- MM2S
    env.mcfg.rd_latency        = 40;
    env.mcfg.rd_latency_jitter = 10;
    env.sink.set_pct(70);
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0, 0);
    expect_reg(env.sw.ch_reg(0, CH_QOS), ut_model::qos_readback(
               qos_val(0, 1, 1'b0, 0, WBUF_SLOTS - 1)),
               "ch0 QOS after its setup with RD_CREDITS 0");
    env.sw.start(0);
    open_chan(1, 4);
    fork
      watch_inflight();
    join_none
    watching = 1'b1;
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 6; i++) begin
        a = data_base(c) + 64'h1_0000 * 64'(i + 1) + rng.range(0, 64'(DATA_BYTES - 1));
        post1(c, a, rng.range(1, 64'(3 * BURST_BYTES)));
      end
    end
    env.sw.ring(0);
    env.sw.ring(1);
    wait_all(100000, "MM2S with RD_CREDITS 0 beside a channel with the default credits");
    watching = 1'b0;
    ut_dv_report::info($sformatf(
                       {
                         "%s: MM2S: ch0 (RD_CREDITS 0) %0d ",
                         "records, ch1 %0d, ch0 at most %0d reads in flight"
                       },
                       name,
                       env.cpl_sb.records[0],
                       env.cpl_sb.records[1],
                       max_inflight0
                       ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 6 && env.cpl_sb.records[1] == 6,
        $sformatf(
            "%s: MM2S records %0d and %0d, expected 6 each",
            name,
            env.cpl_sb.records[0],
            env.cpl_sb.records[1])
    ));
    void'(ut_dv_report::check(
        max_inflight0 <= 1,
        $sformatf(
            "%s: ch0 with RD_CREDITS 0 (stored 1) had %0d read bursts in flight",
            name,
            max_inflight0)
    ));
    env.end_check();
    // ---------------------------------------------------------------- S2MM
    for (int c = 0; c < 2; c++) begin
      env.sw.abort(c);
      expect_stopped(c);
      env.flush_chan(c);
    end
    env.sink.set_always();
    env.mcfg.wr_latency   = 30;
    env.mcfg.aw_stall_pct = 20;
    env.mcfg.w_stall_pct  = 10;
    env.sw.setup_chan(0, 4, 1'b1, 0, 1, 1'b0, -1, 0, DIR_S2MM);
    expect_reg(env.sw.ch_reg(0, CH_QOS), ut_model::qos_readback(
               qos_val(0, 1, 1'b0, LBUF_SLOTS - LAT_SLOTS, 0)),
               "ch0 QOS after its setup with WR_CREDITS 0");
    env.sw.start(0);
    open_s2mm(1, 4);
    for (int c = 0; c < 2; c++) begin
      for (int i = 0; i < 6; i++) begin
        post_rx(c, dst_base(c) + 64'h1_0000 * 64'(i + 1) + rng.range(0, 64'(DATA_BYTES - 1)),
                rng.range(1, 64'(3 * BURST_BYTES)), e);
      end
      env.sw.ring(c);
    end
    // packets for both channels queued at once: the source interleaves them per packet
    fill_posted(0, rng, 2 * BURST_BYTES);
    fill_posted(1, rng, 2 * BURST_BYTES);
    wait_src_idle(100000);
    wait_all(100000, "S2MM with WR_CREDITS 0 beside a channel with the default credits");
    ut_dv_report::info($sformatf(
                       "%s: S2MM: ch0 (WR_CREDITS 0) %0d records, ch1 %0d",
                       name,
                       env.cpl_sb.records[0],
                       env.cpl_sb.records[1]
                       ));
    void'(ut_dv_report::check(
        env.cpl_sb.records[0] == 6 && env.cpl_sb.records[1] == 6,
        $sformatf(
            "%s: S2MM records %0d and %0d, expected 6 each",
            name,
            env.cpl_sb.records[0],
            env.cpl_sb.records[1])
    ));
    finish_and_check(50000);
  endtask
endclass
