// ut_sched: channel scheduler: one registered grant per cycle among eligible channels.
// Latency class first, then four priority levels, weighted round-robin inside a level.
// Eligible: a burst to issue, not in the sequencer pipeline, read credit, a landing slot
// under the reservation rules and read-engine room, counting grants still in flight.
module ut_sched
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,
  input  chan_cfg_t [NUM_CH-1:0]          regs_all_cfg,
  // sequencer
  input  logic [NUM_CH-1:0]               seq_sched_pending,
  input  logic [NUM_CH-1:0]               seq_sched_busy,
  output grant_t                          sched_seq_grant,
  // landing buffer and read engine
  input  slot_status_t                    lbuf_sched_slots,
  input  logic [NUM_CH-1:0]               lbuf_sched_head,
  input  logic [NUM_CH-1:0][CREDIT_W-1:0] lbuf_sched_held,
  input  logic [CREDIT_W-1:0]             rd_sched_room
);
endmodule
