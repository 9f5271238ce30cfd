// ut_rd_eng: read engine: AR issue, outstanding-burst bookkeeping, R path to the buffer.
// Takes one burst command per cycle (room reported on rd_sched_room), allocates its
// landing slot at once, issues AR from flops with ARID = channel; RREADY is high out of
// reset and every R beat goes to the landing buffer one cycle later.
module ut_rd_eng
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  chan_cmd_t [NUM_CH-1:0] ctl_all_cmd,
  // burst commands
  input  logic                   seq_rd_valid,
  input  rd_cmd_t                seq_rd_cmd,
  output logic [CREDIT_W-1:0]    rd_sched_room,
  // data port read channels
  output logic                   rd_mar_valid,
  input  logic                   mar_ready,
  output axi_ax_t                rd_mar,
  input  logic                   mr_valid,
  output logic                   rd_mr_ready,
  input  axi_r_t                 mr,
  // landing buffer
  output logic                   rd_lbuf_alloc_valid,
  output slot_meta_t             rd_lbuf_alloc,
  input  logic [SLOT_W-1:0]      lbuf_rd_alloc_slot,
  output logic                   rd_lbuf_land_valid,
  output land_t                  rd_lbuf_land,
  // status
  output logic [NUM_CH-1:0]      rd_ctl_busy
);
endmodule
