// ut_cpl_chan: transfer, response and CRC32C queues of one channel of the completion writer.
// Transfer entries are written to the shared queue RAM (ut_cpl); the two oldest are held in head
// flops, refilled from the RAM (one-cycle read) or loaded directly from an arriving entry, so one
// record per cycle can leave. Responses and the CRC32C results of CRC_EN entries go to flop queues
// of equal depth and pair with the waiting entries in order. The head record is formed from flops
// and from the response and CRC arriving in this cycle (bypass): a response visible in cycle 1
// makes the head complete in cycle 1 if its CRC is queued or arrives in cycle 1 too. An S2MM CRC_EN
// entry whose response has 0 bytes takes no result: its CRC32C is that of no bytes, 0. With
// batching on, the request is raised when enough records are complete (a registered, conservative
// count), at a ring-end or 4 KB limit, or after the batch timeout; a poisoned head goes alone.
// Handshakes: pop (the writer takes the head record) has no ready; room and the RAM ports follow
// the interfaces specification. SEC-DED ECC: each response slot stores check bits beside {zero-byte
// flag, write-side flag, code} and beside {EOP, BYTES}; the head's response is decoded in the
// record cycle (combinational), an uncorrectable one gives the record ECC_UNCORR; errors are
// reported at the pop. A transfer entry that the queue RAM read as poisoned arrives with the early
// code ECC_UNCORR and the record keeps it; the needs-response and needs-CRC32C flags are the
// queue's own, so the entry still takes its response and its result.
module ut_cpl_chan
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_cpl_pkg::*;
#(
    parameter int CH = 0
) (
    input logic clk,
    input logic rst_n,
    // configuration and control (ring entries = 2**cfg_ring_log2; cfg_page_slot is the
    // record slot of the completion base in its 4 KB page; batch_max 1 = batching off)
    input logic [RING_LOG_W-1:0] cfg_ring_log2,
    input logic [CPL_PAGE_RECS_W-1:0] cfg_page_slot,
    input dir_e cfg_dir,
    input logic [CPL_BATCH_W-1:0] batch_max,
    input logic [TIMER_W-1:0] batch_timeout,
    input logic drain,
    // transfer entries from the sequencer (every channel's)
    input logic seq_cpl_xfer_valid,
    input cpl_xfer_t seq_cpl_xfer,
    input logic seq_chan_acc,  // c accepted in this cycle
    output logic chan_seq_room,
    // responses (every channel's)
    input logic egr_cpl_rsp_valid,
    input egr_rsp_t egr_cpl_rsp,
    input logic wr_cpl_rsp_valid,
    input wr_rsp_t wr_cpl_rsp,
    // CRC32C results (every source's; at most one source gives this channel's in a cycle)
    input logic [CPL_CRC_SRCS-1:0][PREFETCH-1:0] crc_cpl_valid,
    input crc_res_t [CPL_CRC_SRCS-1:0][PREFETCH-1:0] crc_cpl_res,
    // head record toward the record writer: a burst of chan_wrt_n records may start with
    // it; the writer pops it (wrt_chan_first: the pop starts a burst; wrt_chan_collect: a
    // burst of this channel is being taken)
    output logic chan_wrt_req,
    output logic [CPL_BATCH_W-1:0] chan_wrt_n,
    output cpl_rec_raw_t chan_wrt_rec,
    output logic [IDX_W-1:0] chan_wrt_index,  // its ring slot (DESC_INDEX)
    output logic chan_wrt_irq,
    input logic wrt_chan_pop,
    input logic wrt_chan_first,
    input logic wrt_chan_collect,
    // queue RAM: write slot of the next entry, read of the next entry with a pop, and its
    // data in the next cycle
    output logic [CPL_SLOT_W-1:0] chan_ram_wr_slot,
    output logic chan_ram_rd_req,
    output logic [CPL_SLOT_W-1:0] chan_ram_rd_slot,
    input logic ram_chan_land,
    input cpl_entry_t ram_chan_data,
    // response queue ECC: injection into this cycle's response write (first slot), the
    // write itself, and the errors of the queued response taken at a pop with its slot
    // Only the bit positions and dbl are used here (ut_ecc_inj in ut_cpl decides the write).
    // verilator lint_off UNUSEDSIGNAL
    input ecc_inj_t ecc_chan_inj,
    // verilator lint_on UNUSEDSIGNAL
    input logic ecc_chan_wr_inj,
    output logic chan_ecc_wr,
    output logic chan_ecc_ce,
    output logic chan_ecc_ue,
    output logic [CPL_SLOT_W-1:0] chan_ecc_slot,
    // status: entries or responses queued
    output logic chan_busy
);

  // ---------------------------------------------------------------- constants
  localparam int DEPTH = CPL_DEPTH;
  localparam int SW = CPL_SLOT_W;
  localparam int PW = CPL_PTR_W;
  localparam int CW = CPL_CNT_W;
  localparam int HW = CPL_HCNT_W;
  localparam int BW = CPL_BATCH_W;
  localparam int RW = CPL_PAGE_RECS_W;

  localparam logic [CH_W-1:0] CH_ID = CH_W'(CH);
  localparam logic [CW-1:0] DEPTH_CNT = CW'(DEPTH);
  localparam logic [HW-1:0] HEAD_FULL = HW'(CPL_HEAD_N);
  localparam logic [BW-1:0] BATCH_CAP = BW'(CPL_MAX_BATCH);
  localparam logic [BW-1:0] BATCH_ONE = BW'(1);
  localparam int RING_W = IDX_W + 1;
  // Response queue entry: two codewords, {zero-byte flag, write-side flag, code} and
  // {EOP, BYTES}. Stored word (injection positions): data bits code [3:0], write-side flag
  // [4], zero-byte flag [5], BYTES, EOP, then the check bits of the first codeword, then
  // those of the second. The zero-byte flag (a write-side response of 0 bytes) repeats what
  // BYTES says in the other codeword, so that a response poisoned in either codeword still
  // tells whether its CRC_EN entry takes a CRC32C result.
  localparam int RQ_CDW = 2 + ERR_W;
  localparam int RQ_BDW = 1 + BYTES_W;
  localparam int RQ_CCW = ut_ecc_pkg::ecc_check_w(RQ_CDW);
  localparam int RQ_BCW = ut_ecc_pkg::ecc_check_w(RQ_BDW);
  localparam int RQ_DW = RQ_CDW + RQ_BDW;
  localparam int RQ_TW = RQ_DW + RQ_CCW + RQ_BCW;

  if (PREFETCH > DEPTH) begin : g_chk_prefetch
    $fatal(1, "ut_cpl_chan: one egress response may not end more descriptors than the queue");
  end
  if (CPL_HEAD_N != 2) begin : g_chk_head
    $fatal(1, "ut_cpl_chan: the head logic is written for two head entries");
  end

  // ---------------------------------------------------------------- state
  logic       [     PW-1:0]              wr_ptr_q;  // next entry written
  logic       [     PW-1:0]              rd_ptr_q;  // head entry
  logic       [     PW-1:0]              ld_ptr_q;  // next entry not yet in flops or in flight
  logic       [     HW-1:0]              hcnt_q;  // entries in the head flops
  // The stored CRC_EN of the head (h0_q.crc_en) is read only by ut_cpl_chan_chk (a_crc_flag):
  // the queue's own flag (cneed_q) decides whether the head takes a CRC32C result.
  // verilator lint_off UNUSEDSIGNAL
  cpl_entry_t                            h0_q;  // head entry
  // verilator lint_on UNUSEDSIGNAL
  cpl_entry_t                            h1_q;  // entry after the head
  logic       [  DEPTH-1:0]              need_q;  // entry waits for a response, head first
  logic       [     SW-1:0]              rq_wr_q;
  logic       [     SW-1:0]              rq_rd_q;
  logic       [     CW-1:0]              rq_cnt_q;
  logic       [  DEPTH-1:0][  ERR_W-1:0] rq_code_q;
  logic       [  DEPTH-1:0]              rq_wr_rsp_q;  // write-side response: bytes and eop below
  logic       [  DEPTH-1:0]              rq_zero_q;  // write-side response of 0 bytes
  logic       [  DEPTH-1:0][BYTES_W-1:0] rq_bytes_q;
  logic       [  DEPTH-1:0]              rq_eop_q;
  logic       [  DEPTH-1:0][ RQ_CCW-1:0] rq_cchk_q;  // check bits of {zero, write-side, code}
  logic       [  DEPTH-1:0][ RQ_BCW-1:0] rq_bchk_q;  // check bits of {EOP, BYTES}
  logic       [  DEPTH-1:0]              cneed_q;  // entry waits for a CRC32C, head first
  logic       [     SW-1:0]              cq_wr_q;
  logic       [     SW-1:0]              cq_rd_q;
  logic       [     CW-1:0]              cq_cnt_q;
  logic       [  DEPTH-1:0][  CRC_W-1:0] cq_crc_q;
  logic       [     CW-1:0]              cmpl_cnt_q;  // complete head records, one cycle old
  logic       [     BW-1:0]              limit_q;  // records to the ring end or 4 KB, one cycle old
  logic                                  pop_q;
  logic       [TIMER_W-1:0]              btmr_q;  // cycles the head has been complete

  // ---------------------------------------------------------------- decode
  logic                                  flush;
  logic                                  push;
  logic                                  push_need;
  cpl_entry_t                            push_entry;
  logic                                  egr_hit;
  logic                                  wr_hit;
  logic       [ DEND_W-1:0]              in_cnt;
  logic       [     CW-1:0]              occ;
  logic                                  ram_left;  // entries only in the RAM

  // Drain discards everything of the channel, also what arrives; a burst already being
  // taken by the writer finishes first (its records were counted complete).
  assign flush     = drain && !wrt_chan_collect;
  assign push      = seq_cpl_xfer_valid && (seq_cpl_xfer.chan == CH_ID) && !drain;
  assign push_need = (seq_cpl_xfer.early_err == ERR_OK);
  assign egr_hit   = egr_cpl_rsp_valid && (egr_cpl_rsp.chan == CH_ID) && !drain;
  assign wr_hit    = wr_cpl_rsp_valid && (wr_cpl_rsp.chan == CH_ID) && !drain;

  always_comb begin
    push_entry.index      = seq_cpl_xfer.index;
    push_entry.phase      = seq_cpl_xfer.phase;
    push_entry.user_tag   = seq_cpl_xfer.user_tag;
    push_entry.bytes      = seq_cpl_xfer.bytes;
    push_entry.eop        = seq_cpl_xfer.eop;
    push_entry.irq        = seq_cpl_xfer.irq;
    push_entry.crc_en     = seq_cpl_xfer.crc_en;
    push_entry.crc_cmp    = seq_cpl_xfer.crc_cmp;
    push_entry.crc_expect = seq_cpl_xfer.crc_expect;
    push_entry.early_err  = seq_cpl_xfer.early_err;
  end

  // CRC32C results of this channel arriving now: the one source that gives them (AND-OR
  // over the sources), in descriptor order from index 0.
  logic [CPL_CRC_SRCS-1:0]            crc_src_hit;
  logic [    PREFETCH-1:0]            in_crc_v;
  logic [    PREFETCH-1:0][CRC_W-1:0] in_crc;
  logic [          CW-1:0]            in_crc_n;

  always_comb begin
    in_crc_v = '0;
    in_crc   = '0;
    in_crc_n = '0;
    for (int e = 0; e < CPL_CRC_SRCS; e++) begin
      crc_src_hit[e] = crc_cpl_valid[e][0] && (crc_cpl_res[e][0].chan == CH_ID) && !drain;
      for (int j = 0; j < PREFETCH; j++) begin
        if (crc_src_hit[e] && crc_cpl_valid[e][j]) begin
          in_crc_v[j] = 1'b1;
          in_crc[j]   = in_crc[j] | crc_cpl_res[e][j].crc;
        end
      end
    end
    for (int j = 0; j < PREFETCH; j++) in_crc_n = in_crc_n + CW'(in_crc_v[j]);
  end

  always_comb begin
    in_cnt = '0;
    if (egr_hit) begin
      in_cnt = egr_cpl_rsp.count;
    end else if (wr_hit) begin
      in_cnt = DEND_W'(1);
    end
  end

  assign occ      = CW'(wr_ptr_q - rd_ptr_q);
  assign ram_left = (wr_ptr_q != ld_ptr_q);

  // Room is registered, so that the sequencer's ready and the fetcher's store selection
  // start from a flop. It is computed a cycle ahead: for cycle X+1 it counts the occupancy
  // of X, the entry presented in X and the entry that an acceptance in X presents in X+1
  // (seq_chan_acc, decoded from the offer and the ready, a short path into this flop only).
  // Pops of X are not subtracted (one cycle late, never optimistic), so the queue never
  // overflows and still holds CPL_DEPTH entries.
  logic [CW:0] room_need;
  logic        room_q;

  assign room_need = {1'b0, occ} + (CW + 1)'(seq_cpl_xfer_valid && (seq_cpl_xfer.chan == CH_ID))
                   + (CW + 1)'(seq_chan_acc);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b1;
    end else begin
      room_q <= (room_need < {1'b0, DEPTH_CNT});
    end
  end

  assign chan_seq_room = room_q;

  // ---------------------------------------------------------------- head record
  logic               h0_valid;
  logic               h0_need;
  logic               rq_any;
  logic [  ERR_W-1:0] rsp_code;
  logic               rsp_wr;
  logic [BYTES_W-1:0] rsp_bytes;
  logic               rsp_eop;
  logic               head_cmpl;
  logic               head_ready;  // head complete from flops alone
  logic               h0_ctake;  // the head takes a CRC32C result (the queue's own flag)
  logic               h0_crc;  // its record carries the CRC32C (not poisoned)
  logic               h0_crc_zero;  // a write-side response of 0 bytes: CRC32C 0, no result
  logic               cq_any;
  logic [  CRC_W-1:0] head_crc;  // its result: the oldest queued one, else the arriving one
  logic [  CRC_W-1:0] rec_crc;
  logic               crc_ok;  // the head has its CRC32C, or needs none
  logic               crc_bad;  // CRC_CMP and the CRC32C differs from CRC_EXPECT
  err_e               rsp_err;

  logic               h0_poison;
  logic               c_ce;  // corrected, uncorrectable error: {zero, side, code} codeword
  logic               c_ue;
  logic               b_ce;  // ... {EOP, BYTES} codeword
  logic               b_ue;
  logic               rq_ce;  // the queued head response had a corrected error
  logic               rq_ue;  // ... an uncorrectable one
  logic [  ERR_W-1:0] rq_code;
  // verilator lint_off UNUSEDSIGNAL
  logic               rq_wr;  // as stored: read only by ut_cpl_chan_chk (a_rq_side)
  // verilator lint_on UNUSEDSIGNAL
  logic               rq_zero;
  logic               side_wr;  // the channel's responses come from the write side
  logic               rsp_zero;  // the head's response is of 0 bytes (as far as trusted)
  logic [BYTES_W-1:0] rq_bytes;
  logic               rq_eop;
  // Whether the head takes a CRC32C result is the queue's own flag (set from the
  // sequencer's entry at the push), so a poisoned entry still takes the result that the
  // engine delivers for its bytes; its record does not carry it (CRC_EN is not trusted).
  assign h0_ctake  = cneed_q[0];
  assign h0_crc    = h0_ctake && !h0_poison;
  assign cq_any    = (cq_cnt_q != '0);

  assign h0_valid  = (hcnt_q != '0);
  // The needs-response flag of the head is the queue's own (set from the sequencer's entry
  // at the push), so a poisoned entry still takes its response.
  assign h0_need   = need_q[0];
  assign h0_poison = (h0_q.early_err == ERR_ECC_UNCORR);
  assign rq_any    = (rq_cnt_q != '0);

  // Response of the head: the oldest queued one (decoded), else the one arriving now. The side
  // of a queued response is the channel's direction, never the stored flag (which a poisoned
  // first codeword does not give).
  assign side_wr   = (cfg_dir != DIR_MM2S);

  always_comb begin
    if (rq_any) begin
      rsp_code  = rq_ue ? ERR_ECC_UNCORR : rq_code;
      rsp_wr    = side_wr;
      rsp_bytes = rq_bytes;
      rsp_eop   = rq_eop;
    end else begin
      rsp_code  = egr_hit ? egr_cpl_rsp.errs[0] : wr_cpl_rsp.err;
      rsp_wr    = wr_hit;
      rsp_bytes = wr_cpl_rsp.bytes;
      rsp_eop   = wr_cpl_rsp.eop;
    end
  end

  // The zero-byte test reads the head's response (queued, or arriving when none is): the
  // side is the channel's direction (responses come from that side only), the zero-byte
  // flag is taken from the codeword that is not poisoned (an injection makes at most one of
  // the two uncorrectable), so it never rests on bits the decoder does not trust.
  assign rsp_zero = rq_any ? (c_ue ? (rq_bytes == '0) : rq_zero) : (wr_cpl_rsp.bytes == '0);
  assign h0_crc_zero = side_wr && rsp_zero;
  assign head_crc = cq_any ? cq_crc_q[cq_rd_q] : in_crc[0];
  assign rec_crc = h0_crc_zero ? '0 : head_crc;
  assign crc_ok = !h0_ctake || h0_crc_zero || cq_any || in_crc_v[0];
  assign crc_bad = h0_q.crc_cmp && (rec_crc != h0_q.crc_expect);
  assign head_cmpl = h0_valid && (!h0_need || ((rq_any || (in_cnt != '0)) && crc_ok));
  assign head_ready = h0_valid && (!h0_need || (rq_any && (!h0_ctake || h0_crc_zero || cq_any)));
  assign chan_wrt_irq = h0_q.irq;
  // The record address and the error log take the slot (with CRC_VALID bits 95:64 hold
  // the CRC32C instead).
  assign chan_wrt_index = h0_q.index;

  // Every other code takes precedence over CRC_MISMATCH.
  assign rsp_err = err_e'(rsp_code);

  always_comb begin
    chan_wrt_rec            = '0;
    chan_wrt_rec.user_tag   = h0_q.user_tag;
    chan_wrt_rec.desc_index = h0_q.index;
    chan_wrt_rec.phase      = h0_q.phase;
    chan_wrt_rec.err        = (h0_need && !h0_poison) ? rsp_err : h0_q.early_err;
    if (h0_crc && (rsp_err == ERR_OK) && crc_bad) chan_wrt_rec.err = ERR_CRC_MISMATCH;
    chan_wrt_rec.bytes     = (h0_need && rsp_wr) ? rsp_bytes : h0_q.bytes;
    chan_wrt_rec.eop       = (h0_need && rsp_wr && (cfg_dir == DIR_S2MM)) ? rsp_eop : h0_q.eop;
    // With CRC_VALID the CRC32C takes the place of DESC_INDEX (bits 95:64).
    chan_wrt_rec.crc_valid = h0_crc;
    if (h0_crc) {chan_wrt_rec.rsvd_b, chan_wrt_rec.desc_index} = rec_crc;
  end

  // ---------------------------------------------------------------- head flops
  logic                pop;
  logic                land;
  logic       [HW-1:0] keep_cnt;  // head entries left after the pop
  logic                bypass;  // the arriving entry goes straight to the flops
  cpl_entry_t          first_new;  // first entry appended to the flops
  logic                h0_en;
  logic                h1_en;
  cpl_entry_t          h0_d;
  cpl_entry_t          h1_d;
  logic       [HW-1:0] hcnt_d;

  assign pop              = wrt_chan_pop && h0_valid;
  assign land             = ram_chan_land && !flush;
  assign keep_cnt         = hcnt_q - HW'(pop);
  // Only when every older entry is in the flops or in flight, and there is room.
  assign bypass           = push && !ram_left && ((keep_cnt + HW'(land)) < HEAD_FULL);
  assign first_new        = land ? ram_chan_data : push_entry;

  assign chan_ram_rd_req  = pop && ram_left;
  assign chan_ram_rd_slot = ld_ptr_q[SW-1:0];
  assign chan_ram_wr_slot = wr_ptr_q[SW-1:0];

  always_comb begin
    h0_en = 1'b0;
    h0_d  = h1_q;
    if (keep_cnt == '0) begin
      h0_en = land || bypass;
      h0_d  = first_new;
    end else if (pop) begin
      h0_en = 1'b1;
      h0_d  = h1_q;
    end
  end

  always_comb begin
    h1_en = 1'b0;
    h1_d  = push_entry;
    if (keep_cnt == '0) begin
      h1_en = land && bypass;
      h1_d  = push_entry;
    end else if (keep_cnt == HW'(1)) begin
      h1_en = land || bypass;
      h1_d  = first_new;
    end
  end

  assign hcnt_d = keep_cnt + HW'(land) + HW'(bypass);

  always_ff @(posedge clk) begin
    if (h0_en) h0_q <= h0_d;
  end

  always_ff @(posedge clk) begin
    if (h1_en) h1_q <= h1_d;
  end

  // ---------------------------------------------------------------- queue pointers
  logic [PW-1:0] wr_ptr_d;
  logic [PW-1:0] rd_ptr_d;
  logic [PW-1:0] ld_ptr_d;

  assign wr_ptr_d = wr_ptr_q + PW'(push);
  assign rd_ptr_d = rd_ptr_q + PW'(pop);
  assign ld_ptr_d = ld_ptr_q + PW'(chan_ram_rd_req) + PW'(bypass);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ld_ptr_q <= '0;
      hcnt_q   <= '0;
    end else if (flush) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ld_ptr_q <= '0;
      hcnt_q   <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      ld_ptr_q <= ld_ptr_d;
      hcnt_q   <= hcnt_d;
    end
  end

  // Needs-response flags in queue order (head in bit 0), for the complete count.
  logic [DEPTH-1:0] need_d;
  logic [   CW-1:0] push_pos;

  assign push_pos = occ - CW'(pop);

  logic [DEPTH-1:0] cneed_d;

  always_comb begin
    need_d  = pop ? (need_q >> 1) : need_q;
    cneed_d = pop ? (cneed_q >> 1) : cneed_q;
    for (int j = 0; j < DEPTH; j++) begin
      if (push && (push_pos == CW'(j))) begin
        need_d[j]  = push_need;
        cneed_d[j] = push_need && seq_cpl_xfer.crc_en;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_q  <= '0;
      cneed_q <= '0;
    end else if (flush) begin
      need_q  <= '0;
      cneed_q <= '0;
    end else begin
      need_q  <= need_d;
      cneed_q <= cneed_d;
    end
  end

  // ---------------------------------------------------------------- response queue
  // Every response pairs with the oldest waiting entries, so it never overflows. When the
  // head takes the response arriving in the same cycle, that slot is written and popped
  // at once.
  logic                         rsp_pop;
  logic [DEPTH-1:0]             code_en;
  logic [DEPTH-1:0]             wbytes_en;
  logic [DEPTH-1:0][ ERR_W-1:0] code_d;
  logic [DEPTH-1:0][RQ_CCW-1:0] cchk_d;
  logic [DEPTH-1:0]             first_d;  // the first slot written in this cycle

  assign rsp_pop = pop && h0_need;

  // Check bits: one encoder of {zero-byte flag, write-side flag, code} per response
  // position, one of {EOP, BYTES} for the write-side response (one per cycle, position 0).
  logic                            wr_zero;
  logic [PREFETCH-1:0][ ERR_W-1:0] pos_code;
  logic [PREFETCH-1:0][RQ_CCW-1:0] pos_cchk;
  logic [  RQ_BCW-1:0]             wb_chk;

  assign wr_zero = wr_hit && (wr_cpl_rsp.bytes == '0);

  for (genvar i = 0; i < PREFETCH; i++) begin : g_rq_enc
    assign pos_code[i] = egr_hit ? egr_cpl_rsp.errs[i] : wr_cpl_rsp.err;
    ut_ecc_enc #(
        .DW(RQ_CDW)
    ) u_enc (
        .data ({wr_zero, wr_hit, pos_code[i]}),
        .check(pos_cchk[i])
    );
  end

  ut_ecc_enc #(
      .DW(RQ_BDW)
  ) u_enc_bytes (
      .data ({wr_cpl_rsp.eop, wr_cpl_rsp.bytes}),
      .check(wb_chk)
  );

  always_comb begin
    code_en   = '0;
    wbytes_en = '0;
    first_d   = '0;
    code_d    = rq_code_q;
    cchk_d    = rq_cchk_q;
    for (int i = 0; i < PREFETCH; i++) begin
      for (int s = 0; s < DEPTH; s++) begin
        if ((DEND_W'(i) < in_cnt) && (SW'(rq_wr_q + SW'(i)) == SW'(s))) begin
          code_en[s]   = 1'b1;
          code_d[s]    = pos_code[i];
          cchk_d[s]    = pos_cchk[i];
          wbytes_en[s] = wr_hit;
          first_d[s]   = (i == 0);
        end
      end
    end
  end

  // Injection: the bits of the stored word of the first slot written in the cycle
  // (positions at or above RQ_TW invert nothing; one position given twice is inverted once).
  logic [RQ_TW-1:0] inj_flip;

  assign inj_flip    = RQ_TW'(ut_ecc_pkg::ecc_flip_mask(ecc_chan_wr_inj, ecc_chan_inj));

  assign chan_ecc_wr = (in_cnt != '0);

  logic [SW-1:0] rq_wr_d;
  logic [SW-1:0] rq_rd_d;
  logic [CW-1:0] rq_cnt_d;

  assign rq_wr_d  = rq_wr_q + SW'(in_cnt);
  assign rq_rd_d  = rq_rd_q + SW'(rsp_pop);
  assign rq_cnt_d = rq_cnt_q + CW'(in_cnt) - CW'(rsp_pop);

  for (genvar s = 0; s < DEPTH; s++) begin : g_rq
    logic [RQ_TW-1:0] flip;

    assign flip = first_d[s] ? inj_flip : '0;

    always_ff @(posedge clk) begin
      if (code_en[s]) begin
        rq_code_q[s]   <= code_d[s] ^ flip[ERR_W-1:0];
        rq_wr_rsp_q[s] <= wr_hit ^ flip[ERR_W];
        rq_zero_q[s]   <= wr_zero ^ flip[ERR_W+1];
        rq_cchk_q[s]   <= cchk_d[s] ^ flip[RQ_DW+:RQ_CCW];
      end
    end

    always_ff @(posedge clk) begin
      if (wbytes_en[s]) begin
        rq_bytes_q[s] <= wr_cpl_rsp.bytes ^ flip[RQ_CDW+:BYTES_W];
        rq_eop_q[s]   <= wr_cpl_rsp.eop ^ flip[RQ_CDW+BYTES_W];
        rq_bchk_q[s]  <= wb_chk ^ flip[RQ_DW+RQ_CCW+:RQ_BCW];
      end
    end
  end

  // Decode of the head response (the oldest queued), in the record cycle. The {EOP, BYTES}
  // codeword is decoded only on a channel whose responses come from the write side (the only
  // ones that write it), so flops never written are never decoded or counted.
  // The decoders' valid outputs equal their valid inputs (no register stage).
  // verilator lint_off UNUSEDSIGNAL
  logic c_valid;
  logic b_valid;
  // verilator lint_on UNUSEDSIGNAL

  ut_ecc_dec #(
      .DW (RQ_CDW),
      .REG(1'b0)
  ) u_dec_code (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (rq_any),
      .data     ({rq_zero_q[rq_rd_q], rq_wr_rsp_q[rq_rd_q], rq_code_q[rq_rd_q]}),
      .check    (rq_cchk_q[rq_rd_q]),
      .valid_out(c_valid),
      .data_out ({rq_zero, rq_wr, rq_code}),
      .ce       (c_ce),
      .ue       (c_ue)
  );

  ut_ecc_dec #(
      .DW (RQ_BDW),
      .REG(1'b0)
  ) u_dec_bytes (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (rq_any && side_wr),
      .data     ({rq_eop_q[rq_rd_q], rq_bytes_q[rq_rd_q]}),
      .check    (rq_bchk_q[rq_rd_q]),
      .valid_out(b_valid),
      .data_out ({rq_eop, rq_bytes}),
      .ce       (b_ce),
      .ue       (b_ue)
  );

  assign rq_ce         = c_ce || b_ce;
  assign rq_ue         = c_ue || b_ue;

  // Errors are reported once, when the record that takes the queued response is popped.
  assign chan_ecc_ce   = rsp_pop && rq_any && rq_ce;
  assign chan_ecc_ue   = rsp_pop && rq_any && rq_ue;
  assign chan_ecc_slot = rq_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_q  <= '0;
      rq_rd_q  <= '0;
      rq_cnt_q <= '0;
    end else if (flush) begin
      rq_wr_q  <= '0;
      rq_rd_q  <= '0;
      rq_cnt_q <= '0;
    end else begin
      rq_wr_q  <= rq_wr_d;
      rq_rd_q  <= rq_rd_d;
      rq_cnt_q <= rq_cnt_d;
    end
  end

  // ---------------------------------------------------------------- CRC32C queue
  // Every result pairs with the oldest CRC_EN entries that have none, so it never
  // overflows (ut_cpl_chan_chk). A head that takes the result arriving in the same cycle
  // writes and pops that slot at once.
  logic          crc_pop;
  logic [SW-1:0] cq_wr_d;
  logic [SW-1:0] cq_rd_d;
  logic [CW-1:0] cq_cnt_d;

  assign crc_pop  = pop && h0_ctake && !h0_crc_zero;
  assign cq_wr_d  = cq_wr_q + SW'(in_crc_n);
  assign cq_rd_d  = cq_rd_q + SW'(crc_pop);
  assign cq_cnt_d = cq_cnt_q + in_crc_n - CW'(crc_pop);

  for (genvar s = 0; s < DEPTH; s++) begin : g_cq
    logic             wr_en;
    logic [CRC_W-1:0] wr_crc;

    always_comb begin
      wr_en  = 1'b0;
      wr_crc = in_crc[0];
      for (int i = 0; i < PREFETCH; i++) begin
        if (in_crc_v[i] && (SW'(cq_wr_q + SW'(i)) == SW'(s))) begin
          wr_en  = 1'b1;
          wr_crc = in_crc[i];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) cq_crc_q[s] <= wr_crc;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_wr_q  <= '0;
      cq_rd_q  <= '0;
      cq_cnt_q <= '0;
    end else if (flush) begin
      cq_wr_q  <= '0;
      cq_rd_q  <= '0;
      cq_cnt_q <= '0;
    end else begin
      cq_wr_q  <= cq_wr_d;
      cq_rd_q  <= cq_rd_d;
      cq_cnt_q <= cq_cnt_d;
    end
  end

  // ---------------------------------------------------------------- complete count
  // Entry j of the queue is complete, with all before it, when the entries up to j that
  // wait for a response are no more than the queued responses, and likewise for the CRC32C
  // results. Registered: the count is one cycle old; with the pop of that cycle subtracted
  // it never exceeds the truth (pushes, responses and results only add complete records;
  // an S2MM CRC_EN entry of 0 bytes, which takes no result, only lowers the count).
  logic [DEPTH-1:0] cmpl_vec;
  logic [   CW-1:0] cmpl_cnt_d;

  always_comb begin
    logic [CW-1:0] waiting;
    logic [CW-1:0] cwaiting;
    waiting    = '0;
    cwaiting   = '0;
    cmpl_cnt_d = '0;
    for (int j = 0; j < DEPTH; j++) begin
      waiting     = waiting + CW'(need_q[j]);
      cwaiting    = cwaiting + CW'(cneed_q[j]);
      cmpl_vec[j] = (CW'(j) < occ) && (waiting <= rq_cnt_q) && (cwaiting <= cq_cnt_q);
      cmpl_cnt_d  = cmpl_cnt_d + CW'(cmpl_vec[j]);
    end
  end

  // Records from the head to the ring end and to the next 4 KB boundary of the completion
  // ring, capped at the largest batch.
  logic [RING_W-1:0] ring_mask;
  logic [RING_W-1:0] ring_rest;  // records after the head before the ring end
  logic [    RW-1:0] page_slot;
  logic [    RW-1:0] page_rest;  // records after the head in its 4 KB page
  logic [    BW-1:0] limit_d;

  assign ring_mask = ~(RING_W'({RING_W{1'b1}}) << cfg_ring_log2);
  assign ring_rest = ring_mask & ~RING_W'(h0_q.index);
  assign page_slot = cfg_page_slot + h0_q.index[RW-1:0];
  assign page_rest = ~page_slot;

  always_comb begin
    limit_d = BATCH_CAP;
    if (ring_rest < RING_W'(CPL_MAX_BATCH - 1)) begin
      limit_d = BW'(ring_rest) + BATCH_ONE;
    end
    if ((page_rest < RW'(CPL_MAX_BATCH - 1)) && ((BW'(page_rest) + BATCH_ONE) < limit_d)) begin
      limit_d = BW'(page_rest) + BATCH_ONE;
    end
    if (h0_poison) limit_d = BATCH_ONE;
    if (!h0_valid) limit_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmpl_cnt_q <= '0;
      limit_q    <= '0;
      pop_q      <= 1'b0;
    end else begin
      cmpl_cnt_q <= flush ? '0 : cmpl_cnt_d;
      limit_q    <= flush ? '0 : limit_d;
      pop_q      <= pop;
    end
  end

  // ---------------------------------------------------------------- batch request
  logic [BW-1:0] cmpl_est;
  logic [BW-1:0] limit_est;
  logic [BW-1:0] want;  // records that make a full batch here
  logic [BW-1:0] batch_cnt;
  logic          zero_head;
  logic [BW-1:0] batch_n;
  logic          batch_on;
  logic          expired;
  logic          batch_req;

  assign cmpl_est = (cmpl_cnt_q > CW'(pop_q)) ? BW'(cmpl_cnt_q - CW'(pop_q)) : '0;
  assign limit_est = (limit_q > BW'(pop_q)) ? (limit_q - BW'(pop_q)) : '0;
  // A poisoned head goes alone (its index, the burst's address, is not trusted; the limit of
  // the record after it comes from that record's own index, a cycle after the pop).
  assign want      = h0_poison ? ((limit_est != '0) ? BATCH_ONE : '0)
                   : ((batch_max < limit_est) ? batch_max : limit_est);
  // A complete head of 0 bytes with CRC_EN, which the count leaves out, goes alone.
  assign batch_cnt = (cmpl_est < want) ? cmpl_est : want;
  assign zero_head = (batch_cnt == '0) && (want != '0) && head_ready && h0_ctake && h0_crc_zero;
  assign batch_n = zero_head ? BATCH_ONE : batch_cnt;
  assign batch_on = (batch_max > BATCH_ONE);
  assign expired = (btmr_q >= batch_timeout);
  assign batch_req = (batch_n != '0) && ((cmpl_est >= want) || expired || zero_head);

  // Batch timer: cycles the head record has been complete, restarted with each burst.
  logic [TIMER_W-1:0] btmr_d;

  always_comb begin
    btmr_d = btmr_q;
    if (!wrt_chan_collect && (btmr_q != '1)) btmr_d = btmr_q + 1'b1;
    if (flush || (pop && wrt_chan_first) || !head_ready) btmr_d = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      btmr_q <= '0;
    end else begin
      btmr_q <= btmr_d;
    end
  end

  assign chan_wrt_req = !drain && (batch_on ? batch_req : head_cmpl);
  assign chan_wrt_n   = batch_on ? batch_n : BATCH_ONE;

  assign chan_busy    = (occ != '0) || rq_any;

endmodule
