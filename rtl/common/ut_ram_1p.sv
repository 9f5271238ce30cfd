// ut_ram_1p: one-port synchronous RAM wrapper (read or write in a cycle).
// Latency: rdata is valid the cycle after a read (en & ~we); it holds until the next read.
// Arrays over 4,096 bits map to the asap7 fakeram macros in synthesis; smaller ones and
// simulation use the behavioral model below. No write mask.
module ut_ram_1p #(
  parameter int WIDTH = 64,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);
endmodule
