// ut_wr_buf_chk: assertions of the write buffer (ut_wr_buf), bound below.
// A shadow state per slot (free, open, listed, popped) kept here from the strobes: writes
// and completion only of an open slot (or one allocated in that cycle), pops only of
// listed slots, in completion order per channel (shadow queues), frees only of popped
// slots, W reads only of popped slots. Allocation only with a free slot and the channel's
// credit; slots held per channel never above its wr_credits; the held counts and the free
// list add up to the share; slot contents within one burst.
module ut_wr_buf_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
#(
    parameter int LSLOTS     = 8,
    parameter int FREE_CNT_W = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input chan_cfg_t   [    NUM_CH-1:0]                 regs_all_cfg,
    input logic                                         buf_wal_free,
    input logic        [   WSLOT_W-1:0]                 buf_wal_slot,
    input logic        [    NUM_CH-1:0]                 buf_wal_credit,
    input logic                                         wal_buf_alloc,
    input logic        [      CH_W-1:0]                 wal_buf_alloc_chan,
    input logic                                         wal_buf_wr_valid,
    input logic        [   WSLOT_W-1:0]                 wr_slot,
    input logic                                         wal_buf_done_valid,
    input wslot_done_t                                  wal_buf_done,
    input logic                                         iss_buf_pop,
    input logic        [      CH_W-1:0]                 iss_buf_pop_chan,
    input logic        [   WSLOT_W-1:0]                 buf_iss_head_slot,
    input logic                                         iss_buf_free_valid,
    input logic        [   WSLOT_W-1:0]                 iss_buf_free_slot,
    input logic                                         iss_buf_wfree_valid,
    input logic        [   WSLOT_W-1:0]                 iss_buf_wfree_slot,
    input logic                                         iss_buf_rd_en,
    input logic        [   WSLOT_W-1:0]                 iss_buf_rd_slot,
    input logic        [    NUM_CH-1:0]                 buf_iss_ready,
    input logic        [    NUM_CH-1:0][WBUF_CNT_W-1:0] held_q,
    input logic        [FREE_CNT_W-1:0]                 free_cnt
);

  typedef enum logic [1:0] {
    S_FREE   = 2'd0,
    S_OPEN   = 2'd1,
    S_LISTED = 2'd2,
    S_POPPED = 2'd3
  } slot_st_e;

  slot_st_e st_q   [LSLOTS];
  int       order_q[NUM_CH] [$];  // listed slots per channel, completion order

  function automatic bit in_share(logic [WSLOT_W-1:0] s);
    return int'(s) < LSLOTS;
  endfunction

  // ---------------------------------------------------------------- shadow state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LSLOTS; s++) st_q[s] <= S_FREE;
      for (int c = 0; c < NUM_CH; c++) order_q[c].delete();
    end else begin
      if (wal_buf_alloc && in_share(buf_wal_slot)) st_q[int'(buf_wal_slot)] <= S_OPEN;
      if (wal_buf_done_valid && in_share(wal_buf_done.slot)) begin
        st_q[int'(wal_buf_done.slot)] <= S_LISTED;
        order_q[int'(wal_buf_done.meta.chan)].push_back(int'(wal_buf_done.slot));
      end
      if (iss_buf_pop && in_share(buf_iss_head_slot)) begin
        st_q[int'(buf_iss_head_slot)] <= S_POPPED;
        if (order_q[int'(iss_buf_pop_chan)].size() != 0) begin
          a_pop_order :
          assert (order_q[int'(iss_buf_pop_chan)][0] == int'(buf_iss_head_slot))
          else $error("ut_wr_buf: pop out of completion order");
          void'(order_q[int'(iss_buf_pop_chan)].pop_front());
        end
      end
      if (iss_buf_free_valid && in_share(iss_buf_free_slot)) begin
        st_q[int'(iss_buf_free_slot)] <= S_FREE;
      end
      if (iss_buf_wfree_valid && in_share(iss_buf_wfree_slot)) begin
        st_q[int'(iss_buf_wfree_slot)] <= S_FREE;
      end
    end
  end

  function automatic bit is_open_now(logic [WSLOT_W-1:0] s);
    return in_share(s) && ((st_q[int'(s)] == S_OPEN) || (wal_buf_alloc && (buf_wal_slot == s)));
  endfunction

  // ---------------------------------------------------------------- writer side
  a_alloc_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
    wal_buf_alloc |-> (buf_wal_free && buf_wal_credit[wal_buf_alloc_chan] &&
                       in_share(
      buf_wal_slot
  ) && (st_q[int'(buf_wal_slot)] == S_FREE)))
  else $error("ut_wr_buf: allocation without a free slot or credit");

  a_wr_open :
  assert property (@(posedge clk) disable iff (!rst_n) wal_buf_wr_valid |-> is_open_now(wr_slot))
  else $error("ut_wr_buf: beat written to a slot that is not open");

  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) wal_buf_done_valid |-> is_open_now(
      wal_buf_done.slot
  ))
  else $error("ut_wr_buf: completion of a slot that is not open");

  a_done_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wal_buf_done_valid && !wal_buf_done.meta.drop) |->
      ((int'(wal_buf_done.meta.bytes) +
        (wal_buf_done.meta.fixed ? 0 : int'(wal_buf_done.meta.addr[LANE_W-1:0]))
        <= BURST_BYTES) && (int'(wal_buf_done.meta.chan) < NUM_CH)))
  else $error("ut_wr_buf: slot bytes beyond one burst");

  // ---------------------------------------------------------------- issue side
  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_pop |-> (buf_iss_ready[iss_buf_pop_chan] && in_share(
      buf_iss_head_slot
  ) && (st_q[int'(buf_iss_head_slot)] == S_LISTED)))
  else $error("ut_wr_buf: pop of an empty list or of a slot that is not complete");

  a_free_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_free_valid |-> (iss_buf_pop && (iss_buf_free_slot == buf_iss_head_slot)))
  else $error("ut_wr_buf: null or drop free of a slot not popped in that cycle");

  a_wfree_popped :
  assert property (@(posedge clk) disable iff (!rst_n) iss_buf_wfree_valid |-> (in_share(
      iss_buf_wfree_slot
  ) && (st_q[int'(iss_buf_wfree_slot)] == S_POPPED)))
  else $error("ut_wr_buf: W free of a slot that was not popped");

  a_read_popped :
  assert property (@(posedge clk) disable iff (!rst_n) iss_buf_rd_en |-> (in_share(
      iss_buf_rd_slot
  ) && (st_q[int'(iss_buf_rd_slot)] == S_POPPED)))
  else $error("ut_wr_buf: W read of a slot that was not popped");

  // ---------------------------------------------------------------- counts
  int held_sum;

  always_comb begin
    held_sum = 0;
    for (int c = 0; c < NUM_CH; c++) held_sum += int'(held_q[c]);
  end

  a_slots_add_up :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + int'(free_cnt) == LSLOTS)
  else $error("ut_wr_buf: held slots and free list do not add up to the share");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(held_q[c]) <= int'(regs_all_cfg[c].wr_credits))
    else $error("ut_wr_buf: channel %0d holds more slots than its credits", c);
  end

endmodule

bind ut_wr_buf ut_wr_buf_chk #(
    .LSLOTS    (LSLOTS),
    .FREE_CNT_W(FREE_CNT_W)
) u_wr_buf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_all_cfg       (regs_all_cfg),
    .buf_wal_free       (buf_wal_free),
    .buf_wal_slot       (buf_wal_slot),
    .buf_wal_credit     (buf_wal_credit),
    .wal_buf_alloc      (wal_buf_alloc),
    .wal_buf_alloc_chan (wal_buf_alloc_chan),
    .wal_buf_wr_valid   (wal_buf_wr_valid),
    .wr_slot            (wal_buf_wr.slot),
    .wal_buf_done_valid (wal_buf_done_valid),
    .wal_buf_done       (wal_buf_done),
    .iss_buf_pop        (iss_buf_pop),
    .iss_buf_pop_chan   (iss_buf_pop_chan),
    .buf_iss_head_slot  (buf_iss_head_slot),
    .iss_buf_free_valid (iss_buf_free_valid),
    .iss_buf_free_slot  (iss_buf_free_slot),
    .iss_buf_wfree_valid(iss_buf_wfree_valid),
    .iss_buf_wfree_slot (iss_buf_wfree_slot),
    .iss_buf_rd_en      (iss_buf_rd_en),
    .iss_buf_rd_slot    (iss_buf_rd_slot),
    .buf_iss_ready      (buf_iss_ready),
    .held_q             (held_q),
    .free_cnt           (free_cnt)
);
