// ut_wr_btrack_chk: assertions of the B tracking (ut_wr_btrack), bound below.
// BREADY high whenever BVALID is high after reset; a B only for an ID with a data burst
// in its B order; a B that retires at once answers the head of the channel's retire order;
// data bursts before their B never above WR_BURSTS; entries pushed only with a free entry
// and the lists and the free list add up to BT_ENTRIES; one response per descriptor end
// (responses never above the ends taken, counted here per channel and cleared by drain),
// none for a channel that drained in the retire cycle.
module ut_wr_btrack_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input chan_cmd_t [  NUM_CH-1:0]               ctl_all_cmd,
    input logic                                   mb_valid,
    input logic                                   wr_mb_ready,
    input logic      [AXI_ID_W-1:0]               mb_id,
    input logic                                   fast,
    input logic                                   iss_bt_push_valid,
    input logic      [    CH_W-1:0]               push_chan,
    input logic                                   push_end,
    input logic      [BT_CNT_W-1:0]               bt_iss_free,
    input logic      [  BOUT_W-1:0]               outst_q,
    input logic      [  NUM_CH-1:0][BT_CNT_W-1:0] rcnt_q,
    input logic      [  NUM_CH-1:0][  BOUT_W-1:0] dcnt_q,
    input logic      [  NUM_CH-1:0][    BT_W-1:0] rhead_q,
    input logic      [  NUM_CH-1:0][    BT_W-1:0] dhead_q,
    input logic                                   wr_cpl_rsp_valid,
    input logic      [    CH_W-1:0]               rsp_chan
);

  logic [CH_W-1:0] b_chan;
  logic            b_fire;
  logic            started_q;  // the first cycle after reset has passed

  assign b_chan = mb_id[CH_W-1:0];
  assign b_fire = mb_valid && wr_mb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- B channel
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) (started_q && mb_valid) |-> wr_mb_ready)
  else $error("ut_wr_btrack: BREADY low while BVALID is high");

  a_bid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> ((int'(mb_id) < NUM_CH) && (dcnt_q[b_chan] != '0)))
  else $error("ut_wr_btrack: B for an ID with no burst outstanding");

  a_fast_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast |-> ((rcnt_q[b_chan] != '0) && (rhead_q[b_chan] == dhead_q[b_chan])))
  else $error("ut_wr_btrack: B retired at once but its entry is not the retire head");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outst_q) <= WR_BURSTS)
  else $error("ut_wr_btrack: more than WR_BURSTS bursts before their B");

  // ---------------------------------------------------------------- entries
  int ent_sum;
  int data_sum;

  always_comb begin
    ent_sum  = 0;
    data_sum = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      ent_sum += int'(rcnt_q[c]);
      data_sum += int'(dcnt_q[c]);
    end
  end

  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_bt_push_valid |-> (bt_iss_free != '0))
  else $error("ut_wr_btrack: entry pushed with no free entry");

  a_entries_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ent_sum + int'(bt_iss_free) == BT_ENTRIES) && (data_sum == int'(outst_q)))
  else $error("ut_wr_btrack: lists and free list do not add up");

  // ---------------------------------------------------------------- responses
  // Descriptor ends taken and not yet answered, per channel.
  int                ends_q  [NUM_CH];
  logic [NUM_CH-1:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) ends_q[c] <= 0;
      drain_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        drain_q[c] <= ctl_all_cmd[c].drain;
        if (ctl_all_cmd[c].drain) begin
          ends_q[c] <= 0;
        end else begin
          ends_q[c] <= ends_q[c]
              + int'(iss_bt_push_valid && push_end && (push_chan == CH_W'(c)))
              - int'(wr_cpl_rsp_valid && (rsp_chan == CH_W'(c)));
        end
      end
    end
  end

  a_rsp_per_end :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_rsp_valid |-> (ends_q[rsp_chan] > 0))
  else $error("ut_wr_btrack: response without a descriptor end");

  a_rsp_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_rsp_valid |-> !drain_q[rsp_chan])
  else $error("ut_wr_btrack: response of a channel that was draining");

endmodule

bind ut_wr_btrack ut_wr_btrack_chk u_wr_btrack_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_all_cmd      (ctl_all_cmd),
    .mb_valid         (mb_valid),
    .wr_mb_ready      (wr_mb_ready),
    .mb_id            (mb.id),
    .fast             (fast),
    .iss_bt_push_valid(iss_bt_push_valid),
    .push_chan        (iss_bt_push.chan),
    .push_end         (iss_bt_push.desc_end),
    .bt_iss_free      (bt_iss_free),
    .outst_q          (outst_q),
    .rcnt_q           (rcnt_q),
    .dcnt_q           (dcnt_q),
    .rhead_q          (rhead_q),
    .dhead_q          (dhead_q),
    .wr_cpl_rsp_valid (wr_cpl_rsp_valid),
    .rsp_chan         (wr_cpl_rsp.chan)
);
