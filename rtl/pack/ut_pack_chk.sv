// ut_pack_chk: assertions on the ports and the internal handoffs of ut_pack.
// Landing buffer: reads only of the current channel's head slot, of a beat in the array (the
// slot ready, or the beat below wbeats: of a bulk slot only the cycle after a read of the same
// channel), in beat order, within the slot and in the bank phase; a slot
// popped only after all its beats were read (a null slot unread); packet-order pops only of
// a valid head (or the hidden head of a draining current packet), once the packet's pkt_last
// slot is at the head (or at a drop or close), never both orders at once; read data returns
// LBUF_RD_LAT cycles after its read. Merge: each beat sent by the issue stage leaves the
// merge stage MERGE_LAT cycles later with the same sideband (codes changed only to
// ECC_UNCORR by a poisoned read beat, merge_poison); output-queue writes only into
// free entries; reserved entries never exceed the queue. Packed beats: count 1..DATA_BYTES
// and full unless last, no descriptor code beyond desc_ends, err_lane inside the beat's
// count (0 with err ERR_OK), valid and payload held until ready unless the channel drains,
// one packet at a time, busy while a beat is offered.
// Copy (COPY = 1): no null slot, every slot's descriptor ends with its
// packet; a beat ends a descriptor exactly when it is last, with err equal to that code; err
// sticky within a packet, and from lane 0 in every beat after the first failing one.
module ut_pack_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_pack_pkg::*;
#(
    parameter bit COPY     = 1'b0,
    parameter int OQ_DEPTH = OUTQ_DEPTH
) (
    input logic                     clk,
    input logic                     rst_n,
    input chan_cmd_t  [ NUM_CH-1:0] ctl_all_cmd,
    input logic       [ NUM_CH-1:0] seq_pack_idle,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_head_t                lbuf_pack_pkt,
    // verilator lint_on UNUSEDSIGNAL
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_head_t                lbuf_pack_lat_pkt,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     pack_lbuf_pkt_pop,
    input logic                     pack_lbuf_lat_pkt_pop,
    input logic       [   CH_W-1:0] pack_lbuf_chan,
    input slot_head_t               lbuf_pack_head,
    input logic       [LBANK_W-1:0] lbuf_pack_rd_bank,
    input logic                     lbuf_pack_rd_en,
    input logic                     pack_lbuf_rd_valid,
    input lbuf_rd_t                 pack_lbuf_rd,
    input logic                     lbuf_pack_rdata_valid,
    input logic                     pack_lbuf_pop_valid,
    input logic       [   CH_W-1:0] pack_lbuf_pop_chan,
    input logic                     pack_egr_valid,
    input logic                     egr_pack_ready,
    input pkt_beat_t                pack_egr_beat,
    input logic       [ NUM_CH-1:0] pack_ctl_busy,
    input logic                     issue_merge_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pack_op_t                 issue_merge_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     merge_outq_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_beat_t                merge_outq_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                     merge_poison,
    input logic                     outq_valid,
    input logic                     outq_pop
);

  localparam int SPAN_W = BBYTES_W + 1;
  localparam int OQ_CNT_W = $clog2(OQ_DEPTH + 1) + 1;  // one bit more: overflow is seen
  localparam logic [OQ_CNT_W-1:0] OUTQ_FULL = OQ_CNT_W'(OQ_DEPTH);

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
  logic [  CH_W-1:0] named_q;  // channel named in the previous cycle: the head shown now
  logic [  CH_W-1:0] rd_chan;  // channel of the reads and pops (the current packet's)

  assign head_span  = SPAN_W'(lbuf_pack_head.meta.first_lane) +
                      SPAN_W'(lbuf_pack_head.meta.bytes) + SPAN_W'(DATA_BYTES - 1);
  assign head_beats = head_span >> LANE_W;
  assign rd_chan = pack_lbuf_pop_chan;
  assign reads = (rd_chan == reads_chan_q) ? reads_q : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q      <= '0;
      reads_chan_q <= '0;
      named_q      <= '0;
    end else begin
      reads_chan_q <= rd_chan;
      named_q      <= pack_lbuf_chan;
      if (pack_lbuf_pop_valid || ctl_all_cmd[rd_chan].drain) begin
        reads_q <= '0;
      end else begin
        reads_q <= reads + SPAN_W'(pack_lbuf_rd_valid);
      end
    end
  end

  a_rd_ready_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> lbuf_pack_head.present &&
                           (lbuf_pack_head.ready ||
                            ((BEAT_W + 1)'(pack_lbuf_rd.beat) < lbuf_pack_head.wbeats)) &&
                           (lbuf_pack_head.meta.bytes != '0) &&
                           (pack_lbuf_rd.slot == lbuf_pack_head.slot) &&
                           (lbuf_pack_head.meta.chan == rd_chan) && (named_q == rd_chan))
  else $error("ut_pack: read of a beat that is not in the array, or not of the head slot");

  a_rd_en :
  assert property (@(posedge clk) disable iff (!rst_n) pack_lbuf_rd_valid |-> lbuf_pack_rd_en)
  else $error("ut_pack: read without the read enable");

  // A bulk slot that is not ready is read (below wbeats) only in a read stream: the packer
  // read a beat of the same channel in the cycle before.
  logic            rd_prev_q;  // a read in the cycle before
  logic [CH_W-1:0] rd_prev_chan_q;  // its channel

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_prev_q      <= 1'b0;
      rd_prev_chan_q <= '0;
    end else begin
      rd_prev_q      <= pack_lbuf_rd_valid;
      rd_prev_chan_q <= rd_chan;
    end
  end

  a_rd_bulk_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid && !lbuf_pack_head.ready && !lbuf_pack_head.meta.lat |->
      rd_prev_q && (rd_prev_chan_q == rd_chan))
  else $error("ut_pack: read of a bulk slot that is not ready outside a read stream");

  a_rd_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |->
      (LBANK_W'(pack_lbuf_rd.beat) + lbuf_pack_head.rot == lbuf_pack_rd_bank))
  else $error("ut_pack: read of a beat outside its bank phase");

  a_rd_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> !ctl_all_cmd[rd_chan].drain)
  else $error("ut_pack: read of a draining channel");

  a_rd_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> (SPAN_W'(pack_lbuf_rd.beat) == reads) && (reads < head_beats))
  else $error("ut_pack: beat read out of order or beyond the slot");

  a_pop_after_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_pop_valid |->
      (pack_lbuf_pop_chan == named_q) && lbuf_pack_head.present &&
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

  // A copy instance has one order: its latency order input is tied off.
  if (COPY) begin : g_cp_one_order
    a_cp_no_lat_pop :
    assert property (@(posedge clk) disable iff (!rst_n) !pack_lbuf_lat_pkt_pop)
    else $error("ut_pack: copy instance pops a latency order");
  end
  a_lat_pkt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_lat_pkt_pop |-> lbuf_pack_lat_pkt.valid || ctl_all_cmd[pack_lbuf_pop_chan].drain)
  else $error("ut_pack: pop of an empty latency-class packet order");

  // An entry is popped when its packet's pkt_last slot is shown (every burst of the packet
  // has its slot), at a drop, or at a close (halt, sequencer idle, no slot).
  a_pkt_pop_when :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pack_lbuf_pkt_pop || pack_lbuf_lat_pkt_pop) && !ctl_all_cmd[rd_chan].drain |->
      (lbuf_pack_head.present && lbuf_pack_head.meta.pkt_last && (named_q == rd_chan)) ||
      (!lbuf_pack_head.present && ctl_all_cmd[rd_chan].halt && seq_pack_idle[rd_chan]))
  else $error("ut_pack: packet entry popped before its pkt_last slot is at the head");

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
      (merge_poison || (
      (merge_outq_beat.desc_errs == side_dly_q[MERGE_LAT-1].desc_errs) &&
      (merge_outq_beat.err == side_dly_q[MERGE_LAT-1].err) &&
      (merge_outq_beat.err_lane == side_dly_q[MERGE_LAT-1].err_lane))))
  else $error("ut_pack: rotator sideband does not match its operation");

  // A poisoned read beat changes codes only to ECC_UNCORR.
  logic [PREFETCH-1:0] errs_changed_ok;

  always_comb begin
    for (int k = 0; k < PREFETCH; k++) begin
      errs_changed_ok[k] = (merge_outq_beat.desc_errs[k] == side_dly_q[MERGE_LAT-1].desc_errs[k])
                        || (merge_outq_beat.desc_errs[k] == ERR_W'(ERR_ECC_UNCORR));
    end
  end

  a_merge_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
    merge_outq_valid && merge_poison |-> (errs_changed_ok == '1) &&
      ((merge_outq_beat.err == side_dly_q[MERGE_LAT-1].err) ||
       (merge_outq_beat.err == ERR_ECC_UNCORR)))
  else $error("ut_pack: a poisoned read beat changed a code to other than ECC_UNCORR");

  // ---------------------------------------------------------------- output queue credits
  logic [OQ_CNT_W-1:0] reserved_q;  // beats sent at issue and not yet popped
  logic [OQ_CNT_W-1:0] level_q;  // beats in the output queue

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      level_q    <= '0;
    end else begin
      reserved_q <= reserved_q + OQ_CNT_W'(issue_merge_valid && issue_merge_op.send) -
                    OQ_CNT_W'(outq_pop);
      level_q <= level_q + OQ_CNT_W'(merge_outq_valid) - OQ_CNT_W'(outq_pop);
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

  // End positions (for the CRC32C engine): 1..count and increasing over the descriptors
  // that end in the beat, zero past them; the packet's last beat ends at its count.
  logic pos_bad;

  always_comb begin
    pos_bad = 1'b0;
    for (int k = 0; k < PREFETCH; k++) begin
      if (DEND_W'(k) < pack_egr_beat.desc_ends) begin
        if ((pack_egr_beat.desc_end_at[k] == '0) ||
            (pack_egr_beat.desc_end_at[k] > pack_egr_beat.count)) begin
          pos_bad = 1'b1;
        end
        if ((k > 0) && (pack_egr_beat.desc_end_at[k] <= pack_egr_beat.desc_end_at[k-1])) begin
          pos_bad = 1'b1;
        end
      end else if (pack_egr_beat.desc_end_at[k] != '0) begin
        pos_bad = 1'b1;
      end
    end
    if (pack_egr_beat.last && (pack_egr_beat.desc_ends != '0) &&
        (pack_egr_beat.desc_end_at[pack_egr_beat.desc_ends-1] != pack_egr_beat.count)) begin
      pos_bad = 1'b1;
    end
  end

  a_beat_end_at :
  assert property (@(posedge clk) disable iff (!rst_n) pack_egr_valid |-> !pos_bad)
  else $error("ut_pack: descriptor end positions out of order or outside the beat");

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

  a_beat_err_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid |-> ((pack_egr_beat.err == ERR_OK) ? (pack_egr_beat.err_lane == '0) :
                                                        (CNT_W'(pack_egr_beat.err_lane) <
                                                         pack_egr_beat.count)))
  else $error("ut_pack: packed beat whose code lane lies outside its bytes");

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

  // ---------------------------------------------------------------- copy packer
  if (COPY) begin : g_copy
    err_e open_err_q;  // err of the packet's last accepted beat

    always_ff @(posedge clk) begin
      if (pack_egr_valid && egr_pack_ready) open_err_q <= pack_egr_beat.err;
    end

    a_cp_no_null :
    assert property (@(posedge clk) disable iff (!rst_n)
      pack_lbuf_pop_valid |-> (lbuf_pack_head.meta.bytes != '0))
    else $error("ut_pack: null slot in the copy order");

    a_cp_desc_pkt :
    assert property (@(posedge clk) disable iff (!rst_n)
      pack_lbuf_rd_valid |-> (lbuf_pack_head.meta.desc_last == lbuf_pack_head.meta.pkt_last))
    else $error("ut_pack: copy slot whose descriptor does not end with its packet");

    a_cp_beat_end :
    assert property (@(posedge clk) disable iff (!rst_n)
      pack_egr_valid |->
        (pack_egr_beat.last ? ((pack_egr_beat.desc_ends == DEND_W'(1)) &&
                               (pack_egr_beat.err == err_e'(pack_egr_beat.desc_errs[0]))) :
                              (pack_egr_beat.desc_ends == '0)))
    else $error("ut_pack: copy beat whose descriptor end or code does not match last");

    a_cp_err_sticky :
    assert property (@(posedge clk) disable iff (!rst_n)
      pack_egr_valid && open_q && !ctl_all_cmd[open_chan_q].drain && (open_err_q != ERR_OK) |->
        (pack_egr_beat.err == open_err_q) && (pack_egr_beat.err_lane == '0))
    else $error("ut_pack: copy beat code not sticky from lane 0 within its descriptor");
  end

endmodule

bind ut_pack ut_pack_chk #(
    .COPY    (COPY),
    .OQ_DEPTH(OQ_DEPTH)
) u_pack_chk (.*);
