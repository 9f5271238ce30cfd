// ut_apb_front: APB4 slave front end in the APB clock domain (pclk).
// One access at a time. In the access phase (PSEL and PENABLE high) the front end starts
// the handshake crossing with {address, write, write data, strobes}, taken straight from
// the APB inputs, which the APB4 master holds stable until PREADY. PREADY stays low until
// the crossing returns (src_done) or fails (src_fail: the core domain is or was in reset);
// then PREADY is high for one cycle with PRDATA and PSLVERR, all from flops. A failed
// access answers PSLVERR = 1 and PRDATA = 0. PPROT is accepted and ignored.
// Latency: access phase to PREADY = crossing round trip + 1 pclk cycle; a failed access
// 1 pclk cycle after src_fail.
module ut_apb_front
  import ut_pkg::*;
(
    input  logic                  pclk,
    input  logic                  presetn,
    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  pwrite,
    input  logic [          31:0] pwdata,
    input  logic [           3:0] pstrb,
    // PPROT carries no meaning for this slave: every access is served alike.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [           2:0] pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic [          31:0] prdata,
    output logic                  pready,
    output logic                  pslverr,
    // request to the handshake crossing (source side)
    output logic                  apb_cdc_start,
    output logic [APB_ADDR_W-1:0] apb_cdc_addr,
    output logic                  apb_cdc_write,
    output logic [          31:0] apb_cdc_wdata,
    output logic [           3:0] apb_cdc_strb,
    input  logic                  cdc_apb_busy,
    // response from the handshake crossing
    input  logic                  cdc_apb_done,
    input  logic                  cdc_apb_fail,   // no response: the core domain was reset
    input  logic [          31:0] cdc_apb_rdata,
    input  logic                  cdc_apb_slverr
);

  typedef enum logic [1:0] {
    APB_IDLE = 2'd0,  // wait for an access phase
    APB_WAIT = 2'd1,  // access in the crossing, PREADY low
    APB_RESP = 2'd2   // PREADY high for this one cycle
  } apb_state_e;

  apb_state_e        apb_state_q;
  apb_state_e        apb_state_d;
  logic              apb_end;  // the crossing ends the access in this cycle
  logic              apb_pready_q;
  logic              apb_pslverr_q;
  logic       [31:0] apb_prdata_q;

  // ---------------------------------------------------------------- request
  assign apb_cdc_start = (apb_state_q == APB_IDLE) && psel && penable && !cdc_apb_busy;
  assign apb_cdc_addr  = paddr;
  assign apb_cdc_write = pwrite;
  assign apb_cdc_wdata = pwdata;
  assign apb_cdc_strb  = pstrb;

  // ---------------------------------------------------------------- next state
  assign apb_end       = (apb_state_q == APB_WAIT) && (cdc_apb_done || cdc_apb_fail);

  always_comb begin
    apb_state_d = apb_state_q;
    unique case (apb_state_q)
      APB_IDLE: if (apb_cdc_start) apb_state_d = APB_WAIT;
      APB_WAIT: if (cdc_apb_done || cdc_apb_fail) apb_state_d = APB_RESP;
      APB_RESP: apb_state_d = APB_IDLE;
      default:  apb_state_d = APB_IDLE;
    endcase
  end

  // ---------------------------------------------------------------- registers
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state_q   <= APB_IDLE;
      apb_pready_q  <= 1'b0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_state_q   <= apb_state_d;
      apb_pready_q  <= apb_end;
      apb_pslverr_q <= apb_end && (cdc_apb_fail || cdc_apb_slverr);
    end
  end

  // Read data is a datapath register: loaded with the response (0 for a failed access),
  // meaningful with PREADY.
  always_ff @(posedge pclk) begin
    if (apb_end) apb_prdata_q <= cdc_apb_fail ? '0 : cdc_apb_rdata;
  end

  assign prdata  = apb_prdata_q;
  assign pready  = apb_pready_q;
  assign pslverr = apb_pslverr_q;

endmodule
