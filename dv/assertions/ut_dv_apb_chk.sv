// ut_dv_apb_chk: APB4 rules at the register port of ut_dma_top.
// The manager's setup phase is followed by the access phase, whose address, direction and
// write data hold until PREADY; the register port completes every access within
// MAX_WAIT cycles of pclk (the crossing to the core clock and back). Failures are reported
// through the bench's report. Bound to ut_dma_top.
module ut_dv_apb_chk #(
    parameter int AW       = 16,
    parameter int MAX_WAIT = 64
) (
    input logic          pclk,
    input logic          presetn,
    input logic          psel,
    input logic          penable,
    input logic [AW-1:0] paddr,
    input logic          pwrite,
    input logic [  31:0] pwdata,
    input logic [   3:0] pstrb,
    input logic          pready
);
  import ut_dv_pkg::*;

  int wait_cnt;

  always @(posedge pclk) begin
    if (!presetn) wait_cnt <= 0;
    else if (psel && penable && !pready) wait_cnt <= wait_cnt + 1;
    else wait_cnt <= 0;
  end

  a_setup_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else ut_dv_report::error("apb: setup phase not followed by the access phase");

  a_access_hold :
  assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ))
  else ut_dv_report::error("apb: access phase changed before PREADY");

  a_wait_bound :
  assert property (@(posedge pclk) disable iff (!presetn) wait_cnt <= MAX_WAIT)
  else ut_dv_report::error($sformatf("apb: PREADY low for more than %0d cycles", MAX_WAIT));
endmodule
