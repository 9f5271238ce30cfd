// ut_desc_fetch_arb_chk: assertions on the fetcher's channel select.
// The grant is one-hot or zero, valid exactly when any channel requests, indexed by
// grant_idx and only a requester; a latency-class requester always wins over the others;
// advance only with a valid grant.
module ut_desc_fetch_arb_chk #(
    parameter  int N     = 16,
    localparam int IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic [    N-1:0] lat,
    input logic             advance,
    input logic             grant_valid,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx
);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      grant
  ) && (grant_valid == (req != '0)) && (grant_valid == (grant != '0)) &&
      (!grant_valid || grant[grant_idx]))
  else $error("ut_desc_fetch_arb: grant not one-hot, or valid and index not matching it");

  a_grant_req :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("ut_desc_fetch_arb: grant to a channel that does not request");

  a_lat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((req & lat) != '0) |-> ((grant & lat) != '0))
  else $error("ut_desc_fetch_arb: a latency-class request lost to another channel");

  a_advance_valid :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> grant_valid)
  else $error("ut_desc_fetch_arb: advance without a grant");

endmodule

bind ut_desc_fetch_arb ut_desc_fetch_arb_chk #(.N(N)) u_ut_desc_fetch_arb_chk (.*);
