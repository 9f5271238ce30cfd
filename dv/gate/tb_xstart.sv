// tb_xstart: start from X of the synthesized link-bringup netlist of ut_dma_top (Icarus
// Verilog with the asap7 cell models; nothing is initialized, every flop starts at X).
// Sequence: clocks run with both resets high for 4 core cycles (the control outputs must
// show X there, so the run did start from X), then the reset sequence of the integration
// page: rst_n and presetn low for 16 core cycles, presetn released, rst_n 3 core cycles
// later, 200 core cycles idle; then APB reads of ID, channel 0 STATUS and an unmapped
// offset (values from the register map), each ending with PREADY within 64 pclk cycles.
// From the first falling core clock edge after the reset assertion to the end, every valid,
// ready, irq, irq_grp and PSLVERR output bit is checked at every falling edge of clk and of
// pclk: one X or Z fails the run. Engine inputs: valids 0, readys 1, data, IDs, responses,
// TLAST, TKEEP, TDEST and the idle APB address and data stay X throughout.
// Prints 'RESULT: PASS xstart' or 'RESULT: FAIL xstart <reason>'.
`timescale 1ps / 1ps
module tb_xstart;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int CORE_HALF_PS = 1000;
  localparam int APB_HALF_PS = 5000;
  localparam int APB_PHASE_PS = 3100;
  localparam int NUM_CTL = 15 + NUM_GROUPS;  // 17 in link-bringup
  localparam int APB_WAIT_MAX = 64;
  localparam int IDLE_CYCLES = 200;
  localparam logic [15:0] ADDR_ID = 16'h0000;
  localparam logic [31:0] VAL_ID = 32'h5554_444D;
  localparam logic [15:0] ADDR_CH0_STATUS = 16'h1004;
  localparam logic [31:0] VAL_CH0_STATUS = 32'h0000_0008;
  localparam logic [15:0] ADDR_UNMAPPED = 16'h2000;

  // ---------------------------------------------------------------- engine ports
  logic                   clk;
  logic                   pclk;
  logic                   rst_n;
  logic                   presetn;
  logic                   psel;
  logic                   penable;
  logic [ APB_ADDR_W-1:0] paddr;
  logic                   pwrite;
  logic [           31:0] pwdata;
  logic [            3:0] pstrb;
  logic [            2:0] pprot;
  wire  [           31:0] prdata;
  wire                    pready;
  wire                    pslverr;
  wire  [   AXI_ID_W-1:0] d_awid;
  wire  [     ADDR_W-1:0] d_awaddr;
  wire  [            7:0] d_awlen;
  wire  [            2:0] d_awsize;
  wire  [            1:0] d_awburst;
  wire                    d_awlock;
  wire  [            3:0] d_awcache;
  wire  [            2:0] d_awprot;
  wire  [            3:0] d_awqos;
  wire                    d_awvalid;
  wire  [DESC_PORT_W-1:0] d_wdata;
  wire  [DESC_STRB_W-1:0] d_wstrb;
  wire                    d_wlast;
  wire                    d_wvalid;
  wire                    d_bready;
  wire  [   AXI_ID_W-1:0] d_arid;
  wire  [     ADDR_W-1:0] d_araddr;
  wire  [            7:0] d_arlen;
  wire  [            2:0] d_arsize;
  wire  [            1:0] d_arburst;
  wire                    d_arlock;
  wire  [            3:0] d_arcache;
  wire  [            2:0] d_arprot;
  wire  [            3:0] d_arqos;
  wire                    d_arvalid;
  wire                    d_rready;
  wire  [   AXI_ID_W-1:0] m_awid;
  wire  [     ADDR_W-1:0] m_awaddr;
  wire  [            7:0] m_awlen;
  wire  [            2:0] m_awsize;
  wire  [            1:0] m_awburst;
  wire                    m_awlock;
  wire  [            3:0] m_awcache;
  wire  [            2:0] m_awprot;
  wire  [            3:0] m_awqos;
  wire                    m_awvalid;
  wire  [     DATA_W-1:0] m_wdata;
  wire  [ DATA_BYTES-1:0] m_wstrb;
  wire                    m_wlast;
  wire                    m_wvalid;
  wire                    m_bready;
  wire  [   AXI_ID_W-1:0] m_arid;
  wire  [     ADDR_W-1:0] m_araddr;
  wire  [            7:0] m_arlen;
  wire  [            2:0] m_arsize;
  wire  [            1:0] m_arburst;
  wire                    m_arlock;
  wire  [            3:0] m_arcache;
  wire  [            2:0] m_arprot;
  wire  [            3:0] m_arqos;
  wire                    m_arvalid;
  wire                    m_rready;
  wire  [   STREAM_W-1:0] eg_tdata;
  wire  [ STREAM_W/8-1:0] eg_tkeep;
  wire                    eg_tlast;
  wire  [       CH_W-1:0] eg_tid;
  wire                    eg_tvalid;
  wire                    in_tready;
  wire                    irq;
  wire  [ NUM_GROUPS-1:0] irq_grp;

  // ---------------------------------------------------------------- checked outputs
  wire  [    NUM_CTL-1:0] ctl_out;
  assign ctl_out = {
    d_awvalid,
    d_wvalid,
    d_bready,
    d_arvalid,
    d_rready,
    m_awvalid,
    m_wvalid,
    m_bready,
    m_arvalid,
    m_rready,
    eg_tvalid,
    in_tready,
    pready,
    pslverr,
    irq,
    irq_grp
  };

  // the other outputs, reported but not checked (data, addresses, IDs, burst fields, TLAST,
  // WLAST: registers without reset are allowed there)
  wire [503:0] other_out;  // 504 bits in link-bringup
  assign other_out = {
    d_awid,
    d_awaddr,
    d_awlen,
    d_awsize,
    d_awburst,
    d_awlock,
    d_awcache,
    d_awprot,
    d_awqos,
    d_wdata,
    d_wstrb,
    d_wlast,
    d_arid,
    d_araddr,
    d_arlen,
    d_arsize,
    d_arburst,
    d_arlock,
    d_arcache,
    d_arprot,
    d_arqos,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_awlock,
    m_awcache,
    m_awprot,
    m_awqos,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_arlock,
    m_arcache,
    m_arprot,
    m_arqos,
    eg_tdata,
    eg_tkeep,
    eg_tlast,
    eg_tid,
    prdata
  };

  // bit i of ctl_out: irq_grp[i] below NUM_GROUPS, then the 15 one-bit outputs
  function automatic string ctl_name(int i);
    if (i < NUM_GROUPS) return $sformatf("irq_grp[%0d]", i);
    case (i - NUM_GROUPS)
      14:      return "d_awvalid";
      13:      return "d_wvalid";
      12:      return "d_bready";
      11:      return "d_arvalid";
      10:      return "d_rready";
      9:       return "m_awvalid";
      8:       return "m_wvalid";
      7:       return "m_bready";
      6:       return "m_arvalid";
      5:       return "m_rready";
      4:       return "eg_tvalid";
      3:       return "in_tready";
      2:       return "pready";
      1:       return "pslverr";
      0:       return "irq";
      default: return "";
    endcase
  endfunction

  // ---------------------------------------------------------------- engine
  ut_dma_top u_dut (
      // clocks and resets
      .clk      (clk),
      .rst_n    (rst_n),
      .pclk     (pclk),
      .presetn  (presetn),
      // APB4
      .psel     (psel),
      .penable  (penable),
      .paddr    (paddr),
      .pwrite   (pwrite),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      // descriptor port
      .d_awid   (d_awid),
      .d_awaddr (d_awaddr),
      .d_awlen  (d_awlen),
      .d_awsize (d_awsize),
      .d_awburst(d_awburst),
      .d_awlock (d_awlock),
      .d_awcache(d_awcache),
      .d_awprot (d_awprot),
      .d_awqos  (d_awqos),
      .d_awvalid(d_awvalid),
      .d_awready(1'b1),
      .d_wdata  (d_wdata),
      .d_wstrb  (d_wstrb),
      .d_wlast  (d_wlast),
      .d_wvalid (d_wvalid),
      .d_wready (1'b1),
      .d_bid    ({AXI_ID_W{1'bx}}),
      .d_bresp  (2'bxx),
      .d_bvalid (1'b0),
      .d_bready (d_bready),
      .d_arid   (d_arid),
      .d_araddr (d_araddr),
      .d_arlen  (d_arlen),
      .d_arsize (d_arsize),
      .d_arburst(d_arburst),
      .d_arlock (d_arlock),
      .d_arcache(d_arcache),
      .d_arprot (d_arprot),
      .d_arqos  (d_arqos),
      .d_arvalid(d_arvalid),
      .d_arready(1'b1),
      .d_rid    ({AXI_ID_W{1'bx}}),
      .d_rdata  ({DESC_PORT_W{1'bx}}),
      .d_rresp  (2'bxx),
      .d_rlast  (1'bx),
      .d_rvalid (1'b0),
      .d_rready (d_rready),
      // data port
      .m_awid   (m_awid),
      .m_awaddr (m_awaddr),
      .m_awlen  (m_awlen),
      .m_awsize (m_awsize),
      .m_awburst(m_awburst),
      .m_awlock (m_awlock),
      .m_awcache(m_awcache),
      .m_awprot (m_awprot),
      .m_awqos  (m_awqos),
      .m_awvalid(m_awvalid),
      .m_awready(1'b1),
      .m_wdata  (m_wdata),
      .m_wstrb  (m_wstrb),
      .m_wlast  (m_wlast),
      .m_wvalid (m_wvalid),
      .m_wready (1'b1),
      .m_bid    ({AXI_ID_W{1'bx}}),
      .m_bresp  (2'bxx),
      .m_bvalid (1'b0),
      .m_bready (m_bready),
      .m_arid   (m_arid),
      .m_araddr (m_araddr),
      .m_arlen  (m_arlen),
      .m_arsize (m_arsize),
      .m_arburst(m_arburst),
      .m_arlock (m_arlock),
      .m_arcache(m_arcache),
      .m_arprot (m_arprot),
      .m_arqos  (m_arqos),
      .m_arvalid(m_arvalid),
      .m_arready(1'b1),
      .m_rid    ({AXI_ID_W{1'bx}}),
      .m_rdata  ({DATA_W{1'bx}}),
      .m_rresp  (2'bxx),
      .m_rlast  (1'bx),
      .m_rvalid (1'b0),
      .m_rready (m_rready),
      // egress stream
      .eg_tdata (eg_tdata),
      .eg_tkeep (eg_tkeep),
      .eg_tlast (eg_tlast),
      .eg_tid   (eg_tid),
      .eg_tvalid(eg_tvalid),
      .eg_tready(1'b1),
      // ingress stream
      .in_tdata ({STREAM_W{1'bx}}),
      .in_tkeep ({(STREAM_W / 8) {1'bx}}),
      .in_tlast (1'bx),
      .in_tdest (4'bxxxx),
      .in_tvalid(1'b0),
      .in_tready(in_tready),
      // interrupt
      .irq      (irq),
      .irq_grp  (irq_grp)
  );

  // ---------------------------------------------------------------- clocks
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF_PS) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(APB_PHASE_PS);
    forever #(APB_HALF_PS) pclk = ~pclk;
  end

  // ---------------------------------------------------------------- X check
  logic checking;
  int   x_fails;
  int   apb_fails;
  int   checks;

  task automatic check_ctl(input string edge_name);
    for (int i = 0; i < NUM_CTL; i++) begin
      if (ctl_out[i] !== 1'b0 && ctl_out[i] !== 1'b1) begin
        x_fails++;
        if (x_fails <= 20) begin
          $display("xstart: %s is %b at %0t ps (%s edge)", ctl_name(i), ctl_out[i], $time,
                   edge_name);
        end
      end
    end
    checks++;
  endtask

  always @(negedge clk) if (checking) check_ctl("clk falling");
  always @(negedge pclk) if (checking) check_ctl("pclk falling");

  // ---------------------------------------------------------------- APB read
  // Drives just after a rising pclk edge and samples at the falling edge before the one
  // that completes the transfer. Ends with err = 1'bx when PREADY does not rise in time.
  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output logic err);
    int waited;
    @(posedge pclk);
    #1;
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = 1'b0;
    pwdata  = 32'h0;
    pstrb   = 4'h0;
    pprot   = 3'h0;
    @(posedge pclk);
    #1;
    penable = 1'b1;
    waited  = 0;
    data    = 32'hx;
    err     = 1'bx;
    forever begin
      @(negedge pclk);
      if (pready === 1'b1) begin
        data = prdata;
        err  = pslverr;
        break;
      end
      waited++;
      if (waited > APB_WAIT_MAX) break;
    end
    @(posedge pclk);
    #1;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 'x;
    pwrite  = 1'bx;
    pwdata  = 'x;
    pstrb   = 'x;
    pprot   = 'x;
  endtask

  task automatic expect_read(input string what, input logic [15:0] addr,
                             input logic [31:0] exp_data, input logic exp_err);
    logic [31:0] data;
    logic        err;
    apb_read(addr, data, err);
    if (err !== exp_err || data !== exp_data) begin
      apb_fails++;
      $display("xstart: APB read of %s (0x%04h): PRDATA 0x%08h PSLVERR %b, expected 0x%08h %b",
               what, addr, data, err, exp_data, exp_err);
    end else begin
      $display("xstart: APB read of %s (0x%04h): PRDATA 0x%08h PSLVERR %b", what, addr, data, err);
    end
  endtask

  // ---------------------------------------------------------------- sequence
  int unknown_at_start;
  int out_bits;
  int out_unknown;

  initial begin
    checking  = 1'b0;
    x_fails   = 0;
    apb_fails = 0;
    checks    = 0;
    rst_n     = 1'b1;
    presetn   = 1'b1;
    psel      = 1'b0;
    penable   = 1'b0;
    paddr     = 'x;
    pwrite    = 1'bx;
    pwdata    = 'x;
    pstrb     = 'x;
    pprot     = 'x;
    // the state as it comes up: no reset yet
    repeat (4) @(posedge clk);
    @(negedge clk);
    unknown_at_start = 0;
    for (int i = 0; i < NUM_CTL; i++) begin
      if (ctl_out[i] !== 1'b0 && ctl_out[i] !== 1'b1) unknown_at_start++;
      else $display("xstart: before reset, %s is already %b", ctl_name(i), ctl_out[i]);
    end
    $display("xstart: before reset, %0d of %0d checked outputs are X or Z", unknown_at_start,
             NUM_CTL);
    if (unknown_at_start == 0) begin
      $display("xstart: no checked output is X before reset: the run did not start from X");
    end
    // the reset sequence
    @(posedge clk);
    #(CORE_HALF_PS / 4);
    rst_n    = 1'b0;
    presetn  = 1'b0;
    checking = 1'b1;
    repeat (16) @(posedge clk);
    #1234;
    presetn = 1'b1;
    repeat (3) @(posedge clk);
    #321;
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);
    // the register port answers with known data and PSLVERR
    expect_read("ID", ADDR_ID, VAL_ID, 1'b0);
    expect_read("channel 0 STATUS", ADDR_CH0_STATUS, VAL_CH0_STATUS, 1'b0);
    expect_read("an unmapped offset", ADDR_UNMAPPED, 32'h0, 1'b1);
    repeat (20) @(posedge clk);
    @(negedge clk);
    checking    = 1'b0;
    // the other outputs, for the record
    out_bits    = $bits(other_out);
    out_unknown = count_unknown(other_out);
    $display("xstart: not checked: %0d of %0d bits of the other outputs are X or Z at the end",
             out_unknown, out_bits);
    $display("xstart: %0d samples of %0d outputs from the reset assertion on, %0d X or Z", checks,
             NUM_CTL, x_fails);
    if (unknown_at_start != 0 && x_fails == 0 && apb_fails == 0) begin
      $display("RESULT: PASS xstart");
    end else begin
      $display("RESULT: FAIL xstart (%0d X or Z samples, %0d wrong APB reads, %0d X before reset)",
               x_fails, apb_fails, unknown_at_start);
    end
    $finish;
  end

  function automatic int count_unknown(input logic [503:0] v);
    int n;
    n = 0;
    for (int i = 0; i < 504; i++) if (v[i] !== 1'b0 && v[i] !== 1'b1) n++;
    return n;
  endfunction
endmodule
