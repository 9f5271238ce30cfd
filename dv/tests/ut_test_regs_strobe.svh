// regs_strobe: APB byte strobes, a clamped field and the counters with MSI writes.
// BATCH (SIZE in byte 0, TIMEOUT in bytes 2 and 3) and a channel's RING_BASE_LO are written
// with one strobe bit at a time: only the strobed byte changes (bytes without a field read
// 0). BURST.MAX_RD_LOG2 written above log2(BURST_BEATS) stores log2(BURST_BEATS) (it can
// only be exceeded in link-bringup, where the field is wider than its range). A channel
// with MSI on and a coalescing count of 1 moves 3 IRQ-flagged descriptors: CNT_DESC and
// CNT_BYTES count the records only (the MSI writes on the same port are not records), as
// the model predicts the bytes.
class ut_test_regs_strobe extends ut_test_base;
  function new(ut_env env);
    super.new(env, "regs_strobe");
    watchdog_cycles = 100000;
  endfunction

  virtual task body();
    ut_exp_desc             e;
    logic            [31:0] v;
    logic            [31:0] burst0;
    longint unsigned        bytes;
    int                     lg;
    int                     rd_exp;
    bit                     ok;
    // ------------------------------------------------ BATCH, one strobe at a time
    env.apb.write(REG_BATCH, 32'h0040_0001);
    expect_reg(REG_BATCH, 32'h0040_0001, "BATCH after a full write");
    env.apb.write(REG_BATCH, 32'hAABB_CC05, 1'b0, 4'b0100);
    expect_reg(REG_BATCH, 32'h00BB_0001, "BATCH after PSTRB 0100");
    env.apb.write(REG_BATCH, 32'h12FF_FFFF, 1'b0, 4'b1000);
    expect_reg(REG_BATCH, 32'h12BB_0001, "BATCH after PSTRB 1000");
    env.apb.write(REG_BATCH, 32'h0000_0705, 1'b0, 4'b0010);
    expect_reg(REG_BATCH, 32'h12BB_0001, "BATCH after PSTRB 0010 (no field in byte 1)");
    env.apb.write(REG_BATCH, 32'hFFFF_FF03, 1'b0, 4'b0001);
    expect_reg(REG_BATCH, 32'h12BB_0003, "BATCH after PSTRB 0001");
    env.apb.write(REG_BATCH, 32'h0040_0001);
    // ------------------------------------------------ RING_BASE_LO of a stopped channel
    env.apb.write(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h1234_5640);
    expect_reg(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h1234_5640, "RING_BASE_LO full write");
    env.apb.write(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'hFFFF_FFC0, 1'b0, 4'b0001);
    expect_reg(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h1234_56C0, "RING_BASE_LO after PSTRB 0001");
    env.apb.write(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h0000_9900, 1'b0, 4'b0010);
    expect_reg(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h1234_99C0, "RING_BASE_LO after PSTRB 0010");
    env.apb.write(env.sw.ch_reg(1, CH_RING_BASE_LO), 32'h0);
    // ------------------------------------------------ BURST.MAX_RD_LOG2 clamp
    lg = $clog2(BURST_BEATS);
    env.sw.rd(REG_BURST, burst0);
    env.apb.write(REG_BURST, (burst0 & 32'hFFFF_FFFC) | 32'h3);
    rd_exp = (lg < 3) ? lg : 3;
    expect_reg(REG_BURST, 32'(rd_exp), "BURST.MAX_RD_LOG2 after a write of 3", 32'h3);
    env.apb.write(REG_BURST, burst0 & 32'hFFFF_FFFC);
    expect_reg(REG_BURST, 32'h0, "BURST.MAX_RD_LOG2 after a write of 0", 32'h3);
    env.apb.write(REG_BURST, burst0);
    expect_reg(REG_BURST, burst0, "BURST restored");
    // ------------------------------------------------ counters with MSI writes
    env.sw.setup_chan(0, 5);
    env.sw.setup_irq(0, 1'b1, 1'b1, 1, 0, 32'h5EED_0001);
    env.sw.start(0);
    bytes = 0;
    for (int i = 0; i < 3; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(3 * i), 64'(DATA_BYTES + 17 * i + 1), 1'b1,
             1'b1, 1'b1, e);
      bytes += e.rec_bytes;
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    env.wait_cycles(100);
    void'(ut_dv_report::check(ok, $sformatf("%s: the transfers did not complete", name)));
    void'(ut_dv_report::check(
        env.irq_sb.msi_seen[0] == 3,
        $sformatf(
            "%s: %0d MSI writes, expected 3", name, env.irq_sb.msi_seen[0])
    ));
    expect_reg(env.sw.ch_reg(0, CH_CNT_DESC), 32'd3, "CNT_DESC with MSI writes");
    expect_reg(env.sw.ch_reg(0, CH_CNT_BYTES_LO), bytes[31:0], "CNT_BYTES_LO with MSI writes");
    finish_and_check(20000);
  endtask
endclass
