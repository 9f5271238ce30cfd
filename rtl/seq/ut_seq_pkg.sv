// ut_seq_pkg: the 3-D walk of one side of a descriptor, shared by the read-side and the
// write-side address generators of the sequencer: the walk fields of a context, their load
// values at acceptance and their update in stage 2. No state.
// Load: non-keyhole, the first row starts at the side's address and the next plane at
// address + Z_STRIDE (one add); keyhole, the word address and the whole descriptor as one
// row. Update: inside a row, address + bytes (a keyhole keeps its word address) and the
// row's bytes less the burst's; at a row end that is not the plane's last, the next row
// base (row_base + Y_STRIDE, computed by the caller in stage 1) becomes row base and
// address and the row length reloads; at a plane end, plane_next becomes row base and
// address, the plane after next (plane_next + Z_STRIDE, stage 1) the next plane base, and
// the row counter reloads. So stage 2 holds one 48-bit add and a select. Stage 1 of both
// reads the picked channel's side and walk fields by one AND-OR select on a one-hot channel.
package ut_seq_pkg;
  import ut_cfg_pkg::*;
  import ut_pkg::*;

  localparam int SEQ_COUNT_W = 16;  // Y_COUNT, Z_COUNT
  localparam int SEQ_XLEN_W = 32;
  localparam int SEQ_STRIDE_W = 32;

  localparam logic [ADDR_W-1:0] SEQ_WORD_MASK = ~ADDR_W'(DATA_BYTES - 1);
  localparam logic [SEQ_COUNT_W-1:0] SEQ_COUNT_ONE = SEQ_COUNT_W'(1);

  // Context fields the bursts walk (loaded at acceptance, updated in stage 2).
  typedef struct packed {
    logic [ADDR_W-1:0]      addr;         // next byte; the word address for a keyhole
    logic [ADDR_W-1:0]      row_base;     // first byte of the current row
    logic [ADDR_W-1:0]      plane_next;   // first byte of the next plane
    logic [BYTES_W-1:0]     row_left;     // bytes left in the row (keyhole: in the descriptor)
    logic [SEQ_COUNT_W-1:0] rows_left;    // rows of the plane from the current one on
    logic [SEQ_COUNT_W-1:0] planes_left;  // planes from the current one on
  } seq_walk_t;

  // Fields of one side fixed for the whole descriptor (loaded at acceptance): keyhole, the
  // signed strides and the reload values of the row length and the row counter.
  typedef struct packed {
    logic                    fixed;     // keyhole side: FIXED bursts, strides ignored
    logic [SEQ_STRIDE_W-1:0] y_stride;  // signed
    logic [SEQ_STRIDE_W-1:0] z_stride;  // signed
    logic [SEQ_XLEN_W-1:0]   x_len;
    logic [SEQ_COUNT_W-1:0]  y_count;
  } seq_side_t;

  // The part of a context that stage 1 reads: the side's fixed fields and its walk.
  typedef struct packed {
    seq_side_t side;
    seq_walk_t walk;
  } seq_ctx_t;

  // Stage-1 context select: an AND-OR on a one-hot channel vector (no index decoder and no
  // NUM_CH:1 multiplexer on the path). Zero when no bit is set; at most one may be set.
  function automatic seq_ctx_t seq_ctx_sel(input seq_ctx_t [NUM_CH-1:0] ctx,
                                           input logic [NUM_CH-1:0] sel_1h);
    logic [$bits(seq_ctx_t)-1:0] v;
    v = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      v = v | ({$bits(seq_ctx_t) {sel_1h[c]}} & ctx[c]);
    end
    return seq_ctx_t'(v);
  endfunction

  // Walk fields at acceptance, from one side of the descriptor.
  function automatic seq_walk_t seq_walk_load(
      input logic [ADDR_W-1:0] addr, input logic [SEQ_STRIDE_W-1:0] z_stride,
      input logic [SEQ_XLEN_W-1:0] x_len, input logic [SEQ_COUNT_W-1:0] y_count,
      input logic [SEQ_COUNT_W-1:0] z_count, input logic [BYTES_W-1:0] bytes, input logic keyhole);
    seq_walk_t w;
    w.row_base   = addr;
    w.plane_next = addr + ADDR_W'($signed(z_stride));
    if (keyhole) begin
      w.addr        = addr & SEQ_WORD_MASK;
      w.row_left    = bytes;
      w.rows_left   = SEQ_COUNT_ONE;
      w.planes_left = SEQ_COUNT_ONE;
    end else begin
      w.addr        = addr;
      w.row_left    = BYTES_W'(x_len);
      w.rows_left   = y_count;
      w.planes_left = z_count;
    end
    return w;
  endfunction

  // Walk fields after a burst of bytes; row_end and last_row as stage 1 found them.
  function automatic seq_walk_t seq_walk_step(
      input seq_walk_t walk, input logic [BBYTES_W-1:0] bytes, input logic fixed,
      input logic row_end, input logic last_row, input logic [SEQ_XLEN_W-1:0] x_len,
      input logic [SEQ_COUNT_W-1:0] y_count, input logic [ADDR_W-1:0] row_next,
      input logic [ADDR_W-1:0] plane_after);
    seq_walk_t w;
    w = walk;
    if (!row_end) begin
      // inside a row; a keyhole keeps its word address
      w.addr     = fixed ? walk.addr : walk.addr + ADDR_W'(bytes);
      w.row_left = walk.row_left - BYTES_W'(bytes);
    end else if (!last_row) begin
      // next row of the plane
      w.addr      = row_next;
      w.row_base  = row_next;
      w.row_left  = BYTES_W'(x_len);
      w.rows_left = walk.rows_left - SEQ_COUNT_ONE;
    end else begin
      // first row of the next plane
      w.addr        = walk.plane_next;
      w.row_base    = walk.plane_next;
      w.plane_next  = plane_after;
      w.row_left    = BYTES_W'(x_len);
      w.rows_left   = y_count;
      w.planes_left = walk.planes_left - SEQ_COUNT_ONE;
    end
    return w;
  endfunction

endpackage
