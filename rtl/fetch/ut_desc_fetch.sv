// ut_desc_fetch: descriptor fetcher: per-channel ring walkers, prefetch store, checks.
// Doorbell to descriptor AR within the latency budget of the specification; last
// descriptor R beat to offer on fetch_seq_* in one cycle (bypass when idle).
// Offers a descriptor only for a channel whose seq_fetch_ready bit is set; accepted when
// fetch_seq_valid and seq_fetch_ready[fetch_seq_desc.chan] are high.
module ut_desc_fetch
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  // configuration and control
  input  chan_cfg_t [NUM_CH-1:0]        regs_all_cfg,
  input  glb_cfg_t                      regs_all_glb,
  input  logic                          regs_fetch_db_valid,
  input  doorbell_t                     regs_fetch_db,
  input  chan_cmd_t [NUM_CH-1:0]        ctl_all_cmd,
  // descriptor port read channels
  output logic                          fetch_dar_valid,
  input  logic                          dar_ready,
  output axi_ax_t                       fetch_dar,
  input  logic                          dr_valid,
  output logic                          fetch_dr_ready,
  input  axi_dr_t                       dr,
  // descriptors to the sequencer
  output logic                          fetch_seq_valid,
  output desc_t                         fetch_seq_desc,
  input  logic [NUM_CH-1:0]             seq_fetch_ready,
  // status and events
  output logic [NUM_CH-1:0][PIDX_W-1:0] fetch_regs_fetch_idx,
  output logic [NUM_CH-1:0]             fetch_regs_own_miss,
  output logic [NUM_CH-1:0]             fetch_regs_chain_stall,
  output logic                          fetch_all_err_valid,   // descriptor read error
  output err_event_t                    fetch_all_err,
  output logic [NUM_CH-1:0]             fetch_ctl_busy
);
endmodule
