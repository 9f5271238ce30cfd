// ut_desc_fetch_ctx: assembly context map of the descriptor fetcher.
// Every channel with a fetch in flight owns one of NCTX assembly contexts; the beats of its
// fetches (one ARID per channel, so in order among themselves) fill that context, while the
// beats of other channels may interleave with them. Per channel in flops: the fetches in
// flight and the context number. The walker's grant is registered here (grants come at
// most every second cycle); in the next cycle the fetch is counted and, for a channel with
// no fetch in flight, takes the lowest free context (priority encoder over a vector
// decoded from flops). The count falls with the RLAST handshake, and the context is free
// from the next cycle, in which the descriptor of that beat is read from it; a new owner's
// first beat comes at least two cycles after it takes the context (AR register, then the
// handshake), so release and reuse never overlap. At most FETCH_INFLIGHT fetches are in
// flight with the one being counted, and NCTX = min(FETCH_INFLIGHT, NUM_CH), so a free
// context always exists. Latency: ctx_map is from flops; no handshake.
module ut_desc_fetch_ctx
  import ut_cfg_pkg::*;
  import ut_pkg::*;
  import ut_fetch_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // fetch grant of the walker (one fetch counted in flight)
    input  logic                         walk_ctx_gnt_valid,
    input  logic [  CH_W-1:0]            walk_ctx_gnt_chan,
    // RLAST handshake on the descriptor port and its channel (RID)
    input  logic                         r_last_hs,
    input  logic [  CH_W-1:0]            r_chan,
    // context of each channel (valid while the channel has a fetch in flight)
    output logic [NUM_CH-1:0][CTX_W-1:0] ctx_map
);

  if (NCTX < 1 || (1 << CTX_W) < NCTX) begin : g_chk_ctx
    $fatal(1, "ut_desc_fetch_ctx: context number too narrow");
  end

  // ---------------------------------------------------------------- grant register
  // The grant is taken from a register, off the arbitration path; the fetch it grants
  // reaches the port two cycles later at the earliest.
  logic            gnt_valid_q;
  logic [CH_W-1:0] gnt_chan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_valid_q <= 1'b0;
    end else begin
      gnt_valid_q <= walk_ctx_gnt_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_ctx_gnt_valid) gnt_chan_q <= walk_ctx_gnt_chan;
  end

  // ---------------------------------------------------------------- per channel
  logic [NUM_CH-1:0][OCC_W-1:0] fcnt_q;
  logic [NUM_CH-1:0][CTX_W-1:0] map_q;
  logic [  NCTX-1:0]            ctx_used;
  logic [ CTX_W-1:0]            free_idx;
  logic                         alloc;

  // A channel keeps its context while a fetch is in flight: a grant of a channel that has
  // one adds a fetch to the same context (same ID, beats in issue order).
  assign alloc = gnt_valid_q && (fcnt_q[gnt_chan_q] == '0);

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic gnt_c;
    logic last_c;

    assign gnt_c  = gnt_valid_q && (gnt_chan_q == CH_W'(c));
    assign last_c = r_last_hs && (r_chan == CH_W'(c));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fcnt_q[c] <= '0;
        map_q[c]  <= '0;
      end else begin
        fcnt_q[c] <= fcnt_q[c] + OCC_W'(gnt_c) - OCC_W'(last_c);
        if (alloc && gnt_c) map_q[c] <= free_idx;
      end
    end
  end

  // ---------------------------------------------------------------- free contexts
  always_comb begin
    ctx_used = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      if ((fcnt_q[c] != '0) && (32'(map_q[c]) < NCTX)) ctx_used[map_q[c]] = 1'b1;
    end
  end

  // Lowest free context (a priority encoder, not a search of stored state).
  always_comb begin
    free_idx = '0;
    for (int k = NCTX - 1; k >= 0; k--) begin
      if (!ctx_used[k]) free_idx = CTX_W'(k);
    end
  end

  assign ctx_map = map_q;

endmodule
