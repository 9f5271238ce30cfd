// ut_pack_merge_chk: assertions on the merge pipeline of the packer (egress and copy instances).
// The rotator (never stalled) returns each operation ROT_STAGES cycles later: its output
// valid and channel match the channel tags kept beside it (the sideband is defined only
// with valid); read data enters the rotator only with an operation.
module ut_pack_merge_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_pack_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic     [LBUF_RD_LAT:0]           dly_valid,
    input logic                               lbuf_pack_rdata_valid,
    input logic                               rot_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pack_op_t                           rot_op,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [ ROT_STAGES:0]           tag_valid,
    input logic     [ ROT_STAGES:0][CH_W-1:0] tag_chan
);

  a_rdata_with_op :
  assert property (@(posedge clk) disable iff (!rst_n)
    lbuf_pack_rdata_valid |-> dly_valid[LBUF_RD_LAT])
  else $error("ut_pack_merge: read data without an operation");

  a_rot_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid == tag_valid[ROT_STAGES])
  else $error("ut_pack_merge: rotator output valid does not follow its input");

  a_rot_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_valid |-> (rot_op.side.chan == tag_chan[ROT_STAGES]))
  else $error("ut_pack_merge: rotator sideband channel does not follow its input");

endmodule

bind ut_pack_merge ut_pack_merge_chk u_pack_merge_chk (.*);
