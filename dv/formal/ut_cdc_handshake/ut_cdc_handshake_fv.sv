// ut_cdc_handshake_fv: formal wrapper of ut_cdc_handshake with two free-running clocks
// and two independent resets (proof harness for the multiclock mode; it also builds in Verilator).
// Both clocks, both reset requests and every input are free: any ratio and phase of the clocks,
// either reset asserted at any time, alone or with the other, for any length; src_start and dst_ack
// at any time (the cell ignores a start while busy and an ack with no request pending). Each reset
// reaches the cell as from a reset synchronizer: asserted at once, released at an edge of its own
// clock, so it spans at least one edge. Reference state from the ports only, as in the checker: a
// "to deliver" token pair (made to differ at an accepted start, equal at dst_req or src_fail) and
// an "acknowledged" token pair (equal at an accepted start, made to differ at an accepted dst_ack).
// Proved: a dst_req only for a transfer started and neither delivered nor failed (no request out of
// nothing, none twice, none after src_fail, also across a reset of either side), with the data of
// that start, held until the acknowledge; src_done only after the acknowledge of its transfer, with
// its data; src_done and src_fail only for an open transfer and never together; src_busy high while
// a transfer is open; an acknowledge level that stays high returns within 2 source edges; while the
// destination is in reset a transfer with its request raised ends within 2 source edges, a held
// start within HOLD_CYC + 2 (HOLD_CYC = 3 here, the design uses 8). Each property is one clocked
// expression. The synchronizer flops are ideal (no metastability model).
module ut_cdc_handshake_fv #(
    parameter int REQ_W    = 4,
    parameter int RSP_W    = 4,
    parameter int HOLD_CYC = 3
) (
    // source domain
    input logic             src_clk,
    input logic             src_rst_req_n,  // asynchronous reset request of the source
    input logic             src_start,
    input logic [REQ_W-1:0] src_req_data,
    // destination domain
    input logic             dst_clk,
    input logic             dst_rst_req_n,  // asynchronous reset request of the destination
    input logic             dst_ack,
    input logic [RSP_W-1:0] dst_rsp_data
);

  localparam int WAIT_W = 4;
  localparam logic [WAIT_W-1:0] WAIT_MAX = WAIT_W'(2);  // receiving-clock edges
  localparam logic [WAIT_W-1:0] WAIT_ONE = WAIT_W'(1);
  localparam logic [WAIT_W-1:0] HOLD_MAX = WAIT_W'(HOLD_CYC + 2);  // a held start

  // ---------------------------------------------------------------- resets
  // Formal initial state: both domains in reset.
  logic src_rst_n = 1'b0;
  logic dst_rst_n = 1'b0;

  always_ff @(posedge src_clk or negedge src_rst_req_n) begin
    if (!src_rst_req_n) src_rst_n <= 1'b0;
    else src_rst_n <= 1'b1;
  end

  always_ff @(posedge dst_clk or negedge dst_rst_req_n) begin
    if (!dst_rst_req_n) dst_rst_n <= 1'b0;
    else dst_rst_n <= 1'b1;
  end

  // ---------------------------------------------------------------- design under proof
  logic             src_busy;
  logic             src_done;
  logic             src_fail;
  logic [RSP_W-1:0] src_rsp_data;
  logic             dst_req;
  logic [REQ_W-1:0] dst_req_data;

  ut_cdc_handshake #(
      .REQ_W   (REQ_W),
      .RSP_W   (RSP_W),
      .HOLD_CYC(HOLD_CYC)
  ) u_dut (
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
      .dst_rsp_data(dst_rsp_data)
  );

  // ---------------------------------------------------------------- reference state
  logic              both_rst;
  logic              start_acc;
  logic              ack_acc;
  logic              open_q = 1'b0;  // a transfer is open (source)
  logic              s_dlv_q = 1'b0;  // "to deliver" token of the source
  logic              d_dlv_q = 1'b0;  // ... of the destination
  logic              s_ack_q = 1'b0;  // "acknowledged" token of the source
  logic              d_ack_q = 1'b0;  // ... of the destination
  logic              d_pend_q = 1'b0;  // dst_req given, acknowledge not yet
  logic              n_done_q = 1'b0;  // a transfer has completed (for the covers)
  logic              n_fail_q = 1'b0;  // a transfer has failed (for the covers)
  logic [ REQ_W-1:0] req_sent_q;  // data of the last accepted start
  logic [ RSP_W-1:0] rsp_sent_q;  // data of the last accepted ack
  logic [WAIT_W-1:0] fail_wait_q = '0;  // source edges open with the destination in reset
  logic [WAIT_W-1:0] fail_req_q = '0;  // ... with the request raised
  logic [WAIT_W-1:0] done_wait_q = '0;  // source edges open with its acknowledge given
  logic              to_deliver;
  logic              acked;

  assign both_rst   = !src_rst_n && !dst_rst_n;
  assign start_acc  = src_rst_n && src_start && !src_busy;
  assign ack_acc    = dst_rst_n && dst_ack && (d_pend_q || dst_req);
  assign to_deliver = (s_dlv_q != d_dlv_q);
  assign acked      = (s_ack_q != d_ack_q);

  always_ff @(posedge src_clk) begin
    if (both_rst) begin
      open_q      <= 1'b0;
      s_dlv_q     <= d_dlv_q;
      s_ack_q     <= d_ack_q;
      fail_wait_q <= '0;
      fail_req_q  <= '0;
      done_wait_q <= '0;
    end else if (!src_rst_n) begin
      open_q      <= 1'b0;
      fail_wait_q <= '0;
      fail_req_q  <= '0;
      done_wait_q <= '0;
    end else begin
      if (start_acc) begin
        open_q  <= 1'b1;
        s_dlv_q <= !d_dlv_q;
        s_ack_q <= d_ack_q;
      end else if (src_done || src_fail) begin
        open_q <= 1'b0;
      end
      if (src_fail) s_dlv_q <= d_dlv_q;
      if (src_done) n_done_q <= 1'b1;
      if (src_fail) n_fail_q <= 1'b1;
      if (!open_q || dst_rst_n || src_done || src_fail) begin
        fail_wait_q <= '0;
      end else if (fail_wait_q != '1) begin
        fail_wait_q <= fail_wait_q + WAIT_ONE;
      end
      // The bound is on the crossing of the acknowledge level: a destination reset that
      // clears the level ends the count (the transfer then fails, see a_fail_bound).
      if (!open_q || !u_dut.src_req_q || dst_rst_n || src_done || src_fail) begin
        fail_req_q <= '0;
      end else if (fail_req_q != '1) begin
        fail_req_q <= fail_req_q + WAIT_ONE;
      end
      if (!open_q || !acked || !u_dut.dst_ack_q || src_done || src_fail) begin
        done_wait_q <= '0;
      end else if (done_wait_q != '1) begin
        done_wait_q <= done_wait_q + WAIT_ONE;
      end
    end
  end

  always_ff @(posedge src_clk) begin
    if (start_acc) req_sent_q <= src_req_data;
  end

  always_ff @(posedge dst_clk) begin
    if (!dst_rst_n) begin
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
  a_end_open :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_done || src_fail) || open_q);

  a_done_fail_excl :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !(src_done && src_fail));

  a_busy_open :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !open_q || src_busy);

  a_done_acked :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_done || acked);

  a_rsp_data :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
    !src_done || (src_rsp_data == rsp_sent_q));

  a_done_bound :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) done_wait_q <= WAIT_MAX);

  a_fail_bound :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) fail_wait_q <= HOLD_MAX);

  a_fail_bound_req :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) fail_req_q <= WAIT_MAX);

  // ---------------------------------------------------------------- destination domain
  a_req_fresh :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) !dst_req || to_deliver);

  a_req_data :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    !dst_req || (dst_req_data == req_sent_q));

  a_req_data_stable_dst :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
    !d_pend_q || (dst_req_data == req_sent_q));

  // ---------------------------------------------------------------- reachability
  c_two_transfers :
  cover property (@(posedge src_clk) disable iff (!src_rst_n) src_done && n_done_q);

  c_ack_with_req :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_req && dst_ack);

  // A transfer fails on a destination reset while its request is raised, and a later
  // transfer completes.
  c_fail_waiting :
  cover property (@(posedge src_clk) disable iff (!src_rst_n) src_fail && u_dut.src_req_q);

  c_done_after_fail :
  cover property (@(posedge src_clk) disable iff (!src_rst_n) src_done && n_fail_q);

  // The destination serves a request whose source was reset after raising it.
  c_req_after_src_reset :
  cover property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_req && !open_q);

endmodule
