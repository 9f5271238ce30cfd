// grp_irq: group interrupts (Registers, "Channel groups": GIRQ_CTRL, GIRQ_CAUSE, the group
// level line irq_grp[g], GRP_IRQ_STATUS its level; MSI per channel in its sub-page). Map,
// chiplet-io: group 0 = channels 1, 4 (local 0, 1), group 1 = channel 2, channel 0 in no
// group; link-bringup: group 0 = channel 1, group 1 = channel 0. Every group channel is set
// up through its sub-page with IRQ_EN, MSI_EN (address, data per channel) and a coalescing
// count of 1. Checks, in order: an IRQ-flagged completion on local 1 of group 0 (local 0 in
// link-bringup) sets its IRQ_STATUS, GIRQ_CAUSE of group 0 reads its local bit, group 1's
// reads 0, GRP_IRQ_STATUS has bit 0 only, and the channel's MSI goes to its own address with
// its data (interrupt scoreboard); the same on group 1; IRQ_STATUS written all ones through
// group 1's sub-page clears only group 1's cause (group 0's line stays high), and the same
// write through a sub-page past group 0's channels clears nothing; GIRQ_CTRL.IRQ_EN = 0
// lowers the line with the cause still read, 1 raises it again; GCTRL.LEVEL_IRQ_EN = 0
// lowers irq but not the group line; GRP_EN off lowers the line and the group page reads 0;
// on again, GIRQ_CTRL is back at 0 (line low) until written; in chiplet-io a completion of
// channel 0 (in no group) raises irq and IRQ_SUMMARY and no group line. Where the bench has
// the lines irq_grp, each level read in GRP_IRQ_STATUS is also compared with the line.
class ut_test_grp_irq extends ut_test_grp_base;
  function new(ut_env env);
    super.new(env, "grp_irq");
    watchdog_cycles = 400000;
  endfunction

  // GRP_IRQ_STATUS equals exp (and the lines, where the bench sees them).
  local task lines(logic [31:0] exp, string what);
    logic [31:0] v;
    env.wait_cycles(4);
    env.sw.rd(REG_GRP_IRQ_STATUS, v);
    void'(ut_dv_report::check(
        v == exp, $sformatf("%s: %s: GRP_IRQ_STATUS 0x%08h, expected 0x%08h", name, what, v, exp)
    ));
    void'(ut_dv_report::check(
        32'(env.sys.irq_grp) == exp,
        $sformatf(
            "%s: %s: irq_grp lines 0x%02h, expected 0x%08h", name, what, env.sys.irq_grp, exp)
    ));
  endtask

  // One IRQ-flagged MM2S packet on channel c (through vreg); wait for its record.
  local task irq_packet(int c);
    ut_exp_desc e;
    ut_desc     d;
    d = ut_desc::make(
        data_base(
            c
        ) + 64'(env.sw.posted[c]) * 64'h1000,
        64'(BURST_BYTES + 3),
        1'b1,
        1'b1,
        32'hD000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c])
    );
    d.irq = 1'b1;
    env.sw.vf_post(c, d, e);
    env.sw.vf_ring(c);
    expect_records(c, env.sw.posted[c], 40000);
    env.wait_cycles(8);
  endtask

  virtual task body();
    int          chs [$];
    int          grps[$];
    int          c0;
    int          l0;
    int          c1;
    logic [31:0] v;
    if (main_cfg) begin
      chs  = '{1, 4, 2};
      grps = '{0, 0, 1};
    end else begin
      chs  = '{1, 0};
      grps = '{0, 1};
    end
    grp_setup(chs, grps, '{0, 1});
    foreach (chs[i]) begin
      env.sw.vf_route[chs[i]] = 1'b1;
      env.sw.vf_setup_chan(chs[i], 4);
      env.sw.vf_setup_irq(chs[i], 1'b1, 1'b1, 1, 32'h5A00_0000 | 32'(chs[i]));
      env.sw.vf_start(chs[i]);
    end
    env.sw.wr(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h1 << GIRQ_CTRL_IRQ_EN);
    env.sw.wr(env.sw.grp_reg(1, GP_GIRQ_CTRL), 32'h1 << GIRQ_CTRL_IRQ_EN);
    lines(32'h0, "no cause yet");
    c0 = main_cfg ? 4 : 1;
    l0 = env.sw.grp.local_of(c0);
    c1 = main_cfg ? 2 : 0;
    // group 0's channel
    irq_packet(c0);
    expect_reg(env.sw.vreg(c0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL,
               "IRQ_STATUS in the sub-page");
    expect_reg(env.sw.grp_reg(0, GP_GIRQ_CAUSE), 32'h1 << l0, "GIRQ_CAUSE of group 0");
    expect_reg(env.sw.grp_reg(1, GP_GIRQ_CAUSE), 32'h0, "GIRQ_CAUSE of group 1");
    lines(32'h1, "group 0's channel completed");
    // group 1's channel
    irq_packet(c1);
    expect_reg(env.sw.grp_reg(1, GP_GIRQ_CAUSE), 32'h1, "GIRQ_CAUSE of group 1");
    lines(32'h3, "both groups' channels completed");
    // RW1C through group 1's page clears group 1 only
    env.sw.wr(env.sw.grp_ch_reg(1, 0, CH_IRQ_STATUS), 32'hFFFF_FFFF);
    env.cov.sample_grp(2, 0);
    lines(32'h1, "group 1's cause cleared through its page");
    expect_reg(env.sw.grp_reg(0, GP_GIRQ_CAUSE), 32'h1 << l0,
               "GIRQ_CAUSE of group 0 after group 1's clear");
    expect_reg(env.sw.ch_reg(c0, CH_IRQ_STATUS), 32'h1 << IRQ_STATUS_CPL,
               "IRQ_STATUS of group 0's channel");
    env.sw.wr(env.sw.grp_ch_reg(0, env.sw.grp.nch(0), CH_IRQ_STATUS), 32'hFFFF_FFFF);
    env.cov.sample_grp(2, 1);
    lines(32'h1, "IRQ_STATUS written past group 0's channels");
    // IRQ_EN gates the line, not the cause
    env.sw.wr(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h0);
    lines(32'h0, "GIRQ_CTRL.IRQ_EN = 0");
    expect_reg(env.sw.grp_reg(0, GP_GIRQ_CAUSE), 32'h1 << l0, "GIRQ_CAUSE with IRQ_EN = 0");
    env.sw.wr(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h1 << GIRQ_CTRL_IRQ_EN);
    lines(32'h1, "GIRQ_CTRL.IRQ_EN = 1 again");
    // GCTRL.LEVEL_IRQ_EN gates irq only
    env.sw.wr(REG_GCTRL, 32'h0);
    env.wait_cycles(4);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b0, $sformatf("%s: irq high with LEVEL_IRQ_EN = 0", name)
    ));
    lines(32'h1, "GCTRL.LEVEL_IRQ_EN = 0");
    env.sw.wr(REG_GCTRL, 32'h1 << GCTRL_LEVEL_IRQ_EN);
    env.wait_cycles(4);
    void'(ut_dv_report::check(
        env.sys.irq === 1'b1, $sformatf("%s: irq low with a cause pending", name)
    ));
    // GRP_EN off: line low, page reads 0; on again: GIRQ_CTRL at reset
    env.sw.grp_enable(0, 1'b0);
    lines(32'h0, "group 0 disabled");
    access_rule(env.sw.grp_reg(0, GP_GIRQ_CAUSE), 1'b0, 32'h0, "GIRQ_CAUSE of a disabled group", 5);
    env.sw.grp_enable(0, 1'b1);
    lines(32'h0, "group 0 enabled again, GIRQ_CTRL at reset");
    expect_reg(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h0,
               "GIRQ_CTRL after the group was enabled again");
    env.sw.wr(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h1 << GIRQ_CTRL_IRQ_EN);
    lines(32'h1, "GIRQ_CTRL written again");
    // clear through group 0's page: all lines low
    env.sw.wr(env.sw.vreg(c0, CH_IRQ_STATUS), 32'hFFFF_FFFF);
    lines(32'h0, "group 0's cause cleared");
    // a channel in no group
    if (main_cfg) begin
      env.sw.setup_chan(0, 4);
      env.sw.setup_irq(0, 1'b1, 1'b0);
      env.sw.start(0);
      irq_packet(0);
      expect_reg(REG_IRQ_SUMMARY, 32'h1, "IRQ_SUMMARY with channel 0's cause");
      void'(ut_dv_report::check(
          env.sys.irq === 1'b1, $sformatf("%s: irq low with channel 0's cause", name)
      ));
      lines(32'h0, "a channel in no group completed");
      env.sw.wr(env.sw.ch_reg(0, CH_IRQ_STATUS), 32'hFFFF_FFFF);
    end
    finish_and_check(40000);
  endtask
endclass
