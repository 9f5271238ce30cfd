// ut_fill_merge_chk: assertions of the fill merge, bound to ut_fill_merge.
// At most one source is taken per cycle, it is the selected one and the writer's beat is
// its beat; the select changes only while no descriptor is open; a packer beat opens a
// descriptor of c, when first offered, only while c's plan-queue head is shown and is not
// a fill's first plan, and an offered packer beat stays offered until taken;
// inside an open descriptor every taken beat is of its channel; a source's beat offered
// and not taken is not lost (the packer's and the generator's own checkers hold the
// sources' side).
module ut_fill_merge_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic      [NUM_CH-1:0] seq_wr_plan_valid,
    input logic      [NUM_CH-1:0] seq_fill_head,
    input logic                   cp_mrg_valid,
    input pkt_beat_t              cp_mrg_beat,
    input logic                   mrg_cp_ready,
    input logic                   fill_mrg_valid,
    input pkt_beat_t              fill_mrg_beat,
    input logic                   mrg_fill_ready,
    input logic                   cp_wr_valid,
    input pkt_beat_t              cp_wr_beat,
    input logic                   wr_cp_ready,
    // design internals
    input logic                   sel_fill_q,
    input logic                   open_q,
    input logic      [  CH_W-1:0] open_chan_q,
    input logic                   cp_hold_q
);

  logic cp_take;
  logic fill_take;
  logic out_take;

  assign cp_take   = cp_mrg_valid && mrg_cp_ready;
  assign fill_take = fill_mrg_valid && mrg_fill_ready;
  assign out_take  = cp_wr_valid && wr_cp_ready;

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(cp_take && fill_take))
  else $error("ut_fill_merge: both sources taken in one cycle");

  a_out_source :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take == (sel_fill_q ? fill_take : cp_take))
  else $error("ut_fill_merge: writer handshake without the selected source's");

  a_out_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take |-> cp_wr_beat == (sel_fill_q ? fill_mrg_beat : cp_mrg_beat))
  else $error("ut_fill_merge: writer beat differs from the selected source's");

  a_sel_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(sel_fill_q) |-> !open_q)
  else $error("ut_fill_merge: source changed inside an open descriptor");

  a_cp_open_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    cp_wr_valid && !sel_fill_q && !open_q && !cp_hold_q
    |-> seq_wr_plan_valid[cp_mrg_beat.chan] && !seq_fill_head[cp_mrg_beat.chan])
  else $error("ut_fill_merge: packer descriptor offered while its channel's head is a fill");

  // The copy packer withdraws a beat only when its channel drains.
  a_cp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    cp_wr_valid && !wr_cp_ready && !sel_fill_q && cp_mrg_valid
    |=> !cp_mrg_valid || (cp_wr_valid && !sel_fill_q))
  else $error("ut_fill_merge: packer beat offered to the writer and withdrawn by the merge");

  a_open_chan :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_take && open_q |-> cp_wr_beat.chan == open_chan_q)
  else $error("ut_fill_merge: beat of another channel inside an open descriptor");

endmodule

bind ut_fill_merge ut_fill_merge_chk u_fill_merge_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .seq_wr_plan_valid(seq_wr_plan_valid),
    .seq_fill_head    (seq_fill_head),
    .cp_mrg_valid     (cp_mrg_valid),
    .cp_mrg_beat      (cp_mrg_beat),
    .mrg_cp_ready     (mrg_cp_ready),
    .fill_mrg_valid   (fill_mrg_valid),
    .fill_mrg_beat    (fill_mrg_beat),
    .mrg_fill_ready   (mrg_fill_ready),
    .cp_wr_valid      (cp_wr_valid),
    .cp_wr_beat       (cp_wr_beat),
    .wr_cp_ready      (wr_cp_ready),
    .sel_fill_q       (sel_fill_q),
    .open_q           (open_q),
    .open_chan_q      (open_chan_q),
    .cp_hold_q        (cp_hold_q)
);
