// ut_cpl: completion writer, interrupt coalescing, MSI write and interrupt events.
// Per channel a transfer queue (entry at acceptance) and a response queue of equal depth.
// A record is written over the descriptor port write channels in descriptor order per
// channel once its response is present or it carries an early code; with batching off
// the completion AWVALID follows the response within the latency budget.
module ut_cpl
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  chan_cfg_t [NUM_CH-1:0]        regs_all_cfg,
  input  glb_cfg_t                      regs_all_glb,
  input  chan_cmd_t [NUM_CH-1:0]        ctl_all_cmd,
  // transfer entries from the sequencer
  input  logic                          seq_cpl_xfer_valid,
  input  cpl_xfer_t                     seq_cpl_xfer,
  output logic [NUM_CH-1:0]             cpl_seq_room,
  // responses
  input  logic                          egr_cpl_rsp_valid,
  input  egr_rsp_t                      egr_cpl_rsp,
  input  logic                          wr_cpl_rsp_valid,
  input  wr_rsp_t                       wr_cpl_rsp,
  // descriptor port write channels
  output logic                          cpl_daw_valid,
  input  logic                          daw_ready,
  output axi_ax_t                       cpl_daw,
  output logic                          cpl_dw_valid,
  input  logic                          dw_ready,
  output axi_dw_t                       cpl_dw,
  input  logic                          db_valid,
  output logic                          cpl_db_ready,
  input  axi_b_t                        db,
  // status and events
  output logic [NUM_CH-1:0][PIDX_W-1:0] cpl_regs_cpl_idx,
  output logic                          cpl_all_err_valid,
  output err_event_t                    cpl_all_err,
  output logic                          cpl_regs_rec_valid,
  output cpl_event_t                    cpl_regs_rec,
  output logic [NUM_CH-1:0]             cpl_regs_irq_set,
  output logic [1:0]                    cpl_regs_gerr_set,
  output logic [NUM_CH-1:0]             cpl_ctl_busy
);
endmodule
