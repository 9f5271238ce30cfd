// ut_desc_fetch_store_chk: assertions of the prefetch store, bound to ut_desc_fetch_store.
// The per-channel store rings never overflow or underflow, a write only for a kept
// descriptor, the offer select is one-hot and matches its index, the bypass and the
// output register never offer in the same cycle, and a descriptor is loaded into the
// output register only for a channel that is ready in that cycle. Broken chains, from a
// model of each channel's stored EOP bits (in store order, checked against the store's
// count): after a drain or ring reset that drops an EOP descriptor of the channel (stored,
// or kept in that cycle and not taken by the bypass) the channel has no break; a drain that
// drops none and in which none is accepted keeps the break unchanged.
module ut_desc_fetch_store_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic      [NUM_CH-1:0][OCC_W-1:0] store_cnt,
    input logic                              store_wr,
    input logic      [  CH_W-1:0]            cmp_chan,
    input cmp_t                              asm_store_cmp_q,
    input logic                              out_acc,
    input logic                              out_valid_q,
    input logic                              out_load,
    input desc_t                             out_q,
    input logic                              byp_valid_q,
    input logic                              rd_valid_q,
    input logic      [  CH_W-1:0]            rd_chan_q,
    input logic      [NUM_CH-1:0]            seq_fetch_ready,
    input logic                              sel_valid,
    input logic      [NUM_CH-1:0]            sel_grant,
    input logic      [  CH_W-1:0]            sel_idx,
    input chan_cmd_t [NUM_CH-1:0]            ctl_all_cmd,
    input desc_t                             asm_store_desc,
    input brk_e      [NUM_CH-1:0]            brk_q
    // verilator lint_on UNUSEDSIGNAL
);

  a_wr_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_wr |-> (32'(store_cnt[cmp_chan]) < PREFETCH))
  else $error("prefetch store write into a full channel ring");

  a_wr_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    store_wr |-> asm_store_cmp_q.valid && (asm_store_cmp_q.kind == CMP_KEEP))
  else $error("prefetch store write of a descriptor that was not kept");

  a_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n) out_acc |-> (store_cnt[out_q.chan] != '0))
  else $error("accepted descriptor not in the prefetch store");

  a_sel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      sel_grant
  ) && (sel_valid == (sel_grant != '0)) && (!sel_valid || sel_grant[sel_idx]))
  else $error("offer select not one-hot or not matching its index");

  a_offer_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid_q && byp_valid_q))
  else $error("bypass and output register offered in the same cycle");

  a_load_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_load |-> rd_valid_q && seq_fetch_ready[rd_chan_q])
  else $error("output register loaded for a channel that is not ready");

  // ---------------------------------------------------------------- broken chains
  // A break is set only while no EOP descriptor of the channel is stored, so a flush that
  // drops an EOP descriptor while the break is set drops the broken chain's (the first one
  // kept after the break); a break set in the flush cycle would be of the chain of the EOP
  // descriptor kept then.
  logic byp_take;  // the bypass offer is accepted (its channel is that of the completion)

  assign byp_take = byp_valid_q && seq_fetch_ready[asm_store_cmp_q.chan];

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic                flush;  // drain or ring reset
    logic                push;  // a descriptor of c is written into the store
    logic                take;  // the output register's descriptor of c is accepted
    logic                kept_eop;  // an EOP descriptor of c is kept in this cycle (cycle 1)
    logic                byp_c;  // the bypass offer of c is accepted
    logic                drop_eop;  // the flush drops an EOP descriptor of c
    logic                take_eop;  // an EOP descriptor of c is accepted
    logic [PREFETCH-1:0] m_eop_q;  // EOP bit of each stored descriptor, oldest in bit 0
    logic [PREFETCH-1:0] m_eop_d;
    logic [   OCC_W-1:0] m_n_q;  // stored descriptors
    logic [   OCC_W-1:0] m_n_d;

    always_comb begin
      flush = ctl_all_cmd[c].drain || ctl_all_cmd[c].ring_reset;
      push = store_wr && (asm_store_cmp_q.chan == CH_W'(c));
      take = out_valid_q && (out_q.chan == CH_W'(c)) && seq_fetch_ready[c];
      byp_c = byp_take && (asm_store_cmp_q.chan == CH_W'(c));
      kept_eop = asm_store_cmp_q.valid && (asm_store_cmp_q.kind == CMP_KEEP)
              && (asm_store_cmp_q.chan == CH_W'(c)) && asm_store_desc.eop;
      drop_eop = flush && ((m_eop_q != '0) || (kept_eop && !byp_c));
      take_eop = (take && m_eop_q[0]) || (byp_c && asm_store_desc.eop);
    end

    // The bits of the entries past the stored ones are 0.
    always_comb begin
      m_eop_d = m_eop_q;
      m_n_d   = m_n_q;
      if (take) begin
        m_eop_d = m_eop_q >> 1;
        m_n_d   = m_n_q - OCC_W'(1);
      end
      if (push) begin
        for (int e = 0; e < PREFETCH; e++) begin
          if (OCC_W'(e) == m_n_d) m_eop_d[e] = asm_store_desc.eop;
        end
        m_n_d = m_n_d + OCC_W'(1);
      end
      if (flush) begin
        m_eop_d = '0;
        m_n_d   = '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m_eop_q <= '0;
        m_n_q   <= '0;
      end else begin
        m_eop_q <= m_eop_d;
        m_n_q   <= m_n_d;
      end
    end

    a_model_cnt :
    assert property (@(posedge clk) disable iff (!rst_n) m_n_q == store_cnt[c])
    else $error("stored EOP model of channel %0d out of step with the store count", c);

    a_flush_eop_ends_break :
    assert property (@(posedge clk) disable iff (!rst_n) drop_eop |=> (brk_q[c] == BRK_NONE))
    else $error("channel %0d keeps a chain break after a flush dropped its EOP descriptor", c);

    a_drain_keeps_break :
    assert property (@(posedge clk) disable iff (!rst_n)
      ctl_all_cmd[c].drain && !ctl_all_cmd[c].ring_reset && (brk_q[c] != BRK_NONE)
      && !drop_eop && !take_eop |=> $stable(
        brk_q[c]
    ))
    else $error("channel %0d loses a chain break in a drain that dropped no EOP descriptor", c);
  end

endmodule

bind ut_desc_fetch_store ut_desc_fetch_store_chk u_desc_fetch_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .store_cnt      (store_cnt),
    .store_wr       (store_wr),
    .cmp_chan       (cmp_chan),
    .asm_store_cmp_q(asm_store_cmp_q),
    .out_acc        (out_acc),
    .out_valid_q    (out_valid_q),
    .out_load       (out_load),
    .out_q          (out_q),
    .byp_valid_q    (byp_valid_q),
    .rd_valid_q     (rd_valid_q),
    .rd_chan_q      (rd_chan_q),
    .seq_fetch_ready(seq_fetch_ready),
    .sel_valid      (sel_valid),
    .sel_grant      (sel_grant),
    .sel_idx        (sel_idx),
    .ctl_all_cmd    (ctl_all_cmd),
    .asm_store_desc (asm_store_desc),
    .brk_q          (brk_q)
);
