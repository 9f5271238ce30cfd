// reset_apb_alone: the APB-domain reset (presetn) alone while the core moves traffic. Every
// channel is set up with distinct QOS, interrupt and MSI values and the poll timer
// (POLL_INTERVAL 1, CTRL.POLL_EN), so descriptors posted in memory are fetched without a
// doorbell; the last APB access before the first reset is a write of GCTRL with CNT_CLEAR
// (a repeat of that write by the crossing would clear the counters again). Then presetn
// falls twice for a random time while records and packets are still outstanding: once with
// the APB port idle, once in the access phase of a read (the bench's manager abandons it).
// Checked: every packet and record exactly as the model predicts with strict expectations
// (a spurious control request, doorbell or register write in the core would change the
// traffic), the next APB access after each release works (ID), every register written
// before keeps its value, and at the end CNT_DESC and CNT_BYTES_LO of every channel count
// every record written since the clear (no spurious CNT_CLEAR).
class ut_test_reset_apb_alone extends ut_test_base;
  function new(ut_env env);
    super.new(env, "reset_apb_alone");
    watchdog_cycles = 400000;
  endfunction

  local ut_exp_desc ex[ut_cfg_pkg::NUM_CH][$];  // every descriptor posted, per channel

  // Post n random chains on every channel into memory only (no doorbell).
  local task post_traffic(ut_rng rng, int n);
    int         k;
    ut_exp_desc e;
    for (int p = 0; p < n; p++) begin
      for (int c = 0; c < NUM_CH; c++) begin
        k = int'(rng.range(1, 64'(PREFETCH)));
        for (int i = 0; i < k; i++) begin
          post1e(c, rand_addr(rng, c), rand_len(rng, 3), i == 0, i == k - 1, 1'b0, e);
          ex[c].push_back(e);
        end
      end
    end
  endtask

  local function logic [31:0] qos_of(int c);
    int credits;
    int wcredits;
    credits  = LBUF_SLOTS - LAT_SLOTS;
    wcredits = WBUF_SLOTS - 1;
    return {2'b00, 6'(wcredits), 2'b00, 6'(credits), 7'h0, 1'b0, 4'(1 + c % 3), 2'b00, 2'(c % 4)};
  endfunction

  // The registers written at setup still hold their values.
  local task check_regs(string when);
    logic [31:0] v;
    expect_reg(REG_ID, ID_VALUE, $sformatf("%s: ID", when));
    expect_reg(REG_POLL_INTERVAL, 32'd1, $sformatf("%s: POLL_INTERVAL", when));
    expect_reg(REG_BATCH, 32'h0040_0003, $sformatf("%s: BATCH", when));
    for (int c = 0; c < NUM_CH; c++) begin
      expect_reg(env.sw.ch_reg(c, CH_QOS), qos_of(c), $sformatf("%s: ch%0d QOS", when, c));
      expect_reg(env.sw.ch_reg(c, CH_RING_BASE_LO), env.sw.ring_base[c][31:0], $sformatf(
                 "%s: ch%0d RING_BASE_LO", when, c));
      expect_reg(env.sw.ch_reg(c, CH_MSI_DATA), 32'hC0DE_0000 | 32'(c), $sformatf(
                 "%s: ch%0d MSI_DATA", when, c));
      expect_reg(env.sw.ch_reg(c, CH_CTRL), env.sw.ctrl[c], $sformatf("%s: ch%0d CTRL", when, c));
    end
  endtask

  // presetn low for a random number of APB cycles, released between two edges.
  local task apb_reset(ut_rng rng);
    int n;
    n = int'(rng.range(3, 40));
    #333ps;
    env.sys.presetn = 1'b0;
    repeat (n) @(posedge env.apb_vif.pclk);
    #1717ps;
    env.sys.presetn = 1'b1;
    repeat (4) @(posedge env.apb_vif.pclk);
    ut_dv_report::info($sformatf(
                       "%s: presetn low for %0d APB cycles in cycle %0d", name, n, env.now()));
  endtask

  virtual task body();
    ut_rng                  rng;
    logic            [31:0] v;
    logic            [31:0] rdata;
    bit                     slverr;
    bit                     ok;
    longint unsigned        bytes  [ut_cfg_pkg::NUM_CH];
    rng = new(env.seed, 55);
    env.sink.set_pct(70);
    env.mcfg.rd_latency        = 30;
    env.mcfg.rd_latency_jitter = 20;
    env.sw.wr(REG_POLL_INTERVAL, 32'd1);
    env.sw.wr(REG_BATCH, 32'h0040_0003);
    for (int c = 0; c < NUM_CH; c++) begin
      env.sw.setup_chan(c, 5, 1'b1, c % 4, 1 + c % 3, 1'b0, -1, -1, DIR_MM2S, 1'b1);
      env.sw.setup_irq(c, 1'b0, 1'b0, 1, 0, 32'hC0DE_0000 | 32'(c));
      env.sw.start(c);
    end
    check_regs("before the resets");
    // the last APB access before the first reset: clear the counters
    env.sw.wr(REG_GCTRL, (32'h1 << GCTRL_LEVEL_IRQ_EN) | (32'h1 << GCTRL_CNT_CLEAR));
    // more chains on fewer channels, so that the first reset meets traffic in flight
    post_traffic(rng, 4 * 16 / NUM_CH + 3);
    env.wait_cycles(int'(rng.range(100, 300)));
    void'(ut_dv_report::check(
        !env.all_quiet(), $sformatf("%s: no traffic outstanding at the first reset", name)
    ));
    // reset 1: APB port idle
    apb_reset(rng);
    env.sw.rd(REG_ID, v);
    void'(ut_dv_report::check(
        v == ID_VALUE, $sformatf("%s: ID reads 0x%08h after the first reset", name, v)
    ));
    post_traffic(rng, 2);
    env.wait_cycles(int'(rng.range(200, 600)));
    void'(ut_dv_report::check(
        !env.all_quiet(), $sformatf("%s: no traffic outstanding at the second reset", name)
    ));
    // reset 2: in the access phase of a read
    fork
      env.apb.access(1'b0, env.sw.ch_reg(0, CH_STATUS), 32'h0, 4'h0, rdata, slverr, ok);
      begin
        @(posedge env.apb_vif.penable);
        apb_reset(rng);
      end
    join
    void'(ut_dv_report::check(
        !ok, $sformatf("%s: the read cut by presetn was reported complete", name)
    ));
    env.sw.rd(REG_ID, v);
    void'(ut_dv_report::check(
        v == ID_VALUE, $sformatf("%s: ID reads 0x%08h after the second reset", name, v)
    ));
    check_regs("after the resets");
    post_traffic(rng, 1);
    // The poll timer fetches again every 16 cycles, so the descriptor port is never idle
    // while it runs: wait for the traffic, then stop the poll and let its reads finish.
    for (int i = 0; i < 300000 && !env.all_quiet(); i++) env.wait_cycles(1);
    env.sw.wr(REG_POLL_INTERVAL, 32'd0);
    finish_and_check(300000);
    // counters: every record since the clear
    for (int c = 0; c < NUM_CH; c++) begin
      bytes[c] = 0;
      foreach (ex[c][i]) bytes[c] += ex[c][i].rec_bytes;
      expect_reg(env.sw.ch_reg(c, CH_CNT_DESC), 32'(ex[c].size()), $sformatf(
                 "ch%0d CNT_DESC (records since CNT_CLEAR)", c));
      expect_reg(env.sw.ch_reg(c, CH_CNT_BYTES_LO), bytes[c][31:0], $sformatf(
                 "ch%0d CNT_BYTES_LO (bytes since CNT_CLEAR)", c));
    end
  endtask
endclass
