// ut_reset_sync: reset synchronizer, asynchronous assert and synchronous deassert.
// rst_n_out falls with rst_n_in at once and rises STAGES clk cycles after rst_n_in rises.
module ut_reset_sync #(
  parameter int STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);
endmodule
