// ut_lbuf_chk: assertions of the landing buffer at its consumer interface (ut_lbuf), bound
// below. A consumer read is never of a channel with dead packet entries: a drained
// channel's packets are never read, and its live packets start only after its dead
// entries have left the order.
module ut_lbuf_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    pack_lbuf_rd_valid,
    // Only the channel of the head slot is checked.
    // verilator lint_off UNUSEDSIGNAL
    input slot_head_t              lbuf_pack_head,
    // verilator lint_on UNUSEDSIGNAL
    input logic       [NUM_CH-1:0] pkt_dead
);

  a_read_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_lbuf_rd_valid |-> !pkt_dead[lbuf_pack_head.meta.chan])
  else
    $error("ut_lbuf: read of channel %0d, which has dead packet entries", lbuf_pack_head.meta.chan);

endmodule

bind ut_lbuf ut_lbuf_chk u_lbuf_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pack_lbuf_rd_valid(pack_lbuf_rd_valid),
    .lbuf_pack_head    (lbuf_pack_head),
    .pkt_dead          (pkt_dead)
);
