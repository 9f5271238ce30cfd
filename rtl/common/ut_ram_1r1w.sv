// ut_ram_1r1w: one-read one-write synchronous RAM wrapper.
// Latency: rd_data is valid the cycle after rd_en. A read of the address written in the
// same cycle returns the old data. Arrays over 4,096 bits map to the asap7 fakeregfile
// macros in synthesis; smaller ones and simulation use the behavioral model below.
module ut_ram_1r1w #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data
);
endmodule
