// ut_seq_burst: burst-limit register and burst length of one address generator's stage 1
// (read side and write side alike). The limit is 2**min(cfg_burst_log2, log2 BURST_BEATS)
// beats of DATA_BYTES, registered from the configuration, so a change applies to lengths
// computed from the cycle after next. Length, combinational: INCR, the minimum of the
// bytes to the next 4 KB boundary, to the next burst-limit boundary (so bursts after an
// unaligned head are aligned) and to the row end, the three compares in parallel before a
// 3:1 select; FIXED (keyhole), the minimum of the limit and the bytes left. row_end: the
// burst ends the row (a keyhole counts its whole descriptor as one row). The burst limit
// divides 4 KB (checked), so the 4 KB term never gives a shorter INCR burst than the limit
// term; it is kept as the specification states the rule. No handshake.
module ut_seq_burst
  import ut_cfg_pkg::*;
  import ut_pkg::*;
#(
    localparam int PAGE_W = 12  // 4 KB boundary
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // configuration
    input  logic [BURST_LOG_W-1:0] cfg_burst_log2,  // burst limit, log2 beats (clamped here)
    // stage-1 operands of the chosen context
    input  logic [     PAGE_W-1:0] s1_addr_page,    // next byte's offset in its 4 KB page
    input  logic [    BYTES_W-1:0] s1_row_left,     // bytes left in the row (keyhole: descriptor)
    input  logic                   s1_fixed,        // keyhole: FIXED at the word address
    // burst
    output logic [   BBYTES_W-1:0] s1_bytes,
    output logic                   s1_row_end
);

  // ---------------------------------------------------------------- constants
  localparam int PAGE_CNT_W = PAGE_W + 1;  // 1..4096 bytes to the boundary
  localparam int BOFF_W = $clog2(BURST_BYTES);  // byte offset inside a burst
  localparam int BEATS_LOG2 = $clog2(BURST_BEATS);

  localparam logic [PAGE_CNT_W-1:0] PAGE_BYTES = PAGE_CNT_W'(1) << PAGE_W;

  if (BURST_BYTES > (1 << PAGE_W) || (BURST_BYTES & (BURST_BYTES - 1)) != 0)
  begin : g_chk_burst_bytes
    $fatal(1, "ut_seq_burst: a burst must be a power of two of at most 4 KB");
  end
  if (BBYTES_W > PAGE_CNT_W) begin : g_chk_bbytes_w
    $fatal(1, "ut_seq_burst: burst byte count wider than the 4 KB distance");
  end

  // ---------------------------------------------------------------- burst limit
  logic [BURST_LOG_W-1:0] lim_beats_log2;
  logic [   BBYTES_W-1:0] lim_bytes_d;
  logic [   BBYTES_W-1:0] lim_bytes_q;
  logic [     BOFF_W-1:0] lim_mask_q;

  always_comb begin
    if (32'(cfg_burst_log2) > BEATS_LOG2) begin
      lim_beats_log2 = BURST_LOG_W'(BEATS_LOG2);
    end else begin
      lim_beats_log2 = cfg_burst_log2;
    end
    lim_bytes_d = BBYTES_W'(DATA_BYTES) << lim_beats_log2;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lim_bytes_q <= BBYTES_W'(BURST_BYTES);
      lim_mask_q  <= BOFF_W'(BURST_BYTES - 1);
    end else begin
      lim_bytes_q <= lim_bytes_d;
      lim_mask_q  <= BOFF_W'(lim_bytes_d - BBYTES_W'(1));
    end
  end

  // ---------------------------------------------------------------- length
  logic [    BOFF_W-1:0] off_burst;  // offset of the address inside the burst limit
  logic [  BBYTES_W-1:0] to_burst;  // bytes to the next burst-limit boundary
  logic [PAGE_CNT_W-1:0] to_page;  // bytes to the next 4 KB boundary
  logic                  page_first;  // the 4 KB boundary comes first
  logic                  row_in_page;  // the row ends at or before the 4 KB boundary
  logic                  row_in_bur;  // the row ends at or before the burst boundary
  logic                  row_fits;  // the row ends at or before both boundaries
  logic                  fix_fits;  // keyhole: the descriptor ends within a burst
  logic [  BBYTES_W-1:0] incr_bytes;
  logic [  BBYTES_W-1:0] fix_bytes;

  always_comb begin
    off_burst = s1_addr_page[BOFF_W-1:0] & lim_mask_q;
    to_burst  = lim_bytes_q - BBYTES_W'(off_burst);
    to_page   = PAGE_BYTES - PAGE_CNT_W'(s1_addr_page);
  end

  always_comb begin
    page_first  = (to_page < PAGE_CNT_W'(to_burst));
    row_in_page = (s1_row_left <= BYTES_W'(to_page));
    row_in_bur  = (s1_row_left <= BYTES_W'(to_burst));
    row_fits    = row_in_page && row_in_bur;
    fix_fits    = (s1_row_left <= BYTES_W'(lim_bytes_q));
    if (row_fits) begin
      incr_bytes = BBYTES_W'(s1_row_left);
    end else if (page_first) begin
      incr_bytes = BBYTES_W'(to_page);
    end else begin
      incr_bytes = to_burst;
    end
    if (fix_fits) begin
      fix_bytes = BBYTES_W'(s1_row_left);
    end else begin
      fix_bytes = lim_bytes_q;
    end
  end

  assign s1_bytes   = s1_fixed ? fix_bytes : incr_bytes;
  assign s1_row_end = s1_fixed ? fix_fits : row_fits;

endmodule
