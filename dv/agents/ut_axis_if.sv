// ut_axis_if: one AXI4-Stream port (egress or ingress) of the engine.
// TDATA and TKEEP have the stream width; tid carries TID (egress) or TDEST (ingress), four
// bits wide. Clocking block snk_cb is the sink role (drives TREADY), src_cb the source
// role (drives the beat). Inputs are sampled just before the edge, outputs change after it.
interface ut_axis_if (
    input logic clk,
    input logic rst_n
);
  import ut_cfg_pkg::*;

  longint unsigned                  cycle;  // core clock edges since time zero (from the bench)
  logic            [  STREAM_W-1:0] tdata;
  logic            [STREAM_W/8-1:0] tkeep;
  logic                             tlast;
  logic            [           3:0] tid;
  logic                             tvalid;
  logic                             tready;

  // verilator lint_off MULTIDRIVENPROC
  // Each instance has one driving role; the other role's clocking block stays unused.
  clocking snk_cb @(posedge clk);
    default input #1step output #0;
    input cycle;
    input rst_n;
    input tdata;
    input tkeep;
    input tlast;
    input tid;
    input tvalid;
    output tready;
  endclocking

  clocking src_cb @(posedge clk);
    default input #1step output #0;
    input cycle;
    input rst_n;
    output tdata;
    output tkeep;
    output tlast;
    output tid;
    output tvalid;
    input tready;
  endclocking
  // verilator lint_on MULTIDRIVENPROC
endinterface
