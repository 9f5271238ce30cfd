// ut_cdc_handshake: pulse-and-acknowledge handshake synchronizer between two clocks.
// The source starts one transfer with src_start while src_busy is low; the cell captures
// src_req_data and holds it stable until the acknowledge returns. The destination sees
// one dst_req pulse with dst_req_data; its dst_ack pulse (in the dst_req cycle or any
// later cycle) captures dst_rsp_data, which returns to the source with one src_done
// pulse. Toggle signals cross through ut_sync_bit; no multi-bit value is sampled while it
// changes. src_busy rises the cycle after src_start and falls the cycle after src_done.
// Latency: dst_req is high after the second dst_clk edge that follows the src_clk edge
// taking src_start (toggle flop, two synchronizer flops; one edge more when the first
// synchronizer flop resolves late); src_done likewise on src_clk after dst_ack.
// dst_ack is allowed only while a request is pending; the cell ignores any other.
// Both domains are reset together.
module ut_cdc_handshake #(
    parameter int REQ_W = 32,
    parameter int RSP_W = 32
) (
    // source domain
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_start,
    input  logic [REQ_W-1:0] src_req_data,
    output logic             src_busy,
    output logic             src_done,
    output logic [RSP_W-1:0] src_rsp_data,
    // destination domain
    input  logic             dst_clk,
    input  logic             dst_rst_n,
    output logic             dst_req,
    output logic [REQ_W-1:0] dst_req_data,
    input  logic             dst_ack,
    input  logic [RSP_W-1:0] dst_rsp_data
);

  // ---------------------------------------------------------------- parameter checks
  if (REQ_W < 1 || RSP_W < 1) begin : g_chk_width
    $fatal(1, "ut_cdc_handshake: REQ_W and RSP_W must be at least 1");
  end

  localparam int SYNC_STAGES = 2;

  // ---------------------------------------------------------------- source domain
  logic             src_busy_q;
  logic             src_req_tgl_q;  // flips at each accepted src_start
  logic [REQ_W-1:0] src_req_data_q;  // stable from src_start until src_done
  logic             src_ack_tgl_sync;  // dst_ack_tgl_q in the source domain
  logic             src_ack_tgl_seen_q;
  logic             src_start_en;

  assign src_start_en = src_start && !src_busy_q;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_busy_q         <= 1'b0;
      src_req_tgl_q      <= 1'b0;
      src_ack_tgl_seen_q <= 1'b0;
    end else begin
      src_ack_tgl_seen_q <= src_ack_tgl_sync;
      if (src_start_en) begin
        src_busy_q    <= 1'b1;
        src_req_tgl_q <= !src_req_tgl_q;
      end else if (src_done) begin
        src_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_start_en) src_req_data_q <= src_req_data;
  end

  assign src_done = src_ack_tgl_sync ^ src_ack_tgl_seen_q;
  assign src_busy = src_busy_q;

  // ---------------------------------------------------------------- destination domain
  logic             dst_req_tgl_sync;  // src_req_tgl_q in the destination domain
  logic             dst_req_tgl_seen_q;
  logic             dst_pending_q;  // dst_req seen, dst_ack not yet
  logic             dst_ack_tgl_q;  // flips at each accepted dst_ack
  logic [RSP_W-1:0] dst_rsp_data_q;  // stable from dst_ack until the next request
  logic             dst_ack_en;

  assign dst_req    = dst_req_tgl_sync ^ dst_req_tgl_seen_q;
  assign dst_ack_en = dst_ack && (dst_pending_q || dst_req);

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_req_tgl_seen_q <= 1'b0;
      dst_pending_q      <= 1'b0;
      dst_ack_tgl_q      <= 1'b0;
    end else begin
      dst_req_tgl_seen_q <= dst_req_tgl_sync;
      if (dst_ack_en) begin
        dst_pending_q <= 1'b0;
        dst_ack_tgl_q <= !dst_ack_tgl_q;
      end else if (dst_req) begin
        dst_pending_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_ack_en) dst_rsp_data_q <= dst_rsp_data;
  end

  // ---------------------------------------------------------------- crossings
  // Only the two toggles cross through synchronizers. The data registers are read by the
  // other domain only between the toggle's arrival and the next toggle of the same side,
  // while they cannot change.
  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_tgl_q),
      .q    (dst_req_tgl_sync)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_tgl_q),
      .q    (src_ack_tgl_sync)
  );

  assign dst_req_data = src_req_data_q;
  assign src_rsp_data = dst_rsp_data_q;

endmodule
