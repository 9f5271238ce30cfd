// ut_reset_sync: reset synchronizer, asynchronous assert and synchronous deassert.
// rst_n_out falls with rst_n_in at once and rises STAGES clk cycles after rst_n_in rises.
// Built from ut_sync_bit: the chain is reset to 0 by rst_n_in and shifts in a constant 1.
// STAGES is at least 2.
module ut_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,       // clock of the reset domain
    input  logic rst_n_in,  // asynchronous reset, active low
    output logic rst_n_out  // reset of the domain, active low, deasserted on clk
);

  // ---------------------------------------------------------------- parameter checks
  localparam int STAGES_MIN = 2;

  if (STAGES < STAGES_MIN) begin : g_chk_stages
    $fatal(1, "ut_reset_sync: STAGES must be at least 2");
  end

  // ---------------------------------------------------------------- synchronizer
  ut_sync_bit #(
      .STAGES   (STAGES),
      .RESET_VAL(1'b0)
  ) u_sync (
      .clk  (clk),
      .rst_n(rst_n_in),
      .d    (1'b1),
      .q    (rst_n_out)
  );

endmodule
