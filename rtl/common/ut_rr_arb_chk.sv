// ut_rr_arb_chk: assertions of ut_rr_arb, bound to every instance.
// The grant is one-hot or zero, only to a requester, valid exactly when some request is
// high, and grant_idx names the granted bit. Fairness: a requester that holds req high is
// granted with advance within N advanced grants; the checker counts, per requester, the
// advanced grants that went to others while it was waiting. Simulation only.
module ut_rr_arb_chk #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    // requests
    input logic [    N-1:0] req,
    input logic             advance,
    // grant
    input logic             grant_valid,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx
);

  localparam int WAIT_W = $clog2(N + 1);

  logic used;

  assign used = advance && grant_valid;

  // ---------------------------------------------------------------- grant
  a_grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("ut_rr_arb_chk: grant not one-hot");

  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("ut_rr_arb_chk: grant without request");

  a_grant_valid :
  assert property (
    @(posedge clk) disable iff (!rst_n)
    (grant_valid == (req != '0)) && (grant_valid == (grant != '0))
  )
  else $error("ut_rr_arb_chk: grant_valid does not match req and grant");

  a_grant_idx :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx])
  else $error("ut_rr_arb_chk: grant_idx does not name the granted requester");

  // ---------------------------------------------------------------- fairness
  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_W-1:0] wait_q;  // advanced grants to others while req[i] was held

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (!req[i] || (used && grant[i])) begin
        wait_q <= '0;
      end else if (used && wait_q != WAIT_W'(N)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_fair :
    assert property (
      @(posedge clk) disable iff (!rst_n)
      req[i] && used && (wait_q == WAIT_W'(N - 1)) |-> grant[i]
    )
    else $error("ut_rr_arb_chk: requester %0d not granted within %0d grants", i, N);
  end

endmodule

bind ut_rr_arb ut_rr_arb_chk #(
    .N(N)
) u_ut_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant_valid(grant_valid),
    .grant      (grant),
    .grant_idx  (grant_idx)
);
