// ut_wr_btrack: B tracking and descriptor responses of the write engine.
// Entries (BT_ENTRIES: WR_BURSTS data bursts and null slots) are taken at the pop of a
// slot, from a free list (ut_wr_free). Each channel keeps two lists over next pointers:
// the retire order (every entry, pop order) and the B order (data entries without B). A B
// (BID = channel; BREADY is a flop, high from the first cycle after reset) answers the
// head of the channel's B order. When that entry is also the head of the retire order
// (per-channel flag in flops), it retires in the B cycle: its code (pre_err, else the B
// code: DECERR WR_DECODE, SLVERR or EXOKAY WR_SLAVE) is merged into the descriptor's first
// failing code, and an entry that ends its descriptor loads the response register, visible
// in the next cycle. An entry answered behind an older unretired one, and a null entry,
// retire from the head of their order in a later cycle (round robin among channels, one
// per cycle, yielding the response register to the B). A draining channel's entries
// retire without responses. A data entry marked poisoned by the W reader (a W word read
// with an uncorrectable ECC error; the mark always precedes the burst's B) answers
// ECC_UNCORR in place of its B code: pre_err, then ECC_UNCORR, then the B code.
// ECC (memory WR, instance 4): each entry's fields are stored with check bits, encoded at
// the push and decoded per entry (beside the head look-up: no added stage on the B-to-
// response path). A retire is the entry's read: a corrected entry is counted; an
// uncorrectable one halts its list's channel and answers ECC_UNCORR, and its end flag and
// the zero-ness of its BYTES come from flops outside the code, set at the push.
module ut_wr_btrack
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
  import ut_ecc_pkg::ecc_check_w;
(
    input logic clk,
    input logic rst_n,
    // Only drain of the channel commands is read.
    // verilator lint_off UNUSEDSIGNAL
    input chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    // entries from the issue pop stage
    input logic iss_bt_push_valid,
    input wr_bt_push_t iss_bt_push,
    output logic [BT_CNT_W-1:0] bt_iss_free,  // free entries (flops)
    output logic [BOUT_W-1:0] bt_iss_outst,  // data bursts before B
    output logic [BT_W-1:0] bt_iss_push_idx,  // entry of a push (flops)
    // poison of a data burst (W reader), before its B
    input logic iss_bt_ecc_valid,
    input logic [BT_W-1:0] iss_bt_ecc_idx,
    // data port write response
    input logic mb_valid,
    output logic wr_mb_ready,
    input axi_b_t mb,
    // response to the completion writer
    output logic wr_cpl_rsp_valid,
    output wr_rsp_t wr_cpl_rsp,
    // ECC of the entries (memory WR, instance 4): injection into the push, events of the
    // two retires of a cycle (0: the B retire, 1: the later retire)
    input logic eng_bt_wr_inj,
    // Only the bit positions are read here (arm and every act in the engine's ut_ecc_inj).
    // verilator lint_off UNUSEDSIGNAL
    input ecc_inj_t regs_bt_inj,
    // verilator lint_on UNUSEDSIGNAL
    output logic [1:0] bt_eng_ce,
    output logic [1:0] bt_eng_ue,
    output logic [1:0][BT_W-1:0] bt_eng_addr,
    output logic bt_eng_halt,  // an uncorrectable entry retired
    output logic [CH_W-1:0] bt_eng_halt_chan,
    // status
    output logic [NUM_CH-1:0] bt_busy
);

  localparam logic [BT_CNT_W-1:0] RONE = BT_CNT_W'(1);
  localparam logic [BOUT_W-1:0] DONE = BOUT_W'(1);

  if (BT_ENTRIES < 2) begin : g_chk_entries
    $fatal(1, "ut_wr_btrack: at least two tracking entries are needed");
  end

  localparam int ENT_W = $bits(wr_bt_entry_t);
  localparam int ENT_CW = ecc_check_w(ENT_W);
  localparam int ENT_TW = ENT_W + ENT_CW;

  // ---------------------------------------------------------------- state
  wr_bt_entry_t [BT_ENTRIES-1:0]               ent_q;  // fields, written at the push
  logic         [BT_ENTRIES-1:0][  ENT_CW-1:0] ent_chk_q;  // their check bits
  wr_bt_entry_t [BT_ENTRIES-1:0]               ent_d;  // decoded (corrected) fields
  logic         [BT_ENTRIES-1:0]               ent_ce;
  logic         [BT_ENTRIES-1:0]               ent_ue;
  err_e         [BT_ENTRIES-1:0]               ent_pre_err_ecc;  // pre_err, or ECC_UNCORR
  logic         [BT_ENTRIES-1:0][ BYTES_W-1:0] ent_bytes;  // BYTES of the response
  // The decoders are combinational (no valid used).
  // verilator lint_off UNUSEDSIGNAL
  logic         [BT_ENTRIES-1:0]               unused_dec_valid;
  // verilator lint_on UNUSEDSIGNAL
  logic         [BT_ENTRIES-1:0]               ans_q;  // answered (B received, or null)
  logic         [BT_ENTRIES-1:0][         1:0] bresp_q;  // B response of an answered entry
  logic         [BT_ENTRIES-1:0]               ecc_q;  // the burst's data was poisoned
  logic         [BT_ENTRIES-1:0]               end_q;  // ends its descriptor (trusted)
  logic         [BT_ENTRIES-1:0]               zero_q;  // of a 0-byte descriptor (trusted)
  logic         [BT_ENTRIES-1:0][    BT_W-1:0] rnext_q;  // retire-order successor
  logic         [BT_ENTRIES-1:0][    BT_W-1:0] dnext_q;  // B-order successor

  logic         [    NUM_CH-1:0][    BT_W-1:0] rhead_q;
  logic         [    NUM_CH-1:0][    BT_W-1:0] rtail_q;
  logic         [    NUM_CH-1:0][BT_CNT_W-1:0] rcnt_q;
  logic         [    NUM_CH-1:0]               hd_ans_q;  // the retire head is answered
  logic         [    NUM_CH-1:0]               hd_end_q;  // the retire head ends a descriptor
  logic         [    NUM_CH-1:0][    BT_W-1:0] dhead_q;
  logic         [    NUM_CH-1:0][    BT_W-1:0] dtail_q;
  logic         [    NUM_CH-1:0][  BOUT_W-1:0] dcnt_q;
  err_e         [    NUM_CH-1:0]               acc_q;  // first failing code of the open descriptor

  logic                                        bready_q;
  logic         [    BOUT_W-1:0]               outst_q;
  logic                                        rsp_valid_q;
  wr_rsp_t                                     rsp_q;

  // ---------------------------------------------------------------- free list
  logic                                        push;
  logic         [      BT_W-1:0]               push_idx;
  logic                                        push_data;
  logic                                        free_avail;
  logic                                        fast;
  logic                                        slow_go;
  logic         [      BT_W-1:0]               b_idx;
  logic         [      BT_W-1:0]               s_idx;

  assign push            = iss_bt_push_valid;
  assign bt_iss_push_idx = push_idx;
  assign push_data       = push && !iss_bt_push.null_slot;

  ut_wr_free #(
      .N    (BT_ENTRIES),
      .BASE (0),
      .IDX_W(BT_W)
  ) u_free (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc       (push),
      .head        (push_idx),
      .avail       (free_avail),
      .free_a_valid(fast),
      .free_a_idx  (b_idx),
      .free_b_valid(slow_go),
      .free_b_idx  (s_idx),
      .count       (bt_iss_free)
  );

  // Code of a burst's own events: its data read from the write buffer with an
  // uncorrectable error comes before its write response.
  function automatic err_e burst_code(logic poisoned, logic [1:0] resp);
    return poisoned ? ERR_ECC_UNCORR : b_code(resp);
  endfunction

  // ---------------------------------------------------------------- B handshake
  logic            b_fire;
  logic [CH_W-1:0] b_chan;
  logic            mark;  // B of an entry behind an answered retire head
  logic            fast_rsp;  // the B ends a descriptor: it takes the response register
  err_e            fast_code;

  always_comb begin
    b_fire = mb_valid && bready_q;
    b_chan = mb.id[CH_W-1:0];
    b_idx = dhead_q[b_chan];
    fast = b_fire && !hd_ans_q[b_chan];
    mark = b_fire && hd_ans_q[b_chan];
    fast_rsp = fast && hd_end_q[b_chan];
    fast_code = first_err(acc_q[b_chan],
                          first_err(ent_pre_err_ecc[b_idx], burst_code(ecc_q[b_idx], mb.resp)));
  end

  // ---------------------------------------------------------------- later retires
  logic [NUM_CH-1:0] s_req;
  logic              s_valid;
  logic [NUM_CH-1:0] s_grant;
  logic [  CH_W-1:0] s_chan;
  logic              s_rsp;
  err_e              s_code;

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      s_req[c] = (rcnt_q[c] != '0) && hd_ans_q[c];
    end
  end

  ut_rr_arb #(
      .N(NUM_CH)
  ) u_retire_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (s_req),
      .advance    (slow_go),
      .grant_valid(s_valid),
      .grant      (s_grant),
      .grant_idx  (s_chan)
  );

  always_comb begin
    s_idx = rhead_q[s_chan];
    slow_go = s_valid && !(hd_end_q[s_chan] && fast_rsp);
    s_rsp = slow_go && hd_end_q[s_chan];
    s_code = first_err(acc_q[s_chan],
                       first_err(ent_pre_err_ecc[s_idx], burst_code(ecc_q[s_idx], bresp_q[s_idx])));
  end

  // ---------------------------------------------------------------- response register
  logic               rsp_load;
  wr_rsp_t            rsp_d;
  logic    [CH_W-1:0] rsp_chan;
  logic    [BT_W-1:0] rsp_idx;

  always_comb begin
    rsp_load    = fast_rsp || s_rsp;
    rsp_chan    = fast_rsp ? b_chan : s_chan;
    rsp_idx     = fast_rsp ? b_idx : s_idx;
    rsp_d.chan  = rsp_chan;
    rsp_d.bytes = ent_bytes[rsp_idx];
    rsp_d.eop   = ent_d[rsp_idx].desc_eop;
    rsp_d.err   = fast_rsp ? fast_code : s_code;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
      outst_q     <= '0;
    end else begin
      bready_q    <= 1'b1;
      rsp_valid_q <= rsp_load && !ctl_all_cmd[rsp_chan].drain;
      outst_q     <= outst_q + BOUT_W'(push_data) - BOUT_W'(b_fire);
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) rsp_q <= rsp_d;
  end

  assign wr_mb_ready      = bready_q;
  assign wr_cpl_rsp_valid = rsp_valid_q;
  assign wr_cpl_rsp       = rsp_q;
  assign bt_iss_outst     = outst_q;

  // ---------------------------------------------------------------- successors of the heads
  logic [BT_W-1:0] b_rnext;  // retire successor of the B entry (fast retire)
  logic [BT_W-1:0] s_rnext;  // retire successor of the later-retired entry
  logic [BT_W-1:0] b_dnext;  // B-order successor of the B entry

  assign b_rnext = rnext_q[b_idx];
  assign s_rnext = rnext_q[s_idx];
  assign b_dnext = dnext_q[b_idx];

  // ---------------------------------------------------------------- per-channel lists
  logic [NUM_CH-1:0] rkeep;  // the retire order keeps an entry this cycle
  logic [NUM_CH-1:0] dkeep;  // the B order keeps an entry this cycle

  for (genvar c = 0; c < NUM_CH; c++) begin : g_chan
    logic                rm_f;
    logic                rm_s;
    logic                rm;
    logic [    BT_W-1:0] rm_next;
    logic                add;
    logic                dadd;
    logic                drm;
    logic [BT_CNT_W-1:0] rcnt_d;
    logic [    BT_W-1:0] rhead_d;
    logic                hd_ans_d;
    logic                hd_end_d;
    logic [  BOUT_W-1:0] dcnt_d;
    logic [    BT_W-1:0] dhead_d;
    err_e                acc_d;

    always_comb begin
      rm_f     = fast && (b_chan == CH_W'(c));
      rm_s     = slow_go && (s_chan == CH_W'(c));
      rm       = rm_f || rm_s;
      rm_next  = rm_f ? b_rnext : s_rnext;
      add      = push && (iss_bt_push.chan == CH_W'(c));
      dadd     = add && !iss_bt_push.null_slot;
      drm      = b_fire && (b_chan == CH_W'(c));
      rkeep[c] = (rcnt_q[c] != '0) && !(rm && (rcnt_q[c] == RONE));
      dkeep[c] = (dcnt_q[c] != '0) && !(drm && (dcnt_q[c] == DONE));
    end

    // Retire order and the head flags. A new head that is answered in this cycle (its B
    // arrives while the older head retires) takes the answer with it.
    always_comb begin
      rcnt_d   = rcnt_q[c] + BT_CNT_W'(add) - BT_CNT_W'(rm);
      rhead_d  = rhead_q[c];
      hd_ans_d = hd_ans_q[c];
      hd_end_d = hd_end_q[c];
      if ((rm && (rcnt_q[c] == RONE)) || (!rm && (rcnt_q[c] == '0))) begin
        rhead_d  = push_idx;
        hd_ans_d = iss_bt_push.null_slot;
        hd_end_d = iss_bt_push.desc_end;
      end else if (rm) begin
        rhead_d  = rm_next;
        hd_ans_d = ans_q[rm_next] || (mark && (b_idx == rm_next));
        hd_end_d = end_q[rm_next];
      end
    end

    // B order.
    always_comb begin
      dcnt_d  = dcnt_q[c] + BOUT_W'(dadd) - BOUT_W'(drm);
      dhead_d = dhead_q[c];
      if (drm) begin
        dhead_d = (dcnt_q[c] == DONE) ? push_idx : b_dnext;
      end else if (dcnt_q[c] == '0) begin
        dhead_d = push_idx;
      end
    end

    // First failing code of the open descriptor; cleared at its end and while draining.
    always_comb begin
      acc_d = acc_q[c];
      if (ctl_all_cmd[c].drain) begin
        acc_d = ERR_OK;
      end else if (rm_f) begin
        acc_d = hd_end_q[c] ? ERR_OK : fast_code;
      end else if (rm_s) begin
        acc_d = hd_end_q[c] ? ERR_OK : s_code;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rhead_q[c]  <= '0;
        rtail_q[c]  <= '0;
        rcnt_q[c]   <= '0;
        hd_ans_q[c] <= 1'b0;
        hd_end_q[c] <= 1'b0;
        dhead_q[c]  <= '0;
        dtail_q[c]  <= '0;
        dcnt_q[c]   <= '0;
        acc_q[c]    <= ERR_OK;
      end else begin
        rhead_q[c]  <= rhead_d;
        rcnt_q[c]   <= rcnt_d;
        hd_ans_q[c] <= hd_ans_d;
        hd_end_q[c] <= hd_end_d;
        dhead_q[c]  <= dhead_d;
        dcnt_q[c]   <= dcnt_d;
        acc_q[c]    <= acc_d;
        if (add) rtail_q[c] <= push_idx;
        if (dadd) dtail_q[c] <= push_idx;
      end
    end

    assign bt_busy[c] = (rcnt_q[c] != '0) || (rsp_valid_q && (rsp_q.chan == CH_W'(c)));
  end

  // ---------------------------------------------------------------- per-entry state
  logic                    rnext_we;
  logic         [BT_W-1:0] rnext_addr;
  logic                    dnext_we;
  logic         [BT_W-1:0] dnext_addr;
  wr_bt_entry_t            push_ent;

  always_comb begin
    rnext_we            = push && rkeep[iss_bt_push.chan];
    rnext_addr          = rtail_q[iss_bt_push.chan];
    dnext_we            = push_data && dkeep[iss_bt_push.chan];
    dnext_addr          = dtail_q[iss_bt_push.chan];
    push_ent.null_slot  = iss_bt_push.null_slot;
    push_ent.desc_end   = iss_bt_push.desc_end;
    push_ent.desc_eop   = iss_bt_push.desc_eop;
    push_ent.desc_bytes = iss_bt_push.desc_bytes;
    push_ent.pre_err    = iss_bt_push.pre_err;
  end

  // ECC: the entry's stored word {check, fields}, with the injection of this push (bits
  // bit0, and bit1 with dbl, inverted; positions at or above ENT_TW are ignored).
  logic [ENT_CW-1:0] push_chk;
  logic [ENT_TW-1:0] push_inj_mask;
  logic [ENT_TW-1:0] push_word;

  ut_ecc_enc #(
      .DW(ENT_W)
  ) u_enc (
      .data (push_ent),
      .check(push_chk)
  );

  assign push_inj_mask    = ENT_TW'(ut_ecc_pkg::ecc_flip_mask(eng_bt_wr_inj, regs_bt_inj));
  assign push_word        = {push_chk, push_ent} ^ push_inj_mask;

  // Retires are the reads of an entry: the B retire (b_idx) and the later retire (s_idx).
  // An uncorrectable entry is of the channel whose list holds it: that channel halts (its
  // response's EOP and bytes are as read except the zero-ness of the bytes, its code merged
  // with ECC_UNCORR). The B retire's channel is reported when both retire such an entry.
  assign bt_eng_ce        = {slow_go && ent_ce[s_idx], fast && ent_ce[b_idx]};
  assign bt_eng_ue        = {slow_go && ent_ue[s_idx], fast && ent_ue[b_idx]};
  assign bt_eng_addr      = {s_idx, b_idx};
  assign bt_eng_halt      = |bt_eng_ue;
  assign bt_eng_halt_chan = bt_eng_ue[0] ? b_chan : s_chan;

  for (genvar e = 0; e < BT_ENTRIES; e++) begin : g_ent
    logic push_e;
    logic mark_e;

    // A decoder per entry: the corrected fields wait at the entry multiplexers' inputs
    // while the channel heads are looked up.
    ut_ecc_dec #(
        .DW (ENT_W),
        .REG(1'b0)
    ) u_dec (
        .clk      (clk),
        .rst_n    (rst_n),
        .valid    (1'b1),
        .data     (ent_q[e]),
        .check    (ent_chk_q[e]),
        .valid_out(unused_dec_valid[e]),
        .data_out (ent_d[e]),
        .ce       (ent_ce[e]),
        .ue       (ent_ue[e])
    );

    assign push_e = push && (push_idx == BT_W'(e));
    assign mark_e = mark && (b_idx == BT_W'(e));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ans_q[e] <= 1'b0;
      end else if (push_e) begin
        ans_q[e] <= iss_bt_push.null_slot;
      end else if (mark_e) begin
        ans_q[e] <= 1'b1;
      end
    end

    // Trusted copies of what decides the responses (their count and the completion
    // writer's CRC32C take from BYTES == 0), written at the push beside the coded word.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        end_q[e]  <= 1'b0;
        zero_q[e] <= 1'b0;
      end else if (push_e) begin
        end_q[e]  <= iss_bt_push.desc_end;
        zero_q[e] <= (iss_bt_push.desc_bytes == '0);
      end
    end

    // An uncorrectable entry's code is ECC_UNCORR (its pre-code is not trusted, and the
    // code wins over the B code). Its BYTES are as read but keep the trusted zero-ness: 0
    // for a 0-byte descriptor, bit 0 set when a non-zero count reads 0. For every other
    // entry both are the stored fields unchanged.
    assign ent_pre_err_ecc[e] = ent_ue[e] ? ERR_ECC_UNCORR : ent_d[e].pre_err;
    assign ent_bytes[e] = zero_q[e] ? '0 :
        (ent_d[e].desc_bytes | BYTES_W'(ent_d[e].desc_bytes == '0));

    // Datapath fields: read only while the entry is in a list.
    always_ff @(posedge clk) begin
      if (push_e) begin
        ent_q[e]     <= push_word[ENT_W-1:0];
        ent_chk_q[e] <= push_word[ENT_TW-1:ENT_W];
      end
    end

    // Poison mark: cleared at the push, set by the W reader before the entry's B.
    always_ff @(posedge clk) begin
      if (push_e) begin
        ecc_q[e] <= 1'b0;
      end else if (iss_bt_ecc_valid && (iss_bt_ecc_idx == BT_W'(e))) begin
        ecc_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push_e) begin
        bresp_q[e] <= AXI_RESP_OKAY;
      end else if (mark_e) begin
        bresp_q[e] <= mb.resp;
      end
    end

    always_ff @(posedge clk) begin
      if (rnext_we && (rnext_addr == BT_W'(e))) rnext_q[e] <= push_idx;
    end

    always_ff @(posedge clk) begin
      if (dnext_we && (dnext_addr == BT_W'(e))) dnext_q[e] <= push_idx;
    end
  end

  // The null and end flags of the coded word are not read: a retire takes them from flops
  // set at the push (ans_q, end_q), which a poisoned word cannot change.
  logic [BT_ENTRIES-1:0] ent_flags_unread;

  for (genvar e = 0; e < BT_ENTRIES; e++) begin : g_flags_unread
    assign ent_flags_unread[e] = ent_d[e].null_slot ^ ent_d[e].desc_end;
  end

  // The grant vector and free flag are read by the checker only.
  // verilator lint_off UNUSEDSIGNAL
  logic unused_status;
  // verilator lint_on UNUSEDSIGNAL
  assign unused_status = ^{s_grant, free_avail, ent_flags_unread};

endmodule
