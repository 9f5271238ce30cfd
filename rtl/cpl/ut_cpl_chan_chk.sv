// ut_cpl_chan_chk: assertions of one channel queue of the completion writer (ut_cpl_chan).
// Room is honoured; the response queue never overflows and never takes a response with no
// waiting entry; the head flops hold the oldest entries and never overflow; a pop takes a
// complete head (from flops during a batch); the CRC32C queue likewise never overflows and
// takes results from one source at a time; the head's stored CRC_EN agrees with the queue's
// own flag unless poisoned; a poisoned head's record goes alone; a queued response's stored
// side flag agrees with the channel's direction unless its codeword is poisoned. Bound to every
// ut_cpl_chan instance.
module ut_cpl_chan_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_cpl_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    push,
    input logic                    flush,
    input logic [   CPL_CNT_W-1:0] occ,
    input logic [   CPL_CNT_W-1:0] rq_cnt_q,
    input logic [      DEND_W-1:0] in_cnt,
    input logic [   CPL_DEPTH-1:0] need_q,
    input logic [  CPL_HCNT_W-1:0] hcnt_q,
    input logic [  CPL_HCNT_W-1:0] keep_cnt,
    input logic [   CPL_PTR_W-1:0] rd_ptr_q,
    input logic [   CPL_PTR_W-1:0] ld_ptr_q,
    input logic                    ram_chan_land,
    input logic                    wrt_chan_pop,
    input logic                    wrt_chan_collect,
    input logic                    head_cmpl,
    input logic                    head_ready,
    input logic [   CPL_DEPTH-1:0] cneed_q,
    input logic [   CPL_CNT_W-1:0] cq_cnt_q,
    input logic [   CPL_CNT_W-1:0] in_crc_n,
    input logic [CPL_CRC_SRCS-1:0] crc_src_hit,
    input logic                    h0_valid,
    input logic                    h0_need,
    input logic                    h0_poison,
    input logic                    h0_crc_en,
    input logic                    rq_any,
    input logic                    rq_wr,
    input logic                    c_ue,
    input logic                    side_wr,
    input logic                    chan_wrt_req,
    input logic [ CPL_BATCH_W-1:0] chan_wrt_n
);

  localparam int CW = CPL_CNT_W;

  // Entries of the queue that wait for a response (matched or not).
  logic [CW-1:0] waiting;

  always_comb begin
    waiting = '0;
    for (int j = 0; j < CPL_DEPTH; j++) begin
      if (CW'(j) < occ) waiting = waiting + CW'(need_q[j]);
    end
  end

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (occ < CW'(CPL_DEPTH)))
  else $error("ut_cpl_chan: entry pushed into a full transfer queue");

  a_rsp_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rq_cnt_q <= waiting)
  else $error("ut_cpl_chan: more queued responses than waiting entries");

  a_rsp_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_cnt != '0) |-> ((rq_cnt_q + CW'(in_cnt)) <= waiting))
  else $error("ut_cpl_chan: response with no waiting entry");

  a_head_filled :
  assert property (@(posedge clk) disable iff (!rst_n) (occ != '0) |-> (hcnt_q != '0))
  else $error("ut_cpl_chan: queue not empty but no head entry in flops");

  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (hcnt_q <= CPL_HCNT_W'(CPL_HEAD_N)) && (CW'(hcnt_q) <= occ))
  else $error("ut_cpl_chan: head flop count out of range");

  a_land_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ram_chan_land && !flush) |-> (keep_cnt < CPL_HCNT_W'(CPL_HEAD_N)))
  else $error("ut_cpl_chan: RAM data lands with the head flops full");

  a_load_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
    ld_ptr_q == (rd_ptr_q + CPL_PTR_W'(hcnt_q) + CPL_PTR_W'(ram_chan_land)))
  else $error("ut_cpl_chan: load pointer does not follow the head flops");

  a_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n) wrt_chan_pop |-> head_cmpl)
  else $error("ut_cpl_chan: pop of a head record that is not complete");

  a_batch_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wrt_chan_pop && wrt_chan_collect) |-> head_ready)
  else $error("ut_cpl_chan: batch record not complete in the queue");

  // ---------------------------------------------------------------- CRC32C queue
  // Results never outnumber the CRC_EN entries of the queue, and come from one source.
  logic [CW-1:0] cwaiting;

  always_comb begin
    cwaiting = '0;
    for (int j = 0; j < CPL_DEPTH; j++) begin
      if (CW'(j) < occ) cwaiting = cwaiting + CW'(cneed_q[j]);
    end
  end

  a_crc_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) cq_cnt_q <= cwaiting)
  else $error("ut_cpl_chan: more queued CRC32C results than CRC_EN entries");

  a_crc_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_crc_n != '0) |-> ((cq_cnt_q + in_crc_n) <= cwaiting))
  else $error("ut_cpl_chan: CRC32C result with no CRC_EN entry waiting");

  // The head's stored CRC_EN agrees with the queue's own flag unless the entry is poisoned
  // (then only the queue's flag is trusted); an entry with an early code takes no result.
  a_crc_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    h0_valid |-> (cneed_q[0] == (h0_need && (h0_poison ? cneed_q[0] : h0_crc_en))))
  else $error("ut_cpl_chan: stored CRC_EN of the head differs from the queue's flag");

  // A poisoned head's record goes alone: its index (the burst's address) is not trusted.
  a_poison_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    (chan_wrt_req && h0_poison) |-> (chan_wrt_n == CPL_BATCH_W'(1)))
  else $error("ut_cpl_chan: poisoned head record offered in a burst of several");

  // The stored side flag of the head response is the channel's side (the record takes the
  // side from the direction, so a poisoned flag decides nothing).
  a_rq_side :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_any && !c_ue) |-> (rq_wr == side_wr))
  else $error("ut_cpl_chan: queued response from the other side of the channel's direction");

  a_crc_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(crc_src_hit))
  else $error("ut_cpl_chan: CRC32C results of one channel from two sources in a cycle");

endmodule

bind ut_cpl_chan ut_cpl_chan_chk u_chan_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .push            (push),
    .flush           (flush),
    .occ             (occ),
    .rq_cnt_q        (rq_cnt_q),
    .in_cnt          (in_cnt),
    .need_q          (need_q),
    .hcnt_q          (hcnt_q),
    .keep_cnt        (keep_cnt),
    .rd_ptr_q        (rd_ptr_q),
    .ld_ptr_q        (ld_ptr_q),
    .ram_chan_land   (ram_chan_land),
    .wrt_chan_pop    (wrt_chan_pop),
    .wrt_chan_collect(wrt_chan_collect),
    .head_cmpl       (head_cmpl),
    .head_ready      (head_ready),
    .cneed_q         (cneed_q),
    .cq_cnt_q        (cq_cnt_q),
    .in_crc_n        (in_crc_n),
    .crc_src_hit     (crc_src_hit),
    .h0_valid        (h0_valid),
    .h0_need         (h0_need),
    .h0_poison       (h0_poison),
    .h0_crc_en       (h0_q.crc_en),
    .rq_any          (rq_any),
    .rq_wr           (rq_wr),
    .c_ue            (c_ue),
    .side_wr         (side_wr),
    .chan_wrt_req    (chan_wrt_req),
    .chan_wrt_n      (chan_wrt_n)
);
