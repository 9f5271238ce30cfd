// grp_smoke: directed check of the channel-group wiring (Registers, "Channel groups").
// GRP_CAP, reset values; a disabled group's page reads 0 without PSLVERR; two groups mapped
// and enabled: GINFO, the map read back, each local channel's sub-page reaching its
// physical channel both ways (local numbers computed here from the map, in physical order),
// a local number past the group's channels reading 0 and ignoring writes, unmapped group
// offsets with PSLVERR; a map write keeping the field of a RUNNING channel and taking it
// once STOPPED; one zero-length descriptor on a group channel: its group's GERR_LOG (code
// from the model, local channel, ring index), GIRQ_CAUSE, the group line through
// GRP_IRQ_STATUS with IRQ_EN and with ERR_EN, and their clears through the group page.
class ut_test_grp_smoke extends ut_test_base;
  int grp_of[NUM_CH];  // the map as this test wrote it: group, or -1

  function new(ut_env env);
    super.new(env, "grp_smoke");
  endfunction

  static function logic [15:0] gp(int g, int off);
    return GROUP_PAGE_BASE + 16'(g) * GROUP_PAGE_SIZE + 16'(off);
  endfunction

  static function logic [15:0] gch(int g, int l, logic [7:0] off);
    return gp(g, int'(GP_CH_BASE) + l * int'(GP_CH_SIZE) + int'(off));
  endfunction

  // Local number of channel c: its group's members below it.
  function int lidx(int c);
    int n;
    n = 0;
    for (int b = 0; b < c; b++) if (grp_of[b] == grp_of[c]) n++;
    return n;
  endfunction

  function int nch(int g);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) if (grp_of[c] == g) n++;
    return n;
  endfunction

  function logic [31:0] map_word(int r);
    logic [31:0] v;
    v = '0;
    for (int c = r * 8; c < r * 8 + 8 && c < NUM_CH; c++) begin
      if (grp_of[c] >= 0) v[4*(c%8)+:4] = 4'h8 | 4'(grp_of[c]);
    end
    return v;
  endfunction

  task write_map();
    env.sw.wr(REG_GRP_MAP0, map_word(0));
    env.sw.wr(REG_GRP_MAP1, map_word(1));
  endtask

  task expect_zero_noerr(logic [15:0] a, string what);
    logic [31:0] v;
    env.apb.read(a, v, 1'b0);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: %s (0x%04h) reads 0x%08h, expected 0", name, what, a, v)
    ));
  endtask

  task unmapped(logic [15:0] a);
    logic [31:0] v;
    env.apb.write(a, 32'hFFFF_FFFF, 1'b1);
    env.apb.read(a, v, 1'b1);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: unmapped 0x%04h reads 0x%08h with PSLVERR", name, a, v)
    ));
  endtask

  virtual task body();
    int                ga;
    int                gb;
    int                c_run;
    int                c_err;
    logic       [31:0] v;
    logic       [31:0] exp_base;
    ut_exp_desc        e;
    bit                ok;
    ga = 1;
    gb = NUM_GROUPS - 1;
    foreach (grp_of[c]) grp_of[c] = -1;
    if (NUM_CH >= 16) begin
      grp_of[3]  = ga;
      grp_of[5]  = ga;
      grp_of[12] = ga;
      grp_of[0]  = gb;
      grp_of[7]  = gb;
      c_run      = 3;
      c_err      = 12;
    end else begin
      grp_of[1] = ga;
      grp_of[0] = 0;
      gb        = 0;
      c_run     = 1;
      c_err     = 1;
    end
    // ---------------------------------------------------------- reset values
    expect_reg(REG_GRP_CAP, 32'(NUM_GROUPS), "GRP_CAP");
    expect_reg(REG_GRP_EN, 32'h0, "GRP_EN");
    expect_reg(REG_GRP_MAP0, 32'h0, "GRP_MAP0");
    expect_reg(REG_GRP_MAP1, 32'h0, "GRP_MAP1");
    expect_reg(REG_GRP_IRQ_STATUS, 32'h0, "GRP_IRQ_STATUS");
    write_map();
    expect_reg(REG_GRP_MAP0, map_word(0), "GRP_MAP0 after the write");
    expect_reg(REG_GRP_MAP1, map_word(1), "GRP_MAP1 after the write");
    // disabled groups: read 0, writes ignored, no PSLVERR
    expect_zero_noerr(gp(ga, int'(GP_GINFO)), "GINFO of a disabled group");
    env.apb.write(gch(ga, 0, CH_RING_BASE_LO), 32'hFFFF_FFC0, 1'b0);
    expect_zero_noerr(gch(ga, 0, CH_RING_BASE_LO), "RING_BASE_LO in a disabled group");
    for (int c = 0; c < NUM_CH; c++) begin
      expect_reg(env.sw.ch_reg(c, CH_RING_BASE_LO), 32'h0, $sformatf(
                 "ch%0d RING_BASE_LO after a disabled group's write", c));
    end
    env.sw.wr(REG_GRP_EN, (32'h1 << ga) | (32'h1 << gb));
    expect_reg(REG_GRP_EN, (32'h1 << ga) | (32'h1 << gb), "GRP_EN");
    // ---------------------------------------------------------- pages of enabled groups
    expect_reg(gp(ga, int'(GP_GINFO)), (32'(ga) << GINFO_GROUP_LSB) | 32'(nch(ga)), "GINFO ga");
    expect_reg(gp(gb, int'(GP_GINFO)), (32'(gb) << GINFO_GROUP_LSB) | 32'(nch(gb)), "GINFO gb");
    for (int c = 0; c < NUM_CH; c++) begin
      if (grp_of[c] < 0) continue;
      exp_base = 32'h0100_0000 + 32'(c) * 32'h40;
      env.sw.wr(gch(grp_of[c], lidx(c), CH_RING_BASE_LO), exp_base);
      expect_reg(env.sw.ch_reg(c, CH_RING_BASE_LO), exp_base, $sformatf(
                 "ch%0d RING_BASE_LO written at group %0d local %0d", c, grp_of[c], lidx(c)));
      env.sw.wr(env.sw.ch_reg(c, CH_MSI_DATA), 32'hC0DE_0000 | 32'(c));
      expect_reg(gch(grp_of[c], lidx(c), CH_MSI_DATA), 32'hC0DE_0000 | 32'(c), $sformatf(
                 "ch%0d MSI_DATA read at its group page", c));
      expect_reg(gch(grp_of[c], lidx(c), CH_STATUS), 32'h8, $sformatf("ch%0d STATUS", c));
    end
    // a local number past the group's channels
    expect_zero_noerr(gch(ga, nch(ga), CH_MSI_DATA), "MSI_DATA past the group's channels");
    env.apb.write(gch(ga, nch(ga), CH_MSI_DATA), 32'h5A5A_5A5A, 1'b0);
    for (int c = 0; c < NUM_CH; c++) begin
      env.sw.rd(env.sw.ch_reg(c, CH_MSI_DATA), v);
      void'(ut_dv_report::check(
          v != 32'h5A5A_5A5A,
          $sformatf(
              "%s: a write past group %0d's channels reached ch%0d", name, ga, c)
      ));
    end
    // unmapped offsets of a group page
    unmapped(gp(ga, 16'h010));
    unmapped(gp(ga, 16'h7FC));
    unmapped(gch(ga, 0, 8'h48));
    unmapped(gp(ga, 16'h002));
    if (NUM_CH < 16) unmapped(gch(ga, NUM_CH, CH_CTRL));
    if (NUM_GROUPS < 8) unmapped(gp(NUM_GROUPS, int'(GP_GINFO)));
    // ---------------------------------------------------------- reassignment
    open_chan(c_run, 4, 1'b1);
    wait_chan_state(c_run, ST_RUNNING, 2000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: ch%0d not RUNNING", name, c_run)));
    env.sw.wr(REG_GRP_MAP0 + 16'(4 * (c_run / 8)), 32'h0);
    expect_reg(REG_GRP_MAP0 + 16'(4 * (c_run / 8)), map_word(c_run / 8),
               "GRP_MAP after a write while a channel runs", 32'hF << (4 * (c_run % 8)));
    env.sw.halt(c_run);
    expect_stopped(c_run);
    grp_of[c_run] = gb;
    write_map();
    expect_reg(REG_GRP_MAP0, map_word(0), "GRP_MAP0 after moving a stopped channel");
    expect_reg(gp(gb, int'(GP_GINFO)), (32'(gb) << GINFO_GROUP_LSB) | 32'(nch(gb)),
               "GINFO gb after the move");
    // open_chan wrote the bench's ring base of the channel
    exp_base = 32'(ut_sw_driver::default_ring_base(c_run));
    expect_reg(gch(gb, lidx(c_run), CH_RING_BASE_LO), exp_base,
               "RING_BASE_LO of the moved channel at its new local number", 32'hFFFF_FFC0);
    if (c_run != c_err) grp_of[c_run] = ga;
    write_map();
    // ---------------------------------------------------------- error log and interrupts
    open_chan(c_err, 4, 1'b1);
    env.sw.setup_irq(c_err, 1'b1, 1'b0);
    env.sw.wr(gp(grp_of[c_err], int'(GP_GIRQ_CTRL)), 32'h1 << GIRQ_CTRL_IRQ_EN);
    post1e(c_err, data_base(c_err), 64'd0, 1'b1, 1'b1, 1'b1, e);
    env.sw.ring(c_err);
    finish_and_check(20000);
    env.wait_cycles(20);
    expect_reg(gp(grp_of[c_err], int'(GP_GERR_LOG)),
               (32'(e.index) << GERR_LOG_INDEX_LSB) | (32'(lidx(c_err
               )) << GERR_LOG_LCHAN_LSB) | (32'h1 << GERR_LOG_VALID) | 32'(e.err), "GERR_LOG");
    void'(ut_dv_report::check(e.err != ERR_OK, $sformatf("%s: the model expects no error", name)));
    expect_reg(gp(grp_of[c_err], int'(GP_GIRQ_CAUSE)), 32'h1 << lidx(c_err), "GIRQ_CAUSE");
    expect_reg(REG_GRP_IRQ_STATUS, 32'h1 << grp_of[c_err], "GRP_IRQ_STATUS with a cause");
    env.sw.wr(gch(grp_of[c_err], lidx(c_err), CH_IRQ_STATUS), 32'h3);
    expect_reg(gp(grp_of[c_err], int'(GP_GIRQ_CAUSE)), 32'h0, "GIRQ_CAUSE after the clear");
    expect_reg(REG_GRP_IRQ_STATUS, 32'h0, "GRP_IRQ_STATUS after the clear");
    env.sw.wr(gp(grp_of[c_err], int'(GP_GIRQ_CTRL)), 32'h1 << GIRQ_CTRL_ERR_EN);
    expect_reg(REG_GRP_IRQ_STATUS, 32'h1 << grp_of[c_err], "GRP_IRQ_STATUS with ERR_EN");
    env.sw.wr(gp(grp_of[c_err], int'(GP_GERR_LOG)), 32'h1 << GERR_LOG_VALID);
    expect_reg(gp(grp_of[c_err], int'(GP_GERR_LOG)), 32'h0, "GERR_LOG VALID after the clear",
               32'h1 << GERR_LOG_VALID);
    expect_reg(REG_GRP_IRQ_STATUS, 32'h0, "GRP_IRQ_STATUS after the log clear");
    // disabling the group clears its registers
    env.sw.wr(REG_GRP_EN, ((32'h1 << ga) | (32'h1 << gb)) & ~(32'h1 << grp_of[c_err]));
    expect_zero_noerr(gp(grp_of[c_err], int'(GP_GINFO)), "GINFO of the group disabled again");
    env.sw.wr(REG_GRP_EN, (32'h1 << ga) | (32'h1 << gb));
    expect_reg(gp(grp_of[c_err], int'(GP_GIRQ_CTRL)), 32'h0, "GIRQ_CTRL after a disable");
    expect_reg(gp(grp_of[c_err], int'(GP_GERR_LOG)), 32'h0, "GERR_LOG after a disable");
  endtask
endclass
