// regs_page_alias: the upper half of every register page is unmapped. The global page has
// registers at 0x000 to 0x044 and a channel page at 0x00 to 0x64; every other offset is
// unmapped (Registers, "Access rules": PSLVERR = 1, a write has no effect, a read
// returns 0). For each register r of the global page and of every channel page of the
// configuration, the offset r + 0x80 (the same word in the upper half of the page, which
// a word decode that dropped its top bit would take for r) is read and written: PSLVERR,
// read data 0, and r keeps its value. The RW registers hold values other than 0 first, so
// that r and its upper-half offset read differently. The reads come before the writes.
class ut_test_regs_page_alias extends ut_test_base;
  localparam logic [15:0] UPPER = 16'h0080;

  function new(ut_env env);
    super.new(env, "regs_page_alias");
  endfunction

  // The register at a reads v; its upper-half offset reads 0 with PSLVERR.
  local task read_upper(logic [15:0] a, string what);
    logic [31:0] v;
    logic [31:0] u;
    env.sw.rd(a, v);
    env.apb.read(a + UPPER, u, 1'b1);
    void'(ut_dv_report::check(
        u == 32'h0,
        $sformatf(
            "%s: 0x%04h (upper half, %s at 0x%04h reads 0x%08h) read 0x%08h with PSLVERR",
            name,
            a + UPPER,
            what,
            a,
            v,
            u)
    ));
  endtask

  // A write to the upper-half offset of a (PSLVERR) leaves the register at a unchanged.
  local task write_upper(logic [15:0] a, logic [31:0] wv, string what);
    logic [31:0] v0;
    logic [31:0] v1;
    env.sw.rd(a, v0);
    env.apb.write(a + UPPER, wv, 1'b1);
    env.wait_cycles(4);
    env.sw.rd(a, v1);
    void'(ut_dv_report::check(
        v0 == v1,
        $sformatf(
            "%s: write of 0x%08h to 0x%04h (upper half) changed %s at 0x%04h: 0x%08h -> 0x%08h",
            name,
            wv,
            a + UPPER,
            what,
            a,
            v0,
            v1)
    ));
  endtask

  virtual task body();
    logic  [15:0] glb  [     $];
    string        glb_n[     $];
    logic  [ 7:0] chr  [     $];
    string        chr_n[     $];
    logic  [31:0] v;
    logic  [31:0] glb0 [     3];
    logic  [31:0] irq0 [NUM_CH];
    glb = '{
        REG_ID,
        REG_VERSION,
        REG_CAP0,
        REG_CAP1,
        REG_CAP2,
        REG_GCTRL,
        REG_POLL_INTERVAL,
        REG_CHAIN_TIMEOUT,
        REG_BATCH,
        REG_BURST,
        REG_GERR,
        REG_IRQ_SUMMARY
    };
    glb_n = '{
        "ID",
        "VERSION",
        "CAP0",
        "CAP1",
        "CAP2",
        "GCTRL",
        "POLL_INTERVAL",
        "CHAIN_TIMEOUT",
        "BATCH",
        "BURST",
        "GERR",
        "IRQ_SUMMARY"
    };
    chr = '{
        CH_CTRL,
        CH_STATUS,
        CH_QOS,
        CH_AXI_ATTR,
        CH_RING_BASE_LO,
        CH_RING_BASE_HI,
        CH_RING_SIZE,
        CH_CPL_BASE_LO,
        CH_CPL_BASE_HI,
        CH_DOORBELL,
        CH_FETCH_IDX,
        CH_CPL_IDX,
        CH_ERR_LOG,
        CH_IRQ_CTRL,
        CH_MSI_ADDR_LO,
        CH_MSI_ADDR_HI,
        CH_MSI_DATA,
        CH_IRQ_STATUS,
        CH_CNT_DESC,
        CH_CNT_BYTES_LO,
        CH_CNT_BYTES_HI,
        CH_CNT_DROPS,
        CH_CNT_OWN_MISS,
        CH_CNT_CHAIN_STALL
    };
    chr_n = '{
        "CTRL",
        "STATUS",
        "QOS",
        "AXI_ATTR",
        "RING_BASE_LO",
        "RING_BASE_HI",
        "RING_SIZE",
        "CPL_BASE_LO",
        "CPL_BASE_HI",
        "DOORBELL",
        "FETCH_IDX",
        "CPL_IDX",
        "ERR_LOG",
        "IRQ_CTRL",
        "MSI_ADDR_LO",
        "MSI_ADDR_HI",
        "MSI_DATA",
        "IRQ_STATUS",
        "CNT_DESC",
        "CNT_BYTES_LO",
        "CNT_BYTES_HI",
        "CNT_DROPS",
        "CNT_OWN_MISS",
        "CNT_CHAIN_STALL"
    };
    // RW registers with values other than 0 (the channels stay STOPPED); the values the
    // end of the test runs with are kept
    env.sw.rd(REG_POLL_INTERVAL, glb0[0]);
    env.sw.rd(REG_CHAIN_TIMEOUT, glb0[1]);
    env.sw.rd(REG_BATCH, glb0[2]);
    env.sw.wr(REG_POLL_INTERVAL, 32'h0000_0155);
    env.sw.wr(REG_CHAIN_TIMEOUT, 32'h0000_0233);
    env.sw.wr(REG_BATCH, 32'h0030_0002);
    for (int c = 0; c < NUM_CH; c++) begin
      env.sw.wr(env.sw.ch_reg(c, CH_RING_BASE_LO), 32'h0012_3000 + 32'(c) * 32'h1_0000);
      env.sw.wr(env.sw.ch_reg(c, CH_RING_BASE_HI), 32'h0000_0001 + 32'(c));
      env.sw.wr(env.sw.ch_reg(c, CH_RING_SIZE), 32'h0000_0005);
      env.sw.wr(env.sw.ch_reg(c, CH_CPL_BASE_LO), 32'h0045_6000 + 32'(c) * 32'h1_0000);
      env.sw.wr(env.sw.ch_reg(c, CH_CPL_BASE_HI), 32'h0000_0002 + 32'(c));
      env.sw.wr(env.sw.ch_reg(c, CH_MSI_ADDR_LO), 32'h0078_9000 + 32'(c) * 32'h100);
      env.sw.wr(env.sw.ch_reg(c, CH_MSI_ADDR_HI), 32'h0000_0003 + 32'(c));
      env.sw.wr(env.sw.ch_reg(c, CH_MSI_DATA), 32'hC0DE_0000 + 32'(c));
      env.sw.rd(env.sw.ch_reg(c, CH_IRQ_CTRL), irq0[c]);
      env.sw.wr(env.sw.ch_reg(c, CH_IRQ_CTRL), 32'h0000_0401);
      env.sw.rd(env.sw.ch_reg(c, CH_MSI_DATA), v);
      void'(ut_dv_report::check(
          v == 32'hC0DE_0000 + 32'(c), $sformatf("%s: ch%0d MSI_DATA reads 0x%08h", name, c, v)
      ));
    end
    // reads of the upper half
    foreach (glb[i]) read_upper(glb[i], glb_n[i]);
    for (int c = 0; c < NUM_CH; c++) begin
      foreach (chr[i]) read_upper(env.sw.ch_reg(c, chr[i]), $sformatf("ch%0d %s", c, chr_n[i]));
    end
    // writes to the upper half: all ones, but 0 for the word of CTRL and the producer
    // count already written for the word of DOORBELL, so that a write taken by the register
    // below would not start a channel or announce work
    foreach (glb[i]) write_upper(glb[i], 32'hFFFF_FFFF, glb_n[i]);
    for (int c = 0; c < NUM_CH; c++) begin
      foreach (chr[i]) begin
        if (chr[i] == CH_CTRL) begin
          write_upper(env.sw.ch_reg(c, chr[i]), 32'h0, $sformatf("ch%0d %s", c, chr_n[i]));
        end else if (chr[i] == CH_DOORBELL) begin
          env.sw.rd(env.sw.ch_reg(c, CH_DOORBELL), v);
          write_upper(env.sw.ch_reg(c, chr[i]), v, $sformatf("ch%0d %s", c, chr_n[i]));
        end else begin
          write_upper(env.sw.ch_reg(c, chr[i]), 32'hFFFF_FFFF, $sformatf("ch%0d %s", c, chr_n[i]));
        end
      end
    end
    // the engine still works: a transfer on channel 0
    env.sw.wr(REG_POLL_INTERVAL, glb0[0]);
    env.sw.wr(REG_CHAIN_TIMEOUT, glb0[1]);
    env.sw.wr(REG_BATCH, glb0[2]);
    for (int c = 0; c < NUM_CH; c++) env.sw.wr(env.sw.ch_reg(c, CH_IRQ_CTRL), irq0[c]);
    open_chan(0, 4);
    post1(0, data_base(0) + 64'h1003, 64'(BURST_BYTES + 9));
    env.sw.ring(0);
    finish_and_check(20000);
  endtask
endclass
