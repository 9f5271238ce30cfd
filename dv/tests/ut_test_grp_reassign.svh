// grp_reassign: moving channels between groups (Registers, GRP_MAP0/1 "Reassignment": the
// field of a channel whose STATE is not STOPPED ignores the write and reads back its value;
// the other fields of the same write take it; no PSLVERR; local numbers follow the map) and
// control requests through a group page (W1P class). Link-bringup and chiplet-io: group 0 =
// channel 1, group 1 = channel 0 at first (chiplet-io also: channel 3 in group 1, channel 5 in
// group 0). Checks: (a) channel 1 RUNNING (started through its sub-page, no work): one write
// of GRP_MAP0 that moves channel 1 to group 1 and channel 0 (STOPPED) to group 0 moves
// channel 0 only (read-back, GINFO of both groups, the model's rule); (b) channel 1 in ERROR
// (CONT_ON_ERR = 0, a zero-length descriptor): the move is refused again; an ABORT written
// through its sub-page ends in STOPPED (the STOPPED state read through the sub-page) and the
// move is then taken; the local numbers follow (channel 1 is reached at its new group's
// sub-page, its old sub-page reaches the channel now at that number or reads 0); (c) W1P
// through a group page: while channel 0 runs MM2S traffic through its group page, channel 1
// (another group) is started through its own page and aborted through it: channel 1 stops,
// channel 0's traffic completes (scoreboards) and its STATUS stays RUNNING.
class ut_test_grp_reassign extends ut_test_grp_base;
  function new(ut_env env);
    super.new(env, "grp_reassign");
    watchdog_cycles = 400000;
  endfunction

  // Write GRP_MAP0 moving a to group ga and b to group gb in one write; the model applies
  // the rule; the read-back must equal the model.
  local task move2(int a, int ga, int b, int gb, string what);
    bit          st [NUM_CH];
    logic [31:0] v;
    logic [31:0] rb;
    logic [31:0] v0;
    env.sw.stopped_all(st);
    v0        = env.sw.grp.map_value(0);
    v         = v0;
    v[4*a+:4] = {1'b1, 3'(ga)};
    v[4*b+:4] = {1'b1, 3'(gb)};
    env.sw.grp.write_map(0, v, st);
    env.sw.wr(REG_GRP_MAP0, v);
    env.sw.rd(REG_GRP_MAP0, rb);
    if (!st[a]) env.cov.sample_reassign(1'b1);
    if (st[b]) env.cov.sample_reassign(1'b0);
    void'(ut_dv_report::check(
        rb == env.sw.grp.map_value(
            0
        ),
        $sformatf(
            {
              "%s: %s: GRP_MAP0 reads 0x%08h after writing 0x%08h, expected 0x%08h (ch%0d %s, ",
              "ch%0d %s)"
            },
            name,
            what,
            rb,
            v,
            env.sw.grp.map_value(
                0
            ),
            a,
            st[a] ? "stopped" : "not stopped",
            b,
            st[b] ? "stopped" : "not stopped")
    ));
    for (int g = 0; g < NUM_GROUPS; g++) begin
      expect_reg(env.sw.grp_reg(g, GP_GINFO), env.sw.grp.ginfo(g), $sformatf(
                 "%s: GINFO of group %0d", what, g));
    end
  endtask

  virtual task body();
    int                chs [     $];
    int                grps[     $];
    ut_exp_desc        e;
    ut_desc            d;
    logic       [31:0] v;
    bit                ok;
    bit                st  [NUM_CH];
    if (main_cfg) begin
      chs  = '{1, 0, 3, 5};
      grps = '{0, 1, 1, 0};
    end else begin
      chs  = '{1, 0};
      grps = '{0, 1};
    end
    grp_setup(chs, grps, '{0, 1});
    // (a) channel 1 RUNNING
    env.sw.vf_route[1] = 1'b1;
    env.sw.vf_setup_chan(1, 4, 1'b0);
    env.sw.vf_start(1);
    move2(1, 1, 0, 0, "ch1 running, ch0 stopped");
    void'(ut_dv_report::check(
        env.sw.grp.group[1] == 0 && env.sw.grp.group[0] == 0,
        $sformatf(
            "%s: the model took a refused move", name)
    ));
    // (b) channel 1 in ERROR: refused; after an abort through its sub-page, taken
    d = ut_desc::make(data_base(1), 64'd0, 1'b1, 1'b1, 32'hF000_0001);
    env.sw.vf_post(1, d, e);
    env.sw.vf_ring(1);
    expect_records(1, 1, 40000);
    wait_chan_state(1, ST_ERROR, 20000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: ch1 did not enter ERROR", name)));
    move2(1, 1, 0, 1, "ch1 in ERROR");
    env.sw.vf_abort(1);
    env.cov.sample_grp(3, 0);
    env.sw.vf_wait_stopped(1, 40000, ok);
    void'(ut_dv_report::check(
        ok, $sformatf("%s: ch1 not STOPPED after an ABORT through its sub-page", name)
    ));
    env.flush_chan(1);
    env.sw.ring_restart(1);
    move2(1, 1, 0, 0, "ch1 stopped after the abort");
    // local numbers follow the map: ch1 at its new group's sub-page
    env.sw.wr(env.sw.ch_reg(1, CH_MSI_DATA), 32'h1111_0001);
    expect_reg(env.sw.grp_ch_reg(1, env.sw.grp.local_of(1), CH_MSI_DATA), 32'h1111_0001,
               "ch1 at its new group's sub-page");
    for (int l = 0; l < 2; l++) begin
      int c;
      c = env.sw.grp.phys(0, l);
      env.sw.rd(env.sw.grp_ch_reg(0, l, CH_MSI_DATA), v);
      if (c < 0) begin
        void'(ut_dv_report::check(
              v == 0, $sformatf("%s: group 0 sub-page %0d reads 0x%08h, no channel", name, l, v)));
      end else begin
        expect_reg(env.sw.ch_reg(c, CH_MSI_DATA), v, $sformatf(
                   "group 0 sub-page %0d against ch%0d", l, c));
      end
    end
    // (c) W1P through a group page beside traffic of another group
    env.sw.vf_route[0] = 1'b1;
    env.sw.vf_setup_chan(0, 5);
    env.sw.vf_start(0);
    for (int i = 0; i < 12; i++)
      post1(0, data_base(0) + 64'(i) * 64'h2000, 64'(3 * BURST_BYTES + i));
    env.sw.vf_ring(0);
    env.sw.vf_setup_chan(1, 4);
    env.sw.vf_start(1);
    for (int i = 0; i < 4; i++) post1(1, data_base(1) + 64'(i) * 64'h2000, 64'(8 * BURST_BYTES));
    env.sw.vf_ring(1);
    env.wait_cycles(100);
    env.sw.vf_abort(1);
    env.cov.sample_grp(3, 0);
    env.sw.vf_wait_stopped(1, 40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: ch1 not STOPPED after its abort", name)));
    env.sw.rd(env.sw.vreg(0, CH_STATUS), v);
    void'(ut_dv_report::check(
        v[2:0] == 3'(ST_RUNNING), $sformatf("%s: ch0 STATUS 0x%08h after ch1's abort", name, v)
    ));
    env.flush_chan(1);
    finish_and_check(100000);
  endtask
endclass
