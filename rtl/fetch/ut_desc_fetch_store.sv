// ut_desc_fetch_store: prefetch store, chain hold and offers of the descriptor fetcher. The store
// is one ring of PREFETCH descriptors per channel in a ut_ram_1r1w (address {channel, entry}); per
// channel head, tail, count, the number of stored EOP descriptors and the EOP bit of each entry are
// flops (the chain hold counts these bits, not a poisoned word's). Kept descriptors are written in
// cycle 1 unless the bypass offer of that cycle is accepted. Offers: bypass when the channel's
// store is empty (decided in cycle 0 with seq_fetch_ready, offered from the assembly context in
// cycle 1), otherwise select (latency class first, round-robin) a ready channel whose head may be
// released, read the RAM (cycle S), load the output register (S+1, if the channel is still ready)
// and offer it (S+2); one offer per cycle across channels. Every offer lasts one cycle, from flops:
// one not accepted is withdrawn and its descriptor stays in the store. Hold until last-of-chain for
// MM2S: the head is released only while an EOP descriptor is stored or the chain is broken
// (CHAIN_LENGTH: the store full of one open chain; CHAIN_TIMEOUT: the partial-chain timer expired);
// a broken chain's descriptors up to and including its EOP descriptor carry that code. A drain or
// ring reset empties the channel's store and drops the descriptor kept then unless the bypass takes
// it; the break ends at a ring reset or when its EOP descriptor is accepted or dropped.
// ECC (memory ECC_M_DESC): the RAM word carries SEC-DED check bits (ut_ram_1r1w_ecc), decoded in
// S+1 before the output register (no added cycle). A poisoned word is offered as a descriptor with
// the early code ERR_ECC_UNCORR, SOP and EOP set and every field zero but chan, index and phase,
// which come from flops (the channel of the read, the per-channel ring index and phase of the store
// head); its acceptance raises the ECC halt of its channel (registered).
module ut_desc_fetch_store
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // configuration and control: dir and lat_class of the configuration are read
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t [ NUM_CH-1:0]            regs_all_cfg,
    input  chan_cmd_t [ NUM_CH-1:0]            ctl_all_cmd,
    input  cmp_t                               asm_store_cmp_d,     // completion, cycle 0
    // verilator lint_on UNUSEDSIGNAL
    input  logic                               chain_on,            // chain timeout not 0
    input  logic      [TIMER_W-1:0]            chain_last,          // chain timeout - 1, in ticks
    input  logic                               tick,                // one cycle in 16
    // assembly: valid, kind and chan of the cycle-1 completion are read
    // verilator lint_off UNUSEDSIGNAL
    input  cmp_t                               asm_store_cmp_q,     // completion, cycle 1
    // verilator lint_on UNUSEDSIGNAL
    input  desc_t                              asm_store_desc,      // its descriptor, cycle 1
    // descriptors to the sequencer
    output logic                               fetch_seq_valid,
    output desc_t                              fetch_seq_desc,
    input  logic      [ NUM_CH-1:0]            seq_fetch_ready,
    // status
    output logic      [ NUM_CH-1:0][OCC_W-1:0] store_cnt,
    output logic      [ NUM_CH-1:0]            store_busy,
    output logic      [ NUM_CH-1:0]            store_chain_stall,
    // ECC injection and events (memory ECC_M_DESC)
    input  ecc_inj_t                           regs_store_ecc_inj,
    output ecc_evt_t                           store_regs_ecc_evt
);

  // ---------------------------------------------------------------- constants
  localparam int DESC_W = $bits(desc_t);
  localparam int RAM_AW = CH_W + PTR_W;
  localparam int RAM_D = NUM_CH * PF_SLOTS;
  localparam logic [OCC_W-1:0] PF_MAX = OCC_W'(PREFETCH);
  localparam logic [PTR_W-1:0] PTR_TOP = PTR_W'(PREFETCH - 1);

  if ($clog2(RAM_D) != RAM_AW) begin : g_chk_ram
    $fatal(1, "ut_desc_fetch_store: store address is {channel, entry}");
  end

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] p);
    return (p == PTR_TOP) ? '0 : p + PTR_W'(1);
  endfunction

  // The code of a broken chain replaces the descriptor's own code.
  function automatic desc_t with_break(desc_t d, brk_e b);
    desc_t r;
    r = d;
    if (b == BRK_TIMEOUT) r.err = ERR_CHAIN_TIMEOUT;
    if (b == BRK_LENGTH) r.err = ERR_CHAIN_LENGTH;
    return r;
  endfunction

  // ---------------------------------------------------------------- offer pipeline state
  logic             rd_valid_q;  // RAM read of the selected head in flight
  logic  [CH_W-1:0] rd_chan_q;
  logic             out_valid_q;  // output register offered
  desc_t            out_q;
  logic             byp_valid_q;  // assembly context offered (bypass)
  logic             out_acc;
  logic             byp_acc;
  logic             store_wr;
  logic             byp_d;
  logic  [CH_W-1:0] cmp_chan;
  logic  [CH_W-1:0] byp_chan;

  assign cmp_chan = asm_store_cmp_q.chan;
  assign byp_chan = asm_store_cmp_d.chan;
  assign out_acc = out_valid_q && seq_fetch_ready[out_q.chan];
  assign byp_acc = byp_valid_q && seq_fetch_ready[cmp_chan];
  assign store_wr = asm_store_cmp_q.valid && (asm_store_cmp_q.kind == CMP_KEEP) && !byp_acc
                 && !ctl_all_cmd[cmp_chan].drain && !ctl_all_cmd[cmp_chan].ring_reset;

  // ---------------------------------------------------------------- per channel
  logic [NUM_CH-1:0][   PTR_W-1:0] head_q;
  logic [NUM_CH-1:0][   PTR_W-1:0] tail_q;
  brk_e [NUM_CH-1:0]               brk_q;
  logic [NUM_CH-1:0]               release_ok;  // the head may be offered
  logic [NUM_CH-1:0]               inpipe;  // a descriptor of c is in the offer pipeline
  logic [NUM_CH-1:0]               sel_req;
  logic [NUM_CH-1:0]               lat_member;
  logic [NUM_CH-1:0][   IDX_W-1:0] hidx_q;  // ring index of the store head
  logic [NUM_CH-1:0]               hphase_q;  // its lap parity
  logic [NUM_CH-1:0][PF_SLOTS-1:0] eopf_q;  // EOP bit of each stored entry
  logic                            out_teop_q;  // EOP bit of the output register's entry

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic [  PTR_W-1:0] head_cq;
    logic [  PTR_W-1:0] tail_cq;
    logic [  OCC_W-1:0] cnt_cq;
    logic [  OCC_W-1:0] eop_cq;
    brk_e               brk_cq;
    logic [TIMER_W-1:0] ctimer_q;
    logic               stall_q;

    logic [  PTR_W-1:0] head_d;
    logic [  PTR_W-1:0] tail_d;
    logic [  OCC_W-1:0] cnt_d;
    logic [  OCC_W-1:0] eop_d;
    brk_e               brk_d;
    logic [TIMER_W-1:0] ctimer_d;

    logic               wr_c;
    logic               pop_c;
    logic               flush;
    logic               reset_ring;
    logic               mm2s;
    logic               hold_open;  // an open MM2S chain is held, not broken
    logic               len_full;  // the store is full of that chain
    logic               timer_run;
    logic               expire;
    logic               byp_c;  // the bypass offer of c is accepted
    logic               keep_eop;  // an EOP descriptor of c is kept in this cycle (cycle 1)
    logic               eop_taken;  // an EOP descriptor of c is accepted
    logic               eop_dropped;  // a flush drops an EOP descriptor of c
    logic               chain_end;  // the chain whose EOP descriptor is consumed ends

    always_comb begin
      wr_c = store_wr && (cmp_chan == CH_W'(c));
      pop_c = out_acc && (out_q.chan == CH_W'(c));
      byp_c = byp_acc && (cmp_chan == CH_W'(c));
      keep_eop = asm_store_cmp_q.valid && (asm_store_cmp_q.kind == CMP_KEEP)
              && (cmp_chan == CH_W'(c)) && asm_store_desc.eop;
      reset_ring = ctl_all_cmd[c].ring_reset;
      flush = ctl_all_cmd[c].drain || reset_ring;
      mm2s = (regs_all_cfg[c].dir == DIR_MM2S);
      hold_open = mm2s && (cnt_cq != '0) && (eop_cq == '0) && (brk_cq == BRK_NONE);
      len_full = hold_open && (cnt_cq == PF_MAX);
      timer_run = hold_open && chain_on && ctl_all_cmd[c].accept;
      expire = timer_run && tick && (ctimer_q == chain_last);
      // the EOP bits from flops: a poisoned entry is offered with EOP set
      eop_taken = (pop_c && out_teop_q) || (byp_c && asm_store_desc.eop);
      // A flush consumes every stored descriptor and the one kept in its cycle (store_wr is
      // off) unless the bypass takes that one; the walker counts all of them as consumed.
      eop_dropped = flush && ((eop_cq != '0) || (keep_eop && !byp_c));
      chain_end = eop_taken || eop_dropped;
    end

    // ------------------------------------------------ store ring
    always_comb begin
      if (reset_ring) begin
        head_d = '0;
        tail_d = '0;
      end else begin
        tail_d = wr_c ? ptr_inc(tail_cq) : tail_cq;
        head_d = flush ? tail_cq : (pop_c ? ptr_inc(head_cq) : head_cq);
      end
      if (flush) begin
        cnt_d = '0;
        eop_d = '0;
      end else begin
        cnt_d = cnt_cq + OCC_W'(wr_c) - OCC_W'(pop_c);
        eop_d = eop_cq + OCC_W'(wr_c && asm_store_desc.eop) - OCC_W'(pop_c && out_teop_q);
      end
    end

    // ------------------------------------------------ broken chain
    // A break is set only while no EOP descriptor is stored, so the first EOP descriptor
    // kept from then on is the broken chain's: the break ends when that one is accepted or
    // dropped by a flush. A flush that drops no EOP descriptor keeps the break: the rest of
    // the chain is in flight or not yet fetched and is fetched again after the next start.
    // An end and a new break in one cycle would be of the same chain, so the end wins; they
    // do not meet: a store full of one open chain has nothing of the channel in flight, the
    // timer runs only while the channel accepts (never in a drain), and a held chain is
    // neither offered nor bypassed.
    always_comb begin
      if (reset_ring) begin
        brk_d = BRK_NONE;
      end else if (chain_end) begin
        brk_d = BRK_NONE;
      end else if (len_full) begin
        brk_d = BRK_LENGTH;
      end else if (expire) begin
        brk_d = BRK_TIMEOUT;
      end else begin
        brk_d = brk_cq;
      end
      if (!timer_run || expire) begin
        ctimer_d = '0;
      end else if (tick) begin
        ctimer_d = ctimer_q + TIMER_W'(1);
      end else begin
        ctimer_d = ctimer_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_cq  <= '0;
        tail_cq  <= '0;
        cnt_cq   <= '0;
        eop_cq   <= '0;
        brk_cq   <= BRK_NONE;
        ctimer_q <= '0;
        stall_q  <= 1'b0;
      end else begin
        head_cq  <= head_d;
        tail_cq  <= tail_d;
        cnt_cq   <= cnt_d;
        eop_cq   <= eop_d;
        brk_cq   <= brk_d;
        ctimer_q <= ctimer_d;
        stall_q  <= expire && !len_full && !reset_ring;
      end
    end

    // ------------------------------------------------ head index, phase and EOP flops
    // The index and phase of the head entry, so that a poisoned entry is completed at its
    // ring slot: the written descriptor's when it becomes the head (the store is empty,
    // or its one entry leaves now), else the next ring slot at each pop (the store holds
    // consecutive descriptors of the channel), the phase flipping at the wrap.
    // the top bit of the masked count is never set (the ring holds at most 2**IDX_W entries)
    // verilator lint_off UNUSEDSIGNAL
    logic [PIDX_W-1:0] hidx_inc;
    // verilator lint_on UNUSEDSIGNAL
    logic [ IDX_W-1:0] hidx_nxt;

    assign hidx_inc = (PIDX_W'(hidx_q[c]) + PIDX_W'(1)) & ring_mask(regs_all_cfg[c].ring_size_log2);
    assign hidx_nxt = IDX_W'(hidx_inc);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hidx_q[c]   <= '0;
        hphase_q[c] <= 1'b0;
      end else if (wr_c && ((cnt_cq == '0) || ((cnt_cq == OCC_W'(1)) && pop_c))) begin
        hidx_q[c]   <= asm_store_desc.index;
        hphase_q[c] <= asm_store_desc.phase;
      end else if (pop_c) begin
        hidx_q[c]   <= hidx_nxt;
        hphase_q[c] <= (hidx_nxt == '0) ? !hphase_q[c] : hphase_q[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        eopf_q[c] <= '0;
      end else if (wr_c) begin
        eopf_q[c][tail_cq] <= asm_store_desc.eop;
      end
    end

    assign head_q[c]            = head_cq;
    assign tail_q[c]            = tail_cq;
    assign store_cnt[c]         = cnt_cq;
    assign brk_q[c]             = brk_cq;
    assign store_chain_stall[c] = stall_q;

    // ------------------------------------------------ offer select request
    always_comb begin
      release_ok[c] = !mm2s || (eop_cq != '0) || (brk_cq != BRK_NONE);
      inpipe[c]     = (rd_valid_q && (rd_chan_q == CH_W'(c)))
                   || (out_valid_q && (out_q.chan == CH_W'(c)));
      sel_req[c] = (cnt_cq != '0) && release_ok[c] && seq_fetch_ready[c] && !flush && !inpipe[c];
      lat_member[c] = regs_all_cfg[c].lat_class;
      store_busy[c] = inpipe[c] || (byp_valid_q && (cmp_chan == CH_W'(c)));
    end
  end

  // ---------------------------------------------------------------- select and RAM read
  logic               sel_valid;
  logic  [NUM_CH-1:0] sel_grant;
  logic  [  CH_W-1:0] sel_idx;
  desc_t              ram_rd_data;

  ut_desc_fetch_arb #(
      .N(NUM_CH)
  ) u_sel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (sel_req),
      .lat        (lat_member),
      .advance    (sel_valid),
      .grant_valid(sel_valid),
      .grant      (sel_grant),
      .grant_idx  (sel_idx)
  );

  logic              ram_inj;
  logic              ram_inj_done;
  logic              ram_rd_ce;
  logic              ram_rd_ue;
  logic [RAM_AW-1:0] ram_err_addr;

  ut_ecc_inj #(
      .N(1)
  ) u_ecc_inj (
      .clk     (clk),
      .rst_n   (rst_n),
      .inj     (regs_store_ecc_inj),
      .wr_en   (store_wr),
      .wr_inj  (ram_inj),
      .inj_done(ram_inj_done)
  );

  ut_ram_1r1w_ecc #(
      .WIDTH  (DESC_W),
      .DEPTH  (RAM_D),
      .DEC_REG(1'b0)
  ) u_ram (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (store_wr),
      .wr_addr    (RAM_AW'({cmp_chan, tail_q[cmp_chan]})),
      .wr_data    (asm_store_desc),
      .wr_inj     (ram_inj),
      .inj        (regs_store_ecc_inj),
      .rd_en      (sel_valid),
      .rd_addr    (RAM_AW'({sel_idx, head_q[sel_idx]})),
      .rd_data    (ram_rd_data),
      .rd_ce      (ram_rd_ce),
      .rd_ue      (ram_rd_ue),
      .rd_err_addr(ram_err_addr)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= sel_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_valid) rd_chan_q <= sel_idx;
  end

  // ---------------------------------------------------------------- bypass decision
  // Cycle 0: the descriptor completing now is offered in cycle 1 from the assembly
  // context when its channel's store is empty (so nothing of it is in the offer
  // pipeline), its chain may be released and the channel is ready. The bypass wins over
  // the output register of the same cycle, whose descriptor stays in the store. The
  // channel comes from the descriptor port's RID in this cycle: the per-channel terms are
  // formed from flops first and then selected.
  logic [NUM_CH-1:0] byp_ok;  // store empty, channel ready, not drained or reset
  logic [NUM_CH-1:0] byp_open_ok;  // a descriptor without EOP may be released too

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      byp_ok[c] = (store_cnt[c] == '0) && seq_fetch_ready[c] && !ctl_all_cmd[c].drain
               && !ctl_all_cmd[c].ring_reset;
      byp_open_ok[c] = (regs_all_cfg[c].dir != DIR_MM2S) || (brk_q[c] != BRK_NONE);
    end
    byp_d = asm_store_cmp_d.valid && (asm_store_cmp_d.kind == CMP_KEEP) && byp_ok[byp_chan]
         && (asm_store_cmp_d.eop || byp_open_ok[byp_chan]);
  end

  // ---------------------------------------------------------------- output register
  logic out_load;

  assign out_load = rd_valid_q && seq_fetch_ready[rd_chan_q] && !byp_d
                 && !ctl_all_cmd[rd_chan_q].drain && !ctl_all_cmd[rd_chan_q].ring_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      byp_valid_q <= 1'b0;
    end else begin
      out_valid_q <= out_load;
      byp_valid_q <= byp_d;
    end
  end

  // The data of the output register follows every RAM read; only out_valid_q waits for
  // out_load (and so for the bypass decision, which starts at the port's RID). out_q is
  // read only while out_valid_q is high, the cycle after out_load.
  // A poisoned word: only chan, index and phase, from flops; SOP and EOP set (a chain of one
  // descriptor, so that no chain or packet waits for a later one of it); the early code.
  desc_t pois_desc;
  logic  out_pois_q;  // the output register holds a poisoned entry

  always_comb begin
    pois_desc       = '0;
    pois_desc.chan  = rd_chan_q;
    pois_desc.index = hidx_q[rd_chan_q];
    pois_desc.phase = hphase_q[rd_chan_q];
    pois_desc.sop   = 1'b1;
    pois_desc.eop   = 1'b1;
    pois_desc.err   = ERR_ECC_UNCORR;
  end

  always_ff @(posedge clk) begin
    if (rd_valid_q) begin
      out_q      <= ram_rd_ue ? pois_desc : with_break(ram_rd_data, brk_q[rd_chan_q]);
      out_teop_q <= eopf_q[rd_chan_q][head_q[rd_chan_q]];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pois_q <= 1'b0;
    end else if (rd_valid_q) begin
      out_pois_q <= ram_rd_ue;
    end
  end

  // ---------------------------------------------------------------- ECC events
  // Every read of a poisoned word counts (an offer not accepted is read again). The halt
  // is raised when the poisoned descriptor is accepted (its record is then certain),
  // registered; its channel is that of the read, from flops.
  logic            halt_q;
  logic [CH_W-1:0] halt_chan_q;

  ut_ecc_evt #(
      .N(1)
  ) u_ecc_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (rd_valid_q && ram_rd_ce),
      .ue       (rd_valid_q && ram_rd_ue),
      .addr     (ECC_ADDR_W'(ram_err_addr)),
      .inj_done (ram_inj_done),
      .halt     (halt_q),
      .halt_chan(halt_chan_q),
      .fatal    (1'b0),
      .evt      (store_regs_ecc_evt)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      halt_q      <= 1'b0;
      halt_chan_q <= '0;
    end else begin
      halt_q <= out_acc && out_pois_q;
      if (out_acc && out_pois_q) halt_chan_q <= out_q.chan;
    end
  end

  // ---------------------------------------------------------------- offer
  assign fetch_seq_valid = out_valid_q || byp_valid_q;
  assign fetch_seq_desc  = byp_valid_q ? with_break(asm_store_desc, brk_q[cmp_chan]) : out_q;

endmodule
