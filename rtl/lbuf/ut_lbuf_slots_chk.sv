// ut_lbuf_slots_chk: assertions of the landing-buffer slot table (ut_lbuf_slots), bound
// below. Per consumer: a read names a slot at the head of its channel's consume list, of
// that consumer (copy flag; the latency copy lane only latency-class slots, the bulk copy
// lane only bulk ones), ready or not a bulk copy slot (cut-through), and a beat of the
// burst that is written in the array (a mask kept here from the write reports: no beat read
// before its bank write); a pop (of a channel not draining) names a present, ready head of
// that consumer; the head register equals a look-up of the table for the channel named in
// the previous cycle, and a read names its slot. The pops of a cycle name different
// channels, the two copy lanes never free a slot in one cycle; a landing beat finds a
// landing slot and lies in the bank after the channel's previous landed beat (the rotation
// the write-queue bound rests on); a burst has at most BURST_BEATS beats; slots are
// conserved (consume lists plus free list = LBUF_SLOTS; the pools' held plus free slots =
// LBUF_SLOTS; the pools' own bounds are in ut_lbuf_pool_chk); the drain grant is one-hot or
// zero and never frees a slot a pop frees; the scheduler status is within the pools; a
// cancel names a draining channel whose next landing slot has no beat landed or written,
// and meets no landing beat of that channel.
// A failing slot's failing-beat index lies below its beat count (0 while the code is OK).
module ut_lbuf_slots_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic                                           clk,
    input logic                                           rst_n,
    input logic         [    NUM_CH-1:0]                  chan_drain,
    input logic                                           alloc_valid,
    input logic         [  NBEATS_W-1:0]                  a_nb,
    input logic                                           land_valid,
    input logic         [      CH_W-1:0]                  land_chan,
    input logic         [    BANK_W-1:0]                  land_bank,
    input logic                                           cancel_valid,
    input logic         [      CH_W-1:0]                  cancel_chan,
    input logic         [    SLOT_W-1:0]                  x_slot,
    input logic         [LBUF_SLOTS-1:0][   NBEATS_W-1:0] wcnt_q,
    input logic         [    NUM_CH-1:0][     BEAT_W-1:0] lbeat_q,
    input logic         [      CONS-1:0]                  rd_valid,
    input lbuf_rd_t     [      CONS-1:0]                  rd,
    input logic         [      CONS-1:0][       CH_W-1:0] head_chan,
    input slot_head_t   [      CONS-1:0]                  head_q,
    input logic         [      CONS-1:0][     BANK_W-1:0] head_rot_q,
    input logic         [LBUF_SLOTS-1:0][     BANK_W-1:0] rot_q,
    input err_e         [LBUF_SLOTS-1:0]                  err_q,
    input logic         [LBUF_SLOTS-1:0][     BEAT_W-1:0] ebeat_q,
    input logic         [      CONS-1:0]                  pop_valid,
    input logic         [      CONS-1:0][       CH_W-1:0] pop_chan,
    input logic         [      CONS-1:0]                  pop_do,
    input logic         [      CONS-1:0][     SLOT_W-1:0] pop_slot,
    input logic                                           drain_do,
    input logic         [    SLOT_W-1:0]                  drain_slot,
    input logic         [    NUM_CH-1:0]                  drain_grant,
    input slot_info_t   [LBUF_SLOTS-1:0]                  info_q,
    input logic         [LBUF_SLOTS-1:0][   NBEATS_W-1:0] nb_q,
    input logic         [LBUF_SLOTS-1:0]                  rdy_q,
    input logic         [    NUM_CH-1:0][     SLOT_W-1:0] chead_q,
    input logic         [    NUM_CH-1:0][   CREDIT_W-1:0] ccnt_q,
    input logic         [    NUM_CH-1:0][   CREDIT_W-1:0] lcnt_q,
    input logic         [LBUF_SLOTS-1:0][BURST_BEATS-1:0] wm_q,
    input logic         [    SLOT_W-1:0]                  alloc_slot,
    input logic         [LBUF_BANKS-1:0]                  wr_done,
    input logic         [LBUF_BANKS-1:0][     WORD_W-1:0] wr_done_word,
    input logic         [FREE_CNT_W-1:0]                  free_cnt,
    input logic         [   CHARGES-1:0][       SLOT_W:0] held_q,
    input slot_status_t                                   sched_slots
);

  int held_sum;
  int pool_held_sum;

  always_comb begin
    held_sum = 0;
    for (int c = 0; c < NUM_CH; c++) held_sum += int'(ccnt_q[c]);
    pool_held_sum = 0;
    for (int p = 0; p < CHARGES; p++) pool_held_sum += int'(held_q[p]);
  end

  // The head register is the look-up the table gives now for last cycle's channel.
  logic                      hchk_valid_q;
  logic [CONS-1:0][CH_W-1:0] hchk_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hchk_valid_q <= 1'b0;
      hchk_chan_q  <= '0;
    end else begin
      hchk_valid_q <= 1'b1;
      hchk_chan_q  <= head_chan;
    end
  end

  // Beats written to the array, per slot, from the write reports (independent of the
  // table's mask): cleared at allocation.
  logic [LBUF_SLOTS-1:0][BURST_BEATS-1:0] chk_wm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wm_q <= '0;
    end else begin
      for (int k = 0; k < LBUF_BANKS; k++) begin
        if (wr_done[k]) begin
          chk_wm_q[word_slot(wr_done_word[k])][
              word_beat(wr_done_word[k], BANK_W'(k)-rot_q[word_slot(wr_done_word[k])])] <= 1'b1;
        end
      end
      if (alloc_valid) chk_wm_q[alloc_slot] <= '0;
    end
  end

  function automatic logic [BEAT_W:0] chk_lead(logic [BURST_BEATS-1:0] m);
    logic [BEAT_W:0] n;
    logic            run;
    n   = '0;
    run = 1'b1;
    for (int b = 0; b < BURST_BEATS; b++) begin
      run = run && m[b];
      if (run) n = (BEAT_W + 1)'(b + 1);
    end
    return n;
  endfunction

  // Slots read as their beats are written (wbeats shown): every slot but a bulk copy slot.
  logic [LBUF_SLOTS-1:0] cut;

  always_comb begin
    for (int s = 0; s < LBUF_SLOTS; s++) begin
      cut[s] = info_q[s].lat || !info_q[s].copy;
    end
  end

  for (genvar i = 0; i < CONS; i++) begin : g_cons
    logic [CH_W-1:0] rd_chan;
    logic            is_cp;

    assign rd_chan = info_q[rd[i].slot].chan;
    assign is_cp   = (i != CONS_EG);

    a_read_written :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[i] |-> chk_wm_q[rd[i].slot][rd[i].beat])
    else $error("ut_lbuf: consumer %0d reads beat %0d before its bank write", i, rd[i].beat);

    a_read_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[i] && (i != CONS_EG) |-> (info_q[rd[i].slot].lat == (i == CONS_CL)))
    else $error("ut_lbuf: copy lane %0d reads a slot of the other lane's class", i);

    a_read_ready_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[i] |-> ((rdy_q[rd[i].slot] || cut[rd[i].slot]) && (ccnt_q[rd_chan] != '0) &&
                       (chead_q[rd_chan] == rd[i].slot) &&
                       (NBEATS_W'(rd[i].beat) < nb_q[rd[i].slot])))
    else
      $error(
          "ut_lbuf: consumer %0d reads a slot that is not a ready list head, or beat out of range",
          i
      );

    a_read_own :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[i] |-> (info_q[rd[i].slot].copy == is_cp))
    else $error("ut_lbuf: consumer %0d reads a slot of the other consumer", i);

    a_head_reg :
    assert property (@(posedge clk) disable iff (!rst_n)
      hchk_valid_q |-> (head_q[i].present == (ccnt_q[hchk_chan_q[i]] != '0)) &&
        (!head_q[i].present ||
         ((head_q[i].slot == chead_q[hchk_chan_q[i]]) &&
          (head_q[i].ready == rdy_q[head_q[i].slot]) &&
          (head_q[i].meta.err == err_q[head_q[i].slot]) &&
          (head_q[i].meta.err_beat == ebeat_q[head_q[i].slot]) &&
          (head_rot_q[i] == rot_q[head_q[i].slot]) && (head_q[i].rot == head_rot_q[i]) &&
          (head_q[i].meta.chan == info_q[head_q[i].slot].chan) &&
          (head_q[i].meta.first_lane == info_q[head_q[i].slot].first_lane) &&
          (head_q[i].meta.bytes == info_q[head_q[i].slot].bytes) &&
          (head_q[i].meta.fixed == info_q[head_q[i].slot].fixed) &&
          (head_q[i].meta.lat == info_q[head_q[i].slot].lat) &&
          (head_q[i].meta.copy == info_q[head_q[i].slot].copy) &&
          (head_q[i].meta.pkt_first == info_q[head_q[i].slot].pkt_first) &&
          (head_q[i].meta.pkt_last == info_q[head_q[i].slot].pkt_last) &&
          (head_q[i].meta.desc_last == info_q[head_q[i].slot].desc_last) &&
          (head_q[i].wbeats == (cut[head_q[i].slot] ? chk_lead(
        wm_q[head_q[i].slot]
    ) : '0)) && (!cut[head_q[i].slot] || (chk_lead(
        wm_q[head_q[i].slot]
    ) == chk_lead(
        chk_wm_q[head_q[i].slot]
    ))))))
    else
      $error(
          "ut_lbuf: head register %0d differs from the slot table's head of channel %0d",
          i,
          hchk_chan_q[i]
      );

    a_read_head_reg :
    assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid[i] |-> head_q[i].present && (head_q[i].slot == rd[i].slot) &&
                      (head_q[i].ready || ((BEAT_W + 1)'(rd[i].beat) < head_q[i].wbeats)))
    else $error("ut_lbuf: consumer %0d reads a slot other than its registered head", i);

    a_pop_present :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pop_valid[i] && !chan_drain[pop_chan[i]]) |->
        ((ccnt_q[pop_chan[i]] != '0) && rdy_q[chead_q[pop_chan[i]]] &&
         (info_q[chead_q[pop_chan[i]]].copy == is_cp)))
    else
      $error("ut_lbuf: consumer %0d pops a channel with no present, ready head slot of its own", i);

    a_drain_pop_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pop_do[i] && drain_do) |-> (pop_slot[i] != drain_slot))
    else $error("ut_lbuf: a pop of consumer %0d and the drain free the same slot", i);
  end

  for (genvar i = 0; i < CONS; i++) begin : g_pop_i
    for (genvar j = i + 1; j < CONS; j++) begin : g_pop_j
      a_pops_differ :
      assert property (@(posedge clk) disable iff (!rst_n)
        (pop_valid[i] && pop_valid[j]) |-> (pop_chan[i] != pop_chan[j]))
      else $error("ut_lbuf: consumers %0d and %0d pop channel %0d", i, j, pop_chan[i]);
    end
  end

  // The two copy lanes pop only with a last read and never read in one cycle: their pops
  // share the free list's copy port (a pop of a draining channel is ignored, frees nothing).
  a_copy_pops_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(pop_do[CONS_CP] && pop_do[CONS_CL]))
  else $error("ut_lbuf: both copy lanes free a slot in one cycle");

  // Rotation of each channel's landed beats: the bank after the previous landed beat.
  logic [NUM_CH-1:0]             landed_q;
  logic [NUM_CH-1:0][BANK_W-1:0] last_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      landed_q    <= '0;
      last_bank_q <= '0;
    end else if (land_valid) begin
      landed_q[land_chan]    <= 1'b1;
      last_bank_q[land_chan] <= land_bank;
    end
  end

  a_land_rotation :
  assert property (@(posedge clk) disable iff (!rst_n)
    (land_valid && landed_q[land_chan]) |-> (land_bank == last_bank_q[land_chan] + 1'b1))
  else $error("ut_lbuf: landing beat of channel %0d out of bank rotation", land_chan);

  a_land_slot :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> (lcnt_q[land_chan] != '0))
  else $error("ut_lbuf: R beat of a channel with no landing slot");

  a_cancel_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    cancel_valid |-> (chan_drain[cancel_chan] && (lcnt_q[cancel_chan] != '0) &&
                      (lbeat_q[cancel_chan] == '0) && (wcnt_q[x_slot] == '0) &&
                      !(land_valid && (land_chan == cancel_chan))))
  else $error("ut_lbuf: cancel of a slot that is landing, absent, or of a channel not draining");

  for (genvar s = 0; s < LBUF_SLOTS; s++) begin : g_slot_err
    a_err_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
      (err_q[s] != ERR_OK) ? (NBEATS_W'(ebeat_q[s]) < nb_q[s]) : (ebeat_q[s] == '0))
    else $error("ut_lbuf: slot %0d: failing-beat index beyond its beats, or set without a code", s);
  end

  a_alloc_beats :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> (int'(a_nb) <= BURST_BEATS))
  else $error("ut_lbuf: allocated burst longer than a slot");

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) held_sum + int'(free_cnt) == LBUF_SLOTS)
  else $error("ut_lbuf: slots in lists and free list do not add up");

  a_drain_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      drain_grant
  ) && (drain_do == (drain_grant != '0)))
  else $error("ut_lbuf: drain grant not one-hot");

  // Held slots of the pools are the slots of the consume lists; with the free list's
  // slots they are every slot, so the pools' free counts add up to the free list's count.
  a_pools_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pool_held_sum == held_sum) && (pool_held_sum + int'(free_cnt) == LBUF_SLOTS))
  else $error("ut_lbuf: pool counts, slot lists and free list do not add up");

  a_status :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(sched_slots.free_lat) <= LAT_SLOTS) &&
    (int'(sched_slots.free_bulk) <= LBUF_EG_SLOTS) &&
    (int'(sched_slots.free_copy) <= LBUF_CP_SLOTS) &&
    (int'(sched_slots.free_lend) <= LBUF_LEND_SLOTS) &&
    (sched_slots.free_lend <= sched_slots.free_copy) &&
    (int'(sched_slots.free_bulk) + int'(sched_slots.free_lat) + int'(sched_slots.free_copy)
     <= LBUF_SLOTS))
  else $error("ut_lbuf: scheduler status out of range");

endmodule

bind ut_lbuf_slots ut_lbuf_slots_chk u_lbuf_slots_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .chan_drain  (chan_drain),
    .alloc_valid (alloc_valid),
    .a_nb        (a_nb),
    .land_valid  (land_valid),
    .land_chan   (land_chan),
    .land_bank   (land_bank),
    .cancel_valid(cancel_valid),
    .cancel_chan (cancel_chan),
    .x_slot      (x_slot),
    .wcnt_q      (wcnt_q),
    .lbeat_q     (lbeat_q),
    .rd_valid    (rd_valid),
    .rd          (rd),
    .head_chan   (head_chan),
    .head_q      (head),
    .head_rot_q  (head_rot_q),
    .rot_q       (rot_q),
    .err_q       (err_q),
    .ebeat_q     (ebeat_q),
    .pop_valid   (pop_valid),
    .pop_chan    (pop_chan),
    .pop_do      (pop_do),
    .pop_slot    (pop_slot),
    .drain_do    (drain_do),
    .drain_slot  (drain_slot),
    .drain_grant (drain_grant),
    .info_q      (info_q),
    .nb_q        (nb_q),
    .rdy_q       (rdy_q),
    .chead_q     (chead_q),
    .ccnt_q      (ccnt_q),
    .lcnt_q      (lcnt_q),
    .wm_q        (wm_q),
    .alloc_slot  (alloc_slot),
    .wr_done     (wr_done),
    .wr_done_word(wr_done_word),
    .free_cnt    (free_cnt),
    .held_q      (pool_held),
    .sched_slots (sched_slots)
);
