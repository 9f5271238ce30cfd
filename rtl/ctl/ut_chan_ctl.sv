// ut_chan_ctl: per-channel controller: run, halt, drain, abort and error-halt.
// One state machine per channel (chan_state_e). Commands to the units are registered.
// STOPPED is entered only when every unit's busy bit of the channel is clear.
module ut_chan_ctl
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  // register bank
  input  chan_req_t [NUM_CH-1:0]   regs_ctl_req,
  input  chan_cfg_t [NUM_CH-1:0]   regs_all_cfg,
  output chan_state_e [NUM_CH-1:0] ctl_regs_state,
  output logic [NUM_CH-1:0]        ctl_regs_stopped,
  output logic [NUM_CH-1:0]        ctl_regs_busy,
  output logic [NUM_CH-1:0]        ctl_regs_err_entry,
  // error events
  input  logic                     fetch_all_err_valid,
  input  err_event_t               fetch_all_err,
  input  logic                     cpl_all_err_valid,
  input  err_event_t               cpl_all_err,
  // per-channel busy of every unit
  input  logic [NUM_CH-1:0]        fetch_ctl_busy,
  input  logic [NUM_CH-1:0]        seq_ctl_busy,
  input  logic [NUM_CH-1:0]        rd_ctl_busy,
  input  logic [NUM_CH-1:0]        lbuf_ctl_busy,
  input  logic [NUM_CH-1:0]        pack_ctl_busy,
  input  logic [NUM_CH-1:0]        egr_ctl_busy,
  input  logic [NUM_CH-1:0]        wr_ctl_busy,
  input  logic [NUM_CH-1:0]        ingr_ctl_busy,
  input  logic [NUM_CH-1:0]        cpl_ctl_busy,
  // commands to all units
  output chan_cmd_t [NUM_CH-1:0]   ctl_all_cmd
);
endmodule
