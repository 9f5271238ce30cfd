// ut_desc_fetch_asm_chk: assertions of the descriptor assembly, bound to
// ut_desc_fetch_asm. RLAST falls on the last beat of a descriptor of its channel; each
// check result (byte count, source and destination extent) is written once per
// descriptor into its context, and all three are in place when the context is read in
// cycle 1; the beat's context and the one read in cycle 1 are in range.
module ut_desc_fetch_asm_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic                  r_hs,
    input axi_dr_t               dr,
    input logic    [DBEAT_W-1:0] rbeat,
    input logic    [  CTX_W-1:0] rctx,
    input logic                  bytes_valid,
    input logic    [  CTX_W-1:0] bytes_ctx,
    input logic                  src_valid,
    input logic    [  CTX_W-1:0] src_ctx,
    input logic                  dst_valid,
    input logic    [  CTX_W-1:0] dst_ctx,
    input cmp_t                  asm_cmp_q
    // verilator lint_on UNUSEDSIGNAL
);

  localparam int NRES = 3;  // byte count, source extent, destination extent

  logic [NCTX-1:0][NRES-1:0] done_q;  // results written since the context was last read
  logic [NCTX-1:0][NRES-1:0] wr;  // results written in this cycle

  always_comb begin
    wr = '0;
    for (int k = 0; k < NCTX; k++) begin
      wr[k][0] = bytes_valid && (bytes_ctx == CTX_W'(k));
      wr[k][1] = src_valid && (src_ctx == CTX_W'(k));
      wr[k][2] = dst_valid && (dst_ctx == CTX_W'(k));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
    end else begin
      for (int k = 0; k < NCTX; k++) begin
        if (asm_cmp_q.valid && (asm_cmp_q.ctx == CTX_W'(k))) begin
          done_q[k] <= wr[k];
        end else begin
          done_q[k] <= done_q[k] | wr[k];
        end
      end
    end
  end

  a_last_on_desc_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_hs && dr.last |-> (rbeat == DBEAT_W'(DESC_BEATS - 1)))
  else $error("descriptor R burst ends inside a descriptor (channel %0d)", dr.id);

  a_ctx_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    (r_hs |-> (32'(rctx) < NCTX)) and (asm_cmp_q.valid |-> (32'(asm_cmp_q.ctx) < NCTX)))
  else $error("assembly context out of range");

  for (genvar k = 0; k < NCTX; k++) begin : g_ctx
    a_res_once :
    assert property (@(posedge clk) disable iff (!rst_n) (done_q[k] & wr[k]) == '0)
    else $error("check result of context %0d written twice before it was read", k);
  end

  a_res_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    asm_cmp_q.valid && (32'(asm_cmp_q.ctx) < NCTX) |-> (done_q[asm_cmp_q.ctx] == '1))
  else $error("descriptor of context %0d completed before its checks", asm_cmp_q.ctx);

endmodule

bind ut_desc_fetch_asm ut_desc_fetch_asm_chk u_desc_fetch_asm_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .r_hs       (r_hs),
    .dr         (dr),
    .rbeat      (rbeat),
    .rctx       (rctx),
    .bytes_valid(bytes_valid),
    .bytes_ctx  (bytes_ctx),
    .src_valid  (src_valid),
    .src_ctx    (src_ctx),
    .dst_valid  (dst_valid),
    .dst_ctx    (dst_ctx),
    .asm_cmp_q  (asm_cmp_q)
);
