// ut_egress: egress AXI4-Stream port.
// TVALID, TDATA, TKEEP, TLAST and TID come from flops; TREADY enters one register stage
// (two-entry output buffer), so one beat per cycle is sustained. A beat once offered is
// held until accepted. On acceptance of a beat that ends descriptors, one response goes
// to the completion writer in the next cycle.
module ut_egress
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
  // packed beats from the packer
  input  logic                   pack_egr_valid,
  output logic                   egr_pack_ready,
  input  pkt_beat_t              pack_egr_beat,
  // egress AXI4-Stream
  output logic                   m_axis_tvalid,
  input  logic                   m_axis_tready,
  output logic [STREAM_W-1:0]    m_axis_tdata,
  output logic [STREAM_W/8-1:0]  m_axis_tkeep,
  output logic                   m_axis_tlast,
  output logic [CH_W-1:0]        m_axis_tid,
  // responses to the completion writer
  output logic                   egr_cpl_rsp_valid,
  output egr_rsp_t               egr_cpl_rsp,
  // status
  output logic [NUM_CH-1:0]      egr_ctl_busy
);
endmodule
