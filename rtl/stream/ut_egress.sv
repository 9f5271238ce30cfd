// ut_egress: egress AXI4-Stream port.
// Two-entry output buffer (output register and skid register): TVALID, TDATA, TKEEP,
// TLAST and TID come from the output register, egr_pack_ready is high while the skid
// register is empty (registered), so TREADY enters one register stage and one beat per
// cycle is sustained. TKEEP is lanes 0 to count-1 (expanded before the flops), TID is the
// channel. A beat once offered is held with stable payload until accepted, also during a
// drain; a beat of a draining channel in the skid register is discarded unoffered. A
// packet left open on the stream by a drain is closed with one null beat (TKEEP zero,
// TLAST, TID of the channel) before any other channel's beat is taken.
// ECC (memory ECC_M_EGR): the data of each beat is encoded as it is taken (ut_ecc_enc) and
// the check bits stay with it in the skid and output registers; TDATA is the output
// register's data through the decoder (ut_ecc_dec, combinational: corrected; TVALID, TKEEP,
// TLAST and TID stay straight from flops). A beat accepted with an uncorrectable error is
// delivered as stored and gives ERR_ECC_UNCORR to the descriptors that end in it or, if its
// packet goes on, to the first descriptor that ends after it (codes other than ERR_OK
// stand). Events counted once per beat, at its acceptance.
// Latency: packed beat accepted to TVALID one cycle. On acceptance of a beat that ends
// descriptors, one registered response pulse to the completion writer in the next cycle
// (none while the channel drains).
module ut_egress
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  chan_cmd_t [    NUM_CH-1:0] ctl_all_cmd,
    // packed beats from the packer
    input  logic                       pack_egr_valid,
    output logic                       egr_pack_ready,
    input  pkt_beat_t                  pack_egr_beat,
    // egress AXI4-Stream
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic      [  STREAM_W-1:0] m_axis_tdata,
    output logic      [STREAM_W/8-1:0] m_axis_tkeep,
    output logic                       m_axis_tlast,
    output logic      [      CH_W-1:0] m_axis_tid,
    // responses to the completion writer
    output logic                       egr_cpl_rsp_valid,
    output egr_rsp_t                   egr_cpl_rsp,
    // ECC injection and events (memory ECC_M_EGR)
    input  ecc_inj_t                   regs_egr_ecc_inj,
    output ecc_evt_t                   egr_regs_ecc_evt,
    // status
    output logic      [    NUM_CH-1:0] egr_ctl_busy
);

  localparam int CW = ut_ecc_pkg::ecc_check_w(DATA_W);
  localparam int TW = DATA_W + CW;

  // One buffered beat, AXI4-Stream fields and the descriptor ends.
  typedef struct packed {
    logic [CW-1:0]                  check;      // SEC-DED check bits of data
    logic [STREAM_W-1:0]            data;
    logic [STREAM_W/8-1:0]          keep;
    logic                           last;
    logic [CH_W-1:0]                chan;
    logic [DEND_W-1:0]              desc_ends;
    logic [PREFETCH-1:0][ERR_W-1:0] desc_errs;
  } egr_beat_t;

  if (STREAM_W != DATA_W) begin : g_chk_width
    $fatal(1, "ut_egress: STREAM_W must equal DATA_W");
  end

  // ---------------------------------------------------------------- state
  logic out_valid_q;  // output register holds the offered beat
  egr_beat_t out_q;
  logic skid_valid_q;  // skid register holds a beat
  egr_beat_t skid_q;
  logic rsp_valid_q;
  egr_rsp_t rsp_q;
  logic open_q;  // a beat without TLAST was accepted: a packet is open on the stream
  logic [CH_W-1:0] open_chan_q;  // the open packet's channel

  // ---------------------------------------------------------------- input beat
  egr_beat_t in_beat;

  logic [CW-1:0] in_check;

  ut_ecc_enc #(
      .DW(DATA_W)
  ) u_enc (
      .data (pack_egr_beat.data),
      .check(in_check)
  );

  always_comb begin
    in_beat.check = in_check;
    in_beat.data  = pack_egr_beat.data;
    for (int i = 0; i < DATA_BYTES; i++) begin
      in_beat.keep[i] = (CNT_W'(i) < pack_egr_beat.count);
    end
    in_beat.last      = pack_egr_beat.last;
    in_beat.chan      = pack_egr_beat.chan;
    in_beat.desc_ends = pack_egr_beat.desc_ends;
    in_beat.desc_errs = pack_egr_beat.desc_errs;
  end

  // ---------------------------------------------------------------- handshakes
  logic            in_fire;  // a packed beat is taken
  logic            out_fire;  // the sink accepts the offered beat
  logic            out_load;  // the output register is empty or emptied in this cycle
  logic            skid_drop;  // the skid beat's channel drains: discard it
  logic            after_open;  // a packet is open once the offered beat (if any) is accepted
  logic [CH_W-1:0] after_chan;  // and its channel
  logic            close_pend;  // that channel drains: a null closing beat is owed

  // The owed close is judged on the stream state after the offered beat: an offered beat
  // without TLAST of a draining channel is still sent (held until accepted) and leaves its
  // packet open, an offered last beat closes it. While a close is owed no beat is taken:
  // the packer has dropped the channel's beats and moved on to the next packet, whose beats
  // must not enter the stream before the close. A beat of another channel cannot be in
  // the skid register then (the packer sends one packet at a time, and that channel's last
  // beat has not been taken).
  assign after_open     = out_valid_q ? !out_q.last : open_q;
  assign after_chan     = out_valid_q ? out_q.chan : open_chan_q;
  assign close_pend     = after_open && ctl_all_cmd[after_chan].drain;
  assign egr_pack_ready = !skid_valid_q && !close_pend;
  assign in_fire        = pack_egr_valid && egr_pack_ready;
  assign out_fire       = out_valid_q && m_axis_tready;
  assign out_load       = !out_valid_q || m_axis_tready;
  assign skid_drop      = skid_valid_q && ctl_all_cmd[skid_q.chan].drain;

  // ---------------------------------------------------------------- output register
  // Refilled with the closing beat when one is owed (right behind the accepted beat),
  // otherwise from the skid register when it holds a beat to send, otherwise from the
  // input. The closing beat takes its TID from the same post-acceptance state as
  // close_pend (after_chan): on the edge that accepts a packet's first beat, open_chan_q
  // still holds the previous packet's channel.
  logic out_valid_d;
  logic out_en;
  logic out_from_skid;
  logic out_close;  // load the null closing beat (side fields only; TDATA is kept)

  always_comb begin
    out_valid_d   = out_valid_q;
    out_en        = 1'b0;
    out_from_skid = 1'b0;
    out_close     = 1'b0;
    if (out_load) begin
      if (close_pend) begin
        out_valid_d = 1'b1;
        out_close   = 1'b1;
      end else if (skid_valid_q && !skid_drop) begin
        out_valid_d   = 1'b1;
        out_en        = 1'b1;
        out_from_skid = 1'b1;
      end else begin
        out_valid_d = in_fire;
        out_en      = in_fire;
      end
    end
  end

  // ---------------------------------------------------------------- skid register
  // Takes an accepted beat while the output register is held; empties when its beat moves
  // to the output register or when its channel drains (never otherwise: a beat is never
  // lost).
  logic skid_valid_d;
  logic skid_en;

  always_comb begin
    skid_valid_d = skid_valid_q;
    skid_en      = 1'b0;
    if (out_from_skid || skid_drop) begin
      skid_valid_d = 1'b0;
    end else if (in_fire && !out_load) begin
      skid_valid_d = 1'b1;
      skid_en      = 1'b1;
    end
  end

  // ---------------------------------------------------------------- open packet
  // Follows the accepted beats: opened by a beat without TLAST, closed by TLAST (also the
  // null closing beat's).
  logic open_en;

  assign open_en = out_fire;

  // ---------------------------------------------------------------- response
  // The sink accepted a beat that ends descriptors; a draining channel gets no result.
  logic rsp_fire;

  assign rsp_fire = out_fire && (out_q.desc_ends != '0) && !ctl_all_cmd[out_q.chan].drain;

  // ---------------------------------------------------------------- registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      rsp_valid_q  <= 1'b0;
      open_q       <= 1'b0;
      open_chan_q  <= '0;
    end else begin
      out_valid_q  <= out_valid_d;
      skid_valid_q <= skid_valid_d;
      rsp_valid_q  <= rsp_fire;
      if (open_en) begin
        open_q      <= !out_q.last;
        open_chan_q <= out_q.chan;
      end
    end
  end

  // ---------------------------------------------------------------- ECC injection
  // Instance 0: the output register's loads from the packer, instance 1: the skid
  // register's. A beat moved from the skid to the output register keeps its stored word:
  // that load is not a write of the memory and takes no injection (with EVERY, a second
  // inversion of the same bit would cancel the first). The injected bit positions count
  // over {check, data}; positions of TW and above are ignored.
  logic      [1:0] reg_inj;
  logic            reg_inj_done;
  egr_beat_t       out_wr;
  egr_beat_t       skid_wr;

  ut_ecc_inj #(
      .N(2)
  ) u_ecc_inj (
      .clk     (clk),
      .rst_n   (rst_n),
      .inj     (regs_egr_ecc_inj),
      .wr_en   ({skid_en, out_en && !out_from_skid}),
      .wr_inj  (reg_inj),
      .inj_done(reg_inj_done)
  );

  // arm and every of inj are ut_ecc_inj's (en is made from them).
  // verilator lint_off UNUSEDSIGNAL
  function automatic egr_beat_t with_inj(egr_beat_t b, logic en, ecc_inj_t inj);
    egr_beat_t          r;
    logic      [TW-1:0] w;
    r                 = b;
    w                 = {b.check, b.data} ^ TW'(ut_ecc_pkg::ecc_flip_mask(en, inj));
    {r.check, r.data} = w;
    return r;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  assign out_wr  = out_from_skid ? skid_q : with_inj(in_beat, reg_inj[0], regs_egr_ecc_inj);
  assign skid_wr = with_inj(in_beat, reg_inj[1], regs_egr_ecc_inj);

  always_ff @(posedge clk) begin
    if (out_en) out_q <= out_wr;
    else if (out_close) begin
      out_q.keep      <= '0;
      out_q.last      <= 1'b1;
      out_q.chan      <= after_chan;
      out_q.desc_ends <= '0;
      out_q.desc_errs <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (skid_en) skid_q <= skid_wr;
  end

  // ---------------------------------------------------------------- ECC check at the output
  logic [DATA_W-1:0] out_data;  // corrected
  logic out_ce;
  logic out_ue;
  logic pend_q;  // a poisoned beat of the open packet awaits a descriptor end
  logic [PREFETCH-1:0][ERR_W-1:0] rsp_errs;
  // valid_out equals valid (combinational decoder).
  // verilator lint_off UNUSEDSIGNAL
  logic unused_dec_valid;
  // verilator lint_on UNUSEDSIGNAL

  ut_ecc_dec #(
      .DW (DATA_W),
      .REG(1'b0)
  ) u_dec (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid    (out_valid_q),
      .data     (out_q.data),
      .check    (out_q.check),
      .valid_out(unused_dec_valid),
      .data_out (out_data),
      .ce       (out_ce),
      .ue       (out_ue)
  );

  // A poisoned beat gives ECC_UNCORR to every descriptor that ends in it (all of them contain
  // it or end at its lanes) or, when none does, to the oldest that ends in a later beat of
  // the packet; a pending poison also goes to the next beat's oldest descriptor end.
  always_comb begin
    rsp_errs = out_q.desc_errs;
    for (int k = 0; k < PREFETCH; k++) begin
      if ((out_ue || (pend_q && (k == 0))) && (DEND_W'(k) < out_q.desc_ends) &&
          (out_q.desc_errs[k] == ERR_W'(ERR_OK))) begin
        rsp_errs[k] = ERR_W'(ERR_ECC_UNCORR);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
    end else if (out_fire) begin
      // a packet that goes on after a poisoned beat: its next descriptor end takes the code
      pend_q <= !out_q.last && !ctl_all_cmd[out_q.chan].drain &&
                (out_ue || (pend_q && (out_q.desc_ends == '0)));
    end else if (ctl_all_cmd[open_chan_q].drain) begin
      pend_q <= 1'b0;
    end
  end

  ut_ecc_evt #(
      .N(1)
  ) u_ecc_evt (
      .clk      (clk),
      .rst_n    (rst_n),
      .ce       (out_fire && out_ce),
      .ue       (out_fire && out_ue),
      .addr     (ECC_ADDR_W'(out_q.chan)),
      .inj_done (reg_inj_done),
      .halt     (1'b0),
      .halt_chan('0),
      .fatal    (1'b0),
      .evt      (egr_regs_ecc_evt)
  );

  always_ff @(posedge clk) begin
    if (rsp_fire) begin
      rsp_q.chan  <= out_q.chan;
      rsp_q.count <= out_q.desc_ends;
      rsp_q.errs  <= rsp_errs;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign m_axis_tvalid     = out_valid_q;
  assign m_axis_tdata      = out_data;
  assign m_axis_tkeep      = out_q.keep;
  assign m_axis_tlast      = out_q.last;
  assign m_axis_tid        = out_q.chan;
  assign egr_cpl_rsp_valid = rsp_valid_q;
  assign egr_cpl_rsp       = rsp_q;

  // ---------------------------------------------------------------- status
  always_comb begin
    egr_ctl_busy = '0;
    if (out_valid_q) egr_ctl_busy[out_q.chan] = 1'b1;
    if (skid_valid_q) egr_ctl_busy[skid_q.chan] = 1'b1;
    if (rsp_valid_q) egr_ctl_busy[rsp_q.chan] = 1'b1;
    if (close_pend) egr_ctl_busy[after_chan] = 1'b1;
  end

endmodule
