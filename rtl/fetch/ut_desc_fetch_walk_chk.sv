// ut_desc_fetch_walk_chk: assertions of the ring walkers, bound to ut_desc_fetch_walk.
// The fetch grant is one-hot, matches its index and carries 1 to PREFETCH descriptors;
// a grant only when the grant register is free; every completed descriptor returns a
// reservation; reservations and fetches in flight never overflow or underflow.
module ut_desc_fetch_walk_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic                         fire,
    input logic [NUM_CH-1:0]            grant,
    input logic [  CH_W-1:0]            grant_idx,
    input logic [NUM_CH-1:0][OCC_W-1:0] n_q,
    input logic [NUM_CH-1:0][OCC_W-1:0] res_q,
    input logic                         gnt_valid_q,
    input cmp_t                         asm_walk_cmp,
    input logic [INFL_W-1:0]            infl_q,
    input logic                         r_last_hs
    // verilator lint_on UNUSEDSIGNAL
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (fire == (grant != '0)) && (!fire || grant[grant_idx]))
  else $error("fetch grant not one-hot or not matching its index");

  a_grant_n :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> (n_q[grant_idx] != '0) && (32'(n_q[grant_idx]) <= PREFETCH)
             && (32'(n_q[grant_idx]) + 32'(res_q[grant_idx]) <= PREFETCH))
  else $error("fetch grant of 0 or more than the free prefetch entries");

  a_grant_reg_free :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> !gnt_valid_q)
  else $error("fetch grant while the grant register is full");

  a_cmp_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    asm_walk_cmp.valid |-> (res_q[asm_walk_cmp.chan] != '0))
  else $error("descriptor completed without a reservation");

  a_infl_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_last_hs |-> (infl_q != '0)) and (fire |-> (32'(infl_q) < FETCH_INFLIGHT)))
  else $error("fetches in flight count overflows or underflows");

endmodule

bind ut_desc_fetch_walk ut_desc_fetch_walk_chk u_desc_fetch_walk_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fire        (fire),
    .grant       (grant),
    .grant_idx   (grant_idx),
    .n_q         (n_q),
    .res_q       (res_q),
    .gnt_valid_q (gnt_valid_q),
    .asm_walk_cmp(asm_walk_cmp),
    .infl_q      (infl_q),
    .r_last_hs   (r_last_hs)
);
