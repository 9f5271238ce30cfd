// ut_cpl_writer_chk: assertions of the completion record writer (ut_cpl_writer).
// AW and W: valid held until ready with a stable payload; W never drops inside a burst;
// the W beats of each burst match its AWLEN. The W and AW queues are never written when
// full and only released W entries are offered; pops and MSI takes are one-hot or zero.
module ut_cpl_writer_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_cpl_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cpl_daw_valid,
    input logic                       daw_ready,
    input axi_ax_t                    cpl_daw,
    input logic                       cpl_dw_valid,
    input logic                       dw_ready,
    input axi_dw_t                    cpl_dw,
    input logic                       aw_push,
    input logic                       awq_wr_ready,
    input logic                       s1_valid_q,
    input logic                       wq_wr_ready,
    input logic                       wq_rd_valid,
    input logic    [CPL_WQ_LVL_W-1:0] commit_q,
    input logic    [CPL_WQ_LVL_W-1:0] wq_level,
    input logic    [      NUM_CH-1:0] wrt_chan_pop,
    input logic    [      NUM_CH-1:0] wrt_coal_msi_take,
    input logic    [      NUM_CH-1:0] coal_wrt_msi_req
);

  // ---------------------------------------------------------------- handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cpl_daw_valid && !daw_ready) |=> (cpl_daw_valid && $stable(
      cpl_daw
  )))
  else $error("ut_cpl_writer: AWVALID dropped or AW payload changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cpl_dw_valid && !dw_ready) |=> (cpl_dw_valid && $stable(
      cpl_dw
  )))
  else $error("ut_cpl_writer: WVALID dropped or W payload changed before WREADY");

  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cpl_dw_valid && dw_ready && !cpl_dw.last) |=> cpl_dw_valid)
  else $error("ut_cpl_writer: WVALID dropped inside a burst");

  // ---------------------------------------------------------------- queues
  a_awq_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> awq_wr_ready)
  else $error("ut_cpl_writer: AW queue written when full");

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid_q |-> wq_wr_ready)
  else $error("ut_cpl_writer: W queue written when full");

  a_w_released :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_q <= wq_level) && (!cpl_dw_valid || wq_rd_valid))
  else $error("ut_cpl_writer: W entries released beyond the queue");

  // ---------------------------------------------------------------- one-hot selects
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wrt_chan_pop))
  else $error("ut_cpl_writer: more than one channel popped");

  a_msi_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      wrt_coal_msi_take
  ) && ((wrt_coal_msi_take & ~coal_wrt_msi_req) == '0))
  else $error("ut_cpl_writer: MSI take not one-hot or not requested");

  a_pop_or_msi :
  assert property (@(posedge clk) disable iff (!rst_n)
    !((wrt_chan_pop != '0) && (wrt_coal_msi_take != '0)))
  else $error("ut_cpl_writer: record and MSI taken in one cycle");

  // ---------------------------------------------------------------- W beats per AW
  ut_axi_wlen_chk #(
      .NAME("ut_cpl_writer")
  ) u_wlen_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw_fire(cpl_daw_valid && daw_ready),
      .aw_len (cpl_daw.len),
      .w_fire (cpl_dw_valid && dw_ready),
      .w_last (cpl_dw.last)
  );

endmodule

bind ut_cpl_writer ut_cpl_writer_chk u_writer_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cpl_daw_valid    (cpl_daw_valid),
    .daw_ready        (daw_ready),
    .cpl_daw          (cpl_daw),
    .cpl_dw_valid     (cpl_dw_valid),
    .dw_ready         (dw_ready),
    .cpl_dw           (cpl_dw),
    .aw_push          (aw_push),
    .awq_wr_ready     (awq_wr_ready),
    .s1_valid_q       (s1_valid_q),
    .wq_wr_ready      (wq_wr_ready),
    .wq_rd_valid      (wq_rd_valid),
    .commit_q         (commit_q),
    .wq_level         (wq_level),
    .wrt_chan_pop     (wrt_chan_pop),
    .wrt_coal_msi_take(wrt_coal_msi_take),
    .coal_wrt_msi_req (coal_wrt_msi_req)
);
