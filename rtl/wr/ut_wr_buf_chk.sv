// ut_wr_buf_chk: assertions of the write buffer (ut_wr_buf), bound below.
// A shadow state per slot (free, open, listed, popped) kept here from the strobes of both
// writers: each writer allocates, writes and completes only slots of its own part (the
// ingress share, the copy share's bulk part, its latency part);
// writes and completion only of an open slot (or one allocated in that cycle), pops only
// of listed slots, in completion order per channel (shadow queues), frees only of popped
// slots, W reads only of popped slots. Allocation only with a free slot and the channel's
// credit; the writers of a cycle allocate and complete for different channels; slots
// held per channel never above its wr_credits; the held counts and the free lists add
// up to the buffer; slot contents within one burst. Latency reserve: a bulk channel takes
// a slot only while the bulk slots of the part stay below the part less its reserve, so
// the reserve is never held by a bulk burst (shadow count per part, from the class at
// allocation), and the design's bulk count equals the shadow; no bulk channel ever holds
// a slot of the latency copy part.
module ut_wr_buf_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
#(
    parameter int NW         = 3,
    parameter int FREE_CNT_W = 4
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input chan_cfg_t   [ NUM_CH-1:0]                 regs_all_cfg,
    input logic        [     NW-1:0]                 w_free,
    input logic        [     NW-1:0][   WSLOT_W-1:0] w_slot,
    input logic        [     NW-1:0][    NUM_CH-1:0] wcredit_q,
    input logic        [     NW-1:0][FREE_CNT_W-1:0] bulk_held_q,
    input logic        [     NW-1:0]                 w_alloc,
    input logic        [     NW-1:0][      CH_W-1:0] w_alloc_chan,
    input logic        [     NW-1:0]                 w_wr_valid,
    input wbuf_wr_t    [     NW-1:0]                 w_wr,
    input logic        [     NW-1:0]                 w_done_valid,
    input wslot_done_t [     NW-1:0]                 w_done,
    input logic                                      iss_buf_pop,
    input logic        [   CH_W-1:0]                 iss_buf_pop_chan,
    input logic        [WSLOT_W-1:0]                 buf_iss_head_slot,
    input logic                                      iss_buf_free_valid,
    input logic        [WSLOT_W-1:0]                 iss_buf_free_slot,
    input logic                                      iss_buf_wfree_valid,
    input logic        [WSLOT_W-1:0]                 iss_buf_wfree_slot,
    input logic                                      iss_buf_rd_en,
    input logic        [WSLOT_W-1:0]                 iss_buf_rd_slot,
    input logic        [ NUM_CH-1:0]                 buf_iss_ready,
    input logic        [ NUM_CH-1:0][WBUF_CNT_W-1:0] held_q,
    input logic        [ NUM_CH-1:0][   WSLOT_W-1:0] tail_q,
    input logic        [ NUM_CH-1:0]                 keep,
    input logic        [     NW-1:0][FREE_CNT_W-1:0] free_cnt
);

  typedef enum logic [1:0] {
    S_FREE   = 2'd0,
    S_OPEN   = 2'd1,
    S_LISTED = 2'd2,
    S_POPPED = 2'd3
  } slot_st_e;

  slot_st_e st_q[WBUF_SLOTS];
  bit bulk_q[WBUF_SLOTS];  // the slot was taken by a bulk channel
  int order_q[NUM_CH][$];  // listed slots per channel, completion order

  localparam int PART_N[3] = '{WBUF_IN_SLOTS, WBUF_CPB_SLOTS, WBUF_CL_SLOTS};
  localparam int PART_BASE[3] = '{WBUF_IN_BASE, WBUF_CP_BASE, WBUF_CL_BASE};

  // verilator lint_off UNUSEDSIGNAL
  function automatic bit in_share(logic [WSLOT_W-1:0] s, int w);
    return (int'(s) >= PART_BASE[w]) && (int'(s) < PART_BASE[w] + PART_N[w]);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic int part_of(int s);
    return (s < WBUF_CP_BASE) ? 0 : ((s < WBUF_CL_BASE) ? 1 : 2);
  endfunction

  // ---------------------------------------------------------------- shadow state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < WBUF_SLOTS; s++) st_q[s] <= S_FREE;
      for (int c = 0; c < NUM_CH; c++) order_q[c].delete();
    end else begin
      for (int w = 0; w < NW; w++) begin
        if (w_alloc[w] && in_share(w_slot[w], w)) begin
          st_q[int'(w_slot[w])]   <= S_OPEN;
          bulk_q[int'(w_slot[w])] <= !regs_all_cfg[w_alloc_chan[w]].lat_class;
        end
        if (w_done_valid[w] && in_share(w_done[w].slot, w)) begin
          st_q[int'(w_done[w].slot)] <= S_LISTED;
          order_q[int'(w_done[w].meta.chan)].push_back(int'(w_done[w].slot));
        end
      end
      if (iss_buf_pop) begin
        st_q[int'(buf_iss_head_slot)] <= S_POPPED;
        if (order_q[int'(iss_buf_pop_chan)].size() != 0) begin
          a_pop_order :
          assert (order_q[int'(iss_buf_pop_chan)][0] == int'(buf_iss_head_slot))
          else $error("ut_wr_buf: pop out of completion order");
          void'(order_q[int'(iss_buf_pop_chan)].pop_front());
        end
      end
      if (iss_buf_free_valid) st_q[int'(iss_buf_free_slot)] <= S_FREE;
      if (iss_buf_wfree_valid) st_q[int'(iss_buf_wfree_slot)] <= S_FREE;
    end
  end

  // ---------------------------------------------------------------- writer side
  for (genvar w = 0; w < NW; w++) begin : g_writer
    function automatic bit is_open_now(logic [WSLOT_W-1:0] s);
      return in_share(s, w) && ((st_q[int'(s)] == S_OPEN) || (w_alloc[w] && (w_slot[w] == s)));
    endfunction

    a_alloc_ok :
    assert property (@(posedge clk) disable iff (!rst_n)
      w_alloc[w] |-> (w_free[w] && wcredit_q[w][w_alloc_chan[w]] && in_share(
        w_slot[w], w
    ) && (st_q[int'(w_slot[w])] == S_FREE)))
    else
      $error("ut_wr_buf: allocation of writer %0d without a free slot of its share or credit", w);

    a_wr_open :
    assert property (@(posedge clk) disable iff (!rst_n) w_wr_valid[w] |-> is_open_now(
        w_wr[w].slot
    ))
    else $error("ut_wr_buf: writer %0d wrote a slot that is not its open slot", w);

    a_done_open :
    assert property (@(posedge clk) disable iff (!rst_n) w_done_valid[w] |-> is_open_now(
        w_done[w].slot
    ))
    else $error("ut_wr_buf: writer %0d completed a slot that is not its open slot", w);

    // A channel's list holds slots of its writer only, so the successor written at an
    // append stays in the writer's share.
    a_tail_share :
    assert property (@(posedge clk) disable iff (!rst_n)
      w_done_valid[w] && keep[w_done[w].meta.chan] |-> in_share(
        tail_q[w_done[w].meta.chan], w
    ))
    else $error("ut_wr_buf: writer %0d appended behind a slot of the other share", w);

    a_done_bytes :
    assert property (@(posedge clk) disable iff (!rst_n)
      (w_done_valid[w] && !w_done[w].meta.drop) |->
        ((int'(w_done[w].meta.bytes) +
          (w_done[w].meta.fixed ? 0 : int'(w_done[w].meta.addr[LANE_W-1:0]))
          <= BURST_BYTES) && (int'(w_done[w].meta.chan) < NUM_CH)))
    else $error("ut_wr_buf: slot bytes beyond one burst");
  end

  // ---------------------------------------------------------------- latency reserve
  localparam int LAT_RES[NW] = '{WBUF_IN_LAT_SLOTS, 0, 0};

  int bulk_cnt[NW];  // slots of each part held (not free) by bulk channels, shadow

  always_comb begin
    for (int w = 0; w < NW; w++) bulk_cnt[w] = 0;
    for (int s = 0; s < WBUF_SLOTS; s++) begin
      if (st_q[s] != S_FREE && bulk_q[s]) bulk_cnt[part_of(s)]++;
    end
  end

  a_cl_part_latency :
  assert property (@(posedge clk) disable iff (!rst_n) bulk_cnt[2] == 0)
  else $error("ut_wr_buf: a bulk channel holds a slot of the latency copy part");

  for (genvar w = 0; w < NW; w++) begin : g_reserve
    a_bulk_alloc_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      (w_alloc[w] && !regs_all_cfg[w_alloc_chan[w]].lat_class) |->
        (bulk_cnt[w] < PART_N[w] - LAT_RES[w]))
    else $error("ut_wr_buf: a bulk channel took a slot of the latency reserve of share %0d", w);

    a_bulk_bound :
    assert property (@(posedge clk) disable iff (!rst_n) bulk_cnt[w] <= PART_N[w] - LAT_RES[w])
    else $error("ut_wr_buf: bulk channels hold the latency reserve of share %0d", w);

    a_bulk_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(bulk_held_q[w]) == bulk_cnt[w])
    else $error("ut_wr_buf: bulk slot count of share %0d differs from the shadow", w);
  end

  // The writers serve different channels (a channel has one direction and class).
  for (genvar i = 0; i < NW; i++) begin : g_pair_i
    for (genvar j = i + 1; j < NW; j++) begin : g_pair_j
      a_alloc_two_chan :
      assert property (@(posedge clk) disable iff (!rst_n)
        w_alloc[i] && w_alloc[j] |-> (w_alloc_chan[i] != w_alloc_chan[j]))
      else $error("ut_wr_buf: writers %0d and %0d allocated for one channel in one cycle", i, j);

      a_done_two_chan :
      assert property (@(posedge clk) disable iff (!rst_n)
        w_done_valid[i] && w_done_valid[j] |-> (w_done[i].meta.chan != w_done[j].meta.chan))
      else
        $error("ut_wr_buf: writers %0d and %0d completed slots of one channel in one cycle", i, j);
    end
  end

  // ---------------------------------------------------------------- issue side
  a_pop_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_pop |-> (buf_iss_ready[iss_buf_pop_chan] &&
                     (st_q[int'(buf_iss_head_slot)] == S_LISTED)))
  else $error("ut_wr_buf: pop of an empty list or of a slot that is not complete");

  a_free_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_free_valid |-> (iss_buf_pop && (iss_buf_free_slot == buf_iss_head_slot)))
  else $error("ut_wr_buf: null or drop free of a slot not popped in that cycle");

  a_wfree_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_wfree_valid |-> (st_q[int'(iss_buf_wfree_slot)] == S_POPPED))
  else $error("ut_wr_buf: W free of a slot that was not popped");

  a_read_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_buf_rd_en |-> (st_q[int'(iss_buf_rd_slot)] == S_POPPED))
  else $error("ut_wr_buf: W read of a slot that was not popped");

  // ---------------------------------------------------------------- counts
  int held_sum;
  int free_sum;

  always_comb begin
    held_sum = 0;
    for (int c = 0; c < NUM_CH; c++) held_sum += int'(held_q[c]);
    free_sum = 0;
    for (int w = 0; w < NW; w++) free_sum += int'(free_cnt[w]);
  end

  a_slots_add_up :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + free_sum == WBUF_SLOTS)
  else $error("ut_wr_buf: held slots and free lists do not add up to the buffer");

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    a_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
      int'(held_q[c]) <= int'(regs_all_cfg[c].wr_credits))
    else $error("ut_wr_buf: channel %0d holds more slots than its credits", c);
  end


  // ---------------------------------------------------------------- credit counters
  // The properties of the formal proof (dv/formal/ut_wr_buf), on the slot shadow above and
  // the channel of each slot taken at its allocation: per channel, the slots held equal the
  // shadow's held slots (allocated and not freed, so never below zero); each writer's credit
  // flag is "held below the credit and, for a bulk channel, the share's bulk slots below
  // the share less its latency reserve", of the previous cycle (a flop); the list is not
  // empty exactly when the channel has listed slots; per share, the free count is the
  // shadow's free slots; with no slot held the free lists are full and no list is ready.
  logic [WBUF_SLOTS-1:0][    CH_W-1:0] cr_chan_q;
  logic [    NUM_CH-1:0][CREDIT_W-1:0] cr_cred_q;
  logic [    NUM_CH-1:0]               cr_lat_q;
  logic                                cr_started_q;
  int                                  cr_held      [NUM_CH];
  int                                  cr_listed    [NUM_CH];
  int                                  cr_free      [    NW];

  always_ff @(posedge clk) begin
    for (int w = 0; w < NW; w++) begin
      if (w_alloc[w]) cr_chan_q[w_slot[w]] <= w_alloc_chan[w];
    end
    for (int c = 0; c < NUM_CH; c++) begin
      cr_cred_q[c] <= regs_all_cfg[c].wr_credits;
      cr_lat_q[c]  <= regs_all_cfg[c].lat_class;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_started_q <= 1'b0;
    end else begin
      cr_started_q <= 1'b1;
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      cr_held[c]   = 0;
      cr_listed[c] = 0;
    end
    for (int w = 0; w < NW; w++) cr_free[w] = 0;
    for (int s = 0; s < WBUF_SLOTS; s++) begin
      if (st_q[s] == S_FREE) begin
        cr_free[part_of(s)]++;
      end else begin
        cr_held[int'(cr_chan_q[s])]++;
        if (st_q[s] == S_LISTED) cr_listed[int'(cr_chan_q[s])]++;
      end
    end
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_credit_chan
    a_held_shadow :
    assert property (@(posedge clk) disable iff (!rst_n) int'(held_q[c]) == cr_held[c])
    else
      $error(
          "ut_wr_buf: channel %0d holds %0d slots, %0d allocated and not freed",
          c,
          int'(held_q[c]),
          cr_held[c]
      );

    for (genvar w = 0; w < NW; w++) begin : g_flag
      logic flag_exp;  // held below the credit and, for a bulk channel, bulk room

      assign flag_exp = (int'(held_q[c]) < int'(cr_cred_q[c]))
          && (cr_lat_q[c] || (bulk_cnt[w] < PART_N[w] - LAT_RES[w]));

      a_credit_flag :
      assert property (@(posedge clk) disable iff (!rst_n)
        cr_started_q |-> (wcredit_q[w][c] == flag_exp))
      else $error("ut_wr_buf: credit flag of channel %0d, writer %0d, is wrong", c, w);
    end

    a_list_ready :
    assert property (@(posedge clk) disable iff (!rst_n) buf_iss_ready[c] == (cr_listed[c] != 0))
    else $error("ut_wr_buf: list of channel %0d ready without a listed slot, or not ready", c);
  end

  for (genvar w = 0; w < NW; w++) begin : g_free
    a_free_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
      (int'(free_cnt[w]) == cr_free[w]) && (w_free[w] == (cr_free[w] != 0)))
    else $error("ut_wr_buf: free count of part %0d differs from its free slots", w);
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((cr_free[0] == PART_N[0]) && (cr_free[1] == PART_N[1]) && (cr_free[2] == PART_N[2])) |->
      ((int'(free_cnt[0]) == PART_N[0]) && (int'(free_cnt[1]) == PART_N[1]) &&
       (int'(free_cnt[2]) == PART_N[2]) && (buf_iss_ready == '0)))
  else $error("ut_wr_buf: counters not at their idle values with no slot held");

endmodule

bind ut_wr_buf ut_wr_buf_chk #(
    .NW        (NW),
    .FREE_CNT_W(FREE_CNT_W)
) u_wr_buf_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .regs_all_cfg       (regs_all_cfg),
    .w_free             (w_free),
    .w_slot             (w_slot),
    .wcredit_q          (wcredit_q),
    .bulk_held_q        (bulk_held_q),
    .w_alloc            (w_alloc),
    .w_alloc_chan       (w_alloc_chan),
    .w_wr_valid         (w_wr_valid),
    .w_wr               (w_wr),
    .w_done_valid       (w_done_valid),
    .w_done             (w_done),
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
    .tail_q             (tail_q),
    .keep               (keep),
    .free_cnt           (free_cnt)
);
