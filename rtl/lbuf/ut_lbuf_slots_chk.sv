// ut_lbuf_slots_chk: assertions of the landing-buffer slot table (ut_lbuf_slots), bound
// below. A consumer read names a ready slot at the head of its channel's consume list and
// a beat of the burst; a pop (of a channel not draining) names a present, ready head;
// a landing beat finds a landing slot; a burst has at most BURST_BEATS beats; slots are
// conserved (consume lists plus free list = LBUF_SLOTS); the drain grant is one-hot or
// zero and never frees the slot a pop frees; the scheduler status is consistent; a cancel
// names a draining channel whose next landing slot has no beat landed or written, and
// meets no landing beat of that channel; the head register equals a look-up of the table
// for the channel named in the previous cycle, and a read names its slot.
module ut_lbuf_slots_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic         [    NUM_CH-1:0]               chan_drain,
    input logic                                        alloc_valid,
    input logic         [  NBEATS_W-1:0]               a_nb,
    input logic                                        land_valid,
    input logic         [      CH_W-1:0]               land_chan,
    input logic                                        cancel_valid,
    input logic         [      CH_W-1:0]               cancel_chan,
    input logic         [    SLOT_W-1:0]               x_slot,
    input logic         [LBUF_SLOTS-1:0][NBEATS_W-1:0] wcnt_q,
    input logic         [    NUM_CH-1:0][  BEAT_W-1:0] lbeat_q,
    input logic                                        rd_valid,
    input lbuf_rd_t                                    rd,
    input logic         [      CH_W-1:0]               head_chan,
    input slot_head_t                                  head_q,
    input logic         [    BANK_W-1:0]               head_rot_q,
    input logic         [LBUF_SLOTS-1:0][  BANK_W-1:0] rot_q,
    input err_e         [LBUF_SLOTS-1:0]               err_q,
    input logic                                        pop_valid,
    input logic         [      CH_W-1:0]               pop_chan,
    input logic                                        pop_do,
    input logic         [    SLOT_W-1:0]               pop_slot,
    input logic                                        drain_do,
    input logic         [    SLOT_W-1:0]               drain_slot,
    input logic         [    NUM_CH-1:0]               drain_grant,
    input slot_info_t   [LBUF_SLOTS-1:0]               info_q,
    input logic         [LBUF_SLOTS-1:0][NBEATS_W-1:0] nb_q,
    input logic         [LBUF_SLOTS-1:0]               rdy_q,
    input logic         [    NUM_CH-1:0][  SLOT_W-1:0] chead_q,
    input logic         [    NUM_CH-1:0][CREDIT_W-1:0] ccnt_q,
    input logic         [    NUM_CH-1:0][CREDIT_W-1:0] lcnt_q,
    input logic         [FREE_CNT_W-1:0]               free_cnt,
    input slot_status_t                                sched_slots
);

  logic [CH_W-1:0] rd_chan;
  int              held_sum;

  assign rd_chan = info_q[rd.slot].chan;

  always_comb begin
    held_sum = 0;
    for (int c = 0; c < NUM_CH; c++) held_sum += int'(ccnt_q[c]);
  end

  a_read_ready_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> (rdy_q[rd.slot] && (ccnt_q[rd_chan] != '0) &&
                  (chead_q[rd_chan] == rd.slot) &&
                  (NBEATS_W'(rd.beat) < nb_q[rd.slot])))
  else $error("ut_lbuf: read of a slot that is not a ready list head, or beat out of range");

  // The head register is the look-up the table gives now for last cycle's channel.
  logic            hchk_valid_q;
  logic [CH_W-1:0] hchk_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hchk_valid_q <= 1'b0;
      hchk_chan_q  <= '0;
    end else begin
      hchk_valid_q <= 1'b1;
      hchk_chan_q  <= head_chan;
    end
  end

  a_head_reg :
  assert property (@(posedge clk) disable iff (!rst_n)
    hchk_valid_q |-> (head_q.present == (ccnt_q[hchk_chan_q] != '0)) &&
      (!head_q.present ||
       ((head_q.slot == chead_q[hchk_chan_q]) && (head_q.ready == rdy_q[head_q.slot]) &&
        (head_q.meta.err == err_q[head_q.slot]) && (head_rot_q == rot_q[head_q.slot]) &&
        (head_q.meta.chan == info_q[head_q.slot].chan) &&
        (head_q.meta.first_lane == info_q[head_q.slot].first_lane) &&
        (head_q.meta.bytes == info_q[head_q.slot].bytes) &&
        (head_q.meta.fixed == info_q[head_q.slot].fixed) &&
        (head_q.meta.lat == info_q[head_q.slot].lat) &&
        (head_q.meta.pkt_first == info_q[head_q.slot].pkt_first) &&
        (head_q.meta.pkt_last == info_q[head_q.slot].pkt_last) &&
        (head_q.meta.desc_last == info_q[head_q.slot].desc_last))))
  else
    $error("ut_lbuf: head register differs from the slot table's head of channel %0d", hchk_chan_q);

  a_read_head_reg :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_valid |-> head_q.present && head_q.ready && (head_q.slot == rd.slot))
  else $error("ut_lbuf: read of a slot other than the registered head");

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_valid && !chan_drain[pop_chan]) |->
      ((ccnt_q[pop_chan] != '0) && rdy_q[chead_q[pop_chan]]))
  else $error("ut_lbuf: pop of a channel with no present, ready head slot");

  a_land_slot :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> (lcnt_q[land_chan] != '0))
  else $error("ut_lbuf: R beat of a channel with no landing slot");

  a_cancel_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel_valid |-> (chan_drain[cancel_chan] && (lcnt_q[cancel_chan] != '0) &&
                      (lbeat_q[cancel_chan] == '0) && (wcnt_q[x_slot] == '0) &&
                      !(land_valid && (land_chan == cancel_chan))))
  else $error("ut_lbuf: cancel of a slot that is landing, absent, or of a channel not draining");

  a_alloc_beats :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (int'(a_nb) <= BURST_BEATS))
  else $error("ut_lbuf: allocated burst longer than a slot");

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + int'(free_cnt) == LBUF_SLOTS)
  else $error("ut_lbuf: slots in lists and free list do not add up");

  a_drain_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      drain_grant
  ) && (drain_do == (drain_grant != '0)))
  else $error("ut_lbuf: drain grant not one-hot");

  a_drain_pop_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_do && drain_do) |-> (pop_slot != drain_slot))
  else $error("ut_lbuf: pop and drain free the same slot");

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(sched_slots.free_lat) <= LAT_SLOTS) &&
    (int'(sched_slots.free_copy) <= LBUF_CP_SLOTS) &&
    (int'(sched_slots.free_bulk) + int'(sched_slots.free_lat) + int'(sched_slots.free_copy)
     <= LBUF_SLOTS))
  else $error("ut_lbuf: scheduler status out of range");

endmodule

bind ut_lbuf_slots ut_lbuf_slots_chk u_lbuf_slots_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .chan_drain  (chan_drain),
    .alloc_valid (alloc_valid),
    .a_nb        (a_nb),
    .land_valid  (land_valid),
    .land_chan   (land_chan),
    .cancel_valid(cancel_valid),
    .cancel_chan (cancel_chan),
    .x_slot      (x_slot),
    .wcnt_q      (wcnt_q),
    .lbeat_q     (lbeat_q),
    .rd_valid    (rd_valid),
    .rd          (rd),
    .head_chan   (head_chan),
    .head_q      (head),
    .head_rot_q  (head_rot_q),
    .rot_q       (rot_q),
    .err_q       (err_q),
    .pop_valid   (pop_valid),
    .pop_chan    (pop_chan),
    .pop_do      (pop_do),
    .pop_slot    (pop_slot),
    .drain_do    (drain_do),
    .drain_slot  (drain_slot),
    .drain_grant (drain_grant),
    .info_q      (info_q),
    .nb_q        (nb_q),
    .rdy_q       (rdy_q),
    .chead_q     (chead_q),
    .ccnt_q      (ccnt_q),
    .lcnt_q      (lcnt_q),
    .free_cnt    (free_cnt),
    .sched_slots (sched_slots)
);
