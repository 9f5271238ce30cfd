// ut_dv_types: small types shared by the bench classes (no logic).
// Address ranges with a response code (error ranges of the memory model), keyhole FIFO
// windows, and the TREADY modes of the stream sink.

// A byte range [lo, hi] that answers with resp on reads, writes or both.
typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  logic [1:0]      resp;
  bit              on_read;
  bit              on_write;
} ut_resp_range_t;

// A keyhole FIFO window: FIXED reads of a word in [lo, hi] return the successive words of
// the backing range from rd_ptr on; FIXED writes append their strobed bytes at wr_ptr.
typedef struct {
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned base;    // backing range start
  longint unsigned size;    // backing range bytes
  longint unsigned rd_ptr;  // bytes consumed from the backing range
  longint unsigned wr_ptr;  // bytes appended to the backing range
} ut_fifo_win_t;

// TREADY behaviour of the stream sink.
typedef enum int {
  UT_READY_ALWAYS,      // TREADY high in every cycle
  UT_READY_PCT,         // TREADY high in a given percentage of cycles
  UT_READY_LOW,         // TREADY low until released or for a number of cycles
  UT_READY_BEFORE_BEAT  // TREADY low for a number of cycles before a given beat
} ut_ready_mode_e;

// Relaxation of a channel's expectations after a halt, an error-halt or a drain.
typedef enum int {
  UT_EXP_STRICT,  // every expected packet and record must appear exactly
  UT_EXP_HALT,    // descriptors from a point on may be left unaccepted (closed packet)
  UT_EXP_DRAIN    // any prefix of bytes and records; an open packet ends with a null close
} ut_exp_mode_e;
