// ut_lbuf_slots: slot table of the landing buffer.
// Free list (ut_lbuf_free), per-slot metadata, pool charge, first failing code and beat, bank
// rotation, beat count, written-beat count and mask, ready bit, and per channel two in-order
// lists over next-pointer arrays: the consume list (every slot, allocation order) and the
// landing list (non-null slots, with the beat counter). Pointers only, no search.
// Allocation: the free-list head is linked at the channel's tails in the cycle of
// alloc_valid and charged to a pool. Landing: land_bank and land_word (from flops, per
// channel) address the arriving beat. Ready: the cycle after the last beat is written (a
// null slot the cycle after allocation); a head shows its leading written beats (wbeats),
// 0 for a bulk copy slot. Heads: one register per consumer (egress, bulk and latency copy
// lane), the head slot of its head_chan as the table will be in the next cycle, with the
// bank rotation. cp_rd_en (a register with the latency lane's head) lets the bulk copy
// lane read only while that head has no beat in the array. The copy lanes pop only with a
// last read, so one free port serves both. Pops of a draining channel are ignored; its
// ready head slots are freed here, one per cycle (round robin), beside the consumers' pops.
// Cancel: the named channel's next landing slot gets no beats (cancelled by a drain); it
// leaves the landing list as if its last beat had landed and is ready, empty, the next
// cycle. Pool charges and the scheduler status are counted in ut_lbuf_pool.
module ut_lbuf_slots
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic         [    NUM_CH-1:0]               chan_drain,
    // allocation
    input  logic                                        alloc_valid,
    input  slot_meta_t                                  alloc_meta,
    output logic         [    SLOT_W-1:0]               alloc_slot,
    // landing beat
    input  logic                                        land_valid,
    input  logic         [      CH_W-1:0]               land_chan,
    input  logic         [           1:0]               land_resp,
    output logic         [    BANK_W-1:0]               land_bank,
    output logic         [    WORD_W-1:0]               land_word,
    // cancelled landing slot (the channel's next landing slot)
    input  logic                                        cancel_valid,
    input  logic         [      CH_W-1:0]               cancel_chan,
    // writes performed in the bank array in this cycle
    input  logic         [LBUF_BANKS-1:0]               wr_done,
    input  logic         [LBUF_BANKS-1:0][  WORD_W-1:0] wr_done_word,
    // consumers (index CONS_EG: egress packer, CONS_CP: bulk copy lane, CONS_CL: latency
    // copy lane)
    input  logic         [      CONS-1:0][    CH_W-1:0] head_chan,
    output slot_head_t   [      CONS-1:0]               head,
    input  logic         [      CONS-1:0]               rd_valid,
    input  lbuf_rd_t     [      CONS-1:0]               rd,
    output logic         [      CONS-1:0][  BANK_W-1:0] rd_bank,
    output logic         [      CONS-1:0][  WORD_W-1:0] rd_word,
    input  logic         [      CONS-1:0]               pop_valid,
    input  logic         [      CONS-1:0][    CH_W-1:0] pop_chan,
    output logic                                        cp_rd_en,      // bulk copy lane may read
    // head marks of the packet orders (registered, as shown to the scheduler)
    input  logic         [    NUM_CH-1:0]               mark_bulk,     // bulk egress order head
    input  logic         [    NUM_CH-1:0]               mark_lat,      // latency order head
    // status
    input  logic         [      SLOT_W:0]               room_eg,       // egress orders' room
    input  logic         [      SLOT_W:0]               room_cp,       // copy order's room
    output slot_status_t                                sched_slots,
    output logic         [    NUM_CH-1:0][CREDIT_W-1:0] sched_held,
    output logic         [    NUM_CH-1:0]               list_busy
);

  localparam logic [CREDIT_W-1:0] ONE_SLOT = CREDIT_W'(1);

  // ---------------------------------------------------------------- per-slot state
  slot_info_t [LBUF_SLOTS-1:0] info_q;  // metadata without the code
  logic [LBUF_SLOTS-1:0][BANK_W-1:0] rot_q;  // bank of beat 0
  logic [LBUF_SLOTS-1:0][NBEATS_W-1:0] nb_q;  // beats of the burst
  logic [LBUF_SLOTS-1:0][SLOT_W-1:0] cnext_q;  // consume-list successor
  logic [LBUF_SLOTS-1:0][SLOT_W-1:0] lnext_q;  // landing-list successor
  err_e [LBUF_SLOTS-1:0] err_q;  // first failing response
  logic [LBUF_SLOTS-1:0][BEAT_W-1:0] ebeat_q;  // beat of the first failing response
  logic [LBUF_SLOTS-1:0][NBEATS_W-1:0] wcnt_q;  // beats written to the array
  logic [LBUF_SLOTS-1:0] rdy_q;  // every beat is in the array
  logic [LBUF_SLOTS-1:0] rdy_nx;  // next-state ready bit
  logic [LBUF_SLOTS-1:0][BURST_BEATS-1:0] wm_q;  // beats written to the array
  logic [LBUF_SLOTS-1:0][BURST_BEATS-1:0] wm_nx;  // next-state written-beat mask
  err_e [LBUF_SLOTS-1:0] err_nx;  // next-state code
  logic [LBUF_SLOTS-1:0][BEAT_W-1:0] ebeat_nx;  // next-state failing beat
  pool_e [LBUF_SLOTS-1:0] pool_q;  // pool the slot is charged to

  // ---------------------------------------------------------------- per-channel state
  logic [NUM_CH-1:0][SLOT_W-1:0] chead_q;  // consume list: head (next to consume)
  logic [NUM_CH-1:0][SLOT_W-1:0] ctail_q;
  logic [NUM_CH-1:0][CREDIT_W-1:0] ccnt_q;  // slots in the consume list
  logic [NUM_CH-1:0][SLOT_W-1:0] lhead_q;  // landing list: the slot landing next
  logic [NUM_CH-1:0][SLOT_W-1:0] ltail_q;
  logic [NUM_CH-1:0][CREDIT_W-1:0] lcnt_q;  // slots in the landing list
  logic [NUM_CH-1:0][BEAT_W-1:0] lbeat_q;  // beat of the landing slot that lands next
  logic [NUM_CH-1:0][BANK_W-1:0] lbank_q;  // its bank
  logic [NUM_CH-1:0][NBEATS_W-1:0] lnb_q;  // beats of the landing slot
  logic [NUM_CH-1:0][BANK_W-1:0] phase_q;  // bank after the last allocated beat

  // ---------------------------------------------------------------- free list
  logic [CONS-1:0] pop_do;
  logic [CONS-1:0][SLOT_W-1:0] pop_slot;
  logic drain_do;
  logic [SLOT_W-1:0] drain_slot;
  logic cp_pop_do;  // a copy lane frees a slot
  logic [SLOT_W-1:0] cp_pop_slot;
  logic [FREE_CNT_W-1:0] free_cnt;

  ut_lbuf_free u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (alloc_valid),
      .head        (alloc_slot),
      .free_a_valid(pop_do[CONS_EG]),
      .free_a_slot (pop_slot[CONS_EG]),
      .free_b_valid(cp_pop_do),
      .free_b_slot (cp_pop_slot),
      .free_c_valid(drain_do),
      .free_c_slot (drain_slot),
      .count       (free_cnt)
  );

  // ---------------------------------------------------------------- allocation
  logic       [    CH_W-1:0] a_chan;
  logic       [NBEATS_W-1:0] a_nb;
  logic       [  BANK_W-1:0] a_rot;
  slot_info_t                a_info;
  pool_e                     a_pool;  // pool the slot is charged to (ut_lbuf_pool)

  always_comb begin
    a_chan            = alloc_meta.chan;
    a_nb              = slot_beats(alloc_meta.first_lane, alloc_meta.bytes);
    a_rot             = phase_q[a_chan];
    a_info.chan       = alloc_meta.chan;
    a_info.first_lane = alloc_meta.first_lane;
    a_info.bytes      = alloc_meta.bytes;
    a_info.fixed      = alloc_meta.fixed;
    a_info.lat        = alloc_meta.lat;
    a_info.copy       = alloc_meta.copy;
    a_info.pkt_first  = alloc_meta.pkt_first;
    a_info.pkt_last   = alloc_meta.pkt_last;
    a_info.desc_last  = alloc_meta.desc_last;
  end

  // The code and its beat are filled in as the beats land; the read engine allocates with
  // ERR_OK.
  // verilator lint_off UNUSEDSIGNAL
  logic [ERR_W+BEAT_W-1:0] unused_alloc_err;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_alloc_err = {alloc_meta.err, alloc_meta.err_beat};

  // ---------------------------------------------------------------- landing beat
  logic [SLOT_W-1:0] l_slot;
  logic [BEAT_W-1:0] l_beat;
  logic              l_last;  // the last beat of the landing slot
  logic [SLOT_W-1:0] l_next;
  err_e              l_err;

  always_comb begin
    l_slot    = lhead_q[land_chan];
    l_beat    = lbeat_q[land_chan];
    l_last    = ((NBEATS_W'(l_beat) + NBEATS_W'(1)) == lnb_q[land_chan]);
    l_next    = lnext_q[l_slot];
    l_err     = resp_err(land_resp);
    land_bank = lbank_q[land_chan];
    land_word = slot_word(l_slot, l_beat);
  end

  // ---------------------------------------------------------------- cancelled slot
  // The read engine cancels only while the channel has no burst outstanding and no beat
  // in its landing register, so no landing beat of the channel meets a cancel and the
  // named slot has no beat written yet.
  logic [SLOT_W-1:0] x_slot;
  logic [SLOT_W-1:0] x_next;

  assign x_slot = lhead_q[cancel_chan];
  assign x_next = lnext_q[x_slot];

  // ---------------------------------------------------------------- consumer pops
  // The consumers never pop one channel (a channel has one direction and one class;
  // asserted). The two copy lanes pop only with the read of a slot's last beat, and they
  // never read in one cycle, so their pops share one free port (asserted).
  logic [CONS-1:0][SLOT_W-1:0] pop_next;

  always_comb begin
    for (int i = 0; i < CONS; i++) begin
      pop_slot[i] = chead_q[pop_chan[i]];
      pop_next[i] = cnext_q[pop_slot[i]];
      pop_do[i]   = pop_valid[i] && !chan_drain[pop_chan[i]] && (ccnt_q[pop_chan[i]] != '0);
    end
    cp_pop_do   = pop_do[CONS_CP] || pop_do[CONS_CL];
    cp_pop_slot = pop_do[CONS_CL] ? pop_slot[CONS_CL] : pop_slot[CONS_CP];
  end

  // ---------------------------------------------------------------- drain free
  // A draining channel's head slot is freed once it is ready (for a slot still landing:
  // in the cycle after its last beat is written).
  logic [NUM_CH-1:0] drain_req;
  logic [NUM_CH-1:0] drain_grant;
  logic [  CH_W-1:0] drain_chan;
  logic [SLOT_W-1:0] drain_next;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      drain_req[c] = chan_drain[c] && (ccnt_q[c] != '0) && rdy_q[chead_q[c]];
    end
  end

  ut_rr_arb #(
      .N(NUM_CH)
  ) u_drain_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (drain_req),
      .advance    (drain_do),
      .grant_valid(drain_do),
      .grant      (drain_grant),
      .grant_idx  (drain_chan)
  );

  always_comb begin
    drain_slot = chead_q[drain_chan];
    drain_next = cnext_q[drain_slot];
  end

  // ---------------------------------------------------------------- per-channel lists
  // Consume list: one append (allocation) and one removal (a pop of either consumer or a
  // drain free) per cycle and channel; the pops and the drain free of a cycle never name
  // the same channel. Landing list: one
  // append and one advance (last beat landed, or the slot cancelled). When a list of one
  // slot loses it in the cycle a slot is appended, the appended slot becomes the head.
  logic              cn_we;  // write the consume-list successor of the tail
  logic [SLOT_W-1:0] cn_addr;
  logic              ln_we;  // write the landing-list successor of the tail
  logic [SLOT_W-1:0] ln_addr;
  logic [NUM_CH-1:0] c_keep;  // the channel's consume list keeps a slot this cycle
  logic [NUM_CH-1:0] l_keep;  // the channel's landing list keeps a slot this cycle

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                add;
    logic                rm_pop_eg;
    logic                rm_pop_cp;
    logic                rm_pop_cl;
    logic                rm_drain;
    logic                rm;
    logic [  SLOT_W-1:0] rm_next;
    logic                ladd;
    logic                lput;
    logic                lcan;
    logic                ladv;
    logic [  SLOT_W-1:0] ladv_next;  // successor of the slot leaving the landing list
    logic [CREDIT_W-1:0] ccnt_d;
    logic [  SLOT_W-1:0] chead_d;
    logic [CREDIT_W-1:0] lcnt_d;
    logic [  SLOT_W-1:0] lhead_d;
    logic [  BEAT_W-1:0] lbeat_d;
    logic [  BANK_W-1:0] lbank_d;
    logic [NBEATS_W-1:0] lnb_d;
    logic [  BANK_W-1:0] phase_d;

    always_comb begin
      add       = alloc_valid && (a_chan == CH_W'(c));
      rm_pop_eg = pop_do[CONS_EG] && (pop_chan[CONS_EG] == CH_W'(c));
      rm_pop_cp = pop_do[CONS_CP] && (pop_chan[CONS_CP] == CH_W'(c));
      rm_pop_cl = pop_do[CONS_CL] && (pop_chan[CONS_CL] == CH_W'(c));
      rm_drain  = drain_grant[c];
      rm        = rm_pop_eg || rm_pop_cp || rm_pop_cl || rm_drain;
      rm_next   = drain_next;
      if (rm_pop_eg) rm_next = pop_next[CONS_EG];
      else if (rm_pop_cp) rm_next = pop_next[CONS_CP];
      else if (rm_pop_cl) rm_next = pop_next[CONS_CL];
      ladd      = add && (a_nb != '0);
      lput      = land_valid && (land_chan == CH_W'(c));
      lcan      = cancel_valid && (cancel_chan == CH_W'(c));
      ladv      = (lput && l_last) || lcan;
      ladv_next = lcan ? x_next : l_next;
      c_keep[c] = !(rm && (ccnt_q[c] == ONE_SLOT)) && (ccnt_q[c] != '0);
      l_keep[c] = !(ladv && (lcnt_q[c] == ONE_SLOT)) && (lcnt_q[c] != '0);
    end

    // Bank phase: the beats of every slot allocated, less those of the cancelled slots.
    // A cancelled slot gets no beats, so the channel's landed beats, counted across its
    // slots, keep visiting the banks in strict rotation through a drain (the premise of
    // the write-queue bound; asserted in the checker). Cancels come only while the
    // channel has no burst outstanding, and every slot allocated after the first cancel of
    // a drain is cancelled too, so the phase is the bank after the last landed beat once the
    // drain has cancelled its last slot.
    always_comb begin
      phase_d = phase_q[c];
      if (add) phase_d = phase_d + a_nb[BANK_W-1:0];
      if (lcan) phase_d = phase_d - nb_q[x_slot][BANK_W-1:0];
    end

    // consume list
    always_comb begin
      ccnt_d  = ccnt_q[c] + CREDIT_W'(add) - CREDIT_W'(rm);
      chead_d = chead_q[c];
      if (rm) begin
        chead_d = (ccnt_q[c] == ONE_SLOT) ? alloc_slot : rm_next;
      end else if (ccnt_q[c] == '0) begin
        chead_d = alloc_slot;
      end
    end

    // landing list
    always_comb begin
      lcnt_d  = lcnt_q[c] + CREDIT_W'(ladd) - CREDIT_W'(ladv);
      lhead_d = lhead_q[c];
      lbeat_d = lbeat_q[c];
      lbank_d = lbank_q[c];
      lnb_d   = lnb_q[c];
      if (ladv) begin
        lbeat_d = '0;
        if (lcnt_q[c] == ONE_SLOT) begin
          lhead_d = alloc_slot;
          lbank_d = a_rot;
          lnb_d   = a_nb;
        end else begin
          lhead_d = ladv_next;
          lbank_d = rot_q[ladv_next];
          lnb_d   = nb_q[ladv_next];
        end
      end else if (lput) begin
        lbeat_d = lbeat_q[c] + 1'b1;
        lbank_d = lbank_q[c] + 1'b1;
      end else if (lcnt_q[c] == '0) begin
        lhead_d = alloc_slot;
        lbank_d = a_rot;
        lnb_d   = a_nb;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chead_q[c] <= '0;
        ctail_q[c] <= '0;
        ccnt_q[c]  <= '0;
        lhead_q[c] <= '0;
        ltail_q[c] <= '0;
        lcnt_q[c]  <= '0;
        lbeat_q[c] <= '0;
        lbank_q[c] <= '0;
        lnb_q[c]   <= '0;
        phase_q[c] <= '0;
      end else begin
        chead_q[c] <= chead_d;
        ccnt_q[c]  <= ccnt_d;
        lhead_q[c] <= lhead_d;
        lcnt_q[c]  <= lcnt_d;
        lbeat_q[c] <= lbeat_d;
        lbank_q[c] <= lbank_d;
        lnb_q[c]   <= lnb_d;
        if (add) ctail_q[c] <= alloc_slot;
        phase_q[c] <= phase_d;
        if (ladd) ltail_q[c] <= alloc_slot;
      end
    end
  end

  // Successor writes: only the allocating channel appends, to a list that keeps a slot.
  always_comb begin
    cn_we   = alloc_valid && c_keep[a_chan];
    cn_addr = ctail_q[a_chan];
    ln_we   = alloc_valid && (a_nb != '0) && l_keep[a_chan];
    ln_addr = ltail_q[a_chan];
  end

  // ---------------------------------------------------------------- per-slot updates
  for (genvar s = 0; s < LBUF_SLOTS; s++) begin : g_slot
    logic                   alloc_s;
    logic                   land_s;
    logic                   cancel_s;
    logic [   NBEATS_W-1:0] inc;
    logic [BURST_BEATS-1:0] wm_set;  // beats of this slot written in this cycle
    logic [   NBEATS_W-1:0] wcnt_d;
    logic                   rdy_d;
    err_e                   err_d;
    logic [     BEAT_W-1:0] ebeat_d;

    assign alloc_s  = alloc_valid && (alloc_slot == SLOT_W'(s));
    assign land_s   = land_valid && (l_slot == SLOT_W'(s));
    assign cancel_s = cancel_valid && (x_slot == SLOT_W'(s));

    // Writes of this slot performed in this cycle, one per bank at most.
    // The beat of a write: its row in the slot (the word's low bits) and its bank less the
    // slot's rotation.
    always_comb begin
      inc    = '0;
      wm_set = '0;
      for (int k = 0; k < LBUF_BANKS; k++) begin
        if (wr_done[k] && (word_slot(wr_done_word[k]) == SLOT_W'(s))) begin
          inc                                                     = inc + 1'b1;
          wm_set[word_beat(wr_done_word[k], BANK_W'(k)-rot_q[s])] = 1'b1;
        end
      end
    end

    assign wm_nx[s] = alloc_s ? '0 : (wm_q[s] | wm_set);

    always_comb begin
      wcnt_d = alloc_s ? '0 : wcnt_q[s] + inc;
      rdy_d  = rdy_q[s];
      if (alloc_s) begin
        rdy_d = (a_nb == '0);
      end else if (((inc != '0) && (wcnt_d == nb_q[s])) || cancel_s) begin
        rdy_d = 1'b1;
      end
    end

    // The first beat with a response other than OKAY decides the code; its beat index
    // (the landing beat counter) is kept with it, so the copy packer can give the code to
    // that beat's bytes and the later ones only.
    always_comb begin
      err_d   = err_q[s];
      ebeat_d = ebeat_q[s];
      if (alloc_s) begin
        err_d   = ERR_OK;
        ebeat_d = '0;
      end else if (land_s && (err_q[s] == ERR_OK) && (l_err != ERR_OK)) begin
        err_d   = l_err;
        ebeat_d = l_beat;
      end
    end

    assign rdy_nx[s]   = rdy_d;
    assign err_nx[s]   = err_d;
    assign ebeat_nx[s] = ebeat_d;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wcnt_q[s]  <= '0;
        wm_q[s]    <= '0;
        rdy_q[s]   <= 1'b0;
        err_q[s]   <= ERR_OK;
        ebeat_q[s] <= '0;
      end else begin
        wcnt_q[s]  <= wcnt_d;
        wm_q[s]    <= wm_nx[s];
        rdy_q[s]   <= rdy_d;
        err_q[s]   <= err_d;
        ebeat_q[s] <= ebeat_d;
      end
    end

    // Datapath fields: written at allocation or at the append of a successor.
    always_ff @(posedge clk) begin
      if (alloc_s) begin
        info_q[s] <= a_info;
        rot_q[s]  <= a_rot;
        nb_q[s]   <= a_nb;
      end
    end

    // The pool charge is control state: it returns the slot to its pool when freed.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pool_q[s] <= POOL_EG;
      end else if (alloc_s) begin
        pool_q[s] <= a_pool;
      end
    end

    always_ff @(posedge clk) begin
      if (cn_we && (cn_addr == SLOT_W'(s))) cnext_q[s] <= alloc_slot;
    end

    always_ff @(posedge clk) begin
      if (ln_we && (ln_addr == SLOT_W'(s))) lnext_q[s] <= alloc_slot;
    end
  end

  // ---------------------------------------------------------------- consumer head registers
  // head[i] is a register: the head slot of head_chan[i] (consumer i's channel of the next
  // cycle) as it is after this cycle's allocation, pops, drain free, landing and writes,
  // so it equals a look-up of the table in the next cycle. The candidates (current head,
  // its successor, the slot allocated now) are looked up from flops; this cycle's removal
  // (a pop or drain free of head_chan[i]) only selects among them.
  logic       [CONS-1:0][BANK_W-1:0] head_rot_q;  // bank rotation of each head slot
  slot_head_t [CONS-1:0]             head_nx;  // next-state head registers

  // Leading ones of a written-beat mask: the beats read may go up to, in beat order.
  function automatic logic [BEAT_W:0] lead_ones(logic [BURST_BEATS-1:0] m);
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

  for (genvar i = 0; i < CONS; i++) begin : g_head
    logic                    h_add;  // head_chan allocates in this cycle
    logic                    h_rm;  // head_chan loses its head in this cycle
    logic       [  CH_W-1:0] h_chan;
    logic       [SLOT_W-1:0] h_cur;
    logic       [SLOT_W-1:0] h_succ;
    logic       [SLOT_W-1:0] h_pick;  // cur or succ
    logic                    h_take_new;  // the head is the slot allocated now
    logic                    h_cut;  // the head is read as it lands: not a bulk copy slot
    slot_head_t              head_d;

    always_comb begin
      h_chan = head_chan[i];
      h_cur  = chead_q[h_chan];
      h_succ = cnext_q[h_cur];
      h_add  = alloc_valid && (a_chan == h_chan);
      h_rm   = drain_do && (drain_chan == h_chan);
      for (int j = 0; j < CONS; j++) begin
        h_rm = h_rm || (pop_do[j] && (pop_chan[j] == h_chan));
      end
      h_pick     = h_rm ? h_succ : h_cur;
      h_cut      = info_q[h_pick].lat || !info_q[h_pick].copy;
      // empty list, or its only slot leaves: the slot allocated now (if any) is the head
      h_take_new = (ccnt_q[h_chan] == '0) || (h_rm && (ccnt_q[h_chan] == ONE_SLOT));
      head_d     = '0;
      if (h_take_new) begin
        head_d.present         = h_add;
        head_d.ready           = (a_nb == '0);
        head_d.slot            = alloc_slot;
        head_d.meta.chan       = a_info.chan;
        head_d.meta.first_lane = a_info.first_lane;
        head_d.meta.bytes      = a_info.bytes;
        head_d.meta.fixed      = a_info.fixed;
        head_d.meta.lat        = a_info.lat;
        head_d.meta.copy       = a_info.copy;
        head_d.meta.pkt_first  = a_info.pkt_first;
        head_d.meta.pkt_last   = a_info.pkt_last;
        head_d.meta.desc_last  = a_info.desc_last;
        head_d.meta.err        = ERR_OK;
        head_d.meta.err_beat   = '0;
        head_d.rot             = a_rot;
        head_d.wbeats          = '0;
      end else begin
        head_d.present         = 1'b1;
        head_d.ready           = rdy_nx[h_pick];
        head_d.slot            = h_pick;
        head_d.meta.chan       = info_q[h_pick].chan;
        head_d.meta.first_lane = info_q[h_pick].first_lane;
        head_d.meta.bytes      = info_q[h_pick].bytes;
        head_d.meta.fixed      = info_q[h_pick].fixed;
        head_d.meta.lat        = info_q[h_pick].lat;
        head_d.meta.copy       = info_q[h_pick].copy;
        head_d.meta.pkt_first  = info_q[h_pick].pkt_first;
        head_d.meta.pkt_last   = info_q[h_pick].pkt_last;
        head_d.meta.desc_last  = info_q[h_pick].desc_last;
        head_d.meta.err        = err_nx[h_pick];
        head_d.meta.err_beat   = ebeat_nx[h_pick];
        head_d.rot             = rot_q[h_pick];
        head_d.wbeats          = h_cut ? lead_ones(wm_nx[h_pick]) : '0;
      end
    end

    assign head_nx[i] = head_d;

    // present and ready are control state; the rest is qualified by present.
    logic                    head_present_q;
    logic                    head_ready_q;
    logic       [  BEAT_W:0] head_wbeats_q;
    logic       [SLOT_W-1:0] head_slot_q;
    slot_meta_t              head_meta_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_present_q <= 1'b0;
        head_ready_q   <= 1'b0;
        head_wbeats_q  <= '0;
      end else begin
        head_present_q <= head_d.present;
        head_ready_q   <= head_d.ready;
        head_wbeats_q  <= head_d.wbeats;
      end
    end

    always_ff @(posedge clk) begin
      head_slot_q   <= head_d.slot;
      head_meta_q   <= head_d.meta;
      head_rot_q[i] <= head_d.rot;
    end

    always_comb begin
      head[i].present = head_present_q;
      head[i].ready   = head_ready_q;
      head[i].slot    = head_slot_q;
      head[i].meta    = head_meta_q;
      head[i].rot     = head_rot_q[i];
      head[i].wbeats  = head_wbeats_q;
    end

    // Read address of a consumer read: reads are of the head slot (asserted), so its
    // rotation comes from the head register. The bank is the consumer's phase (the array
    // selects the bank by the phase); rd_bank is compared with it in the checker.
    always_comb begin
      rd_bank[i] = BANK_W'(rd[i].beat) + head_rot_q[i];
      rd_word[i] = slot_word(rd[i].slot, rd[i].beat);
    end
  end

  // Lane arbitration of the copy phase, latency lane first: the bulk lane may read in the
  // next cycle unless the latency lane's head then shows a latency copy slot with a beat in
  // the array (the latency lane reads only such beats). Registered from the head's next
  // state, so it is a flop, equal to a function of the latency lane's head register.
  logic cp_rd_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_rd_en_q <= 1'b1;
    end else begin
      cp_rd_en_q <= !(head_nx[CONS_CL].present && head_nx[CONS_CL].meta.copy &&
                      head_nx[CONS_CL].meta.lat && (head_nx[CONS_CL].wbeats != '0));
    end
  end

  assign cp_rd_en = cp_rd_en_q;

  // rd_valid only qualifies the reads in the banks.
  // verilator lint_off UNUSEDSIGNAL
  logic [CONS-1:0] unused_rd_valid;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_rd_valid = rd_valid;

  // ---------------------------------------------------------------- pools
  // Slot accounting by count: the charge of each allocation, the slots held per charge and
  // the scheduler status (ut_lbuf_pool). A freed slot's charge is a look-up by the freed
  // slot index, which the pop or drain free already has.
  logic [CHARGES-1:0][SLOT_W:0] pool_held;  // slots held per charge (checkers)

  ut_lbuf_pool u_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_chan (a_chan),
      .alloc_lat  (alloc_meta.lat),
      .alloc_copy (alloc_meta.copy),
      .alloc_pool (a_pool),
      .mark_bulk  (mark_bulk),
      .mark_lat   (mark_lat),
      .free_valid ({drain_do, cp_pop_do, pop_do[CONS_EG]}),
      .free_pool  ({pool_q[drain_slot], pool_q[cp_pop_slot], pool_q[pop_slot[CONS_EG]]}),
      .room_eg    (room_eg),
      .room_cp    (room_cp),
      .sched_slots(sched_slots),
      .held       (pool_held)
  );

  assign sched_held = ccnt_q;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      list_busy[c] = (ccnt_q[c] != '0);
    end
  end

  // free_cnt is read by the checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic [FREE_CNT_W-1:0] unused_free_cnt;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_free_cnt = free_cnt;

endmodule
