// ut_lbuf_pkt_chk: assertions of the landing-buffer packet order (ut_lbuf_pkt), bound
// below. The head vector has at most one bit set, and only the bulk head's channel; a
// pop only of an order with a head entry; the order FIFOs are never written when full;
// the per-channel entry counts stay within PKT_DEPTH.
module ut_lbuf_pkt_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                              clk,
    input logic                                              rst_n,
    input logic                                              pop_bulk,
    input logic                                              pop_lat,
    input pkt_head_t                                         head_bulk,
    input logic                                              head_lat_valid,
    input logic      [ORDERS-1:0]                            fifo_wr_valid,
    input logic      [ORDERS-1:0]                            fifo_wr_ready,
    input logic      [NUM_CH-1:0][ORDERS-1:0][PKT_CNT_W-1:0] cnt_q,
    input logic      [NUM_CH-1:0]                            sched_head
);

  a_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(sched_head))
  else $error("ut_lbuf: more than one bit in the head vector");

  a_head_is_bulk_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sched_head != '0) |-> (head_bulk.valid && sched_head[head_bulk.chan]))
  else $error("ut_lbuf: head vector names a channel that is not the bulk head");

  a_pop_bulk :
  assert property (@(posedge clk) disable iff (!rst_n) pop_bulk |-> head_bulk.valid)
  else $error("ut_lbuf: pop of an empty bulk packet order");

  a_pop_lat :
  assert property (@(posedge clk) disable iff (!rst_n) pop_lat |-> head_lat_valid)
  else $error("ut_lbuf: pop of an empty latency-class packet order");

  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    a_fifo_room :
    assert property (@(posedge clk) disable iff (!rst_n) fifo_wr_valid[o] |-> fifo_wr_ready[o])
    else $error("ut_lbuf: packet order %0d overflows", o);
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_cnt_range :
    assert property (@(posedge clk) disable iff (!rst_n)
      (int'(cnt_q[c][ORDER_BULK]) <= PKT_DEPTH) && (int'(cnt_q[c][ORDER_LAT]) <= PKT_DEPTH))
    else $error("ut_lbuf: packet entry count of channel %0d out of range", c);
  end

endmodule

bind ut_lbuf_pkt ut_lbuf_pkt_chk u_lbuf_pkt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pop_bulk      (pop_bulk),
    .pop_lat       (pop_lat),
    .head_bulk     (head_bulk),
    .head_lat_valid(head_lat.valid),
    .fifo_wr_valid (fifo_wr_valid),
    .fifo_wr_ready (fifo_wr_ready),
    .cnt_q         (cnt_q),
    .sched_head    (sched_head)
);
