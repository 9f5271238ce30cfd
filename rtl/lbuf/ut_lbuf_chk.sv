// ut_lbuf_chk: assertions of the landing buffer at its consumer interfaces (ut_lbuf),
// bound below. Each consumer reads only in the bank its phase allows (the beat's bank from
// the head's rotation equals lbuf_pack_rd_bank or lbuf_cp_rd_bank); a consumer read is
// never of a channel with dead packet entries (a drained channel's packets are never read,
// and its live packets start only after its dead entries have left the order); the
// three head vectors (bulk egress, latency, copy) never name one channel; no packet order
// overflows, dead entries included (every push finds room in the order's FIFO); the copy
// pool's last HEAD_RESERVE free slots go only to a copy burst of the copy order's head.
// Copy lanes: the copy port's read select is one-hot or zero (never both lanes in one
// cycle); the bulk lane reads only with lbuf_cp_rd_en, and never while the latency lane's
// head has a latency copy beat in the array (a latency-class beat waits behind no bulk read);
// each consumer's read data returns LBUF_RD_LAT cycles after its own read, and only then.
// Claims: a consumer reads only with its claim (rd_req); a head register that showed no slot
// and is looked up again for the same channel, if it now shows a slot (present), shows one
// with no beat in the array (not ready unless null, no written beats), which the packers'
// claims rely on.
module ut_lbuf_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic       [  CONS-1:0]             cons_rd_req,
    input logic       [  CONS-1:0]             cons_rd_valid,
    input logic       [  CONS-1:0][  CH_W-1:0] cons_chan,
    input logic       [  CONS-1:0][BANK_W-1:0] rd_bank,
    input logic       [  CONS-1:0][BANK_W-1:0] cons_phase,
    // Only the channel of the head slot is checked.
    // verilator lint_off UNUSEDSIGNAL
    input slot_head_t [  CONS-1:0]             cons_head,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [NUM_CH-1:0]             pkt_dead,
    input logic       [NUM_CH-1:0]             lbuf_sched_head,
    input logic       [NUM_CH-1:0]             lbuf_sched_lat_head,
    input logic       [NUM_CH-1:0]             lbuf_sched_cp_head,
    input logic       [ORDERS-1:0]             order_wr_valid,
    input logic       [ORDERS-1:0]             order_wr_ready,
    input logic                                alloc_valid,
    input logic       [  CH_W-1:0]             alloc_chan,
    input pool_e                               alloc_pool,
    input logic       [  SLOT_W:0]             free_cp,
    input logic       [  CONS-1:0]             cons_rdata_valid,
    input logic                                lbuf_cp_rd_en
);

  a_copy_port_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cons_rd_valid[CONS_CP], cons_rd_valid[CONS_CL]}
  ))
  else $error("ut_lbuf: both copy lanes read in one cycle");

  a_cp_rd_en :
  assert property (@(posedge clk) disable iff (!rst_n) cons_rd_valid[CONS_CP] |-> lbuf_cp_rd_en)
  else $error("ut_lbuf: the bulk copy lane reads without lbuf_cp_rd_en");

  a_lat_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    cons_rd_valid[CONS_CP] |-> !(cons_head[CONS_CL].present && cons_head[CONS_CL].meta.copy &&
                                 cons_head[CONS_CL].meta.lat && (cons_head[CONS_CL].wbeats != '0)))
  else $error("ut_lbuf: the bulk copy lane reads while a latency copy beat waits in the array");

  for (genvar i = 0; i < CONS; i++) begin : g_rdata
    a_rdata_own :
    assert property (@(posedge clk) disable iff (!rst_n) cons_rdata_valid[i] == $past(
        cons_rd_valid[i], LBUF_RD_LAT
    ))
    else $error("ut_lbuf: read data of consumer %0d not exactly LBUF_RD_LAT after its read", i);
  end

  // channel each consumer named in the cycle before: its head register's channel now
  logic [CONS-1:0][CH_W-1:0] chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_q <= '0;
    end else begin
      chan_q <= cons_chan;
    end
  end

  for (genvar i = 0; i < CONS; i++) begin : g_cons
    a_read_claimed :
    assert property (@(posedge clk) disable iff (!rst_n) cons_rd_valid[i] |-> cons_rd_req[i])
    else $error("ut_lbuf: consumer %0d reads without its claim (rd_req)", i);

    // The head of cycle t is of cons_chan of t - 1. empty_q: in the cycle before, the head
    // was shown without a slot and the channel was named again (so this cycle's head is of
    // the same channel). A head without present carries no slot: its other fields are
    // undefined (the consumers ignore them) and are not checked.
    logic empty_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        empty_q <= 1'b0;
      end else begin
        empty_q <= !cons_head[i].present && (cons_chan[i] == chan_q[i]);
      end
    end

    a_new_head_unwritten :
    assert property (@(posedge clk) disable iff (!rst_n)
      (empty_q && cons_head[i].present) |->
        (cons_head[i].wbeats == '0) && (!cons_head[i].ready || (cons_head[i].meta.bytes == '0)))
    else $error("ut_lbuf: consumer %0d: a newly shown head slot has a beat in the array", i);

    a_read_in_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
      cons_rd_valid[i] |-> (rd_bank[i] == cons_phase[i]))
    else
      $error(
          "ut_lbuf: consumer %0d reads bank %0d in the phase of bank %0d",
          i,
          rd_bank[i],
          cons_phase[i]
      );

    a_read_live :
    assert property (@(posedge clk) disable iff (!rst_n)
      cons_rd_valid[i] |-> !pkt_dead[cons_head[i].meta.chan])
    else
      $error(
          "ut_lbuf: consumer %0d reads channel %0d, which has dead packet entries",
          i,
          cons_head[i].meta.chan
      );
  end

  a_head_vectors_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((lbuf_sched_head & lbuf_sched_cp_head) == '0) &&
    ((lbuf_sched_lat_head & (lbuf_sched_head | lbuf_sched_cp_head)) == '0))
  else $error("ut_lbuf: two head vectors name the same channel");

  // The scheduler status caps every grant by the room of the order it pushes into, so an
  // order never holds more entries than its FIFO, however many dead entries it holds.
  for (genvar o = 0; o < ORDERS; o++) begin : g_order
    a_order_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n) order_wr_valid[o] |-> order_wr_ready[o])
    else $error("ut_lbuf: packet order %0d overflows", o);
  end

  a_cp_head_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
    (alloc_valid && (alloc_pool == POOL_CP) && (int'(free_cp) <= HEAD_RESERVE)) |->
      lbuf_sched_cp_head[alloc_chan])
  else $error("ut_lbuf: a copy head-reserve slot taken without the copy head mark");

endmodule

bind ut_lbuf ut_lbuf_chk u_lbuf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .cons_rd_req        (cons_rd_req),
    .cons_rd_valid      (cons_rd_valid),
    .cons_chan          (cons_chan),
    .rd_bank            (rd_bank),
    .cons_phase         (cons_phase),
    .cons_head          (cons_head),
    .pkt_dead           (pkt_dead),
    .lbuf_sched_head    (lbuf_sched_head),
    .lbuf_sched_lat_head(lbuf_sched_lat_head),
    .lbuf_sched_cp_head (lbuf_sched_cp_head),
    .order_wr_valid     (u_pkt.fifo_wr_valid),
    .order_wr_ready     (u_pkt.fifo_wr_ready),
    .alloc_valid        (rd_lbuf_alloc_valid),
    .alloc_chan         (rd_lbuf_alloc.chan),
    .alloc_pool         (u_slots.u_pool.alloc_pool),
    .free_cp            (u_slots.u_pool.free_cp_q),
    .cons_rdata_valid   (cons_rdata_valid),
    .lbuf_cp_rd_en      (lbuf_cp_rd_en)
);
