// ut_pack_chk: assertions on the ports and the internal handoffs of ut_pack.
// Landing buffer: reads only of the current channel's ready head slot, in beat order and
// within the slot; a slot popped only after all its beats were read (a null slot unread);
// packet-order pops only of a valid head (or the hidden head of a draining current packet),
// never both orders at once; read data returns
// LBUF_RD_LAT cycles after its read. Merge: every beat sent by the issue stage leaves the
// merge stage MERGE_LAT cycles later with the same sideband (rotator sideband consistent);
// output-queue writes only into free entries; reserved entries never exceed the queue.
// Packed beats: count 1..DATA_BYTES and full unless last, no descriptor code beyond
// desc_ends, valid and payload held until ready unless the channel drains, one packet at a
// time (chan constant inside a packet), busy while a beat of the channel is offered.
module ut_pack_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_pack_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input chan_cmd_t  [NUM_CH-1:0] ctl_all_cmd,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_head_t               lbuf_pack_pkt,
    // verilator lint_on UNUSEDSIGNAL
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_head_t               lbuf_pack_lat_pkt,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    pack_lbuf_pkt_pop,
    input logic                    pack_lbuf_lat_pkt_pop,
    input logic       [  CH_W-1:0] pack_lbuf_chan,
    input slot_head_t              lbuf_pack_head,
    input logic                    pack_lbuf_rd_valid,
    input lbuf_rd_t                pack_lbuf_rd,
    input logic                    lbuf_pack_rdata_valid,
    input logic                    pack_lbuf_pop_valid,
    input logic       [  CH_W-1:0] pack_lbuf_pop_chan,
    input logic                    pack_egr_valid,
    input logic                    egr_pack_ready,
    input pkt_beat_t               pack_egr_beat,
    input logic       [NUM_CH-1:0] pack_ctl_busy,
    input logic                    issue_merge_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pack_op_t                issue_merge_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    merge_outq_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_beat_t               merge_outq_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    outq_valid,
    input logic                    outq_pop
);

  localparam int SPAN_W = BBYTES_W + 1;
  localparam logic [OUTQ_CNT_W-1:0] OUTQ_FULL = OUTQ_CNT_W'(OUTQ_DEPTH);

  if (LBUF_RD_LAT < 2 || MERGE_LAT < 2) begin : g_chk_lat
    $fatal(1, "ut_pack_chk: the delay lines need LBUF_RD_LAT and MERGE_LAT of at least 2");
  end

  // ---------------------------------------------------------------- slot reads and pops
  // Beats of the head slot, computed here as ceil((first_lane + bytes) / DATA_BYTES).
  logic [SPAN_W-1:0] head_span;
  logic [SPAN_W-1:0] head_beats;
  logic [SPAN_W-1:0] reads_q;  // beats of the current head slot read so far
  logic [  CH_W-1:0] reads_chan_q;  // channel they belong to
  logic [SPAN_W-1:0] reads;  // the same, zero after a change of channel

  assign head_span  = SPAN_W'(lbuf_pack_head.meta.first_lane) +
                      SPAN_W'(lbuf_pack_head.meta.bytes) + SPAN_W'(DATA_BYTES - 1);
  assign head_beats = head_span >> LANE_W;
  assign reads = (pack_lbuf_chan == reads_chan_q) ? reads_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q      <= '0;
      reads_chan_q <= '0;
    end else begin
      reads_chan_q <= pack_lbuf_chan;
      if (pack_lbuf_pop_valid || ctl_all_cmd[pack_lbuf_chan].drain) begin
        reads_q <= '0;
      end else begin
        reads_q <= reads + SPAN_W'(pack_lbuf_rd_valid);
      end
    end
  end

  a_rd_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> lbuf_pack_head.present && lbuf_pack_head.ready &&
                           (lbuf_pack_head.meta.bytes != '0) &&
                           (pack_lbuf_rd.slot == lbuf_pack_head.slot) &&
                           (lbuf_pack_head.meta.chan == pack_lbuf_chan))
  else $error("ut_pack: read of a slot that is not the ready head slot");

  a_rd_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> !ctl_all_cmd[pack_lbuf_chan].drain)
  else $error("ut_pack: read of a draining channel");

  a_rd_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> (SPAN_W'(pack_lbuf_rd.beat) == reads) && (reads < head_beats))
  else $error("ut_pack: beat read out of order or beyond the slot");

  a_pop_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_pop_valid |->
      (pack_lbuf_pop_chan == pack_lbuf_chan) && lbuf_pack_head.present &&
      lbuf_pack_head.ready &&
      (((lbuf_pack_head.meta.bytes == '0) && !pack_lbuf_rd_valid) ||
       ((lbuf_pack_head.meta.bytes != '0) && pack_lbuf_rd_valid &&
        (reads + 1'b1 == head_beats))))
  else $error("ut_pack: slot popped before all its beats were read");

  // ---------------------------------------------------------------- packet order pops
  // The landing buffer hides the head of a draining channel: the drop of the current
  // packet pops a hidden head.
  a_pkt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_pkt_pop |-> lbuf_pack_pkt.valid || ctl_all_cmd[pack_lbuf_pop_chan].drain)
  else $error("ut_pack: pop of an empty bulk packet order");

  a_lat_pkt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_lat_pkt_pop |-> lbuf_pack_lat_pkt.valid || ctl_all_cmd[pack_lbuf_pop_chan].drain)
  else $error("ut_pack: pop of an empty latency-class packet order");

  a_pkt_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(pack_lbuf_pkt_pop && pack_lbuf_lat_pkt_pop))
  else $error("ut_pack: both packet orders popped in one cycle");

  // ---------------------------------------------------------------- read data return
  logic [LBUF_RD_LAT-1:0] rd_dly_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_dly_q <= '0;
    end else begin
      rd_dly_q <= {rd_dly_q[LBUF_RD_LAT-2:0], pack_lbuf_rd_valid};
    end
  end

  a_rdata_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    lbuf_pack_rdata_valid == rd_dly_q[LBUF_RD_LAT-1])
  else $error("ut_pack: read data not LBUF_RD_LAT cycles after its read");

  // ---------------------------------------------------------------- merge sideband
  logic       [MERGE_LAT-1:0] send_dly_q;
  pack_side_t [MERGE_LAT-1:0] side_dly_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_dly_q <= '0;
      side_dly_q <= '0;
    end else begin
      send_dly_q <= {send_dly_q[MERGE_LAT-2:0], issue_merge_valid && issue_merge_op.send};
      side_dly_q <= {side_dly_q[MERGE_LAT-2:0], issue_merge_op.side};
    end
  end

  a_merge_valid :
  assert property (@(posedge clk) disable iff (!rst_n) merge_outq_valid == send_dly_q[MERGE_LAT-1])
  else $error("ut_pack: merged beat does not follow its operation by MERGE_LAT cycles");

  a_merge_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_outq_valid |->
      (merge_outq_beat.count == side_dly_q[MERGE_LAT-1].count) &&
      (merge_outq_beat.last == side_dly_q[MERGE_LAT-1].last) &&
      (merge_outq_beat.chan == side_dly_q[MERGE_LAT-1].chan) &&
      (merge_outq_beat.desc_ends == side_dly_q[MERGE_LAT-1].desc_ends) &&
      (merge_outq_beat.desc_errs == side_dly_q[MERGE_LAT-1].desc_errs))
  else $error("ut_pack: rotator sideband does not match its operation");

  // ---------------------------------------------------------------- output queue credits
  logic [OUTQ_CNT_W-1:0] reserved_q;  // beats sent at issue and not yet popped
  logic [OUTQ_CNT_W-1:0] level_q;  // beats in the output queue

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      level_q    <= '0;
    end else begin
      reserved_q <= reserved_q + OUTQ_CNT_W'(issue_merge_valid && issue_merge_op.send) -
                    OUTQ_CNT_W'(outq_pop);
      level_q <= level_q + OUTQ_CNT_W'(merge_outq_valid) - OUTQ_CNT_W'(outq_pop);
    end
  end

  a_reserved_max :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= OUTQ_FULL)
  else $error("ut_pack: more output-queue entries reserved than the queue holds");

  a_outq_room :
  assert property (@(posedge clk) disable iff (!rst_n) merge_outq_valid |-> (level_q < OUTQ_FULL))
  else $error("ut_pack: output queue written while full");

  a_outq_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) outq_pop |-> outq_valid)
  else $error("ut_pack: pop of an empty output queue");

  // ---------------------------------------------------------------- packed beats
  logic [PREFETCH-1:0] errs_beyond;  // a code listed beyond desc_ends

  always_comb begin
    errs_beyond = '0;
    for (int k = 0; k < PREFETCH; k++) begin
      errs_beyond[k] = (DEND_W'(k) >= pack_egr_beat.desc_ends) &&
                       (pack_egr_beat.desc_errs[k] != '0);
    end
  end

  a_beat_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid |-> (pack_egr_beat.count != '0) &&
                       (pack_egr_beat.count <= CNT_W'(DATA_BYTES)))
  else $error("ut_pack: packed beat with no or too many bytes");

  a_beat_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid && !pack_egr_beat.last |-> (pack_egr_beat.count == CNT_W'(DATA_BYTES)))
  else $error("ut_pack: partial packed beat that does not end the packet");

  a_beat_ends :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid |-> (pack_egr_beat.desc_ends <= DEND_W'(PREFETCH)) && (errs_beyond == '0))
  else $error("ut_pack: descriptor ends beyond PREFETCH or codes beyond desc_ends");

  a_beat_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid |-> pack_ctl_busy[pack_egr_beat.chan])
  else $error("ut_pack: beat offered while its channel is not busy");

  // A beat offered and not taken stays, unless its channel drains.
  logic      hold_q;
  pkt_beat_t hold_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= 1'b0;
    end else begin
      hold_q <= pack_egr_valid && !egr_pack_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_egr_valid) hold_beat_q <= pack_egr_beat;
  end

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_q && !ctl_all_cmd[hold_beat_q.chan].drain |->
      pack_egr_valid && (pack_egr_beat == hold_beat_q))
  else $error("ut_pack: packed beat withdrawn or changed before it was taken");

  // One packet at a time: the channel stays the same up to the beat with last, unless the
  // packet's channel drains (the packet is dropped).
  logic            open_q;
  logic [CH_W-1:0] open_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_chan_q <= '0;
    end else if (pack_egr_valid && egr_pack_ready) begin
      open_q      <= !pack_egr_beat.last;
      open_chan_q <= pack_egr_beat.chan;
    end else if (ctl_all_cmd[open_chan_q].drain) begin
      open_q <= 1'b0;
    end
  end

  a_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid && open_q && !ctl_all_cmd[open_chan_q].drain |->
      (pack_egr_beat.chan == open_chan_q))
  else $error("ut_pack: beat of another channel inside an open packet");

endmodule

bind ut_pack ut_pack_chk u_pack_chk (.*);
