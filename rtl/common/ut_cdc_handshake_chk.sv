// ut_cdc_handshake_chk: assertions of ut_cdc_handshake in both clock domains, bound to
// every instance. Source domain: no src_start while busy, src_busy from src_start until
// src_done, request data stable while crossing, exactly one src_done per dst_ack with the
// response captured at that dst_ack. Destination domain: exactly one dst_req per
// src_start with the data of that start, dst_ack only for a pending request. Both
// directions arrive within a bound of the other side's cycles. The checker counts the
// events of each domain; counts of the other domain are read at this domain's clock,
// which is exact in simulation. Simulation only.
module ut_cdc_handshake_chk #(
    parameter int REQ_W = 32,
    parameter int RSP_W = 32
) (
    // source domain
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_start,
    input logic [REQ_W-1:0] src_req_data,
    input logic             src_busy,
    input logic             src_done,
    input logic [RSP_W-1:0] src_rsp_data,
    // destination domain
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_req,
    input logic [REQ_W-1:0] dst_req_data,
    input logic             dst_ack,
    input logic [RSP_W-1:0] dst_rsp_data
);

  // Cycles of the receiving clock from the sender's event to the receiver's pulse: the
  // synchronizer flops, the phase of the two clocks, and one cycle of late resolution.
  localparam int CROSS_MAX = 4;

  // ---------------------------------------------------------------- event counts
  int unsigned             n_start_q;  // source domain
  int unsigned             n_done_q;  // source domain
  int unsigned             n_req_q;  // destination domain
  int unsigned             n_ack_q;  // destination domain
  logic        [REQ_W-1:0] req_sent_q;  // data of the last src_start
  logic        [RSP_W-1:0] rsp_sent_q;  // data of the last dst_ack
  int unsigned             req_wait_q;  // dst cycles with a start not yet seen as dst_req
  int unsigned             done_wait_q;  // src cycles with an ack not yet seen as src_done

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      n_start_q   <= '0;
      n_done_q    <= '0;
      done_wait_q <= '0;
    end else begin
      if (src_start && !src_busy) n_start_q <= n_start_q + 1;
      if (src_done) n_done_q <= n_done_q + 1;
      done_wait_q <= (n_ack_q != n_done_q && !src_done) ? done_wait_q + 1 : '0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_start && !src_busy) req_sent_q <= src_req_data;
  end

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      n_req_q    <= '0;
      n_ack_q    <= '0;
      req_wait_q <= '0;
    end else begin
      if (dst_req) n_req_q <= n_req_q + 1;
      if (dst_ack && (n_ack_q != n_req_q || dst_req)) n_ack_q <= n_ack_q + 1;
      req_wait_q <= (n_start_q != n_req_q && !dst_req) ? req_wait_q + 1 : '0;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_ack && (n_ack_q != n_req_q || dst_req)) rsp_sent_q <= dst_rsp_data;
  end

  // ---------------------------------------------------------------- source domain
  a_no_start_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_start |-> !src_busy)
  else $error("ut_cdc_handshake_chk: src_start while busy");

  a_busy_rise :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_start && !src_busy |=> src_busy)
  else $error("ut_cdc_handshake_chk: src_busy did not rise after src_start");

  a_busy_hold :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_busy && !src_done |=> src_busy)
  else $error("ut_cdc_handshake_chk: src_busy fell before src_done");

  a_busy_fall :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_done |=> !src_busy)
  else $error("ut_cdc_handshake_chk: src_busy still high after src_done");

  a_done_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_done |-> src_busy)
  else $error("ut_cdc_handshake_chk: src_done without a transfer");

  a_req_data_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_busy && !src_done |=> $stable(
      dst_req_data
  ))
  else $error("ut_cdc_handshake_chk: request data changed while crossing");

  a_one_done_per_ack :
  assert property (
    @(posedge src_clk) disable iff (!src_rst_n)
    src_done |-> (n_ack_q == n_done_q + 1)
  )
  else $error("ut_cdc_handshake_chk: src_done without its dst_ack");

  a_rsp_data :
  assert property (
    @(posedge src_clk) disable iff (!src_rst_n)
    src_done |-> (src_rsp_data == rsp_sent_q)
  )
  else $error("ut_cdc_handshake_chk: response data not the one of dst_ack");

  a_done_bound :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) done_wait_q <= CROSS_MAX)
  else $error("ut_cdc_handshake_chk: dst_ack did not return as src_done");

  // ---------------------------------------------------------------- destination domain
  a_one_req_per_start :
  assert property (
    @(posedge dst_clk) disable iff (!dst_rst_n)
    dst_req |-> (n_start_q == n_req_q + 1)
  )
  else $error("ut_cdc_handshake_chk: dst_req without its src_start");

  a_req_data :
  assert property (
    @(posedge dst_clk) disable iff (!dst_rst_n)
    dst_req |-> (dst_req_data == req_sent_q)
  )
  else $error("ut_cdc_handshake_chk: request data not the one of src_start");

  a_ack_pending :
  assert property (
    @(posedge dst_clk) disable iff (!dst_rst_n)
    dst_ack |-> (n_ack_q != n_req_q) || dst_req
  )
  else $error("ut_cdc_handshake_chk: dst_ack without a pending request");

  a_req_data_stable_dst :
  assert property (
    @(posedge dst_clk) disable iff (!dst_rst_n)
    (n_ack_q != n_req_q) && !dst_ack |=> $stable(
      dst_req_data
  ))
  else $error("ut_cdc_handshake_chk: request data changed before dst_ack");

  a_req_bound :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) req_wait_q <= CROSS_MAX)
  else $error("ut_cdc_handshake_chk: src_start did not arrive as dst_req");

  // One transfer at a time: a start is taken only after the previous one is done.
  a_one_in_flight :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) (n_start_q - n_done_q) <= 1)
  else $error("ut_cdc_handshake_chk: more than one transfer in flight");

endmodule

bind ut_cdc_handshake ut_cdc_handshake_chk #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W)
) u_ut_cdc_handshake_chk (
    .src_clk     (src_clk),
    .src_rst_n   (src_rst_n),
    .src_start   (src_start),
    .src_req_data(src_req_data),
    .src_busy    (src_busy),
    .src_done    (src_done),
    .src_rsp_data(src_rsp_data),
    .dst_clk     (dst_clk),
    .dst_rst_n   (dst_rst_n),
    .dst_req     (dst_req),
    .dst_req_data(dst_req_data),
    .dst_ack     (dst_ack),
    .dst_rsp_data(dst_rsp_data)
);
