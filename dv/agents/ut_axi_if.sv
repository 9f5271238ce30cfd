// ut_axi_if: one AXI4 port between a manager and the bench's memory model.
// Widths are those of the data port (DATA_W data, ADDR_W address, 6-bit IDs); the narrower
// descriptor port uses the low DESC_PORT_W data bits and DESC_STRB_W strobes, and the
// bench ties the unused upper bits to zero. Clocking block mem_cb is the subordinate
// (memory) role, mst_cb the manager role of the loopback self-test. Outputs change one
// edge after a decision; inputs are sampled just before the edge, so a handshake is seen
// in the same cycle by both roles.
interface ut_axi_if (
    input logic clk,
    input logic rst_n
);
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  longint unsigned                  cycle;  // core clock edges since time zero (from the bench)

  // manager to subordinate
  logic            [  AXI_ID_W-1:0] awid;
  logic            [    ADDR_W-1:0] awaddr;
  logic            [           7:0] awlen;
  logic            [           2:0] awsize;
  logic            [           1:0] awburst;
  logic                             awlock;
  logic            [           3:0] awcache;
  logic            [           2:0] awprot;
  logic            [           3:0] awqos;
  logic                             awvalid;
  logic            [    DATA_W-1:0] wdata;
  logic            [DATA_BYTES-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             bready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [    ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic                             arlock;
  logic            [           3:0] arcache;
  logic            [           2:0] arprot;
  logic            [           3:0] arqos;
  logic                             arvalid;
  logic                             rready;
  // subordinate to manager
  logic                             awready;
  logic                             wready;
  logic            [  AXI_ID_W-1:0] bid;
  logic            [           1:0] bresp;
  logic                             bvalid;
  logic                             arready;
  logic            [  AXI_ID_W-1:0] rid;
  logic            [    DATA_W-1:0] rdata;
  logic            [           1:0] rresp;
  logic                             rlast;
  logic                             rvalid;

  // verilator lint_off MULTIDRIVENPROC
  // Each instance has one driving role; the other role's clocking block stays unused.
  clocking mem_cb @(posedge clk);
    default input #1step output #0;
    input cycle;
    input rst_n;
    input awid;
    input awaddr;
    input awlen;
    input awsize;
    input awburst;
    input awlock;
    input awcache;
    input awprot;
    input awqos;
    input awvalid;
    input wdata;
    input wstrb;
    input wlast;
    input wvalid;
    input bready;
    input arid;
    input araddr;
    input arlen;
    input arsize;
    input arburst;
    input arlock;
    input arcache;
    input arprot;
    input arqos;
    input arvalid;
    input rready;
    output awready;
    output wready;
    output bid;
    output bresp;
    output bvalid;
    output arready;
    output rid;
    output rdata;
    output rresp;
    output rlast;
    output rvalid;
  endclocking

  clocking mst_cb @(posedge clk);
    default input #1step output #0;
    input cycle;
    input rst_n;
    output awid;
    output awaddr;
    output awlen;
    output awsize;
    output awburst;
    output awlock;
    output awcache;
    output awprot;
    output awqos;
    output awvalid;
    output wdata;
    output wstrb;
    output wlast;
    output wvalid;
    output bready;
    output arid;
    output araddr;
    output arlen;
    output arsize;
    output arburst;
    output arlock;
    output arcache;
    output arprot;
    output arqos;
    output arvalid;
    output rready;
    input awready;
    input wready;
    input bid;
    input bresp;
    input bvalid;
    input arready;
    input rid;
    input rdata;
    input rresp;
    input rlast;
    input rvalid;
  endclocking
  // verilator lint_on MULTIDRIVENPROC
endinterface
