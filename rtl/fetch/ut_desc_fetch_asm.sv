// ut_desc_fetch_asm: descriptor assembly and early checks of the descriptor fetcher.
// Takes every R beat of the descriptor port (RREADY is never low), fills the assembly
// register word by word (word 3 is reserved and not kept) and runs the early checks while
// the beats arrive: the byte count X x Y x Z (ut_desc_bytes, from the registered word 0)
// and the source and destination extents (ut_desc_extent, stage 1 in the beat that
// completes the side's word). In the cycle of the last beat (cycle 0) the descriptor is
// classified (cmp_d: kept, discarded, ownership miss or read error) from the first failing
// response, the channel's discard state and the PHASE bit against the lap parity of the
// consume count; cmp_q and asm_desc hold the result in cycle 1, with desc_t.err the first
// failing of DESC_FORMAT, INTERNAL, RD_DECODE, WR_DECODE. Beats of different bursts must
// not interleave (descriptor port rule, checked by ut_desc_fetch_chk). No handshake out.
module ut_desc_fetch_asm
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // configuration and control: ring_size_log2 and dir of the configuration are read
    // verilator lint_off UNUSEDSIGNAL
    input  chan_cfg_t [NUM_CH-1:0]             regs_all_cfg,
    input  chan_cmd_t [NUM_CH-1:0]             ctl_all_cmd,
    // verilator lint_on UNUSEDSIGNAL
    // descriptor port read data
    input  logic                               dr_valid,
    input  logic                               dr_ready,
    // ID bits above the channel number are zero (ARID = channel)
    // verilator lint_off UNUSEDSIGNAL
    input  axi_dr_t                            dr,
    // verilator lint_on UNUSEDSIGNAL
    // walker state
    input  logic      [NUM_CH-1:0][PIDX_W-1:0] walk_asm_cons,     // consume count
    input  logic      [NUM_CH-1:0]             walk_asm_discard,  // descriptors to discard
    // completed descriptor
    output cmp_t                               asm_cmp_d,         // cycle 0, combinational
    output cmp_t                               asm_cmp_q,         // cycle 1, registered
    output desc_t                              asm_desc           // cycle 1, from flops
);

  // ---------------------------------------------------------------- constants
  localparam int DW = DESC_PORT_W;
  localparam int WORD_W = 128;
  localparam int WORD_BEATS = WORD_W / DW;
  localparam int ASM_WORDS = 3;  // words 0 to 2 carry fields
  localparam int ASM_BEATS = ASM_WORDS * WORD_BEATS;
  localparam int RAW_W = $bits(desc_raw_t);
  localparam int ASM_W = ASM_BEATS * DW;

  localparam logic [DBEAT_W-1:0] W0_LAST = DBEAT_W'(WORD_BEATS - 1);
  localparam logic [DBEAT_W-1:0] W1_LAST = DBEAT_W'(2 * WORD_BEATS - 1);
  localparam logic [DBEAT_W-1:0] W2_LAST = DBEAT_W'(3 * WORD_BEATS - 1);
  localparam logic [DBEAT_W-1:0] LAST_BEAT = DBEAT_W'(DESC_BEATS - 1);

  if (DESC_BEATS < 4 || WORD_W % DW != 0) begin : g_chk_beats
    $fatal(1, "ut_desc_fetch_asm: the descriptor port must be at most 128 bits wide");
  end

  // ---------------------------------------------------------------- beat position
  logic               r_hs;
  logic [DBEAT_W-1:0] beat_q;
  logic [   CH_W-1:0] chan_q;  // channel of the descriptor in assembly
  err_e               rerr_q;  // first failing response of the earlier beats
  err_e               beat_err;  // response code of this beat
  err_e               rerr_now;  // first failing response including this beat
  logic               last_hs;

  assign r_hs    = dr_valid && dr_ready;
  assign last_hs = r_hs && (beat_q == LAST_BEAT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (r_hs) begin
      beat_q <= (beat_q == LAST_BEAT) ? '0 : beat_q + DBEAT_W'(1);
    end
  end

  always_comb begin
    unique case (dr.resp)
      AXI_RESP_OKAY:   beat_err = ERR_OK;
      AXI_RESP_DECERR: beat_err = ERR_RD_DECODE;
      default:         beat_err = ERR_RD_SLAVE;  // SLVERR and EXOKAY
    endcase
    rerr_now = ((beat_q != '0) && (rerr_q != ERR_OK)) ? rerr_q : beat_err;
  end

  always_ff @(posedge clk) begin
    if (r_hs && (beat_q == '0)) chan_q <= dr.id[CH_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (r_hs) rerr_q <= rerr_now;
  end

  // ---------------------------------------------------------------- assembly register
  logic      [ASM_BEATS-1:0][DW-1:0] asm_q;
  logic      [ASM_BEATS-1:0][DW-1:0] asm_view;  // asm_q with the beat of this cycle merged
  // Reserved fields of the descriptor are not checked; word 3 is not kept.
  // verilator lint_off UNUSEDSIGNAL
  desc_raw_t                         raw_q;
  desc_raw_t                         raw_view;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar b = 0; b < ASM_BEATS; b++) begin : g_beat
    always_ff @(posedge clk) begin
      if (r_hs && (beat_q == DBEAT_W'(b))) asm_q[b] <= dr.data;
    end
  end

  always_comb begin
    asm_view = asm_q;
    for (int b = 0; b < ASM_BEATS; b++) begin
      if (beat_q == DBEAT_W'(b)) asm_view[b] = dr.data;
    end
  end

  assign raw_q    = desc_raw_t'({(RAW_W - ASM_W)'(0), asm_q});
  assign raw_view = desc_raw_t'({(RAW_W - ASM_W)'(0), asm_view});

  // ---------------------------------------------------------------- counts of word 0
  logic [31:0] xm1_q;
  logic [15:0] ym1_q;
  logic [15:0] zm1_q;
  logic        bytes_start_q;  // word 0 is in asm_q

  always_ff @(posedge clk) begin
    if (r_hs && (beat_q == W0_LAST)) begin
      xm1_q <= raw_view.x_len - 32'd1;
      ym1_q <= raw_view.y_count - 16'd1;
      zm1_q <= raw_view.z_count - 16'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bytes_start_q <= 1'b0;
    end else begin
      bytes_start_q <= r_hs && (beat_q == W0_LAST);
    end
  end

  // ---------------------------------------------------------------- pipelined checks
  logic [BYTES_W-1:0] bytes_q;
  logic               bytes_over_q;
  logic               src_beyond_q;
  logic               dst_beyond_q;

  ut_desc_bytes u_bytes (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(bytes_start_q),
      .in_x    (raw_q.x_len),
      .in_y    (raw_q.y_count),
      .in_z    (raw_q.z_count),
      .bytes_q (bytes_q),
      .over_q  (bytes_over_q)
  );

  ut_desc_extent u_src_extent (
      .clk        (clk),
      .rst_n      (rst_n),
      .ym1        (ym1_q),
      .zm1        (zm1_q),
      .xm1        (xm1_q),
      .in_valid   (r_hs && (beat_q == W1_LAST)),
      .in_addr    (raw_view.src_addr),
      .in_y_stride(raw_view.src_y_stride),
      .in_z_stride(raw_view.src_z_stride),
      .in_keyhole (raw_view.src_keyhole),
      .beyond_q   (src_beyond_q)
  );

  ut_desc_extent u_dst_extent (
      .clk        (clk),
      .rst_n      (rst_n),
      .ym1        (ym1_q),
      .zm1        (zm1_q),
      .xm1        (xm1_q),
      .in_valid   (r_hs && (beat_q == W2_LAST)),
      .in_addr    (raw_view.dst_addr),
      .in_y_stride(raw_view.dst_y_stride),
      .in_z_stride(raw_view.dst_z_stride),
      .in_keyhole (raw_view.dst_keyhole),
      .beyond_q   (dst_beyond_q)
  );

  // ---------------------------------------------------------------- chain sequence
  // open_q[c]: the last consumed descriptor of c had EOP = 0, so the next one must have
  // SOP = 0. Updated in cycle 1 of a kept descriptor, read in cycle 0 of the next one of
  // the same channel at least DESC_BEATS cycles later.
  logic [NUM_CH-1:0] open_q;
  logic [NUM_CH-1:0] open_d;
  logic              sop_bad_d;
  logic              sop_bad_q;

  always_comb begin
    open_d = open_q;
    if (asm_cmp_q.valid && (asm_cmp_q.kind == CMP_KEEP)) begin
      open_d[asm_cmp_q.chan] = !raw_q.eop;
    end
    for (int c = 0; c < NUM_CH; c++) begin
      if (ctl_all_cmd[c].ring_reset) open_d[c] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      open_q <= open_d;
    end
  end

  assign sop_bad_d = (raw_q.sop == open_q[chan_q]);

  // ---------------------------------------------------------------- classification
  logic              discard;
  logic              owned;
  logic [PIDX_W-1:0] cons;
  logic [PIDX_W-1:0] slot_mask;

  always_comb begin
    cons = walk_asm_cons[chan_q];
    slot_mask = ring_mask(regs_all_cfg[chan_q].ring_size_log2);
    discard   = walk_asm_discard[chan_q] || ctl_all_cmd[chan_q].drain
             || ctl_all_cmd[chan_q].ring_reset;
    owned = (raw_q.phase == exp_phase(cons, regs_all_cfg[chan_q].ring_size_log2));
  end

  always_comb begin
    asm_cmp_d       = '0;
    asm_cmp_d.valid = last_hs;
    asm_cmp_d.chan  = chan_q;
    asm_cmp_d.rerr  = rerr_now;
    asm_cmp_d.index = IDX_W'(cons & slot_mask);
    asm_cmp_d.eop   = raw_q.eop;
    if (discard) begin
      asm_cmp_d.kind = CMP_DISCARD;
    end else if (rerr_now != ERR_OK) begin
      asm_cmp_d.kind = CMP_RERR;
    end else if (!owned) begin
      asm_cmp_d.kind = CMP_MISS;
    end else begin
      asm_cmp_d.kind = CMP_KEEP;
    end
  end

  logic cmp_valid_q;
  cmp_t cmp_info_q;  // chan, kind, rerr and index; valid unused

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_valid_q <= 1'b0;
    end else begin
      cmp_valid_q <= asm_cmp_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (last_hs) begin
      cmp_info_q <= asm_cmp_d;
      sop_bad_q  <= sop_bad_d;
    end
  end

  always_comb begin
    asm_cmp_q       = cmp_info_q;
    asm_cmp_q.valid = cmp_valid_q;
  end

  // ---------------------------------------------------------------- early code
  logic fmt_bad;
  logic zero_len;
  logic rd_beyond;
  logic wr_beyond;
  dir_e dir;
  err_e early_err;

  always_comb begin
    dir       = regs_all_cfg[asm_cmp_q.chan].dir;
    fmt_bad   = (raw_q.opcode != OPCODE_MOVE) || sop_bad_q || bytes_over_q;
    zero_len  = (raw_q.x_len == '0) || (raw_q.y_count == '0) || (raw_q.z_count == '0);
    rd_beyond = src_beyond_q && ((dir == DIR_MM2S) || (dir == DIR_MM2MM));
    wr_beyond = dst_beyond_q && ((dir == DIR_S2MM) || (dir == DIR_MM2MM));
    if (fmt_bad) begin
      early_err = ERR_DESC_FORMAT;
    end else if (zero_len) begin
      early_err = ERR_INTERNAL;
    end else if (rd_beyond) begin
      early_err = ERR_RD_DECODE;
    end else if (wr_beyond) begin
      early_err = ERR_WR_DECODE;
    end else begin
      early_err = ERR_OK;
    end
  end

  // ---------------------------------------------------------------- descriptor
  always_comb begin
    asm_desc              = '0;
    asm_desc.chan         = asm_cmp_q.chan;
    asm_desc.index        = asm_cmp_q.index;
    asm_desc.phase        = raw_q.phase;
    asm_desc.sop          = raw_q.sop;
    asm_desc.eop          = raw_q.eop;
    asm_desc.irq          = raw_q.irq;
    asm_desc.src_keyhole  = raw_q.src_keyhole;
    asm_desc.dst_keyhole  = raw_q.dst_keyhole;
    asm_desc.x_len        = raw_q.x_len;
    asm_desc.y_count      = raw_q.y_count;
    asm_desc.z_count      = raw_q.z_count;
    asm_desc.user_tag     = raw_q.user_tag;
    asm_desc.src_addr     = raw_q.src_addr[ADDR_W-1:0];
    asm_desc.src_y_stride = raw_q.src_y_stride;
    asm_desc.src_z_stride = raw_q.src_z_stride;
    asm_desc.dst_addr     = raw_q.dst_addr[ADDR_W-1:0];
    asm_desc.dst_y_stride = raw_q.dst_y_stride;
    asm_desc.dst_z_stride = raw_q.dst_z_stride;
    asm_desc.bytes        = bytes_over_q ? '1 : bytes_q;
    asm_desc.err          = early_err;
  end

endmodule
