// ut_regs: APB4 register port and core-domain register bank.
// The APB front end (pclk) takes one access at a time and carries it to the core domain
// through ut_cdc_handshake; PREADY stays low until read data and PSLVERR return, or until
// the crossing fails the access because the core domain is or was in reset (PSLVERR = 1,
// PRDATA = 0). Each domain is reset by its own reset alone.
// The bank (clk) holds the register map of ut_reg_pkg, shadows QoS and direction while a
// channel is stopped, emits doorbells and control requests, drives the level lines (irq,
// and irq_grp per channel group), and holds the ECC registers (memory error events in,
// injection control out).
// Latency: the bank acknowledges 3 clk cycles after the crossing's dst_req; a write takes
// effect in the cycle after dst_req, and a DOORBELL write's regs_fetch_db_valid pulse is
// visible one cycle later. The access phase lasts 6 to 7 pclk cycles including PREADY at
// 100 MHz / 500 MHz, by the clocks' phase (two-flop synchronizers each way, the bank's 3
// cycles, the PREADY register).
module ut_regs
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    // core clock domain
    input logic clk,
    input logic rst_n,
    // APB clock domain
    input logic pclk,
    input logic presetn,
    // APB4 slave
    input logic psel,
    input logic penable,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,
    // configuration to all units
    output chan_cfg_t [NUM_CH-1:0] regs_all_cfg,
    output glb_cfg_t regs_all_glb,
    // rate regulators
    output rate_cfg_t [NUM_CH-1:0] regs_rate_cfg,
    input rate_ev_t rate_regs_ev,  // pays and held cycles, counted in the channel pages
    // doorbell to the fetcher
    output logic regs_fetch_db_valid,
    output doorbell_t regs_fetch_db,
    // channel controller
    output chan_req_t [NUM_CH-1:0] regs_ctl_req,
    input chan_state_e [NUM_CH-1:0] ctl_regs_state,
    input logic [NUM_CH-1:0] ctl_regs_stopped,
    input logic [NUM_CH-1:0] ctl_regs_busy,
    input logic [NUM_CH-1:0] ctl_regs_err_entry,  // pulse: entered ERROR
    // fetcher status and events
    input logic [NUM_CH-1:0][PIDX_W-1:0] fetch_regs_fetch_idx,
    input logic [NUM_CH-1:0] fetch_regs_own_miss,  // pulse per miss
    input logic [NUM_CH-1:0] fetch_regs_chain_stall,  // pulse per stall
    input logic fetch_all_err_valid,
    input err_event_t fetch_all_err,
    // completion writer status and events
    input logic [NUM_CH-1:0][PIDX_W-1:0] cpl_regs_cpl_idx,
    input logic cpl_all_err_valid,
    input err_event_t cpl_all_err,
    input logic cpl_regs_rec_valid,  // record written
    input cpl_event_t cpl_regs_rec,
    input logic [NUM_CH-1:0] cpl_regs_irq_set,  // coalesced interrupt
    input logic [1:0] cpl_regs_gerr_set,  // GERR bits
    // ingress port events
    input logic [NUM_CH-1:0] ingr_regs_drop,  // pulse per dropped beat
    input logic ingr_regs_route_err,  // pulse per discarded ingress packet (GERR)
    // protected memories: error events and injection control (ECC registers)
    input ecc_evt_t [ECC_MEMS-1:0] all_regs_ecc_evt,
    output ecc_inj_t [ECC_MEMS-1:0] regs_all_ecc_inj,
    // level interrupts: the physical function's, one per channel group
    output logic irq,
    output logic [NUM_GROUPS-1:0] irq_grp
);
  // ---------------------------------------------------------------- request and response
  // Crossing payloads: {address, write, write data, strobes} and {read data, PSLVERR}.
  localparam int REQ_W = APB_ADDR_W + 1 + 32 + 4;
  localparam int RSP_W = 32 + 1;

  logic                  apb_cdc_start;
  logic [APB_ADDR_W-1:0] apb_cdc_addr;
  logic                  apb_cdc_write;
  logic [          31:0] apb_cdc_wdata;
  logic [           3:0] apb_cdc_strb;
  logic                  cdc_apb_busy;
  logic                  cdc_apb_done;
  logic                  cdc_apb_fail;
  logic [          31:0] cdc_apb_rdata;
  logic                  cdc_apb_slverr;
  logic [     REQ_W-1:0] apb_cdc_req_data;
  logic [     RSP_W-1:0] cdc_apb_rsp_data;

  logic                  cdc_bank_req;
  logic [     REQ_W-1:0] cdc_bank_req_data;
  logic [APB_ADDR_W-1:0] cdc_bank_addr;
  logic                  cdc_bank_write;
  logic [          31:0] cdc_bank_wdata;
  logic [           3:0] cdc_bank_strb;
  logic                  bank_cdc_ack;
  logic [          31:0] bank_cdc_rdata;
  logic                  bank_cdc_slverr;
  logic [     RSP_W-1:0] bank_cdc_rsp_data;

  assign apb_cdc_req_data = {apb_cdc_addr, apb_cdc_write, apb_cdc_wdata, apb_cdc_strb};
  assign {cdc_bank_addr, cdc_bank_write, cdc_bank_wdata, cdc_bank_strb} = cdc_bank_req_data;
  assign bank_cdc_rsp_data = {bank_cdc_rdata, bank_cdc_slverr};
  assign {cdc_apb_rdata, cdc_apb_slverr} = cdc_apb_rsp_data;

  // ---------------------------------------------------------------- APB front end (pclk)
  ut_apb_front u_apb_front (
      .pclk          (pclk),
      .presetn       (presetn),
      .psel          (psel),
      .penable       (penable),
      .paddr         (paddr),
      .pwrite        (pwrite),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .apb_cdc_start (apb_cdc_start),
      .apb_cdc_addr  (apb_cdc_addr),
      .apb_cdc_write (apb_cdc_write),
      .apb_cdc_wdata (apb_cdc_wdata),
      .apb_cdc_strb  (apb_cdc_strb),
      .cdc_apb_busy  (cdc_apb_busy),
      .cdc_apb_done  (cdc_apb_done),
      .cdc_apb_fail  (cdc_apb_fail),
      .cdc_apb_rdata (cdc_apb_rdata),
      .cdc_apb_slverr(cdc_apb_slverr)
  );

  // ---------------------------------------------------------------- the clock crossing
  ut_cdc_handshake #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_cdc (
      .src_clk     (pclk),
      .src_rst_n   (presetn),
      .src_start   (apb_cdc_start),
      .src_req_data(apb_cdc_req_data),
      .src_busy    (cdc_apb_busy),
      .src_done    (cdc_apb_done),
      .src_fail    (cdc_apb_fail),
      .src_rsp_data(cdc_apb_rsp_data),
      .dst_clk     (clk),
      .dst_rst_n   (rst_n),
      .dst_req     (cdc_bank_req),
      .dst_req_data(cdc_bank_req_data),
      .dst_ack     (bank_cdc_ack),
      .dst_rsp_data(bank_cdc_rsp_data)
  );

  // ---------------------------------------------------------------- register bank (clk)
  ut_reg_bank u_bank (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cdc_bank_req          (cdc_bank_req),
      .cdc_bank_addr         (cdc_bank_addr),
      .cdc_bank_write        (cdc_bank_write),
      .cdc_bank_wdata        (cdc_bank_wdata),
      .cdc_bank_strb         (cdc_bank_strb),
      .bank_cdc_ack          (bank_cdc_ack),
      .bank_cdc_rdata        (bank_cdc_rdata),
      .bank_cdc_slverr       (bank_cdc_slverr),
      .regs_all_cfg          (regs_all_cfg),
      .regs_all_glb          (regs_all_glb),
      .regs_rate_cfg         (regs_rate_cfg),
      .rate_regs_ev          (rate_regs_ev),
      .regs_fetch_db_valid   (regs_fetch_db_valid),
      .regs_fetch_db         (regs_fetch_db),
      .regs_ctl_req          (regs_ctl_req),
      .ctl_regs_state        (ctl_regs_state),
      .ctl_regs_stopped      (ctl_regs_stopped),
      .ctl_regs_busy         (ctl_regs_busy),
      .ctl_regs_err_entry    (ctl_regs_err_entry),
      .fetch_regs_fetch_idx  (fetch_regs_fetch_idx),
      .fetch_regs_own_miss   (fetch_regs_own_miss),
      .fetch_regs_chain_stall(fetch_regs_chain_stall),
      .fetch_all_err_valid   (fetch_all_err_valid),
      .fetch_all_err         (fetch_all_err),
      .cpl_regs_cpl_idx      (cpl_regs_cpl_idx),
      .cpl_all_err_valid     (cpl_all_err_valid),
      .cpl_all_err           (cpl_all_err),
      .cpl_regs_rec_valid    (cpl_regs_rec_valid),
      .cpl_regs_rec          (cpl_regs_rec),
      .cpl_regs_irq_set      (cpl_regs_irq_set),
      .cpl_regs_gerr_set     ({ingr_regs_route_err, cpl_regs_gerr_set}),
      .ingr_regs_drop        (ingr_regs_drop),
      .all_regs_ecc_evt      (all_regs_ecc_evt),
      .regs_all_ecc_inj      (regs_all_ecc_inj),
      .irq                   (irq),
      .irq_grp               (irq_grp)
  );

endmodule
