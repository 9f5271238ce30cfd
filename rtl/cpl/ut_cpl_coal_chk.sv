// ut_cpl_coal_chk: assertions of the B tracking and coalescing logic (ut_cpl_coal).
// The tracking and B queues never overflow (BREADY has no backpressure), there are never
// more B responses queued than tracked writes, BREADY stays high once out of reset, and an
// MSI is taken only while requested.
module ut_cpl_coal_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_cpl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     wrt_coal_trk_valid,
    input logic                     trk_wr_ready,
    input logic                     b_fire,
    input logic [     AXI_ID_W-1:0] db_id,
    input logic                     bq_wr_ready,
    input logic [CPL_TRK_LVL_W-1:0] bq_level,
    input logic [CPL_TRK_LVL_W-1:0] coal_wrt_trk_level,
    input logic                     cpl_db_ready,
    input logic [       NUM_CH-1:0] msi_pend_q,
    input logic [       NUM_CH-1:0] wrt_coal_msi_take
);

  a_trk_room :
  assert property (@(posedge clk) disable iff (!rst_n) wrt_coal_trk_valid |-> trk_wr_ready)
  else $error("ut_cpl_coal: tracking queue written when full");

  a_bq_room :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> bq_wr_ready)
  else $error("ut_cpl_coal: B queue overflow");

  a_b_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) bq_level <= coal_wrt_trk_level)
  else $error("ut_cpl_coal: more B responses than tracked writes");

  a_b_id :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> (db_id == CPL_AXI_ID))
  else $error("ut_cpl_coal: B response with an ID that was never issued");

  a_bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_db_ready |=> cpl_db_ready)
  else $error("ut_cpl_coal: BREADY fell");

  a_msi_take :
  assert property (@(posedge clk) disable iff (!rst_n) (wrt_coal_msi_take & ~msi_pend_q) == '0)
  else $error("ut_cpl_coal: MSI taken that was not pending");

endmodule

bind ut_cpl_coal ut_cpl_coal_chk u_coal_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .wrt_coal_trk_valid(wrt_coal_trk_valid),
    .trk_wr_ready      (trk_wr_ready),
    .b_fire            (b_fire),
    .db_id             (db.id),
    .bq_wr_ready       (bq_wr_ready),
    .bq_level          (bq_level),
    .coal_wrt_trk_level(coal_wrt_trk_level),
    .cpl_db_ready      (cpl_db_ready),
    .msi_pend_q        (msi_pend_q),
    .wrt_coal_msi_take (wrt_coal_msi_take)
);
