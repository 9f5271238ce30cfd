// cov_msi_turn: MSI writes of one channel waiting while record bursts of another channel
// are issued on the descriptor port. Two channels (MM2S), COAL_COUNT 1 and MSI on, each
// with 12 IRQ-flagged descriptors of one to three bursts posted at once; the descriptor
// port stalls 60 % of its AW and W cycles and answers after 20 cycles, so records and MSI
// writes of both channels queue behind each other. Expected: one MSI per flagged record,
// each to its channel's MSI_ADDR after the B of the record it covers (interrupt
// scoreboard, the model's count), every record in descriptor order (completion
// scoreboard), every egress byte (egress scoreboard).
class ut_test_cov_msi_turn extends ut_test_base;
  function new(ut_env env);
    super.new(env, "cov_msi_turn");
    watchdog_cycles = 300000;
  endfunction

  virtual task body();
    ut_rng      rng;
    ut_exp_desc e;
    int         nch;
    rng                   = new(env.seed, 3131);
    nch                   = (NUM_CH < 2) ? NUM_CH : 2;
    env.dcfg.aw_stall_pct = 60;
    env.dcfg.w_stall_pct  = 60;
    env.dcfg.wr_latency   = 20;
    for (int c = 0; c < nch; c++) begin
      env.sw.setup_chan(c, 5);
      env.sw.setup_irq(c, 1'b1, 1'b1, 1, 0, 32'h5100_0000 | 32'(c));
      env.sw.start(c);
    end
    for (int i = 0; i < 12; i++) begin
      for (int c = 0; c < nch; c++) begin
        post1e(c, data_base(c) + 64'(i) * 64'h1000 + rng.range(0, 64'(DATA_BYTES - 1)), rng.range(
               1, 3 * 64'(BURST_BYTES)), 1'b1, 1'b1, 1'b1, e);
      end
    end
    for (int c = 0; c < nch; c++) env.sw.ring(c);
    finish_and_check(200000);
    for (int c = 0; c < nch; c++) begin
      void'(ut_dv_report::check(
          env.irq_sb.msi_seen[c] == 12 && env.model.ch[c].msi_expected == 12,
          $sformatf(
              "%s: ch%0d: %0d MSI writes, expected 12 (model %0d)",
              name,
              c,
              env.irq_sb.msi_seen[c],
              env.model.ch[c].msi_expected)
      ));
    end
  endtask
endclass
