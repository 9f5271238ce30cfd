// ut_egress_chk: assertions on the egress AXI4-Stream port.
// Stream: TVALID held until TREADY with stable TDATA, TKEEP, TLAST and TID; TKEEP
// contiguous from lane 0, all ones unless TLAST, empty only on the null beat that closes a
// packet of a draining channel; one packet at a time (TID constant inside a packet); a
// packet left open by a drain (counting an accepted first beat) closed by the next beat, in
// the next cycle: null, TLAST, the packet's TID; the channel of an offered beat is busy.
// Packed beats in: count 1..DATA_BYTES, full unless last; none lost or doubled (taken =
// sent + discarded for a drain + held).
// Responses: a one-cycle pulse after an accepted beat, with 1..PREFETCH descriptors.
module ut_egress_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input chan_cmd_t [    NUM_CH-1:0] ctl_all_cmd,
    input logic                       pack_egr_valid,
    input logic                       egr_pack_ready,
    // internal state of the port (bound by name)
    input logic                       skid_valid_q,
    input logic                       skid_drop,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input pkt_beat_t                  pack_egr_beat,
    // verilator lint_on UNUSEDSIGNAL
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic      [  STREAM_W-1:0] m_axis_tdata,
    input logic      [STREAM_W/8-1:0] m_axis_tkeep,
    input logic                       m_axis_tlast,
    input logic      [      CH_W-1:0] m_axis_tid,
    input logic                       egr_cpl_rsp_valid,
    // Only some fields of this struct are checked.
    // verilator lint_off UNUSEDSIGNAL
    input egr_rsp_t                   egr_cpl_rsp,
    // verilator lint_on UNUSEDSIGNAL
    input logic      [    NUM_CH-1:0] egr_ctl_busy
);

  localparam int KEEP_W = STREAM_W / 8;

  // ---------------------------------------------------------------- stream rules
  a_tvalid_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready |=>
      m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tkeep
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tid
  ))
  else $error("ut_egress: TVALID dropped or payload changed before TREADY");

  a_tkeep_lane0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid |-> ((m_axis_tkeep & (m_axis_tkeep + KEEP_W'(1))) == '0))
  else $error("ut_egress: TKEEP not contiguous from lane 0");

  a_tkeep_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tlast |-> (m_axis_tkeep == '1))
  else $error("ut_egress: partial beat without TLAST");

  a_tvalid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid |-> egr_ctl_busy[m_axis_tid])
  else $error("ut_egress: beat offered while its channel is not busy");

  // One packet at a time.
  logic            open_q;
  logic [CH_W-1:0] open_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      open_chan_q <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      open_q      <= !m_axis_tlast;
      open_chan_q <= m_axis_tid;
    end
  end

  a_tkeep_null_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && (m_axis_tkeep == '0) |->
      m_axis_tlast && open_q && (m_axis_tid == open_chan_q) && ctl_all_cmd[m_axis_tid].drain)
  else $error("ut_egress: beat without bytes that does not close a draining channel's packet");

  a_one_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && open_q |-> (m_axis_tid == open_chan_q))
  else $error("ut_egress: TID changed inside a packet");

  // The close of a drained packet: when the packet open once this cycle's accepted beat (if
  // any) has left belongs to a draining channel and no beat stays held, the next cycle
  // offers its null closing beat with the packet's TID. This includes the edge that accepts
  // a packet's first beat, where open_q and open_chan_q still describe the previous packet.
  logic            after_open;  // a packet is open once the offered beat, if any, has left
  logic [CH_W-1:0] after_chan;  // and its channel
  logic            close_due_q;  // a null closing beat is due in this cycle
  logic [CH_W-1:0] close_chan_q;  // with this TID

  assign after_open = m_axis_tvalid ? !m_axis_tlast : open_q;
  assign after_chan = m_axis_tvalid ? m_axis_tid : open_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_due_q  <= 1'b0;
      close_chan_q <= '0;
    end else begin
      close_due_q  <= (!m_axis_tvalid || m_axis_tready) && after_open &&
                      ctl_all_cmd[after_chan].drain;
      close_chan_q <= after_chan;
    end
  end

  a_drain_close :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_due_q |->
      m_axis_tvalid && (m_axis_tkeep == '0) && m_axis_tlast && (m_axis_tid == close_chan_q))
  else $error("ut_egress: drained open packet not closed by the next beat with its TID");

  a_open_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_q && ctl_all_cmd[open_chan_q].drain |-> egr_ctl_busy[open_chan_q])
  else $error("ut_egress: draining channel with an open packet not busy");

  // No beat lost or doubled: every packed beat taken is either sent (a data beat accepted by
  // the sink) or discarded because its channel drains, and the beats in between are those
  // held in the two registers.
  int unsigned held_q;
  logic        data_out;

  assign data_out = m_axis_tvalid && (m_axis_tkeep != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(pack_egr_valid && egr_pack_ready)
              - int'(data_out && m_axis_tready) - int'(skid_drop);
    end
  end

  a_beats_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_q == int'(data_out) + int'(skid_valid_q))
  else $error("ut_egress: a packed beat was lost or doubled");

  // ---------------------------------------------------------------- packed beats in
  a_in_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid |-> (pack_egr_beat.count != '0) &&
                       (pack_egr_beat.count <= CNT_W'(DATA_BYTES)))
  else $error("ut_egress: packed beat with no or too many bytes");

  a_in_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    pack_egr_valid && !pack_egr_beat.last |-> (pack_egr_beat.count == CNT_W'(DATA_BYTES)))
  else $error("ut_egress: partial packed beat that does not end the packet");

  // ---------------------------------------------------------------- responses
  logic accepted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q <= 1'b0;
    end else begin
      accepted_q <= m_axis_tvalid && m_axis_tready;
    end
  end

  a_rsp_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) egr_cpl_rsp_valid |-> accepted_q)
  else $error("ut_egress: response without an accepted beat in the cycle before");

  a_rsp_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    egr_cpl_rsp_valid |-> (egr_cpl_rsp.count != '0) &&
                          (egr_cpl_rsp.count <= DEND_W'(PREFETCH)))
  else $error("ut_egress: response with no or too many descriptors");

endmodule

bind ut_egress ut_egress_chk u_egress_chk (.*);
