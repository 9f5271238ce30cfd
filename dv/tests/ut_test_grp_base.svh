// ut_test_grp_base: common frame of the channel-group tests (Registers, "Channel groups").
// The group map is set through GRP_MAP0/1 and GRP_EN with the driver's reference model of
// the map (ut_grp_map: local numbers, NCH, the reassignment rule); channels are driven
// through their group's page (ut_sw_driver::vf_*) once routed. Helpers: assign a list of
// channels to groups and check the read-back, expected register values by class, and an
// access that must complete with or without PSLVERR and read a given value.
virtual class ut_test_grp_base extends ut_test_base;
  bit main_cfg;

  function new(ut_env env, string name);
    super.new(env, name);
    main_cfg = (CFG_NAME == "chiplet-io");
  endfunction

  // Put channel chs[i] into group grps[i] (MEMBER = 1) and check each map register's
  // read-back against the model; then enable the groups of en_g.
  task grp_setup(int chs[$], int grps[$], int en_g[$]);
    logic [31:0] rb;
    foreach (chs[i]) begin
      env.sw.grp_assign(chs[i], grps[i], 1'b1, rb);
      void'(ut_dv_report::check(
          rb == env.sw.grp.map_value(
              chs[i] / 8
          ),
          $sformatf(
              "%s: GRP_MAP%0d reads 0x%08h after ch%0d to group %0d, expected 0x%08h",
              name,
              chs[i] / 8,
              rb,
              chs[i],
              grps[i],
              env.sw.grp.map_value(
                  chs[i] / 8
              ))
      ));
    end
    foreach (en_g[i]) env.sw.grp_enable(en_g[i], 1'b1);
    expect_reg(REG_GRP_EN, env.sw.grp.en_value(), "GRP_EN");
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expect_reg(env.sw.grp_reg(g, GP_GINFO), env.sw.grp.ginfo(g), $sformatf("GINFO of group %0d", g
                 ));
    end
  endtask

  // An access of addr: PSLVERR as expected, and a read returns exp_rd (coverage: register
  // class cls, result PSLVERR or read zero).
  task access_rule(logic [15:0] addr, bit err, logic [31:0] exp_rd, string what, int cls = 0);
    logic [31:0] v;
    env.apb.read(addr, v, err);
    env.cov.sample_grp(cls, err ? 2 : 1);
    void'(ut_dv_report::check(
        v == exp_rd,
        $sformatf(
            "%s: %s: read of 0x%04h gave 0x%08h, expected 0x%08h (PSLVERR %0d)",
            name,
            what,
            addr,
            v,
            exp_rd,
            err)
    ));
  endtask

  // Channel-page RW registers used by the isolation checks: offset, bits that read back.
  static function void rw_regs(ref logic [7:0] off[$], ref logic [31:0] mask[$]);
    logic [31:0] hi;
    hi = (ADDR_W > 32) ? ((32'h1 << (ADDR_W - 32)) - 1) : 32'h0;
    off = '{
        CH_AXI_ATTR,
        CH_RING_BASE_LO,
        CH_RING_BASE_HI,
        CH_CPL_BASE_LO,
        CH_CPL_BASE_HI,
        CH_IRQ_CTRL,
        CH_MSI_ADDR_LO,
        CH_MSI_ADDR_HI,
        CH_MSI_DATA,
        CH_RATE,
        CH_RATE_CTRL
    };
    mask = '{
        32'h0000_0F7F,
        32'hFFFF_FFC0,
        hi,
        32'hFFFF_FFF0,
        hi,
        32'hFFFF_FF03,
        32'hFFFF_FFFC,
        hi,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'h0000_0001
    };
  endfunction

  // A value distinct per channel, register and round.
  static function logic [31:0] pattern(int c, int k, int round);
    logic [31:0] v;
    v = 32'h9E37_79B9 * 32'(c * 64 + k * 4 + round + 1);
    return v ^ (v >> 13);
  endfunction
endclass
