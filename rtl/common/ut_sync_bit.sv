// ut_sync_bit: level synchronizer for one bit, STAGES flops in the destination domain.
// Technology wrapper: a synchronizer cell of the library replaces the behavioral flops.
// The asap7 library has no dedicated synchronizer cell, so the behavioral flops are also
// the synthesized form; they stay together as one chain (no logic between the stages).
// Latency STAGES destination cycles; no handshake. The asynchronous reset sets every
// stage to RESET_VAL. STAGES is at least 2.
module ut_sync_bit #(
    parameter int   STAGES    = 2,
    parameter logic RESET_VAL = 1'b0
) (
    input  logic clk,    // destination clock
    input  logic rst_n,  // destination reset, active low, asynchronous
    input  logic d,      // asynchronous input
    output logic q       // synchronized level
);

  // ---------------------------------------------------------------- parameter checks
  localparam int STAGES_MIN = 2;

  if (STAGES < STAGES_MIN) begin : g_chk_stages
    $fatal(1, "ut_sync_bit: STAGES must be at least 2");
  end

  // ---------------------------------------------------------------- synchronizer chain
  // Used as a reset synchronizer, the last stage is the asynchronous reset of a domain and
  // also the disable condition of its assertions, which lint counts as a synchronous use.
  // verilator lint_off SYNCASYNCNET
  logic [STAGES-1:0] sync_q;
  // verilator lint_on SYNCASYNCNET

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= {STAGES{RESET_VAL}};
    end else begin
      sync_q <= {sync_q[STAGES-2:0], d};
    end
  end

  assign q = sync_q[STAGES-1];

endmodule
