// ut_wr_issue_chk: assertions of the AW and W issue (ut_wr_issue), bound below.
// AW and W: valid held until ready with a stable payload; WVALID never drops from the first
// to the last beat of a burst; the W beats of each burst match its AWLEN with WLAST only on
// the last (AW lengths and W bursts paired in order, W may lead AW); AW fields (ID a
// channel, data size, no lock, INCR or FIXED, at most BURST_BEATS beats, FIXED at the word
// address, no INCR burst across 4 KB). Grant: at most one channel, requested in the
// previous cycle, never a masked one; the popped slot is a complete head slot of the
// granted channel. Queues: no write into a full AW FIFO, W queue or W FIFO; the queue
// counts match the registers and FIFO levels; reads in flight never above WOUT_CAP.
module ut_wr_issue_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
#(
    parameter int AWF_LVL_W = 2,
    parameter int WOF_LVL_W = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wr_maw_valid,
    input logic                     maw_ready,
    input axi_ax_t                  wr_maw,
    input logic                     wr_mw_valid,
    input logic                     mw_ready,
    input axi_w_t                   wr_mw,
    input grant_t                   grant,
    input logic    [    NUM_CH-1:0] sched_req,
    input logic    [    NUM_CH-1:0] in_grant,
    input logic    [    NUM_CH-1:0] buf_iss_ready,
    input logic    [      CH_W-1:0] head_chan,
    input logic                     pop_data,
    input logic                     awf_wr_valid,
    input logic                     awf_wr_ready,
    input logic                     wq_wr_ready,
    input logic                     wof_wr_valid,
    input logic                     wof_wr_ready,
    input logic                     aw_valid_q,
    input logic    [ AWF_LVL_W-1:0] awf_level,
    input logic    [ AWQ_CNT_W-1:0] awq_cnt_q,
    input logic                     rd_valid_q,
    input logic                     w_valid_q,
    input logic    [ WOF_LVL_W-1:0] wof_level,
    input logic    [WOUT_CNT_W-1:0] wocc_q
);

  localparam int PAGE_BYTES = 4096;

  // ---------------------------------------------------------------- handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && !maw_ready) |=> (wr_maw_valid && $stable(
      wr_maw
  )))
  else $error("ut_wr_issue: AWVALID dropped or AW changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_mw_valid && !mw_ready) |=> (wr_mw_valid && $stable(
      wr_mw
  )))
  else $error("ut_wr_issue: WVALID dropped or W changed before WREADY");

  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_mw_valid && mw_ready && !wr_mw.last) |=> wr_mw_valid)
  else $error("ut_wr_issue: WVALID dropped inside a burst");

  // ---------------------------------------------------------------- AW fields
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_maw_valid |-> ((int'(wr_maw.id) < NUM_CH) && (wr_maw.size == AXI_SIZE_DATA) &&
                      !wr_maw.lock && (wr_maw.burst inside {AXI_BURST_INCR, AXI_BURST_FIXED})
                      && (int'(wr_maw.len) <= BURST_BEATS - 1)))
  else $error("ut_wr_issue: AW id, size, lock, burst type or length out of range");

  a_aw_fixed_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && (wr_maw.burst == AXI_BURST_FIXED)) |-> (wr_maw.addr[LANE_W-1:0] == '0))
  else $error("ut_wr_issue: FIXED burst not at the word address");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && (wr_maw.burst == AXI_BURST_INCR)) |->
      ((int'(wr_maw.addr[11:0]) / DATA_BYTES) * DATA_BYTES
       + (int'(wr_maw.len) + 1) * DATA_BYTES <= PAGE_BYTES))
  else $error("ut_wr_issue: INCR burst crosses a 4 KB boundary");

  // ---------------------------------------------------------------- grant and pop
  logic [NUM_CH-1:0] req_q;  // requests of the previous cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= sched_req;
    end
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> req_q[grant.chan])
  else $error("ut_wr_issue: grant of a channel that did not request");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      in_grant
  ) && ((sched_req & in_grant) == '0))
  else $error("ut_wr_issue: grant not one-hot or a granted channel requests again");

  a_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid |-> (buf_iss_ready[grant.chan] && (head_chan == grant.chan)))
  else $error("ut_wr_issue: pop of a channel without a complete slot");

  // ---------------------------------------------------------------- queues
  a_awf_room :
  assert property (@(posedge clk) disable iff (!rst_n) awf_wr_valid |-> awf_wr_ready)
  else $error("ut_wr_issue: AW FIFO written when full");

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) pop_data |-> wq_wr_ready)
  else $error("ut_wr_issue: W queue written when full");

  a_wof_room :
  assert property (@(posedge clk) disable iff (!rst_n) wof_wr_valid |-> wof_wr_ready)
  else $error("ut_wr_issue: W FIFO written when full");

  a_awq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    int'(awq_cnt_q) == int'(aw_valid_q) + int'(awf_level))
  else $error("ut_wr_issue: AW queue count differs from the register and FIFO");

  a_wocc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(wocc_q) == int'(rd_valid_q) + int'(w_valid_q) + int'(wof_level)) &&
    (int'(wocc_q) <= WOUT_CAP))
  else $error("ut_wr_issue: W reads in flight miscounted or above WOUT_CAP");

  // ---------------------------------------------------------------- W beats per AW
  ut_axi_wlen_chk #(
      .NAME("ut_wr_issue")
  ) u_wlen_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw_fire(wr_maw_valid && maw_ready),
      .aw_len (wr_maw.len),
      .w_fire (wr_mw_valid && mw_ready),
      .w_last (wr_mw.last)
  );

  a_w_len :
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_wlen_chk.w_count) < BURST_BEATS)
  else $error("ut_wr_issue: W burst longer than BURST_BEATS");

endmodule

bind ut_wr_issue ut_wr_issue_chk #(
    .AWF_LVL_W(AWF_LVL_W),
    .WOF_LVL_W(WOF_LVL_W)
) u_wr_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_maw_valid (wr_maw_valid),
    .maw_ready    (maw_ready),
    .wr_maw       (wr_maw),
    .wr_mw_valid  (wr_mw_valid),
    .mw_ready     (mw_ready),
    .wr_mw        (wr_mw),
    .grant        (grant),
    .sched_req    (sched_req),
    .in_grant     (in_grant),
    .buf_iss_ready(buf_iss_ready),
    .head_chan    (buf_iss_head_meta.chan),
    .pop_data     (pop_data),
    .awf_wr_valid (awf_wr_valid),
    .awf_wr_ready (awf_wr_ready),
    .wq_wr_ready  (wq_wr_ready),
    .wof_wr_valid (wof_wr_valid),
    .wof_wr_ready (wof_wr_ready),
    .aw_valid_q   (aw_valid_q),
    .awf_level    (awf_level),
    .awq_cnt_q    (awq_cnt_q),
    .rd_valid_q   (rd_valid_q),
    .w_valid_q    (w_valid_q),
    .wof_level    (wof_level),
    .wocc_q       (wocc_q)
);
