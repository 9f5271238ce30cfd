// ut_wr_issue_chk: assertions of the AW and W issue (ut_wr_issue), bound below.
// AW and W: valid held until ready with a stable payload; WVALID never drops from the first
// to the last beat of a burst; the W beats of each burst match its AWLEN with WLAST only on
// the last (AW lengths and W bursts paired in order, W may lead AW); AW fields (ID a
// channel, data size, no lock, INCR or FIXED, at most BURST_BEATS beats, FIXED at the word
// address, no INCR burst across 4 KB). Grant: at most one channel, requested in the
// previous cycle, never a masked one; the popped slot is a complete head slot of the
// granted channel; a pop finds its B-tracking entry (and a data pop its burst below
// WR_BURSTS); latency reserve: while a channel was in the latency class in the request
// cycle, a bulk pop leaves WR_LAT_RESERVE entries free and a bulk data pop WR_LAT_RESERVE
// bursts below WR_BURSTS; a latency-class channel with a complete data head slot, not in
// the grant register, with room in the latency-class AW queue, lets no bulk data burst take
// the next grant. AW queues: no write into a full AW queue, W queue or W FIFO; each AW
// queue's level within its depth; the AW register loads a latency-class AW whenever one
// waits in the latency queue or is popped; a latency-class AW waits in its queue only
// behind an AW already presented (AWVALID).
// W order: the W bursts read from the buffer follow the AW presentation order (each
// popped slot's AW recorded here, each new AWVALID queued, compared at the burst's first W
// read). Reads in flight never above WOUT_CAP.
module ut_wr_issue_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
#(
    parameter int AWF_LVL_W      = 2,
    parameter int AWL_LVL_W      = 2,
    parameter int WOF_LVL_W      = 2,
    parameter int WR_LAT_RESERVE = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    // Only lat_class of the configuration is read.
    // verilator lint_off UNUSEDSIGNAL
    input chan_cfg_t [    NUM_CH-1:0] regs_all_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [  BT_CNT_W-1:0] bt_iss_free,
    input logic      [    BOUT_W-1:0] bt_iss_outst,
    input logic                       pop_kill,
    input logic                       wr_maw_valid,
    input logic                       maw_ready,
    input axi_ax_t                    wr_maw,
    input logic                       wr_mw_valid,
    input logic                       mw_ready,
    input axi_w_t                     wr_mw,
    input grant_t                     grant,
    input logic      [    NUM_CH-1:0] sched_req,
    input logic      [    NUM_CH-1:0] in_grant,
    input logic      [    NUM_CH-1:0] buf_iss_ready,
    input logic      [    NUM_CH-1:0] buf_iss_null,
    input logic      [    NUM_CH-1:0] rate_wr_ok,
    input logic      [    NUM_CH-1:0] kill_head,
    input logic      [      CH_W-1:0] head_chan,
    input logic                       pop_data,
    input logic                       awl_wr_valid,
    input logic                       awl_wr_ready,
    input logic                       awb_wr_valid,
    input logic                       awb_wr_ready,
    input logic                       awl_rd_valid,
    input logic                       pop_lat_data,
    input logic                       aw_load,
    input logic      [      CH_W-1:0] aw_load_chan,
    input axi_ax_t                    pop_aw,
    input logic      [   WSLOT_W-1:0] pop_slot,
    input logic                       rd_go,
    input logic                       rd_first,
    input logic      [   WSLOT_W-1:0] rd_slot,
    input logic                       wq_wr_ready,
    input logic                       wof_wr_valid,
    input logic                       wof_wr_ready,
    input logic                       aw_valid_q,
    input logic      [ AWF_LVL_W-1:0] awb_level,
    input logic      [ AWL_LVL_W-1:0] awl_level,
    input logic                       rd_valid_q,
    input logic                       w_valid_q,
    input logic      [ WOF_LVL_W-1:0] wof_level,
    input logic      [WOUT_CNT_W-1:0] wocc_q
);

  localparam int PAGE_BYTES = 4096;

  // ---------------------------------------------------------------- handshakes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && !maw_ready) |=> (wr_maw_valid && $stable(
      wr_maw
  )))
  else $error("ut_wr_issue: AWVALID dropped or AW changed before AWREADY");

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_mw_valid && !mw_ready) |=> (wr_mw_valid && $stable(
      wr_mw
  )))
  else $error("ut_wr_issue: WVALID dropped or W changed before WREADY");

  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_mw_valid && mw_ready && !wr_mw.last) |=> wr_mw_valid)
  else $error("ut_wr_issue: WVALID dropped inside a burst");

  // ---------------------------------------------------------------- AW fields
  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_maw_valid |-> ((int'(wr_maw.id) < NUM_CH) && (wr_maw.size == AXI_SIZE_DATA) &&
                      !wr_maw.lock && (wr_maw.burst inside {AXI_BURST_INCR, AXI_BURST_FIXED})
                      && (int'(wr_maw.len) <= BURST_BEATS - 1)))
  else $error("ut_wr_issue: AW id, size, lock, burst type or length out of range");

  a_aw_fixed_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && (wr_maw.burst == AXI_BURST_FIXED)) |-> (wr_maw.addr[LANE_W-1:0] == '0))
  else $error("ut_wr_issue: FIXED burst not at the word address");

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_maw_valid && (wr_maw.burst == AXI_BURST_INCR)) |->
      ((int'(wr_maw.addr[11:0]) / DATA_BYTES) * DATA_BYTES
       + (int'(wr_maw.len) + 1) * DATA_BYTES <= PAGE_BYTES))
  else $error("ut_wr_issue: INCR burst crosses a 4 KB boundary");

  // ---------------------------------------------------------------- grant and pop
  logic [NUM_CH-1:0] req_q;  // requests of the previous cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else begin
      req_q <= sched_req;
    end
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant.valid |-> req_q[grant.chan])
  else $error("ut_wr_issue: grant of a channel that did not request");

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      in_grant
  ) && ((sched_req & in_grant) == '0))
  else $error("ut_wr_issue: grant not one-hot or a granted channel requests again");

  a_pop_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant.valid |-> (buf_iss_ready[grant.chan] && (head_chan == grant.chan)))
  else $error("ut_wr_issue: pop of a channel without a complete slot");

  // ---------------------------------------------------------------- B-tracking resources
  // The counts include every pop up to the previous cycle, so a pop in this cycle must
  // find its own entry (and burst) beyond them; the reserve applies when a channel was in
  // the latency class in the request cycle (the class is a shadow of stopped channels).
  logic lat_any;
  logic lat_any_q;
  logic pop_entry;  // the pop takes a B-tracking entry (data or null)
  logic pop_bulk;  // ... of a channel outside the latency class

  always_comb begin
    lat_any = 1'b0;
    for (int c = 0; c < NUM_CH; c++) lat_any = lat_any || regs_all_cfg[c].lat_class;
    pop_entry = grant.valid && !pop_kill;
    pop_bulk  = pop_entry && !regs_all_cfg[grant.chan].lat_class;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_any_q <= 1'b0;
    end else begin
      lat_any_q <= lat_any;
    end
  end

  a_pop_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    pop_entry |-> ((bt_iss_free != '0) && (!pop_data || (int'(bt_iss_outst) < WR_BURSTS))))
  else $error("ut_wr_issue: pop without a free B-tracking entry or burst");

  a_lat_reserve_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_bulk && lat_any_q) |-> (int'(bt_iss_free) > WR_LAT_RESERVE))
  else $error("ut_wr_issue: bulk pop took a B-tracking entry of the latency reserve");

  a_lat_reserve_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_bulk && pop_data && lat_any_q) |->
      (int'(bt_iss_outst) + 1 + WR_LAT_RESERVE <= WR_BURSTS))
  else $error("ut_wr_issue: bulk burst took a burst of the latency reserve");

  // A latency-class channel whose head is a complete data slot (not in the grant register,
  // not freed without AW, not held by its rate regulator), with room in the latency-class AW
  // queue (its level plus the grant in flight, of any class or kind, below AWL_DEPTH),
  // requests whenever a bulk data burst could (a bulk pop needs the reserve beyond a
  // latency-class pop's entries and bursts), so the next grant is never a bulk data burst:
  // the latency class wins the next AW burst boundary. Without that room a bulk data burst
  // may take the grant; the AW register loads the latency queue and a latency-class pop
  // before any bulk AW (a_lat_aw_first), so it is presented ahead of no latency-class AW
  // already popped.
  logic [NUM_CH-1:0] lat_data_head;
  logic              lat_data_wait_q;
  logic              awl_room;  // the latency-class AW queue has room after the grant in flight

  always_comb begin
    awl_room = (int'(awl_level) + int'(grant.valid) < AWL_DEPTH);
    for (int c = 0; c < NUM_CH; c++) begin
      lat_data_head[c] = regs_all_cfg[c].lat_class && buf_iss_ready[c] && !buf_iss_null[c]
          && !kill_head[c] && !in_grant[c] && rate_wr_ok[c] && awl_room;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lat_data_wait_q <= 1'b0;
    end else begin
      lat_data_wait_q <= (lat_data_head != '0);
    end
  end

  a_lat_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    lat_data_wait_q |-> !(pop_data && !regs_all_cfg[grant.chan].lat_class))
  else $error("ut_wr_issue: bulk burst granted while a latency-class data slot waited");

  // ---------------------------------------------------------------- AW queues
  a_awl_room :
  assert property (@(posedge clk) disable iff (!rst_n) awl_wr_valid |-> awl_wr_ready)
  else $error("ut_wr_issue: latency-class AW queue written when full");

  a_awb_room :
  assert property (@(posedge clk) disable iff (!rst_n) awb_wr_valid |-> awb_wr_ready)
  else $error("ut_wr_issue: bulk AW queue written when full");

  a_aw_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(awl_level) <= AWL_DEPTH) && (int'(awb_level) <= AWF_DEPTH))
  else $error("ut_wr_issue: an AW queue above its depth");

  // Each queue holds only its class: a pop enters the queue of its channel's class.
  a_aw_queue_class :
  assert property (@(posedge clk) disable iff (!rst_n)
    (awl_wr_valid || awb_wr_valid) |->
      (pop_data && (awl_wr_valid == regs_all_cfg[grant.chan].lat_class)
       && !(awl_wr_valid && awb_wr_valid)))
  else $error("ut_wr_issue: AW queued in the queue of the other class");

  // Overtaking: a latency-class AW waiting (queued, or popped now) is the next one
  // presented, ahead of every bulk AW not yet presented.
  a_lat_aw_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (aw_load && (awl_rd_valid || pop_lat_data)) |->
      regs_all_cfg[aw_load_chan].lat_class)
  else $error("ut_wr_issue: bulk AW presented while a latency-class AW waited");

  // A latency-class AW waits in its queue only behind an AW already presented.
  a_lat_aw_wait :
  assert property (@(posedge clk) disable iff (!rst_n) awl_rd_valid |-> aw_valid_q)
  else $error("ut_wr_issue: latency-class AW queued while the AW register was free");

  a_aw_load_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pop_data && !awl_wr_valid && !awb_wr_valid) |-> aw_load)
  else $error("ut_wr_issue: popped data burst neither presented nor queued");

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load |-> wq_wr_ready)
  else $error("ut_wr_issue: W queue written when full");

  a_wof_room :
  assert property (@(posedge clk) disable iff (!rst_n) wof_wr_valid |-> wof_wr_ready)
  else $error("ut_wr_issue: W FIFO written when full");

  // ---------------------------------------------------------------- W order
  // The AW of every popped data slot is recorded by slot; each AW presented on the port
  // (AWVALID for a new AW) is queued here; the first W read of a burst must be of the slot
  // whose AW is the oldest presented one not yet read. So W follows the AW presentation
  // order (which is also the AW handshake order).
  axi_ax_t slot_aw[WBUF_SLOTS];
  axi_ax_t pres_q[$];
  logic aw_hold_q;  // the AW on the port in the previous cycle was not taken
  logic aw_new;  // a new AW is presented in this cycle
  logic w_start;  // the first W read of a burst
  logic pres_any;  // a presented AW is waiting for its W (this cycle's one included)
  axi_ax_t pres_head;  // the oldest of them
  int pres_cnt_q;  // presented AWs waiting for their W (the queue's size, as a variable)
  axi_ax_t pres_head_q;  // the queue's head

  assign aw_new  = wr_maw_valid && !aw_hold_q;
  assign w_start = rd_go && rd_first;

  // A W read may start in the cycle its AW is first presented: that AW counts as waiting.
  always_comb begin
    pres_any  = (pres_cnt_q > 0) || aw_new;
    pres_head = (pres_cnt_q > 0) ? pres_head_q : wr_maw;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_hold_q <= 1'b0;
      pres_q.delete();
      pres_cnt_q  <= 0;
      pres_head_q <= '0;
    end else begin
      aw_hold_q <= wr_maw_valid && !maw_ready;
      if (pop_data) slot_aw[int'(pop_slot)] <= pop_aw;
      if (aw_new) pres_q.push_back(wr_maw);
      if (w_start && pres_any) void'(pres_q.pop_front());
      pres_cnt_q  <= pres_q.size();
      pres_head_q <= (pres_q.size() > 0) ? pres_q[0] : '0;
    end
  end

  a_w_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_start |-> (pres_any && (slot_aw[int'(rd_slot)] == pres_head)))
  else $error("ut_wr_issue: W burst out of AW presentation order");

  a_wocc :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(wocc_q) == int'(rd_valid_q) + int'(w_valid_q) + int'(wof_level)) &&
    (int'(wocc_q) <= WOUT_CAP))
  else $error("ut_wr_issue: W reads in flight miscounted or above WOUT_CAP");

  // ---------------------------------------------------------------- W beats per AW
  ut_axi_wlen_chk #(
      .NAME("ut_wr_issue")
  ) u_wlen_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .aw_fire(wr_maw_valid && maw_ready),
      .aw_len (wr_maw.len),
      .w_fire (wr_mw_valid && mw_ready),
      .w_last (wr_mw.last)
  );

  a_w_len :
  assert property (@(posedge clk) disable iff (!rst_n) int'(u_wlen_chk.w_count) < BURST_BEATS)
  else $error("ut_wr_issue: W burst longer than BURST_BEATS");

endmodule

bind ut_wr_issue ut_wr_issue_chk #(
    .AWF_LVL_W     (AWF_LVL_W),
    .AWL_LVL_W     (AWL_LVL_W),
    .WOF_LVL_W     (WOF_LVL_W),
    .WR_LAT_RESERVE(WR_LAT_RESERVE)
) u_wr_issue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_all_cfg (regs_all_cfg),
    .bt_iss_free  (bt_iss_free),
    .bt_iss_outst (bt_iss_outst),
    .pop_kill     (pop_kill),
    .wr_maw_valid (wr_maw_valid),
    .maw_ready    (maw_ready),
    .wr_maw       (wr_maw),
    .wr_mw_valid  (wr_mw_valid),
    .mw_ready     (mw_ready),
    .wr_mw        (wr_mw),
    .grant        (grant),
    .sched_req    (sched_req),
    .in_grant     (in_grant),
    .buf_iss_ready(buf_iss_ready),
    .buf_iss_null (buf_iss_null),
    .rate_wr_ok   (rate_wr_ok),
    .kill_head    (kill_head),
    .head_chan    (buf_iss_head_meta.chan),
    .pop_data     (pop_data),
    .awl_wr_valid (awl_wr_valid),
    .awl_wr_ready (awl_wr_ready),
    .awb_wr_valid (awb_wr_valid),
    .awb_wr_ready (awb_wr_ready),
    .awl_rd_valid (awl_rd_valid),
    .pop_lat_data (pop_lat_data),
    .aw_load      (aw_load),
    .aw_load_chan (CH_W'(aw_load_entry.aw.id)),
    .pop_aw       (pop_aw),
    .pop_slot     (buf_iss_head_slot),
    .rd_go        (rd_go),
    .rd_first     (rd_first),
    .rd_slot      (wq_head.slot),
    .wq_wr_ready  (wq_wr_ready),
    .wof_wr_valid (wof_wr_valid),
    .wof_wr_ready (wof_wr_ready),
    .aw_valid_q   (aw_valid_q),
    .awb_level    (awb_level),
    .awl_level    (awl_level),
    .rd_valid_q   (rd_valid_q),
    .w_valid_q    (w_valid_q),
    .wof_level    (wof_level),
    .wocc_q       (wocc_q)
);
