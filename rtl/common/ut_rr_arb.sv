// ut_rr_arb: round-robin arbiter.
// Combinational grant (latency 0): one-hot among req, starting after the last granted
// position; no handshake beyond req and advance.
// The priority pointer moves past the granted requester when advance is high.
// grant_valid = |req; grant and grant_idx depend on req and the pointer register only
// (advance is not in the grant path). After reset requester 0 has the highest priority.
// N is 1 to 16. Fairness: a requester that holds req high is granted with advance within
// N advanced grants.
module ut_rr_arb #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    // requests
    input  logic [    N-1:0] req,
    input  logic             advance,      // the grant was used this cycle
    // grant
    output logic             grant_valid,
    output logic [    N-1:0] grant,        // one-hot or zero
    output logic [IDX_W-1:0] grant_idx
);

  // ---------------------------------------------------------------- parameter checks
  localparam int N_MAX = 16;

  if (N < 1 || N > N_MAX) begin : g_chk_n
    $fatal(1, "ut_rr_arb: N must be 1 to 16");
  end

  localparam logic [IDX_W-1:0] IDX_LAST = IDX_W'(N - 1);

  // ---------------------------------------------------------------- state
  logic [IDX_W-1:0] last_idx_q;  // index of the last advanced grant
  logic [    N-1:0] upper_mask;  // positions after last_idx_q
  logic [    N-1:0] req_upper;
  logic [    N-1:0] pick_req;
  logic [    N-1:0] grant_1h;
  logic [IDX_W-1:0] grant_enc;

  // ---------------------------------------------------------------- priority mask
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper_mask[i] = (IDX_W'(i) > last_idx_q);
    end
  end

  assign req_upper = req & upper_mask;
  assign pick_req  = (req_upper != '0) ? req_upper : req;

  // ---------------------------------------------------------------- lowest set bit
  always_comb begin
    logic found;
    found    = 1'b0;
    grant_1h = '0;
    for (int i = 0; i < N; i++) begin
      if (pick_req[i] && !found) begin
        grant_1h[i] = 1'b1;
        found       = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- index encoder
  always_comb begin
    grant_enc = '0;
    for (int i = 0; i < N; i++) begin
      if (grant_1h[i]) grant_enc = grant_enc | IDX_W'(i);
    end
  end

  // ---------------------------------------------------------------- pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_idx_q <= IDX_LAST;
    end else if (advance && grant_valid) begin
      last_idx_q <= grant_enc;
    end
  end

  assign grant_valid = (req != '0);
  assign grant       = grant_1h;
  assign grant_idx   = grant_enc;

endmodule
