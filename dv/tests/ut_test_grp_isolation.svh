// grp_isolation: the channel-group registers and the isolation of the group pages
// (Registers, "Channel groups", "Group page map", "Access rules of the group pages").
// Map, chiplet-io: group 0 = channels 1, 4, 9; group 1 = 2, 3; group 5 = 12; group 7
// enabled with no channel; group 2 = 6 but not enabled; the other channels in no group.
// Link-bringup: group 0 = channel 1, group 1 = channel 0.
// (a) GRP_CAP, reset values (GRP_EN, GRP_MAP0/1, GRP_IRQ_STATUS 0; every group page reads 0
//     without PSLVERR while its group is disabled), GRP_EN bits of absent groups and map
//     fields of absent channels read 0, the map read-back of every assignment, GINFO.
// (b) Access rules: group header offsets 0x010 and 0x7FC, an unmapped channel offset in a
//     sub-page, a sub-page l >= NUM_CH and the pages of absent groups and 0xC000 give
//     PSLVERR whatever the map holds; a sub-page l >= NCH and any mapped offset of a disabled
//     group read 0 without PSLVERR.
// (c) Isolation, RW class: every RW register of the channel page (QOS, AXI_ATTR, ring and
//     completion bases, IRQ_CTRL, MSI address and data, RATE, RATE_CTRL) written with a
//     distinct value through each group channel's sub-page, and through a sub-page past the
//     group's channels and a disabled group's sub-page; then every channel read at its own
//     page: only the addressed channel changed, with the written value (read-back rules of
//     the channel page), and every sub-page reads what its channel's page reads. RO class:
//     writes to STATUS, FETCH_IDX, CPL_IDX and the counters through a sub-page are
//     ignored. Global page: GCTRL, POLL_INTERVAL, CHAIN_TIMEOUT, BATCH, BURST, GRP_EN and
//     GRP_MAP0/1 unchanged by all of it. Group registers: GIRQ_CTRL of one group written
//     through its page does not change another's; a disabled group's stays 0; a group
//     disabled and enabled again reads GIRQ_CTRL 0 (held at reset).
class ut_test_grp_isolation extends ut_test_grp_base;
  localparam int NGLB = 8;

  function new(ut_env env);
    super.new(env, "grp_isolation");
    watchdog_cycles = 900000;
  endfunction

  local function void glb_regs(ref logic [15:0] a[$]);
    a = '{
        REG_GCTRL,
        REG_POLL_INTERVAL,
        REG_CHAIN_TIMEOUT,
        REG_BATCH,
        REG_BURST,
        REG_GRP_EN,
        REG_GRP_MAP0,
        REG_GRP_MAP1
    };
  endfunction

  virtual task body();
    logic [ 7:0] off   [     $];
    logic [31:0] mask  [     $];
    logic [31:0] expv  [NUM_CH] [$];
    logic [31:0] expq  [NUM_CH];
    logic [15:0] ga    [     $];
    logic [31:0] gv    [     $];
    logic [31:0] v;
    logic [31:0] w;
    logic [31:0] u;
    bit          st    [NUM_CH];
    int          chs   [     $];
    int          grps  [     $];
    int          en_g  [     $];
    int          dis_g;
    int          c;
    int          n;
    rw_regs(off, mask);
    // (a) reset values and capability
    expect_reg(REG_GRP_CAP, 32'(NUM_GROUPS), "GRP_CAP");
    expect_reg(REG_GRP_EN, 32'h0, "GRP_EN at reset");
    expect_reg(REG_GRP_MAP0, 32'h0, "GRP_MAP0 at reset");
    expect_reg(REG_GRP_MAP1, 32'h0, "GRP_MAP1 at reset");
    expect_reg(REG_GRP_IRQ_STATUS, 32'h0, "GRP_IRQ_STATUS at reset");
    for (int g = 0; g < NUM_GROUPS; g++) begin
      access_rule(env.sw.grp_reg(g, GP_GINFO), 1'b0, 32'h0, "GINFO of a disabled group", 5);
      access_rule(env.sw.grp_reg(g, GP_GIRQ_CTRL), 1'b0, 32'h0, "GIRQ_CTRL of a disabled group");
      access_rule(env.sw.grp_ch_reg(g, 0, CH_RING_SIZE), 1'b0, 32'h0,
                  "a sub-page of a disabled group");
    end
    env.sw.wr(REG_GRP_EN, 32'hFFFF_FFFF);
    expect_reg(REG_GRP_EN, (32'h1 << NUM_GROUPS) - 1, "GRP_EN written all ones");
    env.sw.wr(REG_GRP_EN, 32'h0);
    foreach (st[i]) st[i] = 1'b1;
    for (int r = 0; r < 2; r++) begin
      env.sw.grp.write_map(r, 32'hFFFF_FFFF, st);
      env.sw.wr((r == 0) ? REG_GRP_MAP0 : REG_GRP_MAP1, 32'hFFFF_FFFF);
      expect_reg((r == 0) ? REG_GRP_MAP0 : REG_GRP_MAP1, env.sw.grp.map_value(r), $sformatf(
                 "GRP_MAP%0d written all ones", r));
      env.sw.grp.write_map(r, 32'h0, st);
      env.sw.wr((r == 0) ? REG_GRP_MAP0 : REG_GRP_MAP1, 32'h0);
    end
    if (main_cfg) begin
      chs   = '{1, 4, 9, 2, 3, 12, 6};
      grps  = '{0, 0, 0, 1, 1, 5, 2};
      en_g  = '{0, 1, 5, 7};
      dis_g = 2;
    end else begin
      chs   = '{1, 0};
      grps  = '{0, 1};
      en_g  = '{0, 1};
      dis_g = -1;
    end
    grp_setup(chs, grps, en_g);
    // (b) access rules
    for (int g = 0; g < NUM_GROUPS; g++) begin
      access_rule(env.sw.grp_reg(g, 12'h010), 1'b1, 32'h0, "group header offset 0x010", 5);
      access_rule(env.sw.grp_reg(g, 12'h7FC), 1'b1, 32'h0, "group header offset 0x7FC");
      access_rule(env.sw.grp_ch_reg(g, 0, 8'h48), 1'b1, 32'h0, "sub-page offset 0x48");
      if (env.sw.grp.en[g] && env.sw.grp.nch(g) < NUM_CH) begin
        access_rule(env.sw.grp_ch_reg(g, env.sw.grp.nch(g), CH_QOS), 1'b0, 32'h0,
                    "sub-page past the group's channels");
      end
      for (int l = NUM_CH; l < 16; l++) begin
        access_rule(env.sw.grp_ch_reg(g, l, CH_QOS), 1'b1, 32'h0, "sub-page l >= NUM_CH");
      end
    end
    for (int g = NUM_GROUPS; g < 8; g++) begin
      access_rule(env.sw.grp_reg(g, GP_GINFO), 1'b1, 32'h0, "page of an absent group");
      access_rule(env.sw.grp_ch_reg(g, 0, CH_QOS), 1'b1, 32'h0, "sub-page of an absent group");
    end
    access_rule(16'hC000, 1'b1, 32'h0, "0xC000");
    access_rule(16'hFFFC, 1'b1, 32'h0, "0xFFFC");
    if (dis_g >= 0) begin
      access_rule(env.sw.grp_reg(dis_g, GP_GINFO), 1'b0, 32'h0, "GINFO of a disabled group");
      access_rule(env.sw.grp_ch_reg(dis_g, 0, CH_QOS), 1'b0, 32'h0,
                  "sub-page of a disabled group's channel");
    end
    // (c) isolation of the RW class: expected values from each channel's own page
    for (c = 0; c < NUM_CH; c++) begin
      foreach (off[k]) begin
        env.sw.rd(env.sw.ch_reg(c, off[k]), v);
        expv[c].push_back(v);
      end
      env.sw.rd(env.sw.ch_reg(c, CH_QOS), expq[c]);
    end
    glb_regs(ga);
    foreach (ga[i]) begin
      env.sw.rd(ga[i], v);
      gv.push_back(v);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      n = env.sw.grp.nch(g);
      for (int l = 0; l <= n && l < NUM_CH; l++) begin
        c = env.sw.grp.phys(g, l);
        foreach (off[k]) begin
          w = pattern(g, l * 16 + k, 0);
          env.sw.wr(env.sw.grp_ch_reg(g, l, off[k]), w);
          env.cov.sample_grp(0, (c >= 0) ? 0 : 1);
          if (c >= 0) expv[c][k] = w & mask[k];
        end
        w = pattern(g, l * 16 + 15, 1);
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_QOS), w);
        if (c >= 0) expq[c] = ut_model::qos_readback(w);
        // RO class through the sub-page
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_STATUS), 32'hFFFF_FFFF);
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_FETCH_IDX), 32'h0001_FFFF);
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_CPL_IDX), 32'h0001_FFFF);
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_CNT_DESC), 32'h1234_5678);
        env.sw.wr(env.sw.grp_ch_reg(g, l, CH_CNT_RATE_HELD), 32'h1234_5678);
        env.cov.sample_grp(1, (c >= 0) ? 0 : 1);
      end
    end
    // the rest of the channel page's read-back rules hold for the patterns written: the
    // high halves have ADDR_W - 32 bits, RATE_CTRL EN only
    for (c = 0; c < NUM_CH; c++) begin
      foreach (off[k]) begin
        env.sw.rd(env.sw.ch_reg(c, off[k]), v);
        void'(ut_dv_report::check(
            v == expv[c][k],
            $sformatf(
                "%s: ch%0d (group %0d) offset 0x%02h reads 0x%08h at its page, expected 0x%08h",
                name,
                c,
                env.sw.grp.group_of(
                    c
                ),
                off[k],
                v,
                expv[c][k])
        ));
        if (env.sw.grp.group_of(c) >= 0) begin
          env.sw.rd(env.sw.grp_ch_reg(env.sw.grp.group_of(c), env.sw.grp.local_of(c), off[k]), u);
          void'(ut_dv_report::check(
              u == v,
              $sformatf(
                  "%s: ch%0d offset 0x%02h reads 0x%08h at its sub-page, 0x%08h at its page",
                  name,
                  c,
                  off[k],
                  u,
                  v)
          ));
        end
      end
      expect_reg(env.sw.ch_reg(c, CH_QOS), expq[c], $sformatf("ch%0d QOS", c));
      expect_reg(env.sw.ch_reg(c, CH_STATUS), 32'h0000_0008, $sformatf("ch%0d STATUS", c));
      expect_reg(env.sw.ch_reg(c, CH_FETCH_IDX), 32'h0, $sformatf("ch%0d FETCH_IDX", c));
      expect_reg(env.sw.ch_reg(c, CH_CNT_DESC), 32'h0, $sformatf("ch%0d CNT_DESC", c));
      expect_reg(env.sw.ch_reg(c, CH_CNT_RATE_HELD), 32'h0, $sformatf("ch%0d CNT_RATE_HELD", c));
    end
    foreach (ga[i]) expect_reg(ga[i], gv[i], $sformatf("global register 0x%03h", ga[i]));
    // group registers
    for (int g = 0; g < NUM_GROUPS; g++) begin
      env.sw.wr(env.sw.grp_reg(g, GP_GIRQ_CTRL), 32'(g % 2 + 1));
      env.cov.sample_grp(5, env.sw.grp.en[g] ? 0 : 1);
    end
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expect_reg(env.sw.grp_reg(g, GP_GIRQ_CTRL), env.sw.grp.en[g] ? 32'(g % 2 + 1) : 32'h0,
                 $sformatf("GIRQ_CTRL of group %0d", g));
      expect_reg(env.sw.grp_reg(g, GP_GERR_LOG), 32'h0, $sformatf("GERR_LOG of group %0d", g));
      expect_reg(env.sw.grp_reg(g, GP_GIRQ_CAUSE), 32'h0, $sformatf("GIRQ_CAUSE of group %0d", g));
    end
    // a group disabled: its page reads 0, writes are ignored, its GIRQ_CTRL returns to 0
    env.sw.grp_enable(1, 1'b0);
    c = env.sw.grp.phys(1, 0);
    access_rule(env.sw.grp_reg(1, GP_GINFO), 1'b0, 32'h0, "GINFO after the group was disabled");
    c = -1;
    foreach (chs[i]) if (grps[i] == 1 && c < 0) c = chs[i];
    access_rule(env.sw.grp_ch_reg(1, 0, off[0]), 1'b0, 32'h0, "a sub-page of a group disabled");
    env.sw.wr(env.sw.grp_ch_reg(1, 0, off[0]), 32'h0000_0001);
    expect_reg(env.sw.ch_reg(c, off[0]), expv[c][0],
               "a channel of a disabled group, written through its group page");
    env.sw.grp_enable(1, 1'b1);
    expect_reg(env.sw.grp_reg(1, GP_GIRQ_CTRL), 32'h0,
               "GIRQ_CTRL after the group was disabled and enabled");
    expect_reg(env.sw.grp_reg(1, GP_GINFO), env.sw.grp.ginfo(1),
               "GINFO after the group was enabled again");
  endtask
endclass
