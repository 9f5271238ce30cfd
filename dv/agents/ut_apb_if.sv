// ut_apb_if: APB4 bus between the bench's APB master and the register port.
// Clocking block mst_cb drives the manager signals one edge after a decision and samples
// PREADY, PRDATA and PSLVERR just before the edge; slv_cb is the subordinate role of the
// loopback self-test. Only one role drives the signals of an instance.
interface ut_apb_if (
    input logic pclk,
    input logic presetn
);
  import ut_pkg::*;

  logic                  psel;
  logic                  penable;
  logic [APB_ADDR_W-1:0] paddr;
  logic                  pwrite;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;

  // verilator lint_off MULTIDRIVENPROC
  // Each instance has one driving role; the other role's clocking block stays unused.
  clocking mst_cb @(posedge pclk);
    default input #1step output #0;
    output psel;
    output penable;
    output paddr;
    output pwrite;
    output pwdata;
    output pstrb;
    output pprot;
    input prdata;
    input pready;
    input pslverr;
    input presetn;
  endclocking

  clocking slv_cb @(posedge pclk);
    default input #1step output #0;
    input psel;
    input penable;
    input paddr;
    input pwrite;
    input pwdata;
    input pstrb;
    input pprot;
    output prdata;
    output pready;
    output pslverr;
    input presetn;
  endclocking
  // verilator lint_on MULTIDRIVENPROC
endinterface
