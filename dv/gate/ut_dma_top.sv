// ut_dma_top (gate-level stand-in): the synthesized netlist of ut_dma_top, whose top module
// the gate-level build renames to ut_dma_top_netlist, under the RTL top level's name and
// ports, so that the bench (tb_top, dv/dv.f with its bound port checkers) runs on it
// unchanged. It adds the nets of the RTL top level that the bench reads by name:
// core_rst_n and apb_rst_n (the bound port checkers) are the netlist's nets of those names;
// regs_fetch_db_valid (the doorbell strobe that tb_top watches) is the output of the
// netlist flop of that register (its QN inverted). lbuf_sched_slots, rd_sched_room and
// rd_sched_held have no net of their name in the netlist and are X here; the gate build
// (define UT_GATE_NETLIST) reads none of them: its tests take their figures from the ports.
// No logic and no latency of its own; the handshakes are the engine's.
module ut_dma_top
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    // ---------------------------------------------------------------- clocks and resets
    input  logic                   clk,        // core clock
    input  logic                   rst_n,      // core reset, active low, asynchronous
    input  logic                   pclk,       // APB clock
    input  logic                   presetn,    // APB reset, active low, asynchronous
    // ---------------------------------------------------------------- APB4 slave
    input  logic                   psel,
    input  logic                   penable,
    input  logic [ APB_ADDR_W-1:0] paddr,
    input  logic                   pwrite,
    input  logic [           31:0] pwdata,
    input  logic [            3:0] pstrb,
    input  logic [            2:0] pprot,
    output logic [           31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    // ---------------------------------------------------------------- AXI4 descriptor port
    // write address
    output logic [   AXI_ID_W-1:0] d_awid,
    output logic [     ADDR_W-1:0] d_awaddr,
    output logic [            7:0] d_awlen,
    output logic [            2:0] d_awsize,
    output logic [            1:0] d_awburst,
    output logic                   d_awlock,
    output logic [            3:0] d_awcache,
    output logic [            2:0] d_awprot,
    output logic [            3:0] d_awqos,
    output logic                   d_awvalid,
    input  logic                   d_awready,
    // write data
    output logic [DESC_PORT_W-1:0] d_wdata,
    output logic [DESC_STRB_W-1:0] d_wstrb,
    output logic                   d_wlast,
    output logic                   d_wvalid,
    input  logic                   d_wready,
    // write response
    input  logic [   AXI_ID_W-1:0] d_bid,
    input  logic [            1:0] d_bresp,
    input  logic                   d_bvalid,
    output logic                   d_bready,
    // read address
    output logic [   AXI_ID_W-1:0] d_arid,
    output logic [     ADDR_W-1:0] d_araddr,
    output logic [            7:0] d_arlen,
    output logic [            2:0] d_arsize,
    output logic [            1:0] d_arburst,
    output logic                   d_arlock,
    output logic [            3:0] d_arcache,
    output logic [            2:0] d_arprot,
    output logic [            3:0] d_arqos,
    output logic                   d_arvalid,
    input  logic                   d_arready,
    // read data
    input  logic [   AXI_ID_W-1:0] d_rid,
    input  logic [DESC_PORT_W-1:0] d_rdata,
    input  logic [            1:0] d_rresp,
    input  logic                   d_rlast,
    input  logic                   d_rvalid,
    output logic                   d_rready,
    // ---------------------------------------------------------------- AXI4 data port
    // write address
    output logic [   AXI_ID_W-1:0] m_awid,
    output logic [     ADDR_W-1:0] m_awaddr,
    output logic [            7:0] m_awlen,
    output logic [            2:0] m_awsize,
    output logic [            1:0] m_awburst,
    output logic                   m_awlock,
    output logic [            3:0] m_awcache,
    output logic [            2:0] m_awprot,
    output logic [            3:0] m_awqos,
    output logic                   m_awvalid,
    input  logic                   m_awready,
    // write data
    output logic [     DATA_W-1:0] m_wdata,
    output logic [ DATA_BYTES-1:0] m_wstrb,
    output logic                   m_wlast,
    output logic                   m_wvalid,
    input  logic                   m_wready,
    // write response
    input  logic [   AXI_ID_W-1:0] m_bid,
    input  logic [            1:0] m_bresp,
    input  logic                   m_bvalid,
    output logic                   m_bready,
    // read address
    output logic [   AXI_ID_W-1:0] m_arid,
    output logic [     ADDR_W-1:0] m_araddr,
    output logic [            7:0] m_arlen,
    output logic [            2:0] m_arsize,
    output logic [            1:0] m_arburst,
    output logic                   m_arlock,
    output logic [            3:0] m_arcache,
    output logic [            2:0] m_arprot,
    output logic [            3:0] m_arqos,
    output logic                   m_arvalid,
    input  logic                   m_arready,
    // read data
    input  logic [   AXI_ID_W-1:0] m_rid,
    input  logic [     DATA_W-1:0] m_rdata,
    input  logic [            1:0] m_rresp,
    input  logic                   m_rlast,
    input  logic                   m_rvalid,
    output logic                   m_rready,
    // ---------------------------------------------------------------- egress AXI4-Stream
    output logic [   STREAM_W-1:0] eg_tdata,
    output logic [ STREAM_W/8-1:0] eg_tkeep,
    output logic                   eg_tlast,
    output logic [       CH_W-1:0] eg_tid,     // channel
    output logic                   eg_tvalid,
    input  logic                   eg_tready,
    // ---------------------------------------------------------------- ingress AXI4-Stream
    input  logic [   STREAM_W-1:0] in_tdata,
    input  logic [ STREAM_W/8-1:0] in_tkeep,
    input  logic                   in_tlast,
    input  logic [            3:0] in_tdest,   // channel
    input  logic                   in_tvalid,
    output logic                   in_tready,
    // ---------------------------------------------------------------- interrupts
    output logic                   irq,        // level, OR of enabled status bits
    output logic [ NUM_GROUPS-1:0] irq_grp     // level, one per channel group
);

  ut_dma_top_netlist u_net (.*);

  // ---------------------------------------------------------------- nets read by name
  logic                        core_rst_n;
  logic                        apb_rst_n;
  logic                        regs_fetch_db_valid;
  slot_status_t                lbuf_sched_slots;
  logic         [CREDIT_W-1:0] rd_sched_room;
  logic         [  NUM_CH-1:0] rd_sched_held;

  assign core_rst_n          = u_net.core_rst_n;
  assign apb_rst_n           = u_net.apb_rst_n;
  assign regs_fetch_db_valid = !u_net.\u_regs.u_bank.regs_fetch_db_valid$_DFF_PN0_ .QN;
  assign lbuf_sched_slots    = 'x;
  assign rd_sched_room       = 'x;
  assign rd_sched_held       = 'x;

endmodule
