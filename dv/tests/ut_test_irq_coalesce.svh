// irq_coalesce: interrupt coalescing by count and by timer, the MSI write and the level line.
// By count (COAL_COUNT 3, timer off): 9 IRQ-flagged descriptors and 2 unflagged give 3 MSI
// writes to MSI_ADDR with MSI_DATA (4 bytes, AWLEN 0), each after the B of the records it
// covers (interrupt scoreboard), and the count the model predicts. IRQ_STATUS.CPL and
// IRQ_SUMMARY are set and the level line is high; a write of 0 leaves them, a W1C write of
// 1 clears them and the line falls. By timer (COAL_COUNT 16, COAL_TIMER 400): 3 flagged
// descriptors give one MSI no earlier than 400 cycles after the B of the first record and
// at most 60 later, after the B of all three, with the new data word.
class ut_test_irq_coalesce extends ut_test_base;
  localparam int TIMER = 400;

  function new(ut_env env);
    super.new(env, "irq_coalesce");
  endfunction

  local function void msi_bursts(ref ut_axi_burst q[$]);
    q.delete();
    foreach (env.mon.desc_aw[i]) begin
      if (env.mon.desc_aw[i].addr == env.sw.default_msi_addr(0)) q.push_back(env.mon.desc_aw[i]);
    end
  endfunction

  virtual task body();
    ut_exp_desc      e;
    ut_axi_burst     q      [$];
    bit              ok;
    longint signed   gap;
    longint unsigned last_b;
    env.sw.setup_chan(0, 5);
    env.sw.setup_irq(0, 1'b1, 1'b1, 3, 0, 32'hC0A1_E5C3);
    env.sw.start(0);
    env.mon.clear();
    for (int i = 0; i < 11; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(i), 64'(DATA_BYTES * 2 + i), 1'b1, 1'b1,
             (i != 4 && i != 7), e);
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    env.wait_cycles(100);
    msi_bursts(q);
    void'(ut_dv_report::check(
        ok && q.size() == 3 && env.irq_sb.msi_seen[0] == 3 && env.model.ch[0].msi_expected == 3,
        $sformatf(
            "%s: by count: %0d MSI writes (%0d seen), expected 3 (model %0d)",
            name,
            q.size(),
            env.irq_sb.msi_seen[0],
            env.model.ch[0].msi_expected)
    ));
    foreach (q[i]) begin
      void'(ut_dv_report::check(
          q[i].len == 1 && q[i].size == 3'd2,
          $sformatf(
              "%s: MSI %0d: %0d beats, AWSIZE %0d, expected 1 beat of 4 bytes",
              name,
              i,
              q[i].len,
              q[i].size)
      ));
    end
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL, "IRQ_STATUS");
    expect_reg(REG_IRQ_SUMMARY, 32'h1, "IRQ_SUMMARY");
    void'(ut_dv_report::check(env.sys.irq === 1'b1, $sformatf("%s: level line low", name)));
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h0);
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL, "IRQ_STATUS after 0");
    env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL);
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h0, "IRQ_STATUS after W1C");
    expect_reg(REG_IRQ_SUMMARY, 32'h0, "IRQ_SUMMARY after W1C");
    env.wait_cycles(4);
    void'(ut_dv_report::check(env.sys.irq === 1'b0, $sformatf("%s: level line high", name)));
    env.end_check();
    // by timer
    env.sw.halt(0);
    expect_stopped(0);
    env.flush_chan(0);
    env.sw.setup_irq(0, 1'b1, 1'b1, 16, TIMER, 32'h7135_0002);
    env.sw.start(0);
    env.mon.clear();
    for (int i = 0; i < 3; i++) begin
      post1e(0, data_base(0) + 64'h4_0000 + 64'(i) * 64'h1000, 64'(BURST_BYTES + i), 1'b1, 1'b1,
             1'b1, e);
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    env.wait_cycles(TIMER + 200);
    msi_bursts(q);
    void'(ut_dv_report::check(
        ok && q.size() == 1 && env.irq_sb.irq_rec_burst[0].size() == 3,
        $sformatf(
            "%s: by timer: %0d MSI writes, %0d flagged records, expected 1 and 3",
            name,
            q.size(),
            env.irq_sb.irq_rec_burst[0].size())
    ));
    if (q.size() == 1 && env.irq_sb.irq_rec_burst[0].size() == 3) begin
      last_b = 0;
      foreach (env.irq_sb.irq_rec_burst[0][i]) begin
        if (env.irq_sb.irq_rec_burst[0][i].done_cycle > last_b) begin
          last_b = env.irq_sb.irq_rec_burst[0][i].done_cycle;
        end
      end
      gap = longint'(q[0].valid_cycle) - longint'(env.irq_sb.irq_rec_burst[0][0].done_cycle);
      ut_dv_report::info($sformatf("%s: timer MSI %0d cycles after the first record's B", name, gap
                         ));
      void'(ut_dv_report::check(
          gap >= TIMER && gap <= TIMER + 60 && q[0].valid_cycle > last_b,
          $sformatf(
              "%s: timer MSI %0d cycles after the first B, timer %0d", name, gap, TIMER)
      ));
    end
    expect_reg(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL, "IRQ_STATUS (timer)");
    finish_and_check(20000);
  endtask
endclass
