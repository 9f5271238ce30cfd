// ut_cdc_handshake_chk: assertions of ut_cdc_handshake in both clock domains, bound to
// every instance, also across a reset of one side alone. Two token pairs, each token written by one
// domain: "to deliver" (the source makes its token differ at an accepted start and equal again at
// src_fail, the destination makes it equal at dst_req) and "acknowledged" (equal at an accepted
// start, made to differ by an accepted dst_ack), so no count wraps. Source domain: src_done and
// src_fail only for an open transfer, never together; src_busy high while a transfer is open;
// src_done only after the dst_ack of that transfer, with its response; an open transfer ends within
// FAIL_MAX source cycles while the destination is in reset (FAIL_REQ_MAX with its request raised);
// an acknowledge returns within CROSS_MAX. Destination domain: a dst_req only for a started
// transfer not yet delivered and not failed (no duplicate, no request out of nothing, none after
// src_fail), with the data of that start, held until the acknowledge; dst_ack only for a pending
// request. Counts of the other domain are read at this domain's clock, exact in simulation. The
// reference state starts when both resets are low together. Simulation only.
module ut_cdc_handshake_chk #(
    parameter int REQ_W    = 32,
    parameter int RSP_W    = 32,
    parameter int HOLD_CYC = 8
) (
    // source domain
    input logic             src_clk,
    // The reference state samples both resets at the clock edges (a reset of one side
    // alone is an event of the reference), which lint counts as a synchronous use of
    // asynchronous resets.
    // verilator lint_off SYNCASYNCNET
    input logic             src_rst_n,
    input logic             src_start,
    input logic [REQ_W-1:0] src_req_data,
    input logic             src_busy,
    input logic             src_done,
    input logic             src_fail,
    input logic [RSP_W-1:0] src_rsp_data,
    // destination domain
    input logic             dst_clk,
    input logic             dst_rst_n,
    // verilator lint_on SYNCASYNCNET
    input logic             dst_req,
    input logic [REQ_W-1:0] dst_req_data,
    input logic             dst_ack,
    input logic [RSP_W-1:0] dst_rsp_data,
    // internal: the request level
    input logic             src_req_q
);

  // Cycles of the receiving clock from the sender's event to the receiver's pulse: the
  // synchronizer flops, the phase of the two clocks, and one cycle of late resolution.
  localparam int CROSS_MAX = 4;
  // Source cycles from a destination reset to the end of a transfer with its request
  // raised: the reset synchronizer asserts at once, the level synchronizer takes two
  // edges, one edge of late resolution, and the edge that ends the transfer. A start held
  // for a destination seen down ends within HOLD_CYC cycles more.
  localparam int FAIL_REQ_MAX = 4;
  localparam int FAIL_MAX = FAIL_REQ_MAX + HOLD_CYC;

  // ---------------------------------------------------------------- reference state
  logic                    both_rst;  // the whole cell is in reset
  logic                    start_acc;
  logic                    ack_acc;
  logic                    open_q;  // a transfer is open (source)
  logic                    s_dlv_q;  // "to deliver" token of the source
  logic                    d_dlv_q;  // "to deliver" token of the destination
  logic                    s_ack_q;  // "acknowledged" token of the source
  logic                    d_ack_q;  // "acknowledged" token of the destination
  logic                    d_pend_q;  // dst_req given, acknowledge not yet
  logic        [REQ_W-1:0] req_sent_q;  // data of the last accepted start
  logic        [RSP_W-1:0] rsp_sent_q;  // data of the last accepted ack
  int unsigned             fail_wait_q;  // source cycles open with the destination in reset
  int unsigned             fail_req_q;  // ... with the request raised
  int unsigned             done_wait_q;  // source cycles open with its acknowledge given
  logic                    to_deliver;
  logic                    acked;

  assign both_rst   = !src_rst_n && !dst_rst_n;
  assign start_acc  = src_rst_n && src_start && !src_busy;
  assign ack_acc    = dst_rst_n && dst_ack && (d_pend_q || dst_req);
  assign to_deliver = (s_dlv_q != d_dlv_q);
  assign acked      = (s_ack_q != d_ack_q);

  always_ff @(posedge src_clk) begin
    if (both_rst) begin
      open_q      <= 1'b0;
      s_dlv_q     <= 1'b0;
      s_ack_q     <= 1'b0;
      fail_wait_q <= 0;
      fail_req_q  <= 0;
      done_wait_q <= 0;
    end else if (!src_rst_n) begin
      open_q      <= 1'b0;
      fail_wait_q <= 0;
      fail_req_q  <= 0;
      done_wait_q <= 0;
    end else begin
      if (start_acc) begin
        open_q  <= 1'b1;
        s_dlv_q <= !d_dlv_q;
        s_ack_q <= d_ack_q;
      end else if (src_done || src_fail) begin
        open_q <= 1'b0;
      end
      if (src_fail) s_dlv_q <= d_dlv_q;
      fail_wait_q <= (open_q && !dst_rst_n && !src_done && !src_fail) ? fail_wait_q + 1 : 0;
      fail_req_q <= (open_q && src_req_q && !dst_rst_n && !src_done && !src_fail) ?
                    fail_req_q + 1 : 0;
      done_wait_q <= (open_q && acked && !src_done && !src_fail) ? done_wait_q + 1 : 0;
    end
  end

  always_ff @(posedge src_clk) begin
    if (start_acc) req_sent_q <= src_req_data;
  end

  always_ff @(posedge dst_clk) begin
    if (both_rst) begin
      d_dlv_q  <= 1'b0;
      d_ack_q  <= 1'b0;
      d_pend_q <= 1'b0;
    end else if (!dst_rst_n) begin
      d_pend_q <= 1'b0;
    end else begin
      if (dst_req) d_dlv_q <= s_dlv_q;
      if (ack_acc) begin
        d_pend_q <= 1'b0;
        d_ack_q  <= !s_ack_q;
      end else if (dst_req) begin
        d_pend_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (ack_acc) rsp_sent_q <= dst_rsp_data;
  end

  // ---------------------------------------------------------------- source domain
  a_no_start_busy :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_start |-> !src_busy)
  else $error("ut_cdc_handshake_chk: src_start while busy");

  a_end_open :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) (src_done || src_fail) |-> open_q)
  else $error("ut_cdc_handshake_chk: src_done or src_fail without an open transfer");

  a_done_fail_excl :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_done && src_fail))
  else $error("ut_cdc_handshake_chk: src_done and src_fail together");

  a_busy_open :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) open_q |-> src_busy)
  else $error("ut_cdc_handshake_chk: src_busy low while a transfer is open");

  a_busy_rise :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) start_acc |=> src_busy)
  else $error("ut_cdc_handshake_chk: src_busy did not rise after src_start");

  a_done_acked :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_done |-> acked)
  else $error("ut_cdc_handshake_chk: src_done without the dst_ack of its transfer");

  a_rsp_data :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    src_done |-> (src_rsp_data == rsp_sent_q))
  else $error("ut_cdc_handshake_chk: response data not the one of dst_ack");

  a_done_bound :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) done_wait_q <= CROSS_MAX)
  else $error("ut_cdc_handshake_chk: dst_ack did not return as src_done");

  a_fail_bound :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) fail_wait_q <= FAIL_MAX)
  else $error("ut_cdc_handshake_chk: transfer not ended while the destination is in reset");

  a_fail_bound_req :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) fail_req_q <= FAIL_REQ_MAX)
  else $error("ut_cdc_handshake_chk: raised request not failed while the destination is in reset");

  // ---------------------------------------------------------------- destination domain
  a_req_fresh :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_req |-> to_deliver)
  else $error("ut_cdc_handshake_chk: dst_req twice, without a start, or after src_fail");

  a_req_data :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    dst_req |-> (dst_req_data == req_sent_q))
  else $error("ut_cdc_handshake_chk: request data not the one of src_start");

  a_req_data_stable_dst :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    d_pend_q |-> (dst_req_data == req_sent_q))
  else $error("ut_cdc_handshake_chk: request data changed before dst_ack");

  a_ack_pending :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_ack |-> (d_pend_q || dst_req))
  else $error("ut_cdc_handshake_chk: dst_ack without a pending request");

endmodule

bind ut_cdc_handshake ut_cdc_handshake_chk #(
    .REQ_W   (REQ_W),
    .RSP_W   (RSP_W),
    .HOLD_CYC(HOLD_CYC)
) u_ut_cdc_handshake_chk (
    .src_clk     (src_clk),
    .src_rst_n   (src_rst_n),
    .src_start   (src_start),
    .src_req_data(src_req_data),
    .src_busy    (src_busy),
    .src_done    (src_done),
    .src_fail    (src_fail),
    .src_rsp_data(src_rsp_data),
    .dst_clk     (dst_clk),
    .dst_rst_n   (dst_rst_n),
    .dst_req     (dst_req),
    .dst_req_data(dst_req_data),
    .dst_ack     (dst_ack),
    .dst_rsp_data(dst_rsp_data),
    .src_req_q   (src_req_q)
);
