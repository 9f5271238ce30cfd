// ut_reg_slice: full-throughput register slice (skid buffer).
// Latency 1 cycle. out_valid, out_data and in_ready all come from flops, so the slice
// cuts the forward and the backward timing path. One transfer per cycle sustained.
module ut_reg_slice #(
  parameter int WIDTH = 8
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic             in_valid,
  output logic             in_ready,
  input  logic [WIDTH-1:0] in_data,
  output logic             out_valid,
  input  logic             out_ready,
  output logic [WIDTH-1:0] out_data
);
endmodule
