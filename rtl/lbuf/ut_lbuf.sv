// ut_lbuf: landing buffer: banked one-port SRAM, slot allocator, per-channel in-order
// slot lists, per-burst ready tracking, slot pools, egress and copy packet orders.
// Three consumers: the egress packer (pack_*), the bulk copy lane (cp_*) and the latency
// copy lane (cl_*), each at most one beat per cycle in the bank of its phase and only with
// its claim (*_rd_req, a flop of the consumer, which keeps R writes off that bank); the copy
// lanes share the copy phase, the latency lane first (lbuf_cp_rd_en, registered). R beats
// never wait: a write that meets a claim in its bank waits in a per-bank queue. Read data
// LBUF_RD_LAT cycles after the read. Allocation: lbuf_rd_alloc_slot is the free-list head
// (from flops); the slot is linked at the channel's tails and charged to a pool in the cycle
// of rd_lbuf_alloc_valid; a pkt_first burst pushes its packet into its consumer's order.
// Landing: each registered R beat is written at its channel's landing slot and beat; a slot
// is ready the cycle after its last beat is in the array; egress and latency-class copy
// slots are read as their beats are written (slot_head_t.wbeats), bulk copy slots once
// ready. Heads: lbuf_pack_head, lbuf_cp_head and lbuf_cl_head are registers, the head slot
// of the channel each consumer named in the previous cycle; a pop frees it. Drain: pops of
// a draining channel are ignored, its ready head slots and cancelled slots are freed here.
// Scheduler status and the three head vectors are registered; lbuf_ctl_busy is from flops.
// ECC (memory ECC_M_LBUF): bank words and queued writes carry SEC-DED check bits; a read
// beat is corrected (*_rdata) or poisoned (*_rdata_ue). Submodules: ut_lbuf_slots (slot
// table, pools), ut_lbuf_banks (bank array, phases, write queues), ut_lbuf_pkt (orders).
module ut_lbuf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_lbuf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    // read engine
    input logic rd_lbuf_alloc_valid,
    input slot_meta_t rd_lbuf_alloc,
    output logic [SLOT_W-1:0] lbuf_rd_alloc_slot,
    input logic rd_lbuf_land_valid,
    input land_t rd_lbuf_land,
    input logic rd_lbuf_cancel_valid,  // the channel's next landing slot gets no beats
    input logic [CH_W-1:0] rd_lbuf_cancel_chan,
    // scheduler
    output slot_status_t lbuf_sched_slots,
    output logic [NUM_CH-1:0] lbuf_sched_head,
    output logic [NUM_CH-1:0] lbuf_sched_lat_head,  // latency order head channel (<= 1 bit)
    output logic [NUM_CH-1:0] lbuf_sched_cp_head,  // copy orders' head channel (<= 1 bit)
    output logic [NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held,
    // egress consumer
    output pkt_head_t lbuf_pack_pkt,  // bulk packet order head
    output pkt_head_t lbuf_pack_lat_pkt,  // latency-class order head
    input logic pack_lbuf_pkt_pop,
    input logic pack_lbuf_lat_pkt_pop,
    input logic [CH_W-1:0] pack_lbuf_chan,  // channel whose head to show next cycle
    output slot_head_t lbuf_pack_head,  // its head slot
    input logic pack_lbuf_rd_req,  // the egress packer claims its phase bank (a flop)
    input logic pack_lbuf_rd_valid,  // a read, only with pack_lbuf_rd_req
    input lbuf_rd_t pack_lbuf_rd,
    output logic lbuf_pack_rdata_valid,
    output logic [DATA_W-1:0] lbuf_pack_rdata,
    output logic lbuf_pack_rdata_ue,  // with lbuf_pack_rdata_valid: uncorrectable (poisoned)
    input logic pack_lbuf_pop_valid,  // free the head slot
    input logic [CH_W-1:0] pack_lbuf_pop_chan,
    output logic [LBANK_W-1:0] lbuf_pack_rd_bank,  // bank the egress consumer may read now
    // bulk copy lane
    output pkt_head_t lbuf_cp_pkt,  // bulk copy order head
    input logic cp_lbuf_pkt_pop,
    input logic [CH_W-1:0] cp_lbuf_chan,  // channel whose head to show next cycle
    output slot_head_t lbuf_cp_head,
    input logic cp_lbuf_rd_req,  // the bulk copy lane claims the copy phase bank (a flop)
    input logic cp_lbuf_rd_valid,
    input lbuf_rd_t cp_lbuf_rd,
    output logic lbuf_cp_rdata_valid,
    output logic [DATA_W-1:0] lbuf_cp_rdata,
    output logic lbuf_cp_rdata_ue,
    input logic cp_lbuf_pop_valid,
    input logic [CH_W-1:0] cp_lbuf_pop_chan,
    output logic [LBANK_W-1:0] lbuf_cp_rd_bank,  // bank the copy lanes may read now
    output logic lbuf_cp_rd_en,  // the bulk copy lane may read now (registered)
    // latency copy lane
    output pkt_head_t lbuf_cl_pkt,  // latency-class copy order head
    input logic cl_lbuf_pkt_pop,
    input logic [CH_W-1:0] cl_lbuf_chan,  // channel whose head to show next cycle
    output slot_head_t lbuf_cl_head,
    input logic cl_lbuf_rd_req,  // the latency copy lane claims the copy phase bank (a flop)
    input logic cl_lbuf_rd_valid,
    input lbuf_rd_t cl_lbuf_rd,
    output logic lbuf_cl_rdata_valid,
    output logic [DATA_W-1:0] lbuf_cl_rdata,
    output logic lbuf_cl_rdata_ue,
    input logic cl_lbuf_pop_valid,
    input logic [CH_W-1:0] cl_lbuf_pop_chan,
    output logic [LBANK_W-1:0] lbuf_cl_rd_bank,  // the copy phase (as lbuf_cp_rd_bank)
    // ECC injection and events (memory ECC_M_LBUF)
    input ecc_inj_t regs_lbuf_ecc_inj,
    output ecc_evt_t lbuf_regs_ecc_evt,
    // status
    output logic [NUM_CH-1:0] lbuf_ctl_busy
);

  if (LBANK_W != BANK_W) begin : g_chk_bank_w
    $fatal(1, "ut_lbuf: LBANK_W and the bank index width differ");
  end
  // The copy-lane tag of a copy-phase read (cl_s1_q, cl_s2_q below) is two flops deep.
  if (LBUF_RD_LAT != 2) begin : g_chk_rd_lat
    $fatal(1, "ut_lbuf: the copy-lane tag pipe assumes LBUF_RD_LAT = 2");
  end

  // ---------------------------------------------------------------- channel commands
  // Only drain changes the landing buffer; accept, halt and ring_reset do not.
  logic [NUM_CH-1:0] chan_drain;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      chan_drain[c] = ctl_all_cmd[c].drain;
    end
  end

  // ---------------------------------------------------------------- consumer ports
  // Index CONS_EG is the egress packer, CONS_CP the bulk copy lane, CONS_CL the latency
  // copy lane. The bank array has one read port per phase: PORT_EG for the egress packer,
  // PORT_CP for the copy lane that reads (never both lanes in one cycle).
  logic       [    CONS-1:0][      CH_W-1:0] cons_chan;
  slot_head_t [    CONS-1:0]                 cons_head;
  logic       [    CONS-1:0]                 cons_rd_valid;
  lbuf_rd_t   [    CONS-1:0]                 cons_rd;
  logic       [    CONS-1:0]                 cons_rdata_valid;
  logic       [    CONS-1:0]                 cons_pop_valid;
  logic       [    CONS-1:0][      CH_W-1:0] cons_pop_chan;
  logic       [RD_PORTS-1:0][    BANK_W-1:0] port_phase;
  logic       [    CONS-1:0]                 cons_rd_req;
  logic       [RD_PORTS-1:0]                 port_rd_req;
  logic       [RD_PORTS-1:0]                 port_rd_valid;
  logic       [RD_PORTS-1:0][    WORD_W-1:0] port_rd_word;
  logic       [RD_PORTS-1:0]                 port_rdata_valid;
  logic       [RD_PORTS-1:0][    DATA_W-1:0] port_rdata;
  logic       [RD_PORTS-1:0]                 port_rdata_ce;
  logic       [RD_PORTS-1:0]                 port_rdata_ue;
  logic       [RD_PORTS-1:0][ECC_ADDR_W-1:0] port_rdata_addr;
  logic                                      cp_rd_en;
  // The bank each consumer may read now (the copy lanes share the copy phase): checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic       [    CONS-1:0][    BANK_W-1:0] cons_phase;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    cons_chan[CONS_EG]      = pack_lbuf_chan;
    cons_chan[CONS_CP]      = cp_lbuf_chan;
    cons_chan[CONS_CL]      = cl_lbuf_chan;
    cons_rd_valid[CONS_EG]  = pack_lbuf_rd_valid;
    cons_rd_valid[CONS_CP]  = cp_lbuf_rd_valid;
    cons_rd_valid[CONS_CL]  = cl_lbuf_rd_valid;
    cons_rd[CONS_EG]        = pack_lbuf_rd;
    cons_rd[CONS_CP]        = cp_lbuf_rd;
    cons_rd[CONS_CL]        = cl_lbuf_rd;
    cons_pop_valid[CONS_EG] = pack_lbuf_pop_valid;
    cons_pop_valid[CONS_CP] = cp_lbuf_pop_valid;
    cons_pop_valid[CONS_CL] = cl_lbuf_pop_valid;
    cons_pop_chan[CONS_EG]  = pack_lbuf_pop_chan;
    cons_pop_chan[CONS_CP]  = cp_lbuf_pop_chan;
    cons_pop_chan[CONS_CL]  = cl_lbuf_pop_chan;
  end

  // Claims: the copy phase's port is claimed by either copy lane.
  always_comb begin
    cons_rd_req[CONS_EG] = pack_lbuf_rd_req;
    cons_rd_req[CONS_CP] = cp_lbuf_rd_req;
    cons_rd_req[CONS_CL] = cl_lbuf_rd_req;
    port_rd_req[PORT_EG] = cons_rd_req[CONS_EG];
    port_rd_req[PORT_CP] = cons_rd_req[CONS_CP] || cons_rd_req[CONS_CL];
  end

  assign lbuf_pack_head        = cons_head[CONS_EG];
  assign lbuf_cp_head          = cons_head[CONS_CP];
  assign lbuf_cl_head          = cons_head[CONS_CL];
  assign lbuf_pack_rdata_valid = cons_rdata_valid[CONS_EG];
  assign lbuf_cp_rdata_valid   = cons_rdata_valid[CONS_CP];
  assign lbuf_cl_rdata_valid   = cons_rdata_valid[CONS_CL];
  assign lbuf_pack_rdata       = port_rdata[PORT_EG];
  assign lbuf_cp_rdata         = port_rdata[PORT_CP];
  assign lbuf_cl_rdata         = port_rdata[PORT_CP];
  assign lbuf_pack_rdata_ue    = port_rdata_ue[PORT_EG];
  assign lbuf_cp_rdata_ue      = port_rdata_ue[PORT_CP];
  assign lbuf_cl_rdata_ue      = port_rdata_ue[PORT_CP];
  assign lbuf_pack_rd_bank     = port_phase[PORT_EG];
  assign lbuf_cp_rd_bank       = port_phase[PORT_CP];
  assign lbuf_cl_rd_bank       = port_phase[PORT_CP];
  assign lbuf_cp_rd_en         = cp_rd_en;
  assign cons_phase[CONS_EG]   = port_phase[PORT_EG];
  assign cons_phase[CONS_CP]   = port_phase[PORT_CP];
  assign cons_phase[CONS_CL]   = port_phase[PORT_CP];

  // ---------------------------------------------------------------- slot table
  logic [    BANK_W-1:0]             land_bank;
  logic [    WORD_W-1:0]             land_word;
  logic [LBUF_BANKS-1:0]             wr_done;
  logic [LBUF_BANKS-1:0][WORD_W-1:0] wr_done_word;
  // The bank of each read from its head's rotation: compared with the consumer's phase in
  // the checker (the array selects the bank by the phase).
  // verilator lint_off UNUSEDSIGNAL
  logic [      CONS-1:0][BANK_W-1:0] rd_bank;
  // verilator lint_on UNUSEDSIGNAL
  logic [      CONS-1:0][WORD_W-1:0] rd_word;
  logic [    NUM_CH-1:0]             list_busy;
  logic [      SLOT_W:0]             room_eg;
  logic [      SLOT_W:0]             room_cp;

  ut_lbuf_slots u_slots (
      .clk         (clk),
      .rst_n       (rst_n),
      .chan_drain  (chan_drain),
      .alloc_valid (rd_lbuf_alloc_valid),
      .alloc_meta  (rd_lbuf_alloc),
      .alloc_slot  (lbuf_rd_alloc_slot),
      .land_valid  (rd_lbuf_land_valid),
      .land_chan   (rd_lbuf_land.chan),
      .land_resp   (rd_lbuf_land.resp),
      .land_bank   (land_bank),
      .land_word   (land_word),
      .cancel_valid(rd_lbuf_cancel_valid),
      .cancel_chan (rd_lbuf_cancel_chan),
      .wr_done     (wr_done),
      .wr_done_word(wr_done_word),
      .head_chan   (cons_chan),
      .head        (cons_head),
      .rd_valid    (cons_rd_valid),
      .rd          (cons_rd),
      .rd_bank     (rd_bank),
      .rd_word     (rd_word),
      .pop_valid   (cons_pop_valid),
      .pop_chan    (cons_pop_chan),
      .cp_rd_en    (cp_rd_en),
      .mark_bulk   (lbuf_sched_head),
      .mark_lat    (lbuf_sched_lat_head),
      .room_eg     (room_eg),
      .room_cp     (room_cp),
      .sched_slots (lbuf_sched_slots),
      .sched_held  (lbuf_sched_held),
      .list_busy   (list_busy)
  );

  // ---------------------------------------------------------------- copy read port
  // The copy phase's port takes the read of the lane that reads: the latency lane reads
  // only beats in the array, and the bulk lane only while cp_rd_en is high, which it is not
  // while the latency lane's head has such a beat, so the select is one-hot or zero
  // (asserted). The lane of each read is kept with it to route the read-data valid.
  logic cp_port_cl;  // the copy port's read is the latency lane's
  logic cl_s1_q;
  logic cl_s2_q;

  always_comb begin
    cp_port_cl                = cons_rd_valid[CONS_CL];
    port_rd_valid[PORT_EG]    = cons_rd_valid[CONS_EG];
    port_rd_valid[PORT_CP]    = cons_rd_valid[CONS_CP] || cons_rd_valid[CONS_CL];
    port_rd_word[PORT_EG]     = rd_word[CONS_EG];
    port_rd_word[PORT_CP]     = cp_port_cl ? rd_word[CONS_CL] : rd_word[CONS_CP];
    cons_rdata_valid[CONS_EG] = port_rdata_valid[PORT_EG];
    cons_rdata_valid[CONS_CP] = port_rdata_valid[PORT_CP] && !cl_s2_q;
    cons_rdata_valid[CONS_CL] = port_rdata_valid[PORT_CP] && cl_s2_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cl_s1_q <= 1'b0;
      cl_s2_q <= 1'b0;
    end else begin
      cl_s1_q <= cp_port_cl;
      cl_s2_q <= cl_s1_q;
    end
  end

  // ---------------------------------------------------------------- bank array
  // The landing list tracks beats by count; RLAST is checked against it in the read
  // engine's checker.
  // verilator lint_off UNUSEDSIGNAL
  logic                  unused_land_last;
  // verilator lint_on UNUSEDSIGNAL
  // Pending writes: observed by verification only (bound asserted in the bank checker).
  // verilator lint_off UNUSEDSIGNAL
  logic [POOL_CNT_W-1:0] pool_used;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_land_last = rd_lbuf_land.last;

  // ---------------------------------------------------------------- ECC
  // One writing instance: the landing write (it is encoded on arrival; the check bits go
  // with the data through the write pool into the bank). Two reading instances, the read
  // ports: index PORT_EG (egress) and PORT_CP (copy lanes); the error address is the bank
  // and word ({bank, word}) of the read. A poisoned beat is given to its consumer
  // (*_rdata_ue) and decides its descriptor's code there, like a failing read beat: no
  // channel halt or fatal from here.
  logic                land_inj;
  logic                land_inj_done;
  logic [RD_PORTS-1:0] evt_ce;
  logic [RD_PORTS-1:0] evt_ue;

  ut_ecc_inj #(
      .N(1)
  ) u_ecc_inj (
      .clk     (clk),
      .rst_n   (rst_n),
      .inj     (regs_lbuf_ecc_inj),
      .wr_en   (rd_lbuf_land_valid),
      .wr_inj  (land_inj),
      .inj_done(land_inj_done)
  );

  assign evt_ce = port_rdata_valid & port_rdata_ce;
  assign evt_ue = port_rdata_valid & port_rdata_ue;

  ut_ecc_evt #(
      .N(RD_PORTS)
  ) u_ecc_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (evt_ce),
      .ue       (evt_ue),
      .addr     (port_rdata_addr),
      .inj_done (land_inj_done),     // registered in ut_ecc_inj, like the counts here
      .halt     (1'b0),
      .halt_chan('0),
      .fatal    (1'b0),
      .evt      (lbuf_regs_ecc_evt)
  );

  ut_lbuf_banks u_banks (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_phase    (port_phase),
      .rd_req      (port_rd_req),
      .rd_valid    (port_rd_valid),
      .rd_word     (port_rd_word),
      .rdata_valid (port_rdata_valid),
      .rdata       (port_rdata),
      .rdata_ce    (port_rdata_ce),
      .rdata_ue    (port_rdata_ue),
      .rdata_addr  (port_rdata_addr),
      .wr_valid    (rd_lbuf_land_valid),
      .wr_bank     (land_bank),
      .wr_word     (land_word),
      .wr_data     (rd_lbuf_land.data),
      .wr_inj      (land_inj),
      .inj         (regs_lbuf_ecc_inj),
      .wr_done     (wr_done),
      .wr_done_word(wr_done_word),
      .pool_used   (pool_used)
  );

  // ---------------------------------------------------------------- packet orders
  logic [NUM_CH-1:0] pkt_busy;
  // Channels with dead packet entries: observed by verification only (ut_lbuf_chk).
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CH-1:0] pkt_dead;
  // verilator lint_on UNUSEDSIGNAL

  ut_lbuf_pkt u_pkt (
      .clk            (clk),
      .rst_n          (rst_n),
      .chan_drain     (chan_drain),
      .alloc_valid    (rd_lbuf_alloc_valid),
      .alloc_chan     (rd_lbuf_alloc.chan),
      .alloc_lat      (rd_lbuf_alloc.lat),
      .alloc_copy     (rd_lbuf_alloc.copy),
      .alloc_pkt_first(rd_lbuf_alloc.pkt_first),
      .alloc_pkt_last (rd_lbuf_alloc.pkt_last),
      .head_bulk      (lbuf_pack_pkt),
      .head_lat       (lbuf_pack_lat_pkt),
      .pop_bulk       (pack_lbuf_pkt_pop),
      .pop_lat        (pack_lbuf_lat_pkt_pop),
      .head_cp        (lbuf_cp_pkt),
      .head_cp_lat    (lbuf_cl_pkt),
      .pop_cp         (cp_lbuf_pkt_pop),
      .pop_cp_lat     (cl_lbuf_pkt_pop),
      .sched_head     (lbuf_sched_head),
      .sched_lat_head (lbuf_sched_lat_head),
      .sched_cp_head  (lbuf_sched_cp_head),
      .pkt_busy       (pkt_busy),
      .room_eg        (room_eg),
      .room_cp        (room_cp),
      .pkt_dead       (pkt_dead)
  );

  // ---------------------------------------------------------------- reads in flight
  // The channel of each consumer's reads in its read pipeline, for the busy vector: the channel
  // of the head slot read (reads are of the registered head, asserted).
  logic [CONS-1:0]           rd_s1_valid_q;
  logic [CONS-1:0][CH_W-1:0] rd_s1_chan_q;
  logic [CONS-1:0]           rd_s2_valid_q;
  logic [CONS-1:0][CH_W-1:0] rd_s2_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1_valid_q <= '0;
      rd_s1_chan_q  <= '0;
      rd_s2_valid_q <= '0;
      rd_s2_chan_q  <= '0;
    end else begin
      rd_s1_valid_q <= cons_rd_valid;
      rd_s2_valid_q <= rd_s1_valid_q;
      for (int i = 0; i < CONS; i++) begin
        if (cons_rd_valid[i]) rd_s1_chan_q[i] <= cons_head[i].meta.chan;
        if (rd_s1_valid_q[i]) rd_s2_chan_q[i] <= rd_s1_chan_q[i];
      end
    end
  end

  // ---------------------------------------------------------------- busy
  // A slot with writes still queued is not ready, so it is in its channel's consume
  // list: list_busy covers the write queues.
  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      lbuf_ctl_busy[c] = list_busy[c] || pkt_busy[c];
      for (int i = 0; i < CONS; i++) begin
        lbuf_ctl_busy[c] = lbuf_ctl_busy[c] ||
                           (rd_s1_valid_q[i] && (rd_s1_chan_q[i] == CH_W'(c))) ||
                           (rd_s2_valid_q[i] && (rd_s2_chan_q[i] == CH_W'(c)));
      end
    end
  end

endmodule
