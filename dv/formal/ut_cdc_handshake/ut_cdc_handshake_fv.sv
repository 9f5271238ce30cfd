// ut_cdc_handshake_fv: formal wrapper of ut_cdc_handshake with two free-running clocks
// (proof harness for the multiclock mode; it also builds in Verilator).
// Both clocks, the reset and every input are free: any ratio and phase of the clocks,
// src_start and dst_ack at any time (the cell ignores a start while busy and an ack with
// no request pending). The wrapper counts, modulo 4, the accepted starts and the src_done
// pulses (source clock), the dst_req pulses and the accepted acks (destination clock).
// Proved: each accepted start gives exactly one dst_req, with the data of that start, and
// each accepted ack exactly one src_done, with the data of that ack; there is at most one
// transfer in flight; src_busy is high exactly from the start until src_done; the request
// data holds while the transfer is in flight and the response data while it returns; and
// dst_req (src_done) is high at the latest after the second receiving-clock edge that
// follows the start (the ack), whatever the clock ratio.
// Each property is one clocked expression, the form that the formal front end accepts.
// Assumption: reset is low from the start until both clocks have had an edge (both domains
// are reset together); it may come again at any time. The synchronizer flops are ideal.
// With UT_FV_INDUCTION defined, invariants over the toggle flops and synchronizer stages
// are added (and proved) so that k-induction closes; the PDR proof runs without them.
module ut_cdc_handshake_fv #(
    parameter int REQ_W = 4,
    parameter int RSP_W = 4
) (
    input logic             rst_n,         // reset of both domains
    // source domain
    input logic             src_clk,
    input logic             src_start,
    input logic [REQ_W-1:0] src_req_data,
    // destination domain
    input logic             dst_clk,
    input logic             dst_ack,
    input logic [RSP_W-1:0] dst_rsp_data
);

  localparam int CNT_W = 2;  // event counts modulo 4: differences of 0 and 1 are exact
  localparam logic [CNT_W-1:0] CNT_ONE = CNT_W'(1);
  localparam int WAIT_W = 2;
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(2);  // receiving-clock edges
  localparam logic [WAIT_W-1:0] WAIT_ONE = WAIT_W'(1);

  // ---------------------------------------------------------------- design under proof
  logic             src_busy;
  logic             src_done;
  logic [RSP_W-1:0] src_rsp_data;
  logic             dst_req;
  logic [REQ_W-1:0] dst_req_data;

  ut_cdc_handshake #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_dut (
      .src_clk     (src_clk),
      .src_rst_n   (rst_n),
      .src_start   (src_start),
      .src_req_data(src_req_data),
      .src_busy    (src_busy),
      .src_done    (src_done),
      .src_rsp_data(src_rsp_data),
      .dst_clk     (dst_clk),
      .dst_rst_n   (rst_n),
      .dst_req     (dst_req),
      .dst_req_data(dst_req_data),
      .dst_ack     (dst_ack),
      .dst_rsp_data(dst_rsp_data)
  );

  // ---------------------------------------------------------------- initial reset
  // Formal initial state only: reset is low until each clock has had its first edge.
  logic fv_first_src_q = 1'b1;
  logic fv_first_dst_q = 1'b1;

  always_ff @(posedge src_clk) begin
    fv_first_src_q <= 1'b0;
  end

  always_ff @(posedge dst_clk) begin
    fv_first_dst_q <= 1'b0;
  end

  always_comb begin
    m_first_reset : assume (!(fv_first_src_q || fv_first_dst_q) || !rst_n);
  end

  // ---------------------------------------------------------------- source-domain reference
  logic             start_acc;  // a start the cell takes (not busy)
  logic [CNT_W-1:0] n_start_q;
  logic [CNT_W-1:0] n_done_q;
  logic             start_acc_q;  // start taken at the previous source edge
  logic             done_q;  // src_done at the previous source edge
  logic [REQ_W-1:0] req_sent_q;  // data of the last accepted start

  assign start_acc = src_start && !src_busy;

  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      n_start_q   <= '0;
      n_done_q    <= '0;
      start_acc_q <= 1'b0;
      done_q      <= 1'b0;
    end else begin
      n_start_q   <= start_acc ? n_start_q + CNT_ONE : n_start_q;
      n_done_q    <= src_done ? n_done_q + CNT_ONE : n_done_q;
      start_acc_q <= start_acc;
      done_q      <= src_done;
    end
  end

  always_ff @(posedge src_clk) begin
    if (start_acc) req_sent_q <= src_req_data;
  end

  // ---------------------------------------------------------------- destination-domain reference
  logic             ack_acc;  // an ack for a pending request
  logic [CNT_W-1:0] n_req_q;
  logic [CNT_W-1:0] n_ack_q;
  logic [RSP_W-1:0] rsp_sent_q;  // data of the last accepted ack

  assign ack_acc = dst_ack && ((n_ack_q != n_req_q) || dst_req);

  always_ff @(posedge dst_clk or negedge rst_n) begin
    if (!rst_n) begin
      n_req_q <= '0;
      n_ack_q <= '0;
    end else begin
      n_req_q <= dst_req ? n_req_q + CNT_ONE : n_req_q;
      n_ack_q <= ack_acc ? n_ack_q + CNT_ONE : n_ack_q;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (ack_acc) rsp_sent_q <= dst_rsp_data;
  end

  // ---------------------------------------------------------------- differences of the counts
  logic [CNT_W-1:0] d_start_req;  // starts not yet seen as dst_req
  logic [CNT_W-1:0] d_req_ack;  // requests not yet acknowledged
  logic [CNT_W-1:0] d_ack_done;  // acks not yet returned as src_done
  logic [CNT_W-1:0] d_start_done;  // transfers in flight

  assign d_start_req  = n_start_q - n_req_q;
  assign d_req_ack    = n_req_q - n_ack_q;
  assign d_ack_done   = n_ack_q - n_done_q;
  assign d_start_done = n_start_q - n_done_q;

  // Sum of the three stage counts without wrap: at most one stage holds a transfer.
  localparam int SUM_W = CNT_W + 2;
  localparam logic [SUM_W-1:0] SUM_ONE = SUM_W'(1);
  logic [SUM_W-1:0] stages_held;

  assign stages_held = SUM_W'(d_start_req) + SUM_W'(d_req_ack) + SUM_W'(d_ack_done);

  // ---------------------------------------------------------------- crossing time
  // Receiving-clock edges that found a start (an ack) not yet delivered.
  logic [WAIT_W-1:0] req_wait_q;
  logic [WAIT_W-1:0] done_wait_q;

  always_ff @(posedge dst_clk or negedge rst_n) begin
    if (!rst_n) begin
      req_wait_q <= '0;
    end else if ((d_start_req == '0) || dst_req) begin
      req_wait_q <= '0;
    end else if (req_wait_q != '1) begin
      req_wait_q <= req_wait_q + WAIT_ONE;
    end
  end

  always_ff @(posedge src_clk or negedge rst_n) begin
    if (!rst_n) begin
      done_wait_q <= '0;
    end else if ((d_ack_done == '0) || src_done) begin
      done_wait_q <= '0;
    end else if (done_wait_q != '1) begin
      done_wait_q <= done_wait_q + WAIT_ONE;
    end
  end

  // ---------------------------------------------------------------- source domain
  a_busy_rise :
  assert property (@(posedge src_clk) disable iff (!rst_n) !start_acc_q || src_busy);

  a_busy_fall :
  assert property (@(posedge src_clk) disable iff (!rst_n) !done_q || !src_busy);

  a_busy_ref :
  assert property (@(posedge src_clk) disable iff (!rst_n) src_busy == (d_start_done != '0));

  a_done_busy :
  assert property (@(posedge src_clk) disable iff (!rst_n) !src_done || src_busy);

  a_one_done_per_ack :
  assert property (@(posedge src_clk) disable iff (!rst_n) !src_done || (d_ack_done == CNT_ONE));

  a_rsp_data :
  assert property (@(posedge src_clk) disable iff (!rst_n)
    (d_ack_done == '0) || (src_rsp_data == rsp_sent_q));

  a_req_data_stable :
  assert property (@(posedge src_clk) disable iff (!rst_n)
    !src_busy || (dst_req_data == req_sent_q));

  a_done_bound :
  assert property (@(posedge src_clk) disable iff (!rst_n) done_wait_q <= WAIT_MAX);

  // ---------------------------------------------------------------- destination domain
  a_one_req_per_start :
  assert property (@(posedge dst_clk) disable iff (!rst_n) !dst_req || (d_start_req == CNT_ONE));

  a_req_data :
  assert property (@(posedge dst_clk) disable iff (!rst_n)
    (d_start_done == '0) || (dst_req_data == req_sent_q));

  a_req_bound :
  assert property (@(posedge dst_clk) disable iff (!rst_n) req_wait_q <= WAIT_MAX);

  // ---------------------------------------------------------------- one transfer at a time
  a_in_flight :
  assert property (@(posedge src_clk) disable iff (!rst_n) stages_held <= SUM_ONE);

  a_in_flight_dst :
  assert property (@(posedge dst_clk) disable iff (!rst_n) stages_held <= SUM_ONE);

  // ---------------------------------------------------------------- induction invariants
`ifdef UT_FV_INDUCTION
  // The request toggle travels src_req_tgl_q, synchronizer stages 0 and 1, then the seen
  // flop; the acknowledge toggle likewise. With one transfer at a time, each chain holds
  // at most one change, and the counts follow from where it is.
  logic req_tgl;
  logic req_s0;
  logic req_s1;
  logic req_seen;
  logic ack_tgl;
  logic ack_s0;
  logic ack_s1;
  logic ack_seen;

  assign req_tgl  = u_dut.src_req_tgl_q;
  assign req_s0   = u_dut.u_req_sync.sync_q[0];
  assign req_s1   = u_dut.u_req_sync.sync_q[1];
  assign req_seen = u_dut.dst_req_tgl_seen_q;
  assign ack_tgl  = u_dut.dst_ack_tgl_q;
  assign ack_s0   = u_dut.u_ack_sync.sync_q[0];
  assign ack_s1   = u_dut.u_ack_sync.sync_q[1];
  assign ack_seen = u_dut.src_ack_tgl_seen_q;

  logic inv_ok;

  always_comb begin
    inv_ok = 1'b1;
    // one change at most in each chain
    if ((req_tgl != req_s0) && !((req_s0 == req_s1) && (req_s1 == req_seen))) inv_ok = 1'b0;
    if ((req_s0 != req_s1) && (req_s1 != req_seen)) inv_ok = 1'b0;
    if ((ack_tgl != ack_s0) && !((ack_s0 == ack_s1) && (ack_s1 == ack_seen))) inv_ok = 1'b0;
    if ((ack_s0 != ack_s1) && (ack_s1 != ack_seen)) inv_ok = 1'b0;
    // counts against the chains
    if (stages_held > SUM_ONE) inv_ok = 1'b0;
    if ((d_start_req != '0) != (req_tgl != req_seen)) inv_ok = 1'b0;
    if ((d_req_ack != '0) != u_dut.dst_pending_q) inv_ok = 1'b0;
    if ((d_ack_done != '0) != (ack_tgl != ack_seen)) inv_ok = 1'b0;
    if ((req_tgl != ack_tgl) != ((d_start_req != '0) || (d_req_ack != '0))) inv_ok = 1'b0;
    if (u_dut.src_busy_q != (d_start_done != '0)) inv_ok = 1'b0;
    if (start_acc_q && (d_start_done == '0)) inv_ok = 1'b0;
    if (done_q && (d_start_done != '0)) inv_ok = 1'b0;
    // crossing time against the position of the change
    if ((req_wait_q > WAIT_MAX) || (done_wait_q > WAIT_MAX)) inv_ok = 1'b0;
    if ((d_start_req == '0) && (req_wait_q != '0)) inv_ok = 1'b0;
    if ((d_ack_done == '0) && (done_wait_q != '0)) inv_ok = 1'b0;
    if ((req_tgl != req_s0) && (req_wait_q != '0)) inv_ok = 1'b0;
    if ((req_s0 != req_s1) && (req_wait_q > WAIT_ONE)) inv_ok = 1'b0;
    if ((ack_tgl != ack_s0) && (done_wait_q != '0)) inv_ok = 1'b0;
    if ((ack_s0 != ack_s1) && (done_wait_q > WAIT_ONE)) inv_ok = 1'b0;
    // held data
    if ((d_start_done != '0) && (u_dut.src_req_data_q != req_sent_q)) inv_ok = 1'b0;
    if ((d_ack_done != '0) && (u_dut.dst_rsp_data_q != rsp_sent_q)) inv_ok = 1'b0;
  end

  // Checked in every step, not only at clock edges, so that k-induction cannot start from
  // a bad state that waits for the next edge.
  always_comb begin
    i_chains : assert (!rst_n || inv_ok);
  end
`endif

  // ---------------------------------------------------------------- reachability
  c_two_transfers :
  cover property (@(posedge src_clk) disable iff (!rst_n) src_done && (n_done_q == CNT_ONE));

  c_ack_with_req :
  cover property (@(posedge dst_clk) disable iff (!rst_n) dst_req && dst_ack);

endmodule
