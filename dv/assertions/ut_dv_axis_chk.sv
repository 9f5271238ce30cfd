// ut_dv_axis_chk: AXI4-Stream rules at one stream port of ut_dma_top.
// TVALID holds with a stable beat until TREADY; TKEEP is all ones except on a TLAST beat,
// where it is lanes 0..n-1 with n >= 1 (the packed form); TID (or TDEST) is constant inside
// a packet, so packets of different channels interleave only at TLAST; TID below ID_LIMIT.
// With NULL_CLOSE (egress), a TKEEP-zero beat is legal only with TLAST, as the close of
// the open packet of a channel the bench drains or aborts (ut_drain_flags); without it a
// TKEEP-zero beat is always an error. Failures are reported through the bench's report.
// With SRC_TOKENS (ingress: the bench drives the beats), the TKEEP rules are checked at
// each handshake instead, and a beat off the packed form passes only as one the bench's
// source announced as deliberate (ut_axis_source off-rule tokens: TKEEP holes, a short beat
// before TLAST, an empty last beat, which the ingress port must handle); every other beat
// is held to the rules as before.
// Bound to ut_dma_top.
module ut_dv_axis_chk #(
    parameter string PORT       = "stream",
    parameter int    DW         = 64,
    parameter int    TIDW       = 4,
    parameter int    ID_LIMIT   = 16,
    parameter bit    NULL_CLOSE = 1'b0,
    parameter bit    SRC_TOKENS = 1'b0
) (
    input logic            clk,
    input logic            rst_n,
    input logic [  DW-1:0] tdata,
    input logic [DW/8-1:0] tkeep,
    input logic            tlast,
    input logic [TIDW-1:0] tid,
    input logic            tvalid,
    input logic            tready
);
  import ut_dv_pkg::*;

  bit              in_pkt;
  logic [TIDW-1:0] pkt_tid;

  function automatic bit packed_keep(logic [DW/8-1:0] k);
    logic [DW/8:0] e;
    e = {1'b0, k};
    return k != '0 && ((e + 1'b1) & e) == '0;
  endfunction

  // TKEEP-zero beats are judged by the null-close check below.
  function automatic bit packed_or_null(logic [DW/8-1:0] k);
    return k == '0 || packed_keep(k);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      in_pkt <= 1'b0;
    end else if (tvalid && tready) begin
      in_pkt  <= !tlast;
      pkt_tid <= tid;
    end
  end

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tkeep
  ) && $stable(
      tlast
  ) && $stable(
      tid
  ))
  else ut_dv_report::error($sformatf("%s: beat withdrawn or changed before TREADY", PORT));

  a_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tlast && !SRC_TOKENS |->
      tkeep == '1)
  else ut_dv_report::error($sformatf("%s: TKEEP 0x%0h not all ones without TLAST", PORT, tkeep));

  a_keep_last :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && tlast && !SRC_TOKENS |->
      packed_or_null(
      tkeep
  ))
  else ut_dv_report::error($sformatf("%s: TKEEP 0x%0h on TLAST not lanes 0..n-1", PORT, tkeep));

  // Ingress: the same rules at each handshake; an announced deliberate beat takes a token.
  always @(posedge clk) begin
    if (SRC_TOKENS && rst_n === 1'b1 && tvalid === 1'b1 && tready === 1'b1) begin
      if ((tlast ? !packed_keep(
              tkeep
          ) : (tkeep != '1)) && !ut_axis_source::take_off_rule_token()) begin
        ut_dv_report::error($sformatf(
                            "%s: TKEEP 0x%0h%s off the packed form and not announced by the source",
                            PORT,
                            tkeep,
                            tlast ? " on TLAST" : " without TLAST"
                            ));
      end
    end
  end

  // The null close of a drain: TKEEP zero only on TLAST, only on a port that allows it,
  // only for a channel being drained or aborted, only as the close of its open packet
  // (checked at the handshake, against the packet state before it).
  always @(posedge clk) begin
    if (!SRC_TOKENS && rst_n === 1'b1 && tvalid === 1'b1 && tready === 1'b1 && tkeep == '0) begin
      if (tlast !== 1'b1) begin
        // reported by a_keep_full
      end else if (!NULL_CLOSE) begin
        ut_dv_report::error($sformatf("%s: TKEEP zero on a TLAST beat (TID %0d)", PORT, tid));
      end else if (!ut_drain_flags::is_draining(int'(tid))) begin
        ut_dv_report::error(
            $sformatf("%s: TKEEP-zero TLAST beat of TID %0d, a channel not draining", PORT, tid));
      end else if (!in_pkt || tid != pkt_tid) begin
        ut_dv_report::error(
            $sformatf("%s: TKEEP-zero TLAST beat of TID %0d with no packet of it open", PORT, tid));
      end
    end
  end

  a_tid_in_pkt :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && in_pkt |-> tid == pkt_tid)
  else ut_dv_report::error($sformatf("%s: TID changed inside a packet", PORT));

  a_tid_range :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> int'(tid) < ID_LIMIT)
  else ut_dv_report::error($sformatf("%s: TID %0d at or above %0d", PORT, tid, ID_LIMIT));
endmodule
