// ut_cpl_chk: unit-level assertions of the completion writer (ut_cpl).
// Records of each channel are issued in ring index order (restarting after a drain or a
// ring reset; a record with ECC_UNCORR, whose index may be the poisoned entry's as read, is
// not checked and takes the next slot of the order); a B response comes only while a write
// is outstanding; the RAM read port serves only the popped channel.
module ut_cpl_chk
  import ut_cfg_pkg::*;
  import ut_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input chan_cfg_t  [NUM_CH-1:0] regs_all_cfg,
    input chan_cmd_t  [NUM_CH-1:0] ctl_all_cmd,
    input logic                    wrt_s1_valid,
    input logic                    wrt_s1_msi,
    input logic       [  CH_W-1:0] wrt_s1_chan,
    input logic       [ IDX_W-1:0] wrt_s1_index,
    input logic                    cpl_all_err_valid,
    // verilator lint_off UNUSEDSIGNAL
    input err_event_t              cpl_all_err,        // its index is not used here
    // verilator lint_on UNUSEDSIGNAL
    input logic                    cpl_daw_valid,
    input logic                    daw_ready,
    input logic                    db_valid,
    input logic                    cpl_db_ready,
    input logic       [NUM_CH-1:0] chan_ram_rd_req,
    input logic       [NUM_CH-1:0] wrt_chan_pop,
    input logic                    wrt_pop_valid
);

  localparam int RING_W = IDX_W + 1;
  localparam int OUT_W = 16;

  // ---------------------------------------------------------------- index order
  for (genvar c = 0; c < NUM_CH; c++) begin : g_order
    logic              seen_q;
    logic [ IDX_W-1:0] next_q;
    logic              rec;
    logic [RING_W-1:0] ring_mask;
    logic              poison;  // the record carries ECC_UNCORR (its error event, same cycle)

    assign rec = wrt_s1_valid && !wrt_s1_msi && (wrt_s1_chan == CH_W'(c));
    assign poison    = cpl_all_err_valid && (cpl_all_err.chan == CH_W'(c))
                    && (cpl_all_err.code == ERR_ECC_UNCORR);
    assign ring_mask = ~(RING_W'({RING_W{1'b1}}) << regs_all_cfg[c].ring_size_log2);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seen_q <= 1'b0;
        next_q <= '0;
      end else if (ctl_all_cmd[c].drain || ctl_all_cmd[c].ring_reset) begin
        seen_q <= 1'b0;
      end else if (rec && poison) begin
        next_q <= IDX_W'((RING_W'(next_q) + 1'b1) & ring_mask);
      end else if (rec) begin
        seen_q <= 1'b1;
        next_q <= IDX_W'((RING_W'(wrt_s1_index) + 1'b1) & ring_mask);
      end
    end

    a_index_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rec && !poison && seen_q && !ctl_all_cmd[c].drain) |-> (wrt_s1_index == next_q))
    else $error("ut_cpl: record of channel %0d out of index order", c);
  end

  // ---------------------------------------------------------------- B outstanding
  logic [OUT_W-1:0] out_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      out_q <= out_q + OUT_W'(cpl_daw_valid && daw_ready) - OUT_W'(db_valid && cpl_db_ready);
    end
  end

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    (db_valid && cpl_db_ready) |-> ((out_q != '0) || (cpl_daw_valid && daw_ready)))
  else $error("ut_cpl: B response with no write outstanding");

  // ---------------------------------------------------------------- RAM read
  a_rd_popped :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((chan_ram_rd_req & ~wrt_chan_pop) == '0) && (wrt_pop_valid == (wrt_chan_pop != '0)))
  else $error("ut_cpl: queue RAM read for a channel that was not popped");

endmodule

bind ut_cpl ut_cpl_chk u_cpl_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .regs_all_cfg     (regs_all_cfg),
    .ctl_all_cmd      (ctl_all_cmd),
    .wrt_s1_valid     (wrt_s1_valid),
    .wrt_s1_msi       (wrt_s1_msi),
    .wrt_s1_chan      (wrt_s1_chan),
    .wrt_s1_index     (wrt_s1_index),
    .cpl_all_err_valid(cpl_all_err_valid),
    .cpl_all_err      (cpl_all_err),
    .cpl_daw_valid    (cpl_daw_valid),
    .daw_ready        (daw_ready),
    .db_valid         (db_valid),
    .cpl_db_ready     (cpl_db_ready),
    .chan_ram_rd_req  (chan_ram_rd_req),
    .wrt_chan_pop     (wrt_chan_pop),
    .wrt_pop_valid    (wrt_pop_valid)
);
