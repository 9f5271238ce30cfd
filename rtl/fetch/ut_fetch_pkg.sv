// ut_fetch_pkg: widths, encodings and ring helpers shared by the submodules of the
// descriptor fetcher (ut_desc_fetch). Internal to the unit; the unit's ports use ut_pkg.
// No logic besides constant-free helper functions.
package ut_fetch_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  // ---------------------------------------------------------------- widths
  localparam int OCC_W = $clog2(PREFETCH + 1);  // 0..PREFETCH entries
  localparam int PTR_W = (PREFETCH > 1) ? $clog2(PREFETCH) : 1;
  localparam int PF_SLOTS = 1 << PTR_W;  // store words per channel
  localparam int INFL_W = $clog2(FETCH_INFLIGHT + 1);  // fetches in flight
  localparam int RING_LOG_MAX = 16;  // largest ring: 2**16
  localparam int DBEAT_W = $clog2(DESC_BEATS);  // beat of a descriptor
  localparam int DESC_SHIFT = $clog2(DESC_BYTES);  // 64-byte descriptors
  localparam int PAGE_SHIFT = 12;  // 4 KB
  localparam int PAGE_DESC_W = PAGE_SHIFT - DESC_SHIFT;  // descriptor in a 4 KB page
  // Assembly contexts: one per channel with a fetch in flight, so never more than the
  // fetches in flight or the channels.
  localparam int NCTX = (FETCH_INFLIGHT < NUM_CH) ? FETCH_INFLIGHT : NUM_CH;
  localparam int CTX_W = (NCTX > 1) ? $clog2(NCTX) : 1;
  // Read-error retry interval in timer ticks of 16 cycles: a channel that waits after a
  // descriptor read error fetches the failing slot again at the 256th tick (4,081 to 4,096
  // cycles after the error) unless a doorbell comes first.
  localparam int ERR_RETRY_TICKS = 256;

  // ---------------------------------------------------------------- completion event
  // Outcome of a descriptor whose last beat arrived.
  typedef enum logic [1:0] {
    CMP_KEEP    = 2'd0,   // owned and read without error: consumed into the store
    CMP_DISCARD = 2'd1,   // later than a rollback, or of a draining channel: dropped
    CMP_MISS    = 2'd2,   // PHASE differs from the expected lap parity: not owned
    CMP_RERR    = 2'd3    // a beat answered other than OKAY
  } cmp_kind_e;

  typedef struct packed {
    logic             valid;
    logic [CH_W-1:0]  chan;
    cmp_kind_e        kind;
    err_e             rerr;   // ERR_RD_SLAVE or ERR_RD_DECODE for CMP_RERR
    logic [IDX_W-1:0] index;  // ring slot (consume count modulo the ring size), cycle 1
    logic             eop;    // EOP bit of the descriptor
    logic [CTX_W-1:0] ctx;    // assembly context holding the descriptor's words
  } cmp_t;

  // ---------------------------------------------------------------- broken chain
  typedef enum logic [1:0] {
    BRK_NONE    = 2'd0,
    BRK_TIMEOUT = 2'd1,   // partial-chain timeout expired
    BRK_LENGTH  = 2'd2    // the store is full of one open chain
  } brk_e;

  // ---------------------------------------------------------------- ring helpers
  // Ring size log2 limited to the largest ring.
  function automatic logic [RING_LOG_W-1:0] ring_log(logic [RING_LOG_W-1:0] size_log2);
    return (size_log2 > RING_LOG_W'(RING_LOG_MAX)) ? RING_LOG_W'(RING_LOG_MAX) : size_log2;
  endfunction

  // Slot mask: ring entries - 1.
  function automatic logic [PIDX_W-1:0] ring_mask(logic [RING_LOG_W-1:0] size_log2);
    return (PIDX_W'(1) << ring_log(size_log2)) - PIDX_W'(1);
  endfunction

  // Expected PHASE of the descriptor at a cumulative count: the lap parity, 1 on the first
  // lap and flipping at every wrap of the ring.
  function automatic logic exp_phase(logic [PIDX_W-1:0] count, logic [RING_LOG_W-1:0] size_log2);
    return !count[ring_log(size_log2)];
  endfunction

endpackage
