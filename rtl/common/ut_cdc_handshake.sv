// ut_cdc_handshake: request-and-acknowledge handshake synchronizer between two clocks,
// four-phase levels, each side reset by its own reset alone.
// Source: src_start while src_busy is low opens a transfer: it captures src_req_data and
// raises the request level; src_done (with src_rsp_data) or src_fail ends it, one cycle
// each; src_busy stays high until the destination is idle again (return to zero). A
// destination reset is seen within 2 src_clk edges (3 with a late synchronizer flop): a
// raised request is then withdrawn and the transfer fails; a start while the destination
// is seen down waits up to HOLD_CYC cycles for it, then fails without a request.
// Destination: one dst_req pulse per request, with dst_req_data stable until dst_ack
// (in the dst_req cycle or later), which captures dst_rsp_data and raises the acknowledge.
// Latency: dst_req high after the second dst_clk edge after the src_clk edge that raised
// the request; src_done likewise on src_clk after dst_ack (one edge more each when a
// synchronizer flop resolves late). Every level crosses through ut_sync_bit, every reset
// through ut_reset_sync; no flop of one side has the other side's reset.
// Resets: a destination reset lowers the alive level, which stays low until the source
// has shown it back (link level low); the destination takes requests again once the link
// level is high after that. After a source reset the source starts only once the
// destination shows ready (ready is cleared at once while the link level is low).
module ut_cdc_handshake #(
    parameter int REQ_W    = 32,
    parameter int RSP_W    = 32,
    parameter int HOLD_CYC = 8    // source cycles a start waits for the destination to be up
) (
    // source domain
    input  logic             src_clk,
    input  logic             src_rst_n,
    input  logic             src_start,
    input  logic [REQ_W-1:0] src_req_data,
    output logic             src_busy,
    output logic             src_done,
    output logic             src_fail,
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
  if (HOLD_CYC < 1 || HOLD_CYC > 255) begin : g_chk_hold
    $fatal(1, "ut_cdc_handshake: HOLD_CYC must be 1 to 255");
  end

  localparam int SYNC_STAGES = 2;
  localparam int HOLD_W = $clog2(HOLD_CYC + 1);
  localparam logic [HOLD_W-1:0] HOLD_LAST = HOLD_W'(HOLD_CYC - 1);

  // ---------------------------------------------------------------- crossing levels
  logic              src_req_q;  // request level (source)
  // The link level is sampled by a synchronizer and is the asynchronous input of a reset
  // synchronizer (a low level clears the destination's ready at once): both uses are meant.
  // verilator lint_off SYNCASYNCNET
  logic              src_link_q;  // the source sees the destination alive, not reset since
  // verilator lint_on SYNCASYNCNET
  logic              dst_ack_q;  // acknowledge level (destination)
  logic              dst_rdy_q;  // destination idle, armed, request low (to the source only)
  logic              src_ack;  // dst_ack_q in the source domain
  logic              src_rdy;  // dst_rdy_q in the source domain
  logic              dst_alive_q;  // the destination has seen the source's link level low
  logic              src_alive;  // dst_alive_q in the source domain
  logic              src_dst_rst_n;  // destination reset in the source domain (async assert)
  logic              src_rst_seen_n;  // ... synchronized: low for every destination reset
  logic              src_dst_up;  // the destination is alive and was not reset since
  logic              src_link_rst_n;
  logic              dst_req_lvl;  // src_req_q in the destination domain
  logic              dst_link_rst_n;  // src_link_q low as a reset of the destination domain
  logic              dst_link;  // src_link_q in the destination domain

  // ---------------------------------------------------------------- source domain
  // States: idle (busy 0, request 0); holding (busy 1, request 0): a start taken while the
  // destination is seen down waits for it, at most HOLD_CYC cycles of it seen down, then
  // fails; waiting (busy 1, request 1): ends with src_done, or src_fail as soon as the
  // destination is seen down (its request is withdrawn, never raised again). A start is
  // taken only while the destination is seen down, or is seen idle and ready (src_busy
  // low): then no earlier request is still being served and the request data can change.
  logic              src_busy_q;
  logic [ REQ_W-1:0] src_req_data_q;  // stable from the start until the next one
  logic [HOLD_W-1:0] src_hold_q;  // cycles of a held start with the destination down
  logic              src_start_en;
  logic              src_peer_idle;
  logic              src_hold;  // holding
  logic              src_raise;  // a held start raises its request
  logic              src_timeout;  // a held start gives up

  // Alive alone could miss a short destination reset (alive may rise again before the
  // source samples it low); the captured reset never does.
  assign src_dst_up    = src_alive && src_rst_seen_n;
  assign src_peer_idle = src_rdy && !src_ack;
  assign src_busy      = src_busy_q || (src_dst_up && !src_peer_idle);
  assign src_start_en  = src_start && !src_busy;
  assign src_hold      = src_busy_q && !src_req_q;
  assign src_raise     = src_hold && src_dst_up && src_peer_idle;
  assign src_timeout   = src_hold && !src_dst_up && (src_hold_q == HOLD_LAST);
  // A destination seen down while waiting wins over an acknowledge arriving with it.
  assign src_done      = src_busy_q && src_req_q && src_dst_up && src_ack;
  assign src_fail      = (src_busy_q && src_req_q && !src_dst_up) || src_timeout;

  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_busy_q <= 1'b0;
      src_req_q  <= 1'b0;
    end else begin
      if (src_start_en) begin
        src_busy_q <= 1'b1;
        src_req_q  <= src_dst_up;
      end else if (src_done || src_fail) begin
        src_busy_q <= 1'b0;
        src_req_q  <= 1'b0;
      end else if (src_raise) begin
        src_req_q <= 1'b1;
      end
    end
  end

  // Hold count: restarts while the destination is seen up (its link is forming).
  always_ff @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_hold_q <= '0;
    end else if (src_start_en || src_dst_up) begin
      src_hold_q <= '0;
    end else if (src_hold && !src_timeout) begin
      src_hold_q <= src_hold_q + 1'b1;
    end
  end

  always_ff @(posedge src_clk) begin
    if (src_start_en) src_req_data_q <= src_req_data;
  end

  // Link level: the source's view of alive, shown back to the destination. It goes to the
  // destination only. Its reset also follows a destination reset at once, held for two
  // source edges after that reset ends: by then the alive synchronizer holds no sample from
  // before the reset, so the destination never takes a low link level of an earlier reset
  // as the answer to this one.
  assign src_link_rst_n = src_rst_n && src_dst_rst_n;

  always_ff @(posedge src_clk or negedge src_link_rst_n) begin
    if (!src_link_rst_n) begin
      src_link_q <= 1'b0;
    end else begin
      src_link_q <= src_dst_up;
    end
  end

  // ---------------------------------------------------------------- destination domain
  // dst_req only while armed and idle. Alive: low from a destination reset until the link
  // level is seen low, which the source shows only after it has seen alive low (so it has
  // failed any transfer of before the reset and holds its request low). Armed: alive, the
  // link level high again and the request low; cleared while the link level is low.
  // Acknowledge: raised by dst_ack, lowered when the request is seen low (return to zero).
  logic             dst_armed_q;
  logic             dst_pend_q;  // dst_req given, dst_ack not yet
  logic [RSP_W-1:0] dst_rsp_data_q;  // stable from dst_ack until the next one
  logic             dst_idle;
  logic             dst_ack_en;
  logic             dst_rdy_rst_n;

  assign dst_idle   = !dst_pend_q && !dst_ack_q;
  assign dst_req    = dst_armed_q && dst_idle && dst_req_lvl;
  assign dst_ack_en = dst_ack && (dst_pend_q || dst_req);

  always_ff @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_alive_q <= 1'b0;
      dst_armed_q <= 1'b0;
      dst_pend_q  <= 1'b0;
      dst_ack_q   <= 1'b0;
    end else begin
      if (!dst_link) dst_alive_q <= 1'b1;
      if (!dst_link) begin
        dst_armed_q <= 1'b0;
      end else if (dst_alive_q && !dst_req_lvl) begin
        dst_armed_q <= 1'b1;
      end
      if (dst_ack_en) begin
        dst_pend_q <= 1'b0;
        dst_ack_q  <= 1'b1;
      end else begin
        if (dst_req) dst_pend_q <= 1'b1;
        if (dst_ack_q && !dst_req_lvl) dst_ack_q <= 1'b0;
      end
    end
  end

  // Ready goes to the source only. Its reset also follows the link level at once (through
  // a reset synchronizer), so a source that left reset never sees a ready from before its
  // reset, when the destination may still take a request raised before it.
  assign dst_rdy_rst_n = dst_rst_n && dst_link_rst_n;

  always_ff @(posedge dst_clk or negedge dst_rdy_rst_n) begin
    if (!dst_rdy_rst_n) begin
      dst_rdy_q <= 1'b0;
    end else begin
      dst_rdy_q <= dst_armed_q && dst_link && dst_idle && !dst_req_lvl;
    end
  end

  always_ff @(posedge dst_clk) begin
    if (dst_ack_en) dst_rsp_data_q <= dst_rsp_data;
  end

  // ---------------------------------------------------------------- crossings
  // Levels cross through two-flop synchronizers; resets through reset synchronizers. The
  // data registers are read by the other side only while they cannot change.
  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b1)
  ) u_req_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_lvl)
  );

  ut_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_link_rst_sync (
      .clk      (dst_clk),
      .rst_n_in (src_link_q),
      .rst_n_out(dst_link_rst_n)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b1)
  ) u_link_sync (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_link_q),
      .q    (dst_link)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b1)
  ) u_ack_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b0)
  ) u_rdy_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_rdy_q),
      .q    (src_rdy)
  );

  ut_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_dst_rst_sync (
      .clk      (src_clk),
      .rst_n_in (dst_rst_n),
      .rst_n_out(src_dst_rst_n)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b1)
  ) u_rst_seen_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (src_dst_rst_n),
      .q    (src_rst_seen_n)
  );

  ut_sync_bit #(
      .STAGES   (SYNC_STAGES),
      .RESET_VAL(1'b1)
  ) u_alive_sync (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_alive_q),
      .q    (src_alive)
  );

  assign dst_req_data = src_req_data_q;
  assign src_rsp_data = dst_rsp_data_q;

endmodule
