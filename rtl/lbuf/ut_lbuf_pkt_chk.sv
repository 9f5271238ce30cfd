// ut_lbuf_pkt_chk: assertions of the landing-buffer packet orders (ut_lbuf_pkt), bound
// below. Each head vector (egress bulk, latency, copy) has at most one bit set, only its
// order head's channel (the latency vector with its order empty: the channel of the last
// push; the copy vector the head of either copy order), never a channel with dead entries
// there; the copy mark leaves its holder only when the holder's packet is no longer open;
// each copy head is shown whenever it is live (no head is hidden for the mark); a consumer
// pop only of an order with a head entry, never of a dead head; a visible head is live and
// its channel not draining; no channel has entries in an egress and a copy order at once; the
// order FIFOs are never written when full; per channel the entry counts stay within range,
// dead entries at most the entries, and all of them the cycle after a drain cycle.
module ut_lbuf_pkt_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic      [NUM_CH-1:0]                            chan_drain,
    input logic      [ORDERS-1:0]                            head_valid_q,
    input logic      [ORDERS-1:0][  CH_W-1:0]                head_chan_q,
    input logic      [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] dead_q,
    input logic                                              pop_bulk,
    input logic                                              pop_lat,
    input logic                                              pop_cp,
    input logic                                              pop_cp_lat,
    input pkt_head_t                                         head_bulk,
    input logic                                              head_lat_valid,
    input logic                                              head_cp_valid,
    input logic                                              head_cp_lat_valid,
    input logic      [NUM_CH-1:0]                            open_q,
    input logic      [ORDERS-1:0][  SLOT_W:0]                room_o,
    input logic      [ORDERS-1:0]                            fifo_wr_valid,
    input logic      [ORDERS-1:0]                            fifo_wr_ready,
    input logic      [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] cnt_q,
    input logic      [NUM_CH-1:0]                            sched_head,
    input logic      [NUM_CH-1:0]                            sched_lat_head,
    input logic      [NUM_CH-1:0]                            sched_cp_head,
    input logic                                              lat_last_valid_q,
    input logic      [NUM_CH-1:0]                            sched_cp_head_q,
    input logic      [NUM_CH-1:0]                            sched_cp_head_d,
    input logic      [NUM_CH-1:0]                            cp_elig_d,
    input logic      [NUM_CH-1:0]                            cp_lat_elig_d,
    input logic                                              cp_last_lat_q,
    input logic      [  CH_W-1:0]                            lat_last_chan_q
);

  a_lat_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_lat_head))
  else $error("ut_lbuf: more than one bit in the latency head vector");

  // With entries in the latency order only its live head's channel; with none only the
  // channel of the last push, which then is in no packet (its next burst starts one).
  a_lat_head_is_lat_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_lat_head != '0) |->
      (head_valid_q[ORDER_LAT] ? (sched_lat_head[head_chan_q[ORDER_LAT]] &&
                                  (dead_q[head_chan_q[ORDER_LAT]][ORDER_LAT] == '0)) :
                                 (lat_last_valid_q && sched_lat_head[lat_last_chan_q] &&
                                  (cnt_q[lat_last_chan_q] == '0))))
  else $error("ut_lbuf: latency head vector names a channel that is not the latency order head");

  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_head))
  else $error("ut_lbuf: more than one bit in the head vector");

  // Registered from the next-state values: one cycle behind a drain that hides the head.
  a_cp_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_cp_head))
  else $error("ut_lbuf: more than one bit in the copy head vector");

  a_cp_head_is_cp_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_cp_head != '0) |->
      ((head_valid_q[ORDER_CP] && sched_cp_head[head_chan_q[ORDER_CP]] &&
        (dead_q[head_chan_q[ORDER_CP]][ORDER_CP] == '0)) ||
       (head_valid_q[ORDER_CP_LAT] && sched_cp_head[head_chan_q[ORDER_CP_LAT]] &&
        (dead_q[head_chan_q[ORDER_CP_LAT]][ORDER_CP_LAT] == '0))))
  else $error("ut_lbuf: copy head vector names a channel that is not a live copy order head");

  // The holder keeps the copy mark while its packet is open (both registered from the
  // next-state values): a grant made on the mark finds it at its allocation.
  for (genvar c = 0; c < NUM_CH; c++) begin : g_cp_mark
    a_cp_mark_kept :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        sched_cp_head[c]
    ) && !sched_cp_head[c] |-> !open_q[c])
    else $error("ut_lbuf: copy mark left channel %0d inside its packet", c);
  end

  // Each copy order has its own consumer: the latency copy head is never hidden for the mark.
  a_cp_lat_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_cp_lat_valid == (head_valid_q[ORDER_CP_LAT] && !chan_drain[head_chan_q[ORDER_CP_LAT]] &&
                          (dead_q[head_chan_q[ORDER_CP_LAT]][ORDER_CP_LAT] == '0)))
  else $error("ut_lbuf: latency copy head hidden while live");

  // A free mark taken while both copy heads were eligible goes to the order that did not
  // take it last.
  a_cp_mark_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((sched_cp_head_q == '0) || ((sched_cp_head_q & (cp_elig_d | cp_lat_elig_d)) == '0)) &&
    (cp_elig_d != '0) && (cp_lat_elig_d != '0) |->
      (sched_cp_head_d == (cp_last_lat_q ? cp_elig_d : cp_lat_elig_d)))
  else $error("ut_lbuf: free copy mark not given to the other copy order first");

  a_pop_cp :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_cp |-> head_valid_q[ORDER_CP] && (dead_q[head_chan_q[ORDER_CP]][ORDER_CP] == '0))
  else $error("ut_lbuf: consumer pop of an empty copy order or of a dead entry");

  a_pop_cp_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_cp_lat |-> head_valid_q[ORDER_CP_LAT] &&
                   (dead_q[head_chan_q[ORDER_CP_LAT]][ORDER_CP_LAT] == '0))
  else $error("ut_lbuf: consumer pop of an empty latency copy order or of a dead entry");

  a_head_live_cp :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_cp_valid |-> !chan_drain[head_chan_q[ORDER_CP]] &&
                      (dead_q[head_chan_q[ORDER_CP]][ORDER_CP] == '0))
  else $error("ut_lbuf: copy order shows a dead head or one of a draining channel");

  a_head_live_cp_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_cp_lat_valid |-> !chan_drain[head_chan_q[ORDER_CP_LAT]] &&
                          (dead_q[head_chan_q[ORDER_CP_LAT]][ORDER_CP_LAT] == '0))
  else $error("ut_lbuf: latency copy order shows a dead head or one of a draining channel");

  a_head_is_bulk_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_head != '0) |-> (head_valid_q[ORDER_BULK] && sched_head[head_chan_q[ORDER_BULK]]))
  else $error("ut_lbuf: head vector names a channel that is not the bulk head");

  // The consumer pops a head it sees, or the head of its current packet in the first
  // cycle of that channel's drain (hidden then, not yet dead).
  a_pop_bulk :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_bulk |-> head_valid_q[ORDER_BULK] && (dead_q[head_chan_q[ORDER_BULK]][ORDER_BULK] == '0))
  else $error("ut_lbuf: consumer pop of an empty bulk packet order or of a dead entry");

  a_pop_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_lat |-> head_valid_q[ORDER_LAT] && (dead_q[head_chan_q[ORDER_LAT]][ORDER_LAT] == '0))
  else $error("ut_lbuf: consumer pop of an empty latency-class packet order or of a dead entry");

  a_head_live_bulk :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_bulk.valid |-> !chan_drain[head_bulk.chan] && (dead_q[head_bulk.chan][ORDER_BULK] == '0))
  else $error("ut_lbuf: bulk order shows a dead head or one of a draining channel");

  a_head_live_lat :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_lat_valid |-> !chan_drain[head_chan_q[ORDER_LAT]] &&
                       (dead_q[head_chan_q[ORDER_LAT]][ORDER_LAT] == '0))
  else $error("ut_lbuf: latency-class order shows a dead head or one of a draining channel");

  a_head_not_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_head != '0) |-> (dead_q[head_chan_q[ORDER_BULK]][ORDER_BULK] == '0))
  else $error("ut_lbuf: head vector names a channel whose bulk head is dead");

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_valid[o] |-> fifo_wr_ready[o])
    else $error("ut_lbuf: packet order %0d overflows", o);

    a_room_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(room_o[o]) <= LBUF_SLOTS)
    else $error("ut_lbuf: packet order %0d room beyond LBUF_SLOTS", o);
  end

  logic [NUM_CH-1:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= '0;
    else drain_q <= chan_drain;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    for (genvar o = 0; o < ORDERS; o++) begin : g_ord
      a_cnt_range :
      assert property (@(posedge clk) disable iff (!rst_n) int'(cnt_q[c][o]) <= PKT_DEPTH)
      else $error("ut_lbuf: packet entry count of channel %0d, order %0d out of range", c, o);

      a_dead_range :
      assert property (@(posedge clk) disable iff (!rst_n) dead_q[c][o] <= cnt_q[c][o])
      else $error("ut_lbuf: more dead packet entries than entries, channel %0d, order %0d", c, o);
    end

    // Live entries only: a drained channel may change direction before its dead entries
    // have left.
    a_one_direction :
    assert property (@(posedge clk) disable iff (!rst_n)
      !(((cnt_q[c][ORDER_BULK] != dead_q[c][ORDER_BULK]) ||
         (cnt_q[c][ORDER_LAT] != dead_q[c][ORDER_LAT])) &&
        ((cnt_q[c][ORDER_CP] != dead_q[c][ORDER_CP]) ||
         (cnt_q[c][ORDER_CP_LAT] != dead_q[c][ORDER_CP_LAT]))))
    else $error("ut_lbuf: channel %0d has live entries in an egress and a copy order", c);

    a_dead_all :
    assert property (@(posedge clk) disable iff (!rst_n) drain_q[c] |-> (dead_q[c] == cnt_q[c]))
    else $error("ut_lbuf: entries of channel %0d not all dead after a drain cycle", c);
  end

endmodule

bind ut_lbuf_pkt ut_lbuf_pkt_chk u_lbuf_pkt_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .chan_drain       (chan_drain),
    .head_valid_q     (head_valid_q),
    .head_chan_q      (head_chan_q),
    .dead_q           (dead_q),
    .pop_bulk         (pop_bulk),
    .pop_lat          (pop_lat),
    .pop_cp           (pop_cp),
    .pop_cp_lat       (pop_cp_lat),
    .head_bulk        (head_bulk),
    .head_lat_valid   (head_lat.valid),
    .head_cp_valid    (head_cp.valid),
    .head_cp_lat_valid(head_cp_lat.valid),
    .open_q           (open_q),
    .room_o           (room_o),
    .fifo_wr_valid    (fifo_wr_valid),
    .fifo_wr_ready    (fifo_wr_ready),
    .cnt_q            (cnt_q),
    .sched_head       (sched_head),
    .sched_lat_head   (sched_lat_head),
    .sched_cp_head    (sched_cp_head),
    .lat_last_valid_q (lat_last_valid_q),
    .sched_cp_head_q  (sched_cp_head_q),
    .sched_cp_head_d  (sched_cp_head_d),
    .cp_elig_d        (cp_elig_d),
    .cp_lat_elig_d    (cp_lat_elig_d),
    .cp_last_lat_q    (cp_last_lat_q),
    .lat_last_chan_q  (lat_last_chan_q)
);
