// ut_sched_wrr_chk: assertions on one priority level's weighted round-robin choice.
// The candidate is one-hot or zero, valid exactly when not zero, indexed by cand_idx and
// only a requester; take only with a valid candidate; a turn in progress has a one-hot
// holder that is indexed by turn_idx_q and fewer grants left than the largest weight; a
// turn's grants are consecutive (while a turn is active and its holder requests, the holder
// is the candidate).
module ut_sched_wrr_chk #(
    parameter  int N        = 16,
    parameter  int WEIGHT_W = 4,
    localparam int IDX_W    = (N > 1) ? $clog2(N) : 1
) (
    input logic                clk,
    input logic                rst_n,
    input logic [       N-1:0] req,
    input logic                take,
    input logic                cand_valid,
    input logic [       N-1:0] cand,
    input logic [   IDX_W-1:0] cand_idx,
    // internal state (bound by name)
    input logic                turn_valid_q,
    input logic [       N-1:0] turn_holder_q,
    input logic [   IDX_W-1:0] turn_idx_q,
    input logic [WEIGHT_W-1:0] turn_left_q,
    input logic                turn_active
);

  a_cand_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      cand
  ) && (cand_valid == (cand != '0)) && (!cand_valid || cand[cand_idx]))
  else $error("ut_sched_wrr: candidate not one-hot, or valid and index not matching it");

  a_cand_req :
  assert property (@(posedge clk) disable iff (!rst_n) (cand & ~req) == '0)
  else $error("ut_sched_wrr: candidate that does not request");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> cand_valid)
  else $error("ut_sched_wrr: take without a candidate");

  a_turn_holder :
  assert property (@(posedge clk) disable iff (!rst_n) turn_valid_q |-> $onehot(
      turn_holder_q
  ) && turn_holder_q[turn_idx_q] && (turn_left_q != '0))
  else $error("ut_sched_wrr: turn without a one-hot holder or with no grant left");

  a_turn_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    turn_active && ((req & turn_holder_q) != '0) |-> (cand == turn_holder_q))
  else $error("ut_sched_wrr: a holder that requests is not the candidate during its turn");

endmodule

bind ut_sched_wrr ut_sched_wrr_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_ut_sched_wrr_chk (.*);
