// ut_apb_front_chk: assertions of the APB4 slave front end and the source side of the
// handshake crossing. APB rules: PREADY only in an access phase and for one cycle, PSLVERR
// only with PREADY, PREADY only after the crossing returned; master rules checked on the
// inputs: an access phase follows its setup phase and holds address and data until
// PREADY. Crossing: a start only while the cell is not busy and no access is outstanding,
// a done or fail only for an outstanding access; a failed access answers PSLVERR = 1 and
// PRDATA = 0. Bound into ut_apb_front below.
module ut_apb_front_chk
  import ut_pkg::*;
(
    input logic                  pclk,
    input logic                  presetn,
    input logic                  psel,
    input logic                  penable,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pwrite,
    input logic [          31:0] pwdata,
    input logic [           3:0] pstrb,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  apb_cdc_start,
    input logic                  cdc_apb_busy,
    input logic                  cdc_apb_done,
    input logic                  cdc_apb_fail,
    input logic [          31:0] prdata
);

  // Auxiliary state: one access in the crossing.
  logic chk_outstanding_q;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      chk_outstanding_q <= 1'b0;
    end else if (apb_cdc_start) begin
      chk_outstanding_q <= 1'b1;
    end else if (cdc_apb_done || cdc_apb_fail) begin
      chk_outstanding_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------- slave rules
  a_pready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> (psel && penable))
  else $error("PREADY high outside an access phase");

  a_pready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready)
  else $error("PREADY high for more than one cycle");

  a_pslverr_with_pready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_pready_after_done :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> $past(
      cdc_apb_done || cdc_apb_fail
  ))
  else $error("PREADY without a returned access");

  a_done_gives_pready :
  assert property (@(posedge pclk) disable iff (!presetn)
    (chk_outstanding_q && (cdc_apb_done || cdc_apb_fail)) |=> pready)
  else $error("returned access not answered with PREADY");

  a_fail_response :
  assert property (@(posedge pclk) disable iff (!presetn)
    (chk_outstanding_q && cdc_apb_fail) |=> (pready && pslverr && (prdata == '0)))
  else $error("failed access not answered with PSLVERR and PRDATA 0");

  // ---------------------------------------------------------------- master rules
  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) (psel && !penable) |=> (psel && penable))
  else $error("APB setup phase not followed by the access phase");

  a_access_after_setup :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      penable
  ) |-> (psel && $past(
      psel && !penable
  )))
  else $error("APB access phase without a setup phase");

  a_master_holds :
  assert property (@(posedge pclk) disable iff (!presetn)
    (psel && penable && !pready) |=>
      (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  )))
  else $error("APB master changed the access before PREADY");

  // ---------------------------------------------------------------- crossing, source side
  a_start_not_busy :
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_cdc_start |-> (!cdc_apb_busy && !chk_outstanding_q))
  else $error("crossing started while busy");

  a_done_outstanding :
  assert property (@(posedge pclk) disable iff (!presetn)
    (cdc_apb_done || cdc_apb_fail) |-> chk_outstanding_q)
  else $error("crossing done or failed without an outstanding access");

  a_start_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) apb_cdc_start |-> (psel && penable))
  else $error("crossing started outside an access phase");

endmodule

bind ut_apb_front ut_apb_front_chk u_ut_apb_front_chk (
    .pclk         (pclk),
    .presetn      (presetn),
    .psel         (psel),
    .penable      (penable),
    .paddr        (paddr),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .apb_cdc_start(apb_cdc_start),
    .cdc_apb_busy (cdc_apb_busy),
    .cdc_apb_done (cdc_apb_done),
    .cdc_apb_fail (cdc_apb_fail),
    .prdata       (prdata)
);
