// ut_sync_bit: level synchronizer for one bit, STAGES flops in the destination domain.
// Technology wrapper: a synchronizer cell of the library replaces the behavioral flops.
// Latency STAGES destination cycles; no handshake.
module ut_sync_bit #(
  parameter int   STAGES    = 2,
  parameter logic RESET_VAL = 1'b0
) (
  input  logic clk,
  input  logic rst_n,
  input  logic d,
  output logic q
);
endmodule
