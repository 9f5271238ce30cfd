// ut_pack_issue: issue stage of the packer (egress, or copy with COPY = 1).
// Takes packets in the packet orders, the latency-class head first at a packet boundary
// (copy: one copy order per instance, one descriptor per packet, no close), reads the
// current channel's head slot one beat per cycle, a beat once the slot is ready or below its
// wbeats (a bulk slot only right after a read of the packet), only in a cycle with
// lbuf_pack_rd_en and pack_lbuf_rd_req whose bank is the consumer's bank phase, pops the slot
// with its last read and goes on with the next. From the slot metadata alone it decides per
// beat the rotation, the fill position and every output beat (count, last, descriptor ends,
// codes and end positions, read code err from the slot's failing beat on, its first lane),
// keeping the accumulator state as it will be once all issued operations merge. A beat with
// a descriptor's last byte stays until more bytes follow, the slot ends the packet, a null
// slot or (egress) a halt closes it. A draining channel's packet is dropped.
// Latency: a read and its operation leave in the same cycle; the order entry is popped once
// the packet's pkt_last slot is at the head, so the next packet follows without an idle
// cycle; a read after a cycle without one waits up to LBUF_BANKS - 1 cycles for its bank.
// Head slot and bank are registers of the landing buffer, and the read request
// pack_lbuf_rd_req (set for every cycle a read may come in) a register here: the buffer's
// write decision sees flops of this stage only. Flow control: a beat sent reserves an
// output-queue entry; a pop returns it from the next cycle (registered: no sink ready
// reaches the reads).
module ut_pack_issue
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_pack_pkg::*;
#(
    parameter bit COPY     = 1'b0,       // copy packer: copy orders, no close
    parameter int OQ_DEPTH = OUTQ_DEPTH  // entries of the output queue
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  chan_cmd_t  [ NUM_CH-1:0] ctl_all_cmd,
    input  logic       [ NUM_CH-1:0] seq_pack_idle,
    // egress packet order
    input  pkt_head_t                lbuf_pack_pkt,
    input  pkt_head_t                lbuf_pack_lat_pkt,
    output logic                     pack_lbuf_pkt_pop,
    output logic                     pack_lbuf_lat_pkt_pop,
    // head slot of the current channel, reads and pops
    output logic       [   CH_W-1:0] pack_lbuf_chan,
    input  slot_head_t               lbuf_pack_head,
    input  logic       [LBANK_W-1:0] lbuf_pack_rd_bank,      // bank this consumer may read now
    input  logic                     lbuf_pack_rd_en,        // this consumer may read now
    output logic                     pack_lbuf_rd_req,       // may read its bank now (a flop)
    output logic                     pack_lbuf_rd_valid,
    output lbuf_rd_t                 pack_lbuf_rd,
    output logic                     pack_lbuf_pop_valid,
    output logic       [   CH_W-1:0] pack_lbuf_pop_chan,
    // operations to the merge pipeline
    output logic                     issue_merge_valid,
    output pack_op_t                 issue_merge_op,
    output logic       [ LANE_W-1:0] issue_merge_rot,
    // output queue: an entry left in this cycle
    input  logic                     outq_issue_pop,
    // status: the current packet's channel
    output logic       [ NUM_CH-1:0] issue_busy
);

  localparam logic [CNT_W-1:0] BEAT_FULL = CNT_W'(DATA_BYTES);
  localparam logic [CNT_W:0] SUM_FULL = (CNT_W + 1)'(DATA_BYTES);
  localparam int OQ_CNT_W = $clog2(OQ_DEPTH + 1);
  localparam logic [OQ_CNT_W-1:0] CREDIT_MAX = OQ_CNT_W'(OQ_DEPTH);
  // first_lane + bytes - 1 of a slot fits in BBYTES_W bits (bytes <= BURST_BYTES).
  localparam int SPAN_W = BBYTES_W;

  typedef logic [PREFETCH-1:0][ERR_W-1:0] err_list_t;
  typedef logic [PREFETCH-1:0][CNT_W-1:0] pos_list_t;

  if (SPAN_W - LANE_W != BEAT_W + 1) begin : g_chk_span
    $fatal(1, "ut_pack_issue: BURST_BYTES must be a power of two times DATA_BYTES");
  end
  if ((DATA_BYTES & (DATA_BYTES - 1)) != 0) begin : g_chk_lanes
    $fatal(1, "ut_pack_issue: DATA_BYTES must be a power of two");
  end
  if ((LBUF_BANKS != (1 << LBANK_W)) || (BURST_BEATS < LBUF_BANKS)) begin : g_chk_banks
    $fatal(1, "ut_pack_issue: LBUF_BANKS must be a power of two, at most BURST_BEATS");
  end

  // ---------------------------------------------------------------- state
  logic                      pkt_active_q;  // a packet is current
  logic       [    CH_W-1:0] pkt_chan_q;  // its channel
  logic                      pkt_lat_q;  // it came from the latency-class order
  logic                      popped_q;  // its order entry is popped (pkt_last slot seen)
  logic                      fin_q;  // the head is its pkt_last slot, at the last beat
  logic       [  BEAT_W-1:0] beat_q;  // beats of the head slot read so far
  err_e                      desc_err_q;  // first failing code of the descriptor's slots
  err_e                      acc_err_q;  // code of the accumulator's youngest descriptor
  logic       [  LANE_W-1:0] acc_lane_q;  // first accumulator lane carrying acc_err_q
  logic                      desc_new_q;  // the next read beat starts a new descriptor
  logic       [   CNT_W-1:0] fill_q;  // accumulator bytes once issued operations merge
  logic       [  DEND_W-1:0] ends_q;  // descriptors that end in the accumulator
  err_list_t                 errs_q;  // their codes, oldest first
  pos_list_t                 endat_q;  // their end positions: accumulator bytes up to each
  logic                      acc_first_q;  // lane 0 of the accumulator is a descriptor's
  // first byte (when it holds bytes)
  logic                      flush_q;  // the packet's last bytes still wait to be sent
  logic       [OQ_CNT_W-1:0] credit_q;  // output-queue entries reserved
  logic                      first_q;  // no operation of the current packet issued yet
  logic                      rd_req_q;  // a read may come in this cycle (pack_lbuf_rd_req)
  logic                      streak_q;  // the packet read a beat in the previous cycle

  // ---------------------------------------------------------------- current channel
  logic                      cur_drain;
  logic                      cur_halt;
  logic                      cur_seq_idle;
  // Packing needs no chan, fixed, lat or pkt_first of the slot (FIXED slots have lane 0):
  // verilator lint_off UNUSEDSIGNAL
  slot_meta_t                head_meta;
  // verilator lint_on UNUSEDSIGNAL

  assign cur_drain    = ctl_all_cmd[pkt_chan_q].drain;
  assign cur_halt     = ctl_all_cmd[pkt_chan_q].halt;
  assign cur_seq_idle = seq_pack_idle[pkt_chan_q];
  assign head_meta    = lbuf_pack_head.meta;

  // ---------------------------------------------------------------- packet selection
  // At a packet boundary (a descriptor boundary for the copy packer): the latency-class
  // head first, else the bulk head. The landing buffer shows
  // no head of a draining channel or of a drained channel's dead entry (it pops those
  // itself), so every head shown starts a packet.
  logic            sel_lat;
  logic [CH_W-1:0] sel_chan;
  logic            pkt_start;

  always_comb begin
    sel_lat   = lbuf_pack_lat_pkt.valid;
    sel_chan  = sel_lat ? lbuf_pack_lat_pkt.chan : lbuf_pack_pkt.chan;
    pkt_start = !pkt_active_q && (sel_lat || lbuf_pack_pkt.valid);
  end

  // ---------------------------------------------------------------- beat of the head slot
  // Both INCR and FIXED slots (first_lane 0) span lanes first_lane .. first_lane+bytes-1
  // of consecutive beats: the first beat starts at first_lane, the last ends at the span
  // end, the beats between are full.
  logic [SPAN_W-1:0] span_m1;  // lane offset of the slot's last byte
  logic              slot_null;  // bytes = 0: no read, only the packet end
  logic              first_beat;
  logic              last_beat;
  logic [LANE_W-1:0] beat_lo;  // first valid lane of the beat
  logic [LANE_W-1:0] beat_hi;  // last valid lane of the beat
  logic [ CNT_W-1:0] beat_cnt;  // valid bytes of the beat
  logic              desc_end;  // the beat holds its descriptor's last byte
  logic              pkt_end;  // the beat holds the packet's last byte
  err_e              desc_code;  // the descriptor's code up to and including this slot
  logic              beat_fail;  // the slot's failing beat is this one or an earlier one
  err_e              beat_code;  // the descriptor's code up to and including this beat
  logic              acc_same;  // the accumulator's failing bytes are of this descriptor
  logic [LANE_W-1:0] code_lane;  // first lane of the assembled beat carrying beat_code
  logic              bank_ok;  // the beat's bank is this cycle's bank phase, read enabled
  logic              beat_in;  // the beat is in the array (slot ready, or below wbeats)
  logic              cut_ok;  // a beat below wbeats may be read before the slot is ready

  // A latency-class slot is read as its beats are written. A bulk slot is read once ready,
  // or below wbeats in a read stream (a read of the packet in the cycle before): a stream
  // does not stop at a slot whose last write waits behind the packer's own reads of the
  // slot before (a packet whose first slot was read as soon as it was ready reads in the
  // banks of the next slot's writes, which wait a cycle each).
  assign cut_ok = head_meta.lat || streak_q;

  always_comb begin
    span_m1    = SPAN_W'(head_meta.first_lane) + head_meta.bytes - 1'b1;
    slot_null  = (head_meta.bytes == '0);
    first_beat = (beat_q == '0);
    last_beat  = ({1'b0, beat_q} == span_m1[SPAN_W-1:LANE_W]);
    beat_lo    = first_beat ? head_meta.first_lane : '0;
    beat_hi    = last_beat ? span_m1[LANE_W-1:0] : '1;
    beat_cnt   = CNT_W'(beat_hi) - CNT_W'(beat_lo) + 1'b1;
    desc_end   = last_beat && head_meta.desc_last;
    pkt_end    = last_beat && head_meta.pkt_last;
    desc_code  = (desc_err_q != ERR_OK) ? desc_err_q : head_meta.err;
    // beat_q >= err_beat: a BEAT_W-bit compare of flops (head register, beat counter)
    beat_fail  = (head_meta.err != ERR_OK) && (beat_q >= head_meta.err_beat);
    beat_code  = (desc_err_q != ERR_OK) ? desc_err_q : (beat_fail ? head_meta.err : ERR_OK);
    // The code starts in the accumulator if its failing bytes are of this descriptor,
    // else at the fill lane, where this beat's bytes go.
    acc_same   = !desc_new_q && (acc_err_q != ERR_OK);
    code_lane  = (beat_code == ERR_OK) ? '0 : (acc_same ? acc_lane_q : fill_q[LANE_W-1:0]);
    // (beat + rot) mod LBUF_BANKS: a LBANK_W-bit add and compare of flops
    bank_ok    = ((LBANK_W'(beat_q) + lbuf_pack_head.rot) == lbuf_pack_rd_bank) && lbuf_pack_rd_en;
    // a BEAT_W + 1-bit compare of flops (beat counter, head register)
    beat_in    = lbuf_pack_head.ready || (({1'b0, beat_q} < lbuf_pack_head.wbeats) && cut_ok);
  end

  // ---------------------------------------------------------------- operation select
  logic credit_ok;
  logic op_drop;  // drain of the current channel: drop the packet
  logic op_go;  // the current packet may issue an operation in this cycle
  logic op_flush;  // send the packet's last bytes (they did not fit the last read)
  logic slot_go;
  logic read_cand;  // a read of the head slot's next beat is possible but for the request
  logic op_read;  // read one beat of the head slot (in its bank phase) and merge it
  logic op_null;  // pop a null slot; with pkt_last it closes the packet
  logic close_cond;  // halt, sequencer idle, no slot left
  logic op_close;  // egress: close the packet on close_cond (never needed for copy)
  logic op_spill;  // send a full accumulator that ends no descriptor (idle cycle)
  logic op_send_acc;
  logic acc_full;
  logic acc_empty;

  // The output-queue pop returns its credit one cycle later (pop_q): the pop depends on the
  // sink's ready (the egress port's or a copy writer's, which depend on the channel
  // commands), and a register here keeps that chain out of the read decision, which goes on
  // into the landing buffer's bank arbitration and head registers in the same cycle. The
  // round trip grows by one cycle, within OUTQ_DEPTH (see ut_pack_pkg).
  logic pop_q;

  assign credit_ok = (credit_q != CREDIT_MAX) || pop_q;
  assign acc_full  = (fill_q == BEAT_FULL);
  assign acc_empty = (fill_q == '0);

  always_comb begin
    op_drop = pkt_active_q && cur_drain;
    op_go = pkt_active_q && !cur_drain && credit_ok;
    op_flush = op_go && flush_q;
    slot_go = op_go && !flush_q && lbuf_pack_head.present;
    read_cand = slot_go && !slot_null && beat_in && bank_ok;
    op_read = read_cand && rd_req_q;
    op_null = slot_go && slot_null && lbuf_pack_head.ready;
    close_cond = op_go && !flush_q && !lbuf_pack_head.present && cur_halt && cur_seq_idle;
    op_close = !COPY && close_cond;
    // also while a ready slot waits for its bank
    op_spill = op_go && !flush_q && !op_read && !op_null && !op_close && acc_full && (ends_q == '0);
  end

  // Operations that send the accumulator as it is (no read).
  assign op_send_acc = op_flush || (op_null && head_meta.pkt_last) || op_close || op_spill;

  // ---------------------------------------------------------------- descriptor ends
  // The list of descriptor ends with this beat's end appended, and a new list that holds
  // only this beat's end.
  // The end position of this beat's end is the accumulator's fill once the beat's bytes
  // are in: read_sum when appended, new_fill in a new accumulator (below).
  logic      [DEND_W-1:0] ends_app;
  err_list_t              errs_app;
  pos_list_t              endat_app;
  logic      [DEND_W-1:0] ends_new;
  err_list_t              errs_new;
  pos_list_t              endat_new;
  logic      [   CNT_W:0] read_sum;
  logic      [ CNT_W-1:0] new_fill;  // fill of a new accumulator that takes the beat's rest

  assign read_sum = {1'b0, fill_q} + {1'b0, beat_cnt};
  assign new_fill = acc_full ? beat_cnt : read_sum[CNT_W-1:0] - BEAT_FULL;

  always_comb begin
    ends_app  = ends_q + DEND_W'(desc_end);
    errs_app  = errs_q;
    endat_app = endat_q;
    for (int k = 0; k < PREFETCH; k++) begin
      if (desc_end && (ends_q == DEND_W'(k))) begin
        errs_app[k]  = desc_code;
        endat_app[k] = read_sum[CNT_W-1:0];
      end
    end
  end

  always_comb begin
    ends_new  = DEND_W'(desc_end);
    errs_new  = '0;
    endat_new = '0;
    if (desc_end) begin
      errs_new[0]  = desc_code;
      endat_new[0] = new_fill;
    end
  end

  // ---------------------------------------------------------------- read merge decision
  // The read beat's bytes go to lanes fill .. fill+cnt-1 (wrapping). With a full
  // accumulator, the accumulator is sent and the beat starts a new one at lane 0. If the
  // bytes pass the beat end, the completed beat is sent and the rest starts the next. A
  // beat that ends exactly with a descriptor's last byte stays (held) unless the packet
  // ends there. If the packet's last bytes do not fit this operation, flush follows.
  logic                   read_keep;
  logic                   read_send;
  logic      [ CNT_W-1:0] read_count;
  logic                   read_last;
  logic      [DEND_W-1:0] read_out_ends;
  err_list_t              read_out_errs;
  err_e                   read_out_err;
  logic      [LANE_W-1:0] read_out_lane;
  logic      [ CNT_W-1:0] read_fill;
  pos_list_t              read_out_endat;
  logic                   read_out_first;
  logic      [DEND_W-1:0] read_ends;
  err_list_t              read_errs;
  pos_list_t              read_endat;
  logic                   read_first;
  err_e                   read_err;
  logic      [LANE_W-1:0] read_lane;
  logic                   read_flush;
  logic                   read_done;

  always_comb begin
    read_keep      = 1'b0;
    read_send      = 1'b0;
    read_count     = BEAT_FULL;
    read_last      = 1'b0;
    read_out_ends  = ends_q;
    read_out_errs  = errs_q;
    read_out_err   = beat_code;
    read_out_lane  = code_lane;
    // the sent beat starts with the accumulator's lane 0, or with this beat's first byte
    read_out_endat = endat_q;
    read_out_first = acc_empty ? desc_new_q : acc_first_q;
    read_fill      = fill_q;
    read_ends      = ends_q;
    read_errs      = errs_q;
    read_endat     = endat_q;
    read_first     = acc_empty ? desc_new_q : acc_first_q;
    read_err       = beat_code;
    read_lane      = code_lane;
    read_flush     = 1'b0;
    read_done      = 1'b0;
    if (acc_full || (read_sum > SUM_FULL)) begin
      // the bytes left for the new accumulator start at its lane 0
      read_send     = 1'b1;
      read_out_err  = acc_full ? acc_err_q : beat_code;
      read_out_lane = acc_full ? acc_lane_q : code_lane;
      read_fill     = new_fill;
      read_ends     = ends_new;
      read_errs     = errs_new;
      read_endat    = endat_new;
      // a full accumulator leaves whole: the beat's first byte is the new lane 0
      read_first    = acc_full && desc_new_q;
      read_lane     = '0;
      read_flush    = pkt_end;
    end else begin
      read_keep = 1'b1;
      if (pkt_end) begin
        read_send      = 1'b1;
        read_count     = read_sum[CNT_W-1:0];
        read_last      = 1'b1;
        read_out_ends  = ends_app;
        read_out_errs  = errs_app;
        read_out_endat = endat_app;
        read_fill      = '0;
        read_ends      = '0;
        read_errs      = '0;
        read_endat     = '0;
        read_err       = ERR_OK;
        read_lane      = '0;
        read_done      = 1'b1;
      end else if ((read_sum == SUM_FULL) && !desc_end) begin
        read_send  = 1'b1;
        read_fill  = '0;
        read_ends  = '0;
        read_errs  = '0;
        read_endat = '0;
        read_err   = ERR_OK;
        read_lane  = '0;
      end else begin
        read_fill  = read_sum[CNT_W-1:0];
        read_ends  = ends_app;
        read_errs  = errs_app;
        read_endat = endat_app;
      end
    end
  end

  // ---------------------------------------------------------------- operation out
  logic op_send;  // the operation sends a beat (takes an output-queue entry)
  logic pkt_stop;  // the current packet ends or is dropped in this cycle

  assign op_send = (op_read && read_send) || (op_send_acc && !acc_empty);
  assign pkt_stop = op_drop || op_flush || op_close || (op_null && head_meta.pkt_last) ||
                    (op_read && read_done);

  // ---------------------------------------------------------------- next packet
  // The packet's order entry is popped as soon as its pkt_last slot is at the head (every
  // burst of the packet then has its slot, so the head reserve may pass to the next
  // packet), or at its drop or close. The next entry is then shown before the packet ends,
  // and the next packet can follow without an idle cycle: in the cycle the packet ends, the
  // look-up names the next packet's channel, whose head is shown in the next cycle. The end
  // is predicted from shallow terms (fin_q replaces the last-beat compare), so the named
  // channel does not wait for the fill arithmetic. The prediction also holds in a read that
  // leaves a flush: the flush needs no head, the next packet starts after it.
  logic pred_stop;  // the packet ends in this cycle, or only its flush is left
  logic nxt_ok;  // a next packet can follow without an idle cycle
  logic name_next;  // the look-up names the next packet's channel
  logic pkt_next;  // the packet ends, the next one (named now) is current from the next cycle
  logic ord_pop;  // pop of the current packet's order entry
  logic fin_d;

  always_comb begin
    pred_stop = op_drop || op_flush || op_close || (op_null && head_meta.pkt_last) ||
                (op_read && fin_q);
    nxt_ok = popped_q && (sel_lat || lbuf_pack_pkt.valid);
    name_next = pred_stop && nxt_ok;
    pkt_next = pkt_stop && name_next;
    ord_pop   = pkt_active_q && !popped_q &&
                (cur_drain || op_close || (lbuf_pack_head.present && head_meta.pkt_last));
  end

  // In the next cycle the head is still this slot, of the pkt_last slot, at its last beat.
  always_comb begin
    fin_d = 1'b0;
    if (pkt_active_q && !flush_q && !pkt_stop && !name_next && !pack_lbuf_pop_valid &&
        lbuf_pack_head.present && head_meta.pkt_last && !slot_null) begin
      fin_d = op_read ? ({1'b0, beat_q} + 1'b1 == span_m1[SPAN_W-1:LANE_W]) : last_beat;
    end
  end

  always_comb begin
    issue_merge_valid        = op_read || (op_send_acc && !acc_empty);
    issue_merge_rot          = '0;
    issue_merge_op           = '0;
    issue_merge_op.side.chan = pkt_chan_q;
    issue_merge_op.first     = first_q;
    if (op_read) begin
      issue_merge_op.rd_end           = desc_end;
      issue_merge_op.rd_ok            = (beat_code == ERR_OK);
      issue_merge_rot                 = fill_q[LANE_W-1:0] - beat_lo;
      issue_merge_op.acc_lanes        = fill_q[LANE_W-1:0];
      issue_merge_op.acc_all          = acc_full;
      issue_merge_op.acc_keep         = read_keep;
      issue_merge_op.send             = read_send;
      issue_merge_op.side.count       = read_count;
      issue_merge_op.side.last        = read_last;
      issue_merge_op.side.desc_ends   = read_out_ends;
      issue_merge_op.side.desc_errs   = read_out_errs;
      issue_merge_op.side.desc_end_at = read_out_endat;
      issue_merge_op.side.first       = read_out_first;
      issue_merge_op.side.err         = read_out_err;
      issue_merge_op.side.err_lane    = read_out_lane;
    end else begin
      issue_merge_op.acc_all          = 1'b1;
      issue_merge_op.send             = 1'b1;
      issue_merge_op.side.count       = fill_q;
      issue_merge_op.side.last        = !op_spill;
      issue_merge_op.side.desc_ends   = ends_q;
      issue_merge_op.side.desc_errs   = errs_q;
      issue_merge_op.side.desc_end_at = endat_q;
      issue_merge_op.side.first       = acc_first_q;
      issue_merge_op.side.err         = acc_err_q;
      issue_merge_op.side.err_lane    = acc_lane_q;
    end
  end

  logic            pkt_active_d;
  logic [CH_W-1:0] pkt_chan_d;
  logic            pkt_lat_d;

  // ---------------------------------------------------------------- landing buffer
  // The landing buffer registers the head of the channel named here for the next cycle,
  // so the look-up names the next cycle's packet channel; reads and pops are of pkt_chan_q.
  assign pack_lbuf_chan        = (!pkt_active_q || name_next) ? sel_chan : pkt_chan_q;
  assign pack_lbuf_rd_req      = rd_req_q;
  assign pack_lbuf_rd_valid    = op_read;
  assign pack_lbuf_rd.slot     = lbuf_pack_head.slot;
  assign pack_lbuf_rd.beat     = beat_q;
  assign pack_lbuf_pop_valid   = (op_read && last_beat) || op_null;
  assign pack_lbuf_pop_chan    = pkt_chan_q;
  assign pack_lbuf_pkt_pop     = ord_pop && !pkt_lat_q;
  assign pack_lbuf_lat_pkt_pop = ord_pop && pkt_lat_q;

  // ---------------------------------------------------------------- next state: packet

  logic popped_d;

  always_comb begin
    pkt_active_d = pkt_active_q;
    pkt_chan_d   = pkt_chan_q;
    pkt_lat_d    = pkt_lat_q;
    popped_d     = popped_q || ord_pop;
    if (pkt_start || pkt_next) begin
      pkt_active_d = 1'b1;
      pkt_chan_d   = sel_chan;
      pkt_lat_d    = sel_lat;
      popped_d     = 1'b0;
    end else if (pkt_stop) begin
      pkt_active_d = 1'b0;
      popped_d     = 1'b0;
    end
  end

  // ---------------------------------------------------------------- next state: slot
  logic [BEAT_W-1:0] beat_d;
  err_e              desc_err_d;
  logic              desc_new_d;

  always_comb begin
    beat_d     = beat_q;
    desc_err_d = desc_err_q;
    desc_new_d = desc_new_q;
    if (pkt_stop) begin
      beat_d     = '0;
      desc_err_d = ERR_OK;
      desc_new_d = 1'b1;
    end else if (op_read) begin
      beat_d     = last_beat ? '0 : beat_q + 1'b1;
      desc_new_d = desc_end;
      if (last_beat) desc_err_d = head_meta.desc_last ? ERR_OK : desc_code;
    end
  end

  // ---------------------------------------------------------------- next state: fill
  logic      [ CNT_W-1:0] fill_d;
  logic      [DEND_W-1:0] ends_d;
  err_list_t              errs_d;
  pos_list_t              endat_d;
  logic                   acc_first_d;
  err_e                   acc_err_d;
  logic      [LANE_W-1:0] acc_lane_d;
  logic                   flush_d;

  always_comb begin
    fill_d      = fill_q;
    ends_d      = ends_q;
    errs_d      = errs_q;
    endat_d     = endat_q;
    acc_first_d = acc_first_q;
    acc_err_d   = acc_err_q;
    acc_lane_d  = acc_lane_q;
    flush_d     = flush_q;
    if (op_drop || op_send_acc) begin
      fill_d      = '0;
      ends_d      = '0;
      errs_d      = '0;
      endat_d     = '0;
      acc_first_d = 1'b0;
      acc_err_d   = ERR_OK;
      acc_lane_d  = '0;
      flush_d     = 1'b0;
    end else if (op_read) begin
      fill_d      = read_fill;
      ends_d      = read_ends;
      errs_d      = read_errs;
      endat_d     = read_endat;
      acc_first_d = read_first;
      acc_err_d   = read_err;
      acc_lane_d  = read_lane;
      flush_d     = read_flush;
    end
  end

  // ---------------------------------------------------------------- next state: credits
  logic [OQ_CNT_W-1:0] credit_d;

  always_comb begin
    credit_d = credit_q;
    if (op_send && !pop_q) begin
      credit_d = credit_q + 1'b1;
    end else if (!op_send && pop_q) begin
      credit_d = credit_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= outq_issue_pop;
    end
  end

  // ---------------------------------------------------------------- next state: read request
  // The request of the next cycle covers every read that cycle can make. The head register
  // of the next cycle shows this cycle's head slot again when the packet goes on, names the
  // same channel and does not pop the slot (head_keep; only this consumer removes the slots
  // of its channel, a drain stops the packet first); then a read needs the slot present
  // and not null now (a slot that is shown first in the next cycle has no beat in the array
  // yet: its beats are written at the earliest in that cycle) and its next beat in the
  // next cycle's bank: the beat after this cycle's read, or this cycle's beat one bank
  // further. Otherwise (a new packet, the next slot, another channel shown) the next head
  // is not known here and the request is set while a packet is current. The slot's ready
  // bit and written beats, the credit, the read enable and the drain of the next cycle are
  // not predicted (the request covers them).
  logic head_cur_q;  // the head register shows the head of pkt_chan_q
  logic head_keep;  // the next cycle's head is this head slot, of the packet
  logic bank_nx;  // this cycle's beat is in the next cycle's bank
  logic rd_req_d;

  always_comb begin
    head_keep = pkt_active_q && head_cur_q && !pkt_stop && !name_next && !pack_lbuf_pop_valid;
    // (beat + rot) mod LBUF_BANKS against the bank phase plus one: flops only
    bank_nx = (LBANK_W'(beat_q) + lbuf_pack_head.rot) == (lbuf_pack_rd_bank + 1'b1);
    rd_req_d  = pkt_active_d &&
                (!head_keep || (lbuf_pack_head.present && !slot_null && (op_read || bank_nx)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_q   <= 1'b0;
      head_cur_q <= 1'b0;
      streak_q   <= 1'b0;
    end else begin
      rd_req_q   <= rd_req_d;
      head_cur_q <= (pack_lbuf_chan == pkt_chan_d);
      streak_q   <= op_read && !pkt_stop;
    end
  end

  // ---------------------------------------------------------------- registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pkt_active_q <= 1'b0;
      pkt_chan_q   <= '0;
      pkt_lat_q    <= 1'b0;
      popped_q     <= 1'b0;
      fin_q        <= 1'b0;
      beat_q       <= '0;
      desc_err_q   <= ERR_OK;
      acc_err_q    <= ERR_OK;
      acc_lane_q   <= '0;
      desc_new_q   <= 1'b1;
      fill_q       <= '0;
      ends_q       <= '0;
      errs_q       <= '0;
      endat_q      <= '0;
      acc_first_q  <= 1'b0;
      flush_q      <= 1'b0;
      credit_q     <= '0;
      first_q      <= 1'b1;
    end else begin
      pkt_active_q <= pkt_active_d;
      pkt_chan_q   <= pkt_chan_d;
      pkt_lat_q    <= pkt_lat_d;
      popped_q     <= popped_d;
      fin_q        <= fin_d;
      beat_q       <= beat_d;
      desc_err_q   <= desc_err_d;
      acc_err_q    <= acc_err_d;
      acc_lane_q   <= acc_lane_d;
      desc_new_q   <= desc_new_d;
      fill_q       <= fill_d;
      ends_q       <= ends_d;
      errs_q       <= errs_d;
      endat_q      <= endat_d;
      acc_first_q  <= acc_first_d;
      flush_q      <= flush_d;
      credit_q     <= credit_d;
      if (pkt_start || pkt_next) begin
        first_q <= 1'b1;
      end else if (issue_merge_valid) begin
        first_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- status
  always_comb begin
    issue_busy             = '0;
    issue_busy[pkt_chan_q] = pkt_active_q;
  end

endmodule
