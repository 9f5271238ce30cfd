// ut_ram_1p_chk: assertions of ut_ram_1p, bound to every instance.
// In a cycle with en high, we and addr are known and addr is inside the array (DEPTH
// need not be a power of two). The wrapper has no reset, so neither has the checker;
// an unknown en counts as no access. Simulation only.
module ut_ram_1p_chk #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic [ WIDTH-1:0] wdata
);

  a_ctrl_known :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("ut_ram_1p_chk: unknown we or address in an access");

  a_addr_range :
  assert property (@(posedge clk) en |-> (int'(addr) < DEPTH))
  else $error("ut_ram_1p_chk: address %0d beyond DEPTH %0d", addr, DEPTH);

  a_wdata_known :
  assert property (@(posedge clk) en && we |-> !$isunknown(wdata))
  else $error("ut_ram_1p_chk: unknown write data");

endmodule

bind ut_ram_1p ut_ram_1p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ut_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata)
);
