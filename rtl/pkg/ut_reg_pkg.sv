// ut_reg_pkg: register map of the APB4 port (byte offsets and field positions).
// The map is specified in doc/registers.rst; sw/ut_dma_regs.h mirrors it for software.
// Global page at 0x0000; channel c's page at CH_PAGE_BASE + c * CH_PAGE_SIZE; offsets
// from 0x4000 up are kept free for the per-group pages of a later release. No logic.
package ut_reg_pkg;

  localparam logic [31:0] ID_VALUE      = 32'h5554_444D;  // "UTDM"
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;  // 1.0

  // ---------------------------------------------------------------- global page
  localparam logic [15:0] REG_ID            = 16'h0000;  // RO
  localparam logic [15:0] REG_VERSION       = 16'h0004;  // RO
  localparam logic [15:0] REG_CAP0          = 16'h0008;  // RO channels, widths
  localparam logic [15:0] REG_CAP1          = 16'h000C;  // RO bursts, prefetch
  localparam logic [15:0] REG_CAP2          = 16'h0010;  // RO buffer sizes
  localparam logic [15:0] REG_GCTRL         = 16'h0020;  // RW
  localparam logic [15:0] REG_POLL_INTERVAL = 16'h0024;  // RW
  localparam logic [15:0] REG_CHAIN_TIMEOUT = 16'h0028;  // RW
  localparam logic [15:0] REG_BATCH         = 16'h002C;  // RW
  localparam logic [15:0] REG_BURST         = 16'h0030;  // RW
  localparam logic [15:0] REG_GERR          = 16'h0040;  // RW1C
  localparam logic [15:0] REG_IRQ_SUMMARY   = 16'h0044;  // RO

  // ---------------------------------------------------------------- channel pages
  localparam logic [15:0] CH_PAGE_BASE      = 16'h1000;
  localparam logic [15:0] CH_PAGE_SIZE      = 16'h0100;

  localparam logic [7:0] CH_CTRL          = 8'h00;  // RW (DRAIN, ABORT write-one pulses)
  localparam logic [7:0] CH_STATUS        = 8'h04;  // RO
  localparam logic [7:0] CH_QOS           = 8'h08;  // RW, shadowed while stopped
  localparam logic [7:0] CH_AXI_ATTR      = 8'h0C;  // RW
  localparam logic [7:0] CH_RING_BASE_LO  = 8'h10;  // RW
  localparam logic [7:0] CH_RING_BASE_HI  = 8'h14;  // RW
  localparam logic [7:0] CH_RING_SIZE     = 8'h18;  // RW
  localparam logic [7:0] CH_CPL_BASE_LO   = 8'h1C;  // RW
  localparam logic [7:0] CH_CPL_BASE_HI   = 8'h20;  // RW
  localparam logic [7:0] CH_DOORBELL      = 8'h24;  // RW, a write rings the doorbell
  localparam logic [7:0] CH_FETCH_IDX     = 8'h28;  // RO
  localparam logic [7:0] CH_CPL_IDX       = 8'h2C;  // RO
  localparam logic [7:0] CH_ERR_LOG       = 8'h30;  // RO, VALID bit RW1C
  localparam logic [7:0] CH_IRQ_CTRL      = 8'h34;  // RW
  localparam logic [7:0] CH_MSI_ADDR_LO   = 8'h38;  // RW
  localparam logic [7:0] CH_MSI_ADDR_HI   = 8'h3C;  // RW
  localparam logic [7:0] CH_MSI_DATA      = 8'h40;  // RW
  localparam logic [7:0] CH_IRQ_STATUS    = 8'h44;  // RW1C
  localparam logic [7:0] CH_CNT_DESC      = 8'h50;  // RO
  localparam logic [7:0] CH_CNT_BYTES_LO  = 8'h54;  // RO
  localparam logic [7:0] CH_CNT_BYTES_HI  = 8'h58;  // RO
  localparam logic [7:0] CH_CNT_DROPS     = 8'h5C;  // RO
  localparam logic [7:0] CH_CNT_OWN_MISS  = 8'h60;  // RO
  localparam logic [7:0] CH_CNT_CHAIN_STALL = 8'h64; // RO

  // ---------------------------------------------------------------- field positions
  // GCTRL
  localparam int GCTRL_LEVEL_IRQ_EN = 0;   // reset 1
  localparam int GCTRL_CNT_CLEAR    = 1;   // write-one pulse, reads 0
  // BATCH: SIZE [3:0], TIMEOUT [31:16]
  // BURST: MAX_RD_LOG2 [1:0], MAX_WR_LOG2 [9:8]
  // GERR (RW1C)
  localparam int GERR_CPL_WRITE = 0;       // completion record write response error
  localparam int GERR_MSI_WRITE = 1;       // MSI write response error
  // CTRL
  localparam int CTRL_RUN         = 0;
  localparam int CTRL_DIR_LSB     = 2;     // [3:2] direction, dir_e
  localparam int CTRL_CONT_ON_ERR = 4;
  localparam int CTRL_DROP_MODE   = 5;
  localparam int CTRL_POLL_EN     = 6;
  localparam int CTRL_DRAIN       = 8;     // write-one pulse, reads 0
  localparam int CTRL_ABORT       = 9;     // write-one pulse, reads 0
  // STATUS: STATE [2:0] (chan_state_e), STOPPED [3], BUSY [4]
  localparam int STATUS_STOPPED   = 3;
  localparam int STATUS_BUSY      = 4;
  // QOS: PRIO [1:0], WEIGHT [7:4], LAT_CLASS [8], RD_CREDITS [21:16], WR_CREDITS [29:24]
  localparam int QOS_LAT_CLASS    = 8;
  // AXI_ATTR: CACHE [3:0] (reset 4'b0011), PROT [6:4], QOS [11:8]
  // ERR_LOG: CODE [3:0], VALID [8] (RW1C), INDEX [31:16]
  localparam int ERR_LOG_VALID    = 8;
  // IRQ_CTRL: IRQ_EN [0], MSI_EN [1], COAL_COUNT [15:8] (reset 1), COAL_TIMER [31:16]
  localparam int IRQ_CTRL_IRQ_EN  = 0;
  localparam int IRQ_CTRL_MSI_EN  = 1;
  // IRQ_STATUS (RW1C): CPL [0] coalesced completion interrupt, ERR [1] error-halt
  localparam int IRQ_STATUS_CPL   = 0;
  localparam int IRQ_STATUS_ERR   = 1;

endpackage
