// ut_pack: egress realigner and packer.
// Follows the egress packet order, reads each channel's ready bursts in order, rotates
// the valid bytes to the fill position (ut_byte_rotator) and emits full lane-0 packed
// beats, joining rows, bursts and the descriptors of a packet without gaps. Holds a
// descriptor's last beat until the next bytes or the packet end are known; closes a
// packet left open by a halt or an error with TLAST on its last byte.
module ut_pack
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
  input  logic [NUM_CH-1:0]      seq_pack_idle,
  // landing buffer
  input  pkt_head_t              lbuf_pack_pkt,
  input  pkt_head_t              lbuf_pack_lat_pkt,
  output logic                   pack_lbuf_pkt_pop,
  output logic                   pack_lbuf_lat_pkt_pop,
  output logic [CH_W-1:0]        pack_lbuf_chan,
  input  slot_head_t             lbuf_pack_head,
  output logic                   pack_lbuf_rd_valid,
  output lbuf_rd_t               pack_lbuf_rd,
  input  logic                   lbuf_pack_rdata_valid,
  input  logic [DATA_W-1:0]      lbuf_pack_rdata,
  output logic                   pack_lbuf_pop_valid,
  output logic [CH_W-1:0]        pack_lbuf_pop_chan,
  // packed beats to the egress port
  output logic                   pack_egr_valid,
  input  logic                   egr_pack_ready,
  output pkt_beat_t              pack_egr_beat,
  // status
  output logic [NUM_CH-1:0]      pack_ctl_busy
);
endmodule
