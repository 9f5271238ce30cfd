// ut_lbuf_banks_chk: assertions of the landing-buffer bank array (ut_lbuf_banks), bound
// below. The write queues never overflow: a queued write always finds a free pool entry
// and room in its bank's queue, and the pending writes of all banks never exceed
// WQ_BOUND (the bound proved in the unit document). At most one write arrives per cycle;
// each bank does at most one access per cycle; read data returns LBUF_RD_LAT cycles
// after the read.
module ut_lbuf_banks_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rd_valid,
    input logic                  rdata_valid,
    input logic [LBUF_BANKS-1:0] rd_k,
    input logic [LBUF_BANKS-1:0] arr_k,
    input logic [LBUF_BANKS-1:0] serve_k,
    input logic [LBUF_BANKS-1:0] direct_k,
    input logic [LBUF_BANKS-1:0] enq_k,
    input logic [LBUF_BANKS-1:0] wq_ready,
    input logic                  pool_enq,
    input logic [    POOL_N-1:0] pool_busy_q,
    input logic [    POOL_W-1:0] pool_free_idx,
    input logic [POOL_CNT_W-1:0] pool_used
);

  a_one_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arr_k))
  else $error("ut_lbuf: more than one R write in a cycle");

  a_pool_room :
  assert property (@(posedge clk) disable iff (!rst_n) pool_enq |-> !pool_busy_q[pool_free_idx])
  else $error("ut_lbuf: write queue overflow (no free pool entry)");

  a_pool_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(pool_used) <= WQ_BOUND)
  else $error("ut_lbuf: pending R writes above the proved bound");

  for (genvar k = 0; k < LBUF_BANKS; k++) begin : g_bank
    a_queue_room :
    assert property (@(posedge clk) disable iff (!rst_n) enq_k[k] |-> wq_ready[k])
    else $error("ut_lbuf: write queue of bank %0d overflows", k);

    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {rd_k[k], serve_k[k], direct_k[k]}
    ))
    else $error("ut_lbuf: more than one access to bank %0d", k);
  end

  a_rd_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> ##LBUF_RD_LAT rdata_valid)
  else $error("ut_lbuf: read data not returned after LBUF_RD_LAT cycles");

  a_rd_data_cause :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> $past(rd_valid, LBUF_RD_LAT))
  else $error("ut_lbuf: read data without a read");

endmodule

bind ut_lbuf_banks ut_lbuf_banks_chk u_lbuf_banks_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (rd_valid),
    .rdata_valid  (rdata_valid),
    .rd_k         (rd_k),
    .arr_k        (arr_k),
    .serve_k      (serve_k),
    .direct_k     (direct_k),
    .enq_k        (enq_k),
    .wq_ready     (wq_ready),
    .pool_enq     (pool_enq),
    .pool_busy_q  (pool_busy_q),
    .pool_free_idx(pool_free_idx),
    .pool_used    (pool_used)
);
