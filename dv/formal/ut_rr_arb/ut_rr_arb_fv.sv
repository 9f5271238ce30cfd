// ut_rr_arb_fv: formal wrapper of ut_rr_arb (proof harness; it also builds in Verilator).
// Requests and advance are free inputs. Proved, in every reachable state: the grant is
// one-hot or zero, goes only to a requester, is valid exactly when some request is high,
// and grant_idx names the granted bit. Fairness: a requester that holds its request high
// is granted within N advanced grants; the wrapper counts, per requester, the advanced
// grants that went to others while it waited, and proves that the count never reaches N
// and that the grant that would make it N goes to the waiting requester.
// Each property is one clocked expression, the form that the formal front end accepts.
// Assumption: the first cycle is a reset cycle; reset may come again at any time.
// With UT_FV_INDUCTION defined, an invariant over the priority pointer is added (and
// proved) so that k-induction closes; the PDR proof runs without it.
module ut_rr_arb_fv #(
    parameter  int N     = 4,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic         clk,
    input logic         rst_n,
    // arbiter inputs
    input logic [N-1:0] req,
    input logic         advance
);

  localparam int WAIT_W = $clog2(N + 1);
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(N);
  localparam logic [WAIT_W-1:0] WAIT_LAST = WAIT_W'(N - 1);
  localparam logic [WAIT_W-1:0] WAIT_ONE = WAIT_W'(1);

  // ---------------------------------------------------------------- design under proof
  logic             grant_valid;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;

  ut_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant_valid(grant_valid),
      .grant      (grant),
      .grant_idx  (grant_idx)
  );

  logic used;  // an advanced grant

  assign used = advance && grant_valid;

  // ---------------------------------------------------------------- initial reset
  // Formal initial state only: the first cycle of every trace is a reset cycle.
  logic fv_first_q = 1'b1;

  always_ff @(posedge clk) begin
    fv_first_q <= 1'b0;
  end

  m_first_reset :
  assume property (@(posedge clk) !fv_first_q || !rst_n);

  // ---------------------------------------------------------------- grant
  a_grant_onehot0 :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(grant) <= 1);

  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grant_valid == (req != '0)) && (grant_valid == (grant != '0)));

  a_grant_idx :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid || grant[grant_idx]);

  // ---------------------------------------------------------------- fairness
  logic [N-1:0][WAIT_W-1:0] wait_q;  // advanced grants to others while req[i] was held

  for (genvar i = 0; i < N; i++) begin : g_fair
    logic [WAIT_W-1:0] wait_d;

    always_comb begin
      wait_d = wait_q[i];
      if (!req[i] || (used && grant[i])) begin
        wait_d = '0;
      end else if (used && (wait_q[i] != WAIT_MAX)) begin
        wait_d = wait_q[i] + WAIT_ONE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[i] <= '0;
      end else begin
        wait_q[i] <= wait_d;
      end
    end

    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] <= WAIT_LAST);

    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(req[i] && used && (wait_q[i] == WAIT_LAST)) || grant[i]);

    c_wait_last :
    cover property (@(posedge clk) disable iff (!rst_n) req[i] && used && (wait_q[i] == WAIT_LAST));
  end

  // ---------------------------------------------------------------- induction invariants
`ifdef UT_FV_INDUCTION
  localparam logic [IDX_W-1:0] IDX_LAST = IDX_W'(N - 1);
  localparam int DIST_W = WAIT_W + 1;

  i_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.last_idx_q <= IDX_LAST);

  // Each advanced grant to another requester moves the pointer closer to a waiting one:
  // the count plus the distance from the pointer to the requester (1 to N) is at most N.
  for (genvar i = 0; i < N; i++) begin : g_ind
    logic [DIST_W-1:0] ptr_dist;

    always_comb begin
      if (IDX_W'(i) > u_dut.last_idx_q) begin
        ptr_dist = DIST_W'(i) - DIST_W'(u_dut.last_idx_q);
      end else begin
        ptr_dist = DIST_W'(i + N) - DIST_W'(u_dut.last_idx_q);
      end
    end

    i_wait_dist :
    assert property (@(posedge clk) disable iff (!rst_n)
      (DIST_W'(wait_q[i]) + ptr_dist) <= DIST_W'(N));
  end
`endif

endmodule
