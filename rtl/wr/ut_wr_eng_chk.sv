// ut_wr_eng_chk: assertions of the write engine ports (ut_wr_eng), bound below.
// Counted here from the handshakes: a B only for an ID with a burst whose AW was taken and
// whose B has not returned; AW handshakes less B handshakes never above WR_BURSTS; BREADY
// high from the first cycle after reset; the response only as a one-cycle pulse per
// retire (a valid with the same payload in two cycles is two responses and allowed only
// for two descriptors, so only the channel range is checked here). The three aligners pop
// and cut plans of disjoint channels: never the same channel in one cycle, and a channel
// only of its writer's direction and, for the two copy writers, latency class. Each copy
// lane's beats are of its own class only (the latency copy lane's beats never pass a bulk
// aligner and the reverse).
module ut_wr_eng_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                wr_maw_valid,
    input logic                maw_ready,
    input logic [AXI_ID_W-1:0] maw_id,
    input logic                mb_valid,
    input logic                wr_mb_ready,
    input logic [AXI_ID_W-1:0] mb_id,
    input logic                wr_cpl_rsp_valid,
    input logic [    CH_W-1:0] rsp_chan,
    input logic [  NUM_CH-1:0] in_chan,
    input logic [  NUM_CH-1:0] cp_chan,
    input logic [  NUM_CH-1:0] cl_chan,
    input logic [  NUM_CH-1:0] wal_seq_pop,
    input logic [  NUM_CH-1:0] cal_seq_pop,
    input logic [  NUM_CH-1:0] lal_seq_pop,
    input logic [  NUM_CH-1:0] wal_seq_cut,
    input logic [  NUM_CH-1:0] cal_seq_cut,
    input logic [  NUM_CH-1:0] lal_seq_cut,
    input logic                cp_wr_valid,
    input logic [    CH_W-1:0] cp_wr_chan,
    input logic                cl_wr_valid,
    input logic [    CH_W-1:0] cl_wr_chan
);

  localparam int OUT_W = $clog2(WR_BURSTS + 2);

  logic [NUM_CH-1:0][OUT_W-1:0] out_q;
  logic [   OUT_W:0]            total_q;
  logic                         aw_fire;
  logic                         b_fire;
  logic [  CH_W-1:0]            aw_chan;
  logic [  CH_W-1:0]            b_chan;
  logic                         started_q;

  assign aw_fire = wr_maw_valid && maw_ready;
  assign b_fire  = mb_valid && wr_mb_ready;
  assign aw_chan = maw_id[CH_W-1:0];
  assign b_chan  = mb_id[CH_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q     <= '0;
      total_q   <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      total_q   <= total_q + (OUT_W + 1)'(aw_fire) - (OUT_W + 1)'(b_fire);
      for (int c = 0; c < NUM_CH; c++) begin
        out_q[c] <= out_q[c] + OUT_W'(aw_fire && (aw_chan == CH_W'(c)))
                    - OUT_W'(b_fire && (b_chan == CH_W'(c)));
      end
    end
  end

  a_b_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> ((int'(mb_id) < NUM_CH) && (out_q[b_chan] != '0)))
  else $error("ut_wr_eng: B for an ID without a burst on the bus");

  a_aw_id :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> (int'(maw_id) < NUM_CH))
  else $error("ut_wr_eng: AWID out of range");

  a_bursts_on_bus :
  assert property (@(posedge clk) disable iff (!rst_n) int'(total_q) <= WR_BURSTS)
  else $error("ut_wr_eng: more than WR_BURSTS bursts between AW and B");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) started_q |-> wr_mb_ready)
  else $error("ut_wr_eng: BREADY low after reset");

  a_rsp_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cpl_rsp_valid |-> (int'(rsp_chan) < NUM_CH))
  else $error("ut_wr_eng: response channel out of range");

  a_pop_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((wal_seq_pop & cal_seq_pop) == '0) && ((wal_seq_pop & lal_seq_pop) == '0) &&
    ((cal_seq_pop & lal_seq_pop) == '0))
  else $error("ut_wr_eng: both aligners popped a plan of one channel in one cycle");

  a_cut_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((wal_seq_cut & cal_seq_cut) == '0) && ((wal_seq_cut & lal_seq_cut) == '0) &&
    ((cal_seq_cut & lal_seq_cut) == '0))
  else $error("ut_wr_eng: both aligners cut a descriptor of one channel in one cycle");

  a_pop_dir :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((wal_seq_pop & ~in_chan) == '0) && ((cal_seq_pop & ~cp_chan) == '0) &&
    ((lal_seq_pop & ~cl_chan) == '0))
  else $error("ut_wr_eng: a plan popped by the aligner of another direction or class");

  // Each copy lane carries only its class's channels (the lane of a channel is fixed while
  // it runs), so a latency-class beat never waits in the bulk lane.
  a_lane_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!cp_wr_valid || cp_chan[cp_wr_chan]) && (!cl_wr_valid || cl_chan[cl_wr_chan]))
  else $error("ut_wr_eng: a copy beat offered on the lane of the other latency class");

endmodule

bind ut_wr_eng ut_wr_eng_chk u_wr_eng_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_maw_valid    (wr_maw_valid),
    .maw_ready       (maw_ready),
    .maw_id          (wr_maw.id),
    .mb_valid        (mb_valid),
    .wr_mb_ready     (wr_mb_ready),
    .mb_id           (mb.id),
    .wr_cpl_rsp_valid(wr_cpl_rsp_valid),
    .rsp_chan        (wr_cpl_rsp.chan),
    .in_chan         (in_chan),
    .cp_chan         (cp_chan),
    .cl_chan         (cl_chan),
    .wal_seq_pop     (wal_seq_pop),
    .cal_seq_pop     (cal_seq_pop),
    .lal_seq_pop     (lal_seq_pop),
    .wal_seq_cut     (wal_seq_cut),
    .cal_seq_cut     (cal_seq_cut),
    .lal_seq_cut     (lal_seq_cut),
    .cp_wr_valid     (cp_wr_valid),
    .cp_wr_chan      (cp_wr_beat.chan),
    .cl_wr_valid     (cl_wr_valid),
    .cl_wr_chan      (cl_wr_beat.chan)
);
