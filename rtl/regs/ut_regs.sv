// ut_regs: APB4 register port and core-domain register bank.
// The APB front end (pclk) takes one access at a time and carries it to the core domain
// through ut_cdc_handshake; PREADY stays low until read data and PSLVERR return.
// The bank (clk) holds the register map of ut_reg_pkg, shadows QoS and direction while a
// channel is stopped, emits doorbells and control requests, and drives the level line.
module ut_regs
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
  // core clock domain
  input  logic                              clk,
  input  logic                              rst_n,
  // APB clock domain
  input  logic                              pclk,
  input  logic                              presetn,
  // APB4 slave
  input  logic                              psel,
  input  logic                              penable,
  input  logic [APB_ADDR_W-1:0]             paddr,
  input  logic                              pwrite,
  input  logic [31:0]                       pwdata,
  input  logic [3:0]                        pstrb,
  input  logic [2:0]                        pprot,
  output logic [31:0]                       prdata,
  output logic                              pready,
  output logic                              pslverr,
  // configuration to all units
  output chan_cfg_t [NUM_CH-1:0]            regs_all_cfg,
  output glb_cfg_t                          regs_all_glb,
  // doorbell to the fetcher
  output logic                              regs_fetch_db_valid,
  output doorbell_t                         regs_fetch_db,
  // channel controller
  output chan_req_t [NUM_CH-1:0]            regs_ctl_req,
  input  chan_state_e [NUM_CH-1:0]          ctl_regs_state,
  input  logic [NUM_CH-1:0]                 ctl_regs_stopped,
  input  logic [NUM_CH-1:0]                 ctl_regs_busy,
  input  logic [NUM_CH-1:0]                 ctl_regs_err_entry,  // pulse: entered ERROR
  // fetcher status and events
  input  logic [NUM_CH-1:0][PIDX_W-1:0]     fetch_regs_fetch_idx,
  input  logic [NUM_CH-1:0]                 fetch_regs_own_miss,     // pulse per miss
  input  logic [NUM_CH-1:0]                 fetch_regs_chain_stall,  // pulse per stall
  input  logic                              fetch_all_err_valid,
  input  err_event_t                        fetch_all_err,
  // completion writer status and events
  input  logic [NUM_CH-1:0][PIDX_W-1:0]     cpl_regs_cpl_idx,
  input  logic                              cpl_all_err_valid,
  input  err_event_t                        cpl_all_err,
  input  logic                              cpl_regs_rec_valid,      // record written
  input  cpl_event_t                        cpl_regs_rec,
  input  logic [NUM_CH-1:0]                 cpl_regs_irq_set,        // coalesced interrupt
  input  logic [1:0]                        cpl_regs_gerr_set,       // GERR bits
  // ingress port events
  input  logic [NUM_CH-1:0]                 ingr_regs_drop,          // pulse per dropped beat
  // level interrupt
  output logic                              irq
);
endmodule
