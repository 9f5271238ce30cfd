// ut_rr_arb: round-robin arbiter.
// Combinational grant: one-hot among req, starting after the last granted position.
// The priority pointer moves past the granted requester when advance is high.
module ut_rr_arb #(
  parameter int N = 4,
  localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [N-1:0]     req,
  input  logic             advance,    // the grant was used this cycle
  output logic             grant_valid,
  output logic [N-1:0]     grant,      // one-hot or zero
  output logic [IDX_W-1:0] grant_idx
);
endmodule
