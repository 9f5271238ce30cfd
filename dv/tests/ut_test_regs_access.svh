// regs_access: register access rules at the top level. ID, VERSION and CAP0 to CAP2 read the
// values the specification's register tables give for the configuration; writes to RO
// registers and fields (ID, CAP, STATUS, FETCH_IDX, CPL_IDX, counters, ERR_LOG CODE and
// INDEX) are ignored without PSLVERR; W1P bits read 0. PSLVERR with read data 0 and no
// effect: unmapped global and channel offsets, the pages of channels the configuration does
// not have, the unmapped ranges above the channel pages (between the channel pages and the
// group pages, inside a group page, above the group pages) and an address with PADDR[1:0]
// set.
// After traffic (packets of known sizes and one zero-length descriptor), CNT_DESC counts
// the records and CNT_BYTES_LO/HI the sum of their BYTES; GCTRL.CNT_CLEAR clears them.
class ut_test_regs_access extends ut_test_base;
  function new(ut_env env);
    super.new(env, "regs_access");
  endfunction

  // A write is ignored: the register reads v0 before and after, without PSLVERR.
  local task ro_write(logic [15:0] a, logic [31:0] wv, string what);
    logic [31:0] v0;
    logic [31:0] v1;
    env.sw.rd(a, v0);
    env.apb.write(a, wv, 1'b0);
    env.sw.rd(a, v1);
    void'(ut_dv_report::check(
        v0 == v1,
        $sformatf(
            "%s: write of 0x%08h to RO %s changed it: 0x%08h -> 0x%08h", name, wv, what, v0, v1)
    ));
  endtask

  // An access to an unmapped address completes with PSLVERR, reads 0, writes nothing.
  local task unmapped(logic [15:0] a);
    logic [31:0] v;
    env.apb.write(a, 32'hFFFF_FFFF, 1'b1);
    env.apb.read(a, v, 1'b1);
    void'(ut_dv_report::check(
        v == 0, $sformatf("%s: unmapped 0x%04h reads 0x%08h with PSLVERR", name, a, v)
    ));
  endtask

  virtual task body();
    logic            [31:0] cap   [3];
    logic            [31:0] v;
    logic            [31:0] hi0;
    logic            [31:0] hi1;
    logic            [31:0] lo;
    ut_exp_desc             e;
    longint unsigned        bytes;
    int                     ndesc;
    bit                     ok;
    if (NUM_CH == 16) cap = '{32'h1030_4010, 32'h2408_1020, 32'h0808_1020};
    else cap = '{32'h0820_0802, 32'h1204_0204, 32'h0204_0810};
    expect_reg(REG_ID, 32'h5554_444D, "ID");
    expect_reg(REG_VERSION, 32'h0001_0000, "VERSION");
    expect_reg(REG_CAP0, cap[0], "CAP0");
    expect_reg(REG_CAP1, cap[1], "CAP1");
    expect_reg(REG_CAP2, cap[2], "CAP2");
    // RO registers and fields
    ro_write(REG_ID, 32'h0, "ID");
    ro_write(REG_VERSION, 32'hFFFF_FFFF, "VERSION");
    ro_write(REG_CAP0, 32'h0, "CAP0");
    ro_write(REG_CAP1, 32'hFFFF_FFFF, "CAP1");
    ro_write(REG_CAP2, 32'h0, "CAP2");
    ro_write(REG_IRQ_SUMMARY, 32'hFFFF_FFFF, "IRQ_SUMMARY");
    ro_write(env.sw.ch_reg(0, CH_STATUS), 32'hFFFF_FFF7, "STATUS");
    ro_write(env.sw.ch_reg(0, CH_FETCH_IDX), 32'h0001_2345, "FETCH_IDX");
    ro_write(env.sw.ch_reg(0, CH_CPL_IDX), 32'h0001_2345, "CPL_IDX");
    ro_write(env.sw.ch_reg(0, CH_CNT_DESC), 32'h1234_5678, "CNT_DESC");
    ro_write(env.sw.ch_reg(0, CH_CNT_BYTES_LO), 32'h1234_5678, "CNT_BYTES_LO");
    ro_write(env.sw.ch_reg(0, CH_CNT_BYTES_HI), 32'h1234_5678, "CNT_BYTES_HI");
    ro_write(env.sw.ch_reg(0, CH_CNT_OWN_MISS), 32'h1234_5678, "CNT_OWN_MISS");
    ro_write(env.sw.ch_reg(0, CH_CNT_CHAIN_STALL), 32'h1234_5678, "CNT_CHAIN_STALL");
    env.sw.wr(env.sw.ch_reg(0, CH_ERR_LOG), 32'hFFFF_FEFF);
    expect_reg(env.sw.ch_reg(0, CH_ERR_LOG), 32'h0, "ERR_LOG after a write to its RO fields");
    // W1P bits read 0
    env.sw.wr(REG_GCTRL, (32'h1 << GCTRL_LEVEL_IRQ_EN) | (32'h1 << GCTRL_CNT_CLEAR));
    expect_reg(REG_GCTRL, 32'h1 << GCTRL_LEVEL_IRQ_EN, "GCTRL (CNT_CLEAR is W1P)");
    // unmapped addresses
    unmapped(16'h0014);
    unmapped(16'h001C);
    unmapped(16'h0034);
    unmapped(16'h005C);
    unmapped(16'h007C);
    unmapped(16'h0800);
    unmapped(16'h0FFC);
    unmapped(env.sw.ch_reg(0, 8'h48));
    unmapped(env.sw.ch_reg(0, 8'h4C));
    unmapped(env.sw.ch_reg(0, 8'h68));
    unmapped(env.sw.ch_reg(NUM_CH - 1, 8'hFC));
    if (NUM_CH < 16) begin
      unmapped(env.sw.ch_reg(NUM_CH, CH_CTRL));
      unmapped(env.sw.ch_reg(15, CH_RING_BASE_LO));
    end
    unmapped(16'h2000);
    unmapped(16'h3FFC);
    unmapped(16'h4010);
    unmapped(16'h47FC);
    unmapped(16'hC000);
    if (NUM_GROUPS < 8) unmapped(16'h4000 + 16'(NUM_GROUPS) * 16'h1000);
    unmapped(16'hFFFC);
    env.apb.write(REG_BATCH + 16'd2, 32'h0000_0008, 1'b1);
    expect_reg(REG_BATCH, 32'h0000_0001, "BATCH after a misaligned write", 32'h0000_000F);
    env.apb.read(REG_ID + 16'd1, v, 1'b1);
    void'(ut_dv_report::check(v == 0, $sformatf("%s: misaligned read gave 0x%08h", name, v)));
    // counters after traffic
    open_chan(0, 4, 1'b1);
    bytes = 0;
    ndesc = 0;
    for (int i = 0; i < 6; i++) begin
      post1e(0, data_base(0) + 64'(i) * 64'h1000 + 64'(i * 3),
             (i == 3) ? 64'd0 : 64'(BURST_BYTES * (i + 1) + 5 * i), 1'b1, 1'b1, 1'b0, e);
      bytes += e.rec_bytes;
      ndesc++;
    end
    env.sw.ring(0);
    env.wait_quiet(40000, ok);
    void'(ut_dv_report::check(ok, $sformatf("%s: traffic did not finish", name)));
    env.wait_cycles(20);
    expect_reg(env.sw.ch_reg(0, CH_CNT_DESC), 32'(ndesc), "CNT_DESC");
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_BYTES_HI), hi0);
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_BYTES_LO), lo);
    env.sw.rd(env.sw.ch_reg(0, CH_CNT_BYTES_HI), hi1);
    void'(ut_dv_report::check(
        hi0 == hi1 && {hi1, lo} == 64'(bytes),
        $sformatf(
            "%s: CNT_BYTES 0x%08h_%08h, expected %0d", name, hi1, lo, bytes)
    ));
    if (NUM_CH > 1) expect_reg(env.sw.ch_reg(1, CH_CNT_DESC), 32'h0, "CNT_DESC of ch1");
    env.sw.wr(REG_GCTRL, (32'h1 << GCTRL_LEVEL_IRQ_EN) | (32'h1 << GCTRL_CNT_CLEAR));
    env.wait_cycles(4);
    expect_reg(env.sw.ch_reg(0, CH_CNT_DESC), 32'h0, "CNT_DESC after CNT_CLEAR");
    expect_reg(env.sw.ch_reg(0, CH_CNT_BYTES_LO), 32'h0, "CNT_BYTES_LO after CNT_CLEAR");
    expect_reg(env.sw.ch_reg(0, CH_CNT_BYTES_HI), 32'h0, "CNT_BYTES_HI after CNT_CLEAR");
    expect_reg(env.sw.ch_reg(0, CH_CNT_CHAIN_STALL), 32'h0, "CNT_CHAIN_STALL after CNT_CLEAR");
    expect_reg(REG_GCTRL, 32'h1 << GCTRL_LEVEL_IRQ_EN, "GCTRL after CNT_CLEAR");
    // counting goes on after the clear
    post1e(0, data_base(0) + 64'h10_0001, 64'(DATA_BYTES + 1), 1'b1, 1'b1, 1'b0, e);
    env.sw.ring(0);
    finish_and_check(20000);
    env.wait_cycles(20);
    expect_reg(env.sw.ch_reg(0, CH_CNT_DESC), 32'h1, "CNT_DESC after one more record");
    expect_reg(env.sw.ch_reg(0, CH_CNT_BYTES_LO), 32'(DATA_BYTES + 1), "CNT_BYTES_LO after one");
  endtask
endclass
