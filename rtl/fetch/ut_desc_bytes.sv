// ut_desc_bytes: byte count X_LEN x Y_COUNT x Z_COUNT of a descriptor, pipelined.
// Stage 1: Y x Z (16 x 16). Stage 2: the four 16 x 16 products of X and Y x Z. Stage 3:
// the shifted products reduced to carry-save form and one 48-bit add; the count is above
// 2**48 - 1 when a carry-save bit at or above bit 48 or the carry out of the add is set
// (both rows are not negative and their sum has no wrap, so the high part of the sum is
// zero only when all of them are zero). Latency: out_bytes and out_over are combinational
// from the stage-3 registers, valid with out_valid and out_tag (in_tag of the count) two
// cycles after in_valid, for the caller to register. Fully pipelined: a new count may
// start in every cycle. No handshake.
module ut_desc_bytes #(
    parameter int TAG_W = 1  // width of the tag that follows a count through the stages
) (
    input  logic             clk,
    input  logic             rst_n,
    // descriptor counts, sampled when in_valid is high
    input  logic             in_valid,
    input  logic [TAG_W-1:0] in_tag,
    input  logic [     31:0] in_x,
    input  logic [     15:0] in_y,
    input  logic [     15:0] in_z,
    // result, two cycles after in_valid, combinational from the stage-3 registers
    output logic             out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic [     47:0] out_bytes,  // low 48 bits of the count
    output logic             out_over    // count above 2**48 - 1
);

  localparam int HALF_W = 16;
  localparam int PROD_W = 2 * HALF_W;
  localparam int BYTES_W = 48;
  localparam int WIDE_W = 65;  // X x Y x Z < 2**64, one more bit for the carry row

  if (TAG_W < 1) begin : g_chk_tag_w
    $fatal(1, "ut_desc_bytes: TAG_W must be at least 1");
  end

  typedef logic [WIDE_W-1:0] wide_t;
  typedef logic [1:0][WIDE_W-1:0] csum_t;

  function automatic csum_t csa(wide_t a, wide_t b, wide_t c);
    csum_t r;
    r[0] = a ^ b ^ c;
    r[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  // ---------------------------------------------------------------- stage enables
  logic s2_en_q;
  logic s3_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_en_q <= 1'b0;
      s3_en_q <= 1'b0;
    end else begin
      s2_en_q <= in_valid;
      s3_en_q <= s2_en_q;
    end
  end

  // ---------------------------------------------------------------- stage 1
  logic [PROD_W-1:0] s1_yz_q;
  logic [      31:0] s1_x_q;
  logic [ TAG_W-1:0] s1_tag_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_yz_q  <= PROD_W'(in_y) * PROD_W'(in_z);
      s1_x_q   <= in_x;
      s1_tag_q <= in_tag;
    end
  end

  // ---------------------------------------------------------------- stage 2
  logic [PROD_W-1:0] s2_ll_q;  // x_lo x yz_lo
  logic [PROD_W-1:0] s2_lh_q;  // x_lo x yz_hi
  logic [PROD_W-1:0] s2_hl_q;  // x_hi x yz_lo
  logic [PROD_W-1:0] s2_hh_q;  // x_hi x yz_hi
  logic [ TAG_W-1:0] s2_tag_q;

  always_ff @(posedge clk) begin
    if (s2_en_q) begin
      s2_tag_q <= s1_tag_q;
      s2_ll_q  <= PROD_W'(s1_x_q[HALF_W-1:0]) * PROD_W'(s1_yz_q[HALF_W-1:0]);
      s2_lh_q  <= PROD_W'(s1_x_q[HALF_W-1:0]) * PROD_W'(s1_yz_q[PROD_W-1:HALF_W]);
      s2_hl_q  <= PROD_W'(s1_x_q[PROD_W-1:HALF_W]) * PROD_W'(s1_yz_q[HALF_W-1:0]);
      s2_hh_q  <= PROD_W'(s1_x_q[PROD_W-1:HALF_W]) * PROD_W'(s1_yz_q[PROD_W-1:HALF_W]);
    end
  end

  // ---------------------------------------------------------------- stage 3
  logic [BYTES_W:0] s3_low;  // carry out and low 48 bits
  logic             s3_over;

  always_comb begin
    csum_t l1;
    csum_t l2;
    l1      = csa(WIDE_W'(s2_ll_q), WIDE_W'(s2_lh_q) << HALF_W, WIDE_W'(s2_hl_q) << HALF_W);
    l2      = csa(l1[0], l1[1], WIDE_W'(s2_hh_q) << PROD_W);
    s3_low  = (BYTES_W + 1)'(l2[0][BYTES_W-1:0]) + (BYTES_W + 1)'(l2[1][BYTES_W-1:0]);
    s3_over = s3_low[BYTES_W] || (|l2[0][WIDE_W-1:BYTES_W]) || (|l2[1][WIDE_W-1:BYTES_W]);
  end

  assign out_valid = s3_en_q;
  assign out_tag   = s2_tag_q;
  assign out_bytes = s3_low[BYTES_W-1:0];
  assign out_over  = s3_over;

endmodule
