// mm2s_irq: interrupts of MM2S completions. Channel 0 coalesces by count (3) with MSI on:
// one MSI write of its data word per three IRQ-flagged records, each after the B of the
// record that completes its group; IRQ_STATUS.CPL is set and the level line rises (IRQ_EN
// and GCTRL.LEVEL_IRQ_EN); clearing IRQ_STATUS drops the line. The last channel has IRQ_EN
// and MSI off: no MSI write, its status bit does not raise the line.
class ut_test_mm2s_irq extends ut_test_base;
  function new(ut_env env);
    super.new(env, "mm2s_irq");
    watchdog_cycles = 200000;
  endfunction

  virtual task body();
    logic [31:0] v;
    int          lc;
    lc = NUM_CH - 1;
    env.sw.setup_chan(0, 4, 1'b1);
    env.sw.setup_irq(0, 1'b1, 1'b1, 3, 0, 32'hC0DE_0000);
    env.sw.start(0);
    env.sw.setup_chan(lc, 4, 1'b1);
    env.sw.setup_irq(lc, 1'b0, 1'b0, 1, 0, 32'hBAD0_0000);
    env.sw.start(lc);
    env.wait_cycles(20);
    void'(ut_dv_report::check(env.sys.irq === 1'b0, "mm2s_irq: irq line high at start"));
    for (int i = 0; i < 10; i++) begin
      post1(0, data_base(0) + 64'(i) * 64'h100, 64'(DATA_BYTES + i), 1'b1, 1'b1, i != 4);
      post1(lc, data_base(lc) + 64'(i) * 64'h100, 64'd9, 1'b1, 1'b1, 1'b1);
    end
    env.sw.ring(0);
    env.sw.ring(lc);
    finish_and_check(100000);
    void'(ut_dv_report::check(
        env.irq_sb.msi_seen[0] == 3 && env.irq_sb.msi_seen[lc] == 0,
        $sformatf(
            "mm2s_irq: %0d and %0d MSI writes, expected 3 and 0",
            env.irq_sb.msi_seen[0],
            env.irq_sb.msi_seen[lc])
    ));
    env.sw.rd(env.sw.ch_reg(0, CH_IRQ_STATUS), v);
    void'(ut_dv_report::check(v[IRQ_STATUS_CPL], $sformatf("mm2s_irq: IRQ_STATUS 0x%08h", v)));
    env.sw.rd(REG_IRQ_SUMMARY, v);
    void'(ut_dv_report::check(v == 32'h1, $sformatf("mm2s_irq: IRQ_SUMMARY 0x%08h", v)));
    void'(ut_dv_report::check(env.sys.irq === 1'b1, "mm2s_irq: irq line low"));
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL);
    env.wait_cycles(10);
    void'(ut_dv_report::check(env.sys.irq === 1'b0, "mm2s_irq: irq line still high"));
  endtask
endclass
