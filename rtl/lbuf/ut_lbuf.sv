// ut_lbuf: landing buffer: banked one-port SRAM, slot allocator, per-channel in-order
// slot lists, per-burst ready tracking, egress packet order.
// R beats never wait: a write that meets a consumer read in its bank waits in a per-bank
// queue. Consumer reads return data LBUF_RD_LAT cycles after the request.
module ut_lbuf
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  chan_cmd_t [NUM_CH-1:0]          ctl_all_cmd,
  // read engine
  input  logic                            rd_lbuf_alloc_valid,
  input  slot_meta_t                      rd_lbuf_alloc,
  output logic [SLOT_W-1:0]               lbuf_rd_alloc_slot,
  input  logic                            rd_lbuf_land_valid,
  input  land_t                           rd_lbuf_land,
  // scheduler
  output slot_status_t                    lbuf_sched_slots,
  output logic [NUM_CH-1:0]               lbuf_sched_head,
  output logic [NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held,
  // egress consumer
  output pkt_head_t                       lbuf_pack_pkt,      // bulk packet order head
  output pkt_head_t                       lbuf_pack_lat_pkt,  // latency-class order head
  input  logic                            pack_lbuf_pkt_pop,
  input  logic                            pack_lbuf_lat_pkt_pop,
  input  logic [CH_W-1:0]                 pack_lbuf_chan,     // channel to look at
  output slot_head_t                      lbuf_pack_head,     // its head slot
  input  logic                            pack_lbuf_rd_valid,
  input  lbuf_rd_t                        pack_lbuf_rd,
  output logic                            lbuf_pack_rdata_valid,
  output logic [DATA_W-1:0]               lbuf_pack_rdata,
  input  logic                            pack_lbuf_pop_valid, // free the head slot
  input  logic [CH_W-1:0]                 pack_lbuf_pop_chan,
  // status
  output logic [NUM_CH-1:0]               lbuf_ctl_busy
);
endmodule
