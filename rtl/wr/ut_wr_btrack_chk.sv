// ut_wr_btrack_chk: assertions of the B tracking (ut_wr_btrack), bound below.
// BREADY high whenever BVALID is high after reset; a B only for an ID with a data burst
// in its B order; a B that retires at once answers the head of the channel's retire order;
// data bursts before their B never above WR_BURSTS; entries pushed only with a free entry
// and the lists and the free list add up to BT_ENTRIES; one response per descriptor end
// (responses never above the ends taken, counted here per channel and cleared by drain),
// none for a channel that drained in the retire cycle. A poison mark only for a data
// entry in a B order whose B has not come (nor comes in the same cycle); a poisoned
// burst's code is ECC_UNCORR in place of its B code. An entry pushed with a double-bit
// injection (uncorrectable) answers ECC_UNCORR in place of its code; a response it ends
// still comes in order, with BYTES zero exactly when the pushed count is, EOP unchecked.
module ut_wr_btrack_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input chan_cmd_t [    NUM_CH-1:0]               ctl_all_cmd,
    input logic                                     mb_valid,
    input logic                                     wr_mb_ready,
    input logic      [  AXI_ID_W-1:0]               mb_id,
    input logic                                     fast,
    input logic                                     iss_bt_push_valid,
    input logic      [      CH_W-1:0]               push_chan,
    input logic                                     push_end,
    input logic      [  BT_CNT_W-1:0]               bt_iss_free,
    input logic      [    BOUT_W-1:0]               outst_q,
    input logic      [    NUM_CH-1:0][BT_CNT_W-1:0] rcnt_q,
    input logic      [    NUM_CH-1:0][  BOUT_W-1:0] dcnt_q,
    input logic      [    NUM_CH-1:0][    BT_W-1:0] rhead_q,
    input logic      [    NUM_CH-1:0][    BT_W-1:0] dhead_q,
    input logic                                     wr_cpl_rsp_valid,
    input logic      [      CH_W-1:0]               rsp_chan,
    // response order and codes (the formal properties at the end)
    input logic                                     push_null,
    input logic                                     push_eop,
    input logic      [   BYTES_W-1:0]               push_bytes,
    input err_e                                     push_pre,
    input logic      [           1:0]               mb_resp,
    input logic      [   BYTES_W-1:0]               rsp_bytes,
    input logic                                     rsp_eop,
    input err_e                                     rsp_err,
    input logic      [    NUM_CH-1:0]               bt_busy,
    // poison marks of the W reader
    input logic                                     iss_bt_ecc_valid,
    input logic      [      BT_W-1:0]               iss_bt_ecc_idx,
    input logic      [BT_ENTRIES-1:0]               ans_q,
    input logic      [      BT_W-1:0]               push_idx,
    // injection into the push (memory WR, instance 4)
    input logic                                     eng_bt_wr_inj,
    input ecc_inj_t                                 regs_bt_inj
);

  logic [CH_W-1:0] b_chan;
  logic            b_fire;
  logic            started_q;  // the first cycle after reset has passed

  assign b_chan = mb_id[CH_W-1:0];
  assign b_fire = mb_valid && wr_mb_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- B channel
  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) (started_q && mb_valid) |-> wr_mb_ready)
  else $error("ut_wr_btrack: BREADY low while BVALID is high");

  a_bid_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_fire |-> ((int'(mb_id) < NUM_CH) && (dcnt_q[b_chan] != '0)))
  else $error("ut_wr_btrack: B for an ID with no burst outstanding");

  a_fast_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    fast |-> ((rcnt_q[b_chan] != '0) && (rhead_q[b_chan] == dhead_q[b_chan])))
  else $error("ut_wr_btrack: B retired at once but its entry is not the retire head");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outst_q) <= WR_BURSTS)
  else $error("ut_wr_btrack: more than WR_BURSTS bursts before their B");

  // ---------------------------------------------------------------- entries
  int ent_sum;
  int data_sum;

  always_comb begin
    ent_sum  = 0;
    data_sum = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      ent_sum += int'(rcnt_q[c]);
      data_sum += int'(dcnt_q[c]);
    end
  end

  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_bt_push_valid |-> (bt_iss_free != '0))
  else $error("ut_wr_btrack: entry pushed with no free entry");

  a_entries_add_up :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ent_sum + int'(bt_iss_free) == BT_ENTRIES) && (data_sum == int'(outst_q)))
  else $error("ut_wr_btrack: lists and free list do not add up");

  // ---------------------------------------------------------------- responses
  // Descriptor ends taken and not yet answered, per channel.
  int                ends_q  [NUM_CH];
  logic [NUM_CH-1:0] drain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) ends_q[c] <= 0;
      drain_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CH; c++) begin
        drain_q[c] <= ctl_all_cmd[c].drain;
        if (ctl_all_cmd[c].drain) begin
          ends_q[c] <= 0;
        end else begin
          ends_q[c] <= ends_q[c]
              + int'(iss_bt_push_valid && push_end && (push_chan == CH_W'(c)))
              - int'(wr_cpl_rsp_valid && (rsp_chan == CH_W'(c)));
        end
      end
    end
  end

  a_rsp_per_end :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_rsp_valid |-> (ends_q[rsp_chan] > 0))
  else $error("ut_wr_btrack: response without a descriptor end");

  a_rsp_no_drain :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cpl_rsp_valid |-> !drain_q[rsp_chan])
  else $error("ut_wr_btrack: response of a channel that was draining");


  // ---------------------------------------------------------------- response order model
  // The properties of the formal proof (dv/formal/ut_wr_btrack), on a reference model of
  // the channel orders: per channel, the entries pushed (null, descriptor end, EOP, bytes,
  // pre-code, uncorrectable by injection) and the codes of the B handshakes of its ID, which
  // answer the channel's data bursts in push order. After each cycle the model forms, per
  // channel, the response its oldest descriptor must give: ready once its end is pushed and
  // each of its data bursts has its B, with the end's bytes and EOP and the first failing
  // code in burst order (pre-code, else the B code; ECC_UNCORR for an uncorrectable entry).
  // A response pops that descriptor. A drain discards the channel's model state (no
  // response; the drain ends only when the channel is idle). Checked: every response is the
  // channel's oldest descriptor, ready, with its fields (when its end entry is
  // uncorrectable: the zero-ness of BYTES only); with no push and no B for BT_ENTRIES + 2
  // cycles and no data burst awaiting B, every entry is free, no burst is counted and no
  // channel is busy (no response lost).
  typedef struct packed {
    logic               null_slot;
    logic               desc_end;
    logic               desc_eop;
    logic [BYTES_W-1:0] desc_bytes;
    err_e               pre_err;
    logic               ue;          // stored with a double-bit injection
  } om_ent_t;

  localparam int OM_QUIET = BT_ENTRIES + 2;

  // Poison marks per entry, set by the W reader, taken by the entry's B (the entry of a B
  // is the head of its channel's B order). Null flags per entry, from the push (never from
  // the entry's stored word, which an injection may have made uncorrectable).
  logic [BT_ENTRIES-1:0] om_poison_q;
  logic [BT_ENTRIES-1:0] om_null_q;
  logic [      BT_W-1:0] om_b_idx;

  assign om_b_idx = dhead_q[b_chan];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      om_poison_q <= '0;
      om_null_q   <= '0;
    end else begin
      if (b_fire) om_poison_q[om_b_idx] <= 1'b0;
      if (iss_bt_ecc_valid) om_poison_q[iss_bt_ecc_idx] <= 1'b1;
      if (iss_bt_push_valid) om_null_q[push_idx] <= push_null;
    end
  end

  a_poison_before_b :
  assert property (@(posedge clk) disable iff (!rst_n)
    iss_bt_ecc_valid |-> !ans_q[iss_bt_ecc_idx] && !om_null_q[iss_bt_ecc_idx]
                         && !(b_fire && (om_b_idx == iss_bt_ecc_idx)))
  else $error("ut_wr_btrack: poison mark for an answered, null or answering entry");

  // Injection into this cycle's push: the stored word {check, fields} has its inverted
  // positions below ENT_TW; the fields form one codeword (ENT_W <= 64), so two inverted
  // positions make it uncorrectable (SEC-DED), one is corrected.
  localparam int ENT_W = $bits(wr_bt_entry_t);
  localparam int ENT_TW = ENT_W + ut_ecc_pkg::ecc_check_w(ENT_W);

  if (ENT_W > ut_ecc_pkg::ECC_CW_DATA) begin : g_chk_one_codeword
    $fatal(1, "ut_wr_btrack_chk: the entry is taken as one codeword");
  end

  logic [ENT_TW-1:0] push_inj_mask;
  logic              push_ue;

  assign push_inj_mask = ENT_TW'(ut_ecc_pkg::ecc_flip_mask(eng_bt_wr_inj, regs_bt_inj));
  assign push_ue       = ($countones(push_inj_mask) == 2);

  om_ent_t om_ent_q[NUM_CH][$];
  err_e om_bcode_q[NUM_CH][$];  // codes of the B handshakes, in order
  logic [NUM_CH-1:0] om_ready_q;
  logic [NUM_CH-1:0][BYTES_W-1:0] om_bytes_q;
  logic [NUM_CH-1:0] om_eop_q;
  logic [NUM_CH-1:0] om_ue_q;  // the end entry is uncorrectable
  err_e [NUM_CH-1:0] om_code_q;
  int om_quiet_q;
  int om_dout_q;  // data bursts awaiting B

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        om_ent_q[c].delete();
        om_bcode_q[c].delete();
      end
      om_ready_q <= '0;
      om_quiet_q <= 0;
      om_dout_q  <= 0;
    end else begin
      // A response pops the channel's oldest descriptor: its entries and the B codes of
      // its data bursts.
      if (wr_cpl_rsp_valid) begin
        for (int c = 0; c < NUM_CH; c++) begin
          if (rsp_chan == CH_W'(c)) begin
            while (om_ent_q[c].size() != 0) begin
              logic e_null;
              logic e_end;
              e_null = om_ent_q[c][0].null_slot;
              e_end  = om_ent_q[c][0].desc_end;
              void'(om_ent_q[c].pop_front());
              if (!e_null && (om_bcode_q[c].size() != 0)) void'(om_bcode_q[c].pop_front());
              if (e_end) break;
            end
          end
        end
      end
      if (iss_bt_push_valid) begin
        om_ent_q[int'(push_chan)].push_back('{null_slot: push_null, desc_end: push_end,
                                            desc_eop: push_eop, desc_bytes: push_bytes,
                                            pre_err: push_pre, ue: push_ue});
      end
      if (mb_valid && wr_mb_ready && (int'(b_chan) < NUM_CH)) begin
        om_bcode_q[int'(b_chan)].push_back(om_poison_q[om_b_idx] ? ERR_ECC_UNCORR : b_code(mb_resp
                                           ));
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (ctl_all_cmd[c].drain) begin
          om_ent_q[c].delete();
          om_bcode_q[c].delete();
        end
      end
      // The response each channel's oldest descriptor must give.
      for (int c = 0; c < NUM_CH; c++) begin
        int   nd;
        logic ready;
        err_e code;
        nd    = 0;
        ready = 1'b0;
        code  = ERR_OK;
        om_bytes_q[c] <= '0;
        om_eop_q[c]   <= 1'b0;
        om_ue_q[c]    <= 1'b0;
        for (int i = 0; i < om_ent_q[c].size(); i++) begin
          err_e ec;
          ec = om_ent_q[c][i].pre_err;
          if (!om_ent_q[c][i].null_slot) begin
            if (nd < om_bcode_q[c].size()) ec = first_err(ec, om_bcode_q[c][nd]);
            nd++;
          end
          if (om_ent_q[c][i].ue) ec = ERR_ECC_UNCORR;
          code = first_err(code, ec);
          if (om_ent_q[c][i].desc_end) begin
            ready = (nd <= om_bcode_q[c].size());
            om_bytes_q[c] <= om_ent_q[c][i].desc_bytes;
            om_eop_q[c]   <= om_ent_q[c][i].desc_eop;
            om_ue_q[c]    <= om_ent_q[c][i].ue;
            break;
          end
        end
        om_ready_q[c] <= ready;
        om_code_q[c]  <= code;
      end
      om_dout_q <= om_dout_q + int'(iss_bt_push_valid && !push_null)
                 - int'(mb_valid && wr_mb_ready);
      if (iss_bt_push_valid || mb_valid) om_quiet_q <= 0;
      else if (om_quiet_q < OM_QUIET) om_quiet_q <= om_quiet_q + 1;
    end
  end

  a_rsp_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_cpl_rsp_valid && !om_ue_q[rsp_chan]) |->
      om_ready_q[rsp_chan] && (rsp_bytes == om_bytes_q[rsp_chan])
      && (rsp_eop == om_eop_q[rsp_chan]))
  else $error("ut_wr_btrack: response not the oldest descriptor of its channel after its Bs");

  // An uncorrectable end entry: its response still comes in order (one per end, the end
  // flag being trusted), and BYTES is zero exactly when the pushed count is (the completion
  // writer's CRC32C take depends on it); bytes and EOP are otherwise as read.
  a_rsp_poison :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_cpl_rsp_valid && om_ue_q[rsp_chan]) |->
      om_ready_q[rsp_chan] && ((rsp_bytes == '0) == (om_bytes_q[rsp_chan] == '0)))
  else $error("ut_wr_btrack: uncorrectable end's response out of order or BYTES zero-ness");

  a_rsp_first_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_cpl_rsp_valid |-> (rsp_err == om_code_q[rsp_chan]))
  else $error("ut_wr_btrack: response code is not the first failing code of the descriptor");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((om_quiet_q >= OM_QUIET) && (om_dout_q == 0)) |->
      ((int'(bt_iss_free) == BT_ENTRIES) && (outst_q == '0) && (bt_busy == '0)
       && !wr_cpl_rsp_valid))
  else $error("ut_wr_btrack: entries or a response left after the bus went quiet");

endmodule

bind ut_wr_btrack ut_wr_btrack_chk u_wr_btrack_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_all_cmd      (ctl_all_cmd),
    .mb_valid         (mb_valid),
    .wr_mb_ready      (wr_mb_ready),
    .mb_id            (mb.id),
    .fast             (fast),
    .iss_bt_push_valid(iss_bt_push_valid),
    .push_chan        (iss_bt_push.chan),
    .push_end         (iss_bt_push.desc_end),
    .bt_iss_free      (bt_iss_free),
    .outst_q          (outst_q),
    .rcnt_q           (rcnt_q),
    .dcnt_q           (dcnt_q),
    .rhead_q          (rhead_q),
    .dhead_q          (dhead_q),
    .wr_cpl_rsp_valid (wr_cpl_rsp_valid),
    .rsp_chan         (wr_cpl_rsp.chan),
    .push_null        (iss_bt_push.null_slot),
    .push_eop         (iss_bt_push.desc_eop),
    .push_bytes       (iss_bt_push.desc_bytes),
    .push_pre         (iss_bt_push.pre_err),
    .mb_resp          (mb.resp),
    .rsp_bytes        (wr_cpl_rsp.bytes),
    .rsp_eop          (wr_cpl_rsp.eop),
    .rsp_err          (wr_cpl_rsp.err),
    .bt_busy          (bt_busy),
    .iss_bt_ecc_valid (iss_bt_ecc_valid),
    .iss_bt_ecc_idx   (iss_bt_ecc_idx),
    .ans_q            (ans_q),
    .push_idx         (bt_iss_push_idx),
    .eng_bt_wr_inj    (eng_bt_wr_inj),
    .regs_bt_inj      (regs_bt_inj)
);
