// ut_desc_extent: range check of one side (source or destination) of a descriptor.
// lowest = ADDR + min(0,(Z-1)Zs) + min(0,(Y-1)Ys); highest = ADDR + max(0,(Z-1)Zs) +
// max(0,(Y-1)Ys) + X_LEN - 1, strides signed. The side is beyond the address space when
// highest > 2**ADDR_W - 1, lowest < 0 or the 48-bit address field has bits set at or
// above ADDR_W; a keyhole side checks only its word address (the last condition).
// Stage 1, the cycle in which in_valid is high (the stride fields may come straight from
// the descriptor port): radix-4 Booth partial products of (Y-1) x Ys and (Z-1) x Zs, the
// digits taken from the counts given in that cycle, each reduced to carry-save form.
// Stage 2, the next cycle: the sign-selected carry-save terms, ADDR and X_LEN - 1 reduced,
// one carry-propagate add per bound; out_beyond is combinational from the stage-2
// registers, valid with out_valid and out_tag (in_tag of its stage 1), for the caller to
// register. Fully pipelined: a new check may start in every cycle. No handshake.
module ut_desc_extent
  import ut_cfg_pkg::*;
#(
    parameter int TAG_W = 1  // width of the tag that follows a check through the stages
) (
    input  logic             clk,
    input  logic             rst_n,
    // counts of the descriptor, sampled when in_valid is high
    input  logic [     15:0] ym1,          // Y_COUNT - 1
    input  logic [     15:0] zm1,          // Z_COUNT - 1
    input  logic [     31:0] xm1,          // X_LEN - 1
    // side fields, sampled when in_valid is high
    input  logic             in_valid,
    input  logic [TAG_W-1:0] in_tag,
    input  logic [     47:0] in_addr,
    input  logic [     31:0] in_y_stride,
    input  logic [     31:0] in_z_stride,
    input  logic             in_keyhole,
    // result, one cycle after in_valid, combinational from the stage-2 registers
    output logic             out_valid,
    output logic [TAG_W-1:0] out_tag,
    output logic             out_beyond
);

  // ---------------------------------------------------------------- widths
  // highest < 2**48 + 2**32 + 2 * 2**47 < 2**50 and lowest >= -2**48, so every sum fits in
  // SUM_W signed bits and arithmetic modulo 2**SUM_W is exact.
  localparam int SUM_W = 51;
  localparam int FIELD_W = 48;  // address field of the descriptor
  localparam int STRIDE_W = 32;
  localparam int CNT_W = 16;
  localparam int DIGITS = CNT_W / 2 + 1;  // radix-4 digits of an unsigned 16-bit count
  localparam int ROWS = DIGITS + 1;  // partial products and the negation row

  if (ADDR_W > FIELD_W) begin : g_chk_addr_w
    $fatal(1, "ut_desc_extent: ADDR_W above the 48-bit address field");
  end
  if (TAG_W < 1) begin : g_chk_tag_w
    $fatal(1, "ut_desc_extent: TAG_W must be at least 1");
  end

  typedef logic [SUM_W-1:0] sum_t;
  typedef logic [ROWS-1:0][SUM_W-1:0] rows_t;
  typedef logic [1:0][SUM_W-1:0] csum_t;  // carry-save pair: [0] sum, [1] carry

  // ---------------------------------------------------------------- arithmetic
  // 3:2 compressor of three rows.
  function automatic csum_t csa(sum_t a, sum_t b, sum_t c);
    csum_t r;
    r[0] = a ^ b ^ c;
    r[1] = ((a & b) | (a & c) | (b & c)) << 1;
    return r;
  endfunction

  // Radix-4 Booth rows of m x a: digit i of m selects 0, +-a or +-2a, shifted by 2i; a
  // negative digit takes the inverted row and a one in the last row at bit 2i.
  function automatic rows_t booth_rows(logic [CNT_W-1:0] m, logic [STRIDE_W-1:0] a);
    rows_t              rows;
    logic  [2*DIGITS:0] mx;  // {0, 0, m, 0}: digit i reads bits 2i+2 .. 2i
    sum_t               a_ext;
    sum_t               mag;
    sum_t               neg_row;
    logic               one;
    logic               two;
    logic               neg;
    mx      = {2'b00, m, 1'b0};
    a_ext   = {{(SUM_W - STRIDE_W) {a[STRIDE_W-1]}}, a};
    neg_row = '0;
    for (int i = 0; i < DIGITS; i++) begin
      one          = mx[2*i+1] ^ mx[2*i];
      two          = (mx[2*i+2] && !mx[2*i+1] && !mx[2*i]) || (!mx[2*i+2] && mx[2*i+1] && mx[2*i]);
      neg          = mx[2*i+2];
      mag          = one ? a_ext : (two ? (a_ext << 1) : '0);
      rows[i]      = (neg ? ~mag : mag) << (2 * i);
      neg_row[2*i] = neg;
    end
    rows[DIGITS] = neg_row;
    return rows;
  endfunction

  // Reduction of the ten rows of one product to a carry-save pair (five levels).
  function automatic csum_t reduce_rows(rows_t r);
    csum_t l1a;
    csum_t l1b;
    csum_t l1c;
    csum_t l2a;
    csum_t l2b;
    csum_t l3;
    csum_t l4;
    l1a = csa(r[0], r[1], r[2]);
    l1b = csa(r[3], r[4], r[5]);
    l1c = csa(r[6], r[7], r[8]);
    l2a = csa(l1a[0], l1a[1], l1b[0]);
    l2b = csa(l1b[1], l1c[0], l1c[1]);
    l3  = csa(l2a[0], l2a[1], l2b[0]);
    l4  = csa(l3[0], l3[1], l2b[1]);
    return csa(l4[0], l4[1], r[9]);
  endfunction

  // ---------------------------------------------------------------- stage 1
  csum_t s1_py_d;
  csum_t s1_pz_d;
  logic  s1_addr_hi_d;

  always_comb begin
    s1_py_d = reduce_rows(booth_rows(ym1, in_y_stride));
    s1_pz_d = reduce_rows(booth_rows(zm1, in_z_stride));
  end

  if (ADDR_W < FIELD_W) begin : g_addr_hi
    assign s1_addr_hi_d = |in_addr[FIELD_W-1:ADDR_W];
  end else begin : g_addr_full
    assign s1_addr_hi_d = 1'b0;
  end

  csum_t               s1_py_q;
  csum_t               s1_pz_q;
  logic                s1_y_neg_q;
  logic                s1_z_neg_q;
  logic  [FIELD_W-1:0] s1_addr_q;
  logic  [       31:0] s1_xm1_q;
  logic                s1_keyhole_q;
  logic                s1_addr_hi_q;
  logic  [  TAG_W-1:0] s1_tag_q;
  logic                s2_en_q;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      s1_py_q      <= s1_py_d;
      s1_pz_q      <= s1_pz_d;
      s1_y_neg_q   <= in_y_stride[STRIDE_W-1];
      s1_z_neg_q   <= in_z_stride[STRIDE_W-1];
      s1_addr_q    <= in_addr;
      s1_xm1_q     <= xm1;
      s1_keyhole_q <= in_keyhole;
      s1_addr_hi_q <= s1_addr_hi_d;
      s1_tag_q     <= in_tag;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_en_q <= 1'b0;
    end else begin
      s2_en_q <= in_valid;
    end
  end

  // ---------------------------------------------------------------- stage 2
  // A product has the sign of its stride (the count factor is not negative), so the
  // max(0, .) and min(0, .) terms select the whole carry-save pair by the stride sign.
  sum_t s2_addr;
  sum_t s2_xm1;
  sum_t s2_py_pos_s;
  sum_t s2_py_pos_c;
  sum_t s2_pz_pos_s;
  sum_t s2_pz_pos_c;
  sum_t s2_py_neg_s;
  sum_t s2_py_neg_c;
  sum_t s2_pz_neg_s;
  sum_t s2_pz_neg_c;
  // only the bits at and above ADDR_W of the highest byte decide
  // verilator lint_off UNUSEDSIGNAL
  sum_t s2_high;
  // verilator lint_on UNUSEDSIGNAL
  sum_t s2_low;
  logic s2_beyond;

  always_comb begin
    s2_addr     = SUM_W'(s1_addr_q);
    s2_xm1      = SUM_W'(s1_xm1_q);
    s2_py_pos_s = s1_y_neg_q ? '0 : s1_py_q[0];
    s2_py_pos_c = s1_y_neg_q ? '0 : s1_py_q[1];
    s2_pz_pos_s = s1_z_neg_q ? '0 : s1_pz_q[0];
    s2_pz_pos_c = s1_z_neg_q ? '0 : s1_pz_q[1];
    s2_py_neg_s = s1_y_neg_q ? s1_py_q[0] : '0;
    s2_py_neg_c = s1_y_neg_q ? s1_py_q[1] : '0;
    s2_pz_neg_s = s1_z_neg_q ? s1_pz_q[0] : '0;
    s2_pz_neg_c = s1_z_neg_q ? s1_pz_q[1] : '0;
  end

  // highest byte: six rows, three compressor levels, one add
  always_comb begin
    csum_t h1a;
    csum_t h1b;
    csum_t h2;
    csum_t h3;
    h1a     = csa(s2_addr, s2_xm1, s2_py_pos_s);
    h1b     = csa(s2_py_pos_c, s2_pz_pos_s, s2_pz_pos_c);
    h2      = csa(h1a[0], h1a[1], h1b[0]);
    h3      = csa(h2[0], h2[1], h1b[1]);
    s2_high = h3[0] + h3[1];
  end

  // lowest byte: five rows, three compressor levels, one add
  always_comb begin
    csum_t l1;
    csum_t l2;
    csum_t l3;
    l1     = csa(s2_addr, s2_py_neg_s, s2_py_neg_c);
    l2     = csa(l1[0], l1[1], s2_pz_neg_s);
    l3     = csa(l2[0], l2[1], s2_pz_neg_c);
    s2_low = l3[0] + l3[1];
  end

  always_comb begin
    if (s1_keyhole_q) begin
      s2_beyond = s1_addr_hi_q;
    end else begin
      s2_beyond = s1_addr_hi_q || (|s2_high[SUM_W-1:ADDR_W]) || s2_low[SUM_W-1];
    end
  end

  assign out_valid  = s2_en_q;
  assign out_tag    = s1_tag_q;
  assign out_beyond = s2_beyond;

endmodule
