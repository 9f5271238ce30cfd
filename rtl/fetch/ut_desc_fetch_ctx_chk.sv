// ut_desc_fetch_ctx_chk: assertions of the assembly context map, bound to
// ut_desc_fetch_ctx. A grant that needs a context finds a free one; two channels with
// fetches in flight never share a context; a channel's fetches in flight never underflow
// and never exceed PREFETCH (each reserves at least one prefetch entry).
module ut_desc_fetch_ctx_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    // design internals
    // verilator lint_off UNUSEDSIGNAL
    input logic                         gnt_valid_q,
    input logic [  CH_W-1:0]            gnt_chan_q,
    input logic                         r_last_hs,
    input logic [  CH_W-1:0]            r_chan,
    input logic                         alloc,
    input logic [  NCTX-1:0]            ctx_used,
    input logic [ CTX_W-1:0]            free_idx,
    input logic [NUM_CH-1:0][OCC_W-1:0] fcnt_q,
    input logic [NUM_CH-1:0][CTX_W-1:0] map_q
    // verilator lint_on UNUSEDSIGNAL
);

  logic shared;  // two channels with fetches in flight on one context

  always_comb begin
    shared = 1'b0;
    for (int c = 0; c < NUM_CH; c++) begin
      for (int d = c + 1; d < NUM_CH; d++) begin
        if ((fcnt_q[c] != '0) && (fcnt_q[d] != '0) && (map_q[c] == map_q[d])) shared = 1'b1;
      end
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc |-> !(&ctx_used) && (32'(free_idx) < NCTX) && !ctx_used[free_idx])
  else $error("fetch granted with every assembly context in use");

  a_ctx_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !shared)
  else $error("two channels with fetches in flight share an assembly context");

  a_ctx_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    r_last_hs |-> (fcnt_q[r_chan] != '0) && (32'(map_q[r_chan]) < NCTX))
  else $error("RLAST of a channel with no fetch in flight or no context");

  a_fetch_max :
  assert property (@(posedge clk) disable iff (!rst_n)
    gnt_valid_q |-> (32'(fcnt_q[gnt_chan_q]) < PREFETCH))
  else $error("more than PREFETCH fetches of one channel in flight");

endmodule

bind ut_desc_fetch_ctx ut_desc_fetch_ctx_chk u_desc_fetch_ctx_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .gnt_valid_q(gnt_valid_q),
    .gnt_chan_q (gnt_chan_q),
    .r_last_hs  (r_last_hs),
    .r_chan     (r_chan),
    .alloc      (alloc),
    .ctx_used   (ctx_used),
    .free_idx   (free_idx),
    .fcnt_q     (fcnt_q),
    .map_q      (map_q)
);
