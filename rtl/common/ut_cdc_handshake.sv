// ut_cdc_handshake: pulse-and-acknowledge handshake synchronizer between two clocks.
// The source starts one transfer with src_start while src_busy is low; the cell captures
// src_req_data and holds it stable until the acknowledge returns. The destination sees
// one dst_req pulse with dst_req_data; its dst_ack pulse (any later cycle) captures
// dst_rsp_data, which returns to the source with one src_done pulse. Toggle signals cross
// through ut_sync_bit; no multi-bit value is sampled while it changes.
module ut_cdc_handshake #(
  parameter int REQ_W = 32,
  parameter int RSP_W = 32
) (
  // source domain
  input  logic             src_clk,
  input  logic             src_rst_n,
  input  logic             src_start,
  input  logic [REQ_W-1:0] src_req_data,
  output logic             src_busy,
  output logic             src_done,
  output logic [RSP_W-1:0] src_rsp_data,
  // destination domain
  input  logic             dst_clk,
  input  logic             dst_rst_n,
  output logic             dst_req,
  output logic [REQ_W-1:0] dst_req_data,
  input  logic             dst_ack,
  input  logic [RSP_W-1:0] dst_rsp_data
);
endmodule
