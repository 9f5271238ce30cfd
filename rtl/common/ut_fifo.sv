// ut_fifo: synchronous flop FIFO.
// Latency: a written entry is readable the next cycle (no fall-through). Full throughput:
// one write and one read per cycle, also when full if a read happens in the same cycle.
// Handshakes: wr_valid/wr_ready and rd_valid/rd_ready; flush empties the FIFO next cycle.
module ut_fifo #(
  parameter int WIDTH = 8,
  parameter int DEPTH = 4,
  localparam int LEVEL_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               flush,     // synchronous clear
  // write side
  input  logic               wr_valid,
  output logic               wr_ready,  // not full
  input  logic [WIDTH-1:0]   wr_data,
  // read side
  output logic               rd_valid,  // not empty
  input  logic               rd_ready,
  output logic [WIDTH-1:0]   rd_data,   // head entry, from flops
  // status
  output logic [LEVEL_W-1:0] level
);
endmodule
