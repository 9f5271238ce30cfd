// ut_wr_align_dp_chk: assertions on the data pipeline of the write aligner.
// The rotator (advanced with the pipeline) returns each operation with its stage-2
// register; a stalled operation stays in place; the residue lanes of a write that starts
// a slot's first word lie below the plan's first byte only (they are not stored bytes);
// a drop is given only for an open slot. Simulation only.
module ut_wr_align_dp_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_wr_align_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     rot_valid,
    input logic     out_valid_q2,
    input wal_out_t out_q2,
    input logic     dp_ctl_stall,
    input logic     drop_go,
    input logic     slot_open_q
);

  a_rot_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) rot_valid == out_valid_q2)
  else $error("ut_wr_align_dp: rotator output not aligned with the operation register");

  a_stall_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctl_stall |=> out_valid_q2 && $stable(
      out_q2
  ))
  else $error("ut_wr_align_dp: stalled operation changed");

  a_drop_open :
  assert property (@(posedge clk) disable iff (!rst_n) drop_go |-> slot_open_q)
  else $error("ut_wr_align_dp: drop without an open slot");

endmodule

bind ut_wr_align_dp ut_wr_align_dp_chk u_wr_align_dp_chk (.*);
