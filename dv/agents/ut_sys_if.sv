// ut_sys_if: clocks, resets and bench-wide signals of the top-level bench.
// The bench drives rst_n and presetn through this interface (asynchronous assertion at any
// time, for reset under traffic). cycle counts core clock edges and time-stamps every
// observation; the clocking block samples it with the other core-domain signals, so all
// agents see the same cycle number for the same edge. db_strobe is the one internal
// signal the bench watches: the core-domain doorbell write strobe of the register bank.
// lb_rst_n resets the loopback buses of the bench's self-tests, apart from the engine.
// irq_grp are the engine's group level lines (one per group of the map, bits of groups the
// configuration does not have tied low by the bench).
interface ut_sys_if (
    input logic clk,  // core clock
    input logic pclk  // APB clock
);
  logic                  rst_n;  // core reset, active low
  logic                  presetn;  // APB reset, active low
  logic                  lb_rst_n;  // reset of the self-test loopback buses, active low
  longint unsigned       cycle;  // core clock edges since time zero
  logic                  db_strobe;  // doorbell write strobe (core domain)
  logic                  irq;  // level interrupt of the engine
  logic            [7:0] irq_grp;  // group level interrupts of the engine

  clocking cb @(posedge clk);
    default input #1step output #0;
    input cycle;
    input rst_n;
    input db_strobe;
    input irq;
    input irq_grp;
  endclocking
endinterface
