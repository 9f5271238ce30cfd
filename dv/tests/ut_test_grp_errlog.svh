// grp_errlog: the group error log (Registers, "Channel groups", GERR_LOG; GIRQ_CTRL.ERR_EN).
// Map, chiplet-io: group 0 = channels 1, 4 (local 0, 1), group 1 = channel 2, channel 0 in no
// group; link-bringup: group 0 = channel 1, group 1 = channel 0 (a second group-0 channel is
// not available: the steps that need one are skipped there). Errors are zero-length MM2S
// descriptors (code INTERNAL, no bus access) on channels with CONT_ON_ERR = 1, driven
// through the sub-pages. Checks: the first error of group 0 (local 1, ring slot 1; local 0,
// slot 1 in link-bringup) is logged with VALID, CODE, LCHAN and INDEX, group 1's log stays 0,
// and the channel's ERR_LOG reads the same through its sub-page and its page; a second error
// in group 0 (chiplet-io: on local 0) leaves the log unchanged; VALID cleared by RW1C keeps
// CODE, LCHAN and INDEX; group 1's error goes to group 1's log only; an error on channel 0
// (in no group, chiplet-io) is logged in no group log; after the clear, the next error of
// group 0 is logged; GIRQ_CTRL.ERR_EN = 1 drives the group line from VALID (GRP_IRQ_STATUS)
// and the clear lowers it; a disabled group's log reads 0, an error of its channel while it
// is disabled is logged nowhere, and the log is 0 when the group is enabled again.
class ut_test_grp_errlog extends ut_test_grp_base;
  function new(ut_env env);
    super.new(env, "grp_errlog");
    watchdog_cycles = 400000;
  endfunction

  // Post a good packet (good = 1) or a zero-length descriptor on channel c through vreg and
  // wait for its record; returns its ring slot.
  local task one(input int c, input bit good, output int slot);
    ut_exp_desc e;
    ut_desc     d;
    slot = env.sw.prod[c] & (env.sw.ring_entries(c) - 1);
    d = ut_desc::make(
        data_base(
            c
        ) + 64'(env.sw.posted[c]) * 64'h1000,
        good ? 64'(DATA_BYTES + 7) : 64'd0,
        1'b1,
        1'b1,
        32'hE000_0000 | (32'(c) << 20) | 32'(env.sw.posted[c])
    );
    env.sw.vf_post(c, d, e);
    env.sw.vf_ring(c);
    expect_records(c, env.sw.posted[c], 40000);
    env.wait_cycles(8);
  endtask

  static function logic [31:0] log_val(int code, int lchan, int index, bit valid);
    return (32'(index) << GERR_LOG_INDEX_LSB) | (32'(lchan) << GERR_LOG_LCHAN_LSB) |
        (32'(valid) << GERR_LOG_VALID) | 32'(code);
  endfunction

  virtual task body();
    int          chs     [$];
    int          grps    [$];
    int          ca;
    int          la;
    int          cb;
    int          slot;
    int          s_first;
    logic [31:0] v;
    logic [31:0] w;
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
      env.sw.vf_setup_chan(chs[i], 4, 1'b1);
      env.sw.vf_start(chs[i]);
    end
    ca = main_cfg ? 4 : 1;
    la = env.sw.grp.local_of(ca);
    cb = main_cfg ? 2 : 0;
    // first error of group 0
    one(ca, 1'b1, slot);
    one(ca, 1'b0, s_first);
    expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, s_first, 1'b1),
               "GERR_LOG of group 0");
    expect_reg(env.sw.grp_reg(1, GP_GERR_LOG), 32'h0, "GERR_LOG of group 1");
    env.sw.rd(env.sw.ch_reg(ca, CH_ERR_LOG), v);
    expect_reg(env.sw.vreg(ca, CH_ERR_LOG), v, "ERR_LOG through the sub-page");
    void'(ut_dv_report::check(
        v[8] && v[3:0] == 4'(ERR_INTERNAL) && v[31:16] == 16'(s_first),
        $sformatf(
            "%s: ch%0d ERR_LOG 0x%08h", name, ca, v)
    ));
    // a second error in group 0 leaves the log
    if (main_cfg) begin
      one(1, 1'b0, slot);
      expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, s_first, 1'b1),
                 "GERR_LOG of group 0 after a second error");
    end
    // clear VALID
    env.sw.wr(env.sw.grp_reg(0, GP_GERR_LOG), 32'h1 << GERR_LOG_VALID);
    env.cov.sample_grp(2, 0);
    expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, s_first, 1'b0),
               "GERR_LOG of group 0 after VALID was cleared");
    // group 1's error: group 1's log only
    one(cb, 1'b0, slot);
    expect_reg(env.sw.grp_reg(1, GP_GERR_LOG), log_val(ERR_INTERNAL, 0, slot, 1'b1),
               "GERR_LOG of group 1");
    expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, s_first, 1'b0),
               "GERR_LOG of group 0 after group 1's error");
    // a channel in no group: no group log changes
    if (main_cfg) begin
      env.sw.rd(env.sw.grp_reg(1, GP_GERR_LOG), w);
      env.sw.setup_chan(0, 4);
      env.sw.start(0);
      one(0, 1'b0, slot);
      expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, s_first, 1'b0),
                 "GERR_LOG of group 0 after an error of a channel in no group");
      expect_reg(env.sw.grp_reg(1, GP_GERR_LOG), w,
                 "GERR_LOG of group 1 after an error of a channel in no group");
    end
    // the next error of group 0 after the clear; ERR_EN drives the line
    one(ca, 1'b0, slot);
    expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), log_val(ERR_INTERNAL, la, slot, 1'b1),
               "GERR_LOG of group 0, the error after the clear");
    env.sw.wr(env.sw.grp_reg(0, GP_GIRQ_CTRL), 32'h1 << GIRQ_CTRL_ERR_EN);
    env.wait_cycles(4);
    env.sw.rd(REG_GRP_IRQ_STATUS, v);
    void'(ut_dv_report::check(
        v[0] == 1'b1, $sformatf("%s: GRP_IRQ_STATUS 0x%08h with ERR_EN and VALID", name, v)
    ));
    env.sw.wr(env.sw.grp_reg(0, GP_GERR_LOG), 32'h1 << GERR_LOG_VALID);
    env.wait_cycles(4);
    env.sw.rd(REG_GRP_IRQ_STATUS, v);
    void'(ut_dv_report::check(
        v[0] == 1'b0, $sformatf("%s: GRP_IRQ_STATUS 0x%08h after VALID was cleared", name, v)
    ));
    // a disabled group: reads 0, logs nothing, and is at reset when enabled again
    env.sw.rd(env.sw.grp_reg(0, GP_GERR_LOG), w);
    env.sw.grp_enable(1, 1'b0);
    access_rule(env.sw.grp_reg(1, GP_GERR_LOG), 1'b0, 32'h0, "GERR_LOG of a disabled group", 5);
    env.sw.vf_route[cb] = 1'b0;
    one(cb, 1'b0, slot);
    env.sw.grp_enable(1, 1'b1);
    expect_reg(env.sw.grp_reg(1, GP_GERR_LOG), 32'h0,
               "GERR_LOG of group 1 after an error while it was disabled");
    expect_reg(env.sw.grp_reg(0, GP_GERR_LOG), w,
               "GERR_LOG of group 0 after an error of a disabled group's channel");
    finish_and_check(40000);
  endtask
endclass
