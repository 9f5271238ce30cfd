// rate_regs: the rate-regulator registers (Registers, channel page 0x68 to 0x7C and "Rate
// regulator registers"). Reset values of every channel (RATE_CTRL 0, RATE DATA_BYTES bytes
// per cycle, RATE_DEPTH 4,096, counters 0); RW read-back (RATE_CTRL bits other than EN read
// 0, DEPTH bits 31:20 read 0, RATE all 32 bits), byte strobes, a DEPTH below BURST_BYTES
// stored as BURST_BYTES, counters RO. RATE = 0 with EN = 1: a channel with a depth of four
// bursts makes exactly four full bursts and then none (the bucket is empty), CNT_RATE_HELD
// counts while it waits, an abort still completes; GCTRL.CNT_CLEAR clears both rate
// counters. EN shadowed: EN written 1 while the channel runs does not regulate it (eight
// bursts at RATE = 0 all go), reads back 1 at once, and regulates it after STOPPED and a new
// start (RATE = 0 again: only the depth's four bursts).
class ut_test_rate_regs extends ut_test_rate_base;
  function new(ut_env env);
    super.new(env, "rate_regs");
    watchdog_cycles = 400000;
  endfunction

  // Post k one-burst packets on channel c from offset off and ring.
  local task post_bursts(int c, int k, int off);
    ut_exp_desc e;
    for (int i = 0; i < k; i++) begin
      post1e(c, data_base(c) + 64'(off + i) * 64'h1000, 64'(BURST_BYTES), 1'b1, 1'b1, 1'b0, e);
      obs.add_src(c, data_base(c) + 64'(off + i) * 64'h1000, 64'(BURST_BYTES));
    end
    env.sw.ring(c);
  endtask

  virtual task body();
    logic            [31:0] v;
    longint unsigned        bytes;
    longint unsigned        held;
    int                     nb;
    rate_attach();
    // reset values
    for (int c = 0; c < NUM_CH; c++) begin
      expect_reg(env.sw.ch_reg(c, CH_RATE_CTRL), 32'h0, $sformatf("ch%0d RATE_CTRL at reset", c));
      expect_reg(env.sw.ch_reg(c, CH_RATE), 32'(DATA_BYTES) << 20, $sformatf(
                 "ch%0d RATE at reset", c));
      expect_reg(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'h0000_1000, $sformatf(
                 "ch%0d RATE_DEPTH at reset", c));
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_LO), 32'h0, "CNT_RATE_BYTES_LO at reset");
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_HI), 32'h0, "CNT_RATE_BYTES_HI at reset");
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_HELD), 32'h0, "CNT_RATE_HELD at reset");
    end
    // read-back, strobes, depth rule, RO counters (channel NUM_CH - 1)
    begin
      int c;
      c = NUM_CH - 1;
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_CTRL), 32'hFFFF_FFFF);
      expect_reg(env.sw.ch_reg(c, CH_RATE_CTRL), 32'h1, "RATE_CTRL written all ones");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_CTRL), 32'h0);
      env.sw.wr(env.sw.ch_reg(c, CH_RATE), 32'h1234_5678);
      expect_reg(env.sw.ch_reg(c, CH_RATE), 32'h1234_5678, "RATE");
      env.apb.write(env.sw.ch_reg(c, CH_RATE), 32'hAABB_CCDD, 1'b0, 4'b0100);
      expect_reg(env.sw.ch_reg(c, CH_RATE), 32'h12BB_5678, "RATE after a byte-2 write");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'hFFFF_FFFF);
      expect_reg(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'h000F_FFFF, "RATE_DEPTH written all ones");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'(BURST_BYTES - 1));
      expect_reg(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'(BURST_BYTES),
                 "RATE_DEPTH written BURST_BYTES - 1");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'h0);
      expect_reg(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'(BURST_BYTES), "RATE_DEPTH written 0");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'(BURST_BYTES + 1));
      expect_reg(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'(BURST_BYTES + 1),
                 "RATE_DEPTH written BURST_BYTES + 1");
      env.sw.wr(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_LO), 32'h1234_5678);
      env.sw.wr(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_HI), 32'h1234_5678);
      env.sw.wr(env.sw.ch_reg(c, CH_CNT_RATE_HELD), 32'h1234_5678);
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_LO), 32'h0, "CNT_RATE_BYTES_LO written");
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_BYTES_HI), 32'h0, "CNT_RATE_BYTES_HI written");
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_HELD), 32'h0, "CNT_RATE_HELD written");
      env.sw.wr(env.sw.ch_reg(c, CH_RATE), 32'(DATA_BYTES) << 20);
      env.sw.wr(env.sw.ch_reg(c, CH_RATE_DEPTH), 32'h1000);
    end
    // RATE = 0, depth of four bursts: four bursts, then none
    env.mcfg.rd_latency = 8;
    env.sw.setup_chan(0, 5);
    env.sw.rate_setup(0, 32'h0, 4 * BURST_BYTES, 1'b1);
    env.sw.start(0);
    post_bursts(0, 8, 0);
    env.wait_cycles(4000);
    env.cov.sample_rate(1, 1'b0);
    nb = obs.rd_cycle[0].size();
    void'(ut_dv_report::check(
        nb == 4, $sformatf("%s: RATE = 0, depth of 4 bursts: %0d bursts, expected 4", name, nb)
    ));
    env.sw.rate_counters(0, bytes, held);
    void'(ut_dv_report::check(
        bytes == 64'(4 * BURST_BYTES) && held > 3000,
        $sformatf(
            {
              "%s: RATE = 0: CNT_RATE_BYTES %0d (expected %0d), CNT_RATE_HELD %0d (expected ",
              "over 3000 of the 4000 cycles waited)"
            },
            name,
            bytes,
            4 * BURST_BYTES,
            held)
    ));
    abort_and_restart(0);
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.wr(REG_GCTRL, (32'h1 << GCTRL_LEVEL_IRQ_EN) | (32'h1 << GCTRL_CNT_CLEAR));
    env.wait_cycles(8);
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_BYTES_LO), 32'h0, "CNT_RATE_BYTES_LO after CNT_CLEAR");
    expect_reg(env.sw.ch_reg(0, CH_CNT_RATE_HELD), 32'h0, "CNT_RATE_HELD after CNT_CLEAR");
    // EN shadowed: written while running, it takes effect at the next start
    obs.clear();
    if (NUM_CH > 1) begin
      env.sw.setup_chan(1, 5);
      env.sw.rate_setup(1, 32'h0, 4 * BURST_BYTES, 1'b0);
      env.sw.start(1);
      env.sw.wr(env.sw.ch_reg(1, CH_RATE_CTRL), 32'h1);
      expect_reg(env.sw.ch_reg(1, CH_RATE_CTRL), 32'h1, "RATE_CTRL written while running");
      post_bursts(1, 8, 0);
      finish_and_check(20000);
      void'(ut_dv_report::check(
          obs.rd_cycle[1].size() == 8,
          $sformatf(
              "%s: EN written 1 while running regulated the channel: %0d of 8 bursts",
              name,
              obs.rd_cycle[1].size())
      ));
      env.sw.halt(1);
      expect_stopped(1);
      env.wait_cycles(20);
      env.sw.start(1);
      post_bursts(1, 8, 8);
      env.wait_cycles(4000);
      void'(ut_dv_report::check(
          obs.rd_cycle[1].size() == 12,
          $sformatf(
              "%s: after STOPPED and a start with EN = 1 and RATE = 0: %0d bursts, expected 8 + 4",
              name,
              obs.rd_cycle[1].size())
      ));
      abort_and_restart(1);
    end
    finish_and_check(20000);
  endtask
endclass
