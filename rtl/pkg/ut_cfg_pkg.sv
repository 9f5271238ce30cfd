// ut_cfg_pkg: configuration parameter set of the engine.
// The build selects one set with a define: UT_CFG_LINK_BRINGUP gives link-bringup (the
// smallest configuration); without it the set is chiplet-io (the main configuration).
// Every other width and type of the design derives from these values in ut_pkg.
// No logic; checked at elaboration by the generate checks of the top level.
package ut_cfg_pkg;

`ifdef UT_CFG_LINK_BRINGUP
  localparam string CFG_NAME = "link-bringup";
  localparam int NUM_CH = 2;  // channels
  localparam int DATA_W = 64;  // data port width, bits
  localparam int STREAM_W = 64;  // egress and ingress stream width, bits
  localparam int ADDR_W = 32;  // memory address width, bits
  localparam int DESC_PORT_W = 64;  // descriptor port data width, bits
  localparam int RD_BURSTS = 4;  // read bursts in flight
  localparam int WR_BURSTS = 2;  // write bursts in flight
  localparam int BURST_BEATS = 4;  // beats per burst = landing slot size
  localparam int LBUF_BYTES = 512;  // landing buffer size
  localparam int WBUF_BYTES = 256;  // write buffer size
  localparam int PREFETCH = 2;  // descriptor prefetch entries per channel
  localparam int FETCH_INFLIGHT = 2;  // descriptor fetches in flight
  localparam int CPL_DEPTH = 4;  // completion queue depth per channel
  localparam int LAT_SLOTS = 1;  // landing slots reserved for the latency class
  localparam int LBUF_CP_SLOTS = 4;  // landing slots of the copy consumer's pool
  localparam int WBUF_IN_LAT_SLOTS = 1;  // ingress-share write-buffer slots kept for the
                                         // latency class
  localparam int WBUF_CP_LAT_SLOTS = 1;  // copy-share write-buffer slots kept for the
                                         // latency class
  localparam int NUM_GROUPS = 2;  // channel groups (register pages for virtual functions)
`else
  localparam string CFG_NAME = "chiplet-io";
  localparam int NUM_CH = 16;
  localparam int DATA_W = 512;
  localparam int STREAM_W = 512;
  localparam int ADDR_W = 48;
  localparam int DESC_PORT_W = 128;
  localparam int RD_BURSTS = 32;
  localparam int WR_BURSTS = 16;
  localparam int BURST_BEATS = 8;
  localparam int LBUF_BYTES = 16384;
  localparam int WBUF_BYTES = 8192;
  localparam int PREFETCH = 4;
  localparam int FETCH_INFLIGHT = 8;
  localparam int CPL_DEPTH = 8;
  localparam int LAT_SLOTS = 2;
  localparam int LBUF_CP_SLOTS = 10;
  localparam int WBUF_IN_LAT_SLOTS = 2;
  localparam int WBUF_CP_LAT_SLOTS = 2;
  localparam int NUM_GROUPS = 8;
`endif

  // Bulk slots the egress and copy consumers keep for the head of their order
  // (deadlock freedom, specification: landing-slot reservation).
  localparam int HEAD_RESERVE = 1;
  // Landing buffer SRAM banks (beats interleaved across banks).
  localparam int LBUF_BANKS = 4;

endpackage
