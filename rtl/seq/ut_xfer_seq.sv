// ut_xfer_seq: transfer sequencer: descriptor acceptance and the read-side two-stage
// 3-D address generator with one context per channel.
// Grant to burst command: stage 1 (length) and stage 2 (context update, command), two
// cycles. Acceptance writes the completion transfer entry in the same cycle.
module ut_xfer_seq
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  input  chan_cfg_t [NUM_CH-1:0]   regs_all_cfg,
  input  glb_cfg_t                 regs_all_glb,
  input  chan_cmd_t [NUM_CH-1:0]   ctl_all_cmd,
  // descriptors from the fetcher
  input  logic                     fetch_seq_valid,
  input  desc_t                    fetch_seq_desc,
  output logic [NUM_CH-1:0]        seq_fetch_ready,
  // completion transfer entries
  input  logic [NUM_CH-1:0]        cpl_seq_room,
  output logic                     seq_cpl_xfer_valid,
  output cpl_xfer_t                seq_cpl_xfer,
  // scheduler
  input  grant_t                   sched_seq_grant,
  output logic [NUM_CH-1:0]        seq_sched_pending,
  output logic [NUM_CH-1:0]        seq_sched_busy,
  // read burst commands
  output logic                     seq_rd_valid,
  output rd_cmd_t                  seq_rd_cmd,
  // status
  output logic [NUM_CH-1:0]        seq_pack_idle,
  output logic [NUM_CH-1:0]        seq_ctl_busy
);
endmodule
