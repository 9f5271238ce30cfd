// tb_top: top-level bench of ut_dma_top, for the configuration of the build (ut_cfg_pkg).
// Core clock 2 ns (500 MHz), APB clock 10 ns (100 MHz) with a seed-dependent phase
// offset. The engine's ports go to the bench's interfaces: AXI4 memory ports (descriptor
// port in the low bits of a data-width bus), egress sink, ingress source, APB master.
// Loopback buses (not connected to the engine) serve the self-tests of the agents.
// Plusargs: +UT_TEST=<name>, +UT_SEED=<n>, +UT_TIMEOUT=<cycles> (watchdog override).
// A cycle watchdog fails a test that does not end in time.
module tb_top;
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_dv_pkg::*;

  localparam int CORE_HALF_PS = 1000;
  localparam int APB_HALF_PS = 5000;

  logic            clk;
  logic            pclk;
  longint unsigned cycle;
  longint unsigned seed;
  int              pclk_offset_ps;

  // ---------------------------------------------------------------- clocks
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PS * 1ps) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    pclk_offset_ps = 100 + int'((seed * 7919) % 9000);
    repeat (pclk_offset_ps) #1ps;
    forever #(APB_HALF_PS * 1ps) pclk = ~pclk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------- interfaces
  ut_sys_if sys (
      .clk (clk),
      .pclk(pclk)
  );
  ut_apb_if apb (
      .pclk   (pclk),
      .presetn(sys.presetn)
  );
  ut_axi_if axi_d (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ut_axi_if axi_m (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ut_axis_if eg (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  ut_axis_if ing (
      .clk  (clk),
      .rst_n(sys.rst_n)
  );
  // loopback buses of the self-tests
  ut_apb_if lb_apb (
      .pclk   (pclk),
      .presetn(sys.lb_rst_n)
  );
  ut_axi_if lb_axi (
      .clk  (clk),
      .rst_n(sys.lb_rst_n)
  );
  ut_axis_if lb_axis (
      .clk  (clk),
      .rst_n(sys.lb_rst_n)
  );

  assign sys.cycle     = cycle;
  assign axi_d.cycle   = cycle;
  assign axi_m.cycle   = cycle;
  assign eg.cycle      = cycle;
  assign ing.cycle     = cycle;
  assign lb_axi.cycle  = cycle;
  assign lb_axis.cycle = cycle;

  // ---------------------------------------------------------------- descriptor port widths
  logic [DESC_PORT_W-1:0] d_wdata;
  logic [DESC_STRB_W-1:0] d_wstrb;
  logic [       CH_W-1:0] eg_tid;
  logic                   irq;
  logic [ NUM_GROUPS-1:0] irq_grp;

  assign axi_d.wdata   = DATA_W'(d_wdata);
  assign axi_d.wstrb   = DATA_BYTES'(d_wstrb);
  assign eg.tid        = 4'(eg_tid);
  assign sys.irq       = irq;
  assign sys.irq_grp   = 8'(irq_grp);
  // the one internal signal the bench watches: the doorbell's core-domain write strobe
  assign sys.db_strobe = u_dut.regs_fetch_db_valid;

  // ---------------------------------------------------------------- engine
  ut_dma_top u_dut (
      // clocks and resets
      .clk      (clk),
      .rst_n    (sys.rst_n),
      .pclk     (pclk),
      .presetn  (sys.presetn),
      // APB4
      .psel     (apb.psel),
      .penable  (apb.penable),
      .paddr    (apb.paddr),
      .pwrite   (apb.pwrite),
      .pwdata   (apb.pwdata),
      .pstrb    (apb.pstrb),
      .pprot    (apb.pprot),
      .prdata   (apb.prdata),
      .pready   (apb.pready),
      .pslverr  (apb.pslverr),
      // descriptor port
      .d_awid   (axi_d.awid),
      .d_awaddr (axi_d.awaddr),
      .d_awlen  (axi_d.awlen),
      .d_awsize (axi_d.awsize),
      .d_awburst(axi_d.awburst),
      .d_awlock (axi_d.awlock),
      .d_awcache(axi_d.awcache),
      .d_awprot (axi_d.awprot),
      .d_awqos  (axi_d.awqos),
      .d_awvalid(axi_d.awvalid),
      .d_awready(axi_d.awready),
      .d_wdata  (d_wdata),
      .d_wstrb  (d_wstrb),
      .d_wlast  (axi_d.wlast),
      .d_wvalid (axi_d.wvalid),
      .d_wready (axi_d.wready),
      .d_bid    (axi_d.bid),
      .d_bresp  (axi_d.bresp),
      .d_bvalid (axi_d.bvalid),
      .d_bready (axi_d.bready),
      .d_arid   (axi_d.arid),
      .d_araddr (axi_d.araddr),
      .d_arlen  (axi_d.arlen),
      .d_arsize (axi_d.arsize),
      .d_arburst(axi_d.arburst),
      .d_arlock (axi_d.arlock),
      .d_arcache(axi_d.arcache),
      .d_arprot (axi_d.arprot),
      .d_arqos  (axi_d.arqos),
      .d_arvalid(axi_d.arvalid),
      .d_arready(axi_d.arready),
      .d_rid    (axi_d.rid),
      .d_rdata  (axi_d.rdata[DESC_PORT_W-1:0]),
      .d_rresp  (axi_d.rresp),
      .d_rlast  (axi_d.rlast),
      .d_rvalid (axi_d.rvalid),
      .d_rready (axi_d.rready),
      // data port
      .m_awid   (axi_m.awid),
      .m_awaddr (axi_m.awaddr),
      .m_awlen  (axi_m.awlen),
      .m_awsize (axi_m.awsize),
      .m_awburst(axi_m.awburst),
      .m_awlock (axi_m.awlock),
      .m_awcache(axi_m.awcache),
      .m_awprot (axi_m.awprot),
      .m_awqos  (axi_m.awqos),
      .m_awvalid(axi_m.awvalid),
      .m_awready(axi_m.awready),
      .m_wdata  (axi_m.wdata),
      .m_wstrb  (axi_m.wstrb),
      .m_wlast  (axi_m.wlast),
      .m_wvalid (axi_m.wvalid),
      .m_wready (axi_m.wready),
      .m_bid    (axi_m.bid),
      .m_bresp  (axi_m.bresp),
      .m_bvalid (axi_m.bvalid),
      .m_bready (axi_m.bready),
      .m_arid   (axi_m.arid),
      .m_araddr (axi_m.araddr),
      .m_arlen  (axi_m.arlen),
      .m_arsize (axi_m.arsize),
      .m_arburst(axi_m.arburst),
      .m_arlock (axi_m.arlock),
      .m_arcache(axi_m.arcache),
      .m_arprot (axi_m.arprot),
      .m_arqos  (axi_m.arqos),
      .m_arvalid(axi_m.arvalid),
      .m_arready(axi_m.arready),
      .m_rid    (axi_m.rid),
      .m_rdata  (axi_m.rdata),
      .m_rresp  (axi_m.rresp),
      .m_rlast  (axi_m.rlast),
      .m_rvalid (axi_m.rvalid),
      .m_rready (axi_m.rready),
      // egress stream
      .eg_tdata (eg.tdata),
      .eg_tkeep (eg.tkeep),
      .eg_tlast (eg.tlast),
      .eg_tid   (eg_tid),
      .eg_tvalid(eg.tvalid),
      .eg_tready(eg.tready),
      // ingress stream
      .in_tdata (ing.tdata),
      .in_tkeep (ing.tkeep),
      .in_tlast (ing.tlast),
      .in_tdest (ing.tid),
      .in_tvalid(ing.tvalid),
      .in_tready(ing.tready),
      // interrupts
      .irq      (irq),
      .irq_grp  (irq_grp)
  );

  // ---------------------------------------------------------------- watchdog
  longint unsigned watchdog_limit;
  ut_env           env;

  always @(posedge clk) begin
    if (cycle == watchdog_limit && watchdog_limit != 0) begin
      ut_dv_report::error($sformatf(
                          "watchdog: the test did not end within %0d cycles;%s",
                          watchdog_limit,
                          (env != null) ? env.pending() : ""
                          ));
      ut_dv_report::finish();
    end
  end

  // ---------------------------------------------------------------- test
  initial begin
    string           test_name;
    ut_test_base     test;
    longint unsigned timeout;
    // a definite falling edge of every reset at time zero (asynchronous reset flops)
    sys.rst_n    = 1'b1;
    sys.presetn  = 1'b1;
    sys.lb_rst_n = 1'b1;
    #1ps;
    sys.rst_n      = 1'b0;
    sys.presetn    = 1'b0;
    sys.lb_rst_n   = 1'b0;
    watchdog_limit = 0;
    if (!$value$plusargs("UT_SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("UT_TEST=%s", test_name)) test_name = "mm2s_smoke";
    if ($test$plusargs("UT_VERBOSE")) ut_dv_report::verbose = 1'b1;
    env             = new(sys, apb, axi_d, axi_m, eg, ing, seed);
    env.lb_apb_vif  = lb_apb;
    env.lb_axi_vif  = lb_axi;
    env.lb_axis_vif = lb_axis;
    test            = ut_test_sel::create(test_name, env);
    if (test == null) begin
      ut_dv_report::test_name = test_name;
      ut_dv_report::error($sformatf("no test named %s", test_name));
      ut_dv_report::finish();
    end
    watchdog_limit = ut_test_base::watchdog_cycles;
    if ($value$plusargs("UT_TIMEOUT=%d", timeout)) watchdog_limit = timeout;
    test.run();
  end
endmodule
