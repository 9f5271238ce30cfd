// ut_desc_fetch_store_chk: assertions of the prefetch store, bound to ut_desc_fetch_store.
// The per-channel store rings never overflow or underflow, a write only for a kept
// descriptor, the offer select is one-hot and matches its index, the bypass and the
// output register never offer in the same cycle, and a descriptor is loaded into the
// output register only for a channel that is ready in that cycle.
module ut_desc_fetch_store_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic  [NUM_CH-1:0][OCC_W-1:0] store_cnt,
    input logic                          store_wr,
    input logic  [  CH_W-1:0]            cmp_chan,
    input cmp_t                          asm_store_cmp_q,
    input logic                          out_acc,
    input logic                          out_valid_q,
    input logic                          out_load,
    input desc_t                         out_q,
    input logic                          byp_valid_q,
    input logic                          rd_valid_q,
    input logic  [  CH_W-1:0]            rd_chan_q,
    input logic  [NUM_CH-1:0]            seq_fetch_ready,
    input logic                          sel_valid,
    input logic  [NUM_CH-1:0]            sel_grant,
    input logic  [  CH_W-1:0]            sel_idx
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
    .sel_idx        (sel_idx)
);
