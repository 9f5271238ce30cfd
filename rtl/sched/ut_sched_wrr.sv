// ut_sched_wrr: weighted round-robin choice among the channels of one priority level.
// A channel chosen by the round-robin arbiter (ut_rr_arb, advanced at that grant) keeps the
// turn for max(weight, 1) consecutive grants of the level while it stays ready (work and
// resources; its own pipeline mask does not end the turn). While the holder is masked the
// level offers no candidate, so its grants stay consecutive. The turn ends early when the
// holder is no longer ready; the next choice starts after the holder.
// Combinational candidate from req, ready and the turn registers; take is the cycle's
// decision that the candidate becomes the grant (no combinational path from take to the
// candidate).
module ut_sched_wrr #(
    parameter  int N        = 16,
    parameter  int WEIGHT_W = 4,
    localparam int IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // requests of the level
    input  logic [    N-1:0]               req,         // eligible now
    input  logic [    N-1:0]               ready,       // work and resources, pipeline mask ignored
    input  logic [    N-1:0][WEIGHT_W-1:0] weight,      // grants per turn (0 acts as 1)
    // candidate of the level
    input  logic                           take,        // the candidate is granted this cycle
    output logic                           cand_valid,
    output logic [    N-1:0]               cand,        // one-hot or zero
    output logic [IDX_W-1:0]               cand_idx
);

  if (N < 1 || N > 16) begin : g_chk_n
    $fatal(1, "ut_sched_wrr: N must be 1 to 16");
  end
  if (WEIGHT_W < 1 || WEIGHT_W > 8) begin : g_chk_weight_w
    $fatal(1, "ut_sched_wrr: WEIGHT_W must be 1 to 8");
  end

  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1);

  // ---------------------------------------------------------------- round-robin arbiter
  logic             arb_valid;
  logic [    N-1:0] arb_grant;
  logic [IDX_W-1:0] arb_idx;
  logic             arb_advance;

  ut_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (arb_advance),
      .grant_valid(arb_valid),
      .grant      (arb_grant),
      .grant_idx  (arb_idx)
  );

  // ---------------------------------------------------------------- turn
  logic                turn_valid_q;  // a holder keeps the turn
  logic [       N-1:0] turn_holder_q;  // one-hot
  logic [   IDX_W-1:0] turn_idx_q;
  logic [WEIGHT_W-1:0] turn_left_q;  // grants of the turn still to come
  logic                turn_active;  // turn valid and the holder still ready
  logic                holder_req;  // the holder is eligible now
  logic [WEIGHT_W-1:0] arb_weight;  // weight of the arbiter's choice

  always_comb begin
    turn_active = turn_valid_q && ((ready & turn_holder_q) != '0);
    holder_req  = ((req & turn_holder_q) != '0);
  end

  always_comb begin
    arb_weight = '0;
    for (int i = 0; i < N; i++) begin
      if (arb_grant[i]) arb_weight = arb_weight | weight[i];
    end
  end

  always_comb begin
    if (turn_active) begin
      cand_valid = holder_req;
      cand       = req & turn_holder_q;
      cand_idx   = turn_idx_q;
    end else begin
      cand_valid = arb_valid;
      cand       = arb_grant;
      cand_idx   = arb_idx;
    end
  end

  assign arb_advance = take && !turn_active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid_q  <= 1'b0;
      turn_holder_q <= '0;
      turn_idx_q    <= '0;
      turn_left_q   <= '0;
    end else if (take && turn_active) begin
      // a grant of the holder's turn
      turn_left_q  <= turn_left_q - WEIGHT_ONE;
      turn_valid_q <= (turn_left_q != WEIGHT_ONE);
    end else if (take) begin
      // a new turn; weight 0 and 1 give a single grant
      turn_valid_q  <= (arb_weight > WEIGHT_ONE);
      turn_holder_q <= arb_grant;
      turn_idx_q    <= arb_idx;
      turn_left_q   <= arb_weight - WEIGHT_ONE;
    end else if (turn_valid_q && !turn_active) begin
      // the holder ran out of work or resources
      turn_valid_q <= 1'b0;
    end
  end

endmodule
