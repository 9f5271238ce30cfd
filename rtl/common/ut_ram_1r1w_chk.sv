// ut_ram_1r1w_chk: assertions of ut_ram_1r1w, bound to every instance.
// In a cycle with wr_en (rd_en) high, the write (read) address is known and inside the
// array (DEPTH need not be a power of two). The wrapper has no reset, so neither has the
// checker; an unknown enable counts as no access. Simulation only.
module ut_ram_1r1w_chk #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic              clk,
    // write port
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr,
    input logic [ WIDTH-1:0] wr_data,
    // read port
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr
);

  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr))
  else $error("ut_ram_1r1w_chk: unknown write address");

  a_wr_addr_range :
  assert property (@(posedge clk) wr_en |-> (int'(wr_addr) < DEPTH))
  else $error("ut_ram_1r1w_chk: write address %0d beyond DEPTH %0d", wr_addr, DEPTH);

  a_wr_data_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_data))
  else $error("ut_ram_1r1w_chk: unknown write data");

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr))
  else $error("ut_ram_1r1w_chk: unknown read address");

  a_rd_addr_range :
  assert property (@(posedge clk) rd_en |-> (int'(rd_addr) < DEPTH))
  else $error("ut_ram_1r1w_chk: read address %0d beyond DEPTH %0d", rd_addr, DEPTH);

endmodule

bind ut_ram_1r1w ut_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ut_ram_1r1w_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
